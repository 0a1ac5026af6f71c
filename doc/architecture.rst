Ludlow-STP architecture
=======================

Ludlow-STP is built as a pipeline of message units in front of three storage
servers. Messages come in through ``ldw_ingress``, take a snapshot of the
tables and an instrument hazard in ``ldw_dispatch``, and are executed by
``ldw_update``, which hands crossing orders to ``ldw_walk``. The book lives in
``ldw_oid`` (order IDs), ``ldw_level`` (price levels) and ``ldw_bucket`` (the
orders themselves). ``ldw_report`` merges every producer's records and deltas
onto the two egress streams, ``ldw_purge`` removes mass-cancelled orders in
the background, and ``ldw_cfg`` holds the registers and tables. What the ports
show is specified in the interface specification. This page explains how the
inside works.

Block diagram
-------------

::

                 +-------------+    +--------------+    +-------------+
    msg AXIS --->| ldw_ingress |--->| ldw_dispatch |--->| ldw_update  |---------------+
                 +-------------+    +--------------+    | 8 contexts, |<--+           |
                                                        | one engine  |   |           |
                                      ^      ^          +-------------+   |           v
                      hazard grants   |      |             |   |   |      |    +------------+
                 +------------+       |      |             v   v   v   +--+---+ | ldw_report |--> rpt AXIS
    AXI-Lite --->|  ldw_cfg   |-------+      |       ldw_oid ldw_level | walk | |            |--> dlt AXIS
    irq_error <--|            |  tables,     |             ^   ^   ^   | x2   | +------------+
                 +------------+  commits     |             |   |   |   | +stp |       ^
                                      +------+-----+       |   |   +---+------+       |
                                      | ldw_purge  |-------+---+-------> ldw_bucket    |
                                      +------------+--------------------------------->+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Storage
   * - ``ldw_ingress``
     - Assembles four beats, checks framing, fields and the sequence number
     - Message FIFO
   * - ``ldw_dispatch``
     - Snapshot point, queue, instrument hazards, eight tags, mass-cancel
       generation and filter opening, re-anchor tokens, purge grants
     - Payload RAM, slot headers in flops
   * - ``ldw_update``
     - A table of eight contexts, one per tag, and one shared step engine
       that runs add, cancel, modify, mass-cancel acknowledgment and
       re-anchor against the servers
     - Flops
   * - ``ldw_walk``, ``ldw_stp``
     - Two sweep contexts with the bucket pipeline, STP classification and
       the two-stage fill
     - Flops
   * - ``ldw_oid``
     - Two-way cuckoo table with four entries per row, stash, kick engine,
       delete queue and per-instrument pending counts
     - Eight entry RAMs, delete queue RAM
   * - ``ldw_level``
     - Two hash banks, level pool and free list, bitmaps, summaries, best
       price cache, anchors, next-best search
     - One RAM per structure
   * - ``ldw_bucket``
     - Link, attribute and status RAMs, free list, port arbitration
     - Nine RAMs
   * - ``ldw_purge``
     - Mass-cancel filters, circular scan of the level pool, removal of
       covered orders, compaction when buckets run low
     - Flops
   * - ``ldw_report``
     - Per-cycle arbitration of producers into the report and delta FIFOs
     - Two FIFOs of two entries in flops
   * - ``ldw_cfg``
     - AXI4-Lite, shadow and active tables, epoch, re-anchor command and
       its order against messages and commits, fault halts, error log,
       counters, interrupt
     - Flops

Shared definitions are in ``ldw_pkg``: sizes, field widths, the message,
record and delta layouts, the storage words and every server operation. Units
talk through SystemVerilog interfaces (``ldw_*_if``) with modports. Every RAM
is an ``ldw_ram_1p``, usually inside ``ldw_ram_secded``, and every FIFO that
moves a word in and a word out per cycle is an ``ldw_fifo`` built from flops
or from two single-port banks.

Message path
------------

Every message with a usable instrument goes through dispatch, rejected or
not, so its record keeps its place in the instrument's order. Framing and
unknown-instrument rejects have no place, so dispatch turns them straight into
records.

At the queue entry, in sequence order, the message takes its snapshot: the
active epoch, its instrument's effective state and scope, its participant's
valid bit and default policy, and the mass-cancel generation. A mass cancel
increments the generation and opens its filter in the same cycle, and a
commit is applied between two messages by a one-cycle copy of the shadow
tables. A re-anchor command enters the queue here as a token on its
instrument, so it can never overtake a message that was accepted before the
halt. It then waits until every mass-cancel filter opened before it has
closed, because orders that a filter covers must not count against the new
band, and the later messages of its instrument wait behind it.

The command reaches dispatch from ``ldw_cfg``, not through the ingress, so
cfg has to hold it until the messages that arrived before the ``GO`` write
have left the ingress. The ingress gives cfg ``held_count``, a register with
the complete messages it holds (last beat taken, not yet passed to dispatch).
cfg loads it at the ``GO`` write and counts it down on the ingress-to-dispatch
handshake (``msg_path.valid`` and ``msg_path.ready``, which cfg watches
through the ``monitor`` modport). ``reanchor.cmd_valid`` is a register in
cfg, set in the cycle after the count reaches zero. Messages leave the
ingress in arrival order, so every message still in the ingress at that
point arrived after the write. For example, with three messages held behind a
backed-up dispatch at the write, the command is offered in the cycle after
dispatch takes the third, and a later message offered in that cycle enters
behind it. Messages taken after the write are never counted, so a stream
that never pauses cannot hold the command back.

We count on the handshake itself, not on ``held_left`` (the ingress register
set in the cycle after a departure), because the command leaves cfg from a
register. Counting on ``held_left`` and then registering would offer the
command a cycle late, and a message that arrived after ``GO`` could be taken
in that cycle and get ahead of it. ``held_left`` is still wired to cfg, and
the checker compares it with the handshake. The two handshake signals come
from registers in the ingress and dispatch, so cfg's input logic is the only
logic on that path, and ``reanchor.cmd_valid`` reaches the dispatch input
muxes straight from a flop. The command comes one cycle later than before
only when the storage clear ends, when no message can be in flight.

