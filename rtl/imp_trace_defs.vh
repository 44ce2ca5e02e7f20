// imp_trace shared constants: register map, field positions, states and widths.
// Included inside each module body, so it holds localparams only; the layouts are
// those of the trace buffer specification, which is the authority where they differ.

// Every module includes the whole set and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// Bus cycle fields, in imp-watch's shape.
localparam integer IT_A_W = 32;
localparam integer IT_D_W = 32;
localparam integer IT_C_W = 5;

// Counts (PRE, POST, PRE_VALID, POST_DONE, TRIG_OFF, INDEX) and segment indices.
localparam integer IT_CNT_W = 16;
localparam integer IT_SEG_W = 4;
localparam integer IT_SEG_LIMIT = 16;

// Register map.
localparam integer IT_REG_ADDR_W = 8;
localparam [7:0] IT_ADDR_CONTROL = 8'h00;
localparam [7:0] IT_ADDR_CONFIG = 8'h01;
localparam [7:0] IT_ADDR_STATUS = 8'h02;
localparam [7:0] IT_ADDR_PRE = 8'h03;
localparam [7:0] IT_ADDR_POST = 8'h04;
localparam [7:0] IT_ADDR_TRIG_SEL = 8'h05;
localparam [7:0] IT_ADDR_QUAL_CTRL = 8'h06;
localparam [7:0] IT_ADDR_QUAL_ADDR = 8'h07;
localparam [7:0] IT_ADDR_QUAL_ADDR_MASK = 8'h08;
localparam [7:0] IT_ADDR_ID = 8'h0F;
localparam [7:0] IT_ADDR_RD_PTR = 8'h10;
localparam [7:0] IT_ADDR_RD_DATA = 8'h11;
// Segment table: 0x40 + 2s (SEG_INFO0) and 0x41 + 2s (SEG_INFO1), s < 16.
localparam [2:0] IT_ADDR_TABLE_TOP = 3'b010;

// CONTROL command bits.
localparam integer IT_CTL_ARM = 0;
localparam integer IT_CTL_STOP = 1;
localparam integer IT_CTL_REARM = 2;
localparam integer IT_CTL_TRIG = 3;

// CONFIG fields.
localparam integer IT_CFG_SEG_LOG2_LSB = 0;
localparam integer IT_CFG_SEG_LOG2_W = 4;
localparam integer IT_CFG_RING = 8;

// STATUS fields; bits 4:3 are sticky, write-one-to-clear.
localparam integer IT_STAT_STATE_LSB = 0;
localparam integer IT_STAT_CFG_ERR = 3;
localparam integer IT_STAT_MISSED = 4;
localparam integer IT_STAT_RD_READY = 5;
localparam integer IT_STAT_RD_END = 6;
localparam integer IT_STAT_CUR_SEG_LSB = 8;
localparam integer IT_STAT_CLOSED_LSB = 16;

// Capture states.
localparam integer IT_STATE_W = 3;
localparam [2:0] IT_ST_IDLE = 3'd0;
localparam [2:0] IT_ST_PRE = 3'd1;
localparam [2:0] IT_ST_POST = 3'd2;
localparam [2:0] IT_ST_STOPPED = 3'd3;
localparam [2:0] IT_ST_FULL = 3'd4;

// Trigger sources, in TRIG_SEL bit order: BREAK, WP0..WP2, PIN.
localparam integer IT_TRIG_WP_W = 3;
localparam integer IT_TRIG_SRC_W = 5;
localparam integer IT_TRIG_BREAK = 0;
localparam integer IT_TRIG_WP_LSB = 1;
localparam integer IT_TRIG_PIN = 4;

// QUAL_CTRL fields.
localparam integer IT_QUAL_ALL = 0;
localparam integer IT_QUAL_C_VALUE_LSB = 8;
localparam integer IT_QUAL_C_MASK_LSB = 16;

// ID fields.
localparam [7:0] IT_VERSION = 8'h01;
localparam integer IT_ID_DEPTH_LSB = 8;
localparam integer IT_ID_SEG_LSB = 16;
localparam integer IT_ID_TS_W_LSB = 24;

// RD_PTR fields.
localparam integer IT_PTR_INDEX_LSB = 0;
localparam integer IT_PTR_SEG_LSB = 24;

// RD_DATA word 0 fields, and the word index of the window.
localparam integer IT_WORD0_READY = 31;
localparam integer IT_WORD0_END = 30;
localparam integer IT_WORD0_GAP = 29;
localparam integer IT_WORD0_DELTA_LSB = 8;
localparam integer IT_WORD0_C_LSB = 0;
localparam [1:0] IT_WORD_META = 2'd0;
localparam [1:0] IT_WORD_ADDR = 2'd1;
localparam [1:0] IT_WORD_DATA = 2'd2;

// SEG_INFO0 and SEG_INFO1 fields.
localparam integer IT_SEG0_CLOSED = 31;
localparam integer IT_SEG0_TRIGGERED = 30;
localparam integer IT_SEG1_PRE_VALID_LSB = 16;
/* verilator lint_on UNUSEDPARAM */
