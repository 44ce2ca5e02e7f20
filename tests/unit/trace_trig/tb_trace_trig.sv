// it_trig and it_bus_sample side by side, for their unit test: the trigger sources and
// the bus sample stage of imp_trace, on one clock and reset.
module tb_trace_trig (
    input  wire        clk_i,
    input  wire        rst_ni,
    input  wire        trig_break_i,
    input  wire [ 2:0] trig_wp_i,
    input  wire        trig_pin_i,
    input  wire [ 4:0] rg_trig_sel_i,
    output wire [ 4:0] tg_rise_o,
    output wire        tg_trigger_o,
    input  wire        bus_valid_i,
    input  wire [31:0] bus_addr_i,
    input  wire [31:0] bus_data_i,
    input  wire [ 4:0] bus_ctrl_i,
    output wire        bs_valid_s1_o,
    output wire [31:0] bs_addr_s1_o,
    output wire [31:0] bs_data_s1_o,
    output wire [ 4:0] bs_ctrl_s1_o
);

  it_trig u_trig (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .trig_break_i (trig_break_i),
      .trig_wp_i    (trig_wp_i),
      .trig_pin_i   (trig_pin_i),
      .rg_trig_sel_i(rg_trig_sel_i),
      .tg_rise_o    (tg_rise_o),
      .tg_trigger_o (tg_trigger_o)
  );

  it_bus_sample u_bus_sample (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .bus_valid_i  (bus_valid_i),
      .bus_addr_i   (bus_addr_i),
      .bus_data_i   (bus_data_i),
      .bus_ctrl_i   (bus_ctrl_i),
      .bs_valid_s1_o(bs_valid_s1_o),
      .bs_addr_s1_o (bs_addr_s1_o),
      .bs_data_s1_o (bs_data_s1_o),
      .bs_ctrl_s1_o (bs_ctrl_s1_o)
  );

endmodule