A commit written after ``GO`` must land after the re-anchor's snapshot, so
that the re-anchor is checked against the tables from before the commit.
cfg parks such a commit in its own flop (``commit_behind``) instead of in
the request that dispatch sees. Dispatch taking the command is not enough to
release it, because the command can wait in the input register or its skid
(queue full, a reject record waiting, a mass cancel waiting for its filter)
and takes its snapshot only when it enters the queue. Dispatch keeps
``reanchor.cmd_ready`` low from the cycle after the take until the re-anchor
slot has issued, so cfg releases the parked commit once ``cmd_ready`` is high
again after the take, or at the result. The commit then lands at the next
message boundary. In the other direction, a commit written before ``GO`` that
is still pending (only during the clear) holds the command back until it has
been applied. ``CTRL.COMMIT`` and ``STATUS.COMMIT_PENDING`` read 1 for either
kind of pending commit. The cfg checker asserts that no commit is applied
between the take and the release, that the command is never offered with an
earlier commit pending, and that ``cmd_ready`` is low in the cycle after a
take. The rest of that dispatch guarantee is not asserted.

Dispatch issues the oldest queued entry whose instrument is free when a tag is
free. The tag holds the instrument until update has handed every record,
delta and storage operation of the message to its consumer. Order-ID deletes
count as handed over once queued, and ``ldw_oid`` holds back the next
lookup or insert on that instrument until its queued deletes are done.

An update context runs one message. An add does an insert-if-absent in the
order-ID table, reads the best opposite price and looks up its own level in
parallel, and then either rests the order or hands it to a walk context. A
price-changing modify does every check that could reject it before it takes
the order off its level, so a rejected modify leaves the book as it was.

Dispatch
--------

Dispatch holds up to 16 queued messages in slots. When a message enters, its
payload (the parsed message with its snapshot, less the three fields named
below, 294 bits) is written once into a single-port RAM at a free slot, and it
never moves after that. The RAM word
holds the payload as one SECDED codeword (304 bits, in bits 303:0) and a
second codeword (145 bits, in bits 448:304) with a copy of the order ID,
sequence number and snapshot epoch, so a message whose payload codeword does
not decode can still be ended with its ``FAULT`` record. Three fields stay out
of the RAM, so a damaged word can never turn a re-anchor into a message or the
other way round. The message type is kept in flops per slot, the re-anchor
flag comes from the queue, which holds the slot index of the one queued
re-anchor, and the token takes the snapshot generation from the generation
header below. A re-anchor carries its side and anchor in the side and price
fields of the payload. The issue choice looks only at small slot headers in
flops:

.. list-table::
   :header-rows: 1

   * - Header
     - Bits
     - Use
   * - Queued
     - 1 per slot
     - The slot holds a message that has not been issued
   * - Instrument
     - 8 per slot
     - Compared with the instruments of the busy tags, the purge grant and a
       pending purge request
   * - Generation
     - 32 per slot
     - Snapshot generation, for the token, the tag it is issued to and the
       watermark
   * - Entry order
     - 120 in all
     - One bit per pair of slots (i, j) with i below j, set when slot i
       entered first

A slot is eligible when it is queued and its instrument is free. The eligible
slot that no other eligible slot entered before is issued when a tag is free
and the token register is empty or its token is being taken. The choice
covers every queued slot, not only the eight oldest. Two messages on one
instrument are always eligible together or not at all, so the older one always
goes first. For
example, with the purge holding instrument 0 and ten of its messages queued,
a later message on instrument 1 is issued at once and the ten follow in order
once the purge releases instrument 0.

When a message enters slot k, the order bits that pair k with every other
slot are written so that k is the youngest. Bits that involve a free slot are
stale and are masked wherever they are read. The same order bits find the
oldest queued slot, whose generation is the queue's part of the generation
watermark.

The RAM has one port, so a message write takes the port and an issue waits
for the next cycle. Ingress delivers at most one message in four cycles, so
this costs at most one issue cycle in four. The read at issue puts the payload
on the token port in the next cycle straight from the RAM word, without
correction, when both codewords are free of errors. The decoders only decide
``token.valid`` in that cycle. A word with any error, corrected or not, holds
the token back one cycle, and the decoded payload goes on from the copy
register instead, together with the ECC event to cfg. When either codeword
does not decode, that token carries ``payload_fault`` and update's first phase
ends the message. This keeps the decoders and the key-copy mux off the token
port, which has only the partition's output budget. If update does not take
the token, the copy register holds it until it does, and no other issue
happens while the token is held or waiting for its decode. A message written
in cycle n is issued in cycle n + 1 at the earliest and shown to update in
cycle n + 2, as with a shifting queue, or in cycle n + 3 after an error.

A re-anchor waits in its slot while a filter of its own generation or older
is open. The later slots of its instrument wait behind it, and slots queued
ahead of it may pass. We mark a slot as behind the re-anchor when it is
written, with one instrument compare at the write, and the re-anchor's own
write clears the mark of every other slot. Every filter's generation is compared with the
re-anchor's on its own, and the four results are registered before they are
combined into the wait flag, so this path has one 32-bit compare per stage.
Until a re-anchor is queued the compare uses the current generation, which is
the one a re-anchor written in that cycle takes, and the checker asserts that
the two are equal. The flag is set at the write and then follows the filters
two cycles back. A re-anchor is therefore issued no earlier than the second
cycle after its write and no earlier than the second cycle after the last of
its filters reads closed. For example, a re-anchor taken from cfg in cycle 10
(written in cycle 11) behind a filter that reads closed from cycle 20 is
issued in cycle 22 and shown to update in cycle 23, when nothing else holds
it. A filter that opens after the write has a newer generation and never
holds it.

A message or re-anchor command first lands in the input register, where it
takes its snapshot. The input register is backed by two one-entry skids, one
for a message and one for a re-anchor, and ``msg_in.ready`` and
``reanchor.cmd_ready`` are asserted while both skids are empty. Neither ready
depends on a valid or on a ready from report or the purge in the same cycle.
When the input register cannot move on (the queue is full, a reject record
waits for report or a mass cancel waits for its filter), what is taken in that
cycle goes to the skids and the readies fall in the next cycle. A re-anchor
and a message taken together enter in that order, which is right because cfg
offers the command only once the messages ahead of it have left the ingress, and the skids empty into
the input register ahead of any new arrival, so an empty skid adds no cycle.
With update stalled, dispatch takes 19 messages: 16 in slots, one token
waiting for update, one in the input register and one in the message skid.

The table indices (``tables.inst_index`` and ``tables.part_index``) come from
their own copy of the instrument and participant, loaded only when a token
enters the input register. The lookup gives them 150 ps after the clock edge,
which a register with the fanout of the input register would miss. The
snapshot epoch comes from a counter of the commits that dispatch applies,
which starts at zero with the active epoch and steps with it, so the filter
that a mass cancel opens does not pass ``tables.epoch`` through. The checker
asserts that the two are equal.

Report
------

