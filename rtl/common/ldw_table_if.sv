// Active configuration tables read at the snapshot point, and epoch commit
interface ldw_table_if;
  import ldw_pkg::*;

  instr_t                         inst_index;
  inst_entry_t                    inst_entry;
  logic                           fault_halt;
  logic        [PART_INDEX_W-1:0] part_index;
  part_entry_t                    part_entry;
  epoch_t                         epoch;
  logic                           commit_pending;
  logic                           commit_apply;

  modport reader(
      output inst_index,
      output part_index,
      output commit_apply,
      input inst_entry,
      input fault_halt,
      input part_entry,
      input epoch,
      input commit_pending
  );
  modport owner(
      input inst_index,
      input part_index,
      input commit_apply,
      output inst_entry,
      output fault_halt,
      output part_entry,
      output epoch,
      output commit_pending
  );
endinterface
