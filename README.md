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
- Limit, market, IOC, FOK and post-only orders with price-time priority
  within a 2,048-tick band per side per instrument. A quantity-down modify
  keeps priority, and any other modify loses it.
- STP at participant, firm or STP-key scope with cancel newest, cancel
  oldest, cancel both, decrement and cancel, and skip. FOK is checked by a dry
  run of its sweep before any fill.
- Shadow participant and instrument tables with epoch commits at a message
  boundary, open, halted and closed instruments, fault halts, and band
  re-anchor ordered with the instrument's messages and with later commits.
- Mass cancel by participant, firm, STP key, instrument or every fault-halted
  instrument, effective at its sequence point, with background removal and
  compaction capped at one bucket-port access in four cycles.
- Order-ID cuckoo table (2 ways x 16,384 rows x 4 entries, 8-entry stash),
  two-bank level hash with bitmaps and best-price search, and a bucket store
  with a free list. Every RAM carries SECDED, including the dispatch payload
  store, with error logging, counters and fault halts. An error in a word
  shared by several instruments halts every instrument, and one recovery mass
  cancel removes everything of the halted instruments, order-ID entries of
  lost orders included, while the others keep trading. A level whose chain a
  damaged link word cut is held until that recovery, so no order cut off
  behind the damage can reach a reused record.
- Execution reports on a 512-bit AXI4-Stream (two 32-byte records per beat),
  level deltas on a 128-bit AXI4-Stream, AXI4-Lite registers and `irq_error`.

The ports, records, registers and rules are specified in the
[Ludlow-STP interface specification](doc/interface.rst), and the units are
described in [Ludlow-STP architecture](doc/architecture.rst).
[Verification](doc/verification.rst) is the test plan, and
[Design review](doc/design_review.rst) keeps the faults found in review with
their fixes. Software uses [include/ldw_regs.h](include/ldw_regs.h).

## Running

The test command is `.ci/run`. It installs what is missing and runs
`make lint test elab formal coverage mutants`. Each target also runs alone,
and `make test-<name>` runs one test. Long runs are enabled with `LONG=1`
(for example `make test-top_sustained_rate_full LONG=1 TEST_TIMEOUT=30000`).
`make synth`, `make pnr PART=<partition>`, `make pnr-recheck PART=<partition>`,
`make pnr-grt PART=<partition>`, `make pnr-table`, `make gls` and
`make oid-gls` (after `make pnr-synth PART=oid`) run the OpenROAD flow and
the gate-level checks outside CI.

The tools are Verilator 5.052, slang, Verible, Yosys with `read_slang`,
SymbiYosys and eqy with Bitwuzla, Yices (for the testbench's constrained
randomization), Python 3, ccache, Icarus Verilog for `make gls` and `make oid-gls` and, for
layout, OpenROAD-flow-scripts with the ASAP7 platform.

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

So `make pnr` works on 16 instruments and holds 256 resting orders in 256
buckets of four slots. Its order-ID table has 2 x 64 x 4 = 512 entries and
the stash, and `OID_FULL` is not expected below 256 orders. `top_sustained_rate_full` uses the full sizes.

## Results

