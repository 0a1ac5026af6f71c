// Circular reader of the level pool. Reads stream into a small buffer while
// the worker is idle, so levels that need no work pass at one per cycle. Each
// entry keeps the filters joined when its read was accepted, because a record
// read before a join may be stale for that filter.
module ldw_purge_scan
  import ldw_pkg::*;
  import ldw_purge_pkg::*;
#(
    // Reduced size shadows the package's full size on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT,
    parameter int LEVEL_COUNT = ldw_pkg::LEVEL_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int SCAN_DEPTH  = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic         run,
    input  filter_mask_t joined,
    input  filter_mask_t retire,
    output level_t       position,

    input filter_t filters[FILTER_COUNT],
    input logic [FILTER_COUNT-1:0][INSTR_COUNT-1:0] masks,

    output logic       req_valid,
    input  logic       req_ready,
    output level_req_t req,
    input  logic       rsp_valid,
    input  level_rsp_t rsp,
    output logic       outstanding,

    output logic        head_valid,
    output scan_entry_t head,
    input  logic        head_pop
);

  localparam int PTR_W = (SCAN_DEPTH > 1) ? $clog2(SCAN_DEPTH) : 1;
  localparam int COUNT_W = $clog2(SCAN_DEPTH + 1);

  level_t                     entry_index   [SCAN_DEPTH];
  filter_mask_t               entry_mask    [SCAN_DEPTH];
  level_rec_t                 entry_record  [SCAN_DEPTH];
  logic                       entry_fault   [SCAN_DEPTH];
  logic                       entry_held    [SCAN_DEPTH];
  filter_mask_t               entry_hit     [SCAN_DEPTH];
  filter_mask_t               fill_hit;
  logic         [  PTR_W-1:0] alloc_ptr;
  logic         [  PTR_W-1:0] fill_ptr;
  logic         [  PTR_W-1:0] head_ptr;
  logic         [COUNT_W-1:0] occupied;
  logic         [COUNT_W-1:0] in_flight;
  logic         [COUNT_W-1:0] occupied_next;
  logic                       fire;
  logic                       fill;
  logic                       pop;

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] pointer);
    return (pointer == PTR_W'(SCAN_DEPTH - 1)) ? '0 : pointer + 1'b1;
  endfunction

  assign fire = req_valid && req_ready;
  assign fill = rsp_valid && in_flight != '0;
  assign pop = head_pop && head_valid;
  assign occupied_next = occupied + COUNT_W'(fire) - COUNT_W'(pop);

  // Read request, held until accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
      position  <= '0;
      alloc_ptr <= '0;
      fill_ptr  <= '0;
      head_ptr  <= '0;
      occupied  <= '0;
      in_flight <= '0;
    end else begin
      if (!req_valid || fire) begin
        req_valid <= run && occupied_next < COUNT_W'(SCAN_DEPTH);
      end
      if (fire) begin
        position  <= (position == level_t'(LEVEL_COUNT - 1)) ? '0 : position + 1'b1;
        alloc_ptr <= advance(alloc_ptr);
      end
      if (fill) begin
        fill_ptr <= advance(fill_ptr);
      end
      if (pop) begin
        head_ptr <= advance(head_ptr);
      end
      occupied  <= occupied_next;
      in_flight <= in_flight + COUNT_W'(fire) - COUNT_W'(fill);
    end
  end

  always_comb begin
    req        = '0;
    req.op     = LVL_READ;
    req.level  = position;
    req.record = '0;
  end

  // Filters that can cover the instrument of the answer. A filter that
  // opens after the read is not in the entry's mask, so its bit here is
  // never used. The masks are padded to every instrument code so that
  // synthesis builds a mux tree per filter.
  logic [FILTER_COUNT-1:0][(1 << INSTR_W)-1:0] masks_by_code;

  always_comb begin
    for (int f = 0; f < FILTER_COUNT; f++) begin
      masks_by_code[f] = (1 << INSTR_W)'(masks[f]);
      fill_hit[f] =
          filter_takes(filters[f], masks_by_code[f][rsp.record.instrument], rsp.record.instrument);
    end
  end

  // Buffer entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int e = 0; e < SCAN_DEPTH; e++) begin
        entry_mask[e] <= '0;
      end
    end else begin
      for (int e = 0; e < SCAN_DEPTH; e++) begin
        if (fire && alloc_ptr == PTR_W'(e)) begin
          entry_mask[e] <= joined & ~retire;
        end else begin
          entry_mask[e] <= entry_mask[e] & ~retire;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < SCAN_DEPTH; e++) begin
      if (fire && alloc_ptr == PTR_W'(e)) begin
        entry_index[e] <= position;
      end
      // A fault answer keeps the identity it carries, and any other refusal
      // reads as a free record
      if (fill && fill_ptr == PTR_W'(e)) begin
        entry_fault[e]  <= rsp.status == LVL_FAULT;
        entry_held[e]   <= rsp.held;
        entry_hit[e]    <= fill_hit;
        entry_record[e] <= (rsp.status inside {LVL_OK, LVL_FAULT}) ? rsp.record : '0;
      end
    end
  end

  assign outstanding = in_flight != '0;
  assign head_valid  = occupied != in_flight;
  assign head.index  = entry_index[head_ptr];
  assign head.mask   = entry_mask[head_ptr];
  assign head.fault  = entry_fault[head_ptr];
  assign head.held   = entry_held[head_ptr];
  assign head.hit    = entry_hit[head_ptr];
  assign head.record = entry_record[head_ptr];

  // Only the record and status of a read are used
  logic unused_rsp;
  assign unused_rsp = ^{rsp.tag, rsp.level, rsp.price, rsp.anchor, rsp.low, rsp.high};

endmodule
