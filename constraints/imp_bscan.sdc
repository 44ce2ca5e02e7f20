# imp_bscan timing constraints, in picoseconds (ASAP7): TCK at 50 MHz, port delays as
# shares of the TCK period, and a bound on the functional pin paths through the block,
# which the chip times with its own clocks (boundary-scan specification, "Pin muxes").

set_units -time ps -capacitance fF

set ib_tck_period 20000

create_clock -name tck_i -period $ib_tck_period [get_ports tck_i]

# Ports are driven by a small on-chip buffer and drive about four gate inputs (2 fF), as
# a block beside the pad ring sees them.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# ---- JTAG ------------------------------------------------------------------------------
# The probe drives TMS and TDI on falling TCK and samples TDO on rising TCK; 25% of the
# period each way for the probe and the cable, as imp-watch's constraints.
set ib_tck_io_delay [expr {0.25 * $ib_tck_period}]
set_input_delay -clock tck_i -clock_fall $ib_tck_io_delay [get_ports {tms_i tdi_i}]
set_output_delay -clock tck_i $ib_tck_io_delay [get_ports {tdo_o tdo_oe_o}]

# TRST_n gets a delay only so that every input has one. It is released slowly against
# TCK with TMS high, so the TAP stays in Test-Logic-Reset across the release and no
# release timing applies (IEEE 1149.1 use, as imp-watch's TAP).
set_input_delay -clock tck_i -clock_fall $ib_tck_io_delay [get_ports trst_ni]
set_false_path -from [get_ports trst_ni]

# ---- Pins and core ---------------------------------------------------------------------
# Pin and core values reach the capture flops on rising TCK; a test holds them steady
# around Capture-DR (they are asynchronous to TCK), so one period less the 25% taken
# outside is a bound, not a synchronous budget.
set ib_core_inputs [get_ports {pad_in_i* core_out_i* core_out_en_i* core_bidir_out_i* \
    core_bidir_en_i* pad_bidir_in_i*}]
set ib_core_outputs [get_ports {core_in_o* pad_out_o* pad_out_en_o* core_bidir_in_o* \
    pad_bidir_out_o* pad_bidir_en_o*}]
set_input_delay -clock tck_i $ib_tck_io_delay $ib_core_inputs
# In a test mode the pins are driven from the update stage and the mode flops (falling
# TCK); the receiving cells capture them at a rising edge at least two periods later
# (Update-DR, Select-DR, Capture-DR), so a rising-edge output delay of 25% is a margin.
set_output_delay -clock tck_i $ib_tck_io_delay $ib_core_outputs

# In function the pins pass through the block as a mux (core to pad) or a wire (pad to
# core), timed by the chip's own clocks, which this block does not see. Exception: a
# bound of 200 ps on chip for those paths, a tenth of imp-watch's 2000 ps system period,
# in place of the TCK-relative check that the port delays above would give them. OpenSTA
# counts both port delays inside a bound between ports, so they are added back.
set ib_feedthrough_ps 200
set_max_delay [expr {$ib_feedthrough_ps + 2 * $ib_tck_io_delay}] \
    -from $ib_core_inputs -to $ib_core_outputs