Every row comes from one `.ci/run` on a fresh clone of f779e0c on two cores
(`taskset -c 0,1`), with an empty HOME and `CI=true`, unless it names another
commit, in which case it was measured there and not repeated on the current
RTL. The commits after f779e0c change only the documents.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Non-crossing limit add, last ingress beat to first report beat | at most 36 cycles | 35 cycles | `make test-top_add_latency` |
| 200,000 messages, one per 8 cycles, 256 instruments, full sizes | no ingress backpressure | 0 cycles in 1,617,044 (69ebbcb) | `make test-top_sustained_rate_full LONG=1 TEST_TIMEOUT=30000` |
| 20,000 messages, one per 8 cycles, 256 instruments, CI sizes | no ingress backpressure | 0 cycles in 161,686 | `make test-top_sustained_rate` |
| Sweep of 1,000 orders over four levels, a quarter own under skip, aggressor's last ingress beat to its last report record | within 700 cycles | 553 cycles (the FOK version, with no requirement, 1,079) | `make test-top_sweep_target` |
| Epoch commit under full load | within 64 cycles | within 4 cycles, missed by a commit written after `REANCHOR_CTRL.GO` (known issues) | `make test-top_commit_load` |
| Tests | all pass | 386 passed, 2 known failures (`top_recover_cycles`, `top_commit_after_go_load`) | `make test` |
| Line and branch coverage of `rtl/` | 90% each | line 98.7% (1,132 of 1,147), branch 98.9% (1,492 of 1,508) | `make coverage` |
| Cover points and stimulus bins | all | 58 of 58 cover points, 192 of 192 bins | `make coverage` |
| Formal proofs | all pass | 9 of 9 (level 376 s, walk 112 s and 444 s, bucket 124 s) | `make formal` |
| Mutants | all caught, at most two waived | 27 killed, 1 proved equivalent, 2 waived | `make mutants` |
| `.ci/run` on two cores | aims at half an hour | 70 minutes 20 seconds, fresh clone (f779e0c) | `.ci/run` under `taskset -c 0,1`, empty HOME, `CI=true` |
| Long constrained-random run, seed 4 | no error | 40,025 messages, storage audit clean (69ebbcb) | `make test-top_random_all_long LONG=1 TEST_TIMEOUT=14400` |
| Full-size synthesis before placement | positive setup slack at both corners | +493.3 / +962.7 ps, 729,779 cells (9d2e5ef) | `make synth` |
| Whole `ldw_top` at the `make pnr` sizes | at most 600,000 cells | 658,055 (bdfe319), missed. Not made on the current RTL, where the units' own syntheses add up to 536,465 | `make gls`, and for the sum `make pnr-synth PART=<unit>` |
| Gate-level simulation from X | one top-level test passes, control outputs known | PASS (bdfe319) | `make gls` |

## Layout

The logic, not the storage, sets the cell count, so the block is laid out
unit by unit at the reduced sizes. `make pnr PART=<name>` cuts one instance
out of `ldw_top` as a flat-port module (`syn/partition.tcl`) and runs the
stock flow from the one `syn/config.mk` and `syn/constraint.sdc`. The SDC
assumes a chip clock tree that brings the registers of every partition to one
clock arrival, as a hierarchical tree balanced through each block's own
insertion does. Up to 50 ps of skew remains between two partitions, and the
port budgets carry it as clock uncertainty. The 50 ps applies between the
late clock arrivals at the two reference registers for setup and between the
early arrivals for hold, so the chip tree must balance both.

Every port delay is given against the clock at one register of the partition
(the first positive-edge flop by name), so a partition pays neither its own
insertion nor its neighbour's. A port's class is the time after the edge by
which the sender drives it. A plain port is driven by 1,375 ps and the
receiver allows for 325 ps of wire and the skew, which leaves it 1,375 ps.
The reset must reach every partition by 1,000 ps after the clock edge,
earlier than a plain port, because several outputs are gated by `rst_n`
without a register so that they are idle in the first cycle of a reset.
The table lookups and commit through cfg and dispatch, the fault halt mask
through cfg and the bucket store handshakes pass through a unit without a
register, so their ports have earlier and later classes that add up to one
cycle along each chain. Every output holds 25 ps past its own edge and every
input may change 25 ps before it. Every input but the clock is driven by a
BUFx4f from a 100 ps slew, every output drives 18.25 fF, and no port may be
slower than 100 ps. These stand for the 325 ps of wire as a route with a
BUFx4f every 100 µm, whose three segments take 316 ps at the slow corner.
The resizer counts an output port over the limit but mends none, so after it
`syn/port_hook.tcl` moves the buffer of every output port next to its pin and
upsizes it until the port is under 80 ps. Detailed placement can push a buffer
at a crowded pin edge 20 µm back from its pin, so before the clock tree step
the buffers still over 80 ps where they stand are upsized again
(`syn/port_buffers.tcl`). The sign-off fails unless this
load, drive and limit are in force and no port is over its limit. The sign-off (`syn/pnr_check.tcl`) reports
at both corners the late and early insertion at the reference register and
the spread of the other clock pins around it. `make pnr-recheck` runs that sign-off again on a
standing layout against the current SDC, and `make pnr-synth-recheck` does
the same for the timing of a synthesized partition.

The table gives each partition's last layout, or its synthesis (`make pnr-synth`) under the current SDC where that is newer. The SDC column names the
constraints it was made under: budgets from the clock port ("port"), from the
reference register without port drive and load ("reference"), or the current
SDC with them ("load"). A layout under an older SDC or of older RTL must be
made again.

