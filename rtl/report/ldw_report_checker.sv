// Report assertions
module ldw_report_checker
  import ldw_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic      [             3:0] rec_valid,
    input logic      [             3:0] rec_ready,
    input rec_beat_t [             3:0] rec_beat,
    input logic      [             2:0] dlt_valid,
    input logic      [             2:0] dlt_ready,
    input delta_t    [             2:0] dlt_delta,
    input logic      [  RPT_BEAT_W-1:0] rpt_tdata,
    input logic      [RPT_BEAT_W/8-1:0] rpt_tkeep,
    input logic                         rpt_tvalid,
    input logic                         rpt_tready,
    input logic      [     DELTA_W-1:0] dlt_tdata,
    input logic                         dlt_tvalid,
    input logic                         dlt_tready,
    input logic                         snoop_valid
);

  // Outputs quiet in reset
  assert property (@(posedge clk) !rst_n |-> !rpt_tvalid && !dlt_tvalid);

  // Egress holds under backpressure
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_tvalid && !rpt_tready |=> rpt_tvalid && $stable(
      rpt_tdata
  ) && $stable(
      rpt_tkeep
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      dlt_tvalid && !dlt_tready |=> dlt_tvalid && $stable(
      dlt_tdata
  ));

  // Snoop one cycle after each transfer
  assert property (@(posedge clk) disable iff (!rst_n) snoop_valid == $past(
      rpt_tvalid && rpt_tready
  ));

  // One or two records per beat
  assert property (@(posedge clk) disable iff (!rst_n)
      rpt_tvalid |-> rpt_tkeep == '1 || rpt_tkeep == {{(RPT_BEAT_W / 16) {1'b0}},
                                                     {(RPT_BEAT_W / 16) {1'b1}}});

  // Producers hold their beats
  for (genvar p = 0; p < 4; p++) begin : g_rec
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[p] && !rec_ready[p] |=> rec_valid[p] && $stable(
        rec_beat[p]
    ));
    assert property (@(posedge clk) disable iff (!rst_n)
        rec_valid[p] |-> rec_beat[p].count inside {2'd1, 2'd2});
  end

  for (genvar p = 0; p < 3; p++) begin : g_dlt
    assert property (@(posedge clk) disable iff (!rst_n)
        dlt_valid[p] && !dlt_ready[p] |=> dlt_valid[p] && $stable(
        dlt_delta[p]
    ));
  end

  // Bits the FIFOs do not store are zero
  for (genvar p = 0; p < 4; p++) begin : g_rec_zero
    for (genvar r = 0; r < RECORDS_PER_BEAT; r++) begin : g_record
      assert property (@(posedge clk) disable iff (!rst_n)
          rec_valid[p] && rec_beat[p].count > 2'(r) |->
          rec_beat[p].records[r].rec_type[7:4] == '0 && rec_beat[p].records[r].flags[7:3] == '0);
    end
  end

  for (genvar p = 0; p < 3; p++) begin : g_dlt_zero
    assert property (@(posedge clk) disable iff (!rst_n)
        dlt_valid[p] |-> dlt_delta[p].side[7:1] == '0 && dlt_delta[p].reserved == '0);
  end

endmodule

bind ldw_report ldw_report_checker u_report_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .rec_valid  (rec_valid),
    .rec_ready  (rec_ready),
    .rec_beat   (rec_beat),
    .dlt_valid  (dlt_valid),
    .dlt_ready  (dlt_ready),
    .dlt_delta  (dlt_delta),
    .rpt_tdata  (m_axis_rpt_tdata),
    .rpt_tkeep  (m_axis_rpt_tkeep),
    .rpt_tvalid (m_axis_rpt_tvalid),
    .rpt_tready (m_axis_rpt_tready),
    .dlt_tdata  (m_axis_dlt_tdata),
    .dlt_tvalid (m_axis_dlt_tvalid),
    .dlt_tready (m_axis_dlt_tready),
    .snoop_valid(rpt_snoop_valid)
);
