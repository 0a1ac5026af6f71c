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
- STP at participant, firm or STP-key scope with cancel newest, cancel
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
  free list, and SECDED with error logging and counters on the order-ID,
  level and bucket RAMs and the order-ID delete queue.
- Execution reports on a 512-bit AXI4-Stream (two 32-byte records per beat),
  level deltas on a 128-bit AXI4-Stream, AXI4-Lite registers and
  `irq_error`.

The ports, records, registers and rules are specified in the
[Ludlow-STP interface specification](doc/interface.rst), and the units are
described in [Ludlow-STP architecture](doc/architecture.rst).
[Verification](doc/verification.rst) is the test plan, and
[Design review](doc/design_review.rst) keeps the faults found in review with
their fixes. Software uses [include/ldw_regs.h](include/ldw_regs.h).

## Running

The test command is `.ci/run`, which checks the tools and runs
`make lint test elab formal coverage mutants`. Each target also runs alone,
and `make test-<name>` runs one test. Long runs outside CI are enabled with
`LONG=1` (for example `make test-top_sustained_rate_full LONG=1
TEST_TIMEOUT=30000`). `make synth`, `make pnr PART=<partition>`,
`make pnr-table` and `make gls` run the OpenROAD flow and the gate-level check
outside CI.

Every testbench is built once, with coverage counters, so each test runs once
and `make test` leaves both its result and its coverage data. `make coverage`
then only merges and reports that data, running first any test whose result is
missing or older than its testbench. The builds go through ccache, with the
cache in `build/ccache`, so a mutant copy of the tree recompiles only the
generated C++ files that its one-line change alters. The proofs run beside
lint, the tests and elaboration, longest limit first, because the walk proof
keeps one core busy for most of that time. The mutant copies start as soon as
a core is free, the slowest units first. The constrained randomization of the
top-level stimulus goes to Yices.