| Partition | Result | RTL | SDC | Setup WC / BC (ps) | Hold WC / BC (ps) | Instances | Area (µm²) |
|---|---|---|---|---|---|---|---|
| `ingress` | PASS | 7670bdf (current) | load | +96.5 / +245.3 | +45.3 / +2.5 | 29,360 | 1,737.6 |
| `update_start` | PASS | 3764546 (current) | load | +741.8 / +1,044.5 | +46.3 / +7.7 | 8,193 | 541.2 |
| `report` | PASS | 3764546 (current) | load | +107.2 / +256.6 | +47.2 / +6.0 | 33,120 | 2,092.4 |
| `dispatch` | PASS | 2d73d0b (current) | load | +42.1 / +126.3 | +36.0 / +3.6 | 63,804 | 4,119.2 |
| `walk_context` | PASS | f9db805 (current) | load | +41.9 / +199.8 | +49.7 / +6.2 | 116,509 | 6,360.0 |
| `update_context` | PASS | 3764546 (current) | load | +252.5 / +344.0 | +34.9 / +2.5 | 32,556 | 2,313.0 |
| `update_engine` | PASS | 7670bdf (current) | load | +13.3 / +713.8 | +34.2 / +2.8 | 80,420 | 4,171.2 |
| `purge` | PASS | 2eceaca (current) | load | +88.8 / +349.9 | +41.2 / +7.2 | 92,320 | 5,064.7 |
| `cfg` | PASS | 7670bdf (current) | load | +123.9 / +230.8 | +41.1 / +7.7 | 85,565 | 4,627.2 |
| `walk_share` | PASS | 3764546 (current) | load | +101.9 / +232.2 | +41.2 / +4.3 | 76,990 | 4,386.9 |
| `oid` | synthesis PASS, not laid out | ef5b31c (current) | load, synthesis only | +124.0 / +255.3 after synthesis | | 49,435 cells after synthesis | |
| `level` | synthesis FAIL on the `rst_n` port paths, not laid out | 32a8098 (current) | load, synthesis only | -58.3 / +167.5 after synthesis | | 59,942 cells after synthesis | |
| `bucket` | FAIL in global routing (congestion) | f9db805 (current) | load | +33.4 / +216.5 after synthesis | | 45,822 cells after synthesis | |

`ldw_update` as a whole (139,518 cells) is over the 60,000-cell partition
limit, so its engine, its load step and one of its eight identical context
entries are the partitions, and `make pnr-grt PART=update` takes the whole
unit through global routing. That run has not been made.

## Known issues

