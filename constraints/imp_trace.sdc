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

# The bus and the imp-watch trigger pins (break_o, trig_o) are launched by the chip's
# flops on clk_i: 40% of the period for the far flop's clock-to-output and the wire, 60%
# left to the sample stage's setup, as imp-watch's own bus inputs have.
set it_sys_in_delay [expr {0.4 * $it_clk_period}]
set_input_delay -clock clk_i $it_sys_in_delay \
    [get_ports {bus_valid_i bus_addr_i* bus_data_i* bus_ctrl_i* trig_break_i trig_wp_i*}]

# The register port is one clock per access with the read answered in the same clock
# (zero wait states): reg_addr_i to reg_rdata_o is a combinational read of flops by the
# specification. Both ends are flops of the host port (imp-watch's auxiliary port), so
# each side gets a quarter of the period for its flop and wire, and the read mux half.
set it_reg_io_delay [expr {0.25 * $it_clk_period}]
set_input_delay -clock clk_i $it_reg_io_delay \
    [get_ports {reg_valid_i reg_write_i reg_addr_i* reg_wdata_i*}]
set_output_delay -clock clk_i $it_reg_io_delay [get_ports {reg_rdata_o*}]

# ---- Asynchronous trigger pin ------------------------------------------------------------
# trig_pin_i is a chip pin with no fixed phase to clk_i; it reaches only the first flop of
# its two-flop synchronizer (iw_sync), which absorbs an edge at any time. It is timed as
# a system input all the same: that keeps its path to the synchronizer short, and needs
# no exception.
set_input_delay -clock clk_i $it_sys_in_delay [get_ports trig_pin_i]

# ---- Scan test mode --------------------------------------------------------------------
# test_mode_i is static and tied 0 in function; it only swaps the reset synchronizer's
# output for rst_ni in scan test. Functional timing is analysed with it held at 0, which
# also leaves the reset bypass path untimed. It gets a delay like every other input.
set_input_delay -clock clk_i $it_sys_in_delay [get_ports test_mode_i]
set_case_analysis 0 [get_ports test_mode_i]

# ---- Asynchronous reset ------------------------------------------------------------------
# rst_ni asserts asynchronously and reaches only the reset synchronizer, whose two flops
# absorb a release near an edge; the synchronized reset is released on a clk_i edge and
# keeps its recovery and removal checks. The pin gets a delay only so that every input
# has one; no path from it is timed.
set_input_delay -clock clk_i $it_sys_in_delay [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
