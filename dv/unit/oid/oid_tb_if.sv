// Testbench side of the four ldw_oid client ports, sampled at every clock
interface oid_tb_if (
    input logic clk
);
  import ldw_pkg::*;

  // Operation ports, 0 update and 1 purge
  logic            [1:0] req_valid;
  oid_req_t        [1:0] req;
  logic            [1:0] req_ready;
  logic            [1:0] rsp_valid;
  oid_rsp_t        [1:0] rsp;
  logic            [1:0] rsp_ready;

  // Delete ports, 0 walk and 1 purge
  logic            [1:0] del_valid;
  oid_delete_row_t [1:0] del_row;
  logic            [1:0] del_ready;

  logic                  rst_n;
  logic                  clear_done;
  logic                  oid_lost;
  logic                  oid_lost_background;
  logic                  ecc_valid;
  ecc_event_t            ecc;

  // Transfers seen at the last rising edge
  logic            [1:0] req_fire;
  logic            [1:0] rsp_fire;
  oid_rsp_t        [1:0] rsp_seen;
  logic            [1:0] del_fire;
  logic                  ecc_seen;
  ecc_event_t            ecc_event;

  always @(posedge clk) begin
    req_fire  <= req_valid & req_ready;
    rsp_fire  <= rsp_valid & rsp_ready;
    rsp_seen  <= rsp;
    del_fire  <= del_valid & del_ready;
    ecc_seen  <= ecc_valid;
    ecc_event <= ecc;
  end

endinterface
