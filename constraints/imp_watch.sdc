# imp-watch timing constraints, in picoseconds (ASAP7): three mutually asynchronous
# clocks, port delays as shares of each port's clock period, and a one-system-period
# bound on every clock-domain crossing listed in the specification, section "Crossings".

# The figures are in picoseconds and femtofarads; a library in other units is reported.
set_units -time ps -capacitance fF

set iw_clk_period  2000
set iw_tck_period  20000
set iw_sclk_period 40000

# Crossing registers are found by instance and name, and the instance names are those of
# the RTL. Synthesis names a flop after its register (NAME_q) or after the unit output it
# drives (NAME_o), so each register is given by both stems. The patterns match a flat
# netlist, where a flop's name is its instance path. A register that matches nothing is
# an error: a renamed register must not silently lose its constraint.
proc iw_regs {instance args} {
  set patterns {}
  foreach stem $args {
    lappend patterns "${instance}?${stem}*"
  }
  set cells [get_cells -quiet $patterns]
  if {[llength $cells] == 0} {
    error "imp_watch.sdc: no register matches $patterns"
  }
  return $cells
}

# set_max_delay -datapath_only, as OpenSTA spells it: a bound on the data path alone
# (-ignore_clock_latency), with no hold check, since the two clocks have no fixed edges.
# Each bound is also listed in iw_crossing_bounds, so that a timing check can show that
# every one of them is in force.
set iw_crossing_bounds {}
proc iw_max_delay_datapath_only {delay from to} {
  set_max_delay -ignore_clock_latency $delay -from $from -to $to
  set_false_path -hold -from $from -to $to
  lappend ::iw_crossing_bounds [list $from $to]
}

# ---- Clocks ----------------------------------------------------------------------------
create_clock -name clk_i -period $iw_clk_period [get_ports clk_i]
create_clock -name tck_i -period $iw_tck_period [get_ports tck_i]
create_clock -name spi_sclk_i -period $iw_sclk_period [get_ports spi_sclk_i]

# Mutually asynchronous. -allow_paths keeps the paths between the groups in the analysis:
# without it the groups cut every crossing and the bounds below are never checked. Each
# crossing therefore has its own exception below; any crossing without one is an error
# of these constraints (the timing check reports it as an uncovered crossing).
set_clock_groups -asynchronous -allow_paths \
    -group [get_clocks clk_i] -group [get_clocks tck_i] -group [get_clocks spi_sclk_i]

# ---- Ports -----------------------------------------------------------------------------
# Ports are driven by a small on-chip buffer and drive about four gate inputs (2 fF), as
# a block inside the chip sees them.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# System ports are launched and captured by the chip's flops on clk_i: 40% of the period
# for the far flop's clock-to-output (or setup) and the wire, 60% left to imp-watch.
set iw_sys_io_delay [expr {0.4 * $iw_clk_period}]

# Hold at the clk_i ports needs its own minimum delays: a port with one value has it as
# its minimum too, which would meet every port hold check by hundreds of ps whatever the
# netlist. The far flop is taken as an ASAP7 DFFHQNx1 with no logic in between.
# Inputs: its clock-to-output at the fast corner (about 30 ps into a light load) and
# 5 ps of short wire; its own clock insertion delay is not credited, so after the clock
# tree the input hold checks are pessimistic by imp-watch's insertion delay.
set iw_sys_in_min 35
# Outputs: its hold time, the larger of the two corners (the slow one), for clock and
# data slews up to 40 ps.
set iw_sys_hold 30
# OpenSTA, as SDC, checks hold at an output against the capture edge minus the minimum
# output delay (data must stay until -min after the edge), so a far flop's hold
# requirement H is a minimum output delay of -H.
set iw_sys_out_min [expr {-$iw_sys_hold}]

proc iw_in_delay {clock max min ports} {
  set_input_delay -clock $clock -max $max $ports
  set_input_delay -clock $clock -min $min $ports
}
proc iw_out_delay {clock max min ports} {
  set_output_delay -clock $clock -max $max $ports
  set_output_delay -clock $clock -min $min $ports
}

iw_in_delay clk_i $iw_sys_io_delay $iw_sys_in_min [get_ports {bus_valid_i bus_addr_i* \
    bus_data_i* bus_ctrl_i* bus_extern_i* mbox_h2c_ready_i mbox_c2h_data_i* \
    mbox_c2h_valid_i}]
iw_out_delay clk_i $iw_sys_io_delay $iw_sys_out_min [get_ports {break_o freeze_o dbgack_o \
    intdis_o monitor_irq_o mbox_h2c_data_o* mbox_h2c_valid_o mbox_c2h_ready_o}]