``ldw_report`` merges the four record producers into the report stream and
the three delta producers into the delta stream. In each stream one producer
has the turn in a cycle. Its ready is the turn register and the FIFO's
registered room, so no producer ready depends on a valid in the same cycle,
and its beat goes into a two-entry flop FIFO followed by an egress register.
Two entries are the least that lets a push and a pop pass in one cycle. A
deeper FIFO would not raise the rate, which is one beat per cycle on each
stream. Under backpressure the producers hold their beats.

The next turn is picked by an ``ldw_rr_arbiter`` among the producers that are
still waiting at the end of the cycle. When none waits, the turn stays with a
producer that has just been taken, so a producer that sends beat after beat
keeps the full rate, and otherwise it goes back to update, the producer of
the add path. For example, a walk context sending one beat per cycle keeps
the turn until update raises its valid, then the two alternate. A producer
that raises its valid while another holds the turn waits one cycle more than
update would.

The MASS_CANCEL records of each beat taken (up to two) are shown to the purge
on ``mc_seen_valid`` and ``mc_seen_generation`` from a register, in the cycle
after the beat was taken.

Every beat that leaves the report port is shown to the counters in cfg on
``rpt_snoop_valid`` and ``rpt_snoop_beat``, also from a register and one cycle
after the transfer. The snoop cannot follow the transfer in the same cycle,
because ``m_axis_rpt_tready`` arrives as a plain input and the snoop must
leave as a plain output. Cfg registers the count, types and codes of the beat
once more before it decodes them, so a record reaches its counter four cycles
after it was sent (snoop register, cfg register, step register, counter).

The FIFOs store only the bits the interface can make non-zero. The egress
restores the rest as zero, and the report checker asserts that every producer
leaves them zero.

.. list-table::
   :header-rows: 1

   * - FIFO
     - Stored bits per entry
     - Left out
   * - Report
     - 495
     - Bits 7:4 of ``rec_type`` and 7:3 of ``flags`` in both records, and the
       record count, which is kept as one bit
   * - Delta
     - 113
     - The reserved byte and bits 7:1 of ``side``

``MASS_CANCEL`` records are reported to the purge at the FIFO push, which is
when their order on the stream is fixed.

Executor
--------

``ldw_update`` runs each message as a series of phases. A phase issues at
most one order-ID operation, two level operations, one bucket operation, one
record beat, two deltas, a walk command or a re-anchor result. Once every
request of the phase has been taken and every response has come back, the
context is settled and ready for its next step. One step engine
(``ldw_update_engine``) serves all eight contexts and steps one settled
context per cycle, writing its next state and next phase back. The engine is
the only copy of the step logic, so a context holds only state.

The engine works from its own copy of the context it steps, so the step logic
starts from a flop. We pick that context one cycle ahead: a round-robin
arbiter chooses among the contexts that will be settled in the next cycle,
which are the ones already settled and the ones whose last response or queue
handshake happens now. The copy goes through one 8:1 mux, and the responses
of that cycle are written over its kept fields on the way, so it equals what
the context will hold when it is stepped. The context being stepped now is
left out of the pick because its next phase is not known yet. A phase that
asks for nothing (a held-level check whose level the sweep changed) therefore
waits one cycle longer than it would have to.

The engine also reads a copy of the mass-cancel filters that is one cycle
old. A filter opens in the cycle its generation is taken, at least two cycles
before the first step of any message it applies to. It closes only after the
purge has taken every order it covers, so the old copy can at most send a
message through a covered-order check that finds nothing.

Covered orders never count in the crossing test. With a filter open that can
cover an order of the instrument, a crossing limit, IOC or market add or a
crossing requeue first runs the covered-order check, which reads the best
opposite level and then its buckets up to the oldest order. When that order
is live, the order crosses it and is acknowledged and sweeps as usual. When it
is covered, we send a dry walk of one lot in which no order is its own, which
is fillable exactly when a live order within the limit is reached. If it is,
the order is acknowledged and the sweep removes the covered orders it meets,
so their ``MASS_CANCEL`` records follow the acknowledgment. Otherwise a second
walk removes the covered orders in reach, and the order is probed again as
one that does not cross. It then rests or is rejected for capacity whatever
the background removal has reached. The check costs a level read and a
bucket read where the dry walk costs a walk, and only an order whose best
level starts with a covered order pays for both. A halted or post-only order
runs the same check with any filter open, but removes a covered oldest order
itself and checks again, because the ``MASS_CANCEL`` records of such an order
come ahead of its acknowledgment or reject. A FOK order's own dry run passes
over covered orders.

A token is loaded in the cycle it arrives, except right after a load that
left a record in ``ldw_update_start``, when the port's ready is low for that
one cycle. The token port's ready does not look at the tag, because dispatch
names only idle contexts, so the port has no path from the token to its ready.
``ldw_update_first`` builds the first phase from the token and uses the
engine's write path, and a settled
context that loses that cycle to the load keeps its place and steps in the
next one. A load and a step never name the same context, because a load needs
an idle tag. A record of the first phase (a reject or a mass-cancel ack)
comes from the same decode and is held in ``ldw_update_start`` for one cycle
before it goes to the record queue, so the load step is a partition without a
combinational path. The engine and the next load wait for that cycle, so the queue has room
for the record.

.. list-table:: Kept per context
   :header-rows: 1

   * - Group
     - Contents
     - Bits
   * - Control
     - State, fault seen and sent, the phase tracker's pending and wait flags,
       message flags
     - 37
   * - Token
     - The token as loaded, written only by the load
     - 380
   * - Message
     - Side, remaining quantity, order-ID entry, best opposite price and
       level, own level, held delta, and the target order's handle,
       attributes, quantity, level and level record
     - 620
   * - Responses
     - Order-ID status and handle, two level responses, one slot of a bucket
       response with its link fields, the walk's remainder
     - 750
   * - Pending requests
     - One order-ID, two level and one bucket operation, without the tag
     - 780

Some fields are not kept at all because a response still holds them. The own
level record is read from the probe or lookup response that found the level,
since no level operation runs between that step and the placement, and the
level record of a covered-order check is read from the check's level read in
the same way. The attributes of the order being placed come from the token,
or for a requeued modify from the target order.

Each server port has its own ``ldw_rr_arbiter`` over the contexts' pending
flags, and the tag is added to the request after the arbiter. A bucket
operation of the executor carries one slot: its attributes, its status and,
for a slot write, a status write enable. After the arbiter it goes through a
one-entry register slice, so the bucket server's access mux and pending table
start from a flop. Behind the slice the one slot is copied into every slot of
the server's request word, which costs no logic. The server reads only the
named slot for an insert and a slot write, and slot 0 for an allocation, and
only the named status word is enabled for writing. Every bucket operation
waits for its response, so a tag is never released while its request is in
the slice. The bucket port and its queue of pending chain frees are in
``ldw_update_bucket_port``, and the two walk ports in ``ldw_update_walk_port``.

