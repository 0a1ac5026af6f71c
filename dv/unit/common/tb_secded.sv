// Every single and double bit error at every SECDED data width in use
module tb_secded
  import tb_secded_ref_pkg::*;
#(
    parameter int WIDTH_COUNT = 9,
    parameter int DATA_WIDTHS[WIDTH_COUNT] = '{37, 40, 44, 33, 64, 144, 138, 128, 150},
    parameter int PATTERNS = 6,
    parameter int TRIPLES = 2000
);

  localparam int WATCHDOG_CYCLES = 200_000;
  localparam int REPORT_LIMIT = 10;

  logic                   clk;
  logic [WIDTH_COUNT-1:0] done;
  int                     errors[WIDTH_COUNT];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  for (genvar w = 0; w < WIDTH_COUNT; w++) begin : g_width
    localparam int DATA_WIDTH = DATA_WIDTHS[w];
    localparam int CODE_WIDTH = code_width(DATA_WIDTH);

    logic [DATA_WIDTH-1:0] data;
    logic [CODE_WIDTH-1:0] codeword;
    logic [CODE_WIDTH-1:0] error_mask;
    logic [CODE_WIDTH-1:0] corrupted;
    logic [DATA_WIDTH-1:0] decoded;
    logic                  corrected;
    logic                  uncorrectable;

    ldw_secded_enc #(
        .DATA_WIDTH(DATA_WIDTH)
    ) u_encoder (
        .data    (data),
        .codeword(codeword)
    );

    assign corrupted = codeword ^ error_mask;

    ldw_secded_dec #(
        .DATA_WIDTH(DATA_WIDTH)
    ) u_decoder (
        .codeword     (corrupted),
        .data         (decoded),
        .corrected    (corrected),
        .uncorrectable(uncorrectable)
    );

    function automatic logic [DATA_WIDTH-1:0] random_data();
      logic [DATA_WIDTH-1:0] value;
      value = '0;
      for (int i = 0; i < DATA_WIDTH; i += 32) begin
        value = DATA_WIDTH'({value, $urandom()});
      end
      return value;
    endfunction

    task automatic fail(input string message);
      if (errors[w] < REPORT_LIMIT) begin
        $display("ERROR width %0d data %h mask %h: %s", DATA_WIDTH, data, error_mask, message);
      end
      errors[w]++;
    endtask

    // Compare the outputs for the data and mask driven in the last cycle
    task automatic check(input int flips, input logic [CODE_WIDTH-1:0] expected_codeword);
      decoded_t reference;
      reference = decode(code_t'(corrupted), DATA_WIDTH);

      if (codeword !== expected_codeword) begin
        fail($sformatf("codeword %h, expected %h", codeword, expected_codeword));
      end

      if (flips == 3) begin
        // Three flips may be miscorrected, so only the reference applies
      end else if (flips < 2) begin
        if (decoded !== data) fail($sformatf("decoded %h", decoded));
        if (corrected !== (flips == 1)) fail($sformatf("corrected %b", corrected));
        if (uncorrectable !== 1'b0) fail("uncorrectable set");
      end else begin
        if (decoded !== corrupted[DATA_WIDTH-1:0]) fail("data not passed through");
        if (corrected !== 1'b0) fail("corrected set on a double error");
        if (uncorrectable !== 1'b1) fail("double error missed");
      end

      if (reference.corrected !== corrected || reference.uncorrectable !== uncorrectable ||
          reference.data[DATA_WIDTH-1:0] !== decoded) begin
        fail("reference decoder disagrees");
      end
    endtask

    initial begin : run
      logic [CODE_WIDTH-1:0] expected_codeword;
      errors[w] = 0;
      done[w]   = 1'b0;

      for (int pattern = 0; pattern < PATTERNS; pattern++) begin
        @(posedge clk);
        case (pattern)
          0: data <= '0;
          1: data <= '1;
          default: data <= random_data();
        endcase
        error_mask <= '0;

        @(posedge clk);
        expected_codeword = CODE_WIDTH'(encode(data_t'(data), DATA_WIDTH));
        check(0, expected_codeword);

        // Single errors
        for (int i = 0; i < CODE_WIDTH; i++) begin
          error_mask <= CODE_WIDTH'(1) << i;
          @(posedge clk);
          check(1, expected_codeword);
        end

        // Double errors
        for (int i = 0; i < CODE_WIDTH; i++) begin
          for (int j = i + 1; j < CODE_WIDTH; j++) begin
            error_mask <= (CODE_WIDTH'(1) << i) | (CODE_WIDTH'(1) << j);
            @(posedge clk);
            check(2, expected_codeword);
          end
        end

        // Random triple errors
        for (int t = 0; t < TRIPLES; t++) begin
          int first;
          int second;
          int third;
          first  = $urandom_range(CODE_WIDTH - 1);
          second = (first + 1 + $urandom_range(CODE_WIDTH - 2)) % CODE_WIDTH;
          do begin
            third = $urandom_range(CODE_WIDTH - 1);
          end while (third == first || third == second);
          error_mask <= (CODE_WIDTH'(1) << first) | (CODE_WIDTH'(1) << second) |
              (CODE_WIDTH'(1) << third);
          @(posedge clk);
          check(3, expected_codeword);
        end
      end

      done[w] = 1'b1;
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    string name;
    int    total;
    if (!$value$plusargs("test_name=%s", name)) name = "tb_secded";
    done = '0;
    wait (&done);
    total = 0;
    foreach (errors[w]) total += errors[w];
    if (total == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, total);
    $finish;
  end

endmodule
