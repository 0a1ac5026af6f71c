# Ludlow-STP

Ludlow-STP is a self-trade-prevention matching subsystem for an exchange's
matching-appliance ASIC. It takes sequenced 64-byte order messages, keeps a
price-time book of up to 65,536 resting orders in 16,384 price levels for 256
instruments, matches crossing orders under five run-time STP policies, and
publishes execution reports and level deltas. It is written in SystemVerilog
for one 320 MHz clock on ASAP7.

```
                 +-------------+    +--------------+    +-------------+
    msg AXIS --->| ldw_ingress |--->| ldw_dispatch |--->| ldw_update  |---------------+
                 +-------------+    +--------------+    | 8 contexts  |<--+           |
                                      ^      ^          +-------------+   |           v
                      hazard grants   |      |             |   |   |      |    +------------+
                 +------------+       |      |             v   v   v   +--+---+ | ldw_report |--> rpt AXIS
    AXI-Lite --->|  ldw_cfg   |-------+      |       ldw_oid ldw_level | walk | |            |--> dlt AXIS
    irq_error <--|            |  tables,     |             ^   ^   ^   | x2   | +------------+
                 +------------+  commits     |             |   |   |   | +stp |       ^
                                      +------+-----+       |   |   +---+------+       |
                                      | ldw_purge  |-------+---+-------> ldw_bucket    |
                                      +------------+--------------------------------->+
```

## Features

- Ingress of 64-byte messages on a 128-bit AXI4-Stream (add, cancel, modify,
  mass cancel) with framing and field checks, reject codes and sequence-gap
  detection.
- Limit, market, IOC, FOK and post-only orders. Price-time priority within a
  2,048-tick band per side per instrument. A quantity-down modify keeps
  priority, a price change or quantity-up modify loses it, and a rejected
  modify leaves the order as it was.
- STP at participant, firm or STP-group scope with cancel newest, cancel
  oldest, cancel both, decrement and cancel, and skip. FOK is checked by a dry
  run of its sweep before any fill.
- Shadow participant and instrument tables with epoch commits at a message
  boundary, open, halted and closed instruments, fault halts, and band
  re-anchor ordered with the instrument's messages.
- Mass cancel by participant, firm, STP key or instrument, effective at its
  sequence point, with background removal and compaction capped at one
  bucket-port access in four cycles.
- Order-ID cuckoo table (2 ways x 16,384 rows x 4 entries, 8-entry stash),
  two-bank level hash with bitmaps and best-price search, bucket store with a
  free list, SECDED on every RAM word with error logging and counters.
- Execution reports on a 512-bit AXI4-Stream (two 32-byte records per beat),
  level deltas on a 128-bit AXI4-Stream, AXI4-Lite registers and
  `irq_error`.

The ports, records, registers and rules are specified in
[doc/interface.rst](doc/interface.rst). The units are described in
[doc/architecture.rst](doc/architecture.rst), the verification in
[doc/verification.rst](doc/verification.rst) and the review of the plan in
[doc/design_review.rst](doc/design_review.rst). Software uses
[include/ldw_regs.h](include/ldw_regs.h).

## Running

The test command is `.ci/run`, which checks the tools and runs
`make lint test elab formal coverage mutants`. Each target also runs alone,
and `make test-<name>` runs one test. Long runs outside CI are enabled with
`LONG=1` (for example `make test-top_sustained_rate_full LONG=1
TEST_TIMEOUT=30000`). `make synth`, `make pnr PART=<partition>`,
`make pnr-table` and `make gls` run the OpenROAD flow and the gate-level check
outside CI.

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`,
SymbiYosys and, for layout, OpenROAD-flow-scripts with the ASAP7 platform.

## Sizes

`ldw_top` is built at the full sizes by default. Its parameters shrink the
storage for tests and layout.

| Parameter | Full | Top-level tests | Sustained-rate test | `make pnr` and `make gls` |
|---|---|---|---|---|
| `INSTR_COUNT` | 256 | 16 | 256 | 16 |
| `PART_COUNT` | 1,024 | 64 | 64 | 64 |
| `BUCKET_COUNT` | 16,384 | 1,024 | 4,096 | 256 |
| `LEVEL_COUNT` | 16,384 | 512 | 2,048 | 128 |
| `LEVEL_SETS` (per bank) | 4,096 | 64 | 128 | 16 |
| `OID_ROWS` | 16,384 | 512 | 1,024 | 64 |

So `make pnr` works on 16 instruments and 1,024 resting orders (256 buckets
of four slots). The long run `top_sustained_rate_full` uses the full sizes.

## Layout partitions

The logic, not the storage, sets the cell count, so the block is laid out
unit by unit at the reduced sizes. `make pnr PART=<name>` cuts one instance
out of `ldw_top` as a flat-port module (`syn/partition.tcl`), then runs the
stock flow from the one `syn/config.mk` and `syn/constraint.sdc`. The SDC
gives every port the same budgets, so that a path between two units adds up
to one cycle (1,400 ps in the sender, 325 ps of wire, 1,400 ps in the
receiver), and it says how a ready computed from valids passes through a unit.
`make pnr-table` collects every partition's sign-off summary into one table
and fails on a partition without one.

| Partition | Instance | Cells after synthesis (`make pnr-synth`) |
|---|---|---|
@PARTTABLE@

`ldw_update` as a whole is 131,140 cells, over the 60,000-cell partition
limit, so its engine, its load step and one of its eight identical context
entries are the partitions. Its remaining glue (arbiters, request queues and
the context-table muxes) is not laid out on its own, because cut out of the
unit it has about 30,600 port bits.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Non-crossing limit add, last ingress beat to first report beat | at most 36 cycles | 35 cycles | `make test-top_add_latency` |
| 200,000 messages, one per 8 cycles, 256 instruments, full storage sizes | no ingress backpressure | 0 cycles of backpressure in 1,616,589 cycles | `make test-top_sustained_rate_full LONG=1 TEST_TIMEOUT=30000` |
| 20,000 messages, one per 8 cycles, 256 instruments, CI sizes | no ingress backpressure | 0 cycles of backpressure | `make test-top_sustained_rate` |
| Sweep of 1,000 orders over four levels, a quarter own under skip | within 700 cycles | 547 cycles | `make test-top_sweep_target` |
| FOK version of the same sweep | no requirement | 1,072 cycles | `make test-top_sweep_target` |
| Epoch commit under full load | within 64 cycles | within 4 cycles | `make test-top_commit_load` |
| Line coverage of `rtl/` | 90% | @LINE@ | `make coverage` |
| Branch coverage of `rtl/` | 90% | @BRANCH@ | `make coverage` |
| Test plan cover points and stimulus bins | all | @POINTS@ | `make coverage` |
| Formal proofs | all pass | @FORMAL@ | `make formal` |
| Mutants | all caught, at most two waived | @MUTANTS@ | `make mutants` |
| `ldw_update` at the `make pnr` sizes | at most 150,000 cells | 131,140 cells | `make pnr-synth PART=...` is per partition, see above |
| Partitions laid out | every partition | @LAYOUT@ | `make pnr PART=<name>`, `make pnr-table` |

@SYNTH@

## Known issues

| Item | Reason |
|---|---|
@KNOWN@
