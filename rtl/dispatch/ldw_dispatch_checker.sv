// Dispatch assertions
module ldw_dispatch_checker
  import ldw_pkg::*;
#(
    parameter int QUEUE_DEPTH = DISPATCH_DEPTH
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           token_valid,
    input logic                                           token_ready,
    input token_t                                         token,
    input logic                                           release_valid,
    input tag_t                                           release_tag,
    input logic                                           reject_valid,
    input logic                                           reject_ready,
    input rec_beat_t                                      reject_beat,
    input logic                                           open_valid,
    input logic                                           open_ready,
    input filter_t                                        open_filter,
    input logic                                           grant,
    input logic                                           grant_req,
    input instr_t                                         grant_instrument,
    input logic                                           issue,
    input logic       [          $clog2(QUEUE_DEPTH)-1:0] issue_index,
    input logic       [                  QUEUE_DEPTH-1:0] queued,
    input instr_t     [                  QUEUE_DEPTH-1:0] slot_instrument,
    input gen_t       [                  QUEUE_DEPTH-1:0] slot_generation,
    input logic       [                  QUEUE_DEPTH-1:0] slot_halted,
    input logic       [                  QUEUE_DEPTH-1:0] slot_opener,
    input logic       [                  QUEUE_DEPTH-1:0] slot_behind,
    input logic                                           reanchor_queued,
    input logic                                           slot_write,
    input logic                                           write_reanchor,
    input gen_t                                           write_generation,
    input gen_t                                           generation,
    input logic       [          $clog2(QUEUE_DEPTH)-1:0] reanchor_index,
    input filter_t                                        filters         [FILTER_COUNT],
    input logic       [QUEUE_DEPTH*(QUEUE_DEPTH-1)/2-1:0] low_first,
    input logic       [        $clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic       [                    TAG_COUNT-1:0] tag_busy,
    input instr_t     [                    TAG_COUNT-1:0] tag_instrument,
    input logic                                           purge_hold,
    input instr_t                                         purge_instrument,
    input epoch_t                                         epoch,
    input epoch_t                                         table_epoch,
    input logic                                           ecc_valid,
    input ecc_event_t                                     ecc,
    input logic                                           reanchor_take,
    input logic                                           sequenced,
    input logic                                           read_fresh,
    input logic                                           read_held,
    input logic                                           read_clean,
    input logic                                           read_raw_decoded
);

  // Handshakes hold
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid && !token_ready |=> token_valid && $stable(
      token
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      reject_valid && !reject_ready |=> reject_valid && $stable(
      reject_beat
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      open_valid && !open_ready |=> open_valid && $stable(
      open_filter
  ));

  // Tag accounting
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> tag_busy[release_tag]);
  assert property (@(posedge clk) disable iff (!rst_n) token_valid |-> tag_busy[token.tag]);
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid |-> tag_instrument[token.tag] == token.msg.instrument);

  // One holder per instrument
  for (genvar a = 0; a < TAG_COUNT; a++) begin : g_holder
    for (genvar b = a + 1; b < TAG_COUNT; b++) begin : g_pair
      a_one_tag_per_instrument :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(tag_busy[a] && tag_busy[b] && tag_instrument[a] == tag_instrument[b]));
    end

    a_purge_apart_from_tags :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(purge_hold && tag_busy[a] && tag_instrument[a] == purge_instrument));
  end

  // The counted epoch is the active one
  assert property (@(posedge clk) disable iff (!rst_n) epoch == table_epoch);

  // Grant only to a free instrument
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> purge_hold && grant_req);
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> purge_instrument == grant_instrument);

  // Slot accounting
  function automatic logic first_entered(int first, int second);
    int low;
    int high;
    low  = (first < second) ? first : second;
    high = (first < second) ? second : first;
    return low_first[low*(2*QUEUE_DEPTH-low-1)/2+high-low-1] == (first < second);
  endfunction

  always_comb begin
    if (rst_n) begin
      assert (queue_count == $countones(queued));
    end
  end

  // Issue never passes an older slot of its instrument
  always_comb begin
    if (rst_n && issue) begin
      assert (queued[issue_index]);
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (j != int'(issue_index) && queued[j] && first_entered(j, int'(issue_index))) begin
          assert (slot_instrument[j] != slot_instrument[issue_index]);
        end
      end
    end
  end

  // A re-anchor never issues while a filter at or before its generation is open
  always_comb begin
    if (rst_n && issue && reanchor_queued && issue_index == reanchor_index) begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        a_reanchor_after_filters :
        assert (!filters[f].valid || gen_older(
            slot_generation[issue_index], filters[f].generation
        ));
      end
    end
  end

  // The behind marks are exactly the re-anchor slot and the later slots of
  // its instrument
  always_comb begin
    if (rst_n && reanchor_queued) begin
      a_reanchor_slot_behind : assert (slot_behind[reanchor_index]);
      for (int j = 0; j < QUEUE_DEPTH; j++) begin
        if (queued[j] && j != int'(reanchor_index)) begin
          a_slot_behind :
          assert (slot_behind[j] == (slot_instrument[j] == slot_instrument[reanchor_index]
              && first_entered(
              int'(reanchor_index), j
          )));
        end
      end
    end
  end

  // A re-anchor is written with the current generation, which the re-anchor
  // wait compares the filters with until the slot is queued
  a_reanchor_current_generation :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_write && write_reanchor |-> write_generation == generation);

  // A slot fault-halted at its snapshot never issues while a recovery filter
  // at or before its generation is open, unless it opened that filter
  always_comb begin
    if (rst_n && issue && slot_halted[issue_index]) begin
      for (int f = 0; f < FILTER_COUNT; f++) begin
        a_recovery_wait :
        assert (!(filters[f].valid && filters[f].recovery) || gen_older(
            slot_generation[issue_index], filters[f].generation
        ) || (slot_opener[issue_index] && filters[f].generation == slot_generation[issue_index]));
      end
    end
  end

  // Payload ECC events, one per read that needed the code
  a_ecc_names_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_valid |-> ecc.ram_id == RAM_DISPATCH_PAYLOAD && ecc.instrument_valid
      && ecc.address == RAM_ADDR_W'($past(
      issue_index, 2
  )) && $past(
      issue, 2
  ));

  a_ecc_names_instrument :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_valid |-> ecc.instrument == $past(
      token.msg.instrument
  ));

  a_fault_logged :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      read_fresh
  ) && token_valid && token.payload_fault |-> ecc_valid && ecc.uncorrectable);

  a_fault_only_when_logged :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_valid && ecc.uncorrectable |-> token_valid && token.payload_fault);

  // Token register. One read at a time, and a read shown from the raw word
  // in its own cycle is one that needed no correction.
  a_token_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_fresh && read_held));

  a_token_raw_is_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fresh && token_valid |-> read_clean && read_raw_decoded && !token.payload_fault);

  a_token_error_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fresh && !read_clean |-> !token_valid ##1 token_valid);

  a_issue_token_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (!read_held && !read_fresh) || (token_valid && token_ready));

  // One sequencing pulse per command taken from cfg, after the take and by
  // the time its slot issues, which is well ahead of its result
  logic awaiting_sequence;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      awaiting_sequence <= 1'b0;
    end else if (reanchor_take) begin
      awaiting_sequence <= 1'b1;
    end else if (sequenced) begin
      awaiting_sequence <= 1'b0;
    end
  end

  a_sequenced_once :
  assert property (@(posedge clk) disable iff (!rst_n) sequenced |-> awaiting_sequence);

  a_take_after_sequenced :
  assert property (@(posedge clk) disable iff (!rst_n) reanchor_take |-> !awaiting_sequence);

  a_sequenced_before_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && reanchor_queued && issue_index == reanchor_index
      |-> sequenced || !awaiting_sequence);

