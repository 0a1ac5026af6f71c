// Behaviour of one ASAP7 fakeram macro for gate-level simulation. Read data
// goes unknown after a write or an idle cycle, as ldw_ram_1p promises nothing
// more, and unwritten words stay unknown.
module ldw_fakeram_model #(
    parameter int WORDS = 64,
    parameter int BITS = 32,
    localparam int ADDR_WIDTH = $clog2(WORDS)
) (
    input  logic                  clk,
    input  logic                  ce_in,
    input  logic                  we_in,
    input  logic [ADDR_WIDTH-1:0] addr_in,
    input  logic [      BITS-1:0] wd_in,
    output logic [      BITS-1:0] rd_out
);

  logic [BITS-1:0] memory[WORDS];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
