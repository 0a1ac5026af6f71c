// ECC events of the bucket store. One access can flag several of its nine
// words, so the flags of an access are queued together and sent one event
// per cycle: the link word first, then the attribute words and then the
// status words, each in slot order. Each event leaves from a register.
module ldw_bucket_ecc
  import ldw_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic           flag_valid,
    input  bucket_enable_t flag_corrected,
    input  bucket_enable_t flag_uncorrectable,
    input  bucket_t        flag_bucket,
    input  logic           flag_instrument_valid,
    input  instr_t         flag_instrument,
    output logic           room,

    output logic       event_valid,
    output ecc_event_t event_data
);

  localparam int WORDS = 1 + 2 * SLOT_COUNT;
  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic [WORDS-1:0] corrected;
    logic [WORDS-1:0] uncorrectable;
    bucket_t          bucket;
    logic             instrument_valid;
    instr_t           instrument;
  } access_flags_t;

  access_flags_t                push_data;
  access_flags_t                head;
  logic                         head_valid;
  logic                         push_ready;
  logic                         pop;
  logic          [ COUNT_W-1:0] count;
  logic          [   WORDS-1:0] sent;
  logic          [   WORDS-1:0] left;
  logic          [   WORDS-1:0] pick;
  logic                         pick_found;
  logic          [RAM_ID_W-1:0] pick_ram;

  // Word order: link, attr[0..], status[0..]
  function automatic logic [WORDS-1:0] word_order(input bucket_enable_t flags);
    logic [WORDS-1:0] result;
    result[0] = flags.link;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      result[1+s] = flags.attr[s];
      result[1+SLOT_COUNT+s] = flags.status[s];
    end
    return result;
  endfunction

  assign push_data = '{
          corrected: word_order(flag_corrected),
          uncorrectable: word_order(flag_uncorrectable),
          bucket: flag_bucket,
          instrument_valid: flag_instrument_valid,
          instrument: flag_instrument
      };

  // Two accesses can be in flight when a read is granted
  assign room = count <= COUNT_W'(DEPTH - 2);

  ldw_fifo #(
      .WIDTH($bits(access_flags_t)),
      .DEPTH(DEPTH),
      .IMPL ("FLOP")
  ) u_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(flag_valid),
      .s_ready(push_ready),
      .s_data (push_data),
      .m_valid(head_valid),
      .m_ready(pop),
      .m_data (head),
      .count  (count)
  );

  // Lowest flagged word not yet sent
  assign left = (head.corrected | head.uncorrectable) & ~sent;

  always_comb begin
    pick = '0;
    pick_found = 1'b0;
    for (int w = 0; w < WORDS; w++) begin
      if (left[w] && !pick_found) begin
        pick[w] = 1'b1;
        pick_found = 1'b1;
      end
    end
  end

  always_comb begin
    if (pick[0]) begin
      pick_ram = RAM_BUCKET_LINK;
    end else if (|pick[SLOT_COUNT:1]) begin
      pick_ram = RAM_BUCKET_ATTR;
    end else begin
      pick_ram = RAM_BUCKET_STAT;
    end
  end

  assign pop = head_valid && (left & ~pick) == '0;

  // Event register. The pick runs too deep to reach cfg in the same cycle,
  // and the port then carries no path from reset. The event leaves one cycle
  // after its pick, and since the port has no ready, the queue's room is
  // unchanged.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= head_valid && pick_found;
    end
  end

  always_ff @(posedge clk) begin
    if (head_valid && pick_found) begin
      event_data <= '{
          uncorrectable: |(pick & head.uncorrectable),
          ram_id: pick_ram,
          address: RAM_ADDR_W'(head.bucket),
          instrument_valid: head.instrument_valid,
          instrument: head.instrument
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else if (pop) begin
      sent <= '0;
    end else if (head_valid) begin
      sent <= sent | pick;
    end
  end

  logic unused_push_ready;
  assign unused_push_ready = push_ready;

endmodule
