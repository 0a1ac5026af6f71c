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
    output logic                          loss_valid,
    output loss_t                         loss,
           ldw_ecc_if.source              ecc
);

  localparam int ADDR_W = (BUCKET_COUNT > 1) ? $clog2(BUCKET_COUNT) : 1;
  // The purge is granted at most once per PURGE_PORT_WINDOW cycles, so its
  // answer has left before the next grant and one entry keeps it at full rate
  localparam int UPD_RESPONSE_DEPTH = 3;
  localparam int PRG_RESPONSE_DEPTH = (PURGE_PORT_WINDOW >= 3) ? 1 : 4 - PURGE_PORT_WINDOW;
  localparam int PENDING_DEPTH = 4;
  localparam int PREFETCH_DEPTH = 4;
  localparam int ECC_DEPTH = 4;
  localparam int CLIENTS = 2;
  localparam int CLIENT_UPD = 0;
  localparam int CLIENT_PRG = 1;
  localparam int CHECKS = WALK_COUNT + 2 * CLIENTS;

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

  // Port views
  logic             [   WALK_COUNT-1:0]             walk_valid;
  bucket_walk_req_t [   WALK_COUNT-1:0]             walk_req;
  logic             [   WALK_COUNT-1:0]             walk_ready;
  logic             [      CLIENTS-1:0]             client_valid;
  bucket_req_t      [      CLIENTS-1:0]             client_req;
  logic             [      CLIENTS-1:0]             client_ready;

  // Per-source accesses
  access_t          [   WALK_COUNT-1:0]             walk_access;
  logic             [   WALK_COUNT-1:0]             walk_is_read;
  logic             [   WALK_COUNT-1:0]             walk_is_splice;
  logic             [   WALK_COUNT-1:0]             walk_eligible;
  access_t          [      CLIENTS-1:0]             client_access;
  logic             [      CLIENTS-1:0]             client_eligible;
  logic             [      CLIENTS-1:0]             client_rmw;
  logic             [      CLIENTS-1:0]             client_chain;
  logic             [      CLIENTS-1:0]             client_alloc;
  logic             [      CLIENTS-1:0]             client_full;
  logic             [      CLIENTS-1:0]             client_bad_op;
  logic             [      CLIENTS-1:0]             client_is_splice;
  logic             [      CLIENTS-1:0]             client_credit;
  bucket_link_t     [      CLIENTS-1:0]             client_new_link;
  slot_status_t     [      CLIENTS-1:0]             client_new_status;
  access_t                                          writeback_access;
  access_t                                          prefetch_access;
  access_t                                          access;

  // Arbitration
  logic             [   WALK_COUNT-1:0]             walk_write_ready;
  logic             [   WALK_COUNT-1:0]             walk_read_ready;
  logic             [   WALK_COUNT-1:0]             walk_write_grant;
  logic             [   WALK_COUNT-1:0]             walk_read_grant;
  logic                                             upd_grant;
  logic                                             prg_grant;
  logic             [      CLIENTS-1:0]             client_grant;
  logic                                             writeback_grant;
  logic                                             prefetch_grant;
  logic                                             prg_window_open;
  logic                                             prg_access;

  // Pending rows
  bucket_t          [       CHECKS-1:0]             check_bucket;
  logic             [       CHECKS-1:0]             check_hit;
  logic                                             pending_empty;
  logic                                             pending_room_one;
  logic                                             pending_room_two;
  logic                                             writeback_valid;
  logic                                             writeback_prg;
  logic                                             writeback_new;
  bucket_t                                          writeback_bucket;
  bucket_enable_t                                   writeback_enable;
  bucket_word_t                                     writeback_word;
  logic                                             pending_alloc;
  logic                                             pending_chain;
  logic                                             pending_prg;
  bucket_t                                          pending_bucket;
  slot_attr_t                                       pending_attr;
  slot_status_t                                     pending_status;
  bucket_link_t                                     pending_new_link;

  // Free list
  logic                                             prefetch_request;
  logic                                             prefetch_urgent;
  bucket_t                                          prefetch_bucket;
  logic                                             splice_ready;
  logic                                             splice_grant;
  bucket_t                                          splice_head;
  logic             [CHAIN_COUNT_W-1:0]             splice_count;
  bucket_link_t                                     splice_link;
  logic                                             alloc_available;
  logic                                             alloc_exhausted;
  bucket_t                                          alloc_bucket;
  logic                                             alloc_pop;
  logic                                             alloc_busy;

  // RAM side
  logic             [       ADDR_W-1:0]             ram_addr;
  bucket_enable_t                                   ram_en;
  logic             [       ADDR_W-1:0]             link_addr;
  logic             [   SLOT_COUNT-1:0][ADDR_W-1:0] attr_addr;
  logic             [   SLOT_COUNT-1:0][ADDR_W-1:0] status_addr;
  bucket_link_t                                     link_rdata;
  slot_attr_t       [   SLOT_COUNT-1:0]             attr_rdata;
  slot_status_t     [   SLOT_COUNT-1:0]             status_rdata;
  bucket_enable_t                                   raw_corrected;
  bucket_enable_t                                   raw_uncorrectable;
  bucket_enable_t                                   read_corrected;
  bucket_enable_t                                   read_uncorrectable;
  bucket_word_t                                     read_word;
  logic             [   SLOT_COUNT-1:0]             slot_empty;

  // Read stage and answers
  stage_t                                           stage;
  stage_t                                           stage_next;
  logic             [   WALK_COUNT-1:0]             walk_answer;
  logic                                             ecc_room;
  logic             [      CLIENTS-1:0]             response_push;
  logic             [      CLIENTS-1:0]             response_valid;
  logic             [      CLIENTS-1:0]             response_ready;
  bucket_rsp_t      [      CLIENTS-1:0]             response_data;
  logic                                             live_write;
  logic                                             port_open;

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
    ldw_bucket_walk_request u_request (
        .req          (walk_req[p]),
        .port_open    (port_open),
        .bucket_hit   (check_hit[p]),
        .ecc_room     (ecc_room),
        .pending_empty(pending_empty),
        .splice_ready (splice_ready),
        .splice_link  (splice_link),
        .address      (walk_access[p].address),
        .read         (walk_access[p].read),
        .write        (walk_access[p].write),
        .word         (walk_access[p].word),
        .is_read      (walk_is_read[p]),
        .is_splice    (walk_is_splice[p]),
        .eligible     (walk_eligible[p])
    );

    assign check_bucket[p] = walk_req[p].bucket;
    assign walk_ready[p]   = walk_is_read[p] ? walk_read_ready[p] : walk_write_ready[p];
  end

  // Update and purge requests
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_request
    ldw_bucket_client_request u_request (
        .req             (client_req[c]),
        .port_open       (port_open),
        .credit          (client_credit[c]),
        .window_open     (c == CLIENT_PRG ? prg_window_open : 1'b1),
        .bucket_hit      (check_hit[WALK_COUNT+2*c]),
        .prev_hit        (check_hit[WALK_COUNT+2*c+1]),
        .ecc_room        (ecc_room),
        .pending_room_one(pending_room_one),
        .pending_room_two(pending_room_two),
        .pending_empty   (pending_empty),
        .splice_ready    (splice_ready),
        .splice_link     (splice_link),
        .alloc_available (alloc_available),
        .alloc_exhausted (alloc_exhausted),
        .alloc_busy      (alloc_busy),
        .alloc_bucket    (alloc_bucket),
        .address         (client_access[c].address),
        .read            (client_access[c].read),
        .write           (client_access[c].write),
        .word            (client_access[c].word),
        .eligible        (client_eligible[c]),
        .rmw             (client_rmw[c]),
        .chain           (client_chain[c]),
        .alloc           (client_alloc[c]),
        .full            (client_full[c]),
        .bad_op          (client_bad_op[c]),
        .is_splice       (client_is_splice[c]),
        .new_link        (client_new_link[c]),
        .new_status      (client_new_status[c])
    );

    assign check_bucket[WALK_COUNT+2*c]   = client_req[c].bucket;
    assign check_bucket[WALK_COUNT+2*c+1] = client_req[c].prev;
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
    pending_bucket = client_access[CLIENT_UPD].address;
    pending_attr = '0;
    pending_status = '0;
    pending_new_link = '0;
    for (int c = 0; c < CLIENTS; c++) begin
      if (client_grant[c]) begin
        pending_alloc = client_rmw[c];
        pending_bucket = client_access[c].address;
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
      .alloc_bucket    (pending_bucket),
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
      .free_count            (free_count),
      .loss_valid            (loss_valid),
      .loss                  (loss)
  );

  // RAMs. Each RAM gets its own copy of the address, held at zero while that
  // RAM is idle. The gate keeps the copies apart through synthesis, so no
  // address net reaches the macros of all nine RAMs.
  assign ram_addr = access.address[ADDR_W-1:0];
  assign ram_en = access.read | access.write;
  assign link_addr = ram_en.link ? ram_addr : '0;

  for (genvar s = 0; s < SLOT_COUNT; s++) begin : g_slot_addr
    assign attr_addr[s]   = ram_en.attr[s] ? ram_addr : '0;
    assign status_addr[s] = ram_en.status[s] ? ram_addr : '0;
  end

  ldw_ram_secded #(
      .DEPTH          (BUCKET_COUNT),
      .DATA_WIDTH     ($bits(bucket_link_t)),
      .REGISTER_OUTPUT(1'b0)
  ) u_link_ram (
      .clk          (clk),
      .rst_n        (rst_n),
      .en           (ram_en.link),
      .we           (access.write.link),
      .addr         (link_addr),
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
        .en           (ram_en.attr[s]),
        .we           (access.write.attr[s]),
        .addr         (attr_addr[s]),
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
        .en           (ram_en.status[s]),
        .we           (access.write.status[s]),
        .addr         (status_addr[s]),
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
      walk_answer <= '0;
    end else begin
      stage <= stage_next;
      walk_answer[0] <= stage_next.valid && stage_next.source == SOURCE_WALK0;
      walk_answer[1] <= stage_next.valid && stage_next.source == SOURCE_WALK1;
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

  // Walk answers, never held back. The answer valids are gated with port_open,
  // which is low in every reset cycle like rst_n and low besides only in the
  // cycle after one, when no answer is pending. Each valid is then one gate
  // from a flop and the early port_open node rather than a source decode.
  assign walk0.rsp_valid = walk_answer[0] && port_open;
  assign walk1.rsp_valid = walk_answer[1] && port_open;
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
  assign response_push[CLIENT_UPD] = stage.valid && stage.source == SOURCE_UPD;
  assign response_push[CLIENT_PRG] = stage.valid && stage.source == SOURCE_PRG;
  assign response_ready[CLIENT_UPD] = upd.rsp_ready;
  assign response_ready[CLIENT_PRG] = prg.rsp_ready;
  assign upd.rsp_valid = response_valid[CLIENT_UPD];
  assign prg.rsp_valid = response_valid[CLIENT_PRG];
  assign upd.rsp = response_data[CLIENT_UPD];
  assign prg.rsp = response_data[CLIENT_PRG];

  ldw_bucket_respond #(
      .UPD_DEPTH(UPD_RESPONSE_DEPTH),
      .PRG_DEPTH(PRG_RESPONSE_DEPTH)
  ) u_respond (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_open         (port_open),
      .push              (response_push),
      .tag               (stage.tag),
      .bucket            (stage.bucket),
      .slot              (stage.slot),
      .bad_op            (stage.bad_op),
      .full              (stage.full),
      .alloc             (stage.alloc),
      .alloc_bucket      (stage.alloc_bucket),
      .read_word         (read_word),
      .read_corrected    (read_corrected),
      .read_uncorrectable(read_uncorrectable),
      .credit            (client_credit),
      .rsp_valid         (response_valid),
      .rsp_ready         (response_ready),
      .rsp_data          (response_data)
  );

  assign alloc_pop = stage.valid && stage.alloc && !raw_uncorrectable.link;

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
  logic unused_checker_inputs;
  assign unused_checker_inputs = ^{prg_access, live_write};

endmodule
