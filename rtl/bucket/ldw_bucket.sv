// Bucket store server. Nine SECDED RAMs (link, four slot attributes, four slot
// statuses) share one address per cycle, and the arbiter gives that access to
// a walk write, an internal write-back, a walk read, update, purge or the
// free-list refill. Walk reads answer in the next cycle straight from the
// decoders. Update and purge answers are queued per port in acceptance order,
// and inserts and chained allocations finish their link write through the
// pending-row table.
module ldw_bucket
  import ldw_pkg::*;
#(
    // Reduced size shadows the package's full size on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int BUCKET_COUNT = ldw_pkg::BUCKET_COUNT
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    ldw_bucket_walk_if.server walk0,
    ldw_bucket_walk_if.server walk1,
    ldw_bucket_if.server      upd,
    ldw_bucket_if.server      prg,

    output logic                          clear_done,
    output logic             [BUCKET_W:0] free_count,
           ldw_ecc_if.source              ecc
);

  localparam int ADDR_W = (BUCKET_COUNT > 1) ? $clog2(BUCKET_COUNT) : 1;
  localparam int RESPONSE_DEPTH = 3;
  localparam int RESPONSE_COUNT_W = $clog2(RESPONSE_DEPTH + 1);
  localparam int PENDING_DEPTH = 4;
  localparam int PREFETCH_DEPTH = 4;
  localparam int ECC_DEPTH = 4;
  localparam int CLIENTS = 2;
  localparam int CLIENT_UPD = 0;
  localparam int CLIENT_PRG = 1;
  localparam int CHECKS = WALK_COUNT + CLIENTS;

  typedef enum logic [2:0] {
    SOURCE_NONE,
    SOURCE_WALK0,
    SOURCE_WALK1,
    SOURCE_UPD,
    SOURCE_PRG,
    SOURCE_PREFETCH
  } source_e;

  typedef struct packed {
    bucket_t        address;
    bucket_enable_t read;
    bucket_enable_t write;
    bucket_word_t   word;
  } access_t;

  typedef struct packed {
    logic           valid;
    source_e        source;
    tag_t           tag;
    logic           instrument_valid;
    instr_t         instrument;
    bucket_t        address;
    bucket_t        bucket;
    slot_t          slot;
    bucket_enable_t read;
    logic           rmw;
    logic           alloc;
    logic           full;
    logic           bad_op;
    bucket_t        alloc_bucket;
  } stage_t;

  // New bucket: slot 0 newest, the empty slots ahead of it in time order
  function automatic logic [SLOT_COUNT-1:0][SLOT_W-1:0] alloc_order();
    logic [SLOT_COUNT-1:0][SLOT_W-1:0] order;
    for (int i = 0; i < SLOT_COUNT - 1; i++) begin
      order[i] = slot_t'(i + 1);
    end
    order[SLOT_COUNT-1] = '0;
    return order;
  endfunction

  localparam bucket_enable_t ALLOC_WRITE = '{link: 1'b1, attr: SLOT_COUNT'(1), status: '1};
  localparam bucket_enable_t LINK_ONLY = '{link: 1'b1, attr: '0, status: '0};

  // Port views
  logic             [      WALK_COUNT-1:0] walk_valid;
  bucket_walk_req_t [      WALK_COUNT-1:0] walk_req;
  logic             [      WALK_COUNT-1:0] walk_ready;
  logic             [         CLIENTS-1:0] client_valid;
  bucket_req_t      [         CLIENTS-1:0] client_req;
  logic             [         CLIENTS-1:0] client_ready;

  // Per-source accesses
  access_t          [      WALK_COUNT-1:0] walk_access;
  logic             [      WALK_COUNT-1:0] walk_is_read;
  logic             [      WALK_COUNT-1:0] walk_is_splice;
  logic             [      WALK_COUNT-1:0] walk_eligible;
  access_t          [         CLIENTS-1:0] client_access;
  logic             [         CLIENTS-1:0] client_eligible;
  logic             [         CLIENTS-1:0] client_rmw;
  logic             [         CLIENTS-1:0] client_chain;
  logic             [         CLIENTS-1:0] client_alloc;
  logic             [         CLIENTS-1:0] client_full;
  logic             [         CLIENTS-1:0] client_bad_op;
  logic             [         CLIENTS-1:0] client_is_splice;
  logic             [         CLIENTS-1:0] client_credit;
  bucket_link_t     [         CLIENTS-1:0] client_new_link;
  slot_status_t     [         CLIENTS-1:0] client_new_status;
  access_t                                 writeback_access;
  access_t                                 prefetch_access;
  access_t                                 access;

  // Arbitration
  logic             [      WALK_COUNT-1:0] walk_write_ready;
  logic             [      WALK_COUNT-1:0] walk_read_ready;
  logic             [      WALK_COUNT-1:0] walk_write_grant;
  logic             [      WALK_COUNT-1:0] walk_read_grant;
  logic                                    upd_grant;
  logic                                    prg_grant;
  logic             [         CLIENTS-1:0] client_grant;
  logic                                    writeback_grant;
  logic                                    prefetch_grant;
  logic                                    prg_window_open;
  logic                                    prg_access;

  // Pending rows
  bucket_t          [          CHECKS-1:0] check_bucket;
  logic             [          CHECKS-1:0] check_hit;
  logic                                    pending_empty;
  logic                                    pending_room_one;
  logic                                    pending_room_two;
  logic                                    writeback_valid;
  logic                                    writeback_prg;
  logic                                    writeback_new;
  bucket_t                                 writeback_bucket;
  bucket_enable_t                          writeback_enable;
  bucket_word_t                            writeback_word;
  logic                                    pending_alloc;
  logic                                    pending_chain;
  logic                                    pending_prg;
  slot_attr_t                              pending_attr;
  slot_status_t                            pending_status;
  bucket_link_t                            pending_new_link;

  // Free list
  logic                                    prefetch_request;
  logic                                    prefetch_urgent;
  bucket_t                                 prefetch_bucket;
  logic                                    splice_ready;
  logic                                    splice_grant;
  bucket_t                                 splice_head;
  logic             [   CHAIN_COUNT_W-1:0] splice_count;
  bucket_link_t                            splice_link;
  logic                                    alloc_available;
  logic                                    alloc_exhausted;
  bucket_t                                 alloc_bucket;
  logic                                    alloc_pop;
  logic                                    alloc_busy;

  // RAM side
  logic             [          ADDR_W-1:0] ram_addr;
  bucket_link_t                            link_rdata;
  slot_attr_t       [      SLOT_COUNT-1:0] attr_rdata;
  slot_status_t     [      SLOT_COUNT-1:0] status_rdata;
  bucket_enable_t                          raw_corrected;
  bucket_enable_t                          raw_uncorrectable;
  bucket_enable_t                          read_corrected;
  bucket_enable_t                          read_uncorrectable;
  bucket_word_t                            read_word;
  logic             [      SLOT_COUNT-1:0] slot_empty;

  // Read stage and answers
  stage_t                                  stage;
  stage_t                                  stage_next;
  logic                                    ecc_room;
  logic             [         CLIENTS-1:0] response_push;
  logic             [         CLIENTS-1:0] response_push_ready;
  bucket_rsp_t                             response;
  logic             [         CLIENTS-1:0] response_valid;
  logic             [         CLIENTS-1:0] response_ready;
  bucket_rsp_t      [         CLIENTS-1:0] response_data;
  logic             [RESPONSE_COUNT_W-1:0] response_count      [CLIENTS];
  logic                                    live_write;
  logic                                    port_open;

  assign walk_valid[0] = walk0.req_valid;
  assign walk_valid[1] = walk1.req_valid;
  assign walk_req[0] = walk0.req;
  assign walk_req[1] = walk1.req;
  assign walk0.req_ready = walk_ready[0];
  assign walk1.req_ready = walk_ready[1];

  assign client_valid[CLIENT_UPD] = upd.req_valid;
  assign client_valid[CLIENT_PRG] = prg.req_valid;
  assign client_req[CLIENT_UPD] = upd.req;
  assign client_req[CLIENT_PRG] = prg.req;
  assign upd.req_ready = client_ready[CLIENT_UPD];
  assign prg.req_ready = client_ready[CLIENT_PRG];
  assign client_grant = {prg_grant, upd_grant};

  // Start-up. The store needs no clearing because the high-water counter
  // hands out never-used buckets first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_done <= 1'b0;
    end else begin
      clear_done <= 1'b1;
    end
  end

  // Ports close in the first cycle of a reset, before any flop has cleared
  assign port_open = clear_done && rst_n;

  // Walk requests
  for (genvar p = 0; p < WALK_COUNT; p++) begin : g_walk_request
    always_comb begin
      walk_access[p] = '0;
      walk_access[p].address = walk_req[p].bucket;
      walk_is_read[p] = 1'b0;
      walk_is_splice[p] = 1'b0;
      unique case (walk_req[p].op)
        BW_READ: begin
          walk_is_read[p] = 1'b1;
          walk_access[p].read = '1;
        end
        BW_WRITE: begin
          walk_access[p].write = walk_req[p].enable;
          walk_access[p].word  = walk_req[p].word;
        end
        BW_FREE_CHAIN: begin
          walk_is_splice[p] = 1'b1;
          walk_access[p].address = walk_req[p].tail;
          walk_access[p].write = LINK_ONLY;
          walk_access[p].word.link = splice_link;
        end
        default: begin
        end
      endcase

      walk_eligible[p] = port_open && !check_hit[p];
      if (walk_is_read[p]) begin
        walk_eligible[p] = walk_eligible[p] && ecc_room;
      end
      if (walk_is_splice[p]) begin
        walk_eligible[p] = port_open && splice_ready && pending_empty;
      end
    end

    assign check_bucket[p] = walk_access[p].address;
    assign walk_ready[p]   = walk_is_read[p] ? walk_read_ready[p] : walk_write_ready[p];
  end

  // Update and purge requests
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_request
    always_comb begin
      client_new_link[c] = '{
          has_next: 1'b0,
          next: '0,
          level: client_req[c].level,
          order: alloc_order()
      };
      client_new_status[c] = '{valid: 1'b1, quantity: client_req[c].word.status[0].quantity};

      client_access[c] = '0;
      client_access[c].address = client_req[c].bucket;
      client_rmw[c] = 1'b0;
      client_chain[c] = 1'b0;
      client_alloc[c] = 1'b0;
      client_full[c] = 1'b0;
      client_bad_op[c] = 1'b0;
      client_is_splice[c] = 1'b0;
      client_eligible[c] = port_open && client_credit[c];

      unique case (client_req[c].op)
        BKT_READ: begin
          client_access[c].read = '1;
          client_eligible[c] = client_eligible[c] && !check_hit[WALK_COUNT+c] && ecc_room;
        end
        BKT_WRITE: begin
          client_access[c].write = client_req[c].enable;
          client_access[c].word = client_req[c].word;
          client_eligible[c] = client_eligible[c] && !check_hit[WALK_COUNT+c];
        end
        BKT_INSERT: begin
          client_access[c].read.link = 1'b1;
          client_rmw[c] = 1'b1;
          client_eligible[c] = client_eligible[c] && !check_hit[WALK_COUNT+c] && ecc_room &&
              pending_room_one;
        end
        BKT_ALLOC: begin
          if (alloc_exhausted) begin
            client_full[c] = 1'b1;
          end else if (client_req[c].prev_valid) begin
            client_access[c].address = client_req[c].prev;
            client_access[c].read.link = 1'b1;
            client_rmw[c] = 1'b1;
            client_chain[c] = 1'b1;
            client_alloc[c] = 1'b1;
            client_eligible[c] = client_eligible[c] && alloc_available && !alloc_busy &&
                !check_hit[WALK_COUNT+c] && ecc_room && pending_room_two;
          end else begin
            client_access[c].address = alloc_bucket;
            client_access[c].write = ALLOC_WRITE;
            client_access[c].word.link = client_new_link[c];
            client_access[c].word.attr[0] = client_req[c].word.attr[0];
            client_access[c].word.status[0] = client_new_status[c];
            client_alloc[c] = 1'b1;
            client_eligible[c] = client_eligible[c] && alloc_available && !alloc_busy;
          end
        end
        BKT_FREE_CHAIN: begin
          client_access[c].address = client_req[c].tail;
          client_access[c].write = LINK_ONLY;
          client_access[c].word.link = splice_link;
          client_is_splice[c] = 1'b1;
          client_eligible[c] = client_eligible[c] && splice_ready && pending_empty;
        end
        default: begin
          client_bad_op[c] = 1'b1;
        end
      endcase

      if (c == CLIENT_PRG) begin
        client_eligible[c] = client_eligible[c] && prg_window_open;
      end
    end

    assign check_bucket[WALK_COUNT+c] = client_access[c].address;

    // One answer slot per accepted request, counting the one in the read stage
    assign client_credit[c] = RESPONSE_COUNT_W'(response_count[c]) +
        RESPONSE_COUNT_W'(stage.valid && stage.source == (c == CLIENT_UPD ? SOURCE_UPD : SOURCE_PRG))
        < RESPONSE_COUNT_W'(RESPONSE_DEPTH);
  end

  // At most one allocation between its grant and its queue pop
  assign alloc_busy = stage.valid && stage.alloc;

  // Arbitration
  ldw_bucket_arbiter u_arbiter (
      .clk                (clk),
      .rst_n              (rst_n),
      .walk_write_valid   (walk_valid & ~walk_is_read),
      .walk_write_eligible(walk_eligible & ~walk_is_read),
      .walk_read_valid    (walk_valid & walk_is_read),
      .walk_read_eligible (walk_eligible & walk_is_read),
      .walk_write_ready   (walk_write_ready),
      .walk_read_ready    (walk_read_ready),
      .walk_write_grant   (walk_write_grant),
      .walk_read_grant    (walk_read_grant),
      .upd_valid          (client_valid[CLIENT_UPD]),
      .upd_eligible       (client_eligible[CLIENT_UPD]),
      .upd_ready          (client_ready[CLIENT_UPD]),
      .upd_grant          (upd_grant),
      .prg_valid          (client_valid[CLIENT_PRG]),
      .prg_eligible       (client_eligible[CLIENT_PRG]),
      .prg_ready          (client_ready[CLIENT_PRG]),
      .prg_grant          (prg_grant),
      .writeback_request  (writeback_valid),
      .writeback_prg      (writeback_prg),
      .writeback_grant    (writeback_grant),
      .prefetch_request   (prefetch_request && ecc_room),
      .prefetch_urgent    (prefetch_urgent),
      .prefetch_grant     (prefetch_grant),
      .prg_window_open    (prg_window_open),
      .prg_access         (prg_access)
  );

  // Internal accesses
  always_comb begin
    writeback_access = '0;
    writeback_access.address = writeback_bucket;
    writeback_access.write = writeback_enable;
    writeback_access.word = writeback_word;

    prefetch_access = '0;
    prefetch_access.address = prefetch_bucket;
    prefetch_access.read.link = 1'b1;
  end

  // Granted access
  always_comb begin
    access = '0;
    for (int p = 0; p < WALK_COUNT; p++) begin
      if (walk_write_grant[p] || walk_read_grant[p]) begin
        access = walk_access[p];
      end
    end
    for (int c = 0; c < CLIENTS; c++) begin
      if (client_grant[c]) begin
        access = client_access[c];
      end
    end
    if (writeback_grant) begin
      access = writeback_access;
    end
    if (prefetch_grant) begin
      access = prefetch_access;
    end
  end

  // Splices from either walk port or either client
  always_comb begin
    splice_grant = 1'b0;
    splice_head  = '0;
    splice_count = '0;
    for (int p = 0; p < WALK_COUNT; p++) begin
      if (walk_write_grant[p] && walk_is_splice[p]) begin
        splice_grant = 1'b1;
        splice_head  = walk_req[p].bucket;
        splice_count = walk_req[p].count;
      end
    end
    for (int c = 0; c < CLIENTS; c++) begin
      if (client_grant[c] && client_is_splice[c]) begin
        splice_grant = 1'b1;
        splice_head  = client_req[c].bucket;
        splice_count = client_req[c].count;
      end
    end
  end

  // Pending rows opened by the granted client
  always_comb begin
    pending_alloc = 1'b0;
    pending_chain = 1'b0;
    pending_prg = prg_grant;
    pending_attr = '0;
    pending_status = '0;
    pending_new_link = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (client_grant[c]) begin
        pending_alloc = client_rmw[c];
        pending_chain = client_chain[c];
        pending_new_link = client_new_link[c];
        if (client_chain[c]) begin
          pending_attr   = client_req[c].word.attr[0];
          pending_status = client_new_status[c];
        end else begin
          pending_attr   = client_req[c].word.attr[client_req[c].slot];
          pending_status = client_req[c].word.status[client_req[c].slot];
        end
      end
    end
  end

  ldw_bucket_pending #(
      .DEPTH (PENDING_DEPTH),
      .CHECKS(CHECKS)
  ) u_pending (
      .clk             (clk),
      .rst_n           (rst_n),
      .check_bucket    (check_bucket),
      .check_hit       (check_hit),
      .empty           (pending_empty),
      .room_one        (pending_room_one),
      .room_two        (pending_room_two),
      .alloc_valid     (pending_alloc),
      .alloc_chain     (pending_chain),
      .alloc_prg       (pending_prg),
      .alloc_bucket    (access.address),
      .alloc_slot      (upd_grant ? client_req[CLIENT_UPD].slot : client_req[CLIENT_PRG].slot),
      .alloc_attr      (pending_attr),
      .alloc_status    (pending_status),
      .alloc_new_bucket(alloc_bucket),
      .alloc_new_link  (pending_new_link),
      .resolve_valid   (stage.valid && stage.rmw),
      .resolve_fault   (raw_uncorrectable.link),
      .resolve_link    (link_rdata),
      .prg_window_open (prg_window_open),
      .write_valid     (writeback_valid),
      .write_prg       (writeback_prg),
      .write_new       (writeback_new),
      .write_bucket    (writeback_bucket),
      .write_enable    (writeback_enable),
      .write_word      (writeback_word),
      .write_grant     (writeback_grant)
  );

  // Free list
  ldw_bucket_freelist #(
      .BUCKET_COUNT  (BUCKET_COUNT),
      .PREFETCH_DEPTH(PREFETCH_DEPTH)
  ) u_freelist (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .prefetch_request      (prefetch_request),
      .prefetch_urgent       (prefetch_urgent),
      .prefetch_bucket       (prefetch_bucket),
      .prefetch_grant        (prefetch_grant),
      .prefetch_link         (link_rdata),
      .prefetch_uncorrectable(raw_uncorrectable.link),
      .splice_ready          (splice_ready),
      .splice_grant          (splice_grant),
      .splice_head           (splice_head),
      .splice_count          (splice_count),
      .splice_link           (splice_link),
      .alloc_available       (alloc_available),
      .alloc_exhausted       (alloc_exhausted),
      .alloc_bucket          (alloc_bucket),
      .alloc_pop             (alloc_pop),
      .free_count            (free_count)
  );

  // RAMs
  assign ram_addr = access.address[ADDR_W-1:0];

  ldw_ram_secded #(
      .DEPTH          (BUCKET_COUNT),
      .DATA_WIDTH     ($bits(bucket_link_t)),
      .REGISTER_OUTPUT(1'b0)
  ) u_link_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (access.read.link || access.write.link),
      .we           (access.write.link),
      .addr         (ram_addr),
      .wdata        (access.word.link),
      .rdata        (link_rdata),
      .corrected    (raw_corrected.link),
      .uncorrectable(raw_uncorrectable.link)
  );

  for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_slot_ram
    ldw_ram_secded #(
        .DEPTH          (BUCKET_COUNT),
        .DATA_WIDTH     ($bits(slot_attr_t)),
        .REGISTER_OUTPUT(1'b0)
    ) u_attr_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .en           (access.read.attr[s] || access.write.attr[s]),
        .we           (access.write.attr[s]),
        .addr         (ram_addr),
        .wdata        (access.word.attr[s]),
        .rdata        (attr_rdata[s]),
        .corrected    (raw_corrected.attr[s]),
        .uncorrectable(raw_uncorrectable.attr[s])
    );

    ldw_ram_secded #(
        .DEPTH          (BUCKET_COUNT),
        .DATA_WIDTH     ($bits(slot_status_t)),
        .REGISTER_OUTPUT(1'b0)
    ) u_status_ram (
        .clk          (clk),
        .rst_n        (rst_n),
        .en           (access.read.status[s] || access.write.status[s]),
        .we           (access.write.status[s]),
        .addr         (ram_addr),
        .wdata        (access.word.status[s]),
        .rdata        (status_rdata[s]),
        .corrected    (raw_corrected.status[s]),
        .uncorrectable(raw_uncorrectable.status[s])
    );
  end

  // Read stage
  always_comb begin
    stage_next = '0;
    stage_next.address = access.address;
    stage_next.read = access.read;
    stage_next.alloc_bucket = alloc_bucket;
    for (int p = 0; p < WALK_COUNT; p++) begin
      if (walk_read_grant[p]) begin
        stage_next.valid = 1'b1;
        stage_next.source = (p == 0) ? SOURCE_WALK0 : SOURCE_WALK1;
        stage_next.instrument_valid = 1'b1;
        stage_next.instrument = walk_req[p].instrument;
        stage_next.bucket = walk_req[p].bucket;
      end
    end
    for (int c = 0; c < CLIENTS; c++) begin
      if (client_grant[c]) begin
        stage_next.valid = 1'b1;
        stage_next.source = (c == CLIENT_UPD) ? SOURCE_UPD : SOURCE_PRG;
        stage_next.tag = client_req[c].tag;
        stage_next.instrument_valid = 1'b1;
        stage_next.instrument = client_req[c].instrument;
        stage_next.bucket = client_req[c].bucket;
        stage_next.slot = client_req[c].slot;
        stage_next.rmw = client_rmw[c];
        stage_next.alloc = client_alloc[c];
        stage_next.full = client_full[c];
        stage_next.bad_op = client_bad_op[c];
      end
    end
    if (prefetch_grant) begin
      stage_next.valid  = 1'b1;
      stage_next.source = SOURCE_PREFETCH;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= stage_next;
    end
  end

  // Decoded words. The attribute word of an empty slot is ignored, so its
  // ECC flags are dropped unless the status word itself could not be trusted.
  always_comb begin
    read_word = '0;
    if (stage.read.link) begin
      read_word.link = link_rdata;
    end
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (stage.read.attr[s]) begin
        read_word.attr[s] = attr_rdata[s];
      end
      if (stage.read.status[s]) begin
        read_word.status[s] = status_rdata[s];
      end
      slot_empty[s] = stage.read.status[s] && !raw_uncorrectable.status[s] &&
          !status_rdata[s].valid;
    end

    read_corrected = raw_corrected;
    read_uncorrectable = raw_uncorrectable;
    read_corrected.attr = raw_corrected.attr & ~slot_empty;
    read_uncorrectable.attr = raw_uncorrectable.attr & ~slot_empty;
  end

  // Walk answers, never held back
  assign walk0.rsp_valid = stage.valid && stage.source == SOURCE_WALK0 && rst_n;
  assign walk1.rsp_valid = stage.valid && stage.source == SOURCE_WALK1 && rst_n;
  assign walk0.rsp = '{
          word: read_word,
          corrected: read_corrected,
          uncorrectable: read_uncorrectable
      };
  assign walk1.rsp = '{
          word: read_word,
          corrected: read_corrected,
          uncorrectable: read_uncorrectable
      };

  // Update and purge answers
  always_comb begin
    response.tag = stage.tag;
    response.bucket = stage.bucket;
    response.slot = stage.slot;
    response.word = read_word;
    response.corrected = read_corrected;
    response.uncorrectable = read_uncorrectable;
    if (stage.bad_op || read_uncorrectable != '0) begin
      response.status = BKT_FAULT;
    end else if (stage.full) begin
      response.status = BKT_FULL;
    end else begin
      response.status = BKT_OK;
      if (stage.alloc) begin
        response.bucket = stage.alloc_bucket;
        response.slot   = '0;
      end
    end
  end

  assign alloc_pop = stage.valid && stage.alloc && !raw_uncorrectable.link;

  assign response_push[CLIENT_UPD] = stage.valid && stage.source == SOURCE_UPD;
  assign response_push[CLIENT_PRG] = stage.valid && stage.source == SOURCE_PRG;
  assign response_ready[CLIENT_UPD] = upd.rsp_ready;
  assign response_ready[CLIENT_PRG] = prg.rsp_ready;
  assign upd.rsp_valid = response_valid[CLIENT_UPD];
  assign prg.rsp_valid = response_valid[CLIENT_PRG];
  assign upd.rsp = response_data[CLIENT_UPD];
  assign prg.rsp = response_data[CLIENT_PRG];

  for (genvar c = 0; c < CLIENTS; c++) begin : g_response
    ldw_fifo #(
        .WIDTH($bits(bucket_rsp_t)),
        .DEPTH(RESPONSE_DEPTH),
        .IMPL ("FLOP")
    ) u_response_fifo (
        .clk    (clk),
        .rst_n  (rst_n),
        .s_valid(response_push[c]),
        .s_ready(response_push_ready[c]),
        .s_data (response),
        .m_valid(response_valid[c]),
        .m_ready(response_ready[c]),
        .m_data (response_data[c]),
        .count  (response_count[c])
    );
  end

  // ECC events
  ldw_bucket_ecc #(
      .DEPTH(ECC_DEPTH)
  ) u_ecc (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flag_valid           (stage.valid && (read_corrected | read_uncorrectable) != '0),
      .flag_corrected       (read_corrected),
      .flag_uncorrectable   (read_uncorrectable),
      .flag_bucket          (stage.address),
      .flag_instrument_valid(stage.instrument_valid),
      .flag_instrument      (stage.instrument),
      .room                 (ecc_room),
      .event_valid          (ecc.valid),
      .event_data           (ecc.ecc)
  );

  // Writes that must land on a live bucket, for the bound checker
  assign live_write = access.write != '0 && !splice_grant && !(writeback_grant && writeback_new) &&
      !(|client_grant && stage_next.alloc && !stage_next.rmw);

  if (ADDR_W < BUCKET_W) begin : g_unused_address
    logic unused_address_bits;
    assign unused_address_bits = ^access.address[BUCKET_W-1:ADDR_W];
  end

  // Read by the bound checker only
  logic unused_response_ready;
  assign unused_response_ready = ^{response_push_ready, prg_access, live_write};

endmodule