endmodule

bind ldw_dispatch ldw_dispatch_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_dispatch_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .token_valid     (token.valid),
    .token_ready     (token.ready),
    .token           (token.token),
    .release_valid   (token.release_valid),
    .release_tag     (token.release_tag),
    .reject_valid    (reject_rec.valid),
    .reject_ready    (reject_rec.ready),
    .reject_beat     (reject_rec.beat),
    .open_valid      (hazard.open_valid),
    .open_ready      (hazard.open_ready),
    .open_filter     (hazard.open_filter),
    .grant           (hazard.grant),
    .grant_req       (hazard.grant_req),
    .grant_instrument(hazard.grant_instrument),
    .issue           (issue),
    .issue_index     (issue_index),
    .queued          (u_queue.queued),
    .slot_instrument (u_queue.slot_instrument),
    .slot_generation (u_queue.slot_generation),
    .slot_halted     (u_queue.slot_halted),
    .slot_opener     (u_queue.slot_opener),
    .slot_behind     (u_queue.slot_behind),
    .reanchor_queued (reanchor_queued),
    .slot_write      (in_to_queue),
    .write_reanchor  (in_kind == TOKEN_REANCHOR),
    .write_generation(snap.generation),
    .generation      (generation),
    .reanchor_index  (u_queue.reanchor_index),
    .filters         (filters),
    .low_first       (u_queue.low_first),
    .queue_count     (u_queue.queue_count),

    .tag_busy        (u_queue.tag_busy),
    .tag_instrument  (u_queue.tag_instrument),
    .purge_hold      (u_queue.purge_hold),
    .purge_instrument(u_queue.purge_instrument),
    .epoch           (u_input.epoch),
    .table_epoch     (tables.epoch),
    .ecc_valid       (ecc.valid),
    .ecc             (ecc.ecc),
    .reanchor_take   (reanchor.cmd_valid && reanchor.cmd_ready),
    .sequenced       (reanchor.sequenced),
    .read_fresh      (u_payload.token_fresh),
    .read_held       (u_payload.token_held),
    .read_clean      (u_payload.fresh_clean),
    .read_raw_decoded(u_payload.raw_payload == u_payload.fresh_payload)
);