Records and deltas do not wait in the contexts. A step writes its record beat
into a two-entry record queue and its one or two deltas into one entry of a
two-entry delta queue, and the context's phase settles when its entry has left
the queue. A step or a load proceeds only while both queues have room. A walk
command is built when a walk port is bound to a context and is held in that
port's register until the walk takes it.

A message sends one delta per level. When a message removes an order whose
level it may change again, it holds that level's delta and sends it at the
end. The cases are a crossing requeue at its own price, several covered orders
removed from one level, and an add that reuses the order ID of a covered
order. The held delta is replaced when the same level changes again in the
message, and dropped when the order rests at that level, because the rest
delta carries both changes. An add that reused a covered order's ID and then
walked cannot know whether the walk reached the held level, so at the end it
looks the level up. Unchanged totals mean the walk did not touch the level,
and the held delta is sent. Otherwise the walk has sent that level's delta
already. For example, a buy of 2 at 100 that reuses the ID of a covered ask at
100 with a live ask of 5 behind it removes the covered ask (level 100, one
order, 5 lots, held), trades 2 against the live ask, finds 3 lots at 100 and
drops the held delta, so the only delta for the level is the walk's.
When the check of a halted or post-only add that reused a covered order's ID
moves to another level, that order's delta at the add's price is parked in a
flag and rebuilt from the target fields at the end, unless the add rests
there.

An uncorrectable response marks its context. Once the phase has settled, the
next step ends the message with a ``FAULT`` record and gives back an order-ID
entry that an add still owns. That includes an entry inserted by the faulted
probe itself. The insert can be answered ``OID_OK`` while the best read or the
own-level lookup of the same phase fails. The fault step then takes the place
of the probe step that would have marked the entry as owned, so it also
deletes the entry whenever the probe's insert was answered ``OID_OK``. A later
add of that ID must not be refused as a duplicate. A level that the message
created is deleted in the fault step when its first bucket allocation comes
back uncorrectable, as it is when no bucket is left, because nothing else
removes a level with no order. For example, a buy of 5 at 100 that creates
the bid level at 100 and gets a faulted allocation ends with ``FAULT`` and
deletes that level, so a later sell at 100 rests instead of walking an empty
level whose head bucket belongs to another level. A held delta still goes out
at the end. The lookup of a held level runs after the message's last record,
so a fault there is handled like background work. No record is sent and the
held delta goes out. Reset clears the state, every pending and wait flag, the
arbiters, the walk bindings, the slice and the queues. A load writes every
message field, so nothing from the previous message on the tag is read.

A removal that empties a level sends the level delete and clears the order's
slot, and the context keeps the chain (head, tail and bucket count) until the
delete is answered. On ``LVL_OK`` the chain goes to a four-entry free queue in
the glue, which sends its frees ahead of the contexts' bucket requests. The
queue takes a context's free only once that context's own bucket request has
left it, because a write of the same phase that still waits for a busy store
would otherwise reach a bucket that the free has already returned. Any
other answer drops the chain, so the level keeps it, and the message ends with
``FAULT``. The context waits only to push into the queue, and the tag can be
released while the free is still queued, because no level names that chain and
it is not yet on the free list. Bucket answers are routed by tag, so a queued
free is sent only when no request of its tag is outstanding, and a context
request on that tag waits until the free's answer has come back and been
dropped. A level with no bucket, which a faulted first allocation can leave,
has no chain, so a later add there allocates a new head rather than linking
behind bucket 0.

Storage servers
---------------

The three servers take operations, not RAM accesses. Each does its own
read-decide-write steps and keeps the rows between a read and its write in a
pending table, which stalls a later request to the same row. This matters
because order-ID rows and hash sets are shared by all instruments, so the
instrument hazard does not protect them.

The order-ID table has two ways of rows with four entries, each entry position
in its own RAM, so a lookup reads one row per way and compares eight keys. The
stash and the kick victim are in flops and are searched with every lookup. A
kick chain starts only when a stash entry is free for its last victim, so it
never has to be undone.

Any operation that reads a row, a client's or background work, rewrites the
entries that do not decode as invalid in its own write cycle, so a damaged
entry is met only once. The pipeline and the delete queue each keep the
damaged words of four reads, and one event per word goes to the error log.
Issue stops while the reads in flight could fill that buffer, and the delete
queue stops popping rows when fewer than two places are free.

Inside ``ldw_oid`` an operation goes down four stages. ``ldw_oid_issue``
picks it and carries it through the stage registers, ``ldw_oid_compare``
matches its key against the eight entries, the stash and the victim,
``ldw_oid_decide`` picks the answer and the writes, and ``ldw_oid_status``
keeps the loss flags and turns the damaged words into ECC events.

The recovery cleanup removes every order-ID entry of a set of instruments
through ``ldw_oid_sweep``, the server side of the ``oid_sweep`` handshake.
When ``active`` rises, entries of the masked instruments start to count as
empty, so an insert of another instrument may take their place and a kick
step or stash move that carries one drops it. Only the mask bits of served
instruments are looked up, and the checker requires the bits above
``INSTR_COUNT`` to be clear, which the cleanup always gives. A masked entry picked for
eviction is overwritten and never reaches the victim register. The compare
stage looks up the mask for the read entries, the key and the entry to evict,
and the decide stage applies the masking flag of its own cycle, so an
operation compared just before the sweep rose follows the rule as well.

The sweep then waits until no delete of a masked instrument is queued,
waiting at a delete port or in flight, and holds issue for the few cycles the
pipeline needs to empty. In the cycle the pipeline is empty it clears the
masked stash entries, and from then on one operation per row index reads the
row of both ways and writes back the masked entries as invalid. A row takes an
issue slot whenever nothing else is ready, and goes ahead of everything once
it has waited three cycles, so other instruments keep at least three slots in
four. ``done`` rises after the last row has been written and no masked key
is left in the victim register.

Removals by the sweep raise no event and no loss flag. A word that does not
decode is handled as in any other background read (one event with no
instrument, the word written back invalid, the background loss flag). With no
other work the sweep takes one cycle per row, plus one for each row it writes,
so 123 cycles at the 64-row unit test size with about a third of the entries
masked. Under inserts on both ports every cycle the 64 rows took 315 cycles,
about five per row. Scaled by rows, the full 16,384 rows take about 16,400 to
33,000 cycles when idle and about 80,000 under full load, not counting the
wait for queued masked deletes.

