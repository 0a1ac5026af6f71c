// Level record RAM stand-in for proofs in which read data and ECC flags are
// left free. Read it as a black box and cut it, because read_slang folds the
// constant outputs below into the logic before a cut point on the wires can act.
module ldw_level_records
  import ldw_level_pkg::*;
#(
    parameter  int DEPTH      = 256,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        en,
    input  logic                        we,
    input  logic       [ADDR_WIDTH-1:0] addr,
    input  level_row_t                  wdata,
    output level_row_t                  rdata,
    output logic       [           1:0] corrected,
    output logic       [           1:0] uncorrectable
);

  assign rdata = '0;
  assign corrected = '0;
  assign uncorrectable = '0;

endmodule
