Ludlow-STP interface specification
===================================

Ludlow-STP keeps a price-time order book for up to 256 instruments and matches
incoming orders against it with self-trade prevention (STP). Sequenced order
messages arrive on one AXI4-Stream, execution reports leave on a second and
level deltas on a third. Software configures the block through AXI4-Lite and
is told of errors through one interrupt. This document specifies everything
that can be seen at those ports and registers. It is written so that a
reference model can be built from it alone, and where two requests can meet on
one order, level or register it says what the outcome is or that the order is
free.

The block runs on one clock (``clk``) with one synchronous, active-low reset
(``rst_n``). All multi-byte fields on every stream are little-endian, and byte
0 of a stream word is carried in bits 7:0 of ``tdata``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 320 MHz
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_msg_tdata``
     - in
     - 128
     - Order message beat, 16 bytes
   * - ``s_axis_msg_tkeep``
     - in
     - 16
     - Must be all ones
   * - ``s_axis_msg_tlast``
     - in
     - 1
     - Set on the fourth beat of a message
   * - ``s_axis_msg_tvalid`` / ``tready``
     - in / out
     - 1
     - Message handshake
   * - ``m_axis_rpt_tdata``
     - out
     - 512
     - Two 32-byte report records
   * - ``m_axis_rpt_tkeep``
     - out
     - 64
     - All ones for two records, bits 31:0 only for one
   * - ``m_axis_rpt_tlast``
     - out
     - 1
     - Always 1
   * - ``m_axis_rpt_tvalid`` / ``tready``
     - out / in
     - 1
     - Report handshake
   * - ``m_axis_dlt_tdata``
     - out
     - 128
     - One 16-byte level delta
   * - ``m_axis_dlt_tlast``
     - out
     - 1
     - Always 1
   * - ``m_axis_dlt_tvalid`` / ``tready``
     - out / in
     - 1
     - Delta handshake
   * - ``s_axil_*``
     - in / out
     - 16-bit address, 32-bit data
     - AXI4-Lite slave with ``awprot`` and ``arprot`` (ignored)
   * - ``irq_error``
     - out
     - 1
     - High while any enabled interrupt status bit is set

Every stream follows the AXI4-Stream rules. Once ``tvalid`` is asserted it
stays asserted, with its payload stable, until the beat is accepted. The
report and delta streams take any amount of backpressure without loss or
duplication.

Sizes
-----

The block is built with the full sizes below. ``ldw_top`` takes module
parameters that shrink the storage for tests and layout. Field widths never
change with the parameters.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Full size
     - Meaning
   * - ``INSTR_COUNT``
     - 256
     - Instruments. An instrument field at or above it is unknown
   * - ``PART_COUNT``
     - 1,024
     - Participants. A participant field at or above it is rejected
   * - ``BUCKET_COUNT``
     - 16,384
     - Buckets of four order slots (65,536 resting orders)
   * - ``LEVEL_COUNT``
     - 16,384
     - Price levels, shared by all instruments and both sides
   * - ``LEVEL_SETS``
     - 4,096
     - Sets in each of the two 8-way level hash banks
   * - ``OID_ROWS``
     - 16,384
     - Rows of four entries in each of the two order-ID ways

Reset and start-up
------------------

While ``rst_n`` is low every port is idle. ``s_axis_msg_tready``,
``m_axis_rpt_tvalid``, ``m_axis_dlt_tvalid``, the AXI4-Lite ready and valid
outputs and ``irq_error`` are all low, and no transfer is accepted. Because the
block has a single clock and a single reset, a reset always resets the whole
block. Any message, record or delta that was in flight is lost, and the book
is empty afterwards.

After reset each storage unit clears the valid state that it keeps in RAM.
This takes ``OID_ROWS`` cycles. ``s_axis_msg_tready`` stays low
until the clear is done, and ``STATUS.CLEAR_DONE`` then reads 1. A message beat
offered before that is not taken, and it is taken normally on the first cycle
in which ``tready`` is high. AXI4-Lite accesses are answered from the first
cycle after reset, also during the clear. A commit or a re-anchor written
during the clear is held until the clear is done.

After reset the tables hold these values:

* every instrument is open, with participant scope, and both of its bands are
  anchored at price 0 (prices 0 to 2,047)
* every participant is valid, with the default policy cancel newest
* the epoch and the mass-cancel generation are 0
* no instrument is fault-halted, every counter is 0, the error log is empty
  and every interrupt is disabled

Order messages
--------------

A message is 64 bytes sent in four beats of 16 bytes. Beat 0 carries bytes 0
to 15. ``tkeep`` must be all ones on every beat and ``tlast`` must be set on
the fourth beat and no other.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Values
   * - 0
     - ``msg_type``
     - 1 add, 2 cancel, 3 modify, 4 mass cancel
   * - 1
     - ``order_type``
     - 0 limit, 1 market, 2 IOC, 3 FOK, 4 post-only
   * - 2
     - ``side``
     - 0 buy, 1 sell
   * - 3
     - ``policy``
     - STP override: 0 none, 1 cancel newest, 2 cancel oldest, 3 cancel
       both, 4 decrement and cancel, 5 skip
   * - 4
     - ``instrument``
     - Instrument ID
   * - 5
     - ``mc_scope``
     - Mass-cancel scope: 0 participant, 1 firm, 2 STP key, 3 instrument,
       4 fault-halted instruments
   * - 6 to 7
     - reserved
     - Ignored
   * - 8 to 15
     - ``sequence``
     - Sequence number from the upstream sequencer
   * - 16 to 23
     - ``order_id``
     - Order ID, unique per instrument among live orders
   * - 24 to 27
     - ``price``
     - Limit price in ticks, unsigned
   * - 28 to 31
     - ``quantity``
     - Quantity (add), new remaining quantity (modify)
   * - 32 to 33
     - ``participant``
     - Participant ID
   * - 34 to 35
     - ``firm``
     - Firm ID
   * - 36 to 37
     - ``stp_key``
     - STP group key
   * - 38 to 39
     - ``mc_value``
     - Participant, firm or STP key named by a mass cancel
   * - 40 to 63
     - reserved
     - Ignored

Which fields a message uses:

* An add uses every field except ``mc_scope`` and ``mc_value``.
* A cancel uses ``instrument``, ``sequence`` and ``order_id``.
* A modify uses ``order_type``, ``policy``, ``instrument``, ``sequence``,
  ``order_id``, ``price``, ``quantity`` and ``participant``. The participant
  names whose default STP policy applies when the modify requeues the order.
  The side, participant, firm and STP key of the resting order are kept.
* A mass cancel uses ``instrument``, ``sequence``, ``mc_scope`` and, unless the
  scope is instrument, ``mc_value``.

Framing
~~~~~~~

