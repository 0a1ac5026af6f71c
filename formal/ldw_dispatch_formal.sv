// Dispatch hazard table: one holder per instrument
module ldw_dispatch_formal
  import ldw_pkg::*;
#(
    parameter int QUEUE_DEPTH = 4
) (
    input logic          clk,
    input logic          rst_n,
    input logic          msg_valid,
    input parsed_msg_t   msg,
    input logic          reanchor_valid,
    input instr_t        reanchor_instrument,
    input reanchor_cmd_t reanchor_cmd,
    input inst_entry_t   inst_entry,
    input logic          fault_halt,
    input part_entry_t   part_entry,
    input epoch_t        epoch,
    input logic          commit_pending,
    input logic          grant_req,
    input instr_t        grant_instrument,
    input logic          purge_release,
    input logic          open_ready,
    input logic          token_ready,
    input logic          token_release,
    input tag_t          release_tag,
    input logic          reject_ready,
    input filter_t       filters            [FILTER_COUNT]
);

  ldw_msg_if msg_if ();
  ldw_table_if table_if ();
  ldw_reanchor_if reanchor_if ();
  ldw_hazard_if hazard_if ();
  ldw_token_if token_if ();
  ldw_rec_if reject_if ();
  ldw_ecc_if ecc_if ();
  gen_t generation;

  assign msg_if.valid = msg_valid;
  assign msg_if.msg = msg;
  assign reanchor_if.cmd_valid = reanchor_valid;
  assign reanchor_if.cmd_instrument = reanchor_instrument;
  assign reanchor_if.cmd = reanchor_cmd;
  assign table_if.inst_entry = inst_entry;
  assign table_if.fault_halt = fault_halt;
  assign table_if.part_entry = part_entry;
  assign table_if.epoch = epoch;
  assign table_if.commit_pending = commit_pending;
  assign hazard_if.grant_req = grant_req;
  assign hazard_if.grant_instrument = grant_instrument;
  assign hazard_if.release_valid = purge_release;
  assign hazard_if.open_ready = open_ready;
  assign token_if.ready = token_ready;
  assign token_if.release_valid = token_release;
  assign token_if.release_tag = release_tag;
  assign reject_if.ready = reject_ready;

  ldw_dispatch #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dispatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .msg_in    (msg_if),
      .tables    (table_if),
      .reanchor  (reanchor_if),
      .hazard    (hazard_if),
      .filters   (filters),
      .token     (token_if),
      .reject_rec(reject_if),
      .ecc       (ecc_if),
      .generation(generation)
  );

  // Reset in the first cycle
  logic initial_cycle = 1'b1;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
  end

  always_comb begin
    if (initial_cycle) begin
      assume (!rst_n);
    end
  end

  // Holders seen at the ports
  logic   [TAG_COUNT-1:0] held_tag;
  instr_t [TAG_COUNT-1:0] held_tag_instrument;
  logic                   held_purge;
  instr_t                 held_purge_instrument;
  logic                   token_accept;

  assign token_accept = token_if.valid && token_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_tag   <= '0;
      held_purge <= 1'b0;
    end else begin
      if (token_release) begin
        held_tag[release_tag] <= 1'b0;
      end
      if (token_accept) begin
        held_tag[token_if.token.tag] <= 1'b1;
        held_tag_instrument[token_if.token.tag] <= token_if.token.msg.instrument;
      end
      if (hazard_if.grant) begin
        held_purge <= 1'b1;
        held_purge_instrument <= grant_instrument;
      end else if (purge_release) begin
        held_purge <= 1'b0;
      end
    end
  end

  // Update releases only tags it holds, and the purge releases only its own
  // grant and holds its request steady until the grant.
  logic   grant_pending;
  instr_t pending_instrument;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_pending <= 1'b0;
    end else begin
      grant_pending <= grant_req && !hazard_if.grant;
    end
    pending_instrument <= grant_instrument;
  end

  always_comb begin
    if (rst_n) begin
      if (token_release) begin
        assume (held_tag[release_tag]);
      end
      if (purge_release) begin
        assume (held_purge);
      end
      if (grant_req) begin
        assume (!held_purge);
      end
      if (grant_pending) begin
        assume (grant_req && grant_instrument == pending_instrument);
      end
    end
  end

  // Hazard table, one holder per instrument
  always_comb begin
    if (rst_n) begin
      for (int a = 0; a < TAG_COUNT; a++) begin
        for (int b = a + 1; b < TAG_COUNT; b++) begin
          assert (!(u_dispatch.u_queue.tag_busy[a] && u_dispatch.u_queue.tag_busy[b]
              && u_dispatch.u_queue.tag_instrument[a] == u_dispatch.u_queue.tag_instrument[b]));
        end
        assert (!(u_dispatch.u_queue.purge_hold && u_dispatch.u_queue.tag_busy[a]
            && u_dispatch.u_queue.tag_instrument[a] == u_dispatch.u_queue.purge_instrument));
      end
    end
  end

  // Port holders match the table, so the table invariant carries over
  always_comb begin
    if (rst_n) begin
      assert (u_dispatch.u_queue.purge_hold == (held_purge || hazard_if.grant));
      if (u_dispatch.u_queue.purge_hold) begin
        assert (u_dispatch.u_queue.purge_instrument == (held_purge ? held_purge_instrument
            : grant_instrument));
      end
      if (hazard_if.grant) begin
        assert (!held_purge);
      end
      for (int t = 0; t < TAG_COUNT; t++) begin
        if (held_tag[t]) begin
          assert (u_dispatch.u_queue.tag_busy[t]);
          assert (u_dispatch.u_queue.tag_instrument[t] == held_tag_instrument[t]);
        end
      end
      if (token_if.valid) begin
        assert (!held_tag[token_if.token.tag]);
        assert (u_dispatch.u_queue.tag_busy[token_if.token.tag]);
        assert (u_dispatch.u_queue.tag_instrument[token_if.token.tag] == token_if.token.msg.instrument);
      end
    end
  end

  // An accepted token or a grant finds its instrument free at the ports
  always_comb begin
    if (rst_n) begin
      if (token_accept) begin
        assert (!held_tag[token_if.token.tag]);
        assert (!(held_purge && held_purge_instrument == token_if.token.msg.instrument));
        for (int t = 0; t < TAG_COUNT; t++) begin
          assert (!(held_tag[t] && held_tag_instrument[t] == token_if.token.msg.instrument));
        end
      end
      if (hazard_if.grant) begin
        for (int t = 0; t < TAG_COUNT; t++) begin
          assert (!(held_tag[t] && held_tag_instrument[t] == grant_instrument));
        end
      end
    end
  end

  // Reachability, including an issue past an older queued slot
  logic passed_older;

  always_comb begin
    passed_older = 1'b0;
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      if (u_dispatch.u_queue.queued[j] && !u_dispatch.u_queue.eligible[j] && u_dispatch.u_queue.entered_before(
              j, int'(u_dispatch.issue_index)
          )) begin
        passed_older = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (held_tag[0] && held_tag[1]);
      cover (hazard_if.grant && held_tag != '0);
      cover (token_accept && held_purge);
      cover (u_dispatch.issue && passed_older);
    end
  end

endmodule
