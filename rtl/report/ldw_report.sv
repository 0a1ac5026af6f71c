// Report and level-delta egress. Records from dispatch, update, walk and
// purge are merged into one report FIFO and deltas from update, walk and
// purge into one delta FIFO. One arbiter and one FIFO per stream keep the
// acceptance order, which keeps every instrument's records in order. Each
// stream gives one producer the turn per cycle from a register, and the turn
// rests on update when no producer waits.
module ldw_report
  import ldw_pkg::*;
#(
    parameter int    REPORT_DEPTH = 2,
    parameter string REPORT_IMPL  = "FLOP",
    parameter int    DELTA_DEPTH  = 2,
    parameter string DELTA_IMPL   = "FLOP"
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
           ldw_rec_if.consumer                        dispatch_rec,
           ldw_rec_if.consumer                        update_rec,
           ldw_rec_if.consumer                        walk_rec,
           ldw_rec_if.consumer                        purge_rec,
           ldw_dlt_if.consumer                        update_dlt,
           ldw_dlt_if.consumer                        walk_dlt,
           ldw_dlt_if.consumer                        purge_dlt,
    output logic               [      RPT_BEAT_W-1:0] m_axis_rpt_tdata,
    output logic               [    RPT_BEAT_W/8-1:0] m_axis_rpt_tkeep,
    output logic                                      m_axis_rpt_tlast,
    output logic                                      m_axis_rpt_tvalid,
    input  logic                                      m_axis_rpt_tready,
    output logic               [         DELTA_W-1:0] m_axis_dlt_tdata,
    output logic                                      m_axis_dlt_tlast,
    output logic                                      m_axis_dlt_tvalid,
    input  logic                                      m_axis_dlt_tready,
    output logic                                      rpt_snoop_valid,
    output rec_beat_t                                 rpt_snoop_beat,
    output logic               [RECORDS_PER_BEAT-1:0] mc_seen_valid,
    output gen_t               [RECORDS_PER_BEAT-1:0] mc_seen_generation
);

  localparam int REC_PORTS = 4;
  localparam int DLT_PORTS = 3;
  localparam int RECORD_BYTES = RECORD_W / 8;
  localparam int TYPE_W = 4;
  localparam int FLAG_W = 3;

  // The FIFOs leave out the bits that the interface keeps zero: the upper
  // bits of rec_type and flags, the reserved byte of a delta and all but the
  // lowest bit of its side.
  typedef struct packed {
    logic [31:0]       quantity;
    logic [31:0]       price;
    logic [63:0]       other;
    order_id_t         order_id;
    logic [15:0]       aux;
    logic [7:0]        detail;
    instr_t            instrument;
    epoch_t            epoch;
    code_t             code;
    logic [FLAG_W-1:0] flags;
    logic [TYPE_W-1:0] rec_type;
  } stored_record_t;

  typedef struct packed {
    logic                                  pair;
    stored_record_t [RECORDS_PER_BEAT-1:0] records;
  } stored_beat_t;

  typedef struct packed {
    logic [15:0] order_count;
    logic [47:0] total_quantity;
    price_t      price;
    epoch_t      epoch;
    instr_t      instrument;
    logic        side;
  } stored_delta_t;

  localparam int STORED_BEAT_W = $bits(stored_beat_t);
  localparam int STORED_DELTA_W = $bits(stored_delta_t);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic stored_beat_t stored_beat(rec_beat_t beat);
    stored_beat_t stored;
    stored.pair = beat.count == 2'd2;
    for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
      stored.records[r].quantity = beat.records[r].quantity;
      stored.records[r].price = beat.records[r].price;
      stored.records[r].other = beat.records[r].other;
      stored.records[r].order_id = beat.records[r].order_id;
      stored.records[r].aux = beat.records[r].aux;
      stored.records[r].detail = beat.records[r].detail;
      stored.records[r].instrument = beat.records[r].instrument;
      stored.records[r].epoch = beat.records[r].epoch;
      stored.records[r].code = beat.records[r].code;
      stored.records[r].flags = beat.records[r].flags[FLAG_W-1:0];
      stored.records[r].rec_type = beat.records[r].rec_type[TYPE_W-1:0];
    end
    return stored;
  endfunction

  function automatic record_t full_record(stored_record_t stored);
    record_t record;
    record.quantity = stored.quantity;
    record.price = stored.price;
    record.other = stored.other;
    record.order_id = stored.order_id;
    record.aux = stored.aux;
    record.detail = stored.detail;
    record.instrument = stored.instrument;
    record.epoch = stored.epoch;
    record.code = stored.code;
    record.flags = 8'(stored.flags);
    record.rec_type = 8'(stored.rec_type);
    return record;
  endfunction

  function automatic stored_delta_t stored_delta(delta_t delta);
    stored_delta_t stored;
    stored.order_count = delta.order_count;
    stored.total_quantity = delta.total_quantity;
    stored.price = delta.price;
    stored.epoch = delta.epoch;
    stored.instrument = delta.instrument;
    stored.side = delta.side[0];
    return stored;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Report stream
  logic         [    REC_PORTS-1:0]                    rec_valid;
  logic         [    REC_PORTS-1:0]                    rec_ready;
  rec_beat_t    [    REC_PORTS-1:0]                    rec_beat;
  logic         [    REC_PORTS-1:0][STORED_BEAT_W-1:0] rec_data;
  logic         [STORED_BEAT_W-1:0]                    rpt_data;
  stored_beat_t                                        rpt_stored;
  rec_beat_t                                           rpt_beat;
  logic                                                rec_push;
  logic         [STORED_BEAT_W-1:0]                    rec_push_data;
  stored_beat_t                                        rec_push_beat;

  assign rec_valid = {purge_rec.valid, walk_rec.valid, update_rec.valid, dispatch_rec.valid};
  assign rec_beat = {purge_rec.beat, walk_rec.beat, update_rec.beat, dispatch_rec.beat};
  assign dispatch_rec.ready = rec_ready[0];
  assign update_rec.ready = rec_ready[1];
  assign walk_rec.ready = rec_ready[2];
  assign purge_rec.ready = rec_ready[3];

  always_comb begin
    for (int p = 0; p < REC_PORTS; p++) begin
      rec_data[p] = stored_beat(rec_beat[p]);
    end
  end

  ldw_report_merge #(
      .WIDTH(STORED_BEAT_W),
      .PORTS(REC_PORTS),
      .PARK (1),
      .DEPTH(REPORT_DEPTH),
      .IMPL (REPORT_IMPL)
  ) u_rpt_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_valid),
      .in_ready (rec_ready),
      .in_data  (rec_data),
      .push     (rec_push),
      .push_data(rec_push_data),
      .out_valid(m_axis_rpt_tvalid),
      .out_ready(m_axis_rpt_tready),
      .out_data (rpt_data)
  );

  // MASS_CANCEL records in the cycle after their acceptance, for the purge's
  // done counts. The register keeps the producer data off the output port.
  assign rec_push_beat = stored_beat_t'(rec_push_data);

  always_ff @(posedge clk) begin
    for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
      if (!rst_n) begin
        mc_seen_valid[r] <= 1'b0;
      end else begin
        mc_seen_valid[r] <= rec_push && (r == 0 || rec_push_beat.pair)
            && rec_push_beat.records[r].rec_type == TYPE_W'(REC_MASS_CANCEL);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
      mc_seen_generation[r] <= rec_push_beat.records[r].other[GEN_W-1:0];
    end
  end

  // A single record leaves the upper half zero and unkept
  always_comb begin
    rpt_stored = stored_beat_t'(rpt_data);
    rpt_beat.count = rpt_stored.pair ? 2'd2 : 2'd1;
    rpt_beat.records[0] = full_record(rpt_stored.records[0]);
    rpt_beat.records[1] = rpt_stored.pair ? full_record(rpt_stored.records[1]) : '0;
    m_axis_rpt_tdata = rpt_beat.records;
    m_axis_rpt_tkeep = '1;
    if (!rpt_stored.pair) begin
      m_axis_rpt_tkeep[RPT_BEAT_W/8-1:RECORD_BYTES] = '0;
    end
  end

  assign m_axis_rpt_tlast = 1'b1;

  // Snoop register. The counters take the beat one cycle after it leaves,
  // because the port's ready arrives too late to pass through to cfg.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rpt_snoop_valid <= 1'b0;
    end else begin
      rpt_snoop_valid <= m_axis_rpt_tvalid && m_axis_rpt_tready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axis_rpt_tvalid && m_axis_rpt_tready) begin
      rpt_snoop_beat <= rpt_beat;
    end
  end

  // Delta stream
  logic          [     DLT_PORTS-1:0]                     dlt_valid;
  logic          [     DLT_PORTS-1:0]                     dlt_ready;
  delta_t        [     DLT_PORTS-1:0]                     dlt_delta;
  logic          [     DLT_PORTS-1:0][STORED_DELTA_W-1:0] dlt_data;
  logic          [STORED_DELTA_W-1:0]                     dlt_out_data;
  stored_delta_t                                          dlt_stored;
  delta_t                                                 dlt_out;

  assign dlt_valid = {purge_dlt.valid, walk_dlt.valid, update_dlt.valid};
  assign dlt_delta = {purge_dlt.delta, walk_dlt.delta, update_dlt.delta};
  assign update_dlt.ready = dlt_ready[0];
  assign walk_dlt.ready = dlt_ready[1];
  assign purge_dlt.ready = dlt_ready[2];

  always_comb begin
    for (int p = 0; p < DLT_PORTS; p++) begin
      dlt_data[p] = stored_delta(dlt_delta[p]);
    end
  end

  // Delta pushes need no snoop
  /* verilator lint_off PINCONNECTEMPTY */
  ldw_report_merge #(
      .WIDTH(STORED_DELTA_W),
      .PORTS(DLT_PORTS),
      .PARK (0),
      .DEPTH(DELTA_DEPTH),
      .IMPL (DELTA_IMPL)
  ) u_dlt_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dlt_valid),
      .in_ready (dlt_ready),
      .in_data  (dlt_data),
      .push     (),
      .push_data(),
      .out_valid(m_axis_dlt_tvalid),
      .out_ready(m_axis_dlt_tready),
      .out_data (dlt_out_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    dlt_stored = stored_delta_t'(dlt_out_data);
    dlt_out.order_count = dlt_stored.order_count;
    dlt_out.total_quantity = dlt_stored.total_quantity;
    dlt_out.price = dlt_stored.price;
    dlt_out.reserved = '0;
    dlt_out.epoch = dlt_stored.epoch;
    dlt_out.instrument = dlt_stored.instrument;
    dlt_out.side = 8'(dlt_stored.side);
  end

  assign m_axis_dlt_tdata = dlt_out;
  assign m_axis_dlt_tlast = 1'b1;

endmodule
