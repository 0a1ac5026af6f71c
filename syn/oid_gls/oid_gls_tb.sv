// Start-up clear check of the synthesized order-ID partition at gate level
`timescale 1ns / 1ps

// Counts the writes one fakeram macro takes in each phase and notes which
// write data bits were ever unknown. It samples shortly after the falling edge,
// where the testbench changes the phase, and sees what the macro captures on
// the next rising edge.
module oid_gls_ram_probe (
    input logic        clk,
    input logic [ 1:0] phase,
    input logic        ce,
    input logic        we,
    input logic [ 6:0] addr,
    input logic [63:0] wd
);

  int          writes          [3] = '{0, 0, 0};
  int          unknown_control [3] = '{0, 0, 0};
  int          unknown_address [3] = '{0, 0, 0};
  int          unknown_data    [3] = '{0, 0, 0};
  logic [63:0] unknown_bits    [3] = '{'0, '0, '0};
  int          first_unknown_cycle = -1;
  int          cycle = 0;

  always @(negedge clk) begin
    #0.5;
    cycle <= cycle + 1;
    // Icarus 13 reports $isunknown of a concatenation as true, so test each one
    if ($isunknown(ce) || $isunknown(we)) begin
      unknown_control[phase] <= unknown_control[phase] + 1;
    end else if (ce && we) begin
      writes[phase] <= writes[phase] + 1;
      if ($isunknown(addr)) begin
        unknown_address[phase] <= unknown_address[phase] + 1;
      end
      if ($isunknown(wd)) begin
        unknown_data[phase] <= unknown_data[phase] + 1;
        for (int b = 0; b < 64; b++) begin
          if ($isunknown(wd[b])) begin
            unknown_bits[phase][b] <= 1'b1;
          end
        end
        if (first_unknown_cycle < 0 && phase != 0) begin
          first_unknown_cycle <= cycle;
        end
      end
    end
  end

  task automatic report(input string name, input bit cleared, input int used,
                        input int unknown_words, input int nonzero_words, input int spare_words,
                        output int failures);
    $display("%-15s used %0d: unknown %0d nonzero %0d | spare unknown %0d | writes %0d/%0d/%0d | unknown enable %0d/%0d/%0d address %0d/%0d/%0d data %0d/%0d/%0d | clear X bits %h first %0d",
             name, used, unknown_words, nonzero_words, spare_words, writes[0], writes[1],
             writes[2], unknown_control[0], unknown_control[1], unknown_control[2],
             unknown_address[0], unknown_address[1], unknown_address[2], unknown_data[0],
             unknown_data[1], unknown_data[2], unknown_bits[1], first_unknown_cycle);
    failures = 0;
    if (cleared && unknown_words != 0) begin
      failures++;
    end
    if (unknown_control[1] + unknown_control[2] + unknown_address[1] + unknown_address[2] +
        unknown_data[1] + unknown_data[2] != 0) begin
      failures++;
    end
  endtask

endmodule

module oid_gls_tb;

  localparam int RESET_CYCLES = 16;
  localparam int CLEAR_TIMEOUT = 2000;
  localparam int SETTLE_CYCLES = 32;
  localparam int MACRO_WORDS = 128;
  localparam int OID_ROWS = 64;
  localparam int DELQ_WORDS = 128;

  // Phases
  localparam logic [1:0] IN_RESET = 2'd0;
  localparam logic [1:0] CLEARING = 2'd1;
  localparam logic [1:0] CLEARED = 2'd2;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic [  1:0] phase = IN_RESET;
  logic         clear_done;
  logic         oid_lost;
  logic         ecc_valid;
  logic [ 33:0] ecc_ecc;
  logic         upd_req_valid = 1'b0;
  logic [ 93:0] upd_req = '0;
  logic         upd_req_ready;
  logic         upd_rsp_valid;
  logic [ 22:0] upd_rsp;
  logic         upd_rsp_ready = 1'b1;
  logic         prg_req_valid = 1'b0;
  logic [ 93:0] prg_req = '0;
  logic         prg_req_ready;
  logic         prg_rsp_valid;
  logic [ 22:0] prg_rsp;
  logic         prg_rsp_ready = 1'b1;
  logic         walk_del_valid = 1'b0;
  logic [359:0] walk_del_row = '0;
  logic         walk_del_ready;
  logic         prg_del_valid = 1'b0;
  logic [359:0] prg_del_row = '0;
  logic         prg_del_ready;
  logic         sweep_active = 1'b0;
  logic [255:0] sweep_mask = '0;
  logic         sweep_done;
  logic         oid_lost_background;

  int           reset_cycles = RESET_CYCLES;
  int           cycle = 0;
  int           release_cycle = 0;
  int           clear_cycle = -1;
  int           errors = 0;
  int           failures;
  int           used_unknown;
  int           used_nonzero;
  int           spare_unknown;
  int           total_used_unknown = 0;
  int           total_spare_unknown = 0;
  logic [ 63:0] word;

  always #1.5625 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  ldw_part dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .clear_done          (clear_done),
      .oid_lost            (oid_lost),
      .\ecc.valid          (ecc_valid),
      .\ecc.ecc            (ecc_ecc),
      .\upd.req_valid      (upd_req_valid),
      .\upd.req            (upd_req),
      .\upd.req_ready      (upd_req_ready),
      .\upd.rsp_valid      (upd_rsp_valid),
      .\upd.rsp            (upd_rsp),
      .\upd.rsp_ready      (upd_rsp_ready),
      .\prg.req_valid      (prg_req_valid),
      .\prg.req            (prg_req),
      .\prg.req_ready      (prg_req_ready),
      .\prg.rsp_valid      (prg_rsp_valid),
      .\prg.rsp            (prg_rsp),
      .\prg.rsp_ready      (prg_rsp_ready),
      .\walk_del.valid     (walk_del_valid),
      .\walk_del.row       (walk_del_row),
      .\walk_del.ready     (walk_del_ready),
      .\prg_del.valid      (prg_del_valid),
      .\prg_del.row        (prg_del_row),
      .\prg_del.ready      (prg_del_ready),
      .\sweep.active       (sweep_active),
      .\sweep.mask         (sweep_mask),
      .\sweep.done         (sweep_done),
      .oid_lost_background (oid_lost_background)
  );

`define OID_GLS_PROBE(NAME, MACRO) \
  oid_gls_ram_probe u_probe_``NAME ( \
      .clk  (clk), \
      .phase(phase), \
      .ce   (MACRO .ce_in), \
      .we   (MACRO .we_in), \
      .addr (MACRO .addr_in), \
      .wd   (MACRO .wd_in) \
  );

  // Probes
  `OID_GLS_PROBE(delq_b0_c0, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b0_c1, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b0_c2, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[2].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b0_c3, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[3].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b0_c4, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[4].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b0_c5, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[5].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b0_c6, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[6].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b1_c0, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b1_c1, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b1_c2, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[2].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b1_c3, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[3].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b1_c4, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[4].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b1_c5, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[5].g_128x64.u_macro )
  `OID_GLS_PROBE(delq_b1_c6, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[6].g_128x64.u_macro )
  `OID_GLS_PROBE(way0_entry0_c0, dut.\u_ways.g_way[0].g_entry[0].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro )
  `OID_GLS_PROBE(way0_entry0_c1, dut.\u_ways.g_way[0].g_entry[0].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro )
  `OID_GLS_PROBE(way0_entry1_c0, dut.\u_ways.g_way[0].g_entry[1].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro )
  `OID_GLS_PROBE(way0_entry1_c1, dut.\u_ways.g_way[0].g_entry[1].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro )
  `OID_GLS_PROBE(way0_entry2_c0, dut.\u_ways.g_way[0].g_entry[2].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro )
  `OID_GLS_PROBE(way0_entry2_c1, dut.\u_ways.g_way[0].g_entry[2].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro )
  `OID_GLS_PROBE(way0_entry3_c0, dut.\u_ways.g_way[0].g_entry[3].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro )
  `OID_GLS_PROBE(way0_entry3_c1, dut.\u_ways.g_way[0].g_entry[3].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro )
  `OID_GLS_PROBE(way1_entry0_c0, dut.\u_ways.g_way[1].g_entry[0].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro )
  `OID_GLS_PROBE(way1_entry0_c1, dut.\u_ways.g_way[1].g_entry[0].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro )
  `OID_GLS_PROBE(way1_entry1_c0, dut.\u_ways.g_way[1].g_entry[1].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro )
  `OID_GLS_PROBE(way1_entry1_c1, dut.\u_ways.g_way[1].g_entry[1].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro )
  `OID_GLS_PROBE(way1_entry2_c0, dut.\u_ways.g_way[1].g_entry[2].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro )
  `OID_GLS_PROBE(way1_entry2_c1, dut.\u_ways.g_way[1].g_entry[2].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro )
  `OID_GLS_PROBE(way1_entry3_c0, dut.\u_ways.g_way[1].g_entry[3].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro )
  `OID_GLS_PROBE(way1_entry3_c1, dut.\u_ways.g_way[1].g_entry[3].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro )

