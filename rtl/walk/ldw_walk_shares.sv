// The level, order-ID delete, record and delta ports that the two walk
// contexts share. Every context input lands in a skid register, so the
// contexts see a ready from registers and the servers a valid and payload
// from the skid heads, and no gate sits between this block and its
// neighbours. A context is idle here once none of its entries is left.
module ldw_walk_shares
  import ldw_pkg::*;
#(
    localparam int COUNT = WALK_COUNT
) (
    input logic clk,
    input logic rst_n,

    // Contexts
    input  logic            [COUNT-1:0] ctx_lvl_valid,
    output logic            [COUNT-1:0] ctx_lvl_ready,
    input  level_req_t      [COUNT-1:0] ctx_lvl_req,
    input  logic            [COUNT-1:0] ctx_del_valid,
    output logic            [COUNT-1:0] ctx_del_ready,
    input  oid_delete_row_t [COUNT-1:0] ctx_del_row,
    input  logic            [COUNT-1:0] ctx_rec_valid,
    output logic            [COUNT-1:0] ctx_rec_ready,
    input  rec_beat_t       [COUNT-1:0] ctx_rec_beat,
    input  logic            [COUNT-1:0] ctx_dlt_valid,
    output logic            [COUNT-1:0] ctx_dlt_ready,
    input  delta_t          [COUNT-1:0] ctx_dlt_delta,
    output logic            [COUNT-1:0] ctx_idle,

    // Servers
    output logic            lvl_valid,
    input  logic            lvl_ready,
    output level_req_t      lvl_req,
    output logic            del_valid,
    input  logic            del_ready,
    output oid_delete_row_t del_row,
    output logic            rec_valid,
    input  logic            rec_ready,
    output rec_beat_t       rec_beat,
    output logic            dlt_valid,
    input  logic            dlt_ready,
    output delta_t          dlt_delta
);

  logic [COUNT-1:0] lvl_empty;
  logic [COUNT-1:0] del_empty;
  logic [COUNT-1:0] rec_empty;
  logic [COUNT-1:0] dlt_empty;

  assign ctx_idle = lvl_empty & del_empty & rec_empty & dlt_empty;

  ldw_walk_share #(
      .COUNT(COUNT),
      .WIDTH($bits(level_req_t))
  ) u_lvl_share (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_lvl_valid),
      .in_ready (ctx_lvl_ready),
      .in_data  (ctx_lvl_req),
      .out_valid(lvl_valid),
      .out_ready(lvl_ready),
      .out_data (lvl_req),
      .empty    (lvl_empty)
  );

  ldw_walk_share #(
      .COUNT(COUNT),
      .WIDTH($bits(oid_delete_row_t))
  ) u_del_share (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_del_valid),
      .in_ready (ctx_del_ready),
      .in_data  (ctx_del_row),
      .out_valid(del_valid),
      .out_ready(del_ready),
      .out_data (del_row),
      .empty    (del_empty)
  );

  ldw_walk_share #(
      .COUNT(COUNT),
      .WIDTH($bits(rec_beat_t))
  ) u_rec_share (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_rec_valid),
      .in_ready (ctx_rec_ready),
      .in_data  (ctx_rec_beat),
      .out_valid(rec_valid),
      .out_ready(rec_ready),
      .out_data (rec_beat),
      .empty    (rec_empty)
  );

  ldw_walk_share #(
      .COUNT(COUNT),
      .WIDTH($bits(delta_t))
  ) u_dlt_share (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ctx_dlt_valid),
      .in_ready (ctx_dlt_ready),
      .in_data  (ctx_dlt_delta),
      .out_valid(dlt_valid),
      .out_ready(dlt_ready),
      .out_data (dlt_delta),
      .empty    (dlt_empty)
  );

endmodule
