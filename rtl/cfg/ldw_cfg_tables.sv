// Shadow and active configuration tables, epoch commit and fault halts.
// Software writes the shadow copies through the register port. On the
// commit_apply pulse from dispatch the whole shadow copy is copied into the
// active copy in one cycle and the epoch steps. Fault halts are set by
// uncorrectable ECC events, every one of them when the word was shared by
// several instruments, and cleared by write-one-to-clear while no recovery
// mass cancel is open.
module ldw_cfg_tables
  import ldw_pkg::*;
#(
    // Reduced sizes shadow the package's full sizes on purpose
    /* verilator lint_off VARHIDDEN */
    parameter int INSTR_COUNT = ldw_pkg::INSTR_COUNT,
    parameter int PART_COUNT  = ldw_pkg::PART_COUNT,
    /* verilator lint_on VARHIDDEN */
    parameter int ECC_PORTS   = 3
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
           ldw_table_if.owner                     tables,
    input  logic                                  clear_done,
    input  logic                                  commit_request,
    output logic                                  commit_pending,
    output epoch_t                                epoch,
    input  logic              [    ECC_PORTS-1:0] ecc_valid,
    input  ecc_event_t        [    ECC_PORTS-1:0] ecc_event,
    output logic                                  shared_fault,
    input  logic                                  recovery_open,
    output logic              [  INSTR_COUNT-1:0] fault_halt_mask,
    input  logic                                  write_enable,
    input  logic              [  AXIL_ADDR_W-1:0] write_address,
    input  logic              [  AXIL_DATA_W-1:0] write_data,
    input  logic              [AXIL_DATA_W/8-1:0] write_strobe,
    output logic                                  write_hit,
    output logic                                  write_error,
    input  logic              [  AXIL_ADDR_W-1:0] read_address,
    output logic                                  read_hit,
    output logic              [  AXIL_DATA_W-1:0] read_data
);

  localparam int FAULT_WORDS = 8;
  localparam int FAULT_BITS = FAULT_WORDS * AXIL_DATA_W;
  localparam part_entry_t PART_RESET = '{valid: 1'b1, policy: POL_CANCEL_NEWEST};

  // Register layouts of the table entries
  function automatic logic [3:0] inst_to_reg(inst_entry_t entry);
    return {entry.scope, entry.state};
  endfunction

  function automatic inst_entry_t inst_from_reg(logic [3:0] value);
    return '{state: inst_state_e'(value[1:0]), scope: scope_e'(value[3:2])};
  endfunction

  function automatic logic [3:0] part_to_reg(part_entry_t entry);
    return {entry.policy, entry.valid};
  endfunction

  function automatic part_entry_t part_from_reg(logic [3:0] value);
    return '{valid: value[0], policy: policy_e'(value[3:1])};
  endfunction

  localparam logic [AXIL_ADDR_W-1:0] FAULT_BASE = 16'h0100;
  localparam logic [AXIL_ADDR_W-1:0] INST_SHADOW_BASE = 16'h1000;
  localparam logic [AXIL_ADDR_W-1:0] INST_ACTIVE_BASE = 16'h1400;
  localparam logic [AXIL_ADDR_W-1:0] PART_SHADOW_BASE = 16'h2000;
  localparam logic [AXIL_ADDR_W-1:0] PART_ACTIVE_BASE = 16'h3000;

  inst_entry_t [INSTR_COUNT-1:0] inst_shadow;
  inst_entry_t [INSTR_COUNT-1:0] inst_active;
  part_entry_t [ PART_COUNT-1:0] part_shadow;
  part_entry_t [ PART_COUNT-1:0] part_active;
  logic        [INSTR_COUNT-1:0] fault_halt;

  // Address decode, one table entry per word
  typedef enum logic [2:0] {
    AREA_NONE,
    AREA_FAULT,
    AREA_INST_SHADOW,
    AREA_INST_ACTIVE,
    AREA_PART_SHADOW,
    AREA_PART_ACTIVE
  } area_e;

  // The byte offset inside a word is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic area_e area_of(logic [AXIL_ADDR_W-1:0] address);
    /* verilator lint_on UNUSEDSIGNAL */
    int inst_index;
    int part_index;
    inst_index = int'(address[9:2]);
    part_index = int'(address[11:2]);
    if (address[15:5] == FAULT_BASE[15:5]) return AREA_FAULT;
    if (address[15:10] == INST_SHADOW_BASE[15:10] && inst_index < INSTR_COUNT) begin
      return AREA_INST_SHADOW;
    end
    if (address[15:10] == INST_ACTIVE_BASE[15:10] && inst_index < INSTR_COUNT) begin
      return AREA_INST_ACTIVE;
    end
    if (address[15:12] == PART_SHADOW_BASE[15:12] && part_index < PART_COUNT) begin
      return AREA_PART_SHADOW;
    end
    if (address[15:12] == PART_ACTIVE_BASE[15:12] && part_index < PART_COUNT) begin
      return AREA_PART_ACTIVE;
    end
    return AREA_NONE;
  endfunction

  // Register writes
  area_e                   write_area;
  logic  [            9:0] write_index;
  logic  [            3:0] old_entry;
  logic  [            3:0] new_entry;
  logic                    entry_valid;
  logic  [AXIL_DATA_W-1:0] fault_clear;

  assign write_area  = area_of(write_address);
  assign write_index = write_address[11:2];

  always_comb begin
    old_entry = '0;
    if (write_area == AREA_INST_SHADOW) begin
      old_entry = inst_to_reg(inst_shadow[write_index[INSTR_W-1:0]]);
    end else if (write_area == AREA_PART_SHADOW) begin
      old_entry = part_to_reg(part_shadow[write_index[PART_INDEX_W-1:0]]);
    end
    new_entry = write_strobe[0] ? write_data[3:0] : old_entry;
    if (write_area == AREA_INST_SHADOW) begin
      entry_valid = new_entry[1:0] != 2'd3 && new_entry[3:2] != 2'd3;
    end else begin
      entry_valid = new_entry[3:1] >= 3'(POL_CANCEL_NEWEST) && new_entry[3:1] <= 3'(POL_SKIP);
    end
    fault_clear = '0;
    for (int b = 0; b < AXIL_DATA_W / 8; b++) begin
      if (write_strobe[b]) begin
        fault_clear[8*b+:8] = write_data[8*b+:8];
      end
    end
  end

  // A recovery filter took its mask from the fault halts, so no halt may
  // drop while one is open. Its instruments' messages wait on that.
  logic [INSTR_COUNT-1:0] clear_request;
  logic                   halt_locked;

  always_comb begin
    clear_request = '0;
    for (int i = 0; i < INSTR_COUNT; i++) begin
      if (int'(write_address[4:2]) == i / AXIL_DATA_W) begin
        clear_request[i] = fault_clear[i%AXIL_DATA_W];
      end
    end
  end

  assign halt_locked = write_area == AREA_FAULT && recovery_open
      && (clear_request & fault_halt) != '0;

  assign write_hit = write_area != AREA_NONE;
  assign write_error = (write_area inside {AREA_INST_ACTIVE, AREA_PART_ACTIVE})
      || (write_area inside {AREA_INST_SHADOW, AREA_PART_SHADOW} && !entry_valid)
      || halt_locked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inst_shadow <= '0;
      part_shadow <= {PART_COUNT{PART_RESET}};
    end else if (write_enable && !write_error) begin
      if (write_area == AREA_INST_SHADOW) begin
        inst_shadow[write_index[INSTR_W-1:0]] <= inst_from_reg(new_entry);
      end
      if (write_area == AREA_PART_SHADOW) begin
        part_shadow[write_index[PART_INDEX_W-1:0]] <= part_from_reg(new_entry);
      end
    end
  end

  // Commit, held until the storage clear is done
  assign commit_pending = commit_request;
  assign tables.commit_pending = commit_request && clear_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inst_active <= '0;
      part_active <= {PART_COUNT{PART_RESET}};
      epoch <= '0;
    end else if (tables.commit_apply) begin
      inst_active <= inst_shadow;
      part_active <= part_shadow;
      epoch <= epoch + 1'b1;
    end
  end

  // Fault halts. A new halt wins over a clear of the same bit.
  logic [INSTR_COUNT-1:0] halt_set;
  logic [INSTR_COUNT-1:0] halt_clear;
  logic [ FAULT_BITS-1:0] fault_words;

  assign fault_words = FAULT_BITS'(fault_halt);

  always_comb begin
    halt_set = '0;
    shared_fault = 1'b0;
    for (int p = 0; p < ECC_PORTS; p++) begin
      if (ecc_valid[p] && ecc_event[p].uncorrectable) begin
        if (shared_ram(ecc_event[p].ram_id)) begin
          shared_fault = 1'b1;
        end else if (ecc_event[p].instrument_valid
            && int'(ecc_event[p].instrument) < INSTR_COUNT) begin
          halt_set[ecc_event[p].instrument] = 1'b1;
        end
      end
    end
    if (shared_fault) begin
      halt_set = '1;
    end
    halt_clear = (write_enable && !write_error && write_area == AREA_FAULT) ? clear_request : '0;
  end

  // Purge takes a recovery mask from the value the halts hold next, so a
  // clear accepted in the cycle the filter opens stays out of the mask
  assign fault_halt_mask = (fault_halt & ~halt_clear) | halt_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_halt <= '0;
    end else begin
      fault_halt <= fault_halt_mask;
    end
  end

  // Lookups at the dispatch snapshot
  always_comb begin
    tables.inst_entry = '0;
    tables.fault_halt = 1'b0;
    tables.part_entry = PART_RESET;
    if (int'(tables.inst_index) < INSTR_COUNT) begin
      tables.inst_entry = inst_active[tables.inst_index];
      tables.fault_halt = fault_halt[tables.inst_index];
    end
    if (int'(tables.part_index) < PART_COUNT) begin
      tables.part_entry = part_active[tables.part_index];
    end
  end

  assign tables.epoch = epoch;

  // Register reads
  area_e       read_area;
  logic  [9:0] read_index;

  assign read_area  = area_of(read_address);
  assign read_index = read_address[11:2];
  assign read_hit   = read_area != AREA_NONE;

  always_comb begin
    read_data = '0;
    case (read_area)
      AREA_FAULT: read_data = fault_words[read_address[4:2]*AXIL_DATA_W+:AXIL_DATA_W];
      AREA_INST_SHADOW: read_data[3:0] = inst_to_reg(inst_shadow[read_index[INSTR_W-1:0]]);
      AREA_INST_ACTIVE: read_data[3:0] = inst_to_reg(inst_active[read_index[INSTR_W-1:0]]);
      AREA_PART_SHADOW: read_data[3:0] = part_to_reg(part_shadow[read_index[PART_INDEX_W-1:0]]);
      AREA_PART_ACTIVE: read_data[3:0] = part_to_reg(part_active[read_index[PART_INDEX_W-1:0]]);
      default: read_data = '0;
    endcase
  end

endmodule
