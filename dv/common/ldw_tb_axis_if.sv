// AXI4-Stream signals for testbench agents, sized for the widest stream
interface ldw_tb_axis_if (
    input logic clk,
    input logic rst_n
);
  logic [511:0] tdata;
  logic [ 63:0] tkeep;
  logic         tlast;
  logic         tvalid;
  logic         tready;
endinterface
