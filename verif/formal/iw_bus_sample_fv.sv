// imp-watch formal wrapper for iw_bus_sample (release 2.0): valid and the sampled
// ext_halt_i reset to 0 and follow their inputs by one clock out of reset; the data
// fields (no reset) follow theirs by one clock on every edge.
module iw_bus_sample_fv #(
    parameter integer NUM_WP = 2,
    parameter integer ADDR_W = 32,
    parameter integer DATA_W = 32,
    parameter integer CTRL_W = 5
) (
    input wire              clk_i,
    input wire              rst_ni,
    input wire              bus_valid_i,
    input wire [ADDR_W-1:0] bus_addr_i,
    input wire [DATA_W-1:0] bus_data_i,
    input wire [CTRL_W-1:0] bus_ctrl_i,
    input wire [NUM_WP-1:0] bus_extern_i,
    input wire              ext_halt_i
);
  wire              bs_valid_s1_o;
  wire              bs_ext_halt_s1_o;
  wire [ADDR_W-1:0] bs_addr_s1_o;
  wire [DATA_W-1:0] bs_data_s1_o;
  wire [CTRL_W-1:0] bs_ctrl_s1_o;
  wire [NUM_WP-1:0] bs_extern_s1_o;

  iw_bus_sample #(
      .NUM_WP(NUM_WP),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .CTRL_W(CTRL_W)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .bus_valid_i     (bus_valid_i),
      .bus_addr_i      (bus_addr_i),
      .bus_data_i      (bus_data_i),
      .bus_ctrl_i      (bus_ctrl_i),
      .bus_extern_i    (bus_extern_i),
      .ext_halt_i      (ext_halt_i),
      .bs_valid_s1_o   (bs_valid_s1_o),
      .bs_ext_halt_s1_o(bs_ext_halt_s1_o),
      .bs_addr_s1_o    (bs_addr_s1_o),
      .bs_data_s1_o    (bs_data_s1_o),
      .bs_ctrl_s1_o    (bs_ctrl_s1_o),
      .bs_extern_s1_o  (bs_extern_s1_o)
  );

  // Inputs at the previous edge.
  reg              fv_started_q;
  reg              fv_rst_n_prev_q;
  reg              fv_valid_prev_q;
  reg              fv_ext_halt_prev_q;
  reg [ADDR_W-1:0] fv_addr_prev_q;
  reg [DATA_W-1:0] fv_data_prev_q;
  reg [CTRL_W-1:0] fv_ctrl_prev_q;
  reg [NUM_WP-1:0] fv_extern_prev_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q       <= 1'b1;
    fv_rst_n_prev_q    <= rst_ni;
    fv_valid_prev_q    <= bus_valid_i;
    fv_ext_halt_prev_q <= ext_halt_i;
    fv_addr_prev_q     <= bus_addr_i;
    fv_data_prev_q     <= bus_data_i;
    fv_ctrl_prev_q     <= bus_ctrl_i;
    fv_extern_prev_q   <= bus_extern_i;
  end

  // Assumption: power-on, rst_ni is low on the first clock (no initial values); the bus,
  // ext_halt_i and rst_ni are free afterwards.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
  end

  // Concurrent twins in iw_bus_sample_chk: a_valid_reset, a_valid_follows,
  // a_ext_halt_follows, a_addr_follows, a_data_follows, a_ctrl_follows, a_extern_follows.
  always @(*) begin
    // Valid and the sampled ext_halt_i are 0 in reset.
    if (!rst_ni) begin
      fv_a_valid_reset : assert (!bs_valid_s1_o && !bs_ext_halt_s1_o);
    end
    if (fv_started_q && rst_ni && fv_rst_n_prev_q) begin
      // ext_halt_i is registered on the same edge as the bus cycle.
      fv_a_valid_follows : assert (bs_valid_s1_o == fv_valid_prev_q);
      fv_a_ext_halt_follows : assert (bs_ext_halt_s1_o == fv_ext_halt_prev_q);
    end
    // The data flops load on every edge, in reset too.
    if (fv_started_q) begin
      fv_a_addr_follows : assert (bs_addr_s1_o == fv_addr_prev_q);
      fv_a_data_follows : assert (bs_data_s1_o == fv_data_prev_q);
      fv_a_ctrl_follows : assert (bs_ctrl_s1_o == fv_ctrl_prev_q);
      fv_a_extern_follows : assert (bs_extern_s1_o == fv_extern_prev_q);
    end
  end

  // Reachability: a sampled cycle, a sampled external halt with the bus idle, both on one
  // edge, and a cycle dropped by a reset.
  always @(*) begin
    fv_c_valid : cover (fv_started_q && rst_ni && bs_valid_s1_o);
    fv_c_ext_halt_idle : cover (fv_started_q && rst_ni && bs_ext_halt_s1_o && !bs_valid_s1_o);
    fv_c_ext_halt_with_cycle : cover (fv_started_q && rst_ni && bs_ext_halt_s1_o && bs_valid_s1_o);
    fv_c_reset_drops : cover (fv_started_q && !rst_ni && fv_rst_n_prev_q && fv_valid_prev_q);
  end

endmodule
