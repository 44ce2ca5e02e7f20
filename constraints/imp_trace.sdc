# imp_trace timing constraints, in picoseconds (ASAP7): one clock at 500 MHz, port delays
# as shares of its period, and the asynchronous reset and the static scan test mode as
# the only exceptions.

# The figures are in picoseconds and femtofarads; a library in other units is reported.
set_units -time ps -capacitance fF

set it_clk_period 2000

# ---- Clock -----------------------------------------------------------------------------
create_clock -name clk_i -period $it_clk_period [get_ports clk_i]

# ---- Ports -----------------------------------------------------------------------------
# Ports are driven by a small on-chip buffer and drive about four gate inputs (2 fF), as
# a block inside the chip sees them.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# Hold at the ports needs its own minimum delays: a port with one value has it as its
# minimum too, which would meet every port hold check by hundreds of ps whatever the
# netlist. The far flop is taken as an ASAP7 DFFHQNx1 with no logic in between.
# Inputs: its clock-to-output at the fast corner (about 30 ps into a light load) and
# 5 ps of short wire; its own clock insertion delay is not credited, so after the clock
# tree the input hold checks are pessimistic by imp_trace's insertion delay.
set it_in_min 35
# Outputs: its hold time, the larger of the two corners (the slow one), for clock and
# data slews up to 40 ps.
set it_hold 30
# OpenSTA, as SDC, checks hold at an output against the capture edge minus the minimum
# output delay (data must stay until -min after the edge), so a far flop's hold
# requirement H is a minimum output delay of -H.
set it_out_min [expr {-$it_hold}]

proc it_in_delay {max min ports} {
  set_input_delay -clock clk_i -max $max $ports
  set_input_delay -clock clk_i -min $min $ports
}

# The bus and the imp-watch trigger pins (break_o, trig_o) are launched by the chip's
# flops on clk_i: 40% of the period for the far flop's clock-to-output and the wire, 60%
# left to the sample stage's setup, as imp-watch's own bus inputs have.
set it_sys_in_delay [expr {0.4 * $it_clk_period}]
it_in_delay $it_sys_in_delay $it_in_min \
    [get_ports {bus_valid_i bus_addr_i* bus_data_i* bus_ctrl_i* trig_break_i trig_wp_i*}]

# The register port is one clock per access with the read answered in the same clock
# (zero wait states), and its host is imp-watch's auxiliary port (imp-watch
# specification, "Top-level ports"), whose budget for the read path through both blocks
# in one period these delays follow. reg_addr_i is the host's INDEX flop, out by 20% of
# the period (its clock insertion delay included). reg_rdata_o is a mux of flops
# selected by reg_addr_i alone; the host takes it at 50% of the period into its read
# mux and response flops, whose 50% is the output delay. That leaves 30% to the
# address-to-read-data mux, and 50% to a flop's path to reg_rdata_o, which after the
# clock tree holds imp_trace's clock insertion delay. reg_valid_i, reg_write_i and
# reg_wdata_i are the host's decodes of its access, out by 60% of the period (its 60% on
# chip); they reach only flops, on the access edge, with the last 40%, and never
# reg_rdata_o.
set it_reg_addr_delay   [expr {0.2 * $it_clk_period}]
set it_reg_rdata_delay  [expr {0.5 * $it_clk_period}]
set it_reg_access_delay [expr {0.6 * $it_clk_period}]
it_in_delay $it_reg_addr_delay $it_in_min [get_ports reg_addr_i*]
it_in_delay $it_reg_access_delay $it_in_min [get_ports {reg_valid_i reg_write_i reg_wdata_i*}]
set_output_delay -clock clk_i -max $it_reg_rdata_delay [get_ports reg_rdata_o*]
set_output_delay -clock clk_i -min $it_out_min [get_ports reg_rdata_o*]

# ---- Asynchronous trigger pin ------------------------------------------------------------
# trig_pin_i is a chip pin with no fixed phase to clk_i; it reaches only the first flop of
# its two-flop synchronizer (iw_sync), which absorbs an edge at any time. It is timed as
# a system input all the same: that keeps its path to the synchronizer short, and needs
# no exception.
it_in_delay $it_sys_in_delay $it_in_min [get_ports trig_pin_i]

# ---- Scan test mode --------------------------------------------------------------------
# test_mode_i is static and tied 0 in function; it only swaps the reset synchronizer's
# output for rst_ni in scan test. Functional timing is analysed with it held at 0, which
# also leaves the reset bypass path untimed. It gets a delay like every other input.
it_in_delay $it_sys_in_delay $it_in_min [get_ports test_mode_i]
set_case_analysis 0 [get_ports test_mode_i]

# ---- Asynchronous reset ------------------------------------------------------------------
# rst_ni asserts asynchronously and reaches only the reset synchronizer, whose two flops
# absorb a release near an edge; the synchronized reset is released on a clk_i edge and
# keeps its recovery and removal checks. The pin gets a delay only so that every input
# has one; no path from it is timed.
it_in_delay $it_sys_in_delay $it_in_min [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
