// imp-watch formal wrapper for iw_spi_port: an access is committed only for a valid
// frame (exactly 40 bits, leading 00), once per synchronized CS_n-high period; the
// response changes only after a commit; the frame reset follows a commit for one clock.
module iw_spi_port_fv (
    input wire        clk_i,
    input wire        rst_ni,
    input wire        spi_cs_ni,
    input wire [39:0] ss_frame_i,
    input wire [ 5:0] ss_count_i,
    input wire        ha_spi_grant_i,
    input wire [31:0] dr_rdata_i
);
  `include "imp_watch_defs.vh"

  wire        spi_frame_rst_no;
  wire [39:0] sp_rsp_o;
  wire        sp_req_o;
  wire        sp_write_o;
  wire [ 4:0] sp_addr_o;
  wire [31:0] sp_wdata_o;
  wire        sp_frame_active_o;
  wire        sp_frame_err_o;

  // iw_sync is read as its formal model (iw_sync_fv.sv): a change of CS_n arrives after
  // two or three edges, at the model's free choice.
  iw_spi_port u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .test_mode_i      (1'b0),
      .spi_cs_ni        (spi_cs_ni),
      .ss_frame_i       (ss_frame_i),
      .ss_count_i       (ss_count_i),
      .ha_spi_grant_i   (ha_spi_grant_i),
      .dr_rdata_i       (dr_rdata_i),
      .spi_frame_rst_no (spi_frame_rst_no),
      .sp_rsp_o         (sp_rsp_o),
      .sp_req_o         (sp_req_o),
      .sp_write_o       (sp_write_o),
      .sp_addr_o        (sp_addr_o),
      .sp_wdata_o       (sp_wdata_o),
      .sp_frame_active_o(sp_frame_active_o),
      .sp_frame_err_o   (sp_frame_err_o)
  );

  wire        fv_cs_sync = u_dut.sp_cs_sync;
  wire        fv_commit = sp_req_o || sp_frame_err_o;
  // The specification's frame rule, on the frame and count as they stand.
  wire        fv_valid = (ss_count_i == 6'd40) && (ss_frame_i[39:38] == 2'b00);

  // Values at the previous edges, and the observer of commits per CS_n-high period.
  reg         fv_started_q;
  reg         fv_rst_n_prev_q;
  reg         fv_rst_n_prev2_q;
  reg         fv_cs_sync_prev_q;
  reg         fv_commit_prev_q;
  reg         fv_commit_prev2_q;
  reg         fv_commit_prev3_q;
  reg         fv_rst_n_prev3_q;
  reg         fv_cs_prev_q;
  reg  [ 1:0] fv_cs_low_run_q;
  reg         fv_cs_clean_q;
  reg         fv_cs_clean_prev_q;
  reg         fv_cs_clean_prev2_q;
  reg         fv_cs_clean_prev3_q;
  reg         fv_frame_rst_n_prev_q;
  reg         fv_frame_rst_n_prev2_q;
  reg  [39:0] fv_rsp_prev_q;
  reg         fv_committed_q;
  initial fv_started_q = 1'b0;
  always @(posedge clk_i) begin
    fv_started_q      <= 1'b1;
    fv_rst_n_prev_q   <= rst_ni;
    fv_rst_n_prev2_q  <= fv_rst_n_prev_q;
    fv_cs_sync_prev_q <= fv_cs_sync;
    fv_commit_prev_q  <= fv_commit;
    fv_commit_prev2_q <= fv_commit_prev_q;
    fv_commit_prev3_q <= fv_commit_prev2_q;
    fv_rst_n_prev3_q  <= fv_rst_n_prev2_q;
    // The CS_n pin as the minimum-timing rule has it: high since a rise that followed
    // at least three clocks low, longer than the synchronizer can still show.
    fv_cs_prev_q      <= spi_cs_ni;
    if (spi_cs_ni) begin
      fv_cs_low_run_q <= 2'd0;
    end else if (fv_cs_low_run_q != 2'd3) begin
      fv_cs_low_run_q <= fv_cs_low_run_q + 2'd1;
    end
    if (!spi_cs_ni) begin
      fv_cs_clean_q <= 1'b0;
    end else if (!fv_cs_prev_q) begin
      fv_cs_clean_q <= (fv_cs_low_run_q == 2'd3);
    end
    fv_cs_clean_prev_q     <= fv_cs_clean_q;
    fv_cs_clean_prev2_q    <= fv_cs_clean_prev_q;
    fv_cs_clean_prev3_q    <= fv_cs_clean_prev2_q;
    fv_frame_rst_n_prev_q  <= spi_frame_rst_no;
    fv_frame_rst_n_prev2_q <= fv_frame_rst_n_prev_q;
    fv_rsp_prev_q          <= sp_rsp_o;
    // Set by a commit, cleared while the synchronized CS_n is low (a frame in progress).
    fv_committed_q         <= fv_cs_sync && (fv_committed_q || fv_commit);
  end
  wire fv_live = fv_started_q && rst_ni && fv_rst_n_prev_q;
  // Due to end now: a frame reset that the commit three clocks ago asserted (released
  // before it), with CS_n cleanly high from before that commit up to the last clock.
  wire fv_one_clock_due = fv_rst_n_prev2_q && fv_rst_n_prev3_q && fv_commit_prev3_q &&
      fv_frame_rst_n_prev2_q && !fv_frame_rst_n_prev_q && fv_cs_clean_prev2_q &&
      fv_cs_clean_prev_q && fv_cs_clean_q;

  // Assumption: power-on, rst_ni is low on the first clock (no initial values). CS_n,
  // the frame, the count and the arbiter's answer are free on every clock: the frame
  // may change at any time and the arbiter may answer anything.
  always @(*) begin
    if (!fv_started_q) begin
      fv_m_start_in_reset : assume (!rst_ni);
    end
  end

  // Concurrent twins in iw_spi_port_chk: a_commit_only_valid, a_error_only_invalid,
  // a_every_rise_committed, a_one_commit_per_frame, a_response_only_on_commit,
  // a_frame_reset_after_commit, a_frame_reset_one_clock (unconditional there). The
  // frame reset in system reset and on the second edge after a commit have none.
  always @(*) begin
    // The frame reset is asserted during system reset.
    if (!rst_ni) begin
      fv_a_frame_rst_in_reset : assert (!spi_frame_rst_no);
    end
    if (fv_live) begin
      // An access is committed only for a valid frame, on the first clock the
      // synchronized CS_n is high; an invalid frame is dropped with a frame error.
      if (sp_req_o) begin
        fv_a_commit_only_valid : assert (fv_valid && fv_cs_sync && !fv_cs_sync_prev_q);
      end
      if (sp_frame_err_o) begin
        fv_a_error_only_invalid : assert (!fv_valid && fv_cs_sync && !fv_cs_sync_prev_q);
      end
      if (fv_cs_sync && !fv_cs_sync_prev_q) begin
        fv_a_every_rise_committed : assert (fv_commit);
      end
      // One commit per CS_n-high period; never while a frame is in progress.
      if (fv_commit) begin
        fv_a_one_commit_per_frame : assert (!fv_committed_q && !sp_frame_active_o);
      end
      // The response MISO sends changes only on the edge after a commit, so it is
      // static for the whole next frame.
      if (!fv_commit_prev_q) begin
        fv_a_rsp_only_after_commit : assert (sp_rsp_o == fv_rsp_prev_q);
      end
      // Out of system reset, the frame reset is asserted on the second edge after a
      // commit, and only then.
      if (fv_rst_n_prev2_q && fv_commit_prev2_q) begin
        fv_a_frame_rst_follows_commit : assert (!spi_frame_rst_no);
      end
      if (!spi_frame_rst_no && fv_frame_rst_n_prev_q && fv_rst_n_prev2_q) begin
        fv_a_frame_rst_after_commit : assert (fv_commit_prev2_q);
      end
      // It lasts one clock when CS_n stays cleanly high from its rise to the release,
      // as the minimum CS_n high time guarantees: the one clock presumes that minimum,
      // since the release must also fall while CS_n is high. After system reset no
      // length is given, so none is checked.
      if (fv_one_clock_due) begin
        fv_a_frame_rst_one_clock : assert (spi_frame_rst_no);
      end
      // Nor is the frame state held in reset otherwise while CS_n is cleanly high: with
      // no commit in the last three clocks it is released, after system reset too.
      if (fv_rst_n_prev2_q && fv_rst_n_prev3_q && fv_cs_clean_prev3_q && fv_cs_clean_prev2_q &&
          fv_cs_clean_prev_q && fv_cs_clean_q && !fv_commit_prev_q && !fv_commit_prev2_q &&
          !fv_commit_prev3_q) begin
        fv_a_frame_rst_released : assert (spi_frame_rst_no);
      end
    end
  end

  // Reachability: a committed valid frame, a dropped one, a frame reset, and the end
  // of a frame reset under the minimum CS_n high time.
  always @(*) begin
    fv_c_commit : cover (fv_live && sp_req_o);
    fv_c_frame_err : cover (fv_live && sp_frame_err_o);
    fv_c_frame_rst : cover (fv_live && !spi_frame_rst_no);
    fv_c_frame_rst_ends : cover (fv_live && fv_one_clock_due);
  end

endmodule
