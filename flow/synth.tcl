# Synthesizes a block (STA_TOP from STA_FILELIST, parameters STA_PARAMS as NAME=VALUE,...)
# to ASAP7 RVT standard cells at the slow corner for a pre-placement timing check:
# flattened, no buffering of high-fanout nets. STA_BUILD holds the unpacked slow-corner
# liberty files (lib/*.lib, macros among them) and the outputs.
set build $::env(STA_BUILD)
set top $::env(STA_TOP)
set param_args {}
foreach param [split $::env(STA_PARAMS) ,] {
  if {$param ne ""} { lappend param_args -G $param }
}
set libs [lsort [glob $build/lib/*.lib]]
set seq_lib [lindex [glob $build/lib/*SEQ*.lib] 0]
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
set lib_args {}
foreach lib $libs { lappend lib_args -liberty $lib }

# The cells as black boxes, so that check knows their port directions.
foreach lib $libs { yosys read_liberty -lib $lib }
yosys read_slang --std 1364-2005 -f $::env(STA_FILELIST) --top $top {*}$param_args
yosys hierarchy -check -top $top
yosys synth -top $top -flatten
# A latch only warns in synthesis; here it stops the run.
yosys select -assert-none {t:$_DLATCH*} {t:$_SR_*}
# Flops are named after the register they hold (REG_reg), so that the constraints can
# find the crossing registers by their RTL names.
yosys rename -wire -suffix _reg t:*DFF*
yosys opt_clean -purge
yosys dfflibmap -liberty $seq_lib {*}$dont_use
yosys opt
yosys abc -D 2000 {*}$lib_args {*}$dont_use
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys splitnets -ports
yosys opt_clean -purge
yosys setundef -zero
yosys check -assert
# Every cell is a library cell: nothing left unmapped.
yosys select -assert-none {t:$*}
yosys tee -q -o $build/synth_stat.rpt stat {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $build/$top.v
