// imp-watch shared constants: TAP states and opcodes, frame layouts, register map.
// Included inside each module body, so it holds localparams only; the layouts are
// those of the specification, which is the authority where they differ.

// Every module includes the whole set and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// TAP controller states, IEEE 1149.1 encoding.
localparam [3:0] IW_TAP_EXIT2_DR = 4'h0;
localparam [3:0] IW_TAP_EXIT1_DR = 4'h1;
localparam [3:0] IW_TAP_SHIFT_DR = 4'h2;
localparam [3:0] IW_TAP_PAUSE_DR = 4'h3;
localparam [3:0] IW_TAP_SELECT_IR = 4'h4;
localparam [3:0] IW_TAP_UPDATE_DR = 4'h5;
localparam [3:0] IW_TAP_CAPTURE_DR = 4'h6;
localparam [3:0] IW_TAP_SELECT_DR = 4'h7;
localparam [3:0] IW_TAP_EXIT2_IR = 4'h8;
localparam [3:0] IW_TAP_EXIT1_IR = 4'h9;
localparam [3:0] IW_TAP_SHIFT_IR = 4'hA;
localparam [3:0] IW_TAP_PAUSE_IR = 4'hB;
localparam [3:0] IW_TAP_RUN_IDLE = 4'hC;
localparam [3:0] IW_TAP_UPDATE_IR = 4'hD;
localparam [3:0] IW_TAP_CAPTURE_IR = 4'hE;
localparam [3:0] IW_TAP_RESET = 4'hF;

// Instruction register.
localparam integer IW_IR_W = 4;
localparam [3:0] IW_IR_CAPTURE = 4'b0001;
localparam [3:0] IW_IR_SCAN_N = 4'b0010;
localparam [3:0] IW_IR_INTEST = 4'b1100;
localparam [3:0] IW_IR_IDCODE = 4'b1110;
localparam [3:0] IW_IR_BYPASS = 4'b1111;

// Scan-chain select register and chain numbers.
localparam integer IW_SEL_W = 4;
localparam [3:0] IW_SEL_RESET = 4'd0;
localparam [3:0] IW_SEL_CAPTURE = 4'b1000;
localparam [3:0] IW_CHAIN_DEBUG = 4'd2;

// DR shift counter: saturates so that any count above the longest chain stays wrong.
localparam integer IW_DR_COUNT_W = 6;
localparam [5:0] IW_DR_COUNT_MAX = 6'd63;

// 38-bit access record {write, address[4:0], data[31:0]}, shared by JTAG and SPI.
localparam integer IW_REC_W = 38;
localparam integer IW_REC_DATA_W = 32;
localparam integer IW_REC_ADDR_W = 5;
localparam integer IW_REC_ADDR_LSB = 32;
localparam integer IW_REC_WRITE_BIT = 37;

// JTAG capture and response: {READY, address echo, read data}.
localparam integer IW_RSP_W = 37;
localparam integer IW_CAP_READY_BIT = 37;

// TCK-to-system payload: record plus access-valid and two error events.
localparam integer IW_PAY_W = 41;
localparam integer IW_PAY_ACCESS_BIT = 38;
localparam integer IW_PAY_LEN_ERR_BIT = 39;
localparam integer IW_PAY_OVERRUN_BIT = 40;

// SPI frame {0, 0, write, address, data} and response {BUSY, ERROR, DONE, address, data}.
localparam integer IW_SPI_FRAME_W = 40;
localparam integer IW_SPI_COUNT_W = 6;
localparam [5:0] IW_SPI_COUNT_MAX = 6'd41;
localparam integer IW_SPI_LEAD_HI_BIT = 39;
localparam integer IW_SPI_LEAD_LO_BIT = 38;
localparam integer IW_SPI_RSP_BUSY_BIT = 39;
localparam integer IW_SPI_RSP_ERROR_BIT = 38;
localparam integer IW_SPI_RSP_DONE_BIT = 37;

// Register map.
localparam integer IW_ADDR_W = 5;
localparam [4:0] IW_ADDR_CTRL = 5'h00;
localparam [4:0] IW_ADDR_STATUS = 5'h01;
localparam [4:0] IW_ADDR_CAUSE = 5'h02;
localparam [4:0] IW_ADDR_HIT_CTRL = 5'h03;
localparam [4:0] IW_ADDR_MBOX_CTRL = 5'h04;
localparam [4:0] IW_ADDR_MBOX_DATA = 5'h05;
localparam [4:0] IW_ADDR_HIT_ADDR = 5'h06;
localparam [4:0] IW_ADDR_HIT_DATA = 5'h07;
localparam [4:0] IW_ADDR_AUX_ADDR = 5'h0F;
localparam [4:0] IW_ADDR_AUX_DATA = 5'h17;
localparam [4:0] IW_ADDR_IDENT = 5'h1F;
localparam integer IW_WP_MAX = 3;