The level server keeps a bitmap word of 64 prices per (instrument, side, word)
and a 32-bit summary of non-empty words. Bit positions are price modulo 2,048,
so a re-anchor moves no bits and searches run on a circular window from the
anchor. The anchor's own word holds both the nearest and the farthest prices
of the window when the anchor is not a multiple of 64, so we search it in two
parts: its near part first and its wrapped part last. The hash table has two
banks of 8-way sets with independent hashes, and a create goes to the emptier
of the two candidate sets. With one bank a full pool would overflow a set
about four times in five.

Inside ``ldw_level`` every operation goes down one fixed pipeline.
``ldw_level_issue`` picks one port head per cycle, ``ldw_level_ports`` drives
the hash, side and bitmap RAMs in the stages each operation owns,
``ldw_level_decide`` takes the stage 3 decisions and registers the stage 4
writes, ``ldw_level_result`` carries the search result from stage 4 to stage 9,
``ldw_level_events`` turns the ECC flags of every read into events, and
``ldw_level_respond`` queues the answers per port. No operation uses both the
price and the level of its request, so the input queues keep the two in one
field, and an operation that neither names nor finds a level (a range query,
for example) answers with level 0. The hash port serves either the key read of
stage 1 or the search lookup of stage 6 in any cycle, so the rows of stage 3
and stage 8 never meet and one tag compare serves both.

