# yosys -c syn/synth_unit.tcl, with TOP, FILELIST, OUT, LIBERTY and optional PARAMS in the environment
set top $::env(TOP)
set out $::env(OUT)
set libs $::env(LIBERTY)
set params {}
if {[info exists ::env(PARAMS)]} {
  foreach p $::env(PARAMS) { lappend params -G $p }
}

set liberty_args {}
foreach lib $libs { lappend liberty_args -liberty $lib }

# the RAM wrappers become macros in layout, so they stay black boxes here
yosys read_slang --ignore-assertions --top $top {*}$params -f $::env(FILELIST) --blackboxed-module bnc_ram_1r1w --blackboxed-module bnc_ram_1p
yosys hierarchy -top $top
yosys chformal -remove
yosys synth -top $top -flatten
yosys dfflibmap {*}$liberty_args
# abc sees neither wires nor fanout buffers, so it aims at 70% of the period
yosys abc -D 1800 {*}$liberty_args
yosys opt_clean -purge
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys tee -o $out/$top.stat stat {*}$liberty_args
yosys write_verilog -noattr -noexpr $out/$top.v