// Watchpoint register index, address bits [2:0] inside the watchpoint's block of eight.
localparam integer IW_WP_SEL_W = 3;
localparam [2:0] IW_WPR_ADDR_VALUE = 3'd0;
localparam [2:0] IW_WPR_ADDR_MASK = 3'd1;
localparam [2:0] IW_WPR_DATA_VALUE = 3'd2;
localparam [2:0] IW_WPR_DATA_MASK = 3'd3;
localparam [2:0] IW_WPR_CTRL_VALUE = 3'd4;
localparam [2:0] IW_WPR_CTRL_MASK = 3'd5;
localparam [2:0] IW_WPR_PASS = 3'd6;

// Debug control register.
localparam integer IW_CTRL_W = 6;
localparam integer IW_CTRL_DBGACK = 0;
localparam integer IW_CTRL_DBGRQ = 1;
localparam integer IW_CTRL_INTDIS = 2;
localparam integer IW_CTRL_SBZ = 3;
localparam integer IW_CTRL_MON_EN = 4;
localparam integer IW_CTRL_DISABLE = 5;
localparam [5:0] IW_CTRL_WRITABLE = 6'b110111;

// Debug status register; bits 7:4 are sticky, write-one-to-clear.
localparam integer IW_STAT_DBGACK = 0;
localparam integer IW_STAT_DBGRQ = 1;
localparam integer IW_STAT_IFEN = 2;
localparam integer IW_STAT_HALTED = 3;
localparam integer IW_STAT_JTAG_LEN = 4;
localparam integer IW_STAT_JTAG_OVERRUN = 5;
localparam integer IW_STAT_SPI_FRAME = 6;
localparam integer IW_STAT_SPI_BUSY = 7;

// Halt-cause register, write-one-to-clear.
localparam integer IW_CAUSE_WP_LSB = 0;
localparam integer IW_CAUSE_REQ = 3;
localparam integer IW_CAUSE_EXT = 4;
localparam integer IW_CAUSE_MON_LSB = 8;

// Hit capture control word.
localparam integer IW_HIT_CTRL_LSB = 0;
localparam integer IW_HIT_EXTERN_LSB = 8;
localparam integer IW_HIT_WP_LSB = 16;
localparam integer IW_HIT_EXT = 19;
localparam integer IW_HIT_VALID = 31;

// Mailbox control; bits 3:2 are sticky, write-one-to-clear.
localparam integer IW_MBOX_H2C_FULL = 0;
localparam integer IW_MBOX_C2H_FULL = 1;
localparam integer IW_MBOX_H2C_OVERFLOW = 2;
localparam integer IW_MBOX_C2H_EMPTY_READ = 3;

// Identification register.
localparam [7:0] IW_VERSION = 8'h02;
localparam integer IW_IDENT_NUM_WP_LSB = 8;
localparam integer IW_IDENT_EXT_BSCAN = 16;

// Auxiliary register port: AUX_ADDR holds the index and the auto-increment bit.
localparam integer IW_AUX_INDEX_W = 8;
localparam integer IW_AUX_AUTOINC = 31;

// Bus control bits, in bus_ctrl_i and in the low bits of the control value and mask.
localparam integer IW_BUS_NRW = 0;
localparam integer IW_BUS_MAS_LSB = 1;
localparam integer IW_BUS_NOPC = 3;
localparam integer IW_BUS_NTRANS = 4;

// Watchpoint control value and mask layout.
localparam integer IW_WPC_EXTERN = 5;
localparam integer IW_WPC_CHAIN = 6;
localparam integer IW_WPC_RANGE = 7;
localparam integer IW_WPC_ENABLE = 8;
localparam integer IW_WPC_ADDR_MODE_LSB = 9;
localparam integer IW_WPC_ACTION_LSB = 11;
// Compared control bits {RANGE, CHAIN, EXTERN, C[4:0]}: control value and mask bits 7:0.
localparam integer IW_WPC_CMP_W = 8;

// Address compare modes (control value ADDR_MODE), masked bits cleared on both sides.
localparam integer IW_ADDR_MODE_W = 2;
localparam [1:0] IW_ADDR_MODE_EQ = 2'b00;
localparam [1:0] IW_ADDR_MODE_GE = 2'b01;
localparam [1:0] IW_ADDR_MODE_LT = 2'b10;
localparam [1:0] IW_ADDR_MODE_NE = 2'b11;

// Actions of a fire (control value ACTION).
localparam integer IW_ACTION_W = 2;
localparam [1:0] IW_ACTION_HALT = 2'b00;
localparam [1:0] IW_ACTION_MONITOR = 2'b01;
localparam [1:0] IW_ACTION_TRIGGER = 2'b10;
localparam [1:0] IW_ACTION_HALT_ALWAYS = 2'b11;

// Pass counter (watchpoint index 6).
localparam integer IW_PASS_W = 16;
/* verilator lint_on UNUSEDPARAM */
