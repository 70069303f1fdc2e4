# Gate synthesis for ASAP7

yosys -import

set top $::env(SZP_TOP)
set unit $::env(SZP_UNIT)
set out $::env(SZP_OUT)
set cell_libs $::env(SZP_CELL_LIBS)
set macro_libs $::env(SZP_MACRO_LIBS)
set dont_use {}
foreach pattern $::env(SZP_DONT_USE) {
  lappend dont_use -dont_use $pattern
}
set liberty {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend liberty -liberty $lib
}

# Read macros as black boxes
set blackboxes {}
foreach lib $macro_libs {
  read_liberty -lib -overwrite $lib
  lappend blackboxes --blackboxed-module [file rootname [file tail $lib]]
}

if {$::env(SZP_RTLIL) ne ""} {
  # Read a unit that an earlier elaboration split off
  read_rtlil -overwrite $::env(SZP_RTLIL)
} else {
  # Elaborate with the macro view, one module per instance
  read_slang -D SYNTHESIS --ignore-assertions --no-implicit-memories --threads $::env(SZP_THREADS) \
    -f $::env(SZP_FILELIST) -f syn/szp_ram_macros.f {*}$blackboxes --keep-hierarchy --top $top
  setattr -unset init
  hierarchy -check -top $top
}

# List the instance modules
# slang names them module$top.path, and the brackets of generate indices would
# be read as wildcards by every later selection, so only word characters are kept.
proc instance_modules {out top} {
  tee -q -o $out/modules.txt ls
  set handle [open $out/modules.txt]
  set listing [read $handle]
  close $handle
  set found {}
  foreach line [split $listing "\n"] {
    if {[regexp {^\s+(\w+)\$(\w+)\.(\S+)$} $line -> base root path] && $root eq $top} {
      lappend found [list [string trim $line] $base $path "${base}__[regsub -all {\W+} $path _]"]
    }
  }
  return $found
}

proc rename_module {old new} {
  yosys rename $old $new
  chtype -map $old $new
}

# Keep one unit and drop the rest of the design
# A unit run keeps the module name. A split build keeps the instance module
# name instead, because the top-level glue refers to each unit by it.
proc keep_unit {out top unit {naming base}} {
  set picked {}
  foreach entry [lsort -index 3 [instance_modules $out $top]] {
    lassign $entry name base path
    if {$base eq $unit || $path eq $unit} {
      set picked $entry
      break
    }
  }
  if {$picked eq ""} {
    error "no module or instance $unit below $top"
  }
  lassign $picked name base path word_name
  puts "synth: unit $base, instance $top.$path"
  set kept [expr {$naming eq "base" ? $base : $word_name}]
  rename_module $name $kept
  hierarchy -top $kept
  foreach entry [instance_modules $out $top] {
    rename_module [lindex $entry 0] [lindex $entry 3]
  }
  return $kept
}

# Find the top-level unit instances
proc top_units {out top} {
  set entries [instance_modules $out $top]
  set units {}
  foreach entry $entries {
    set path [lindex $entry 2]
    set nested 0
    foreach other $entries {
      if {[string first "[lindex $other 2]." $path] == 0} {
        set nested 1
        break
      }
    }
    if {!$nested} {
      lappend units $entry
    }
  }
  return $units
}

if {$::env(SZP_SPLIT) ne ""} {
  set split $::env(SZP_SPLIT)
  set units [top_units $out $top]
  design -save elaborated

  # List the top-level units
  set handle [open $split/units.txt w]
  foreach entry $units {
    lassign $entry name base path word_name
    puts $handle "$path $word_name $base"
  }
  close $handle

  # Write each unit on its own, so that each is synthesized in its own process
  foreach entry $units {
    lassign $entry name base path word_name
    design -load elaborated
    set kept [keep_unit $out $top $path instance]
    write_rtlil $split/$word_name.il
    set handle [open $split/$word_name.il.module w]
    puts $handle "$kept $base"
    close $handle
  }

  # Keep the top-level glue with every unit as a black box
  design -load elaborated
  foreach entry $units {
    lassign $entry name base path word_name
    rename_module $name $word_name
    blackbox $word_name
  }
  hierarchy -top $top
  puts "synth: top-level glue of $top with [llength $units] units as black boxes"
  set out $::env(SZP_GLUE)
  set design $top
} elseif {$::env(SZP_RTLIL) ne ""} {
  # Flatten the split unit
  set handle [open $::env(SZP_RTLIL).module]
  lassign [string trim [read $handle]] design base
  close $handle
  puts "synth: unit $base, split from the elaborated build"
  hierarchy -top $design
  flatten
} elseif {$unit ne ""} {
  # Flatten the unit below its own module name
  set design [keep_unit $out $top $unit]
  flatten
} else {
  # Name each instance module after its path
  set paths [dict create]
  foreach entry [instance_modules $out $top] {
    lassign $entry name base path word_name
    rename_module $name $word_name
    dict set paths $word_name [list $base $path]
  }

  # Keep the top-level units and flatten each of them
  set units {}
  dict for {name entry} $paths {
    set path [lindex $entry 1]
    set nested 0
    dict for {other other_entry} $paths {
      if {[string first "[lindex $other_entry 1]." $path] == 0} {
        set nested 1
        break
      }
    }
    if {!$nested} {
      lappend units $name
      setattr -mod -set keep_hierarchy 1 $name
    }
  }
  puts "synth: [llength $units] units kept as modules below $top"
  flatten
  set design $top
}

# Map generic logic with fast adders
synth -top $design -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
opt -purge

# Map latches and flops, named after their register bits
yosys rename -wire -suffix _reg t:\$_*DFF*
techmap -map $::env(SZP_LATCH_MAP)
dfflibmap -liberty $::env(SZP_DFF_LIB) {*}$dont_use
opt
setundef -zero

# Map logic for the clock period, one module at a time
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell $::env(SZP_DRIVER_CELL)"
puts $constr "set_load 3.898"
close $constr
set abc_script {}
if {$::env(SZP_ABC_SCRIPT) ne ""} {
  set abc_script [list -script $::env(SZP_ABC_SCRIPT)]
}
abc {*}$abc_script {*}$liberty {*}$dont_use -constr $out/abc.constr -D $::env(SZP_CLOCK_PS)

# Tie constants and isolate ports
splitnets
opt_clean -purge
hilomap -singleton -hicell {*}$::env(SZP_TIEHI) -locell {*}$::env(SZP_TIELO)
insbuf -buf {*}$::env(SZP_BUFFER)

# Report and write the netlist
set design_file [open $out/design.txt w]
puts $design_file $design
close $design_file
tee -q -o $out/check.txt check -mapped
tee -q -o $out/stat.txt stat -top $design {*}$liberty
tee -q -o $out/stat.json stat -json -top $design {*}$liberty
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