| Item | Reason |
|---|---|
| Release 1.0 is not declared | The layout is not complete, and the synthesis, gate-level and long-run figures are from older RTL |
| Layout is not complete | Under the current SDC `ingress`, `update_start`, `report`, `dispatch`, `update_context`, `update_engine`, `purge`, `cfg`, `walk_share` and `walk_context` pass. `oid`, `level` and `bucket` must still be laid out under it. `bucket` failed global routing at f9db805 with 10,991 units of overflow after 30 extra iterations, at most 8 in a gcell and most on M5 to M7, in the gcells behind the top pin edge where the request and response port nets of the update, walk and purge ports crowd. It needs the pin-edge routing adjustment that `level` and `update_context` use. After synthesis `oid` passes at +124.0 ps at the slow corner, and the detailed routing of `oid` reached 23.2 GB of memory at six threads in detailed routing before it was stopped, so it must run alone with fewer threads. `level` now synthesizes to 59,942 cells, 58 under the 60,000-cell partition limit. Its logic paths keep at least +61.1 ps, but the `rst_n` gates of `upd.rsp_valid` and `walk.rsp_valid` miss by 58.3 ps after synthesis, because ABC hangs the port gates at the far end of a chain of buffers on the reset net, which the floorplan removes. The same reset chain leaves `cfg` and `bucket` under 100 ps after synthesis. `make pnr-table` fails, because the sign-off summaries of `update_start`, `report`, `update_context`, `purge` and `walk_share` are not in one build folder with the others |
| An epoch commit written after `REANCHOR_CTRL.GO` can wait far longer than 64 cycles | The commit waits until the re-anchor is sequenced (specification, Epochs). With four filters open and a fifth mass cancel waiting at the sequence point it stays pending 4,695 cycles at the test sizes, so `make test-top_commit_after_go_load` is a known failure. The requirement of 64 cycles under full load is missed there |
| `.ci/run` on two cores does not meet the half-hour aim | The requirements aim at half an hour once every unit runs at the top level, and the two-core run took 70 minutes 20 seconds |
| `MASS_DONE` waits for every message in flight at its filter's retire | Also for a long sweep on another instrument, which cannot carry a record of its generation (design review row 88) |
| A crossing add is slower while a filter that can cover its instrument is open | The engine reads the best level's oldest order first. Over a live order a crossing add is acknowledged 35 to 36 cycles after its last beat, against 20 with no filter and the 36 required of a non-crossing add (`make test-top_cross_rate_participant`). Over a covered oldest order a dry walk of one lot follows, and a run of covered orders is read twice, once dry and once to remove it (design review rows 94, 97 and 98) |
| A `MASS_CANCEL` record that leaves ahead of its place in a message is not caught | At the ports it looks the same as one from background removal. A record after its place, out of sweep order or inside another message's records fails the scoreboard (design review row 95) |
| The cell budgets at the `make pnr` sizes are not measured on the current RTL | `make gls` at bdfe319 gave 658,055 cells against 600,000, `ldw_update` 171,033 against 150,000, `ldw_dispatch` 27,338 against 25,000 and the walk contexts 50,639 and 50,822 against 50,000 each. `make gls` has not been run since. The units' own syntheses (`make pnr-synth`, at f9db805 and the level server at 32a8098) give `ldw_update` 143,620, `ldw_dispatch` 24,825, a walk context 45,548, the walk share 27,951, the purge 36,792, `ldw_report` 11,732, `ldw_ingress` 11,219, `ldw_cfg` 34,031, the bucket store 45,822, the order-ID unit 49,435 and the level server 59,942, which add up to 536,465. That sum is an estimate, because a whole-block synthesis optimizes the units together, and at bdfe319 it gave the update unit and the walk contexts more cells than their partitions give now. Dispatch is 175 cells under its budget |
| The book model counts only levels of its own book against the capacity band | Levels that hold only covered orders not yet removed are not counted, so `top_cross_covered_full` and `top_requeue_covered_full` keep the model between 488 and 507 of 512 levels |
| After a damaged hash set, the level-found check of a next stays off for every instrument that no recovery sweeps | The checker keeps one exemption bit per instrument, not per set |
| The glue of `ldw_update` between its partitions has no port budget | The bucket response keep, the engine's pick and the start's token decode sit between two partitions and are deeper than one gate, so two partitions that pass alone can miss side by side (design review row 85). They must be registered, or timed on the whole unit with glue classes |
| Orders in front of a cut chain cannot be cancelled until the recovery | A level cut outside a recovery is held, and a cancel, modify or add that reaches a held level ends with `FAULT`, because an order behind the cut reaches the same record. Moving the front orders to a new record is not built (design review row 80) |
| A fault-halt clear without a recovery leaves held levels for good | The instrument can no longer be recovered, and only a block reset returns the level and its record. Refusing such a clear needs a held set from the purge in cfg (design review row 79) |
| The level answer bound is not proven for the purge port's writes, deletes and releases | The level proof lets the purge send only reads and lost marks. With writes, deletes and releases allowed freely, the bounded proof fails at step 62, where the purge deletes twice on a side that update and walk are using. The real purge holds its instrument through the dispatch hazard and has one write or delete in flight, but a harness with those two assumptions turned out too tight to reach a purge delete during a counted wait, so it is not used. The 56 and 59-cycle bounds stand on the unit and top-level assertions for that traffic |
| The walk response bound stands partly on stated figures | The walk context's own cycles are proven with servers that take any time (14 between handshakes, depth 38, and 4 per command plus 8 per bucket read and 4 per level answer, depth 35). The 412-cycle sum for one emptied level of two buckets also uses the level proof's 56 and 59 cycles and port waits that are stated, not proven (a level port wait of 45 cycles among them). See Verification, Walk response time |
| The level answer bound leaves out ECC hold cycles | A burst of level ECC events, or a damaged hash set met by a lookup (up to about 10 cycles while it is written back), holds issue, so no fixed bound holds then |
| The top level cannot reach the level server's starving pattern | Two walk contexts send a level next only every 12 to 15 cycles, so `top_level_age` bounds the create latency under load (worst 46 cycles against 188) but passes with and without the age hold. `make test-level_starve` is the test of the rule and fails without it |
| A faulted order-ID delete or handle write leaves the entry as it was | A stale entry blocks a new add of that ID until the recovery of its instrument (`make test-update_fault_deletes`) |
| A recovery stops the purge's other work while it cleans | Its cleanup runs through the purge's level port, so the scan and the worker wait, and an instrument that the worker holds waits with them |
| A recovery of a full book takes longer than the architecture's rates give | `make test-top_recover_cycles` measures 25,640 cycles from the mass cancel to `MASS_DONE` at the test sizes (512 levels, 2,560 orders), against 23,507 summed from the rates, so it is a known failure. Scaled by the same ratio a full-size recovery takes about 615,000 cycles (1.9 ms), an estimate that was not run |
| `top_shared_delete_queue` turns every design assertion off while the delete queue holds flipped words | Verilator 5.052 ignores the scope of `$assertoff`, and the queue's data checker would otherwise stop the test at the flip |
| A lost mark can be overwritten by its owner | A record marked lost by a recovery that did not cover its owner is written whole by the owner's next write and is counted lost although in use (specification, Recovery) |
| Compaction keeps one may-merge bit per instrument | A marked instrument's levels can each be taken twice per mark |
| Held levels are tested only as a mass cancel leaves them | No test cuts a chain by compaction or clears a fault halt before the recovery, and the book model does not count held records against `LEVEL_COUNT` |
| No test checks the counter lag cycle by cycle | A record or a message reaches its counter from the third cycle after it, as the specification gives, and only the counts at the end of each test are checked |
| Two walk contexts skipping buckets of four own orders reach one bucket every four cycles each | The report port takes two records a cycle for both contexts (`make test-walk_skip_rate`) |
| The scoreboard widens a level's covered-order states after 16,384 search steps or 1,024 states | Long stretches of open background deltas are then checked against bounds on the orders that may rest, not against exact states. `top_purge_load_back_to_back` widens 6,721 searches |
| The book model cannot tell whether a participant, firm or STP-key mass cancel passes over a level where it covers no order | The storage-error tests rest a covered order beside the damaged one to avoid the case |
| The proofs need long time limits on a loaded machine | The level proof's limit is 5,400 s, the bucket proof's 2,400 s and the walk proof's 1,800 s |
| Verilator 5.052 draws `dist` buckets as hard constraints | Derived stimulus classes set weights instead |
| Two mutants are waived | M05 and M12, with their reasons in `dv/mutants/mutants.tsv` |
| The delta reading rejects a removal delta in the epoch of a message that met a covered order on its own side | When an add reuses a covered order's ID, or an unfillable FOK meets covered orders, after a commit that came between the mass cancel and that message, the block puts the removal delta in the message's epoch. The specification gives that epoch for the add and leaves the FOK open, but the reading offers only the mass cancel's. `top_random_all` seed 17 and `top_mass_done_random` seeds 7 and 8 fail on it outside CI |
| The constrained-random tests do not fill the level pool | They reach about 220 of 512 level records, so adds and requeues that reach only covered orders with every record in use are tested only by `top_cross_covered_full` and `top_requeue_covered_full` |
| `top_mass_done_hold` seldom holds a message's records in the block as its generation retires | Of 32 held generations per seed, `MASS_DONE` came in the same released burst as the last records of a message 1, 3 and 0 times on seeds 1 to 3. `top_mass_done_late` is the test that reaches the case for sure |
| The order-ID RAMs take the decide stage's write data during the start-up clear | It is zero because the reset decide valid gates it. `make oid-gls` shows this at gate level for the order-ID partition alone (netlist of fd39e12), but `make gls` has not been run on this RTL, so unknown RAM contents after a whole-block synthesis are not ruled out (design review row 104) |
| A recovery that meets a level identity word that does not decode halts every instrument again | The specification counts the identity word as shared, and the recovery reads it once more before marking the record lost. After a recovery of only the instruments that the fault halted, `FAULT_HALT` reads all ones, so software that starts again on the new bits with scope 4 removes every book over one lost record (`make test-top_sweep_span_lost`) |
| No top-level test fills a hash set | With two banks of eight ways for every set, the recovery sweep tests reach at most five ways of a bank at the test sizes and six at the `make pnr` sizes with the level pool nearly full |
| Under steady traffic the scoreboard compares records up to about 20,000 cycles after they leave | Comparison waits while the model waits for a message's first record. A test that waits on the scoreboard's count of `MASS_DONE` records must also wait for the records not yet compared, as `top_sweep_under_load` does |
| The recovery test helpers fail in loopback mode | Their checks of the shared-fault status and loss counters are not skipped there, so `top_recover_level_live` and the recovery sweep tests fail in loopback although their record and delta comparisons are clean |
| The level server's answer and event queues are checked in simulation only | They are slot queues of their own, bound to `ldw_fifo_checker`, and the `ldw_fifo` proof does not cover them (design review row 106) |
| The level partition is 58 cells under the partition limit | Any growth of the level server puts `make pnr PART=level` over 60,000 cells again |
