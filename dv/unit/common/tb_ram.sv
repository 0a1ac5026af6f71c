// RAM wrappers: read latency, backdoor, random contents and SECDED flags
module tb_ram;

  localparam int LANES = 6;
  localparam int WATCHDOG_CYCLES = 100_000;

  logic             clk;
  logic [LANES-1:0] done;
  int               errors[LANES];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tb_ram_lane #(
      .DEPTH(48),
      .WIDTH(21)
  ) u_small (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_ram_lane #(
      .DEPTH(1024),
      .WIDTH(72)
  ) u_large (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_ram_lane #(
      .DEPTH(2),
      .WIDTH(5)
  ) u_tiny (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_ram_secded_lane #(
      .DEPTH          (64),
      .DATA_WIDTH     (40),
      .REGISTER_OUTPUT(1'b0)
  ) u_secded_combinational (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  tb_ram_secded_lane #(
      .DEPTH          (200),
      .DATA_WIDTH     (150),
      .REGISTER_OUTPUT(1'b1)
  ) u_secded_registered (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  tb_ram_secded_lane #(
      .DEPTH          (100),
      .DATA_WIDTH     (33),
      .REGISTER_OUTPUT(1'b1)
  ) u_secded_narrow (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no result after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    string name;
    int    total;
    if (!$value$plusargs("test_name=%s", name)) name = "tb_ram";
    wait (&done);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) $display("PASS %s", name);
    else $display("FAIL %s: %0d errors", name, total);
    $finish;
  end

endmodule
