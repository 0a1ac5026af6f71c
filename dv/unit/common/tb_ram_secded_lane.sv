// Port, latency, flag and backdoor checks of one ldw_ram_secded
module tb_ram_secded_lane
  import tb_secded_ref_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int DATA_WIDTH = 40,
    parameter bit REGISTER_OUTPUT = 1'b0,
    parameter int OPERATIONS = 6000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int CODE_WIDTH = code_width(DATA_WIDTH);
  localparam int LATENCY = REGISTER_OUTPUT ? 2 : 1;
  localparam int REPORT_LIMIT = 10;

  logic                      rst_n;
  logic                      en;
  logic                      we;
  logic     [ADDR_WIDTH-1:0] addr;
  logic     [DATA_WIDTH-1:0] wdata;
  logic     [DATA_WIDTH-1:0] rdata;
  logic                      corrected;
  logic                      uncorrectable;
  logic                      expect_read;
  decoded_t                  expect_result;
  logic                      pipe_read       [LATENCY];
  decoded_t                  pipe_result     [LATENCY];
  logic     [CODE_WIDTH-1:0] model           [  DEPTH];
  int                        port_errors;
  int                        sequence_errors;

  ldw_ram_secded #(
      .DEPTH          (DEPTH),
      .DATA_WIDTH     (DATA_WIDTH),
      .REGISTER_OUTPUT(REGISTER_OUTPUT)
  ) u_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (en),
      .we           (we),
      .addr         (addr),
      .wdata        (wdata),
      .rdata        (rdata),
      .corrected    (corrected),
      .uncorrectable(uncorrectable)
  );

  assign errors = port_errors + sequence_errors;

  function automatic logic [DATA_WIDTH-1:0] random_data();
    logic [DATA_WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < DATA_WIDTH; i += 32) begin
      value = DATA_WIDTH'({value, $urandom()});
    end
    return value;
  endfunction

  function automatic int unsigned random_address();
    return $urandom_range(DEPTH - 1);
  endfunction

  function automatic logic [CODE_WIDTH-1:0] reference_encode(input logic [DATA_WIDTH-1:0] data);
    return CODE_WIDTH'(encode(data_t'(data), DATA_WIDTH));
  endfunction

  // Data and flags LATENCY cycles after each read, flags low otherwise
  initial begin
    port_errors = 0;
    for (int i = 0; i < LATENCY; i++) pipe_read[i] = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (pipe_read[LATENCY-1]) begin
        if (rdata !== pipe_result[LATENCY-1].data[DATA_WIDTH-1:0] ||
            corrected !== pipe_result[LATENCY-1].corrected ||
            uncorrectable !== pipe_result[LATENCY-1].uncorrectable) begin
          if (port_errors < REPORT_LIMIT) begin
            $display("ERROR %m: read %h corrected %b uncorrectable %b, expected %h %b %b", rdata,
                     corrected, uncorrectable, pipe_result[LATENCY-1].data[DATA_WIDTH-1:0],
                     pipe_result[LATENCY-1].corrected, pipe_result[LATENCY-1].uncorrectable);
          end
          port_errors <= port_errors + 1;
        end
      end else if (corrected || uncorrectable) begin
        if (port_errors < REPORT_LIMIT) $display("ERROR %m: flag raised with no read");
        port_errors <= port_errors + 1;
      end
    end
    pipe_read[0]   <= expect_read && rst_n;
    pipe_result[0] <= expect_result;
    for (int i = 1; i < LATENCY; i++) begin
      pipe_read[i]   <= pipe_read[i-1] && rst_n;
      pipe_result[i] <= pipe_result[i-1];
    end
  end

  task automatic fail(input string message);
    if (sequence_errors < REPORT_LIMIT) $display("ERROR %m: %s", message);
    sequence_errors++;
  endtask

  task automatic port_access(input logic write, input int unsigned address,
                             input logic [DATA_WIDTH-1:0] data);
    if (address >= DEPTH) $fatal(1, "address %0d beyond depth %0d", address, DEPTH);
    en <= 1'b1;
    we <= write;
    addr <= ADDR_WIDTH'(address);
    wdata <= data;
    expect_read <= !write;
    expect_result <= decode(code_t'(model[address]), DATA_WIDTH);
    if (write) model[address] = reference_encode(data);
    @(posedge clk);
  endtask

  task automatic idle();
    en <= 1'b0;
    we <= 1'($urandom());
    addr <= ADDR_WIDTH'(random_address());
    wdata <= random_data();
    expect_read <= 1'b0;
    @(posedge clk);
  endtask

  task automatic flip(input int unsigned address, input int flips);
    int unsigned first;
    int unsigned second;
    first = $urandom_range(CODE_WIDTH - 1);
    u_ram.flip_bit(address, first);
    model[address][first] = ~model[address][first];
    if (flips == 2) begin
      second = (first + 1 + $urandom_range(CODE_WIDTH - 2)) % CODE_WIDTH;
      u_ram.flip_bit(address, second);
      model[address][second] = ~model[address][second];
    end
  endtask

  task automatic reset_pulse(input int cycles);
    idle();
    idle();
    rst_n <= 1'b0;
    repeat (cycles) idle();
    rst_n <= 1'b1;
    idle();
  endtask

  task automatic backdoor_step();
    int unsigned address;
    logic [DATA_WIDTH-1:0] data;
    idle();
    address = random_address();
    case ($urandom_range(
        3
    ))
      0: begin
        data = random_data();
        u_ram.backdoor_write(address, data);
        model[address] = reference_encode(data);
      end
      1: flip(address, 1);
      2: flip(address, 2);
      default: begin
        if (u_ram.backdoor_read_codeword(address) !== model[address]) begin
          fail($sformatf(
               "codeword at %0d is %h, expected %h",
               address,
               u_ram.backdoor_read_codeword(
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
    int unsigned address;
    done = 1'b0;
    sequence_errors = 0;
    en = 1'b0;
    expect_read = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    idle();

    // Random initial contents decode like any other codeword
    for (int a = 0; a < DEPTH; a++) begin
      model[a] = u_ram.backdoor_read_codeword(a);
    end
    for (int a = 0; a < DEPTH; a++) begin
      port_access(1'b0, a, '0);
    end

    // Fill through the port and check the stored layout
    for (int a = 0; a < DEPTH; a++) begin
      port_access(1'b1, a, random_data());
    end
    idle();
    for (int a = 0; a < DEPTH; a++) begin
      if (u_ram.backdoor_read_codeword(a) !== model[a]) begin
        fail($sformatf(
             "codeword at %0d is %h, expected %h", a, u_ram.backdoor_read_codeword(a), model[a]));
      end
    end

    // One and then two errors in the same word
    address = random_address();
    flip(address, 1);
    port_access(1'b0, address, '0);
    idle();
    flip(address, 1);
    port_access(1'b0, address, '0);
    port_access(1'b1, address, random_data());
    port_access(1'b0, address, '0);

    // Random traffic with errors, backdoor steps and resets
    for (int i = 0; i < OPERATIONS; i++) begin
      int choice;
      choice = $urandom_range(999);
      if (choice < 400) port_access(1'b0, random_address(), '0);
      else if (choice < 750) port_access(1'b1, random_address(), random_data());
      else if (choice < 850) idle();
      else if (choice < 995) backdoor_step();
      else reset_pulse($urandom_range(1, 3));
    end

    repeat (LATENCY + 1) idle();
    done = 1'b1;
  end

endmodule
