# Gate synthesis for ASAP7

yosys -import

set top $::env(SZP_TOP)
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

# Elaborate with the macro view
read_slang -D SYNTHESIS --ignore-assertions --no-implicit-memories --threads $::env(SZP_THREADS) \
  -f $::env(SZP_FILELIST) -f syn/szp_ram_macros.f {*}$blackboxes --top $top
setattr -unset init
hierarchy -check -top $top

# Map generic logic with fast adders
synth -flatten -top $top -noabc -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
opt -purge

# Map latches and flops
techmap -map $::env(SZP_LATCH_MAP)
dfflibmap -liberty $::env(SZP_DFF_LIB) {*}$dont_use
opt
setundef -zero

# Map logic for the clock period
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
tee -q -o $out/check.txt check -mapped
tee -q -o $out/stat.txt stat {*}$liberty
tee -q -o $out/stat.json stat -json {*}$liberty
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
