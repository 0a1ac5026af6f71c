// Report and level-delta egress. Records from dispatch, update, walk and
// purge are merged into one report FIFO and deltas from update, walk and
// purge into one delta FIFO. One arbiter and one FIFO per stream keep the
// acceptance order, which keeps every instrument's records in order. The
// producer ready signals depend on the producer valids in the same cycle.
module ldw_report
  import ldw_pkg::*;
#(
    parameter int    REPORT_DEPTH = 64,
    parameter string REPORT_IMPL  = "BANKED",
    parameter int    DELTA_DEPTH  = 16,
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
    output logic                                      dlt_snoop_valid,
    output delta_t                                    dlt_snoop_delta,
    output logic               [RECORDS_PER_BEAT-1:0] mc_seen_valid,
    output gen_t               [RECORDS_PER_BEAT-1:0] mc_seen_generation
);

  localparam int REC_PORTS = 4;
  localparam int DLT_PORTS = 3;
  localparam int BEAT_W = $bits(rec_beat_t);
  localparam int RECORD_BYTES = RECORD_W / 8;

  // Report stream
  logic      [REC_PORTS-1:0]             rec_valid;
  logic      [REC_PORTS-1:0]             rec_ready;
  logic      [REC_PORTS-1:0][BEAT_W-1:0] rec_data;
  logic      [   BEAT_W-1:0]             rpt_data;
  rec_beat_t                             rpt_beat;
  logic                                  rec_push;
  logic      [   BEAT_W-1:0]             rec_push_data;
  rec_beat_t                             rec_push_beat;

  assign rec_valid = {purge_rec.valid, walk_rec.valid, update_rec.valid, dispatch_rec.valid};
  assign rec_data = {purge_rec.beat, walk_rec.beat, update_rec.beat, dispatch_rec.beat};
  assign dispatch_rec.ready = rec_ready[0];
  assign update_rec.ready = rec_ready[1];
  assign walk_rec.ready = rec_ready[2];
  assign purge_rec.ready = rec_ready[3];

  ldw_report_merge #(
      .WIDTH(BEAT_W),
      .PORTS(REC_PORTS),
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

  // MASS_CANCEL records as they are accepted, for the purge's done counts
  always_comb begin
    rec_push_beat = rec_beat_t'(rec_push_data);
    for (int r = 0; r < RECORDS_PER_BEAT; r++) begin
      mc_seen_valid[r] = rec_push && rec_push_beat.count > 2'(r)
          && rec_push_beat.records[r].rec_type == REC_MASS_CANCEL;
      mc_seen_generation[r] = rec_push_beat.records[r].other[GEN_W-1:0];
    end
  end

  // A single record leaves the upper half zero and unkept
  always_comb begin
    rpt_beat = rec_beat_t'(rpt_data);
    m_axis_rpt_tdata = rpt_beat.records;
    m_axis_rpt_tkeep = '1;
    if (rpt_beat.count != 2'd2) begin
      m_axis_rpt_tdata[RPT_BEAT_W-1:RECORD_W] = '0;
      m_axis_rpt_tkeep[RPT_BEAT_W/8-1:RECORD_BYTES] = '0;
    end
  end

  assign m_axis_rpt_tlast = 1'b1;
  assign rpt_snoop_valid  = m_axis_rpt_tvalid && m_axis_rpt_tready;
  assign rpt_snoop_beat   = rpt_beat;

  // Delta stream
  logic [DLT_PORTS-1:0]              dlt_valid;
  logic [DLT_PORTS-1:0]              dlt_ready;
  logic [DLT_PORTS-1:0][DELTA_W-1:0] dlt_data;

  assign dlt_valid = {purge_dlt.valid, walk_dlt.valid, update_dlt.valid};
  assign dlt_data = {purge_dlt.delta, walk_dlt.delta, update_dlt.delta};
  assign update_dlt.ready = dlt_ready[0];
  assign walk_dlt.ready = dlt_ready[1];
  assign purge_dlt.ready = dlt_ready[2];

  // Delta pushes need no snoop
  /* verilator lint_off PINCONNECTEMPTY */
  ldw_report_merge #(
      .WIDTH(DELTA_W),
      .PORTS(DLT_PORTS),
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
      .out_data (m_axis_dlt_tdata)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axis_dlt_tlast = 1'b1;
  assign dlt_snoop_valid  = m_axis_dlt_tvalid && m_axis_dlt_tready;
  assign dlt_snoop_delta  = delta_t'(m_axis_dlt_tdata);

endmodule
