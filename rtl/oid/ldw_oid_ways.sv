// Entry RAMs of both ways, one SECDED RAM per entry position, and the
// start-up clear that writes every row invalid before clear_done rises.
module ldw_oid_ways
  import ldw_pkg::*;
  import ldw_oid_pkg::*;
#(
    // The size parameter shadows the package full size on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int OID_ROWS = ldw_pkg::OID_ROWS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    output logic                                       clear_done,
    input  logic                                       read_en,
    input  oid_rows_t                                  read_rows,
    input  logic       [OID_WAYS-1:0][OID_ENTRIES-1:0] write_en,
    input  oid_rows_t                                  write_rows,
    input  oid_entry_t [OID_WAYS-1:0][OID_ENTRIES-1:0] write_data,
    output oid_entry_t [OID_WAYS-1:0][OID_ENTRIES-1:0] read_data,
    output logic       [OID_WAYS-1:0][OID_ENTRIES-1:0] corrected,
    output logic       [OID_WAYS-1:0][OID_ENTRIES-1:0] uncorrectable
);

  localparam int ADDR_W = (OID_ROWS > 1) ? $clog2(OID_ROWS) : 1;
  localparam logic [ADDR_W-1:0] LAST_ROW = ADDR_W'(OID_ROWS - 1);

  logic [ADDR_W-1:0] clear_row;
  logic              clearing;

  // Start-up clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_row  <= '0;
      clearing   <= 1'b1;
      clear_done <= 1'b0;
    end else if (clearing) begin
      clear_row <= clear_row + 1'b1;
      if (clear_row == LAST_ROW) begin
        clearing   <= 1'b0;
        clear_done <= 1'b1;
      end
    end
  end

  for (genvar w = 0; w < OID_WAYS; w++) begin : g_way
    for (genvar e = 0; e < OID_ENTRIES; e++) begin : g_entry
      logic                         ram_en;
      logic                         ram_we;
      logic       [     ADDR_W-1:0] ram_addr;
      oid_entry_t                   ram_wdata;
      logic       [OID_ENTRY_W-1:0] ram_rdata;

      // Nothing issues before clear_done, so the decide stage's write data is
      // already zero while we clear
      assign ram_we = clearing || write_en[w][e];
      assign ram_en = ram_we || read_en;
      assign ram_wdata = write_data[w][e];

      always_comb begin
        if (clearing) begin
          ram_addr = clear_row;
        end else if (write_en[w][e]) begin
          ram_addr = write_rows[w][ADDR_W-1:0];
        end else begin
          ram_addr = read_rows[w][ADDR_W-1:0];
        end
      end

      ldw_ram_secded #(
          .DEPTH          (OID_ROWS),
          .DATA_WIDTH     (OID_ENTRY_W),
          .REGISTER_OUTPUT(1'b1)
      ) u_ram (
          .clk          (clk),
          .rst_n        (rst_n),
          .en           (ram_en),
          .we           (ram_we),
          .addr         (ram_addr),
          .wdata        (ram_wdata),
          .rdata        (ram_rdata),
          .corrected    (corrected[w][e]),
          .uncorrectable(uncorrectable[w][e])
      );

      assign read_data[w][e] = ram_rdata;
    end
  end

endmodule