A message is broken when any beat has ``tkeep`` other than all ones, when
``tlast`` comes on the first, second or third beat, or when the fourth beat
comes without ``tlast``. A message ended early by ``tlast`` is dropped at that
beat, and the next beat starts a new message. When the fourth beat lacks
``tlast``, beats are discarded up to and including the next beat with
``tlast``, and the beat after it starts a new message. A broken message
produces one ``REJECT`` record with code ``FRAMING``, with instrument, order ID,
sequence and ``detail`` all 0 and the active epoch. It does not change the sequence state.
The error is counted, logged and reported at the beat that ends the
four-beat frame: the beat with an early ``tlast``, or the fourth beat. Its fields are never trusted, so its record is
outside every instrument's order and may appear anywhere among other records.

Field checks
~~~~~~~~~~~~

The checks below run in this order, and the first that fails gives the reject
code. The codes are listed under Reject codes.

#. ``SEQUENCE``: ``sequence`` is at or below the last accepted sequence number.
   The first message after reset sets the baseline and is never stale. Every
   message that passes this check becomes the last accepted one, even if a
   later check rejects it. A sequence number more than one above the last is a
   gap. The gap is logged and counted, ``INT_STATUS.SEQ_GAP`` is set, and the
   message is processed as usual.
#. ``MSG_TYPE``: ``msg_type`` is not 1 to 4.
#. ``INSTRUMENT``: ``instrument`` is at or above ``INSTR_COUNT``.
#. ``PARTICIPANT`` (add and modify): ``participant`` is at or above
   ``PART_COUNT``, or the participant is not valid in the active participant
   table.
#. ``SIDE`` (add only): ``side`` is above 1.
#. ``ORDER_TYPE``: for an add, ``order_type`` is above 4. For a modify it must
   be limit or post-only.
#. ``POLICY`` (add and modify): ``policy`` is above 5.
#. ``QUANTITY`` (add and modify): ``quantity`` is 0.
#. ``SCOPE`` (mass cancel): ``mc_scope`` is above 4.

A message rejected with ``INSTRUMENT`` has no usable instrument, so its record
is outside every instrument's order like a framing reject. Every other rejected
message keeps its place in its instrument's order. Stale messages with a usable
instrument field are ordered too.

Report records
--------------

Each record is 32 bytes. Two records fill a 512-bit beat, with the first in
``tdata[255:0]``. A beat with one record has ``tkeep[31:0]`` set and
``tkeep[63:32]`` clear, and its upper half is undefined.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0
     - ``rec_type``
     - Record type
   * - 1
     - ``flags``
     - Bit 0 ``TERMINAL``: the order in ``order_id`` has ended. Bit 1
       ``TERMINAL_OTHER``: the order in ``other`` has ended. Bit 2 ``SIDE``:
       side of the order in ``order_id`` (1 sell), in the types that list it
   * - 2
     - ``code``
     - Reject code, STP policy, scope or modify kind, per type
   * - 3
     - ``epoch``
     - Epoch of the message that produced the record
   * - 4
     - ``instrument``
     - Instrument
   * - 5
     - ``detail``
     - Order type or scope, per type
   * - 6 to 7
     - ``aux``
     - Mass-cancel value, per type
   * - 8 to 15
     - ``order_id``
     - Primary order
   * - 16 to 23
     - ``other``
     - Second order ID, sequence number or generation, per type
   * - 24 to 27
     - ``price``
     - Price or quantity, per type
   * - 28 to 31
     - ``quantity``
     - Quantity or count, per type

Fields not named for a type below are 0.

