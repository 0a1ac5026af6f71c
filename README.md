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
and `make test-<name>` runs one test. `make synth`, `make pnr` and `make gls`
run the OpenROAD flow and the gate-level check outside CI.

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`,
SymbiYosys and, for layout, OpenROAD-flow-scripts with the ASAP7 platform.

## Sizes

`ldw_top` is built at the full sizes by default. Its parameters shrink the
storage for tests and layout.

| Parameter | Full | Top-level tests | Sustained-rate test | `make pnr` |
|---|---|---|---|---|
| `INSTR_COUNT` | 256 | 16 | 256 | 16 |
| `PART_COUNT` | 1,024 | 64 | 64 | 64 |
| `BUCKET_COUNT` | 16,384 | 1,024 | 4,096 | 256 |
| `LEVEL_COUNT` | 16,384 | 512 | 2,048 | 128 |
| `LEVEL_SETS` (per bank) | 4,096 | 64 | 128 | 16 |
| `OID_ROWS` | 16,384 | 512 | 1,024 | 64 |

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Non-crossing limit add, last ingress beat to first report beat | at most 36 cycles | 34 cycles | `make test-top_add_latency` |
| 200,000 messages, one per 8 cycles, 256 instruments | no ingress backpressure | 0 cycles of backpressure | `make test-top_sustained_rate_long LONG=1` |
| Sweep of 1,000 orders over four levels, a quarter own under skip | within 700 cycles | 549 cycles | `make test-top_sweep_target` |
| FOK version of the same sweep | no requirement | 1,076 cycles | `make test-top_sweep_target` |
| Epoch commit under full load | within 64 cycles | within 4 cycles | `make test-top_commit_load` |
| Line coverage of `rtl/` | 90% | 99.1% (839 of 847 points) | `make coverage` |
| Branch coverage of `rtl/` | 90% | 98.1% (1,134 of 1,156 points) | `make coverage` |
| Test plan cover points | all | 58 of 58 | `make coverage` |
| Formal proofs | all pass | 7 of 7 | `make formal` |
| Mutants | all caught, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |

The coverage, formal and mutant figures were measured on the tree just
before the last executor and test changes, and `.ci/run` measures them again.

Synthesis of the full-size design (`make synth`, measured on an earlier
revision of the RTL, before the last changes to the executor and the bucket
store) gave 1,055,524 cells and 540 fakeram macros, with +33 ps of setup slack
at the slow corner before placement after `repair_design` (−3,310 ps on the
raw netlist) and no hold violation. The synthesized netlist of the `make pnr`
sizes passes `make gls` in Icarus from unknown state.

## Known issues

| Item | Reason |
|---|---|
| `make pnr` has not been run to a routed layout | The netlist at the reduced sizes has 912,355 cells, about 23 times the 40,000-cell budget for a whole-block layout, because the logic and not the storage dominates: the eight executor contexts take about 337,000 cells, dispatch 55,000, and several report, level and bucket FIFOs of 300 to 500 bits are built from flops. No floorplan, placement or routing ran. The fix is to share one executor datapath across the contexts and move wide FIFOs into RAM, or to lay the block out unit by unit |
| Timing after placement is unknown | The worst path at full size runs from the executor's bucket arbiter through the bucket port's access mux into its pending table, and one address net drives 213 loads. It meets timing before placement by 33 ps only. A register slice on the executor's bucket request and per-RAM address registers are the planned fix |
| Two walk contexts skipping buckets of four own orders reach one bucket every four cycles each | Every skip produces a record and the report port takes two records per cycle for both contexts together. With two own orders per bucket the rate of one bucket every two cycles per context is met (`make test-walk_skip_rate`) |
| A foreground uncorrectable order-ID row stays damaged | The row is rewritten only by background work, so later operations on that row fault until then |
| The order-ID server buffers four ECC events per source | A longer burst of errors in order-ID rows can lose events from the log and counters |
| Compaction can take an instrument's hazard repeatedly | While free buckets stay below the low-water mark, levels with no mergeable pair are taken again on every pass, which holds back messages on those instruments for short periods |
| The purge leaves a bucket with an uncorrectable word untouched | Its level is then rewritten but never deleted |
| The walk progress bound is proven only for ready ports | `ldw_walk` is proven to answer within 26 cycles for a level of two buckets with level answers within three cycles, while the level server answers in six to nine |
| Two mutants are waived | M05 and M12, with their reasons in `dv/mutants/mutants.tsv` |
| An add that reuses the order ID of a covered order can send two deltas for one level | The removal of the covered order sends its delta before the add rests at, or sweeps, the same level |
| `ldw_level.sv` and `ldw_bucket.sv` exceed about 600 lines | Most of the excess is declarations and port maps of the RAM instances |
| A re-anchor right behind a mass cancel can be refused for orders the mass cancel covers | The block refuses it as out of band while the covered orders are still being removed, although they count as gone from the mass cancel's sequence point (`top_reanchor_covered`, `top_random_all_long`) |
