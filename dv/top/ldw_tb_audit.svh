// Storage audit at the end of a top-level test

localparam int AuditQuietCycles = 600;
localparam int AuditQuietTimeout = 200_000;

// A check that reads the block's registers or storage has nothing to read in
// loopback, so it says so and is left out
function automatic bit skipped_in_loopback(ldw_env env, string check,
                                           string reason = "there are no registers");
  if (env.loopback) $display("%s: not run in loopback, %s", check, reason);
  return env.loopback;
endfunction

// The harness reads the storage once nothing has been written and no stream
// has moved for AuditQuietCycles. Background compaction stops writing on a
// quiet book, so a block that never goes quiet is an error too.
task automatic audit_storage(ldw_env env, int relaxed = -1);
  bit [31:0] status;
  bit [31:0] lost_buckets;
  bit [31:0] lost_levels;
  int        waited = 0;
  if (skipped_in_loopback(env, "storage audit", "there is no storage")) return;
  while (env.ctrl.audit_quiet_cycles < AuditQuietCycles && waited < AuditQuietTimeout) begin
    @(posedge env.ctrl.clk);
    waited++;
  end
  if (waited >= AuditQuietTimeout)
    env.error($sformatf("storage audit: the block was still busy after %0d cycles", waited));

  // Buckets cut off a chain are the only leak the specification counts
  env.read_reg(REG_STATUS, status);
  env.read_reg(REG_LOST_BUCKETS, lost_buckets);
  env.read_reg(REG_LOST_LEVELS, lost_levels);
  env.ctrl.audit_lost_buckets       = int'(lost_buckets);
  env.ctrl.audit_oid_lost           = status[2];
  env.ctrl.audit_relaxed_instrument = relaxed;

  @(posedge env.ctrl.clk);
  env.ctrl.audit_request = 1'b1;
  do @(posedge env.ctrl.clk); while (!env.ctrl.audit_done);
  env.ctrl.audit_request = 1'b0;
  if (env.ctrl.audit_violations != 0)
    env.error($sformatf("storage audit: %0d violations", env.ctrl.audit_violations));

  // Nothing leaves the storage beyond what the loss counters show
  if (env.ctrl.audit_free_buckets + env.ctrl.audit_chain_buckets + int'(lost_buckets) !=
      int'(env.model.bucket_count))
    env.error($sformatf(
              "storage audit: %0d free and %0d chained buckets with LOST_BUCKETS %0d, expected %0d",
              env.ctrl.audit_free_buckets,
              env.ctrl.audit_chain_buckets,
              lost_buckets,
              env.model.bucket_count
              ));
  if (env.ctrl.audit_free_levels + env.ctrl.audit_live_levels + int'(lost_levels) !=
      int'(env.model.level_count))
    env.error($sformatf(
              "storage audit: %0d free and %0d live levels with LOST_LEVELS %0d, expected %0d",
              env.ctrl.audit_free_levels,
              env.ctrl.audit_live_levels,
              lost_levels,
              env.model.level_count
              ));
  if (relaxed < 0) audit_against_model(env);
endtask

// Levels, orders and order-ID entries of every instrument against the model
// book. An instrument that holds an order whose slot or link no longer
// decodes keeps storage the model cannot place, and is left out.
function automatic void audit_against_model(ldw_env env);
  int       levels       [256];
  int       orders       [256];
  int       entries      [256];
  bit       unknown      [256];
  ldw_order list         [  $];
  int       compared = 0;
  if (env.sb.by_rule.num() != 0 || env.model.open_cases.size() != 0) begin
    $display("storage audit: book not compared, the model follows some instrument by rule");
    return;
  end
  foreach (env.model.levels[k]) levels[k[40:33]]++;
  foreach (env.model.stale_levels[k]) levels[k[40:33]]++;
  foreach (env.model.orders[k]) entries[k[71:64]]++;
  env.model.resting_orders(list);
  foreach (list[i]) begin
    if (list[i].damaged || list[i].cut_off) unknown[list[i].instrument] = 1'b1;
    orders[list[i].instrument]++;
  end
  for (int i = 0; i < int'(env.instr_count); i++) begin
    if (unknown[i]) continue;
    compared++;
    if (env.ctrl.audit_levels_of[i] != levels[i] || env.ctrl.audit_orders_of[i] != orders[i] ||
        env.ctrl.audit_entries_of[i] != entries[i])
      env.error($sformatf(
                "storage audit: instrument %0d holds %0d levels, %0d orders and %0d order-ID entries, the model %0d, %0d and %0d",
                i,
                env.ctrl.audit_levels_of[i],
                env.ctrl.audit_orders_of[i],
                env.ctrl.audit_entries_of[i],
                levels[i],
                orders[i],
                entries[i]
                ));
  end
  $display("storage audit: book of %0d instruments compared with the model", compared);
endfunction