# Cross-trigger pins face companion blocks on clk_i with the same 40% outside; trig_o is a
# flop.
iw_in_delay clk_i $iw_sys_io_delay $iw_sys_in_min [get_ports ext_halt_i]
iw_out_delay clk_i $iw_sys_io_delay $iw_sys_out_min [get_ports trig_o*]

# Auxiliary register port (specification, "Top-level ports"). The read path runs through
# two blocks in one period: the INDEX flop drives aux_addr_o, the companion's read mux
# (selected by it or by the companion's own flops, never by the decodes below) drives
# aux_rdata_i, and imp-watch's read mux takes it into the JTAG and SPI response flops on
# the access edge. aux_addr_o must be out by 20% of the period after the clock edge at
# clk_i (its output delay is the other 80%); once the clock tree is built that 20% holds
# the INDEX flop's clock insertion delay as well as its clock-to-output and wire. The
# companion's mux has the next 30%, so aux_rdata_i is in by 50%, and imp-watch has the
# other 50% for its read mux into the response flops (a short path, helped by the
# capture flops' own insertion delay).
set iw_aux_addr_arrival [expr {0.2 * $iw_clk_period}]
set iw_aux_mux_budget   [expr {0.3 * $iw_clk_period}]
set iw_aux_rdata_delay  [expr {$iw_aux_addr_arrival + $iw_aux_mux_budget}]
if {$iw_aux_rdata_delay != 0.5 * $iw_clk_period} {
  error "imp_watch.sdc: the auxiliary read budget does not leave half the period on chip"
}
iw_out_delay clk_i [expr {$iw_clk_period - $iw_aux_addr_arrival}] $iw_sys_out_min \
    [get_ports aux_addr_o*]
iw_in_delay clk_i $iw_aux_rdata_delay $iw_sys_in_min [get_ports aux_rdata_i*]
# aux_valid_o, aux_write_o and aux_wdata_o are decodes of the arbitrated access (from the
# channel and SPI flops) with the 60% on chip, so they are out by 60% of the period: a
# companion takes them only into its flops on the access edge, never into its read data.
iw_out_delay clk_i $iw_sys_io_delay $iw_sys_out_min \
    [get_ports {aux_valid_o aux_write_o aux_wdata_o*}]

# The probe drives TMS and TDI on falling TCK (IEEE 1149.1) and samples TDO on rising TCK;
# 25% of the period each way for the probe's clock-to-output or setup and the cable,
# leaving a quarter period on chip between a falling edge and the next rising one.
set iw_tck_io_delay [expr {0.25 * $iw_tck_period}]
set_input_delay -clock tck_i -clock_fall $iw_tck_io_delay [get_ports {tms_i tdi_i}]
set_output_delay -clock tck_i $iw_tck_io_delay [get_ports {tdo_o tdo_oe_o}]

# External boundary-scan port (EXT_BSCAN = 1): the boundary register sits on the same
# chip, clocked by the same TCK. Its wiring and its flops' clock-to-output or setup take
# 10% of the period. Its capture, shift and TDI are used on rising TCK, its update and
# Test-Logic-Reset decodes on falling TCK; the mode lines feed its pin muxes, whose pins
# are captured on a rising edge. Its TDO is a rising-edge flop that imp-watch retimes on
# falling TCK. With EXT_BSCAN = 0 the outputs are tied 0 and the input is not read.
set iw_bscan_delay [expr {0.1 * $iw_tck_period}]
set_input_delay -clock tck_i $iw_bscan_delay [get_ports bscan_tdo_i]
set_output_delay -clock tck_i $iw_bscan_delay [get_ports {bscan_select_o bscan_capture_dr_o \
    bscan_shift_dr_o bscan_tdi_o bscan_extest_o bscan_clamp_o bscan_highz_o}]
set_output_delay -clock tck_i -clock_fall $iw_bscan_delay \
    [get_ports {bscan_update_dr_o bscan_reset_o}]

# The mode-0 master drives MOSI and CS_n on falling SCLK (CS_n half a period before the
# first rising edge) and samples MISO on rising SCLK; 20% of the period each way, so that
# the CS_n-to-MISO-enable feedthrough (falling edge to the next rising one) keeps 10%.
set iw_sclk_io_delay [expr {0.2 * $iw_sclk_period}]
set_input_delay -clock spi_sclk_i -clock_fall $iw_sclk_io_delay \
    [get_ports {spi_mosi_i spi_cs_ni}]
set_output_delay -clock spi_sclk_i $iw_sclk_io_delay \
    [get_ports {spi_miso_o spi_miso_oe_o}]

