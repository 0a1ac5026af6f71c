// Bucket store: exclusive ownership of every bucket
module ldw_bucket_formal
  import ldw_pkg::*;
#(
    /* verilator lint_off VARHIDDEN */
    parameter int BUCKET_COUNT = 4
    /* verilator lint_on VARHIDDEN */
) (
    input logic             clk,
    input logic             rst_n,
    input logic             walk0_valid,
    input bucket_walk_req_t walk0_req,
    input logic             walk1_valid,
    input bucket_walk_req_t walk1_req,
    input logic             upd_valid,
    input bucket_req_t      upd_req,
    input logic             upd_rsp_ready,
    input logic             prg_valid,
    input bucket_req_t      prg_req,
    input logic             prg_rsp_ready
);

  localparam int ADDR_W = (BUCKET_COUNT > 1) ? $clog2(BUCKET_COUNT) : 1;
  localparam int PREFETCH_DEPTH = 4;

  ldw_bucket_walk_if walk0_if ();
  ldw_bucket_walk_if walk1_if ();
  ldw_bucket_if upd_if ();
  ldw_bucket_if prg_if ();
  ldw_ecc_if ecc_if ();
  logic              clear_done;
  logic [BUCKET_W:0] free_count;

  assign walk0_if.req_valid = walk0_valid;
  assign walk0_if.req = walk0_req;
  assign walk1_if.req_valid = walk1_valid;
  assign walk1_if.req = walk1_req;
  assign upd_if.req_valid = upd_valid;
  assign upd_if.req = upd_req;
  assign upd_if.rsp_ready = upd_rsp_ready;
  assign prg_if.req_valid = prg_valid;
  assign prg_if.req = prg_req;
  assign prg_if.rsp_ready = prg_rsp_ready;

  ldw_bucket #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_bucket (
      .clk       (clk),
      .rst_n     (rst_n),
      .walk0     (walk0_if),
      .walk1     (walk1_if),
      .upd       (upd_if),
      .prg       (prg_if),
      .clear_done(clear_done),
      .free_count(free_count),
      .ecc       (ecc_if)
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

  // Shadow free map and link words
  logic         [BUCKET_COUNT-1:0] free_map;
  logic         [BUCKET_COUNT-1:0] written_map;
  bucket_link_t [BUCKET_COUNT-1:0] link_map;
  logic         [BUCKET_COUNT-1:0] has_next_map;
  bucket_t      [BUCKET_COUNT-1:0] next_map;
  logic         [      ADDR_W-1:0] access_row;

  assign access_row = u_bucket.access.address[ADDR_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_map <= '0;
    end else if (u_bucket.access.write.link) begin
      written_map[access_row] <= 1'b1;
      link_map[access_row] <= u_bucket.access.word.link;
    end
  end

  always_comb begin
    for (int b = 0; b < BUCKET_COUNT; b++) begin
      has_next_map[b] = written_map[b] && link_map[b].has_next;
      next_map[b] = link_map[b].next;
    end
  end

  // The link decoder is cut in the script. A read of a written row returns
  // that word without ECC flags, which keeps the parity logic out of the
  // proof, and a read of any other row returns anything.
  logic              link_read;
  logic [ADDR_W-1:0] link_read_row;

  always_ff @(posedge clk) begin
    link_read <= u_bucket.u_link_ram.en && !u_bucket.u_link_ram.we;
    link_read_row <= u_bucket.u_link_ram.addr;
  end

  always_comb begin
    if (rst_n && link_read && written_map[link_read_row]) begin
      assume (u_bucket.u_link_ram.decoded_data == link_map[link_read_row]);
      assume (!u_bucket.u_link_ram.decoded_corrected);
      assume (!u_bucket.u_link_ram.decoded_uncorrectable);
    end
  end

  // A chain handed to FREE_CHAIN, followed from its head through the links
  function automatic logic chain_ok(bucket_t head, bucket_t tail, logic [CHAIN_COUNT_W-1:0] count,
                                    output logic [BUCKET_COUNT-1:0] members);
    bucket_t position;
    logic    ok;
    members  = '0;
    ok       = count != '0 && count <= CHAIN_COUNT_W'(BUCKET_COUNT);
    position = head;
    for (int i = 0; i < BUCKET_COUNT; i++) begin
      if (CHAIN_COUNT_W'(i) < count) begin
        if (int'(position) >= BUCKET_COUNT) begin
          ok = 1'b0;
        end else if (free_map[ADDR_W'(position)] || members[ADDR_W'(position)]) begin
          ok = 1'b0;
        end else begin
          members[ADDR_W'(position)] = 1'b1;
          if (CHAIN_COUNT_W'(i + 1) < count) begin
            ok = ok && has_next_map[ADDR_W'(position)];
            position = next_map[ADDR_W'(position)];
          end
        end
      end
    end
    return ok && position == tail;
  endfunction

  function automatic logic in_range(bucket_t bucket);
    return int'(bucket) < BUCKET_COUNT;
  endfunction

  function automatic logic live(bucket_t bucket);
    return in_range(bucket) && !free_map[ADDR_W'(bucket)];
  endfunction

  // Client rules, at acceptance
  logic             [  WALK_COUNT-1:0] walk_accept;
  bucket_walk_req_t [  WALK_COUNT-1:0] walk_request;
  logic             [             1:0] client_accept;
  bucket_req_t      [             1:0] client_request;
  logic             [BUCKET_COUNT-1:0] splice_members;

  assign walk_accept = {walk1_valid && walk1_if.req_ready, walk0_valid && walk0_if.req_ready};
  assign walk_request = {walk1_req, walk0_req};
  assign client_accept = {prg_valid && prg_if.req_ready, upd_valid && upd_if.req_ready};
  assign client_request = {prg_req, upd_req};

  always_comb begin
    splice_members = '0;
    if (rst_n) begin
      for (int p = 0; p < WALK_COUNT; p++) begin
        if (walk_accept[p]) begin
          assume (in_range(walk_request[p].bucket));
          unique case (walk_request[p].op)
            BW_WRITE: begin
              assume (live(walk_request[p].bucket));
            end
            BW_FREE_CHAIN: begin
              assume (chain_ok(
                  walk_request[p].bucket,
                  walk_request[p].tail,
                  walk_request[p].count,
                  splice_members
              ));
            end
            default: begin
            end
          endcase
        end
      end
      for (int c = 0; c < 2; c++) begin
        if (client_accept[c]) begin
          assume (in_range(client_request[c].bucket));
          unique case (client_request[c].op)
            BKT_WRITE, BKT_INSERT: begin
              assume (live(client_request[c].bucket));
            end
            BKT_ALLOC: begin
              if (client_request[c].prev_valid) begin
                assume (live(client_request[c].prev));
              end
            end
            BKT_FREE_CHAIN: begin
              assume (chain_ok(
                  client_request[c].bucket,
                  client_request[c].tail,
                  client_request[c].count,
                  splice_members
              ));
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_map <= '1;
    end else begin
      if (u_bucket.splice_grant) begin
        free_map <= free_map | splice_members;
      end
      if (u_bucket.alloc_pop) begin
        free_map[ADDR_W'(u_bucket.alloc_bucket)] <= 1'b0;
      end
    end
  end

  // Buckets the server holds as free: above the high-water mark, in the
  // prefetch queue and on the list
  logic [BUCKET_COUNT-1:0] server_free;
  logic                    duplicate;

  always_comb begin
    bucket_t bucket;
    logic    listed;
    server_free = '0;
    duplicate   = 1'b0;

    for (int b = 0; b < BUCKET_COUNT; b++) begin
      if (u_bucket.u_freelist.high_water <= (BUCKET_W + 1)'(b)) begin
        server_free[b] = 1'b1;
      end
    end

    for (int i = 0; i < PREFETCH_DEPTH; i++) begin
      if (i < int'(u_bucket.u_freelist.u_prefetch_queue.g_flop.u_fifo.count_q)) begin
        bucket = u_bucket.u_freelist.u_prefetch_queue.g_flop.u_fifo.entries[
            (int'(u_bucket.u_freelist.u_prefetch_queue.g_flop.u_fifo.read_pointer) + i)
            % PREFETCH_DEPTH];
        if (!in_range(bucket) || server_free[ADDR_W'(bucket)]) begin
          duplicate = 1'b1;
        end
        server_free[ADDR_W'(bucket)] = 1'b1;
      end
    end

    listed = u_bucket.u_freelist.list_valid;
    bucket = u_bucket.u_freelist.list_head;
    for (int i = 0; i <= BUCKET_COUNT; i++) begin
      if (listed) begin
        if (!in_range(bucket) || server_free[ADDR_W'(bucket)]) begin
          duplicate = 1'b1;
        end
        server_free[ADDR_W'(bucket)] = 1'b1;
        listed = has_next_map[ADDR_W'(bucket)];
        bucket = next_map[ADDR_W'(bucket)];
      end
    end
  end

  // The free-bucket count lags the free map by one cycle
  logic              counted;
  logic [BUCKET_W:0] free_total;

  always_ff @(posedge clk) begin
    counted <= rst_n;
    free_total <= (BUCKET_W + 1)'($countones(free_map));
  end

  // Ownership
  always_comb begin
    if (rst_n) begin
      assert (!duplicate);
      assert (server_free == free_map);
      if (counted) begin
        assert (free_count == free_total);
      end
      if (u_bucket.alloc_pop) begin
        assert (in_range(u_bucket.alloc_bucket) && free_map[ADDR_W'(u_bucket.alloc_bucket)]);
      end
      if (u_bucket.live_write) begin
        assert (live(u_bucket.access.address));
      end
    end
  end

  // Reachability
  logic [BUCKET_COUNT-1:0] used_map;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_map <= '0;
    end else if (u_bucket.alloc_pop) begin
      used_map[ADDR_W'(u_bucket.alloc_bucket)] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (u_bucket.splice_grant && $countones(splice_members) >= 2);
      cover (u_bucket.alloc_pop && used_map[ADDR_W'(u_bucket.alloc_bucket)]);
      cover (u_bucket.writeback_grant && u_bucket.writeback_new);
      cover (u_bucket.walk_write_grant != '0 && u_bucket.splice_grant);
    end
  end

endmodule
