// Order-ID delete queue push, one row of up to four deletes per beat
interface ldw_oid_del_if;
  import ldw_pkg::*;

  logic            valid;
  logic            ready;
  oid_delete_row_t row;

  modport client(output valid, output row, input ready);
  modport server(input valid, input row, output ready);
endinterface