# ---- Crossing registers ----------------------------------------------------------------
# TCK side: the request channel's payload and req, the TAP's access window.
set iw_jc_payload [iw_regs u_jchan_tck jc_record_q jc_events_q jc_payload_o]
set iw_jc_req     [iw_regs u_jchan_tck jc_req_q jc_req_o]
set iw_tr_window  [iw_regs u_tap_regs tr_window_q tr_window_o]
# System side: the JTAG response and ack, the SPI response and frame reset.
set iw_js_rsp     [iw_regs u_jchan_sys js_rsp_q js_rsp_o]
set iw_js_ack     [iw_regs u_jchan_sys js_ack_q jc_ack_o]
set iw_sp_rsp     [iw_regs u_spi_port sp_rsp_q sp_rsp_o]
set iw_sp_frst    [iw_regs u_spi_port sp_frame_rst_q spi_frame_rst_no]
# SCLK side: the frame, its bit count and the MISO bit index.
set iw_ss_frame   [iw_regs u_spi_shift ss_frame_q ss_frame_o]
set iw_ss_count   [iw_regs u_spi_shift ss_count_q ss_count_o]
set iw_ss_index   [iw_regs u_spi_shift ss_index_q]

# ---- Scan test mode --------------------------------------------------------------------
# test_mode_i is static and tied 0 in function; it only swaps the block's own resets for
# rst_ni in scan test. Functional timing is therefore analysed with it held at 0, which
# also leaves the reset bypass paths untimed. It gets a delay like every other input.
iw_in_delay clk_i $iw_sys_io_delay $iw_sys_in_min [get_ports test_mode_i]
set_case_analysis 0 [get_ports test_mode_i]

# ---- Asynchronous resets ---------------------------------------------------------------
# The reset pins get a delay only so that every input has one; no path from them is timed.
iw_in_delay clk_i $iw_sys_io_delay $iw_sys_in_min [get_ports rst_ni]
set_input_delay -clock tck_i -clock_fall $iw_tck_io_delay [get_ports trst_ni]
# rst_ni asserts asynchronously and reaches only the reset synchronizers (clk_i and the
# TCK channel), whose two flops absorb a release near an edge and time the release.
set_false_path -from [get_ports rst_ni]
# TRST_n is released slowly against TCK with TMS high, so the TAP stays in
# Test-Logic-Reset across the release (IEEE 1149.1 use); no release timing applies.
set_false_path -from [get_ports trst_ni]
# The synchronized resets (system, TCK channel) are released on an edge of the clock they
# serve and keep their recovery and removal checks; they need no exception.
# The SCLK frame reset is released only while CS_n is high and SCLK idles low (mode 0),
# so no SCLK edge meets its release (specification, "Clocks and resets").
set_false_path -from $iw_sp_frst -to [concat $iw_ss_count $iw_ss_index]

# ---- Quasi-static crossings: one system period, data path only -------------------------
# JTAG payload: record on rising and event bits on falling TCK while the channel is free,
# frozen from a change of req until the same change of ack is seen, read on the service edge.
iw_max_delay_datapath_only $iw_clk_period $iw_jc_payload [get_clocks clk_i]
# JTAG response: written on the access edge, read at Capture-DR only when READY shows it.
iw_max_delay_datapath_only $iw_clk_period $iw_js_rsp [get_clocks tck_i]
# SPI frame: shifted on SCLK, read by the system side at the commit, while CS_n is high.
iw_max_delay_datapath_only $iw_clk_period $iw_ss_frame [get_clocks clk_i]
# SPI bit count: read with the frame at the commit, while CS_n is high.
iw_max_delay_datapath_only $iw_clk_period $iw_ss_count [get_clocks clk_i]
# SPI response: written at the commit, static for the whole next frame. OpenSTA counts
# the port's output delay in a bound to a port, so it is added back: one period on chip.
iw_max_delay_datapath_only [expr {$iw_clk_period + $iw_sclk_io_delay}] $iw_sp_rsp \
    [get_ports spi_miso_o]

# ---- Synchronizer inputs: one system period, data path only ----------------------------
# The latency budget in "Crossings" counts the first synchronizer sample at the first or
# second system edge after the event, which needs each wire shorter than a system period.
# JTAG req into the system-side synchronizer.
iw_max_delay_datapath_only $iw_clk_period $iw_jc_req [get_clocks clk_i]
# TAP access window into the system-side synchronizer.
iw_max_delay_datapath_only $iw_clk_period $iw_tr_window [get_clocks clk_i]
# System ack into the TCK-side synchronizer.
iw_max_delay_datapath_only $iw_clk_period $iw_js_ack [get_clocks tck_i]
# CS_n pin into the system-side synchronizer; the pin's input delay is added back as for
# MISO, leaving one system period on chip.
iw_max_delay_datapath_only [expr {$iw_clk_period + $iw_sclk_io_delay}] \
    [get_ports spi_cs_ni] [get_clocks clk_i]
