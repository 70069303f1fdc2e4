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

# Elaborate with the macro view, one module per instance
read_slang -D SYNTHESIS --ignore-assertions --no-implicit-memories --threads $::env(SZP_THREADS) \
  -f $::env(SZP_FILELIST) -f syn/szp_ram_macros.f {*}$blackboxes --keep-hierarchy --top $top
setattr -unset init
hierarchy -check -top $top

# Name each instance module after its path
# slang names them module$top.path, and the brackets of generate indices would
# be read as wildcards by every later selection, so only word characters are kept.
tee -q -o $out/modules.txt ls
set handle [open $out/modules.txt]
set listing [read $handle]
close $handle
set paths [dict create]
foreach line [split $listing "\n"] {
  if {[regexp {^\s+(\w+)\$(\w+)\.(\S+)$} $line -> base root path] && $root eq $top} {
    set name "${base}__[regsub -all {\W+} $path _]"
    yosys rename [string trim $line] $name
    chtype -map [string trim $line] $name
    dict set paths $name [list $base $path]
  }
}

if {$unit ne ""} {
  # Keep the named instance or the first instance of the named module
  set picked {}
  foreach name [lsort [dict keys $paths]] {
    lassign [dict get $paths $name] base path
    if {$base eq $unit || $path eq $unit} {
      set picked $name
      break
    }
  }
  if {$picked eq ""} {
    error "no module or instance $unit below $top"
  }
  puts "synth: unit $base, instance $top.$path"

  # Flatten the unit below its own module name
  yosys rename $picked $base
  chtype -map $picked $base
  hierarchy -top $base
  flatten
  set design $base
} else {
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