`define OID_GLS_CHECK(NAME, MACRO, USED, CLEAR) \
  used_unknown = 0; \
  used_nonzero = 0; \
  spare_unknown = 0; \
  for (int a = 0; a < MACRO_WORDS; a++) begin \
    word = MACRO .u_model.memory[a]; \
    if (a < USED && $isunknown(word)) used_unknown++; \
    else if (a < USED && word != '0) used_nonzero++; \
    else if (a >= USED && $isunknown(word)) spare_unknown++; \
  end \
  u_probe_``NAME .report(`"NAME`", CLEAR, USED, used_unknown, used_nonzero, spare_unknown, \
                         failures); \
  errors += failures; \
  if (CLEAR) begin \
    total_used_unknown += used_unknown; \
    total_spare_unknown += spare_unknown; \
  end

  // Input data is legal as X while its valid is low
  initial begin
    if ($test$plusargs("x_data")) begin
      upd_req = 'x;
      prg_req = 'x;
      walk_del_row = 'x;
      prg_del_row = 'x;
    end
    if ($test$plusargs("x_mask")) begin
      sweep_mask = 'x;
    end
  end

  // Self-check of the testbench. An unknown decide-stage valid for three cycles
  // of the clear must show up as unknown words.
  initial begin
    if ($test$plusargs("x_decide_valid")) begin
      wait (phase == CLEARING);
      repeat (10) @(negedge clk);
      force dut.d_valid = 1'bx;
      repeat (3) @(negedge clk);
      release dut.d_valid;
    end
  end

  initial begin
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    $display("oid_gls_tb: x_data %0d x_mask %0d reset_cycles %0d", $test$plusargs("x_data"),
             $test$plusargs("x_mask"), reset_cycles);

    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    phase = CLEARING;
    release_cycle = cycle;

    for (int c = 0; c < CLEAR_TIMEOUT && clear_done !== 1'b1; c++) begin
      @(negedge clk);
    end
    if (clear_done !== 1'b1) begin
      $display("FAIL clear_done is %b after %0d cycles", clear_done, CLEAR_TIMEOUT);
      $finish;
    end
    clear_cycle = cycle;
    phase = CLEARED;
    $display("clear_done rose %0d cycles after reset release", clear_cycle - release_cycle);

    repeat (SETTLE_CYCLES) @(negedge clk);
    $display("outputs: upd.req_ready %b prg.req_ready %b walk_del.ready %b prg_del.ready %b upd.rsp_valid %b prg.rsp_valid %b ecc.valid %b oid_lost %b",
             upd_req_ready, prg_req_ready, walk_del_ready, prg_del_ready, upd_rsp_valid,
             prg_rsp_valid, ecc_valid, oid_lost);
    $display("columns: writes, unknown enable, address and data are counted in reset/clear/after");

    `OID_GLS_CHECK(delq_b0_c0, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b0_c1, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b0_c2, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[2].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b0_c3, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[3].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b0_c4, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[4].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b0_c5, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[5].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b0_c6, dut.\u_delq.u_queue.g_bank[0].u_ram.g_macros.g_row[0].g_column[6].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b1_c0, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b1_c1, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b1_c2, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[2].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b1_c3, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[3].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b1_c4, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[4].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b1_c5, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[5].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(delq_b1_c6, dut.\u_delq.u_queue.g_bank[1].u_ram.g_macros.g_row[0].g_column[6].g_128x64.u_macro , DELQ_WORDS, 0)
    `OID_GLS_CHECK(way0_entry0_c0, dut.\u_ways.g_way[0].g_entry[0].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way0_entry0_c1, dut.\u_ways.g_way[0].g_entry[0].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way0_entry1_c0, dut.\u_ways.g_way[0].g_entry[1].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way0_entry1_c1, dut.\u_ways.g_way[0].g_entry[1].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way0_entry2_c0, dut.\u_ways.g_way[0].g_entry[2].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way0_entry2_c1, dut.\u_ways.g_way[0].g_entry[2].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way0_entry3_c0, dut.\u_ways.g_way[0].g_entry[3].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way0_entry3_c1, dut.\u_ways.g_way[0].g_entry[3].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way1_entry0_c0, dut.\u_ways.g_way[1].g_entry[0].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way1_entry0_c1, dut.\u_ways.g_way[1].g_entry[0].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way1_entry1_c0, dut.\u_ways.g_way[1].g_entry[1].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way1_entry1_c1, dut.\u_ways.g_way[1].g_entry[1].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way1_entry2_c0, dut.\u_ways.g_way[1].g_entry[2].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way1_entry2_c1, dut.\u_ways.g_way[1].g_entry[2].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way1_entry3_c0, dut.\u_ways.g_way[1].g_entry[3].u_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro , OID_ROWS, 1)
    `OID_GLS_CHECK(way1_entry3_c1, dut.\u_ways.g_way[1].g_entry[3].u_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro , OID_ROWS, 1)

    $display("entry RAMs: unknown words in used rows %0d, in spare rows %0d", total_used_unknown,
             total_spare_unknown);
    if (errors == 0) begin
      $display("PASS oid_gls");
    end else begin
      $display("FAIL oid_gls %0d", errors);
    end
    $finish;
  end

endmodule
