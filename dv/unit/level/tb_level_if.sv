// Testbench view of the three level server ports and the ECC event port
interface tb_level_if (
    input logic clk
);
  import ldw_pkg::*;

  logic             rst_n;
  logic       [2:0] req_valid;
  level_req_t [2:0] req;
  logic       [2:0] req_ready;
  logic       [2:0] rsp_valid;
  level_rsp_t [2:0] rsp;
  logic       [2:0] rsp_ready;
  logic             clear_done;
  logic             ecc_valid;
  ecc_event_t       ecc;
endinterface
