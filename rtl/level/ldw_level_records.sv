// Level record RAM. Each row holds the identity and the body of one record as
// two SECDED codewords side by side, identity in the low bits, so that a
// double error in one of them leaves the other readable. Read data and flags
// are registered and valid two cycles after the read, as in ldw_ram_secded.
module ldw_level_records
  import ldw_level_pkg::*;
  import ldw_secded_pkg::*;
#(
    parameter  int DEPTH           = 256,
    localparam int ADDR_WIDTH      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int IDENTITY_W      = $bits(level_identity_t),
    localparam int BODY_W          = $bits(level_body_t),
    localparam int IDENTITY_CODE_W = IDENTITY_W + ldw_secded_check_bits(IDENTITY_W),
    localparam int BODY_CODE_W     = BODY_W + ldw_secded_check_bits(BODY_W),
    localparam int ROW_W           = IDENTITY_CODE_W + BODY_CODE_W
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

  logic [IDENTITY_CODE_W-1:0] identity_code;
  logic [BODY_CODE_W-1:0] body_code;
  logic [ROW_W-1:0] read_row;
  level_identity_t identity_data;
  level_body_t body_data;
  logic [1:0] decoded_corrected;
  logic [1:0] decoded_uncorrectable;
  logic read_valid;

  ldw_secded_enc #(
      .DATA_WIDTH(IDENTITY_W)
  ) u_identity_encoder (
      .data    (wdata.identity),
      .codeword(identity_code)
  );

  ldw_secded_enc #(
      .DATA_WIDTH(BODY_W)
  ) u_body_encoder (
      .data    (wdata.body),
      .codeword(body_code)
  );

  ldw_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata({body_code, identity_code}),
      .rdata(read_row)
  );

  ldw_secded_dec #(
      .DATA_WIDTH(IDENTITY_W)
  ) u_identity_decoder (
      .codeword     (read_row[IDENTITY_CODE_W-1:0]),
      .data         (identity_data),
      .corrected    (decoded_corrected[CODE_IDENTITY]),
      .uncorrectable(decoded_uncorrectable[CODE_IDENTITY])
  );

  ldw_secded_dec #(
      .DATA_WIDTH(BODY_W)
  ) u_body_decoder (
      .codeword     (read_row[ROW_W-1:IDENTITY_CODE_W]),
      .data         (body_data),
      .corrected    (decoded_corrected[CODE_BODY]),
      .uncorrectable(decoded_uncorrectable[CODE_BODY])
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      corrected <= '0;
      uncorrectable <= '0;
    end else begin
      read_valid <= en && !we;
      corrected <= read_valid ? decoded_corrected : '0;
      uncorrectable <= read_valid ? decoded_uncorrectable : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      rdata <= '{body: body_data, identity: identity_data};
    end
  end

`ifndef SYNTHESIS

  // Backdoor, in row bits or in bits of one codeword
  function automatic logic [ROW_W-1:0] backdoor_read_row(input int unsigned address);
    return u_ram.backdoor_read(address);
  endfunction

  function automatic logic [IDENTITY_CODE_W-1:0] backdoor_read_identity(input int unsigned address);
    return u_ram.backdoor_read(address) [IDENTITY_CODE_W-1:0];
  endfunction

  function automatic logic [BODY_CODE_W-1:0] backdoor_read_body(input int unsigned address);
    return u_ram.backdoor_read(address) [ROW_W-1:IDENTITY_CODE_W];
  endfunction

  task automatic backdoor_write_row(input int unsigned address, input logic [ROW_W-1:0] row);
    u_ram.backdoor_write(address, row);
  endtask

  task automatic flip_bit(input int unsigned address, input int unsigned bit_index);
    u_ram.flip_bit(address, bit_index);
  endtask

  task automatic flip_identity_bit(input int unsigned address, input int unsigned bit_index);
    if (bit_index >= IDENTITY_CODE_W) begin
      $fatal(1, "%m: identity bit %0d beyond the codeword", bit_index);
    end
    u_ram.flip_bit(address, bit_index);
  endtask

  task automatic flip_body_bit(input int unsigned address, input int unsigned bit_index);
    if (bit_index >= BODY_CODE_W) begin
      $fatal(1, "%m: body bit %0d beyond the codeword", bit_index);
    end
    u_ram.flip_bit(address, IDENTITY_CODE_W + bit_index);
  endtask

`endif

endmodule