The issue stage picks round robin among the heads that may go, and a head
may wait while other ports keep taking the RAM slots, hash sets or side it
needs. For example, two walk nexts every five cycles with a purge read in the
fifth leave no cycle in which an update create can issue. So each port's head
has an age, the number of cycles it has waited. Once a head has waited 8
cycles and has an answer credit, its port takes the age hold, and nothing
else issues until that head has. A head that waits only on a delete ahead of
it on its side waits at most 8 cycles, so ordinary hazards seldom raise the
hold. Only one port holds it at a time, taken in round-robin order, and the
held head always gets through: the clients take every answer (their
``rsp_ready`` is tied high), and every other reason for it to wait (an older
operation's rows or slots, the pool refill, ECC hold) clears within a few
cycles once nothing new issues.

With the hold, a request is answered within 56 cycles of being taken, 59 for
a next or delete, counting every cycle except those of ECC hold and those in
which the client refuses an answer. ECC hold is left out because its length
depends on how many errors the RAMs return.

A delete is carried out whenever the words it reads decode, even when its hash
set no longer holds the level. When the key names another level, which happens
after a lost set when an add created the price again, only the pool record is
freed and the other level keeps the bitmap bit and takes over the best price. A
delete that meets a damaged word answers a fault and writes back what it can
without the damaged word: the hash set empty, the side row empty with no best
price, the start bitmap word zero. It also writes the level's record from the
request with no orders, so the level stays for the recovery pass, and all these
writes use stage slots that a delete already reserves.

An answer fills at most one of record, price and low/high, so the queue keeps
them in one shared field with a two-bit kind and rebuilds the full response
on the way out. The anchor is kept only for the update port, because walk and
purge never read it. Walk and purge never read the level of a record answer
either, so their queues keep the level in the unused top of the shared field
and a record answer on those ports carries level 0. The issue stage counts the
operations in flight against each queue's free entries, and an entry that
leaves in the same cycle counts as free. A port's ``req_ready`` comes from the
registered state of its input queue, so it does not depend on ``rsp_ready``
or on any valid in the same cycle.

.. list-table::
   :header-rows: 1

   * - Answer queue
     - Entries
     - Reason
   * - Update
     - 7
     - A short operation holds its entry for six cycles, so seven keep one
       operation a cycle going
   * - Walk
     - 4
     - A walk context asks for a level only when it enters one, while the
       bucket reads of the sweep run on their own port
   * - Purge
     - 3
     - The purge removes orders at no more than one bucket access in four
       cycles, so its record reads need not run at one per cycle. Three reads
       in flight let the scan pass three levels every seven cycles, which
       only slows a scan over levels with nothing to remove

A level record is one pool row of two SECDED words. The identity word holds
the valid bit, a lost bit, the instrument, side and price, and copies of the
order and bucket counts. The body word holds a copy of the valid and lost bits,
the chain (head, tail, the free slots of the tail), the counts and the total.
A read whose identity does not decode answers a fault with no identity, logs
RAM 13 and writes nothing, because the reader cannot tell whose record it is.
A read whose body does not decode answers a fault with the identity and the
counts from the identity word, and logs RAM 4. Only ``LVL_HOLD`` from a
recovery writes the lost mark, after reading the row again, and then reports
the record, its orders and its buckets to cfg once.

Both words also carry a held bit, for a level whose chain the purge has cut
outside a recovery. It sits on top of each word so that the other fields keep
their bit positions. The purge sets it with ``hold`` on a write or a delete,
and the issue stage drops that bit from any other port. A held write stores
the record as given. A held delete takes the key out of the hash set, bitmap
and side row as any delete does, but writes the record back held and not
valid, with its identity and no counts, instead of pushing it onto the free
stack. A held row is never free. A read of a held row that is still valid
answers the update and walk ports with a fault, because a cut-off order can
reach it through its old order-ID entry, and answers the purge with the record
and ``held``. A held row that is not valid answers everybody with its identity,
valid 0 and ``held``, so a cancel that reaches it is rejected as unknown.
``held`` is only answered under an identity that decodes, so a held row with a
lost identity is marked lost like any other. ``LVL_RELEASE`` writes a row free
and pushes it at stage 4, like a delete's push, and reads no hash set, side
row or bitmap word. Note that ``LVL_HOLD`` is the lost mark above and sets no
held bit.

Any operation that reads a hash set that does not decode writes it back
empty. A lookup has no write slot, so its damaged set goes into a small queue,
and no new operation issues until the set has been written. The level sweep of
a recovery sends its own operations through the purge's port: it removes the
entries of the masked instruments from every set of both banks and then
writes each masked instrument's side rows empty, keeping an anchor that
decoded. It leaves the bitmap words, because a bitmap word counts only while
its summary bit is set. At full size it took 11,262 cycles in the level unit
test, limited by the three answer slots of the purge port.

The ECC event port has no ready, so issue stops while any event queue holds
two or more events. The operations already issued then push at most one event
a cycle into a queue until they pass the last stage that reads its RAM, and
the round robin over the seven queues pops a waiting queue within seven
cycles. Each queue has room for one event plus the events that those
operations can still push, as given below. The free list is not held by issue
and drops a stack entry that it cannot decode, so its queue keeps ten entries.

.. list-table::
   :header-rows: 1

   * - Event queue
     - Last read
     - Entries
   * - Hash bank (each)
     - Stage 8
     - 10
   * - Side row
     - Stage 3
     - 6
   * - Bitmap word
     - Stage 5
     - 7
   * - Level record identity word
     - Stage 6
     - 8
   * - Level record body word
     - Stage 6
     - 8
   * - Free list
     - Refill
     - 10

Each RAM of the level server already has its own address mux, and at full
size the widest (the level records) spreads over about 40 macros, so no
address net there needs a copy.

The bucket store has one port shared by nine RAMs: the link word, four slot
attribute words and four slot status words of one bucket. Walk write-backs
come first, then walk reads (round robin), then update, then purge, which gets
at most one access in four cycles. A request from update or purge that has
waited 16 cycles wins one access over walk reads, because a steady stream of
long sweeps would otherwise hold a purge, and with it an instrument, for as
long as the sweeps last.

``ldw_bucket_walk_request`` and ``ldw_bucket_client_request`` decode each
port's request into a store access together with the checks it must pass, and
``ldw_bucket_respond`` forms the update and purge answers and queues them. A
client is granted only while its queue has room for every answer already
queued or in the read stage. An answer that leaves in the same cycle is not
counted, so the request ready never depends on the client's ``rsp_ready``.
The update queue has three entries, which lets an update client that always
takes its answers be granted every cycle. The purge queue has one, because
the purge is granted at most once in four cycles and takes every answer at
once, which empties the queue before its next grant.

The shared access reaches about 200 macro address pins at full size. To keep
that off one net, each of the nine RAMs gets its own copy of the address,
held at zero while that RAM is idle. A plain copy would be merged again by
synthesis, while the gate makes every copy a different function. The
pending-row table takes its bucket from the granted client's request instead
of the shared access, so an update request does not pass through the walk and
write-back selection on its way there.

Every ready of the store is worked out from the requests of the same cycle:
its own request (the pending-row check, ECC room and the splice checks) and
those of the ports ranked above it. We cannot take the readies from registers
with a skid per port, because a walk read must be answered exactly one cycle
after it is taken. So a request passes through the decode, the address mux,
the pending-row compare and the priority chain to every ready, which takes
about 800 ps at the slow corner before placement. That is far more than the
225 ps a pass-through gets elsewhere, so the SDC gives the bucket ports
shares of their own. The clients keep their side short: update sends its
request from a register slice, the purge from its output register and the
walk context from state registers through a mux, and all three use the ready
in a few gates. For example, the update ready reaches the context entries in
about 330 ps. New logic on either side of these ports must fit the shares.

The ECC flags of one access can name several of the nine words, so
``ldw_bucket_ecc`` queues them per access and picks one word per cycle. The
pick sits about 720 ps behind the queue head, which is too late for the fault
event class, so the event (``ecc.valid`` and ``ecc.ecc``) leaves from a
register one cycle after its pick. The register also keeps reset off the
port. The port has no ready and the register takes every pick, so the queue
still pops as before and its room needs no extra entry.

Walk
----

A walk context reads one bucket every two cycles. The link word of a bucket
comes back one cycle after the read is granted, is decoded and becomes the
next read address, which is the only path from a RAM output into a RAM
address. Behind the read the four slots are put in time order, ``ldw_stp``
classifies them, stage A of the fill takes prefix sums of the quantity each
slot would consume and finds the first slot that stops the sweep, and stage B
applies them to the remaining quantity. A changed bucket is written back once,
in the other context's read slot. When a context enters a level it asks for
the next level, so level changes overlap the sweep. A FOK order runs the same
pipeline with write-back and records suppressed before it executes.

Each context has its own bucket port. The level, order-ID delete, record and
delta ports are shared by the two contexts in ``ldw_walk_shares``, which
holds one ``ldw_walk_share`` per port. A share gives each context a skid of
two entries, so the context's ready is the skid's registered room and a
context alone still sends one beat per cycle. A round-robin arbiter with the
winner's payload mux works from the skid heads, and a grant that was shown
and not taken is held. The skids add one cycle to every level request,
record, delete and delta. No gate is left between the contexts, the shares
and the servers, so the shares are laid out as a partition of their own
(``walk_share``). Both contexts see every level answer, and each takes the
answers that carry its tag. The server's answer ready is tied high, because
both contexts take every answer. A context answers its command only once the
shares hold none of its entries, so that no record, delete or delta of its
sweep is still on the way when update sends the next one for the
instrument.

The skids cost about 4,900 flops (two entries of the widened beat per
context and port, 1,219 bits in all), and ``walk_share`` synthesizes to
27,951 cells as a partition, in which no constant field can be pruned. The
extra cycle on each level request slows sweeps over many small levels, which
are paced by the next-level requests, by about one cycle in 13.

Each bucket passes three registers on its way through a context:

.. list-table::
   :header-rows: 1

   * - Register
     - Holds
   * - Token
     - The read answer: bucket word, bucket number, one fault bit and the
       first, last and tail marks
   * - Stage A
     - The slots in time order with their action, quantity, order ID and
       covering filter generation, the prefix sums and the stop marks
   * - Back end
     - The stage B result, held while the back end sends it

Classification and stage A share a cycle, and stage B has no register of its
own. Its result goes straight into the back end's register, which takes it
when the previous bucket is sent. The token register has one entry, so a read
is sent only when the register is empty or stage A is free, in which case the
token moves on in the same cycle as the read. Both conditions are registers,
so the fill's ready never reaches the bucket request.

The bucket request valid is worked out from registers only: the front end's
read address flag and token room, and the count of the bucket operation FIFO.
It has no gate from ``rst_n``, because reset arrives at 1,000 ps and the
request is due by 700 ps. In the first cycle of a reset the valid can still
be high from before. The store holds its ready low in reset, so nothing is
taken, and from the second cycle on the registers are clear and the valid is
low.

The slot actions come late in the classification cycle, behind the filter
compares. Stage A therefore adds the quantities of slots 0 and 1, and of
slots 2 and 3, before the consume bits are known and only picks among the
sums afterwards, so every prefix has at most one adder behind its pick.

The back end sends its records, deletes, deltas and level writes through
small FIFOs, one per port, which ``ldw_walk_ports`` holds together with the
held chain frees and the choice of each port's next request. An entry carries only what changes from bucket to
bucket: a record holds its outcome (trade, mass cancel or STP), the two end
flags, the resting order ID, one 32-bit value and the quantity, and the level
price is held once per beat. The command's fields (epoch, instrument,
aggressor order ID, side, policy and scope) are added as the entry leaves
the FIFO. This is safe because the context answers only once every FIFO is
empty, so the command register does not change under a waiting entry. For
example, a trade record leaves the FIFO as 132 bits and reaches the report
port as 256.

