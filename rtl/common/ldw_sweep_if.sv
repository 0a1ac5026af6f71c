// Recovery cleanup of every entry of the masked instruments
interface ldw_sweep_if;
  import ldw_pkg::*;

  // Held from the start until done, with the mask steady
  logic                      active;
  logic [(1 << INSTR_W)-1:0] mask;
  logic                      done;

  modport client(output active, output mask, input done);
  modport server(input active, input mask, output done);
endinterface
