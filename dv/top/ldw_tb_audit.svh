// Storage audit at the end of a top-level test

localparam int AuditQuietCycles = 600;
localparam int AuditQuietTimeout = 200_000;

// The harness reads the storage once nothing has been written and no stream
// has moved for AuditQuietCycles. Background compaction stops writing on a
// quiet book, so a block that never goes quiet is an error too.
task automatic audit_storage(ldw_env env, int relaxed = -1);
  bit [31:0] status;
  bit [31:0] lost_buckets;
  int        waited = 0;
  if (env.loopback) begin
    $display("storage audit: not run in loopback, there is no storage");
    return;
  end
  while (env.ctrl.audit_quiet_cycles < AuditQuietCycles && waited < AuditQuietTimeout) begin
    @(posedge env.ctrl.clk);
    waited++;
  end
  if (waited >= AuditQuietTimeout)
    env.error($sformatf("storage audit: the block was still busy after %0d cycles", waited));

  // Buckets cut off a chain are the only leak the specification counts
  env.read_reg(REG_STATUS, status);
  env.read_reg(REG_LOST_BUCKETS, lost_buckets);
  env.ctrl.audit_lost_buckets       = int'(lost_buckets);
  env.ctrl.audit_oid_lost           = status[2];
  env.ctrl.audit_relaxed_instrument = relaxed;

  @(posedge env.ctrl.clk);
  env.ctrl.audit_request = 1'b1;
  do @(posedge env.ctrl.clk); while (!env.ctrl.audit_done);
  env.ctrl.audit_request = 1'b0;
  if (env.ctrl.audit_violations != 0)
    env.error($sformatf("storage audit: %0d violations", env.ctrl.audit_violations));
endtask
