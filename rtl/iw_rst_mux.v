// imp-watch reset bypass cell: in scan test mode a reset that the block makes
// itself is replaced by the rst_ni pin, so a scan flow controls every asynchronous
// reset from a pin. test_mode_i is static: tied 0 in function.
module iw_rst_mux (
    input  wire test_mode_i,
    input  wire rst_ni,
    input  wire rst_func_ni,
    output wire rst_no
);
  `include "imp_watch_defs.vh"

  assign rst_no = test_mode_i ? rst_ni : rst_func_ni;

endmodule