.. list-table::
   :header-rows: 1

   * - Type
     - Name
     - Fields
   * - 1
     - ``ACK_ADD``
     - ``order_id``, ``other`` = sequence, ``price`` (for a market order the
       message's price field as sent, which need not be in band),
       ``quantity`` = order quantity, ``detail`` = order type, ``SIDE``
   * - 2
     - ``ACK_MODIFY``
     - ``order_id``, ``other`` = sequence, ``price`` = new price,
       ``quantity`` = new quantity, ``code`` = 0 in place or 1 requeued,
       ``SIDE``
   * - 3
     - ``CANCEL``
     - ``order_id``, ``other`` = sequence, ``price``, ``quantity`` = quantity
       cancelled, ``TERMINAL``, ``SIDE``
   * - 4
     - ``REJECT``
     - ``order_id``, ``other`` = sequence, ``code`` = reject code, ``detail``
       = message type. ``TERMINAL`` for a rejected add
   * - 5
     - ``TRADE``
     - ``order_id`` = aggressor, ``other`` = resting order, ``price`` = resting
       order's price, ``quantity`` = traded quantity, ``TERMINAL`` and
       ``TERMINAL_OTHER`` when the aggressor or the resting order is filled,
       ``SIDE`` = aggressor's side
   * - 6
     - ``EXPIRE``
     - ``order_id``, ``other`` = sequence, ``quantity`` = quantity expired,
       ``code`` = 0, or the capacity reject code when a remainder could not
       rest, ``TERMINAL``, ``SIDE``
   * - 7
     - ``STP``
     - ``order_id`` = aggressor, ``other`` = resting order, ``code`` = policy
       applied, ``detail`` = scope, ``price`` = quantity removed from the
       aggressor, ``quantity`` = quantity removed from the resting order,
       ``TERMINAL`` and ``TERMINAL_OTHER`` when either ends, ``SIDE`` =
       aggressor's side
   * - 8
     - ``MASS_CANCEL``
     - ``order_id`` = removed order, ``other`` = generation of the oldest
       open mass cancel that covers it, ``price``, ``quantity`` = quantity removed,
       ``TERMINAL``, ``SIDE``
   * - 9
     - ``MASS_ACK``
     - ``other`` = sequence, ``price`` = its generation, ``code`` = scope,
       ``aux`` = ``mc_value`` as sent, also for instrument scope
   * - 10
     - ``MASS_DONE``
     - ``other`` = generation, ``quantity`` = number of orders it removed,
       ``code`` = scope, ``aux`` = ``mc_value`` as sent, or the instrument
       for instrument scope, with the instrument and epoch of the mass
       cancel
   * - 11
     - ``FAULT``
     - ``order_id``, ``other`` = sequence, ``code`` = ``ENGINE_FAULT``,
       ``TERMINAL`` when it ends an order that no earlier record of the
       message ended (see Storage errors)

For example, a buy of 300 lots (order 77, participant 5) that meets a resting
sell of 100 lots at price 1,010 (order 40, participant 9) in epoch 3 on
instrument 12 produces this ``TRADE`` record::

    byte  0: 05             rec_type TRADE
    byte  1: 02             TERMINAL_OTHER, buyer
    byte  2: 00
    byte  3: 03             epoch
    byte  4: 0c             instrument 12
    bytes 8-15:  4d 00 00 00 00 00 00 00   aggressor 77
    bytes 16-23: 28 00 00 00 00 00 00 00   resting 40
    bytes 24-27: f2 03 00 00               price 1010
    bytes 28-31: 64 00 00 00               quantity 100

Reject codes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 1
     - ``FRAMING``
     - Broken framing
   * - 2
     - ``MSG_TYPE``
     - Unknown message type
   * - 3
     - ``ORDER_TYPE``
     - Order type out of range, or not limit or post-only in a modify
   * - 4
     - ``SIDE``
     - Side above 1
   * - 5
     - ``POLICY``
     - STP override above 5
   * - 6
     - ``SEQUENCE``
     - Stale or repeated sequence number
   * - 7
     - ``INSTRUMENT``
     - Instrument at or above ``INSTR_COUNT``
   * - 8
     - ``PARTICIPANT``
     - Participant out of range or not valid
   * - 9
     - ``QUANTITY``
     - Zero quantity
   * - 10
     - ``PRICE_BAND``
     - Price outside the band of the order's side
   * - 11
     - ``CLOSED``
     - Add or modify on a closed instrument
   * - 12
     - ``HALTED``
     - Crossing add or modify on a halted instrument
   * - 13
     - ``POST_ONLY``
     - Post-only order would cross
   * - 14
     - ``DUPLICATE_ID``
     - Order ID already live on the instrument
   * - 15
     - ``UNKNOWN_ID``
     - Cancel or modify of an order that is not live
   * - 16
     - ``OID_FULL``
     - Order-ID table full
   * - 17
     - ``LEVEL_FULL``
     - No level record or hash way for a new level
   * - 18
     - ``BUCKET_FULL``
     - No free bucket
   * - 19
     - ``FOK_UNFILLABLE``
     - FOK order cannot be filled in full
   * - 20
     - ``SCOPE``
     - Mass-cancel scope above 4
   * - 21
     - ``ENGINE_FAULT``
     - Uncorrectable storage error (``FAULT`` records only)

Level deltas
------------

A level delta gives the new totals of one price level, in one 16-byte beat.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0
     - ``side``
     - 0 bid, 1 ask
   * - 1
     - ``instrument``
     - Instrument
   * - 2
     - ``epoch``
     - Epoch of the message that produced it
   * - 3
     - reserved
     - 0
   * - 4 to 7
     - ``price``
     - Level price
   * - 8 to 13
     - ``total_quantity``
     - Sum of the remaining quantities resting at the level
   * - 14 to 15
     - ``order_count``
     - Orders resting at the level, saturating at 65,535

A delta with ``order_count`` 0 and ``total_quantity`` 0 means that the level
is gone. A message sends one delta for each level whose totals it changed,
carrying the totals it left behind. A modify that requeues its order also
sends one for the order's old level when the order rests there again with the
level's old totals, because the order has lost its place in the queue. A
message that changes nothing in the book sends no delta. For example, a cancel of 40 lots from a bid level at 1,000
with three orders and 150 lots on instrument 2 in epoch 0 gives side 0,
instrument 2, price 1,000, total 110 and count 2.

Order handling
--------------

Instrument state
~~~~~~~~~~~~~~~~

Each instrument is open, halted or closed in the active instrument table. An
uncorrectable storage error sets a fault halt on the instrument that owns the
word, which software clears in ``FAULT_HALT``. The effective state is closed
when the table says closed, else halted when the table says halted or the
fault halt is set, else open. A message uses the effective state taken when it
was sequenced into the engine (see Epochs).

.. list-table::
   :header-rows: 1

   * - Effective state
     - Add and modify
     - Cancel and mass cancel
   * - Open
     - Accepted
     - Accepted
   * - Halted
     - Accepted if it does not cross, otherwise rejected with ``HALTED``
     - Accepted
   * - Closed
     - Rejected with ``CLOSED``
     - Accepted

Price band
~~~~~~~~~~

Each side of each instrument has a band of 2,048 ticks that starts at its
anchor, so an order is in band when ``anchor <= price <= anchor + 2047``. The
price of a limit, IOC, FOK or post-only add, and the new price of a modify,
must be in the band of the order's own side, or the message is rejected with
``PRICE_BAND``. A market order has no price and is not checked.

Crossing
~~~~~~~~

A buy crosses when the ask side holds an order at or below its price. A sell
crosses when the bid side holds an order at or above its price. A market order
crosses when the opposite side holds any order. Orders covered by a mass
cancel never count (see Mass cancel). Own orders do count, so a post-only
order that would only meet its own orders is still rejected.

Add
~~~

An add is checked in this order after the field checks: closed, price band,
duplicate order ID (``DUPLICATE_ID``), order-ID table full (``OID_FULL``),
then crossing. None of these rejects trades or changes the book.

* A non-crossing limit or post-only order rests. It gets ``ACK_ADD`` and a
  delta. When it cannot rest because no level record or hash way is free, or
  no bucket is free, it gets ``REJECT`` with ``LEVEL_FULL`` or
  ``BUCKET_FULL`` instead.
* A non-crossing IOC or market order gets ``ACK_ADD`` and then ``EXPIRE``
  with its whole quantity.
* A non-crossing FOK order is rejected with ``FOK_UNFILLABLE``.
* A crossing order on a halted instrument is rejected with ``HALTED``,
  whatever its type, so a crossing post-only or FOK order there gets
  ``HALTED`` rather than ``POST_ONLY`` or ``FOK_UNFILLABLE``. On an open
  instrument a crossing post-only order is rejected with ``POST_ONLY``.
* A crossing limit, IOC or market order gets ``ACK_ADD`` and then sweeps the
  opposite side. Its remainder, if any, rests (limit) or expires (IOC and
  market). A limit remainder that cannot rest for capacity gets ``EXPIRE``
  with code ``LEVEL_FULL`` or ``BUCKET_FULL``.
* A crossing FOK order is first checked for a fill in full (see STP). If it
  cannot be filled, it gets ``REJECT`` with ``FOK_UNFILLABLE`` and nothing
  else happens. Otherwise it gets ``ACK_ADD`` and sweeps.

A rejected add ends with its ``REJECT`` record, which carries ``TERMINAL``.

Sweep and priority
~~~~~~~~~~~~~~~~~~

The sweep visits the opposite side's levels from the best price outwards, and
the orders within a level in time order, until the aggressor has no
remaining quantity, its price limit stops it (a buy does not go above its
price, a sell not below it), the side is empty, or an STP action stops it. A
trade is at the resting order's price for the smaller of the two remaining
quantities. Every resting order that is met produces exactly one record: a
``TRADE``, an ``STP`` record or a ``MASS_CANCEL``. The records of a sweep come
in the order the resting orders were met.

A resting order's time priority is the moment it entered its level. An order
that rests after a sweep, or after a requeueing modify, joins the end of its
level.

Cancel
~~~~~~

A cancel names ``{instrument, order_id}``. When the order is live it is
removed and a ``CANCEL`` record with ``TERMINAL`` and a delta follow.
Otherwise the cancel is rejected with ``UNKNOWN_ID``, and the record does not
carry ``TERMINAL``.

Modify
~~~~~~

A modify names a live order and gives a new price and a new remaining
quantity. An unknown order gives ``UNKNOWN_ID``, and this check comes before
every other check of the engine (on a closed instrument too).

* Same price and a quantity at or below the remaining quantity: the order
  keeps its place. ``ACK_MODIFY`` has code 0 and a delta follows when the
  quantity changed.
* Any other change (a new price, or more quantity) loses priority. The modify
  is checked first as if it were a new add of the order at its new price and
  quantity, for state, band, crossing on a halted instrument, post-only
  crossing (``order_type`` 4) and room to rest. A rejected modify leaves the
  order exactly as it was, with its priority, and its ``REJECT`` record does
  not carry ``TERMINAL``. An accepted modify gets ``ACK_MODIFY`` with code 1.
  The order leaves its level and enters again as a limit order (post-only
  when ``order_type`` is 4) with the same order ID, side, participant, firm
  and STP key and the modify's mass-cancel generation. Its STP policy is the
  modify's override, or else the default policy of the participant named in
  the modify. It can cross and trade like an add, and its records follow the
  ``ACK_MODIFY``.

For quantity conservation a decrease counts as cancelled quantity and an
increase adds to the order's quantity.

Self-trade prevention
---------------------

Each order carries a participant, a firm and an STP key. The active
instrument table sets the scope in which two orders are own orders:

.. list-table::
   :header-rows: 1

   * - Scope
     - Own when
   * - Participant (0)
     - The participant IDs are equal
   * - Firm (1)
     - The firm IDs are equal
   * - STP group (2)
     - The STP keys are equal and not 0

The aggressor's policy is its ``policy`` override when that is not 0, and
otherwise its participant's default policy. It applies whenever the sweep
meets an own resting order, and every action produces an ``STP`` record with
the policy as its code. In the table, R is the aggressor's remaining quantity
and q the resting order's.

.. list-table::
   :header-rows: 1

   * - Policy
     - Action
     - Sweep
   * - 1 cancel newest
     - The aggressor's remainder R is cancelled. The resting order is left
     - Stops
   * - 2 cancel oldest
     - The resting order (q) is cancelled
     - Continues
   * - 3 cancel both
     - Both are cancelled
     - Stops
   * - 4 decrement and cancel
     - Both are reduced by min(R, q) with no trade. An order that reaches 0 is
       cancelled, both when R equals q
     - Continues while R is not 0
   * - 5 skip
     - Nothing changes. The record has 0 in both quantity fields
     - Continues past the order

The ``STP`` record names the aggressor in ``order_id`` and the resting order
in ``other``, with the quantities removed from each. An order cancelled by an
STP action ends with that record (``TERMINAL`` or ``TERMINAL_OTHER``). A
resting order reduced by decrement and cancel keeps its priority.

A FOK order is checked before any fill by a dry run of its sweep, with its own
policy and nothing changed. The order executes only when the trades of that
sweep alone would fill its whole quantity. Own orders never count, orders
covered by a mass cancel never count, and a policy that would stop the sweep
(cancel newest, cancel both) or reduce the order without a trade (decrement
and cancel) before the fill is complete makes the order unfillable. When it is
unfillable, the FOK order is rejected and neither a trade nor an STP action is
made. Otherwise it sweeps as above, and the sweep then fills it in full.

Epochs
------

The participant table (valid, default policy) and the instrument table (state,
scope) each have an active copy and a shadow copy. Software writes the shadow
copy and then writes ``CTRL.COMMIT``. At the next message boundary, within 64
cycles from the cycle before ``s_axil_bvalid`` of the commit write, the whole
shadow copy becomes active and the epoch increments by one, wrapping at 256.
A commit written while another is pending joins it, and the two give one
epoch step.

A message takes a snapshot when it is sequenced into the engine, in arrival
order, before any wait for its instrument: the epoch, its instrument's
effective state and scope, its participant's valid bit and default policy,
and the mass-cancel generation. Everything it does uses the snapshot, and
every record and delta it produces carries the snapshot epoch. A sweep in
flight when a commit lands finishes under its own epoch. Every message before
the commit point therefore uses the old tables and every message after it the
new ones.

A commit written after a ``REANCHOR_CTRL.GO`` write lands after that
re-anchor has been sequenced, so the re-anchor sees the tables from before
the commit. Such a commit waits for the messages sequenced ahead of the
re-anchor, and once the re-anchor has been sequenced it takes effect at the
next message boundary within 64 cycles. It does not wait while the re-anchor
itself waits for filters or for its instrument. A commit written before
``GO`` lands ahead of the re-anchor as usual, and a commit on each side of
``GO`` gives two epoch steps. ``CTRL.COMMIT`` and ``STATUS.COMMIT_PENDING`` read 1 until the commit
has taken effect, also while it waits for a re-anchor.

Band re-anchor
--------------

Software moves a band by writing ``REANCHOR_TARGET`` (instrument and side),
``REANCHOR_PRICE`` (new anchor) and then ``REANCHOR_CTRL.GO``. The command is
sequenced into the engine like a message, behind every message that arrived
before it, and runs when those on its instrument have finished. A message
arrives in the cycle in which its last beat is taken on ``s_axis_msg``, and
the ``GO`` write takes effect in the cycle before ``s_axil_bvalid`` is
asserted for it. A message whose last beat is taken in that same cycle
arrives after the command and is sequenced behind it. The command is applied
only when the instrument's effective state at that point is halted and every
resting order of that side lies within the new band. Otherwise it is refused
with the reason in ``REANCHOR_CTRL.RESULT``, and nothing changes. A commit
written after ``GO`` does not change that state, because it lands after the
command has been sequenced (see Epochs). For example, software can write
``GO`` for a halted instrument and then a commit that opens it without waiting
for ``DONE``, and the re-anchor is applied. A write that clears a bit of
``FAULT_HALT`` is not ordered in this way and takes effect at once. Software
that clears a fault halt to reopen an instrument it is re-anchoring must
therefore wait for ``DONE`` before the clear, because a clear that lands
first makes the re-anchor see an open instrument and refuse it. Orders
covered by a mass cancel never count, so a re-anchor also waits until every
filter opened before it was sequenced has closed, by which time those orders
have left the book. The messages behind it on its instrument wait with it.

Mass cancel
-----------

A mass cancel removes every resting order in its scope: every order of a
participant, of a firm, of an STP key, of an instrument (the message's
instrument field), or of every fault-halted instrument (scope 4, used to
recover from storage errors, see Recovery). It takes effect at its sequence point. When it is
sequenced the generation increments to g and filter g opens. Filter g covers
a resting order in its scope that was entered by a message sequenced before
the mass cancel, and it applies to every message sequenced after it. An order
that entered again through a modify counts as entered by that modify. At most
four filters are open. A fifth mass cancel waits at the sequence point, with
backpressure, until a filter closes.

A mass cancel takes one pass of the background scan over the ``LEVEL_COUNT``
level records, at about 2.3 cycles for each record that needs no work, plus
the removal of its covered orders. On an empty book that is about 38,000
cycles at the full sizes, and 55,000 for scope 4. No bound is promised, and a
fifth mass cancel holds the ingress for as long.

The mass cancel itself gets ``MASS_ACK`` in its instrument's order. Covered
orders are removed in the background, and a message sequenced after the mass
cancel that meets a covered order removes it first. In both cases the order
gets one ``MASS_CANCEL`` record and its level a delta. A covered order never
trades, never takes part in an STP action and never causes a reject of a later
message (a post-only cross, a halted cross, a duplicate order ID or a FOK
check). A model can treat it as gone from the book when the mass cancel is
sequenced. When every covered order is gone, ``MASS_DONE`` gives the number
of ``MASS_CANCEL`` records produced for g.

Capacity
--------

The book holds up to 65,536 resting orders in ``BUCKET_COUNT`` buckets of four
slots and ``LEVEL_COUNT`` levels. Order IDs go into a cuckoo table with
2 x ``OID_ROWS`` x 4 entries and an 8-entry stash. An add that cannot get an
order-ID entry is rejected with ``OID_FULL`` before it trades. An order that
cannot get a level or a bucket is rejected before any trade when it does not
cross, and expires with the capacity code after trading when it does.
Cancelled orders leave holes in their bucket, which are reused by the next
order at that level's tail or reclaimed when the whole bucket empties.
Because of holes and hash placement, a capacity reject can happen before the
nominal sizes are reached. A held record (see Storage errors) counts against
``LEVEL_COUNT`` until the recovery of its instrument. Below 0.9 x
``BUCKET_COUNT`` resting orders and below 90% of ``LEVEL_COUNT`` levels,
``LEVEL_FULL`` and ``BUCKET_FULL`` are not expected, and below 50% of the
order-ID entries ``OID_FULL`` is not expected. The level figure assumes keys
that spread over the hash sets. Each level key has one 8-way set in each bank,
so 16 levels whose keys share both sets fill them, and a new level of another
key with the same two sets is rejected with ``LEVEL_FULL`` at any pool use. Near full, which of two adds on
different instruments gets the last free resource is not specified.

Storage errors
--------------

Every word of the order-ID table, the order-ID delete queue, the level server's
RAMs, the bucket store and the dispatch payload store is protected by SECDED.
A corrected error is logged and counted,
sets ``INT_STATUS.ECC_CORRECTED``, and the corrected data is used, so nothing
else is seen. An uncorrectable error is logged and counted, sets
``INT_STATUS.ECC_UNCORRECTABLE`` and fault-halts the instrument that owns the
word. Every error event is counted and offered to the error log, which sets
``ERRLOG_OVERFLOW`` when it is full. During a burst of errors the level server
slows its own operations rather than lose an event. The
message whose operation read the word ends with a ``FAULT`` record. The
attribute word of an empty slot is ignored, check bits included, but when a
slot's status word is uncorrectable its validity is unknown, so the ECC result
of its attribute word is reported as well. When
background work (deleting order-ID entries, moving entries, mass-cancel
removal) finds the error, no record is sent, and the work continues.

Some words can hold state of more than one instrument, so they have no single
owner. These are the order-ID entry rows, the order-ID delete queue rows, the
level hash sets and the identity word of a level record. An uncorrectable
error in one of them fault-halts every instrument, sets ``STATUS.SHARED_FAULT``
and ``INT_STATUS.SHARED_FAULT``, and is logged like any other. The halt takes
effect when the error is found, so a message sequenced close to that point may
or may not see it. A bucket word, the body of a level record whose identity
decodes, a bitmap word and a side row belong to one instrument and halt only
that one. A free list that is cut halts nothing, because no book points into
it. When the bucket free list meets a link word that does not decode, the free
buckets behind that point are added to ``LOST_BUCKETS``. When an entry of the
level free stack does not decode, that one level record is added to
``LOST_LEVELS``. Neither is used again before a block reset.

An error must not spread to later operations, so the word is written back at
detection, by foreground and background work alike. An order-ID entry that
does not decode is written invalid with fresh check bits, and the other
entries of its row, which decode, are kept. A hash set is one word holding all
eight ways of its bank, so any operation that reads a hash set that does not
decode (a lookup, a create, a delete or a best-price search) writes the whole
set back empty. A level that was in that set keeps its record and its orders
until the recovery removes them, and every instrument is halted. A delete
whose only word that does not decode is its hash set is carried out, and its
message goes on as if the delete had found the set intact. A lost order-ID
entry sets ``STATUS.OID_LOST`` and ``INT_STATUS.OID_LOST``. The error log
gets one uncorrectable entry (kind 2) for every word that does not decode, and
a background-loss entry (kind 5) only when background work lost the entry,
because no record reports that loss. The order of a
lost entry stays in the book until the recovery removes it, but a cancel or
modify that names it is rejected with ``UNKNOWN_ID``.
Every lost entry is also counted in ``LOST_OID_ENTRIES``.

A level record is kept as two words. The identity word holds its valid bit,
instrument, side and price, with copies of its order and bucket counts. The
body word holds its chain (head, tail and the free slots of the tail), the same
counts and its total quantity. An operation that reads a record whose identity
does not decode answers with a fault, and nothing is written back, because the
reader cannot tell whose record it is. A record whose body does not decode
still names its level, so only that level's instrument is halted. The recovery
handles both, as described below.

An operation that needs a word that does not decode answers with a fault and is
not carried out, apart from the write-back of that word. A later operation on
the same row sees the written-back row. A level delete that meets a side row or
a bitmap word that does not decode writes the side back empty, with no summary
and no best price, and the bitmap word as zero. The anchor is kept when the side
row decoded and is 0 otherwise, and then software must re-anchor that side
before the instrument is opened again. The levels still on an empty side are
found by the mass-cancel scan of the level pool and can be deleted one at a
time. Lookups, next-level and best-price reads and re-anchors leave a damaged
word as it is. A faulted level delete changes nothing but the word it wrote back
and the level's record, which it writes from the delete request with order count
and total 0, so that the recovery pass counts none of the removed orders as
lost. The level keeps its chain and whatever of its hash entry and bitmap bit
survived, and none of its buckets is freed, because a chain goes back to the
free list only after its level's delete has succeeded. The orders the message
removed are already gone from the chain, and the message has already sent the
level's delta with the totals it left. A later delete of the level succeeds
whenever the words it reads decode, even when the hash set no longer holds the
level. When the key has meanwhile been created again for a new level, that
delete frees only the old record and leaves the new level's bitmap bit alone.
The recovery pass that deletes the level sends one more delta for it with total
and count 0. A delete whose own words decode but whose search for the next best
price meets a damaged bitmap word is carried out, and the side is written back
empty. Its message gets no ``FAULT`` record, because its operation succeeded,
but the error is logged and halts the instrument as usual. A ``FAULT`` record
carries ``TERMINAL`` only when no earlier record of its message ended the order.
For example, a cancel whose level delete faults has already sent ``CANCEL`` with
``TERMINAL``, and a buy filled in full by its sweep has had its last ``TRADE``,
so their ``FAULT`` records go without it, while a requeued modify that faults
before it rests again ends with a ``FAULT`` that carries it.

A slot whose status word does not decode, or whose attribute word does not
decode while its status word says valid, is counted as empty by the mass-cancel
removal and compaction, whatever the scope of the filter, because its owner
cannot be known. They write it back empty, and its order, if it held one, leaves
the book without a record. A link word that does not decode cuts the chain
there, because its next pointer is lost. The pass makes that bucket the tail of
the level and rewrites its link without a next bucket, and the buckets behind it
are counted in ``LOST_BUCKETS`` and never used again. Their orders leave the
book without a record. At the end of the pass over a level, the orders that left
it without a record are counted in ``LOST_ORDERS``. That count is the level's
recorded order count before the pass, less the orders the pass removed with a
record, less the orders that remain. After such a pass the level's order count
and total quantity are computed again from the orders that remain, and its delta
carries those totals. A delta from a compaction pass with no mass cancel carries
the epoch that is active when the delta is sent. Orders that leave the book
without a record keep their order-ID entries until the recovery of their
instrument removes them.

A level whose chain was cut by a mass cancel that is not a recovery, or by a
compaction pass, is held until a recovery covers its instrument or the block
is reset. The cut-off orders still lead to the level through their order-ID
entries, and holding the level keeps them from reaching a level that they are
no longer part of. A level becomes held when the pass reaches it, which is at
some boundary between its instrument's messages after the mass cancel that
cuts it, or at any time for compaction. Messages before that point see the
level as it was. Holding a level counts nothing in the loss registers and logs
no error, because the link word that cut the chain has already been logged and
has halted the instrument.

A held level that is left with no order leaves the book as any emptied level
does. It gets a delta with total and count 0, its price can be created again,
and its buckets, the damaged one included, go back to the free list, because
allocation writes every word of a bucket again. Its record is not reused
before the recovery. A cancel or modify of a cut-off order of such a level is
rejected with ``UNKNOWN_ID``, and an add of its order ID with
``DUPLICATE_ID``, for as long as the order-ID entry remains.

A held level that still has orders stays in the book with the totals of those
orders. These operations read it and end their message with a ``FAULT`` record,
as for a level whose body does not decode: the
target read of a cancel or modify and the duplicate check of an add, through
any of its orders, the own-level lookup of an add or a requeued modify at its
price, the check for covered orders of a crossing message, and a sweep that
enters it. Trades that a sweep made before it met the held level stand. A
crossing add or post-only add on the halted instrument, and an add that reuses
the ID of one of its orders, is therefore rejected with ``HALTED``,
``POST_ONLY`` or ``DUPLICATE_ID``, or ends with ``FAULT`` while a mass cancel
sequenced before it has not sent ``MASS_DONE``. A later mass cancel that is not
a recovery still removes its covered orders with ``MASS_CANCEL`` records, and
the level stays held.

For example, a bid level at 100 has three buckets, and the link word of the
second does not decode. A mass cancel of one participant removes that
participant's two orders in the first bucket with records and cuts the chain
after the second bucket, so the four orders of the third bucket are counted in
``LOST_ORDERS``. The level keeps six orders and is held. A cancel of any order
at 100, in front of the cut or behind it, now ends with ``FAULT`` and changes
nothing. Had the mass cancel been of the instrument, the level would have been
left with no order and would have left the book, and a cancel of an order of
the third bucket would then be rejected with ``UNKNOWN_ID``.

The dispatch payload store holds the messages that wait for their instrument,
one slot each, and a message is read from it once, when it starts. Each slot holds two words: the whole message, and a copy of its
order ID, sequence number and snapshot epoch. The kind, the re-anchor flag and
the snapshot generation are held outside the RAM. One word that does not
decode therefore never loses what the message needs to end.
When either word of a message does not decode, the message is not carried out
and its instrument is fault-halted. It ends with exactly one ``FAULT`` record
with code ``ENGINE_FAULT``, its order ID, its sequence number in ``other`` and
its snapshot epoch. ``TERMINAL`` is set for an add, whose order never rests,
and clear for a cancel, a modify and a mass cancel, because the resting order
they name stays as it was. A message that carried an ingress reject ends with
this ``FAULT`` in place of its ``REJECT``. A mass cancel took effect when it
was sequenced, before it waited in the store, so its filter stays open and its
removal and ``MASS_DONE`` go ahead as usual. Only its ``MASS_ACK`` is replaced
by the ``FAULT`` record. A re-anchor that does not decode is not applied.
``REANCHOR_CTRL.DONE`` is set with ``RESULT`` 4, and a later re-anchor can be
started as usual. The error log entry names RAM 12, the slot (0 to 15) as the
address and the message's instrument.

Each read of a slot gives one error event for its two words together. It is
kind 2 when either word is uncorrectable and kind 1 otherwise, and it is
counted once, in ``CNT_ECC_UNCORRECTABLE[12]`` or ``CNT_ECC_CORRECTED[12]``.
For example, a slot with one corrected word and one uncorrectable word logs a
single kind 2 entry, and leaves ``CNT_ECC_CORRECTED[12]`` and
``INT_STATUS.ECC_CORRECTED`` as they were.

Whether a slot holds a message or a re-anchor, and the message type, are also
kept outside the store, so a damaged slot always ends the way its own kind
requires. When neither word of a slot decodes, a re-anchor ends with
``RESULT`` 4, and a message ends with exactly one ``FAULT`` record whose
``TERMINAL`` flag follows its message type as above. The order ID, sequence
number and epoch of that record are then not guaranteed.

No error event is dropped between a storage unit and the error log. A server
whose event buffer is full holds back its own operations until the event is
taken, so every error is counted, and only the error log itself can overflow
(``ERRLOG_OVERFLOW``).

Recovery
--------

A fault-halted instrument is recovered by a mass cancel. A mass cancel is a
recovery when its scope is 4 (every fault-halted instrument), or when its scope
is instrument and that instrument is fault-halted when the filter opens, which
is the cycle it is sequenced unless it waits for a free filter. Its filter
covers every resting order of the instruments in its mask, which is taken when
the filter opens: every instrument whose fault halt is set then for scope 4, or
the one instrument. A fault-halt clear written in that same cycle leaves its
instrument out of the mask, and an error found in that cycle puts it in. The instrument field of a scope-4 mass cancel only
chooses the instrument of its ``MASS_ACK`` record. A recovery counts against
the four open filters, gets ``MASS_ACK``, removes covered orders with
``MASS_CANCEL`` records and ends with ``MASS_DONE`` like any mass cancel. It
takes every masked instrument in one pass over the level pool.

While a recovery is open, a message sequenced after it whose instrument is
fault-halted in its snapshot waits in dispatch until the recovery has ended.
Other instruments keep trading. A write to ``FAULT_HALT`` that would clear a
bit while any recovery is open gets ``SLVERR`` and changes nothing, so the
instruments of a recovery stay halted, and their messages keep waiting, until
it ends. A message that waits holds a dispatch slot, so software should send
nothing to a fault-halted instrument until ``MASS_DONE``.

The pass removes every level of a masked instrument, as a mass cancel of the
instrument does, with these additions:

* A level whose delete faults on a bitmap word or a side row is deleted once
  more. The first delete wrote those words back, so the second succeeds.
* A record whose body does not decode is deleted by its identity, and its
  delta carries total and count 0. Its order and bucket counts, taken from
  the identity word, are added to ``LOST_ORDERS`` and ``LOST_BUCKETS``, and
  the buckets of its chain stay out of use until a block reset.
* A record whose identity does not decode is marked lost in both words and
  added to ``LOST_LEVELS``, with its order and bucket counts from the body
  word when that decodes. A recovery marks every such record it meets,
  whatever its mask. A record marked lost is never used or counted again
  before a block reset. When the body decodes and says the record is free,
  the record stays free and is not counted, and a later create can use it.
* A held level is removed like any other level of a masked instrument, its
  orders with ``MASS_CANCEL`` records, and its record goes back to the free
  stack. The record of a held level that has already left the book goes back
  to the free stack in the pass, also when its body does not decode. Neither
  counts anything. A recovery that does not cover the instrument leaves both
  alone. A held record whose identity does not decode is marked lost and
  counted like any other.

When the pass is done and the order-ID delete queue holds no delete of a
masked instrument, the recovery removes everything else of its masked
instruments. Every order-ID entry of a masked instrument leaves the table,
including the entries of orders that left the book without a record and the
entries that kicks and stash moves carry while other instruments trade. Every
hash entry of a masked instrument is removed, and every side row of a masked
instrument is written empty, keeping its anchor when the row decoded. These
removals send no record and count nothing. Then the filter closes and
``MASS_DONE`` is sent. After one uncorrectable error, the recovery leaves its
instruments with no level, no order and no order-ID entry, counts what it could
not reach, and changes no other instrument's book.

Software recovers in these steps:

#. Read ``INT_STATUS``, ``STATUS.SHARED_FAULT`` and ``FAULT_HALT``.
#. Send one mass cancel of scope 4, or of instrument scope for a single
   instrument.
#. Wait for its ``MASS_DONE``.
#. Re-anchor every side whose anchor was lost (its side row did not decode).
#. Clear the ``FAULT_HALT`` bits read in the first step, and the
   ``INT_STATUS`` bits.
#. Read ``FAULT_HALT`` again. When new bits are set, an error was found
   during the recovery, and the steps start again.

A held level stays held when its ``FAULT_HALT`` bit is cleared without a
recovery, and a recovery can then no longer cover its instrument, so software
must not clear a bit before the recovery that covers it has sent ``MASS_DONE``.
Only a block reset returns such a level and its record.

A block reset returns every lost record and bucket and clears the loss
counters. Two limits remain. A free record with both of its words damaged is
counted lost while it is still on the free stack, and a later create then
uses it. A record marked lost by a recovery that did not cover its owner is
written whole again by the owner's next write, so it is counted lost although
it is in use. After a shared fault, a recovery of scope 4 avoids the second
case.

Ordering
--------

These rules hold between the streams and within them:

* The records and deltas of one instrument leave in the order its messages
  were sequenced. Within a message its records come in the order described
  above, which starts with its acknowledgment or reject.
* Framing rejects and ``INSTRUMENT`` rejects belong to no instrument and may
  leave anywhere.
* ``MASS_CANCEL`` records and deltas from background removal leave between the
  messages of that instrument, at any boundary after the mass cancel was
  sequenced. ``MASS_DONE`` comes after every ``MASS_CANCEL`` record of its
  generation.
* A ``MASS_CANCEL`` record produced by a post-only order, by an order on a
  halted instrument, or by an add that reuses the ID of the covered order,
  comes before that order's ``ACK_ADD`` or ``ACK_MODIFY``.
  One produced by a sweep comes after it, in sweep order. An add or modify
  that is then rejected with ``POST_ONLY`` or ``HALTED`` has still removed
  the covered orders it met before the live order it crosses, and their
  ``MASS_CANCEL`` records come before its ``REJECT``, in its epoch. A limit,
  IOC or market add or a requeueing modify that meets only covered orders
  does not cross. It removes the covered orders within its price limit
  first, and their ``MASS_CANCEL`` records come before its ``ACK_ADD``,
  ``ACK_MODIFY`` or ``REJECT``, in its epoch.
* Records and deltas are on separate streams, and no order between them is
  given.
* Messages on different instruments are processed in parallel, and their
  records may interleave in any way.
* Two adds that race for the last free level, bucket or order-ID entry are
  served in no set order.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. Reads and writes
to an unmapped address, writes to a read-only register, and writes of an
invalid table value get ``SLVERR`` and change nothing. Byte strobes are
honoured for read-write registers. The AW and W channels are independent and
either may arrive first. The C header ``include/ldw_regs.h`` gives the same
map.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Contents
   * - 0x0000
     - ``ID``
     - RO
     - 0x4C445701
     - Block identifier
   * - 0x0004
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``COMMIT``: write 1 to request an epoch commit, reads 1 while
       it is pending. Bit 1 ``COUNTER_CLEAR``: write 1 to clear every counter
       from 0x0200 up, reads 0
   * - 0x0008
     - ``STATUS``
     - RO
     - 0
     - Bit 0 ``CLEAR_DONE``, bit 1 ``COMMIT_PENDING``, bit 2 ``OID_LOST``
       (sticky until reset), bit 3 ``ERRLOG_OVERFLOW`` (stays set until
       ``INT_STATUS.ERRLOG_OVERFLOW`` is cleared), bit 4
       ``SHARED_FAULT`` (sticky until reset)
   * - 0x000C
     - ``EPOCH``
     - RO
     - 0
     - Active epoch in bits 7:0
   * - 0x0010
     - ``INT_STATUS``
     - W1C
     - 0
     - Bit 0 ``ECC_UNCORRECTABLE``, bit 1 ``ECC_CORRECTED``, bit 2
       ``SEQ_GAP``, bit 3 ``FRAMING``, bit 4 ``ERRLOG_OVERFLOW``, bit 5
       ``OID_LOST``, bit 6 ``SHARED_FAULT``
   * - 0x0014
     - ``INT_ENABLE``
     - RW
     - 0
     - Same bits. ``irq_error`` is high when a bit is set in both
       ``INT_STATUS`` and ``INT_ENABLE``, from the cycle after
       ``INT_STATUS`` changes
   * - 0x0018
     - ``GENERATION``
     - RO
     - 0
     - Mass-cancel generation
   * - 0x001C
     - ``LAST_SEQ_LO``
     - RO
     - 0
     - Last accepted sequence number, bits 31:0
   * - 0x0020
     - ``LAST_SEQ_HI``
     - RO
     - 0
     - Last accepted sequence number, bits 63:32
   * - 0x0030
     - ``REANCHOR_TARGET``
     - RW
     - 0
     - Bits 7:0 instrument, bit 8 side. A write that names an instrument at
       or above ``INSTR_COUNT`` gets ``SLVERR`` and changes nothing
   * - 0x0034
     - ``REANCHOR_PRICE``
     - RW
     - 0
     - New anchor
   * - 0x0038
     - ``REANCHOR_CTRL``
     - RW
     - 0
     - Write bit 0 ``GO`` to start (``SLVERR`` while busy). Reads: bit 0
       ``BUSY``, bit 1 ``DONE`` (cleared by ``GO``), bits 6:4 ``RESULT``
       (1 applied, 2 refused as not halted, also when an order lies outside
       the new band, 3 refused as out of band, 4 fault in the dispatch
       payload store)
   * - 0x0040
     - ``ERRLOG_COUNT``
     - RO
     - 0
     - Entries held, up to 16
   * - 0x0044
     - ``ERRLOG_DATA0``
     - RO
     - 0
     - Oldest entry: bits 7:0 kind (1 ECC corrected, 2 ECC uncorrectable,
       3 sequence gap, 4 framing, 5 background loss), bits 15:8 RAM ID, bits
       23:16 instrument, bit 24 instrument valid (clear for a gap or
       framing entry). 0 when empty
   * - 0x0048
     - ``ERRLOG_DATA1``
     - RO
     - 0
     - Oldest entry: RAM address, or for a gap bits 31:0 of the sequence
       number of the message that showed the gap
   * - 0x004C
     - ``ERRLOG_POP``
     - WO
     - n/a
     - Any write drops the oldest entry. A read returns 0
   * - 0x0050
     - ``LOST_BUCKETS``
     - RO
     - 0
     - Buckets cut off a level's chain or the free list behind a link word
       that does not decode, and buckets of a level record that a recovery
       could not follow. Saturates at 0xFFFFFFFF and is cleared only by reset
   * - 0x0054
     - ``LOST_ORDERS``
     - RO
     - 0
     - Orders that left the book without a record during mass-cancel removal,
       compaction or a recovery. Saturates at 0xFFFFFFFF and is cleared only
       by reset
   * - 0x0058
     - ``LOST_OID_ENTRIES``
     - RO
     - 0
     - Order-ID entries written back invalid. Saturates at 0xFFFFFFFF and
       is cleared only by reset
   * - 0x005C
     - ``LOST_LEVELS``
     - RO
     - 0
     - Level records whose identity was lost, and level free-stack entries
       that did not decode. Saturates at 0xFFFFFFFF and is cleared only by
       reset
   * - 0x0100 + 4k
     - ``FAULT_HALT[k]``
     - W1C
     - 0
     - Bit j is the fault halt of instrument 32k + j, for k from 0 to 7.
       While a recovery mass cancel is open, a write that would clear a set
       bit gets ``SLVERR`` and changes nothing, whichever instruments the
       recovery covers
   * - 0x0200
     - ``CNT_MSG_ADD``
     - RO
     - 0
     - Add messages received (framed, valid type)
   * - 0x0204
     - ``CNT_MSG_CANCEL``
     - RO
     - 0
     - Cancel messages received
   * - 0x0208
     - ``CNT_MSG_MODIFY``
     - RO
     - 0
     - Modify messages received
   * - 0x020C
     - ``CNT_MSG_MASS_CANCEL``
     - RO
     - 0
     - Mass-cancel messages received
   * - 0x0210
     - ``CNT_TRADES``
     - RO
     - 0
     - ``TRADE`` records sent
   * - 0x0214
     - ``CNT_SEQ_GAPS``
     - RO
     - 0
     - Sequence gaps
   * - 0x0218
     - ``CNT_FRAMING``
     - RO
     - 0
     - Framing errors
   * - 0x021C
     - ``CNT_MASS_REMOVED``
     - RO
     - 0
     - ``MASS_CANCEL`` records sent
   * - 0x0220
     - ``CNT_ACKS``
     - RO
     - 0
     - ``ACK_ADD`` records sent
   * - 0x0280 + 4c
     - ``CNT_REJECT[c]``
     - RO
     - 0
     - ``REJECT`` records with code c, for c from 0 to 31
   * - 0x0300 + 4p
     - ``CNT_STP[p]``
     - RO
     - 0
     - ``STP`` records with policy p, for p from 0 to 7
   * - 0x0380 + 4r
     - ``CNT_ECC_CORRECTED[r]``
     - RO
     - 0
     - Corrected errors in RAM r, for r from 0 to 15
   * - 0x03C0 + 4r
     - ``CNT_ECC_UNCORRECTABLE[r]``
     - RO
     - 0
     - Uncorrectable errors in RAM r
   * - 0x1000 + 4i
     - ``INST_SHADOW[i]``
     - RW
     - 0
     - Bits 1:0 state (0 open, 1 halted, 2 closed), bits 3:2 scope (0
       participant, 1 firm, 2 STP group). A value of 3 in either field gets
       ``SLVERR``
   * - 0x1400 + 4i
     - ``INST_ACTIVE[i]``
     - RO
     - 0
     - Active copy, same layout
   * - 0x2000 + 4p
     - ``PART_SHADOW[p]``
     - RW
     - 0x3
     - Bit 0 valid, bits 3:1 default policy (1 to 5; any other value gets
       ``SLVERR``)
   * - 0x3000 + 4p
     - ``PART_ACTIVE[p]``
     - RO
     - 0x3
     - Active copy, same layout

Table registers exist for i below ``INSTR_COUNT`` and p below ``PART_COUNT``,
and higher indices are unmapped. Counters from 0x0200 up are 32 bits and
wrap. Every one of them counts at the report output, at ingress or at an ECC
event, so a record is counted when it is sent and a message when its last
beat is taken. The count lags the event by a few cycles. A counter includes a record, a
message, a framing error or a sequence gap from the third cycle after it,
and an ECC event from the second cycle after it. A read whose AR handshake
is in that cycle or later returns it. The four loss counters at 0x0050 to
0x005C saturate instead, and only a reset clears them.

``COUNTER_CLEAR`` takes effect in the cycle before ``s_axil_bvalid`` is
asserted for its write. Events still on their way to a counter at that point
are dropped with the counts. These are the records sent in the three cycles
before it, the messages, framing errors and sequence gaps of the second and
third cycles before it, and the ECC events of that cycle and the one before.
A record sent in the clear's own cycle, and a message, framing error or gap
of the cycle before it, are counted. For
example, when nothing is sent while the write is answered, every counter
reads 0 afterwards and counts from the next event on.

RAM identifiers in the error log and the ECC counters are 1 order-ID entry,
2 order-ID delete queue, 3 level hash, 4 level pool, 5 level bitmap, 6 level
free list, 7 bucket link, 8 bucket attribute, 9 bucket status, 10 reserved
(the report FIFOs are flops, so nothing reports it), 11 level side state
(summary, best and worst price, anchor), 12 dispatch payload and 13 level
record identity (RAM 4 then names the record's body). The dispatch
payload store logs one event per slot read, kind 2 when either of the slot's
two words is uncorrectable and kind 1 otherwise, counted once. The address
is the RAM row, except for the order-ID entry RAMs, where bits 15:14 give the
entry position within the row and bits 13:0 the row (the way is not logged),
for the order-ID delete queue, where bit 0 gives the bank and the bits above it
the row in that bank (row 8 of bank 1 is logged as 17), and for the level
hash, where the top bit above the set index gives the bank.
