// RAM stand-in for proofs in which read data and ECC flags are left free.
// Read it as a black box and cut it, because read_slang folds the constant
// outputs below into the logic before a cut point on the wires can act.
module ldw_ram_secded #(
    parameter int DEPTH = 256,
    parameter int DATA_WIDTH = 32,
    parameter bit REGISTER_OUTPUT = 1'b1,
    localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  en,
    input  logic                  we,
    input  logic [ADDR_WIDTH-1:0] addr,
    input  logic [DATA_WIDTH-1:0] wdata,
    output logic [DATA_WIDTH-1:0] rdata,
    output logic                  corrected,
    output logic                  uncorrectable
);

  assign rdata = '0;
  assign corrected = 1'b0;
  assign uncorrectable = 1'b0;

endmodule