.. list-table::
   :header-rows: 1

   * - FIFO
     - Entries
     - Entry
   * - Level entries from the front end
     - 2
     - Level number, price, head, tail, free tail slots and the three counts
   * - Records
     - 2
     - Up to two records of one bucket and the level price
   * - Order-ID deletes
     - 2
     - Bucket number and, per slot in time order, a valid bit, the slot and
       the order ID
   * - Bucket writes and frees
     - 2
     - Link and status words with their enables, or a chain to free
   * - Level writes
     - 1
     - Write or delete, with the new record
   * - Deltas
     - 1
     - Price, total quantity and order count
   * - Held chain frees
     - 2
     - Head, tail and bucket count of an emptied level's chain, and whether
       its delete was answered ``LVL_OK``

Two record entries hold both beats of a bucket, so the back end can take the
next bucket while the shared record port, which serves the two contexts in
turn, takes them. The other FIFOs see at most one entry per bucket or per
level, except the bucket operations, which can come five in a row when the
sweep leaves a level (the held write-back and run free of the last bucket,
then the survivor's write-back, its run free and the chain free of the
consumed head buckets).

A fully consumed bucket at the head of a level is written back with its ended
slots cleared, in a bucket port cycle between two reads, even though the
whole chain is freed soon after. We need the clear for the case where the level's delete
fails. When the sweep empties a level, the back end sends ``LVL_DELETE`` and
hands the chain to the held frees instead of the bucket FIFO. The level
answers come back in order, and the expected-answer FIFO marks which of them
belong to deletes. On ``LVL_OK`` the chain free goes to the bucket FIFO ahead
of the back end's own operations. Any other answer drops it, so the chain
stays with the level, which still names it, and the walk's response carries
``fault``. That chain then holds no order the sweep removed, and the recovery
mass cancel deletes the level. The sweep itself does not stop on such an
answer, because the answer comes several cycles after the level was left.

At most two emptied levels wait for their answers. A third emptied level holds
the back end at its level step until the oldest answer is in. The context
answers update only when no free is held, so the message's tag is released
with each chain either on the free list or kept by its level. For example, a
sweep that empties one level and ends in the next waits for the delete's
answer, then moves the free to the bucket FIFO and sends it, which takes two
cycles more than before on an idle bucket port. The FOK dry run deletes
nothing and is unchanged, and a reset drops the held frees with the rest of
the context.

Mass-cancel purge
-----------------

The purge reads the level pool in a circle, a few records ahead of its
worker. The worker takes a level under its instrument's hazard when a joined
filter may cover its orders, or when buckets are below the low-water mark and
the level may hold a pair of neighbouring buckets that fit in one. It walks
the chain once, sends the records and order-ID deletes of covered orders,
unlinks empty buckets, moves the orders of a bucket into its predecessor when
they fit, and then writes or deletes the level record.

The worker is ``ldw_purge_level``. Every bucket of the chain takes four
steps: a read, a classify step that registers which slots are covered and by
which filter, a plan step that registers the bucket's action, and an apply
step that hands the records, order-ID deletes, bucket writes and handle moves
to their servers. The coverage and the plan are computed in
``ldw_purge_plan``, which holds no state. ``ldw_purge_filters`` keeps the four
filter slots and sends their ``MASS_DONE`` records, ``ldw_purge_scan`` reads
the pool ahead of the worker, and ``ldw_purge_holes`` keeps the
per-instrument bits described below. Inside the worker the apply step's
records, order-ID deletes and handle moves are sent by ``ldw_purge_apply``,
the bucket requests by ``ldw_purge_bucket_req``, and the level record, the
delta and the loss counts by ``ldw_purge_writeback``. The apply step takes
the epoch and generation of each covering filter as the plan is made, and a
beat's records past its count are zero, so a beat that waits for the report
port stays as it was offered even when a ``MASS_DONE`` frees a filter slot
and a new mass cancel opens in it.

The worker's bucket requests leave through a one-entry output register, and
``bkt.req_valid`` and ``bkt.req`` come straight from its flops. We added it
because the merge of a bucket into its predecessor (``word.attr`` of each
moved slot into its new slot) sat between the plan register and the port, and
in layout that path missed the 975 ps the SDC gives a bucket client. The
register takes a new request when it is empty or when the store takes its
current one in the same cycle, and it holds a request unchanged until the
store takes it. A request counts as sent when the register takes it
(``bkt_sent``, ``free_sent``), and ``bkt_outstanding`` counts it from there
until its answer. The read of the next bucket, the drain at the end of a
level and the release of the instrument all wait for that count to reach
zero, which means the register is empty and every answer is back.

With the extra cycle, a record, order-ID delete or handle move of a step, or
the level write at the end, can reach its server before the last bucket write
reaches the store. No rule needs the bucket write first. The instrument stays
held until every bucket write is answered, and none of its messages can see
the bucket in between. The chain free of a deleted level still enters the
register only after the delete is answered OK, and bucket requests keep their
order among themselves because the register holds one at a time.

The count rule for compaction (at most four orders per bucket beyond the
first) does not prove that a pair fits. Buckets of 3, 2 and 3 orders pass it,
but no neighbours merge, and taking that level on every turn would hold back
its instrument's messages for nothing. We therefore keep one bit per
instrument that says it may have new holes. A bucket write by update that
clears a slot, any write or chain free by a walk, and a slot clear by the
purge itself set the bit. It is dropped once the worker has seen every level
after it was set, which takes one or two turns of the scan, so a quiet book
is compacted at most twice and then left alone.

The worker counts the orders it keeps, and the level's order count and total
quantity are taken from that count at the end of the walk. A slot whose status
word does not decode, or whose attribute word does not decode under a valid
status, counts as empty whatever the filter and is written back empty. When its
attribute word decodes, an order-ID delete with the slot's handle is queued,
which the server ignores if no entry holds that handle. A bucket whose link word
does not decode becomes the tail. Its link is rewritten with no next bucket and
a slot order by slot index, because the true order is lost, and the buckets
behind it are reported to cfg as lost (``LOST_BUCKETS``). At the end of the pass
the worker reports the orders that left without a record (``LOST_ORDERS``): the
recorded count, less the orders removed with a record, less the orders kept.

Outside a recovery, a level whose chain the pass has cut, or that was already
held when the worker read it, is written or deleted with ``hold``. The cut-off
orders keep their order-ID entries, and their buckets still name the level's
record. The record must not be reused, and a cancel of an order behind the cut
must not change the totals of the orders in front of it. For example, a
participant mass cancel that cuts a three-bucket level after its second bucket
leaves the level in the book, held, with the orders of the first two buckets.
An instrument mass cancel that does the same empties the level, which then
leaves the book while its record stays held.

