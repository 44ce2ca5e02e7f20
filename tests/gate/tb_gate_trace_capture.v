// Gate-level top-level test of imp_trace (defaults): a refused ARM, then two segments with
// a qualifier on A and C, BREAK and PIN triggers, pre/post counts, idle gaps past the
// timestamp's range; each closed segment's table and entries read back through the
// register port, one while capture goes on, against a model of "Capture step".
`timescale 1ns / 1ps
module tb_gate_trace_capture;
  localparam real TC_CLK_HALF = 1.0;
  localparam real TC_DRIVE = 0.5;
  localparam real TC_SAMPLE = 1.3;
  localparam real TC_TIMEOUT = 200000.0;
  localparam integer TC_MAX_POLLS = 4000;
  // Defaults ("Parameters"): DEPTH 2048, SEG_MAX 8, TS_W 8.
  localparam integer TC_DEPTH = 2048;
  localparam integer TC_SEG_MAX_LOG2 = 3;
  localparam integer TC_TS_MAX = 255;
  // Register addresses ("Register map").
  localparam [7:0] TC_CONTROL = 8'h00;
  localparam [7:0] TC_CONFIG = 8'h01;
  localparam [7:0] TC_STATUS = 8'h02;
  localparam [7:0] TC_PRE = 8'h03;
  localparam [7:0] TC_POST = 8'h04;
  localparam [7:0] TC_TRIG_SEL = 8'h05;
  localparam [7:0] TC_QUAL_CTRL = 8'h06;
  localparam [7:0] TC_QUAL_ADDR = 8'h07;
  localparam [7:0] TC_QUAL_ADDR_MASK = 8'h08;
  localparam [7:0] TC_RD_PTR = 8'h10;
  localparam [7:0] TC_RD_DATA = 8'h11;
  localparam [7:0] TC_SEG_INFO = 8'h40;
  localparam [2:0] TC_IDLE = 3'd0;
  localparam [2:0] TC_PRE_STATE = 3'd1;
  localparam [2:0] TC_POST_STATE = 3'd2;
  localparam [2:0] TC_STOPPED = 3'd3;
  localparam [2:0] TC_FULL = 3'd4;
  // The run: two segments of 1024, RING 0, PRE 6, POST 4, BREAK and PIN enabled; a slot
  // qualifies when A is in 0x1000..0x1FFF and C[0] (nRW) is 1, the other C bits ignored.
  localparam [31:0] TC_BAD_CONFIG = 32'h0000_0004;
  localparam [31:0] TC_RUN_CONFIG = 32'h0000_0001;
  localparam [31:0] TC_RUN_PRE = 32'h0000_0006;
  localparam [31:0] TC_RUN_POST = 32'h0000_0004;
  localparam [31:0] TC_RUN_TRIG_SEL = 32'h0000_0011;
  localparam [31:0] TC_RUN_QUAL_CTRL = 32'h001E_0100;
  localparam [31:0] TC_RUN_QUAL_ADDR = 32'h0000_1000;
  localparam [31:0] TC_RUN_QUAL_MASK = 32'h0000_0FFF;
  // Bus schedule, in slots after the ARM: BREAK rises at slot 120 (a qualified slot),
  // then qualified slots 255, 256 and 300 clocks apart complete POST and close segment 0;
  // PIN is raised for slot 1050 (its trigger acts on slot 1051), qualified slots 1051,
  // 1054, 1058 and 1065 close segment 1 (BREAK rising at 1056, in POST) and the state is
  // FULL (BREAK rising again at 1200). WP0 pulses at slot 100 and is not enabled.
  localparam integer TC_SEG0_TRIG_SLOT = 120;
  localparam integer TC_SEG1_TRIG_SLOT = 1051;
  localparam integer TC_BUS_SLOTS = 1300;
  localparam integer TC_STOP_SLOTS = 32;

  reg         clk_i;
  reg         rst_ni;
  reg         bus_valid_i;
  reg  [31:0] bus_addr_i;
  reg  [31:0] bus_data_i;
  reg  [ 4:0] bus_ctrl_i;
  reg         trig_break_i;
  reg  [ 2:0] trig_wp_i;
  reg         trig_pin_i;
  reg         reg_valid_i;
  reg         reg_write_i;
  reg  [ 7:0] reg_addr_i;
  reg  [31:0] reg_wdata_i;
  wire [31:0] reg_rdata_o;

  // The netlist is mapped with the default parameters and has none.
  imp_trace u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .test_mode_i (1'b0),
      .bus_valid_i (bus_valid_i),
      .bus_addr_i  (bus_addr_i),
      .bus_data_i  (bus_data_i),
      .bus_ctrl_i  (bus_ctrl_i),
      .trig_break_i(trig_break_i),
      .trig_wp_i   (trig_wp_i),
      .trig_pin_i  (trig_pin_i),
      .reg_valid_i (reg_valid_i),
      .reg_write_i (reg_write_i),
      .reg_addr_i  (reg_addr_i),
      .reg_wdata_i (reg_wdata_i),
      .reg_rdata_o (reg_rdata_o)
  );

  always #(TC_CLK_HALF) clk_i = ~clk_i;

  integer tc_errors;
  integer tc_checks;
  integer tc_entries;
  integer tc_seed;

  initial begin
    #(TC_TIMEOUT);
    $display("FAIL gate_trace_capture: time-out at %0t ps", $time);
    $finish;
  end

  task tc_expect;
    input [8*48-1:0] what;
    input [31:0] got;
    input [31:0] expected;
    begin
      tc_checks = tc_checks + 1;
      if (got !== expected) begin
        if (tc_errors < 30) begin
          $display("FAIL %0s: read %h, expected %h, at %0t ps", what, got, expected, $time);
        end
        tc_errors = tc_errors + 1;
      end
    end
  endtask

  // ---- Bus schedule ----------------------------------------------------------------------
  // tc_bus_slot is the schedule index of the cycle on the pins (-1 when none is driven);
  // the model records it with each stored entry.
  reg     tc_bus_run;
  // The second run's schedule: valid cycles at its slots 3 and 9 only.
  reg     tc_stop_run;
  integer tc_stop_next;
  integer tc_bus_next;
  integer tc_bus_slot;

  task tc_cycle;
    input valid;
    input in_window;
    input nrw;
    input [31:0] random_bits;
    begin
      bus_valid_i = valid;
      bus_addr_i  = {in_window ? 20'h00001 : 20'h00005, random_bits[23:12]};
      bus_ctrl_i  = {random_bits[8:5], nrw};
    end
  endtask

  task tc_drive_slot;
    input integer slot;
    reg [31:0] random_bits;
    begin
      random_bits = $random(tc_seed);
      bus_data_i = $random(tc_seed);
      tc_bus_slot = slot;
      trig_break_i = (slot >= 120 && slot < 130) || (slot >= 1056 && slot < 1058) ||
          (slot >= 1200 && slot < 1203);
      trig_wp_i = (slot == 100) ? 3'b001 : 3'b000;
      trig_pin_i = (slot >= 1050);
      if (slot == 120 || slot == 375 || slot == 631 || slot == 931 || slot == 1051 ||
          slot == 1054 || slot == 1058 || slot == 1065) begin
        // Qualified: A in the window, nRW 1.
        tc_cycle(1'b1, 1'b1, 1'b1, random_bits);
      end else if (slot < 60 || (slot >= 90 && slot < 110) || (slot >= 112 && slot < 120) ||
                   (slot >= 932 && slot < 1051) || (slot >= 1070 && slot < 1300)) begin
        // Random: valid 3 of 4, A in the window 3 of 4, nRW 1 3 of 4.
        tc_cycle(random_bits[1:0] != 2'b00, random_bits[3:2] != 2'b00, random_bits[10:9] != 2'b00,
                 random_bits);
      end else if ((slot > 120 && slot < 931) || (slot > 1051 && slot < 1070)) begin
        // Rejected by the qualifier (A outside the window, or nRW 0), valid 1 of 4.
        tc_cycle(random_bits[4:3] == 2'b00, random_bits[2], ~random_bits[2], random_bits);
      end else begin
        tc_cycle(1'b0, 1'b0, 1'b0, random_bits);
      end
    end
  endtask

  // The cycle of slot k is driven a drive delay after the edge before it.
  always @(posedge clk_i) begin
    #(TC_DRIVE);
    if (tc_bus_run && tc_bus_next < TC_BUS_SLOTS) begin
      tc_drive_slot(tc_bus_next);
      tc_bus_next = tc_bus_next + 1;
    end else if (tc_stop_run && tc_stop_next < TC_STOP_SLOTS) begin
      tc_cycle(tc_stop_next == 3 || tc_stop_next == 9, $random(tc_seed), $random(tc_seed), $random(
               tc_seed));
      bus_data_i   = $random(tc_seed);
      tc_bus_slot  = tc_stop_next;
      trig_break_i = 1'b0;
      trig_wp_i    = 3'b000;
      tc_stop_next = tc_stop_next + 1;
    end else begin
      bus_valid_i  = 1'b0;
      trig_break_i = 1'b0;
      trig_wp_i    = 3'b000;
      tc_bus_slot  = -1;
    end
  end

  // ---- Model of the registers and the capture step ------------------------------------
  // Written from "Capture step", "Trigger", "Qualifier" and "Register map". It runs the
  // step of slot N on edge N with the pins sampled there: a register write landing on N
  // acts on slot N and a CONTROL command in slot N's step, before the slot.
  reg     [ 3:0] m_seg_log2;
  reg            m_ring;
  reg     [15:0] m_pre;
  reg     [15:0] m_post;
  reg     [ 4:0] m_trig_sel;
  reg            m_qual_all;
  reg     [ 4:0] m_qual_cval;
  reg     [ 4:0] m_qual_cmask;
  reg     [31:0] m_qual_addr;
  reg     [31:0] m_qual_mask;
  reg     [ 2:0] m_state;
  integer        m_cur;
  integer        m_off;
  integer        m_pre_cnt;
  integer        m_post_cnt;
  integer        m_trig_off;
  integer        m_pre_valid;
  integer        m_dist;
  reg            m_dist_gap;
  integer        m_wk_segs;
  integer        m_wk_len;
  integer        m_wk_pre;
  integer        m_wk_post;
  reg            m_wk_ring;
  reg            m_cfg_err;
  reg            m_missed;
  reg            m_prev_break;
  reg     [ 2:0] m_prev_wp;
  // PIN through two flops: the first flop's sample, and the synchronized level of the
  // previous slot.
  reg            m_pin_s1;
  reg            m_pin_prev;
  reg            m_tb_closed   [        0:15];
  reg            m_tb_triggered[        0:15];
  integer        m_tb_trig_off [        0:15];
  integer        m_tb_pre_valid[        0:15];
  integer        m_tb_post_done[        0:15];
  reg     [31:0] m_ram_a       [0:TC_DEPTH-1];
  reg     [31:0] m_ram_d       [0:TC_DEPTH-1];
  reg     [ 4:0] m_ram_c       [0:TC_DEPTH-1];
  integer        m_ram_delta   [0:TC_DEPTH-1];
  reg            m_ram_gap     [0:TC_DEPTH-1];
  integer        m_ram_slot    [0:TC_DEPTH-1];
  // Slot of each segment's trigger, for the report.
  integer        m_trig_slot   [        0:15];
  integer        m_index;

  task m_clear_table;
    begin
      for (m_index = 0; m_index < 16; m_index = m_index + 1) begin
        m_tb_closed[m_index]    = 1'b0;
        m_tb_triggered[m_index] = 1'b0;
        m_tb_trig_off[m_index]  = 0;
        m_tb_pre_valid[m_index] = 0;
        m_tb_post_done[m_index] = 0;
      end
    end
  endtask

  task m_open;
    input integer seg;
    begin
      m_cur               = seg;
      m_tb_closed[seg]    = 1'b0;
      m_tb_triggered[seg] = 1'b0;
      m_tb_trig_off[seg]  = 0;
      m_tb_pre_valid[seg] = 0;
      m_tb_post_done[seg] = 0;
      m_off               = 0;
      m_pre_cnt           = 0;
      m_post_cnt          = 0;
    end
  endtask

  task m_close;
    input integer seg;
    input triggered;
    input integer trig_off;
    input integer pre_valid;
    input integer post_done;
    begin
      m_tb_closed[seg]    = 1'b1;
      m_tb_triggered[seg] = triggered;
      m_tb_trig_off[seg]  = trig_off;
      m_tb_pre_valid[seg] = pre_valid;
      m_tb_post_done[seg] = post_done;
    end
  endtask

  task m_advance;
    begin
      if (m_wk_ring) begin
        m_open((m_cur + 1) % m_wk_segs);
        m_state = TC_PRE_STATE;
      end else if (m_cur + 1 < m_wk_segs) begin
        m_open(m_cur + 1);
        m_state = TC_PRE_STATE;
      end else begin
        m_state = TC_FULL;
      end
    end
  endtask

  function m_qualifies;
    input [31:0] addr;
    input [4:0] ctrl;
    begin
      m_qualifies = m_qual_all || ((((addr ^ m_qual_addr) & ~m_qual_mask) == 32'h0) &&
                                   (((ctrl ^ m_qual_cval) & ~m_qual_cmask) == 5'h0));
    end
  endfunction

  reg     [2:0] m_cmd;
  reg           m_trigger;
  reg           m_stored;
  reg           m_pin_level;
  reg     [4:0] m_rise;
  integer       m_len_now;
  integer       m_addr;
  localparam [2:0] M_NONE = 3'd0;
  localparam [2:0] M_ARM = 3'd1;
  localparam [2:0] M_STOP = 3'd2;
  localparam [2:0] M_REARM = 3'd3;
  localparam [2:0] M_TRIG = 3'd4;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_seg_log2   = 4'd0;
      m_ring       = 1'b0;
      m_pre        = 16'd0;
      m_post       = 16'd0;
      m_trig_sel   = 5'd0;
      m_qual_all   = 1'b1;
      m_qual_cval  = 5'd0;
      m_qual_cmask = 5'd0;
      m_qual_addr  = 32'h0;
      m_qual_mask  = 32'h0;
      m_state      = TC_IDLE;
      m_cur        = 0;
      m_off        = 0;
      m_pre_cnt    = 0;
      m_post_cnt   = 0;
      m_trig_off   = 0;
      m_pre_valid  = 0;
      m_dist       = 0;
      m_dist_gap   = 1'b0;
      m_wk_segs    = 1;
      m_wk_len     = TC_DEPTH;
      m_wk_pre     = 0;
      m_wk_post    = 0;
      m_wk_ring    = 1'b0;
      m_cfg_err    = 1'b0;
      m_missed     = 1'b0;
      m_prev_break = 1'b0;
      m_prev_wp    = 3'b000;
      m_pin_s1     = 1'b0;
      m_pin_prev   = 1'b0;
      m_clear_table;
    end else begin
      // Register writes landing on this edge.
      m_cmd = M_NONE;
      if (reg_valid_i === 1'b1 && reg_write_i === 1'b1) begin
        case (reg_addr_i)
          TC_CONTROL: begin
            if (reg_wdata_i[0]) m_cmd = M_ARM;
            else if (reg_wdata_i[1]) m_cmd = M_STOP;
            else if (reg_wdata_i[2]) m_cmd = M_REARM;
            else if (reg_wdata_i[3]) m_cmd = M_TRIG;
          end
          TC_CONFIG: begin
            m_seg_log2 = reg_wdata_i[3:0];
            m_ring     = reg_wdata_i[8];
          end
          TC_STATUS: begin
            if (reg_wdata_i[3]) m_cfg_err = 1'b0;
            if (reg_wdata_i[4]) m_missed = 1'b0;
          end
          TC_PRE:            m_pre = reg_wdata_i[15:0];
          TC_POST:           m_post = reg_wdata_i[15:0];
          TC_TRIG_SEL:       m_trig_sel = reg_wdata_i[4:0];
          TC_QUAL_CTRL: begin
            m_qual_all   = reg_wdata_i[0];
            m_qual_cval  = reg_wdata_i[12:8];
            m_qual_cmask = reg_wdata_i[20:16];
          end
          TC_QUAL_ADDR:      m_qual_addr = reg_wdata_i;
          TC_QUAL_ADDR_MASK: m_qual_mask = reg_wdata_i;
          default:           ;
        endcase
      end
      // Trigger sources: each one's edge at this slot.
      m_pin_level = m_pin_s1;
      m_rise = {m_pin_level & ~m_pin_prev, trig_wp_i & ~m_prev_wp, trig_break_i & ~m_prev_break};
      m_trigger = |(m_rise & m_trig_sel);
      m_prev_break = trig_break_i;
      m_prev_wp = trig_wp_i;
      m_pin_prev = m_pin_level;
      m_pin_s1 = trig_pin_i;
      // 1. command.
      case (m_cmd)
        M_ARM: begin
          if (m_seg_log2 <= TC_SEG_MAX_LOG2 && m_pre + m_post <= (TC_DEPTH >> m_seg_log2) &&
              !(m_ring && m_seg_log2 == 4'd0)) begin
            m_clear_table;
            m_wk_segs = 1 << m_seg_log2;
            m_wk_len  = TC_DEPTH >> m_seg_log2;
            m_wk_pre  = m_pre;
            m_wk_post = m_post;
            m_wk_ring = m_ring;
            m_open(0);
            m_state    = TC_PRE_STATE;
            m_dist     = 0;
            m_dist_gap = 1'b0;
          end else begin
            m_cfg_err = 1'b1;
          end
        end
        M_STOP: begin
          if (m_state == TC_PRE_STATE) begin
            m_close(m_cur, 1'b0, m_off, m_pre_cnt, 0);
            m_state = TC_STOPPED;
          end else if (m_state == TC_POST_STATE) begin
            m_close(m_cur, 1'b1, m_trig_off, m_pre_valid, m_post_cnt);
            m_state = TC_STOPPED;
          end
        end
        M_REARM: begin
          if (m_state == TC_STOPPED) begin
            m_advance;
            m_dist     = 0;
            m_dist_gap = 1'b0;
          end
        end
        M_TRIG:  m_trigger = 1'b1;
        default: ;
      endcase
      // 2. trigger of this slot.
      if (m_trigger) begin
        if (m_state == TC_POST_STATE || m_state == TC_FULL) begin
          m_missed = 1'b1;
        end else if (m_state == TC_PRE_STATE) begin
          m_trig_off         = m_off;
          m_pre_valid        = m_pre_cnt;
          m_trig_slot[m_cur] = tc_bus_slot;
          if (m_wk_post == 0) begin
            m_close(m_cur, 1'b1, m_trig_off, m_pre_valid, 0);
            m_advance;
          end else begin
            m_state    = TC_POST_STATE;
            m_post_cnt = 0;
          end
        end
      end
      // 3. store.
      m_stored = 1'b0;
      if ((m_state == TC_PRE_STATE || m_state == TC_POST_STATE) && bus_valid_i === 1'b1 &&
          m_qualifies(
              bus_addr_i, bus_ctrl_i
          )) begin
        m_addr              = m_cur * m_wk_len + m_off;
        m_ram_a[m_addr]     = bus_addr_i;
        m_ram_d[m_addr]     = bus_data_i;
        m_ram_c[m_addr]     = bus_ctrl_i;
        m_ram_delta[m_addr] = m_dist;
        m_ram_gap[m_addr]   = m_dist_gap;
        m_ram_slot[m_addr]  = tc_bus_slot;
        m_off               = (m_off + 1) % m_wk_len;
        m_stored            = 1'b1;
        if (m_state == TC_PRE_STATE) begin
          if (m_pre_cnt + 1 < m_wk_pre) m_pre_cnt = m_pre_cnt + 1;
          else m_pre_cnt = m_wk_pre;
        end else begin
          m_post_cnt = m_post_cnt + 1;
          if (m_post_cnt == m_wk_post) begin
            m_close(m_cur, 1'b1, m_trig_off, m_pre_valid, m_wk_post);
            m_advance;
          end
        end
      end
      // 4. distance to the previous stored entry, saturating with the gap flag.
      if (m_stored) begin
        m_dist     = 1;
        m_dist_gap = 1'b0;
      end else if (m_dist == TC_TS_MAX) begin
        m_dist_gap = 1'b1;
      end else begin
        m_dist = m_dist + 1;
      end
    end
  end

  // ---- Register port -----------------------------------------------------------------------
  task tc_access;
    input write;
    input [7:0] addr;
    input [31:0] wdata;
    output [31:0] rdata;
    begin
      @(posedge clk_i);
      #(TC_DRIVE);
      reg_valid_i = 1'b1;
      reg_write_i = write;
      reg_addr_i  = addr;
      reg_wdata_i = write ? wdata : $random(tc_seed);
      #(TC_SAMPLE);
      rdata = reg_rdata_o;
    end
  endtask

  task tc_write;
    input [7:0] addr;
    input [31:0] wdata;
    reg [31:0] rdata;
    begin
      tc_access(1'b1, addr, wdata, rdata);
    end
  endtask

  task tc_read;
    input [7:0] addr;
    output [31:0] rdata;
    begin
      tc_access(1'b0, addr, 32'h0, rdata);
    end
  endtask

  task tc_idle;
    input integer clocks;
    begin
      repeat (clocks) begin
        @(posedge clk_i);
        #(TC_DRIVE);
        reg_valid_i = 1'b0;
        reg_write_i = 1'b0;
      end
    end
  endtask

  reg [8*48-1:0] tc_what;

  // STATUS from the model, with the window's READY and END as the caller knows them.
  function [31:0] tc_status;
    input rd_ready;
    input rd_end;
    reg     [15:0] closed;
    integer        seg;
    begin
      closed = 16'h0;
      for (seg = 0; seg < 8; seg = seg + 1) closed[seg] = m_tb_closed[seg];
      tc_status = {closed, 4'h0, m_cur[3:0], 1'b0, rd_end, rd_ready, m_missed, m_cfg_err, m_state};
    end
  endfunction

  // The table of segment seg from the model; both words 0 unless it is closed.
  task tc_check_table;
    input integer seg;
    reg [31:0] rdata;
    reg [31:0] info0;
    reg [31:0] info1;
    begin
      info0 = 32'h0;
      info1 = 32'h0;
      if (seg < 8 && m_tb_closed[seg]) begin
        info0 = {1'b1, m_tb_triggered[seg], 14'h0, m_tb_trig_off[seg][15:0]};
        info1 = {m_tb_pre_valid[seg][15:0], m_tb_post_done[seg][15:0]};
      end
      tc_read(TC_SEG_INFO + 2 * seg, rdata);
      $sformat(tc_what, "SEG_INFO0(%0d)", seg);
      tc_expect(tc_what, rdata, info0);
      tc_read(TC_SEG_INFO + 2 * seg + 1, rdata);
      $sformat(tc_what, "SEG_INFO1(%0d)", seg);
      tc_expect(tc_what, rdata, info1);
    end
  endtask

  // Polls RD_DATA until READY or END; a poll with neither reads 0.
  task tc_poll_word0;
    input [8*48-1:0] what;
    output [31:0] word0;
    integer polls;
    begin
      polls = 0;
      word0 = 32'h0;
      while (word0[31] !== 1'b1 && word0[30] !== 1'b1 && polls < TC_MAX_POLLS) begin
        tc_read(TC_RD_DATA, word0);
        polls = polls + 1;
        if (word0[31] !== 1'b1 && word0[30] !== 1'b1) tc_expect(what, word0, 32'h0);
      end
      if (polls >= TC_MAX_POLLS) begin
        $display("FAIL %0s: neither READY nor END after %0d reads", what, polls);
        tc_errors = tc_errors + 1;
      end
    end
  endtask

  // Reads every entry of segment seg, oldest first, word by word, against the model's
  // store at "Consequences"'s address, then one read past the end (END).
  task tc_read_segment;
    input integer seg;
    integer        index;
    integer        len;
    integer        addr;
    reg     [31:0] word0;
    reg     [31:0] rdata;
    begin
      len = m_tb_pre_valid[seg] + m_tb_post_done[seg];
      tc_write(TC_RD_PTR, {4'h0, seg[3:0], 24'h0});
      for (index = 0; index < len; index = index + 1) begin
        addr = seg * m_wk_len + ((m_tb_trig_off[seg] - m_tb_pre_valid[seg] + index + m_wk_len) %
                                 m_wk_len);
        $sformat(tc_what, "segment %0d entry %0d (slot %0d) word 0", seg, index, m_ram_slot[addr]);
        tc_poll_word0(tc_what, word0);
        tc_expect(tc_what, word0, {
                  1'b1, 1'b0, m_ram_gap[addr], 13'h0, m_ram_delta[addr][7:0], 3'h0, m_ram_c[addr]});
        tc_read(TC_RD_DATA, rdata);
        $sformat(tc_what, "segment %0d entry %0d (slot %0d) A", seg, index, m_ram_slot[addr]);
        tc_expect(tc_what, rdata, m_ram_a[addr]);
        tc_read(TC_RD_DATA, rdata);
        $sformat(tc_what, "segment %0d entry %0d (slot %0d) D", seg, index, m_ram_slot[addr]);
        tc_expect(tc_what, rdata, m_ram_d[addr]);
        tc_entries = tc_entries + 1;
      end
      $sformat(tc_what, "segment %0d past its %0d entries", seg, len);
      tc_poll_word0(tc_what, word0);
      tc_expect(tc_what, word0, 32'h4000_0000);
      tc_read(TC_RD_PTR, rdata);
      $sformat(tc_what, "RD_PTR after segment %0d", seg);
      tc_expect(tc_what, rdata, {4'h0, seg[3:0], 8'h0, len[15:0]});
    end
  endtask

  // The schedule's own consequences, worked out from "Capture step" for the slots it
  // drives, as a check of the model: entry PRE_VALID is the trigger slot, then the
  // listed post slots with their distances.
  task tc_check_schedule;
    input integer seg;
    input integer slot0;
    input integer slot1;
    input integer slot2;
    input integer slot3;
    input integer delta1;
    input integer delta2;
    input integer delta3;
    input gap1;
    input gap2;
    input gap3;
    integer addr;
    integer post;
    integer slot;
    integer delta;
    reg     gap;
    begin
      $sformat(tc_what, "model: segment %0d table", seg);
      tc_expect(tc_what, {
                m_tb_closed[seg],
                m_tb_triggered[seg],
                m_tb_pre_valid[seg][15:0],
                m_tb_post_done[seg][13:0]
                }, {1'b1, 1'b1, 16'd6, 14'd4});
      for (post = 0; post < 4; post = post + 1) begin
        addr = seg * m_wk_len + ((m_tb_trig_off[seg] + post) % m_wk_len);
        case (post)
          0: begin
            slot  = slot0;
            delta = m_ram_delta[addr];
            gap   = m_ram_gap[addr];
          end
          1: begin
            slot  = slot1;
            delta = delta1;
            gap   = gap1;
          end
          2: begin
            slot  = slot2;
            delta = delta2;
            gap   = gap2;
          end
          default: begin
            slot  = slot3;
            delta = delta3;
            gap   = gap3;
          end
        endcase
        $sformat(tc_what, "model: segment %0d post entry %0d slot, delta, gap", seg, post);
        tc_expect(tc_what, {m_ram_slot[addr][15:0], m_ram_delta[addr][14:0], m_ram_gap[addr]}, {
                  slot[15:0], delta[14:0], gap});
      end
    end
  endtask

  reg     [31:0] tc_rdata;
  integer        tc_seg;
  integer        tc_polls;
  integer        tc_addr;
  initial begin
    tc_errors    = 0;
    tc_checks    = 0;
    tc_entries   = 0;
    tc_seed      = 5;
    clk_i        = 1'b0;
    rst_ni       = 1'b0;
    tc_bus_run   = 1'b0;
    tc_stop_run  = 1'b0;
    tc_stop_next = 0;
    tc_bus_next  = 0;
    tc_bus_slot  = -1;
    bus_valid_i  = 1'b0;
    bus_addr_i   = 32'h0;
    bus_data_i   = 32'h0;
    bus_ctrl_i   = 5'h0;
    trig_break_i = 1'b0;
    trig_wp_i    = 3'b000;
    trig_pin_i   = 1'b0;
    reg_valid_i  = 1'b0;
    reg_write_i  = 1'b0;
    reg_addr_i   = 8'h0;
    reg_wdata_i  = 32'h0;
    for (tc_seg = 0; tc_seg < 16; tc_seg = tc_seg + 1) m_trig_slot[tc_seg] = -1;

    tc_idle(10);
    #(0.3);
    rst_ni = 1'b1;
    tc_idle(6);

    // A refused ARM: SEG_LOG2 4 is above log2(SEG_MAX); CFG_ERR is set, the state IDLE.
    tc_write(TC_CONFIG, TC_BAD_CONFIG);
    tc_write(TC_CONTROL, 32'h1);
    tc_idle(3);
    tc_read(TC_STATUS, tc_rdata);
    tc_expect("STATUS after the refused ARM", tc_rdata, tc_status(1'b0, 1'b1));

    // Configuration, read back.
    tc_write(TC_CONFIG, TC_RUN_CONFIG);
    tc_write(TC_PRE, TC_RUN_PRE);
    tc_write(TC_POST, TC_RUN_POST);
    tc_write(TC_TRIG_SEL, TC_RUN_TRIG_SEL);
    tc_write(TC_QUAL_CTRL, TC_RUN_QUAL_CTRL);
    tc_write(TC_QUAL_ADDR, TC_RUN_QUAL_ADDR);
    tc_write(TC_QUAL_ADDR_MASK, TC_RUN_QUAL_MASK);
    tc_read(TC_CONFIG, tc_rdata);
    tc_expect("CONFIG", tc_rdata, {23'h0, m_ring, 4'h0, m_seg_log2});
    tc_read(TC_PRE, tc_rdata);
    tc_expect("PRE", tc_rdata, {16'h0, m_pre});
    tc_read(TC_POST, tc_rdata);
    tc_expect("POST", tc_rdata, {16'h0, m_post});
    tc_read(TC_TRIG_SEL, tc_rdata);
    tc_expect("TRIG_SEL", tc_rdata, {27'h0, m_trig_sel});
    tc_read(TC_QUAL_CTRL, tc_rdata);
    tc_expect("QUAL_CTRL", tc_rdata, {11'h0, m_qual_cmask, 3'h0, m_qual_cval, 7'h0, m_qual_all});
    tc_read(TC_QUAL_ADDR, tc_rdata);
    tc_expect("QUAL_ADDR", tc_rdata, m_qual_addr);
    tc_read(TC_QUAL_ADDR_MASK, tc_rdata);
    tc_expect("QUAL_ADDR_MASK", tc_rdata, m_qual_mask);

    // ARM; the schedule's slot 0 is the slot after the ARM's landing edge.
    tc_write(TC_CONTROL, 32'h1);
    tc_bus_run = 1'b1;
    tc_idle(3);
    tc_read(TC_STATUS, tc_rdata);
    tc_expect("STATUS after the ARM", tc_rdata, tc_status(1'b0, 1'b1));

    // Segment 0 closed: its table, then its entries while segment 1 captures.
    tc_polls = 0;
    tc_rdata = 32'h0;
    while (tc_rdata[16] !== 1'b1 && tc_polls < 20 * TC_MAX_POLLS) begin
      tc_read(TC_STATUS, tc_rdata);
      tc_polls = tc_polls + 1;
    end
    if (tc_rdata[16] !== 1'b1) begin
      $display("FAIL segment 0 never closed (STATUS %h)", tc_rdata);
      tc_errors = tc_errors + 1;
    end
    if (m_state != TC_PRE_STATE || m_cur != 1) begin
      $display("FAIL model: not capturing into segment 1 when segment 0 closed");
      tc_errors = tc_errors + 1;
    end
    tc_check_table(0);
    tc_read_segment(0);
    // The read overlapped capture: segment 1 was still before its trigger when it ended.
    $display("segment 0 read back by schedule slot %0d", tc_bus_next);
    if (tc_bus_next >= TC_SEG1_TRIG_SLOT) begin
      $display("FAIL segment 0 read ended at slot %0d, after segment 1's trigger", tc_bus_next);
      tc_errors = tc_errors + 1;
    end

    // FULL: every table word, STATUS, then segment 1's entries.
    tc_polls = 0;
    tc_rdata = 32'h0;
    while (tc_rdata[2:0] !== TC_FULL && tc_polls < 20 * TC_MAX_POLLS) begin
      tc_read(TC_STATUS, tc_rdata);
      tc_polls = tc_polls + 1;
    end
    wait (tc_bus_next >= TC_BUS_SLOTS);
    tc_idle(4);
    tc_read(TC_STATUS, tc_rdata);
    tc_expect("STATUS in FULL", tc_rdata, tc_status(1'b0, 1'b1));
    for (tc_seg = 0; tc_seg < 16; tc_seg = tc_seg + 1) tc_check_table(tc_seg);
    tc_read_segment(1);
    tc_read(TC_STATUS, tc_rdata);
    tc_expect("STATUS at the end", tc_rdata, tc_status(1'b0, 1'b1));

    // The model against the schedule: BREAK's slot then 255, 256 and 300 clocks apart
    // (MAX = 255: gap 0, then 1 twice); PIN's slot then 3, 4 and 7 clocks apart.
    tc_check_schedule(0, TC_SEG0_TRIG_SLOT, 375, 631, 931, TC_TS_MAX, TC_TS_MAX, TC_TS_MAX, 1'b0,
                      1'b1, 1'b1);
    tc_check_schedule(1, TC_SEG1_TRIG_SLOT, 1054, 1058, 1065, 3, 4, 7, 1'b0, 1'b0, 1'b0);
    tc_expect("model: STATE, MISSED, CFG_ERR", {m_state, m_missed, m_cfg_err}, {TC_FULL, 1'b1, 1'b1
              });
    for (tc_seg = 0; tc_seg < 2; tc_seg = tc_seg + 1) begin
      $display("segment %0d: %0d entries, trigger at entry %0d (slot %0d), offset %0d", tc_seg,
               m_tb_pre_valid[tc_seg] + m_tb_post_done[tc_seg], m_tb_pre_valid[tc_seg],
               m_trig_slot[tc_seg], m_tb_trig_off[tc_seg]);
    end

    // A second run from FULL: one segment, qualifier ALL, stopped in PRE before its
    // pre-trigger window has filled; the first entry's delta counts from the ARM's edge.
    tc_write(TC_CONFIG, 32'h0);
    tc_write(TC_PRE, 32'h3);
    tc_write(TC_POST, 32'h2);
    tc_write(TC_QUAL_CTRL, 32'h1);
    tc_write(TC_TRIG_SEL, 32'h0);
    tc_write(TC_CONTROL, 32'h1);
    tc_stop_run = 1'b1;
    tc_idle(TC_STOP_SLOTS + 8);
    tc_write(TC_CONTROL, 32'h2);
    tc_idle(3);
    tc_read(TC_STATUS, tc_rdata);
    tc_expect("STATUS after STOP", tc_rdata, tc_status(1'b0, 1'b1));
    for (tc_seg = 0; tc_seg < 16; tc_seg = tc_seg + 1) tc_check_table(tc_seg);
    tc_read_segment(0);
    tc_read(TC_STATUS, tc_rdata);
    tc_expect("STATUS after the stopped segment", tc_rdata, tc_status(1'b0, 1'b1));
    // The model against that schedule: STOPPED, closed untriggered with slots 3 and 9,
    // 4 and 6 clocks after the ARM's edge and the previous entry.
    tc_expect(
        "model: stopped segment table", {
        m_state, m_tb_closed[0], m_tb_triggered[0], m_tb_pre_valid[0][12:0], m_tb_post_done[0][15:0]
        }, {TC_STOPPED, 1'b1, 1'b0, 13'd2, 16'd0});
    tc_addr = (m_tb_trig_off[0] + m_wk_len - 2) % m_wk_len;
    tc_expect("model: stopped segment entry 0 slot, delta, gap", {
              m_ram_slot[tc_addr][15:0], m_ram_delta[tc_addr][14:0], m_ram_gap[tc_addr]}, {
              16'd3, 15'd4, 1'b0});
    tc_addr = (m_tb_trig_off[0] + m_wk_len - 1) % m_wk_len;
    tc_expect("model: stopped segment entry 1 slot, delta, gap", {
              m_ram_slot[tc_addr][15:0], m_ram_delta[tc_addr][14:0], m_ram_gap[tc_addr]}, {
              16'd9, 15'd6, 1'b0});

    if (tc_entries != 22) begin
      $display("FAIL gate_trace_capture: %0d entries read, expected 22", tc_entries);
      tc_errors = tc_errors + 1;
    end
    if (tc_errors == 0) begin
      $display(
          "PASS gate_trace_capture: %0d entries of 3 closed segments in 2 runs and the table, %0d checks",
          tc_entries, tc_checks);
    end else begin
      $display("FAIL gate_trace_capture: %0d of %0d checks failed", tc_errors, tc_checks);
    end
    $finish;
  end
endmodule
