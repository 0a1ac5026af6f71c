// Port, latency and backdoor checks of one ldw_ram_1p
module tb_ram_lane #(
    parameter int DEPTH = 48,
    parameter int WIDTH = 21,
    parameter int OPERATIONS = 6000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int REPORT_LIMIT = 10;

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;
  logic                  expect_read;
  logic [     WIDTH-1:0] expect_data;
  logic                  check_read;
  logic [     WIDTH-1:0] check_data;
  logic [     WIDTH-1:0] model           [DEPTH];
  int                    port_errors;
  int                    sequence_errors;

  ldw_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  assign errors = port_errors + sequence_errors;

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < WIDTH; i += 32) begin
      value = WIDTH'({value, $urandom()});
    end
    return value;
  endfunction

  function automatic int unsigned random_address();
    return $urandom_range(DEPTH - 1);
  endfunction

  // Read data must be there exactly one cycle after the read
  initial begin
    check_read  = 1'b0;
    port_errors = 0;
  end

  always @(posedge clk) begin
    if (check_read && rdata !== check_data) begin
      if (port_errors < REPORT_LIMIT) begin
        $display("ERROR %m: read data %h, expected %h", rdata, check_data);
      end
      port_errors <= port_errors + 1;
    end
    check_read <= expect_read;
    check_data <= expect_data;
  end

  task automatic fail(input string message);
    if (sequence_errors < REPORT_LIMIT) $display("ERROR %m: %s", message);
    sequence_errors++;
  endtask

  task automatic port_access(input logic write, input int unsigned address,
                             input logic [WIDTH-1:0] data);
    if (address >= DEPTH) $fatal(1, "address %0d beyond depth %0d", address, DEPTH);
    en <= 1'b1;
    we <= write;
    addr <= ADDR_WIDTH'(address);
    wdata <= data;
    expect_read <= !write;
    expect_data <= model[address];
    if (write) model[address] = data;
    @(posedge clk);
  endtask

  // The backdoor is used only after an idle edge, so it never races a port access
  task automatic idle();
    en <= 1'b0;
    we <= 1'($urandom());
    addr <= ADDR_WIDTH'(random_address());
    wdata <= random_data();
    expect_read <= 1'b0;
    @(posedge clk);
  endtask

  task automatic backdoor_step();
    int unsigned             address;
    logic        [WIDTH-1:0] data;
    int unsigned             bit_index;
    idle();
    address = random_address();
    case ($urandom_range(
        2
    ))
      0: begin
        data = random_data();
        u_ram.backdoor_write(address, data);
        model[address] = data;
      end
      1: begin
        bit_index = $urandom_range(WIDTH - 1);
        u_ram.flip_bit(address, bit_index);
        model[address][bit_index] = ~model[address][bit_index];
      end
      default: begin
        if (u_ram.backdoor_read(address) !== model[address]) begin
          fail($sformatf(
               "backdoor read of %0d gives %h, expected %h",
               address,
               u_ram.backdoor_read(
                   address
               ),
               model[address]
               ));
        end
      end
    endcase
    port_access(1'b0, address, '0);
  endtask

  initial begin
    int distinct;
    done = 1'b0;
    sequence_errors = 0;
    en = 1'b0;
    expect_read = 1'b0;
    repeat (2) @(posedge clk);

    // Random initial contents, seen alike through the backdoor and the port
    distinct = 0;
    for (int a = 0; a < DEPTH; a++) begin
      model[a] = u_ram.backdoor_read(a);
      if (a > 0 && model[a] != model[0]) distinct++;
    end
    if (DEPTH > 2 && distinct == 0) fail("initial contents are not random");
    for (int a = 0; a < DEPTH; a++) begin
      port_access(1'b0, a, '0);
    end

    // Random traffic with backdoor steps mixed in
    for (int i = 0; i < OPERATIONS; i++) begin
      int choice;
      choice = $urandom_range(99);
      if (choice < 40) port_access(1'b0, random_address(), '0);
      else if (choice < 75) port_access(1'b1, random_address(), random_data());
      else if (choice < 85) idle();
      else if (choice < 95) begin
        int unsigned address;
        address = random_address();
        port_access(1'b1, address, random_data());
        port_access(1'b0, address, '0);
      end else backdoor_step();
    end

    idle();
    idle();
    done = 1'b1;
  end

endmodule