A level left with no order is deleted, and its chain is freed only once the
delete is answered OK. On any other answer the worker writes the record with the
head, tail and bucket count it left and no orders, because it may already have
freed empty head buckets, and then releases the instrument. A level with no
bucket is deleted without reading one.

A pass that loses orders only to damaged status words sends no record, but
its delta must still carry an epoch. A mass-cancel pass uses the epoch of the
oldest filter that brought the level in. A compaction pass has no mass cancel
behind it and takes the active epoch instead. The worker loads it from the
epoch register in cfg (``tables.epoch``) in the totals step, the cycle before
it offers the delta, and holds it while the delta port stalls. A commit that
lands while the worker holds the level is therefore seen in the delta. For example, a compaction pass that starts in epoch 7 and meets a
commit before its totals step sends its delta with epoch 8.

A filter retires when the worker is done with the level just before the
position at which it joined, but a message can still hold ``MASS_CANCEL``
records of its generation at that point. A sweep or covered-order check that
emptied and deleted a level before the scan got there leaves a free record,
which the scan passes without taking the instrument. The filter therefore
latches, as it retires, which update contexts are busy (``busy`` from
``ldw_update``, a register one cycle behind the context states), and drops
each one once it has been idle for a cycle. A context goes idle only after
the report has taken every record of its message, the records of its walk
included. A message loaded after the retire cannot meet a covered order,
because by then the worker has visited, under its instrument's hazard, every
level that still held one. Once no latched context is left, the filter waits
``SETTLE_CYCLES`` (4) more cycles, which covers the three cycles from a
record's push to its count, and then offers ``MASS_DONE`` with the count
frozen. For example, a buy that removes two covered asks of generation 82 and
deletes their level while its records wait behind report backpressure holds
back ``MASS_DONE`` of 82 until its tag is released, so the count includes
both records and ``MASS_DONE`` leaves after them. The latch takes every busy
context whatever the filter's scope, so ``MASS_DONE`` can also wait for a
long sweep on another instrument.

Recovery
~~~~~~~~

A recovery is a filter of scope 4, or of instrument scope on an instrument
that is fault-halted as the filter opens. The purge decides this itself and
sets the filter's ``recovery`` flag, because the fault-halt bit comes from a
table lookup in the same cycle and would otherwise pass straight through
dispatch from port to port. Each filter slot latches a mask of instruments at
open, from cfg's ``fault_halt_mask``: the whole vector for scope 4, the one
bit for instrument scope. ``fault_halt_mask`` is the next value of the fault-halt register, so a
clear written in the cycle of the open already leaves its instrument out, and
from the next cycle ``recovery_open`` makes cfg refuse every clear. Which
filters can cover a level is looked up in the masks as the scan answer
arrives, so the 256-to-1 lookup stays off the head decision.

In a recovery pass the worker handles the records that do not decode. A read
answered with a fault and an identity (the body did not decode) is taken under
its instrument's hazard, read again and deleted by its key. The chain is never
freed, and the counts that the level server took from the identity word go on
the lost bus once the delete is answered OK. A read answered with a fault and
no identity gets ``LVL_HOLD``, which marks the record lost in both words and
makes the level server report the loss itself, once. A delete that faults is
sent once more, because its first attempt wrote the damaged bitmap word or
side row back. A held level still in the book is purged and deleted like any
other, with ``hold`` clear, so its record goes back to the free stack. A held
record that has left the book gets ``LVL_RELEASE``, also when its body does
not decode, and needs no hazard because the instrument's messages wait. Doing
this in the pass, ahead of the order-ID sweep, is safe because the filter
joins only once no older message is queued or in flight, and every later
message of a masked instrument waits until the recovery has ended.

When a recovery's pass is done, ``ldw_purge_cleanup`` holds its filter and
runs the two sweeps with its mask, four-phase, one recovery at a time and
oldest first: ``oid_sweep`` removes the order-ID entries and ``level_sweep``
the hash entries and side summaries of the masked instruments. The level
server runs its sweep through the purge's own level port, so the cleanup
starts only when that port is idle and keeps the scan and worker stopped until
it ends. The filter then finishes, and ``MASS_DONE`` follows once the
messages that were in flight at its retire have ended, as for any filter.

Dispatch notes, when it writes a slot whose instrument is fault-halted in
its snapshot, which recovery filters are open at that moment (four bits per
slot), and drops each bit as its filter closes. The slot waits while any bit
is set. Every filter open at a write was opened by an older mass cancel,
because slots are written in sequence order, and a filter shows at the purge
port the cycle after its own mass cancel is written, so that mass cancel never
waits for it. A later slot of the same instrument notes the same filters,
because no fault halt can be cleared while a recovery is open, so the order
per instrument holds without a compare of generations. The checker still
asserts the rule by generation. A bit drops at the end of the first cycle
in which its filter reads closed, and the slot can be issued in the next
cycle. For example, a fault-halted add taken in cycle 10 behind a recovery
that reads closed from cycle 20 is issued in cycle 21 and shown to update in
cycle 22, one cycle ahead of a re-anchor in the same place.

Server latencies
----------------

These are the latencies on an idle server, from the cycle that accepts an
operation to its response.

.. list-table::
   :header-rows: 1

   * - Server and operation
     - Cycles
     - Rate
   * - ``ldw_oid``, every operation
     - 5
     - One lookup per cycle, one writing operation per two cycles
   * - ``ldw_level``, lookup, create, read, write, best, range, set anchor
     - 8
     - One operation per cycle over the three ports
   * - ``ldw_level``, next and delete
     - 11
     -
   * - ``ldw_bucket``, walk read
     - 1
     - One read per cycle over the two walk ports
   * - ``ldw_bucket``, update and purge operations
     - 2 or more
     - Insert costs two port accesses, allocation behind a tail three

The level server holds back later operations on the same (instrument, side)
for a few cycles after a create, delete or re-anchor, and while any of its ECC
event queues is close to full, so no event is lost. The order-ID server holds
back issue in the same way.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Stage of a non-crossing limit add on an idle engine
     - Cycles
   * - Ingress assembly and field checks after the last beat
     - 3
   * - Snapshot, queue and issue
     - 3
   * - Order-ID insert, best-opposite read and level lookup in parallel
     - 8
   * - Level record read and slot allocation, with the bucket register slice
     - 6
   * - Slot, record and order-ID writes accepted
     - 3
   * - Record build, FIFO and egress register
     - 4
   * - Total (requirement 36)
     - 27

The measured figure is in the README with the make target that measured it.
