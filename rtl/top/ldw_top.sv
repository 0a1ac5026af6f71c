// Ludlow-STP top level
module ldw_top
  import ldw_pkg::*;
#(
    // Reduced sizes shadow the package's full sizes on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT  = ldw_pkg::INSTR_COUNT,
    parameter int PART_COUNT   = ldw_pkg::PART_COUNT,
    parameter int BUCKET_COUNT = ldw_pkg::BUCKET_COUNT,
    parameter int LEVEL_COUNT  = ldw_pkg::LEVEL_COUNT,
    parameter int LEVEL_SETS   = ldw_pkg::LEVEL_SETS,
    parameter int OID_ROWS     = ldw_pkg::OID_ROWS
    /* verilator lint_on VARHIDDEN */
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [   MSG_BEAT_W-1:0] s_axis_msg_tdata,
    input  logic [ MSG_BEAT_W/8-1:0] s_axis_msg_tkeep,
    input  logic                     s_axis_msg_tlast,
    input  logic                     s_axis_msg_tvalid,
    output logic                     s_axis_msg_tready,
    output logic [   RPT_BEAT_W-1:0] m_axis_rpt_tdata,
    output logic [ RPT_BEAT_W/8-1:0] m_axis_rpt_tkeep,
    output logic                     m_axis_rpt_tlast,
    output logic                     m_axis_rpt_tvalid,
    input  logic                     m_axis_rpt_tready,
    output logic [      DELTA_W-1:0] m_axis_dlt_tdata,
    output logic                     m_axis_dlt_tlast,
    output logic                     m_axis_dlt_tvalid,
    input  logic                     m_axis_dlt_tready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [              2:0] s_axil_awprot,
    input  logic                     s_axil_awvalid,
    output logic                     s_axil_awready,
    input  logic [  AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                     s_axil_wvalid,
    output logic                     s_axil_wready,
    output logic [              1:0] s_axil_bresp,
    output logic                     s_axil_bvalid,
    input  logic                     s_axil_bready,
    input  logic [  AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [              2:0] s_axil_arprot,
    input  logic                     s_axil_arvalid,
    output logic                     s_axil_arready,
    output logic [  AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [              1:0] s_axil_rresp,
    output logic                     s_axil_rvalid,
    input  logic                     s_axil_rready,
    output logic                     irq_error
);


  // The report takes one producer beat per cycle, so two lanes see every
  // mass-cancel record at the moment it is accepted
  localparam int SEEN_LANES = RECORDS_PER_BEAT;
  localparam int INGRESS_DEPTH = 4;

  // Unit interfaces
  ldw_msg_if msg_path ();
  ldw_table_if tables ();
  ldw_reanchor_if reanchor ();
  ldw_hazard_if hazard ();
  ldw_token_if issue ();
  ldw_walk_if walk_cmd0 ();
  ldw_walk_if walk_cmd1 ();

  ldw_oid_if oid_upd ();
  ldw_oid_if oid_prg ();
  ldw_oid_del_if oid_walk_del ();
  ldw_oid_del_if oid_prg_del ();
  ldw_level_if level_upd ();
  ldw_level_if level_walk ();
  ldw_level_if level_prg ();
  ldw_bucket_if bucket_upd ();

  ldw_bucket_if bucket_prg ();
  ldw_bucket_walk_if bucket_walk0 ();
  ldw_bucket_walk_if bucket_walk1 ();

  ldw_rec_if dispatch_rec ();
  ldw_rec_if update_rec ();
  ldw_rec_if walk_rec ();
  ldw_rec_if purge_rec ();
  ldw_dlt_if update_dlt ();
  ldw_dlt_if walk_dlt ();
  ldw_dlt_if purge_dlt ();

  ldw_ecc_if oid_ecc ();
  ldw_ecc_if level_ecc ();
  ldw_ecc_if bucket_ecc ();
  ldw_ecc_if dispatch_ecc ();

  ldw_sweep_if oid_sweep ();
  ldw_sweep_if level_sweep ();

  // Side signals
  filter_t                                 filters            [FILTER_COUNT];
  logic                                    oid_clear_done;
  logic                                    level_clear_done;
  logic                                    bucket_clear_done;
  logic                                    clear_done;
  logic                                    oid_lost;
  logic                                    background_loss;
  logic      [                 BUCKET_W:0] free_count;
  gen_t                                    generation;
  logic                                    framing_error;
  logic                                    sequence_gap;
  seq_t                                    gap_sequence;
  logic      [                        3:0] msg_count;
  seq_t                                    last_sequence;
  logic      [$clog2(INGRESS_DEPTH+1)-1:0] ingress_held;
  logic                                    ingress_left;
  logic                                    rpt_snoop_valid;
  rec_beat_t                               rpt_snoop_beat;
  logic      [             SEEN_LANES-1:0] mc_seen_valid;
  gen_t      [             SEEN_LANES-1:0] mc_seen_generation;
  logic      [              TAG_COUNT-1:0] update_busy;

  assign clear_done = oid_clear_done && level_clear_done && bucket_clear_done;

  // Loss counts
  logic                      oid_entry_lost;
  logic                      purge_lost_valid;
  logic  [CHAIN_COUNT_W-1:0] purge_lost_buckets;
  logic  [LEVEL_COUNT_W-1:0] purge_lost_orders;

  // Storage loss reports
  logic                      level_loss_valid;
  loss_t                     level_loss;
  logic                      bucket_loss_valid;
  loss_t                     bucket_loss;

  // Recovery
  logic  [  INSTR_COUNT-1:0] fault_halt_mask;
  logic                      recovery_open;


  // Message front
  ldw_ingress #(
      .INSTR_COUNT(INSTR_COUNT),
      .PART_COUNT (PART_COUNT),
      .FIFO_DEPTH (INGRESS_DEPTH)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear_done       (clear_done),
      .s_axis_msg_tdata (s_axis_msg_tdata),
      .s_axis_msg_tkeep (s_axis_msg_tkeep),
      .s_axis_msg_tlast (s_axis_msg_tlast),
      .s_axis_msg_tvalid(s_axis_msg_tvalid),
      .s_axis_msg_tready(s_axis_msg_tready),
      .msg_out          (msg_path),
      .framing_error    (framing_error),
      .sequence_gap     (sequence_gap),
      .gap_sequence     (gap_sequence),
      .msg_count        (msg_count),
      .last_sequence    (last_sequence),
      .held_count       (ingress_held),
      .held_left        (ingress_left)
  );

  ldw_dispatch u_dispatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .msg_in    (msg_path),
      .tables    (tables),
      .reanchor  (reanchor),
      .hazard    (hazard),
      .filters   (filters),
      .token     (issue),
      .reject_rec(dispatch_rec),
      .ecc       (dispatch_ecc),
      .generation(generation)
  );

  ldw_cfg #(
      .INSTR_COUNT  (INSTR_COUNT),
      .PART_COUNT   (PART_COUNT),
      .INGRESS_DEPTH(INGRESS_DEPTH)
  ) u_cfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq_error        (irq_error),
      .tables           (tables),
      .reanchor         (reanchor),
      .oid_ecc          (oid_ecc),
      .level_ecc        (level_ecc),
      .bucket_ecc       (bucket_ecc),
      .dispatch_ecc     (dispatch_ecc),
      .clear_done       (clear_done),
      .oid_lost         (oid_lost),
      .background_loss  (background_loss),
      .oid_entry_lost   (oid_entry_lost),
      .lost_valid       (purge_lost_valid),
      .lost_buckets     (purge_lost_buckets),
      .lost_orders      (purge_lost_orders),
      .level_loss_valid (level_loss_valid),
      .level_loss       (level_loss),
      .bucket_loss_valid(bucket_loss_valid),
      .bucket_loss      (bucket_loss),
      .fault_halt_mask  (fault_halt_mask),
      .recovery_open    (recovery_open),
      .generation       (generation),
      .framing_error    (framing_error),
      .sequence_gap     (sequence_gap),
      .gap_sequence     (gap_sequence),
      .msg_count        (msg_count),
      .last_sequence    (last_sequence),
      .held_count       (ingress_held),
      .held_left        (ingress_left),
      .msg_watch        (msg_path),
      .rpt_snoop_valid  (rpt_snoop_valid),
      .rpt_snoop_beat   (rpt_snoop_beat)
  );

  // Engine
  ldw_update u_update (
      .clk     (clk),
      .rst_n   (rst_n),
      .token   (issue),
      .oid     (oid_upd),
      .level   (level_upd),
      .bucket  (bucket_upd),
      .walk0   (walk_cmd0),
      .walk1   (walk_cmd1),
      .rec     (update_rec),
      .dlt     (update_dlt),
      .reanchor(reanchor),
      .filters (filters),
      .busy    (update_busy)
  );

  ldw_walk u_walk (
      .clk    (clk),
      .rst_n  (rst_n),
      .cmd0   (walk_cmd0),
      .cmd1   (walk_cmd1),
      .bkt0   (bucket_walk0),
      .bkt1   (bucket_walk1),
      .lvl    (level_walk),
      .del    (oid_walk_del),
      .rec    (walk_rec),
      .dlt    (walk_dlt),
      .filters(filters)
  );

  // Bucket writes the purge watches for holes
  logic                              upd_bucket_fire;
  logic             [WALK_COUNT-1:0] walk_bucket_fire;
  bucket_walk_req_t [WALK_COUNT-1:0] walk_bucket_req;

  assign upd_bucket_fire = bucket_upd.req_valid && bucket_upd.req_ready;
  assign walk_bucket_fire[0] = bucket_walk0.req_valid && bucket_walk0.req_ready;
  assign walk_bucket_fire[1] = bucket_walk1.req_valid && bucket_walk1.req_ready;
  assign walk_bucket_req[0] = bucket_walk0.req;
  assign walk_bucket_req[1] = bucket_walk1.req;

  ldw_purge #(
      .INSTR_COUNT (INSTR_COUNT),
      .LEVEL_COUNT (LEVEL_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT),
      .SEEN_LANES  (SEEN_LANES)
  ) u_purge (
      .clk              (clk),
      .rst_n            (rst_n),
      .hazard           (hazard),
      .filters          (filters),
      .lvl              (level_prg),
      .bkt              (bucket_prg),
      .oid              (oid_prg),
      .del              (oid_prg_del),
      .rec              (purge_rec),
      .dlt              (purge_dlt),
      .fault_halt_mask  (fault_halt_mask),
      .recovery_open    (recovery_open),
      .oid_sweep        (oid_sweep),
      .level_sweep      (level_sweep),
      .seen_valid       (mc_seen_valid),
      .seen_generation  (mc_seen_generation),
      .busy             (update_busy),
      .free_count       (free_count),
      .active_epoch     (tables.epoch),
      .upd_bucket_valid (upd_bucket_fire),
      .upd_bucket_req   (bucket_upd.req),
      .walk_bucket_valid(walk_bucket_fire),
      .walk_bucket_req  (walk_bucket_req),
      .lost_valid       (purge_lost_valid),
      .lost_buckets     (purge_lost_buckets),
      .lost_orders      (purge_lost_orders)
  );

  // Every order-ID entry that does not decode is written back invalid and
  // reported once as an uncorrectable entry event, so that event is the loss
  assign oid_entry_lost = oid_ecc.valid && oid_ecc.ecc.uncorrectable
      && oid_ecc.ecc.ram_id == RAM_OID_ENTRY;

  // Storage
  ldw_oid #(
      .INSTR_COUNT(INSTR_COUNT),
      .OID_ROWS   (OID_ROWS)
  ) u_oid (
      .clk                (clk),
      .rst_n              (rst_n),
      .upd                (oid_upd),
      .prg                (oid_prg),
      .walk_del           (oid_walk_del),
      .prg_del            (oid_prg_del),
      .sweep              (oid_sweep),
      .ecc                (oid_ecc),
      .clear_done         (oid_clear_done),
      .oid_lost           (oid_lost),
      .oid_lost_background(background_loss)
  );

  ldw_level #(
      .INSTR_COUNT(INSTR_COUNT),
      .LEVEL_COUNT(LEVEL_COUNT),
      .LEVEL_SETS (LEVEL_SETS)
  ) u_level (
      .clk             (clk),
      .rst_n           (rst_n),
      .upd             (level_upd),
      .walk            (level_walk),
      .prg             (level_prg),
      .clear_done      (level_clear_done),
      .ecc             (level_ecc),
      .sweep           (level_sweep),
      .level_loss_valid(level_loss_valid),
      .level_loss      (level_loss)
  );

  ldw_bucket #(
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_bucket (
      .clk       (clk),
      .rst_n     (rst_n),
      .walk0     (bucket_walk0),
      .walk1     (bucket_walk1),
      .upd       (bucket_upd),
      .prg       (bucket_prg),
      .clear_done(bucket_clear_done),
      .free_count(free_count),
      .loss_valid(bucket_loss_valid),
      .loss      (bucket_loss),
      .ecc       (bucket_ecc)
  );

  // Report back end
  ldw_report u_report (
      .clk               (clk),
      .rst_n             (rst_n),
      .dispatch_rec      (dispatch_rec),
      .update_rec        (update_rec),
      .walk_rec          (walk_rec),
      .purge_rec         (purge_rec),
      .update_dlt        (update_dlt),
      .walk_dlt          (walk_dlt),
      .purge_dlt         (purge_dlt),
      .m_axis_rpt_tdata  (m_axis_rpt_tdata),
      .m_axis_rpt_tkeep  (m_axis_rpt_tkeep),
      .m_axis_rpt_tlast  (m_axis_rpt_tlast),
      .m_axis_rpt_tvalid (m_axis_rpt_tvalid),
      .m_axis_rpt_tready (m_axis_rpt_tready),
      .m_axis_dlt_tdata  (m_axis_dlt_tdata),
      .m_axis_dlt_tlast  (m_axis_dlt_tlast),
      .m_axis_dlt_tvalid (m_axis_dlt_tvalid),
      .m_axis_dlt_tready (m_axis_dlt_tready),
      .rpt_snoop_valid   (rpt_snoop_valid),
      .rpt_snoop_beat    (rpt_snoop_beat),
      .mc_seen_valid     (mc_seen_valid),
      .mc_seen_generation(mc_seen_generation)
  );


endmodule