On a fresh clone at 607969c under `taskset -c 0,1`, with an empty HOME and
CI=true, `.ci/run` passed in 47 minutes 12 seconds, of which the walk proof
took 1,047 s beside the tests. The other six cores ran partition syntheses
(`make pnr-synth`) for part of that time. Earlier runs took 65 minutes 27
seconds at 9511cac, while the other cores ran test and debug simulations, and
62 minutes 54 seconds at b583334, before 45 top-level and 16 unit tests were
added.

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`,
SymbiYosys and eqy with Bitwuzla, Yices (the solver behind the testbench's
constrained randomization), Python 3, ccache, Icarus Verilog for `make
gls` and, for layout, OpenROAD-flow-scripts with the ASAP7 platform.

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
stock flow from the one `syn/config.mk` and `syn/constraint.sdc`.
`make pnr-synth PART=<name>` stops after synthesis and a static timing run at
both corners, and `make pnr-table` collects every partition's sign-off summary
into one table and fails on a partition without one.

The SDC gives every port the same budgets, so that a path between two units
adds up to one cycle: 1,400 ps in the sender, 325 ps of wire and 1,400 ps in
the receiver. A ready that a unit computes from the valids it receives may
pass through it in 225 ps. The cfg table lookups have their own shares,
because dispatch drives the index from a register and cfg answers without
one (425 ps in dispatch, 1,200 ps in cfg, 850 ps back in dispatch). The
index share holds the dispatch clock insertion, which the capturing register
in dispatch gets back. The bucket store's readies depend on the requests of
the same cycle, so its handshakes have shares of their own too: 975 ps from
the client's register to its request port, 975 ps from request to ready in
the store and 525 ps from the ready to the client's register, with 325 ps of
wire on each side. For
hold, every port may change 50 ps after the edge at the earliest, so outputs
must hold 50 ps and input registers get hold buffers for the receiver's clock
tree. Pins are placed on two layers each way, because several partitions have
more port bits than cells, and the clock pin gets 2 µm of edge to itself.

| Partition | Instance | Cells after synthesis | WC setup slack before placement | Layout (`make pnr`) |
|---|---|---|---|---|
| `ingress` | `u_ingress` | 10,530 | +162.1 ps | Laid out before the held-message count for the re-anchor order was added: PASS then (70e2303, setup +104.3 / +167.2 ps, hold +37.6 / +28.0 ps, 30,555 instances, 1,755 µm²). To be laid out again on the current RTL |
| `dispatch` | `u_dispatch` | 19,917 | +203.6 ps | PASS on the second attempt: setup +37.1 / +140.3 ps, hold +56.7 / +0.6 ps, 54,563 instances, 3,495 µm² (the first failed, see below) |
| `cfg` | `u_cfg` | 34,330 | +76.4 ps | Laid out before the loss counters and the re-anchor order count were added: PASS then (setup +78.3 / +170.1 ps, hold +44.8 / +15.1 ps, 86,542 instances, 4,627 µm²). To be laid out again on the current RTL |
| `report` | `u_report` | 10,315 | +197.9 ps | PASS: setup +94.2 / +162.0 ps, hold +21.7 / +22.5 ps, 34,162 instances, 2,049 µm² |
| `oid` | `u_oid` | 52,180 | +925.3 ps | FAIL on the first attempt on the RTL with the registered ECC event output (dd1beea): clock tree synthesis stopped at DPL-0036. After the clock tree 3,707 endpoints had hold violations, worst -386.8 ps at the write data of the delete-queue RAMs (`u_delq`), with no setup violation. Hold repair added buffers for 15 minutes and left -187.3 ps (at `u_prg.u_rsp_fifo.write_pointer[2]`), and 137 cells, most of them hold buffers, found no legal site. The macro clock is three buffers deep with 276 µm of wire on average to its 30 sinks, against six for the 6,718 register sinks. The earlier run, before the ECC event output was registered, stopped in detailed routing (memory) with -365.0 ps on that output, which now has +1,302.0 ps before placement. The second attempt lets detailed placement search 100 µm (`syn/reach_hook.tcl`). A register between the delete ports and the delete-queue RAMs, which puts those hold buffers on flop inputs, is now in the RTL, and neither attempt has run with it (see the known issues) |
| `level` | `u_level` | 59,076 | +316.4 ps | FAIL on both attempts. The first (7e05bef, before the delete changes) stopped in clock tree synthesis at DPL-0036: the leaf buffer placed between the records RAMs was 47 µm from the nearest row that could take it, past the detailed placer's default reach of 27 µm. The second (7f04256, RTL unchanged since), with a placement reach of 100 µm (`syn/reach_hook.tcl`), passed clock tree synthesis (hold repaired from -342.6 ps at the input FIFO of the issue ports to +10.0 ps with 94 buffers in 12 minutes, 74,447 cells placed) and stopped in global routing with 499 units of overflow (GRT-0116), at most 4 in a gcell, in the first gcells inside the pin edge. The platform's routing script reserves 25% of every layer whatever `ROUTING_LAYER_ADJUSTMENT` says, so the partition now sources `syn/fastroute.tcl` with a reserve of 10%, again before global routing (`syn/route_hook.tcl`). Continued from the second attempt's clock tree result at 262a590, global routing then finished with no overflow (14.8% use), and after its repair the slow corner had -18.8 ps of setup on `prg.req_ready` and no hold violation. Detailed routing with 6 threads was killed by the kernel at 24.3 GB, 70% through its first pass, so that run is not an attempt and there is no sign-off figure. The best figure is therefore the -18.8 ps after global routing. Next steps are a shorter path to `prg.req_ready` and detailed routing with fewer threads |
| `bucket` | `u_bucket` | 44,798 | +176.4 ps | Stopped in global routing for lack of time (7e05bef, RTL unchanged since). After clock tree synthesis: setup -171.5 ps at the slow corner and hold -205.2 ps at the slow corner on `stage[41]` (worst at the fast corner -195.2 ps), which the repair could not fix. Every failing path starts or ends at a port. The clock reaches the flops 404 to 474 ps and the RAM clock pins 330 to 511 ps after the clock port at the slow corner, while the SDC shares leave room for about 225 ps. So about 2,800 request inputs need 150 to 330 ps of hold delay on nets whose request-to-ready and request-to-address paths have no setup room. `syn/bucket_cts_hook.tcl` buffers clock wires over 80 µm, which takes the RAM clock to 297 to 438 ps and the worst setup after repair from -171.5 to -114.6 ps in a clock tree step on the same placement, not enough to pass. A floorplan with every RAM within about 100 µm of the clock port, clock pins facing inwards, is the next step |
| `purge` | `u_purge` | 32,419 | +188.6 ps | PASS (d185e9d, the RTL whose bucket request leaves from a register): setup +105.2 / +306.9 ps, hold +64.4 / +27.1 ps, 91,643 instances, 5,105 µm². The attempt before, on the RTL before the damage rules, reached -9.0 ps at the slow corner after the repair at global routing, and one on 9d2e5ef, still without the register, had -24.3 ps on `u_level.plan[42]` to `bkt.req[339]` after that repair before it was cut off in detailed routing when the machine went down |
| `update_context` | `u_update.g_context[0].u_context` | 8,928 | +167.6 ps | Not finished. A run at 3818432 (RTL unchanged since dd1beea) with the 10% routing reserve had no setup or hold violation after the repair at global routing, and detailed routing brought its violations down from 5,854 after the first pass to 83 after the 17th, at 5.1 GB, before it was stopped 54 minutes in to make way for the CI run. So there is still no sign-off figure. The fourth attempt (7f04256) was the same flow, stopped after the second pass. Global routing ended with no overflow, and after its repair the partition had +176.8 ps of setup at the slow corner, +12.3 ps of hold at the fast corner, 10,431 hold buffers and 2,702 µm². Detailed routing, at 5.3 GB, left 5,854 violations after its first pass (14 minutes) and 2,320 after its second, and was then stopped to leave memory for a larger layout, so there is no sign-off figure. The first two attempts (9d2e5ef and dd1beea) stopped in global routing with 22 units of overflow (GRT-0116), 10 on M2, 7 on M4 and 5 on M6. Every unit was one track in the column of gcells just inside the left edge, where a pin sits on every M4 and M6 track. The 0.18 layer adjustment of the second attempt never took effect, because the platform's routing script sets 0.25 itself. The third attempt, at 15% utilisation with pins two tracks apart, had no room left for overflow but stopped in clock tree synthesis. The 103 µm die took the average clock wire from 83 to 135 µm and the worst hold before repair from -106.9 to -182.2 ps, and the repair reached its buffer limit (RSZ-0060) at -51.7 ps. The partition now keeps the common floorplan and pin placement and reserves 10% of each routing layer instead of 25% (`syn/fastroute.tcl` with `ROUTING_LAYER_ADJUSTMENT = 0.10`, the same as `level`), which leaves no overflow |
| `update_engine` | `u_update.u_engine` | 27,183 | +457.4 ps | PASS (dd1beea, RTL unchanged since): setup +17.7 / +702.5 ps, hold +50.8 / +33.5 ps, 80,564 instances, 4,348 µm². The earlier runs were stopped in global routing (memory) and, on 9d2e5ef, in the repair after it when the machine went down, so neither was an attempt |
| `update_start` | `u_update.u_start` | 2,186 | +1,208.1 ps | PASS: setup +908.0 / +1,190.3 ps, hold +19.1 / +29.5 ps, 8,879 instances, 538 µm² |
| `walk_context` | `u_walk.u_context0` | 45,179 | +300.1 ps | Not laid out. The last attempt, on the RTL before the held chain frees and the SDC before the bucket shares, stopped in detailed routing (memory) |

The cell counts and slacks come from `make pnr-synth PART=<name>` on the
current RTL under the final SDC (`ingress`, `cfg` and `oid` at 607969c, where the
worst `cfg` path runs from the report snoop into the counters), except
`dispatch`, `report` and `update_start`, whose figures are from the same RTL
as their layouts, and
`level` and `walk_context`, whose figures are from the RTL one change before
the current (the record that a faulted level delete leaves), 3387d53
for `level` and 3b22f83 for `walk_context`. The layout
figures are the sign-off check of `make pnr` (`syn/pnr_check.tcl`, slow / fast
corner), repeated on every routed result against the final SDC. The five
layouts that still stand were built from RTL that has not changed since:
`dispatch` at a2c7419, `report` at 368653d, `update_start` at d004689,
`update_engine` at dd1beea and `purge` at d185e9d. `ingress` (70e2303) and
`cfg` passed on RTL from before the re-anchor order count. `ingress` and `report` were built before the
clock pin got its own stretch of edge and before hold repair aimed 10 ps past
zero, and `report` with an earlier version of the SDC, under which it passed
with +31.3 ps. The first `dispatch` layout failed under the old table shares:
-165.9 ps at the slow corner on the index outputs, 2 router spacing violations
between the clock pin and its neighbours, and -5.0 ps of hold at the fast
corner. Five earlier layouts were stopped when the machine ran out of memory,
most of them while a CI run built its mutants beside them, so none of them
counts as an attempt. Layouts now run one at a time with nothing else heavy
beside them.

The whole `ldw_top` at these sizes is 575,396 cells after synthesis (the
first step of `make gls`), against the block's budget of 600,000.

`ldw_update` as a whole is 139,518 cells (+53.0 ps, `make pnr-synth
PART=update SYN_CELL_LIMIT=150000` at cee899b, before the chain-free change),
over the 60,000-cell partition limit, so its engine, its load
step and one of its eight identical context entries are the partitions. Its
remaining glue (arbiters, request queues, the first-phase decode and the
context-table muxes) is not laid out on its own, because cut out of the unit
it has about 27,800 port bits. `make pnr-grt PART=update` takes the whole unit
through floorplan, placement, clock tree synthesis and global routing, with no
cell limit, and leaves out detailed routing for memory. Its summary
(`grt_summary.txt`, from `syn/grt_check.tcl`) gives setup and hold at both
corners with global-route parasitics, the violating endpoints, the routing
overflow and the line "detailed routing: not run", and the target fails
without a PASS. The same target works on any partition.

## Measured results

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Non-crossing limit add, last ingress beat to first report beat | at most 36 cycles | 35 cycles | `make test-top_add_latency` |
| 200,000 messages, one per 8 cycles, 256 instruments, full storage sizes | no ingress backpressure | 0 cycles of backpressure in 1,617,044 cycles (69ebbcb, stimulus drawn by Yices) | `make test-top_sustained_rate_full LONG=1 TEST_TIMEOUT=30000` |
| 20,000 messages, one per 8 cycles, 256 instruments, CI sizes | no ingress backpressure | 0 cycles of backpressure in 161,687 cycles | `make test-top_sustained_rate` |
| Sweep of 1,000 orders over four levels, a quarter own under skip | within 700 cycles | 551 cycles | `make test-top_sweep_target` |
| FOK version of the same sweep | no requirement | 1,076 cycles | `make test-top_sweep_target` |
| Epoch commit under full load | within 64 cycles | within 4 cycles | `make test-top_commit_load` |
| Line coverage of `rtl/` | 90% | 99.2% (962 of 970 points) | `make coverage` |
| Branch coverage of `rtl/` | 90% | 98.8% (1,274 of 1,290 points) | `make coverage` |
| Test plan cover points and stimulus bins | all | 58 of 58 cover points, 192 of 192 stimulus bins | `make coverage` |
| Formal proofs | all pass | 8 of 8 | `make formal` |
| Mutants | all caught, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |
| Long constrained-random run, seed 4 | no error | 40,025 messages in 1,005,703 cycles, 52,051 records and 25,030 deltas checked, storage audit clean (69ebbcb, stimulus drawn by Yices) | `make test-top_random_all_long LONG=1 TEST_TIMEOUT=14400` |
| `.ci/run` under `taskset -c 0,1` | at most 75 minutes | 47 minutes 12 seconds at 607969c, on a fresh clone with an empty HOME and `CI=true` | `.ci/run` (the CI script, not a make target) |
| Whole `ldw_top` at the `make pnr` sizes | at most 600,000 cells | 575,396 cells (9d2e5ef, before the purge request register) | `make gls` (synthesis step) |
| `ldw_update`, `ldw_dispatch`, one walk context at the `make pnr` sizes | at most 150,000, 25,000 and 50,000 cells | 139,518 (cee899b, before the chain-free change in `ldw_update`), 19,917 and 45,179 (3b22f83) cells | `make pnr-synth PART=update SYN_CELL_LIMIT=150000`, `PART=dispatch`, `PART=walk_context` |
| Full-size synthesis, slow corner, before placement | positive setup slack | 729,779 cells, 524 macros, setup slack +493.3 ps at the slow and +962.7 ps at the fast corner, worst from `m_axis_rpt_tready` into the report counters of cfg; every path between two units +1,060 ps or better (9d2e5ef, before the purge request register) | `make synth` |
| Gate-level simulation of the `make pnr` sizes from X | one top-level test passes and control outputs are known after reset | PASS (9d2e5ef, before the purge request register) | `make gls` |
| Partitions laid out | every partition | 5 of 12 on the current RTL (`dispatch`, `report`, `update_start`, `purge` and `update_engine`: every net routed, no DRC violation, no negative setup or hold slack at either corner against the final SDC). `ingress` and `cfg` passed on their RTL before the re-anchor order count | `make pnr PART=<name>`, `make pnr-table` |

`make test` (272 passed, 2 known failures), `make formal`, `make coverage` and
`make mutants` ran through `.ci/run` at 607969c, and so did the add latency,
sweep, commit and 20,000-message rate figures. The commits after 607969c
change only this README. `top_sustained_rate_full` and the long random run
ran at 69ebbcb, before the update chain-free change, the delete-queue address,
the delete-row register and the re-anchor count, and were not run again. `make
synth` and `make gls` ran at 9d2e5ef, before the purge request register, and
were not run again either.

## Known issues

| Item | Reason |
|---|---|
| Layout is not complete | `dispatch`, `report`, `update_start`, `purge` and `update_engine` are laid out on RTL that has not changed since and pass every check. `ingress` and `cfg` passed on their RTL before the re-anchor order count and have not been laid out again. `oid` failed its first attempt on the current RTL at clock tree synthesis (hold and DPL-0036, see the table), and its second attempt, with the wider placement reach, has not run. `level` failed both attempts, at clock tree synthesis and then in global routing, and its continued run with a 10% routing reserve reached -18.8 ps of setup on `prg.req_ready` after global routing before detailed routing was killed for memory (see the table). `bucket` has no finished attempt, and its clock insertion needs the fix described below before one can pass. `update_context` routes globally with no overflow, but its detailed routing, at 83 violations when last stopped, has not reached the sign-off check. `walk_context` has never finished and has not run on the current RTL. The whole `ldw_update` through global routing (`make pnr-grt PART=update`) was not run. Layouts run one large partition at a time and take one to two hours each, and detailed routing of `level` with 6 threads needs more than the machine's 24 GB, so these did not fit. `make pnr-table` therefore fails, and release 1.0 is not declared |
| Large partitions have more clock insertion than the port shares leave | The SDC times every input for hold from 50 ps after the edge at the partition's clock port and lets the receiver's own clock tree be made up with hold buffers. In the partitions with many RAMs the clock reaches the flops 370 to 475 ps and the RAM clock pins up to 540 ps after the port at the slow corner (`oid` and `bucket` after clock tree synthesis), against about 225 ps that the shares were sized for. So every port bit captured in such a partition needs 150 to 350 ps of hold buffers. Where the capture is a RAM pin at a crowded edge (`oid`) the buffers find no site, and where the path has no setup room (`bucket`, whose readies depend on the same cycle's requests) the repair cannot close. A register ahead of the `oid` delete-queue RAMs would move its buffers to flop inputs, but the one tried broke a top-level test (below). The general fix is to time the ports against a virtual clock that carries the expected insertion of the other side, which changes the constraints of every partition and so needs every layout again |
| The delete-row register in `oid` was withdrawn once | A register between the walk and purge delete ports and the delete-queue FIFO (rows encoded and pushed a cycle after they are taken, markers still set at the take) makes the hold buffers that the late RAM clock needs sit on flop inputs rather than on the crowded RAM pins. It was withdrawn twice after a top-level test failed with it, and both times the register only shifted timing onto a latent fault elsewhere. The first, `top_long_backpressure` (a write to a free bucket), was a chain free in `ldw_update` that could overtake its phase's bucket write, now fixed and covered by `update_free_write_order`, `update_free_write_requeue` and `update_free_write_reset`. The second, `top_random_all_seed1` (a re-anchor refused as out of band), was a re-anchor that could overtake messages still in the ingress, now fixed and covered by `top_reanchor_behind_ingress` and the `top_reanchor_order_*` tests. With both fixes the register is back, and `make test` passed on that RTL (267 passed, 3 known failures, one of them `top_reanchor_behind_ingress` before its poll limit was raised). The `oid` layout has not run with it |
| The update glue's part of the bucket ready is checked before placement only | The store's readies depend on the requests of the same cycle, so the bucket ports have shares of their own in the SDC. In update the ready passes the unit's glue before it reaches the context entries. The glue is not laid out, so its part is checked only by `make pnr-synth PART=update` on the whole unit, and the `update_context` layout sees the rest of the share at its `bkt_accept` port. With the free queue ahead of the contexts that run has only +53.0 ps left, on the path from `bucket.req_ready` into the request slice (`bkt_slice_cmd`), against +191.0 ps before |
| The pre-placement run overstates the `dispatch` table index margin | The index share holds about 225 ps of clock insertion, which an ideal clock does not have, so `make pnr-synth PART=dispatch` shows the index ports with about +326 ps against +59.1 ps in the routed layout (design review row 33) |
| The glue of `ldw_update` is not laid out on its own | Cut out of the unit, the arbiters, queues, first-phase decode and context-table muxes have about 27,800 port bits. The engine, the load step and one context entry are partitions of their own |
| The level server has no answer time of its own against the other ports | A head can wait as long as other ports keep issuing operations that share its side, its hash set or its RAM slots, because the round robin only chooses among heads that may issue. For example two walk nexts every five cycles, with a purge read in the fifth, keep an update create waiting. The proven 24 and 27 cycles therefore leave out the cycles in which another port's operation is in the pipeline, and `a_answer_time` leaves them out as well (`make formal`, `make test-level_random`) |
| The walk response bound grows with the sweep by terms that are not proven | The proof covers one level of at most two buckets. The 32 cycles for every further bucket and 80 for every further level are summed from the port waits and the level window and checked by `a_response_time` in simulation only (`make test-top_sweep_target`) |
| Two walk contexts skipping buckets of four own orders reach one bucket every four cycles each | Every skip produces a record and the report port takes two records per cycle for both contexts together. With two own orders per bucket the rate of one bucket every two cycles per context is met (`make test-walk_skip_rate`) |
| The order-ID entries of orders that leave the book without a record stay in the table | The purge cannot know the order IDs behind a link word that does not decode, or under a damaged attribute word, so their entries keep pointing at a bucket on no chain or at a slot written back empty. The storage audit rejects them, so `top_damage_link_cut` and `top_damage_attr_valid` are known failures. The specification does not yet say how such entries leave. By reasoning, not by a test, a cancel that names an order in a cut-off bucket could act on the level record that bucket names once that record is reused by the same instrument |
| A level record that does not decode is passed over by the mass-cancel scan | The level keeps its hash entry, bitmap bit, buckets and orders, so the recovery mass cancel of its instrument does not remove it. Found in review (design review row 46), not built |
| A free-list head link that does not decode drops every free bucket behind it | The loss is not counted in `LOST_BUCKETS`, and a lost entry of the level free list costs one level of capacity for good, also uncounted. No test cuts either list |
| A damaged hash set can reach another instrument | A set holds eight ways of any instrument. It is written back empty, so another instrument's level in it is no longer found by lookups, and an add at that price creates a second level at the same price. That instrument is not halted, and nothing counts the lost set. Words that only a lookup, next, best, range or re-anchor reads stay damaged until a create or delete writes them back, so a damaged set keeps faulting lookups of every instrument that hashes to it until then |
| Compaction keeps one may-merge bit per instrument | A marked instrument's levels can each be taken twice per mark, and an instrument with a busy sweep stays marked |
| A faulted order-ID delete or handle write leaves the entry as it was | The operation is not carried out, as the storage-error rules say. A stale entry then blocks a new add of that order ID until the instrument is recovered, and an order that rests after a faulted handle write cannot be cancelled or modified by its ID. The specification does not cover either outcome further (`make test-update_fault_deletes`, `make test-update_free_after_delete`) |
| The book model cannot tell whether a mass cancel of participant, firm or STP-key scope passes over a level where it covers no order | A damaged slot counts as empty whatever the filter's scope, but whether such a pass visits a level with nothing to remove decides when a damaged order there leaves and whether the level gets a delta. The model fails a test that meets this, so the storage-error tests rest a covered order beside the damaged one. It also fails a test in which one mass cancel covers two orders with the same ID, because their records cannot be told apart |
| The two-deltas defect of an add that reuses a covered order's ID cannot be seen at the ports | A first delta looks like a legal background removal at the boundary before the add, so `top_covered_reuse` passed before the fix too. `make test-update_covered_reuse` catches it |
| The compaction hazard defect is not seen at the ports at these sizes | `top_compaction_idle` passed before the fix too. `make test-purge_compact_idle` catches it (370 hazard grants before, 2 after) |
| The scoreboard checks a delta against subsets of the covered orders at its level, not against the ones earlier deltas showed removed | Only the number and quantity of covered orders still resting are carried from one delta to the next. With covered orders of 1 and 2 lots, a background delta that leaves the 2-lot order, followed by an add's delta that shows the 1-lot order instead, is accepted |
| Only the commit tests take every message's epoch from the block | `top_random_all_seed1` to `3` and the directed tests allow either epoch only within 16 cycles before a commit write, which is not a rule of the specification, so they keep traffic off the tables that a commit changes. `top_commit_boundary` and `top_random_commit_traffic_seed1` to `3` send traffic on those tables across commits and check the epoch of every message |
| The top-level scoreboard does not check the epoch of a background delta | Deltas of mass-cancel removal and of compaction are matched by level and totals only. The active epoch on a compaction delta is checked in the purge's own testbench (`make test-purge_ecc_compact`), the snapshot epoch of a mass-cancel pass nowhere at the ports. The scoreboard also does not check that a background delta leaves between two messages of its instrument rather than among one message's deltas |
| A stricter scoreboard fails two random tests | A scoreboard that carries the exact covered orders each delta leaves and checks the epoch and place of every removal delta (kept on the branch `scoreboard-exact`) passed every top-level test under the z3 stimulus, but under the present Yices stimulus it reports `delta epoch: no reading of the open deltas allows the epoch` for removal deltas in `top_random_commit_traffic_seed2` and `top_random_all_seed3`. Whether the scoreboard or the design is wrong there has not been decided, so main keeps the earlier scoreboard. The same branch fixes the tracked-epoch neighbour check, which never stepped, because the simulator's `prev` and `next` on an associative array return nothing from a key that is not present |
| The scoreboard accepts a `MASS_CANCEL` record in any epoch from its mass cancel's to the latest | The record table gives the epoch of the message that produced the record, which for a removal met by a later message is that message's epoch. The range is looser than that rule |
| The dispatch payload decoders sit in the token path without a layout | Dispatch decodes both payload codewords between the RAM and the token port in the same cycle, which keeps the three-cycle latency from message to token. No layout of the dispatch partition has been run since, so neither that path against the 1,400 ps port budget nor the partition's cell count after the two encoders and decoders has been measured |
| Verilator 5.052 draws `dist` buckets as hard constraints | A `with` constraint that contradicts a `dist` makes `randomize()` fail, so derived stimulus classes set weights instead (Top-level testbench, Random stimulus) |
| A release that dispatch passed straight through to the executor would lose a message | Dispatch frees a tag one cycle after its release, so a token for it comes two cycles later at the earliest. Only the checker assertion that a token names an idle context guards this |
| The bucket and walk proofs need long time limits on a loaded machine | Measured under `taskset -c 0,1` with a load average between 7 and 20, the bucket's bounded check took 704 s and the walk's 591 s, so their limits are 2,400 s and 3,600 s. Beside the tests in the two-core CI runs the walk proof took 1,640 s at 9511cac and 1,047 s at 607969c. Its limit of 3,600 s is 2.2 times the longer of these, less than the three times that the limits are set to |
| A commit written after a re-anchor's `GO` can land before the re-anchor | A re-anchor now waits in cfg until the messages held in the ingress at its `GO` write have left it, while `CTRL.COMMIT` takes effect at the next message boundary. If software writes `GO` and then a commit that opens the instrument, the commit can land first and the re-anchor is refused as not halted. The specification does not yet tell software to wait for `REANCHOR_CTRL.DONE` before a commit (design review, re-anchor ordering review) |
| The held-message count adds a path through cfg | `held_left` comes from a register in `ingress`, passes through a decrement and compare in `cfg` and reaches dispatch as `reanchor.cmd_valid` in the same cycle. The path sits in the SDC's pass-through share. `make pnr-synth PART=cfg` at 607969c has +76.4 ps at its worst path, which runs elsewhere (report snoop into the counters), so the new path has at least that much before placement, and neither `cfg` nor `ingress` has been laid out with it |
| Two mutants are waived | M05 and M12, with their reasons in `dv/mutants/mutants.tsv` |
