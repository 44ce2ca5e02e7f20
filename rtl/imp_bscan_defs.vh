// imp_bscan shared constants: instruction register, opcodes and parameter field widths.
// Included inside each module body, so it holds localparams only; the values are those
// of the boundary-scan specification, which is the authority where they differ.

// Every module includes the whole set and uses a part of it.
/* verilator lint_off UNUSEDPARAM */

// Instruction register: 4 bits, Capture-IR pattern, opcodes. Every other opcode is BYPASS.
localparam integer IB_IR_W = 4;
localparam [3:0] IB_IR_CAPTURE = 4'b0001;
localparam [3:0] IB_IR_EXTEST = 4'b0000;
localparam [3:0] IB_IR_SAMPLE = 4'b0011;
localparam [3:0] IB_IR_CLAMP = 4'b0101;
localparam [3:0] IB_IR_HIGHZ = 4'b0111;
localparam [3:0] IB_IR_IDCODE = 4'b1110;
localparam [3:0] IB_IR_BYPASS = 4'b1111;

// Width of one CHAIN_ORDER or OUT_EN_MAP field, and the longest chain it can name.
localparam integer IB_FIELD_W = 8;
localparam integer IB_LEN_MAX = 256;
// Largest number of cells of each kind.
localparam integer IB_NUM_MAX = 64;
/* verilator lint_on UNUSEDPARAM */
