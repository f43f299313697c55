Architecture
============

Ephraim-DMC runs on one clock (``clk``, 600 MHz) with four DRAM clocks per
cycle, and one active-low asynchronous reset released through
``eph_reset_sync``. The top module ``eph_dmc`` instantiates eleven units.
Every unit takes the configuration struct ``eph_cfg_t CFG`` from ``eph_pkg``
and its request and response structs as type parameters, so the formal
harnesses build the same RTL with 3 streams and small widths. The ports and
the behaviour seen at them are specified in the interface document. This
document describes how the block meets them.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Unit
     - Module
     - Contents
   * - stream ingress
     - ``eph_ingress``
     - eight lanes, each a 64-record FIFO, order check, loss episode and
       marker, holding register, merge bound
   * - timestamp merger
     - ``eph_merger``
     - tree of 2-way merge nodes, one record per cycle
   * - trace buffer manager
     - ``eph_trace_buffer``
     - pairing, circular addressing, trigger and post-trigger accounting,
       capture tags, committed pointer
   * - AXI4 host port
     - ``eph_axi_port``
     - handshakes, chunking, W line assembly, B and R ordering, error
       responses, latency measurement
   * - address map and queues
     - ``eph_addr_map``, ``eph_write_queue``, ``eph_read_queue``
     - XOR hashing, 64-entry write queue with its data buffer, 32-entry read
       queue, row-hit bits, forwarding lookup
   * - scheduler
     - ``eph_scheduler``
     - bank state table, ready stage, two select stages, issue, read and
       Write, Prep and Read modes, bank ownership, age cap
   * - timing engine
     - ``eph_timing_engine``, ``eph_timing_spacings``
     - bank, bank-group and rank timers, four-ACT window, slot placement,
       derived spacings, re-timing on a new timing set
   * - refresh and power
     - ``eph_refresh``, ``eph_power``
     - refresh debt in rounds, REFsb and REFab choice, postpone and pull-in,
       power-down and self-refresh states
   * - init and PHY update
     - ``eph_init_seq``
     - init table player, DFI init, PHY and controller update handshakes,
       quiesce
   * - data path
     - ``eph_data_path``
     - write data alignment to tCWL, read enables at tCL, read tag FIFO,
       32-slot return buffer
   * - registers
     - ``eph_regs``, ``eph_regs_file``, ``eph_regs_control``
     - APB registers, LOAD_TIMING checks, command decode, status, counters,
       interrupt
   * - scrub and fill (ECC build)
     - ``eph_scrub``, ``eph_fill``
     - walk over the scrub range, one line outstanding, skip, write-back and
       drop, zero fill through capture's insert port

Data flows from the streams through the ingress, the merger and the trace
buffer manager into the write queue. AXI writes enter the same write queue.
AXI reads are looked up in the write queue and then either copied from the
write data buffer or placed in the read queue. The scheduler picks commands
from both queues and from the refresh unit, places them through the timing
engine and drives the DFI command outputs. The data path moves write lines
from the write data buffer to the DFI and read data from the DFI into the
return buffer, from which the AXI port sends R beats. The data path reports
the last data phase of every write, which frees capture tags in the trace
buffer manager.

Capture path
------------

Ingress
~~~~~~~

Each lane writes accepted records into its 64 x 256 FIFO at up to one per
cycle. The order check compares a record's timestamp with the lane's previous
record and with the heartbeat registered in an earlier cycle. A lane in a
loss episode keeps the first and last dropped timestamps, the count, and the
OR of the dropped trigger flags. When the FIFO has 8 free slots it writes the
marker, and a record arriving in that cycle goes into the one-record holding
register, so the FIFO's single write port never sees two writes in a cycle.

The lane presents a bound to the merger: the head timestamp when the FIFO
holds a record, otherwise the latest heartbeat. The heartbeat is delayed by
the record write latency, so the bound never passes a record still on its way
into the FIFO. A pending marker caps the bound at the first dropped
timestamp. ARM (``capture_flush``) empties the FIFO, the holding register and
the episode, and keeps the heartbeat.

Each lane compares its FIFO count with ``fifo_depth - 8`` and the ingress
registers the OR of the eight results as ``capture_pressure`` for the
scheduler's mode machine.

Merger
~~~~~~

The merger is a tree of 2-way nodes, three levels for eight streams, with
lower stream indices in the left subtree. Each node has a two-entry output
buffer and moves at most one record per cycle. The left head leaves when the
right side holds a head with an equal or larger timestamp, or the right side
is empty and its bound is equal or larger. The right head leaves only when
the left head is strictly larger, or the left side is empty and its bound is
strictly larger. This is the order of a stable sort by (timestamp, stream
index).

A node whose output buffer is empty presents the minimum of its children's
bounds and of any record it holds, registered before it reaches the parent.
Bounds never decrease, so a bound one cycle old is still a valid lower bound,
and registering it keeps each level to one 64-bit compare. The invariant is
that no subtree's presented bound exceeds the timestamp of a record that can
still leave it. A flush empties every node buffer and keeps the bounds.

Trace buffer manager
~~~~~~~~~~~~~~~~~~~~

The manager counts records from ARM, pairs them into bursts and hands each
burst to the write queue with its 512-bit line, burst address and an 8-bit
capture tag (the burst's sequence number modulo 256). The address advances by
one burst and wraps at ``base + size`` by compare and reload, without
division. The trigger search, FORCE_TRIGGER latch and post-trigger count
follow the interface document. At stop, a held single record is written as a
half burst.

Completions arrive in DFI order, which differs from tag order because the
scheduler reorders writes. They are matched to bursts by tag, never by write
queue entry, because an entry is freed when its data is read for the DFI and
can hold another write by the time the last data phase leaves. The capture
tag is 8 bits, the burst's sequence number modulo 256. A 256-bit bitmap,
indexed by tag, records completed bursts, and the committed burst count
advances over set bits from its current position, one bit a cycle, clearing
each. Completions come at most one every two cycles, so the pointer keeps up.
A burst is handed to the queue only while its sequence number is less than
256 ahead of the committed count, so two bursts in flight never share a tag.

The window is four times the write queue depth, so it bounds the pointer's
bookkeeping and not capture's progress. With 64 queue entries, the window
fills only when one capture write waits while 192 younger ones complete,
about 580 cycles at the zero-loss rate, and the capture age cap (below)
issues that write long before. ARM waits for every capture write of the
previous capture, then clears the bitmap.

Host path
---------

AXI port
~~~~~~~~

The port checks each AW and AR for the error cases, splits accepted bursts
into chunks in beat order, and assembles W beats into 512-bit lines with a
64-bit byte mask. Write chunks go to the write queue. B is queued when a
burst's last chunk has been inserted and is sent in AW order. Each read
chunk is given a return buffer slot in AR order before it is looked up, and R
beats are sent from the slots in that order. Error bursts take the same B and
R order paths with no queue access. Latency is measured from the AR handshake
to the burst's first R valid.

Write queue
~~~~~~~~~~~

The write queue has 64 entries. Each holds the burst address, decoded bank
and row, byte mask, source (capture tag or AXI), row-hit bit, age, a pin
count, and a line in the 64 x 512 write data buffer. Capture and AXI share
one insert per cycle and alternate when both wait. An entry records, in its
row of the age matrix, which entries are older. A write whose burst address
matches an older unissued write is not pending until that write issues, so
writes to one address issue in insert order. An entry is freed in the cycle
after its data has been read for the DFI, once its pin count is zero. The
free is registered to keep the data read path and the insert pick in
separate cycles.

Every entry of either queue counts its age in cycles from insert. It is
urgent at ``age_cap``. A capture write is also marked at ``capture_age_cap``,
which is far below ``age_cap``, and goes first among writes, so the
oldest capture write cannot hold the tag window and the
write queue drains before the stream FIFOs lose their headroom. The per-entry
insert pick, age counter, urgent and due flags and row-hit update are one
module (``eph_queue_status``) shared by both queues.

The write queue also reports ``capture_index_busy``, the bank indices that
hold a queued capture write, for the refresh unit.

Read queue and forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~

The read queue has 32 entries. At insert, each chunk is looked up in the
write queue for the youngest unissued write to its burst address.

* No match: the chunk enters the read queue, pending.
* Full-mask match: the entry's pin count is incremented, the line is copied
  from the write data buffer into the chunk's return slot, and the pin count
  is decremented after the copy. The chunk never enters the read queue.
* Partial match: the chunk enters the read queue blocked on that one entry
  and is unblocked on that entry's column issue.

Writes to one address issue in order, so a later write to the same address
cannot extend the block. A blocked read counts neither as urgent nor as
waiting when the scheduler chooses its mode. Two cases that fall on one
clock edge are resolved as follows. A lookup in the cycle in which the matched
write issues treats the write as issued: a partial match enters pending, and
a full-mask match pins the entry on the same edge, so the entry is not freed.
Several reads may pin one entry, which is why the pin is a count.

Scheduling
----------

Rules
~~~~~

Each queue entry keeps a row-hit bit. When an ACT or PRE is issued, every
entry of that bank updates its bit on the same edge, and an insert in that
cycle sees the new state. The scheduler owns the bank state table. It issues
at most one column command and one row command per cycle, in different
slots, following FR-FCFS ("FR-FCFS Explained", section "FR-FCFS in one
line"):

1. Column commands go to row hits of the current mode's queue, oldest first.
2. Row commands go to the oldest request whose ACT or PRE is legal. A PRE is
   taken only when no request of the current mode hits the bank's open row.
   Hits of the other mode do not hold a row open.
3. A bank has at most one owner (below). An owned bank takes column commands
   only while its owner hits the open row, and its PRE and ACT go only to
   the owner.
4. A request that has waited ``age_cap`` cycles is urgent. The urgent
   request accepted first, of both queues, owns its bank and goes first
   among column and row commands. A capture write that has waited ``capture_age_cap`` cycles goes
   first among writes, but owns nothing and switches no mode.
5. No ACT goes to a bank whose refresh has been requested, and column
   candidates of a bank index whose refresh is urgent are masked from the
   ready stage on.

Row commands for the other mode's requests may be issued to banks that the
current mode does not use.

Bank ownership
~~~~~~~~~~~~~~

A bank's owner is, in this order:

1. the urgent owner, which is the urgent request of either queue accepted
   first, if it addresses the bank,
2. the read batch, in the Prep and Read states, if a batch read addresses
   the bank,
3. nobody, and rules 1 and 2 decide.

The urgent owner is found in two registered steps: each queue's age matrix
gives its oldest urgent entry that is still pending, and an order matrix
across the queues tells which of the two was accepted first. The earlier
one is the owner, and a read wins when both were accepted in the same
cycle. The age counters cannot decide this, because they saturate at 4,095
and no limit is set on a request's wait.

The order matrix holds one bit for each pair of a read entry and a write
entry, set when the read was accepted after the write. An entry's first
occupied cycle is the only one in which its age is zero, so in that cycle
a new read's row copies which write entries have a non-zero age, and a new
write clears its column. The bit of the two oldest urgent entries is then
read by their one-hot selects. The owner's bank, row and queue are
registered, so the owner is two cycles
behind the queues, which matters little for a request that has waited
``age_cap`` cycles. An owner whose bank is open on another row gets its PRE
at once, without waiting for hits of either mode.

The batch owns its banks as a group. In a bank owned by the batch, column
commands go on while some batch read hits the open row, the PRE waits until
none does, and the PRE and ACT then go to the oldest batch read of the
bank. In Prep the batch does not own a bank whose open row a pending write
hits (the write hits are taken a cycle old), so capture's own banks keep
taking writes until Read, and only the batch's other rows are opened ahead.
In Read the batch owns every bank that a batch read addresses, and the
capture rows in them are closed then, while no write could use them. A
batch of random reads addresses about five of capture's eight banks when the
read queue is full, and closing them in Prep stopped capture writes in those
bank groups for the whole of Prep.

Modes
~~~~~

The mode is an explicit state machine with three states. Write and Read name
the queue whose row hits take column commands. Prep is a write state in
which a read batch has been formed and its rows are opened, so that the
read phase starts with hits.

A ready hit is a pending request, not blocked, whose bank is open on its row,
that its bank's owner allows, and whose bank index has no urgent refresh.
``switch_ok`` is true once the column mode has issued a column command since
it last switched, once it has gone ``ModeIdleCycles`` cycles without one since
that switch, and while the current queue has no pending request. Cycles in
which ``hold`` is asserted are not counted. A blocked read (partial
forwarding) counts neither as waiting nor as due.

The machine uses five conditions and one state bit, computed from
registered summaries:

* ``read_due``: an unblocked read has waited ``batch_time`` cycles, or
  ``batch_count`` unblocked reads wait, or a read cut from a batch waits,
  or a PHY update is being prepared and its read phase is wanted (below).
* ``admit``: the capture room covers a phase of at least ``batch_min``
  reads and the fullest stream FIFO has its headroom (Read phase
  admission, below).
* ``capture_critical``: the ingress reports pressure, or the write queue
  holds at least ``wm_high`` entries while ``late_batch`` is clear.
* ``urgent_other``: the urgent owner belongs to the other queue and is a
  ready hit.
* ``read_late``: an eligible host read has waited ``LateAge`` (866)
  cycles.
* ``late_batch``: a register, set in the cycle after a batch read has
  waited ``LateAge`` cycles or after U has taken the mode to Read, and
  cleared when the batch is dropped or has no read left.

The ingress reports pressure when any stream FIFO holds at least
``fifo_depth - 8`` records. Records are lost in the stream FIFOs, not in the
write queue, and the write queue level alone cannot show a FIFO that fills
because the tag window, rather than the queue, holds the trace buffer back.

.. list-table:: Mode transitions
   :header-rows: 1
   :widths: 10 10 14 66

   * - From
     - To
     - Name
     - Condition
   * - Write
     - Prep
     - P1 due
     - ``read_due`` and ``admit``. The batch is the oldest unblocked
       reads that the room covers (Read phase admission).
   * - Write
     - Read
     - W3 drained
     - no write pending and a read ready hit. The batch is formed as at P1.
   * - Write
     - Read
     - W4 starved
     - no WR for ``ModeIdleCycles`` (16) cycles and a read ready hit. The
       batch is formed as at P1.
   * - Prep
     - Read
     - P2 open
     - every bank the batch owns is open on the row of one of its batch
       reads, or Prep has lasted ``PrepLimit`` (64) cycles without ``hold``,
       or no write is pending, or ``late_batch``
   * - Prep
     - Write
     - P3 abort
     - ``capture_critical``, or ``batch_any`` low. The batch is dropped.
       The batch bits show in the first Prep cycle and only shrink there,
       so a batch that is empty or loses its last read to a REFsb ends Prep
       at once.
   * - Read
     - Write
     - R2 batch done
     - no batch read left and a write ready hit
   * - Read
     - Write
     - R3 capture
     - ``capture_critical`` and a write ready hit
   * - any
     - other mode
     - U urgent
     - ``urgent_other``. From Write or Prep to Read a batch is formed as at
       W3.
   * - Write
     - Read
     - W5 late
     - ``read_late``, no stream FIFO reports pressure, the update state is
       not Done, and the last W5 phase returned to Write at least
       ``LateGap`` (306) cycles ago. The batch is formed as at W3, and a
       read held out by the chain limit may join it (below).

Every transition out of Write, Prep or Read except P1 and P3 also needs
``switch_ok``. P1 and P3 do not switch the column mode. The machine is held
while ``hold`` is asserted and while the urgent owner belongs to the current
mode and is a ready hit. No transition fires while it is held. A read
leaves the batch when its RD issues. The batch is a bit per read entry, set
at batch formation and cleared at RD issue or when the batch is dropped.
Every transition into Write (P3, R2, R3 and U) drops the batch, so a
batch bit is never set while the mode is Write. A host read left in the
batch becomes a cut read. The scrub read's bit is cleared without making
it a cut read, so it waits under its own rules (Scrubbing). When several
transitions hold, the first row of the table names the one taken and
counted.

Read has no exit for a drained read queue. A batch bit is set only for a
pending read and is cleared at the latest at its RD, so a batch read is a
pending read, and R2 holds in every cycle in which no read is pending and a
write is a ready hit. The former exit R4 (no read pending and a write ready
hit) therefore never fired, and it is removed. The mode proof assumes that
``batch_any`` implies ``read_any``, and ``eph_sched_mode`` asserts the same
fact on the built summaries, so the assumption is checked in every
top-level test.

The idle limit in ``switch_ok`` is needed because a phase may be unable to
issue at all. In Prep the batch can own the banks of every pending write,
in Read an urgent write can own the bank of every pending read, open on
another row, and in Write an urgent read can close the bank of every
pending write. ``ModeIdleCycles`` is the limit at which W4 already counts a
write phase as starved, and it keeps the scheduler's idle bound
(``ModeIdleCycles`` + 8 cycles).

The machine keeps the following bounds, counted in cycles without ``hold``
and without any assumption on when the rest of the scheduler issues:

* Switch rule: the column mode never switches twice within
  ``ModeIdleCycles`` cycles without a column command in between, except away
  from an empty queue.
* Read phase: a due read phase that is admitted leaves Write in the next
  cycle unless the machine is held.
* Prep: Prep ends by P2 or P3 in the first cycle in which the machine is
  not held after ``PrepLimit`` cycles in Prep without ``hold``, and by P3
  in the cycle after one in which it is not held with no batch read.
* Capture: Read with ``capture_critical`` and a write ready hit returns to
  Write in the first cycle in which the machine is not held and
  ``switch_ok`` is true, so within ``ModeIdleCycles`` + 1 cycles. While
  ``late_batch`` is set, only pressure counts as ``capture_critical``.
* Urgent: an urgent write that is a ready hit in Read takes the machine to
  Write within ``ModeIdleCycles`` + 1 cycles. An urgent read that is a
  ready hit in Write or Prep takes it to Read within ``ModeIdleCycles`` + 1
  cycles unless P1 or P3 fires in that time. The urgent owner then issues
  first in the new mode, because it owns its bank and is a ready hit.
* Late read: with ``read_late`` in Write, no FIFO pressure, the update
  state not Done and ``LateGap`` passed since the last W5 phase, or with
  ``late_batch`` in Prep, the machine reaches Read within
  ``ModeIdleCycles`` + 1 cycles.
* Late batch: while ``late_batch`` is set in Prep or Read, the machine
  returns to Write only by P3 or R3 on FIFO pressure, by U, or by R2
  once the batch has no read left.

Prep keeps issuing writes to every bank that the batch does not own, so the
time spent opening the batch's rows costs the bus little. ``PrepLimit``
covers the slowest opening in a bank that capture has just written: write
recovery from the last WR (``tCWL + 8 + tWR``, 118 clocks), then tRP and
tRCD (78 clocks), 49 cycles with the reset timing set, plus the tFAW
spacing of the batch's ACTs that is not hidden behind it.

Read does not end while batch reads wait and no write is a ready hit, so
a read phase that meets a refresh of capture's bank index serves reads for
the whole refresh. There is no idle exit from Read while batch reads
remain (the previous exit R5), because two or three batch reads often
address one bank on different rows, and each link of such
a chain waits tRTP, tRP and tRCD (24 cycles) for its row. Ending the phase
there would leave the last reads of the chain for the next read phase. The
DFI can therefore carry no command for up to tRP + tRFCsb + tRCD while a
batch read waits for a refresh of its index, and the idle bound below is not
claimed then. The same holds while a batch read that hits its row waits for
the column spacing of an earlier RD or WR, up to 255 clocks (64 cycles).

The urgent owner is a starvation guard. ``age_cap`` is above the read
latency bound under the zero-loss load, so U does not fire there. Outside
that load a read at ``age_cap`` is served with a whole batch. U sets
``late_batch``, so the write queue level does not cut the batch even where
``age_cap`` is programmed below ``LateAge``, and one read a phase cannot
become the steady state. FIFO pressure still cuts it.

W5 is the host read bound's own guard. Admission waits for capture room,
and after stalls that follow each other (an update, then an urgent REFsb
of capture's index, then a phase cut by R3) the room can stay closed for
more than 600 cycles while the merger refills the write queue as fast as
it drains. A read that has waited ``LateAge`` cycles is therefore served
by a phase that does not wait for room. W5 takes every eligible read, so
the late read is among the oldest of its batch. ``read_late`` is
registered from a compare of each host entry's age with ``LateAge``, and
the scrub read never sets it. The same per-entry late bit, ANDed with the
batch bit, sets ``late_batch``.

A read can also turn late inside an ordinary batch, either in Prep after a
P1 taken a cycle before ``read_late`` was registered, or in Read. P2 then
ends Prep at once, and ``late_batch`` takes the write queue level out of
``capture_critical`` until the batch is done, so neither P3 nor R3 cuts the
batch at ``wm_high``. FIFO pressure still ends every phase, late or not,
because it is the last guard against record loss. A late read cut by
pressure is outside the host read bound. ``late_batch`` stays set for the
whole batch and not only until the late reads issue, so that no read
eligible at the batch's formation is cut at ``wm_high`` and turns late
just after the phase.

A read held out of a W5 batch by the chain limit alone (chain position 3,
with its three older reads to other rows of the bank all in the batch) is
marked at the formation when the write queue then holds at most
``wm_high`` - 8 (56) entries, and joins the batch in the cycle after its position
falls to 2, which is when the first of those reads has its RD. It is then
the fourth link of the chain, and its RD comes at most 53 + 3 x 24 = 125
cycles after the switch. It is younger than each of its three older reads
by at least 48 cycles at the test's read rate, and so younger than the late
read that formed the phase, so it has its first beat at most
891 - 48 + 125 + 26 + 6 = 1,000 cycles after its AR. Only the marked reads
join, at most one a bank, so the W5 stop is at most 125 + 5 = 130 cycles,
44 bursts, from a backlog of at most 56 bursts. A W5 phase formed above
56 marks nothing and stops capture for at most 101 + 5 = 106 cycles,
36 bursts. A read at chain position 3 of such a phase, and a read at chain
position 4 or more, which needs five pending reads to different rows of
one bank, stay outside the bound.

``LateGap`` keeps W5 phases apart. A read kept out of a W5 batch that did
not join becomes eligible, and already late, as soon as W5 has served the
older reads of its bank. Without the gap a second W5 would follow about 5
cycles later and stop capture again from a backlog of 108 bursts. The gap
is the largest W5 phase's cost (44 bursts) drained at 0.144 burst a cycle, 306
cycles, and it is counted from the return to Write that ends a phase formed
by W5. Only reads outside the bound (chain position 3 of a W5 phase formed
above 56, position 4 or more, blocked or cut by pressure) can be late in that time, because every other read that
was eligible or marked at the W5 formation was in its batch.

``LateAge`` is derived under Host read latency (Budgets), and the cost of
W5 to capture is a row of the loss budget.

The proof in ``formal/sched_mode`` covers the mode machine alone at 4 reads
and 4 writes, unbounded, with the ready-stage summaries, the per-entry late
bits and column commands as free inputs, kept consistent with each other.
``own_busy`` is free in every cycle, whatever the update state and the
mode, and ``LateGap`` is shortened to 20 cycles. It proves the bounds above,
that a read phase starts only when it is admitted or a read is late, that no
phase is admitted for fewer than ``batch_min`` reads of room, that a cut read
makes the next phase due, that two W5 phases are at least ``LateGap`` cycles
apart, that an update's phase is admitted only against the update's room,
and that an update's drain is never reported in Prep or while a read phase
has reads left. For the REFsb of capture's index it proves that no P1 is
taken while ``own_busy`` is high except the update's at ``UpdateForce``,
that Drain moves to Phase exactly on a batch that the update's room covers
with ``own_busy`` low or on that forced P1, that Drain never moves to Done
while ``own_busy`` is high or in a cycle that forms a batch, and that
``update_open`` is high exactly in Drain until its first batch. Without R4,
Read returns to Write only by R2, R3 or U, with a write ready hit and
either no batch read left, ``capture_critical`` or an urgent write, Prep
returns only by P3, and ``mode_exit`` never holds the former code of R4.

Read phase admission
~~~~~~~~~~~~~~~~~~~~

A read phase stops capture writes from the last WR before Read to the first
WR after it, so it is admitted against the room that capture has for it.
Its cost in bursts is what capture adds meanwhile at the zero-loss rate of
one burst every 3 cycles. The stop of a phase of ``n`` reads is

::

   stop(n) = max(20 + 2 n, floor) cycles, floor 78 in the common case
   cost(n) = ceil(stop(n) / 3) bursts
   room    = wm_high - write_count - 5
   fit     = 0 if 3 room < floor, else min(rq_depth, floor((3 room - 20) / 2))

The first term is the write-to-read turnaround seen from the DFI (the last
WR leaves 4 cycles after the switch, the first RD follows 70 clocks later,
20.5 cycles after the switch), one RD every 2 cycles, and the R2 decision
with the first WR's pick, 5 cycles after the last RD, less the 4 cycles of
the last WR. The second term is a batch read in a bank where capture holds
a row: its RD waits for write recovery from a WR issued as Read starts,
then tRP and tRCD (196 clocks, 49 cycles, first RD at 53), and a second
read of the bank one chain link (24 cycles) later, at 77. Deeper chains
raise the second term (below). The reserve of 5 bursts
covers one stream burst of 8 records above the average rate (4 bursts) and
the two cycles by which ``fit`` lags the write count. Prep is not in the
cost, because capture keeps writing to the bank groups that the batch does
not own, and the budget counts Prep as neither drain nor fill. ``room`` is
registered, and ``fit`` is registered from it in the next cycle (an add of
``room`` and ``room`` shifted, a constant, a compare and a shift), so no
stage holds more than one add.

A due phase is admitted (``admit``) when ``fit`` is at least ``batch_min``,
no stream FIFO reports pressure, the fullest stream FIFO has at least
``read_headroom`` free records, no due or cut read waits in a bank
index with a REFsb requested, and no REFsb of capture's index is requested
(``own_busy``, below). Each ingress lane compares its fill
with ``fifo_depth`` - ``read_headroom``, and the ingress registers the OR
of the lanes (``capture_headroom_low``). The headroom check stops a phase
while the merger is still catching up after a stall, because the records
held beyond the skew then reach the write queue at up to half a burst a
cycle, faster than the cost assumes.

The batch is formed from the eligible reads. A read is eligible when it is
pending and unblocked, has been in the queue for at least one cycle, has
fewer than three older pending reads to other rows of its bank, and its
bank index has no REFsb requested that keeps its reads out
(``ref_soft_index``). At P1 the batch is the oldest
``min(waiting, fit)`` eligible reads, so a room that covers only part of
the waiting reads gives a shorter phase of the oldest, never one shorter
than ``batch_min``. W3, W4 and U take every eligible read. Each read
entry's rank is the number of older pending reads, a popcount of its
age-matrix row, and a read is taken when its rank is below the phase size.
Its chain position is the number of older pending reads to other rows of
its bank, a popcount of its age-matrix row masked by a bank and row
compare.
Ranks, positions and the exclusions are registered, so they are at most
one cycle old. An entry freed in that cycle can only make younger values
too high, so a batch may be short by the reads freed then but never takes a
younger read ahead of an older one, and a new entry is kept out for its
first cycle, until its values are valid. A read left out by the chain limit or
the REFsb rule heads a later batch, because it stays older than every read
that arrives after it.

A chain in a bank adds one link (24 cycles) per position, so the stop has
a floor set by the deepest eligible chain:

::

   floor = max(53 + 24 c + 1, 21 + 24 o)
   stop(n) = max(20 + 2 n, floor)

where ``c`` is the deepest chain position (0 to 2) among eligible reads in
banks where a pending write hits the open row, and ``o`` the deepest among
the others. The two maxima are registered, and the floor's cost in bursts
(18, 26 or 34, or 7, 15 or 23) is taken from a small table. ``fit`` is then
zero while ``room`` is below the floor's cost, so a batch with a deep chain
in capture's banks waits for more room instead of overrunning its cost.
The formula above with the floor at 78 is the common case of one link in a
capture bank.

``batch_min`` is the smallest phase that pays for its own stop at the
slowest measured drain (Budgets). A host read that was in a batch when R3,
P3 or U ended it, or that left the batch by the REFsb rule below, is a cut
read. While a cut read waits, ``read_due`` holds, and the cut read heads the
next batch. That phase still needs ``admit``, so it comes once the room
covers ``batch_min`` reads, not at once, which is what keeps one- and
two-read phases from following each other. Only W5 serves a cut read
without ``admit``, once it is late.

R3 ends a read phase on FIFO pressure or with the write queue at
``wm_high``. An admitted phase ends at most at ``wm_high`` - 5 unless it
runs longer than its cost, for example through capture bursts above the
reserve, so R3 is the backstop and not the normal end of a phase.

Refresh and update coordination
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The refresh unit takes from the scheduler the P1 pulse, whether a read
phase runs (the mode is Prep or Read), the bank indices
that hold a batch read (``batch_index``), the indices that hold a due or
cut read (``due_index``), the indices that hold any unblocked read
(``read_index``), whether an update is being prepared, whether the room
covers a REFsb of capture's index (``own_room``), and whether the present
cycle is a safe moment for it (``own_safe``, below). It returns
``own_busy`` while a REFsb of capture's index is requested. The masks are
ORs of registered per-entry bits and of the bank number that the ready
stage exports for each read entry. A refresh request is urgent when the
debt is at ``refresh_limit`` or when it is the REFsb of capture's own index
(Refresh). The urgent bit closes the index's banks regardless of hits and
masks its column candidates. A request of an index other than capture's at
the limit, and a forced request of capture's index, override the rules
below, and only these keep the reads of their index in batches. Every
other request, capture's own at the limit included, keeps the reads of its
index out of batches (``ref_soft_index``).

Each REFsb request is of one of four kinds, and the conditions that hold it
off depend on the kind of the request picked, never on the own-index state
alone. The table below is the whole set of exemptions, and the bullets that
follow give their reasons. The unit's signals are ``take_own`` (the
request picked is capture's index), ``own_forced`` (it is, from Forced) and
``limit_other`` (the debt is at the limit and the index is another).

.. list-table:: REFsb request kinds
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Request
     - Batch or due read in the index
     - Read phase
     - Update prepared
     - Near-late read
   * - another index, below the limit
     - holds
     - holds
     - holds if the index holds an unblocked read
     - holds
   * - another index, at the limit
     - no
     - no
     - no
     - no
   * - capture's index from Early, Window or Claim
     - holds
     - holds except two cycles after P1
     - holds except in Claim at the limit
     - holds
   * - capture's index from Forced
     - no
     - no
     - no
     - no

The own-index state can stay Forced for one cycle after the debt has left
the limit, when capture has moved on and the index it left closes the
round. The new round then lacks other indices below the limit, and they are
held as in the first row.

* A REFsb is not requested for an index in ``batch_index`` or
  ``due_index``, and while an update is being prepared not for an index in
  ``read_index``. The check is made at the request, so a REFsb once
  requested goes ahead and rule 5 holds for it.
* ``batch_index`` shows a new batch two cycles after it is formed, so a
  REFsb requested in the cycle of the P1 (or W3, W4 or U) decision or in
  the next one can meet a read of the new batch. A batch read whose index
  has a REFsb requested in ``ref_soft_index`` therefore leaves the batch
  at once and becomes a cut read. Because formation already leaves such
  reads out, this happens only in those two cycles.
* A due or cut read whose index has a REFsb requested meets a refresh
  requested before it fell due, or a refresh of the window above. While
  such a read waits, no phase is admitted until the REFsb is placed. The
  refresh then ends within 138 cycles of its request (Budgets), which is
  the refresh term of the latency budget. A read meets it only once,
  because its index is not refreshed again while the read is due.
* While a read phase runs (Prep or Read), no REFsb below the limit is
  requested, except capture's own just after P1 (below). A REFsb's PREs take
  the row command slot ahead of the batch's, and its ACT hold delays every
  ACT by up to 25 cycles (Refresh), which a phase's cost does not carry.
* No REFsb below the limit is requested, nor capture's own short of Forced,
  while an eligible host read has waited ``LateAge`` - ``LateLead`` (802)
  cycles (``read_near_late``). A REFsb's ACT hold ends at most 64 cycles
  (``LateLead``) after its request: the last WR to the index reaches the
  DFI within 3 cycles of the request, the last PRE follows it by at most
  135 clocks (34 cycles), and the hold ends at most 25 cycles after that
  PRE. A phase entered by W5, or by P2 on ``late_batch``, has no Prep to
  hide the hold in, and the hold would otherwise lengthen both the late
  read's wait and the W5 phase's stop by 25 cycles.
* The REFsb of capture's own index, taken when the round waits only for it,
  stops every capture write for 138 cycles (46 bursts). Its request follows
  the state machine under Refresh. Below ``refresh_limit`` - 1 it is taken
  only where it costs capture nothing extra: two cycles after a P1 whose
  room is at least 56 bursts (``own_room``) if the new batch holds no read
  of that index, or while no unblocked read is pending and the room is at
  least 46. From ``refresh_limit`` - 1 it is taken at the first safe moment
  (``own_safe``), which is a cycle in which all of the following hold:

  - the mode is Write, and ``room`` is at least 0, so the backlog is at most
    ``wm_high`` - 5 = 59 bursts,
  - no stream FIFO reports pressure or is short of ``read_headroom``,
  - no update is being prepared, or the debt is at the limit and the
    update is in Drain with no phase formed since its request
    (``update_open``),
  - capture's index is not in ``due_index``,
  - no host read, pending or blocked, has waited ``OwnAge`` (428) cycles
    (``read_old``).

  ``own_safe`` is registered, so it does not see a phase decided in its
  own cycle. Window therefore requests in two steps. The ``own_safe``
  cycle enters Claim, in which ``own_busy`` is already high but no
  request is raised, and the request follows in the next cycle only if
  the mode is still Write and, below the limit, no update is being
  prepared. A phase that left Write in the ``own_safe`` cycle sends the
  state back to Window, and no phase is decided in the claim cycle
  because ``own_busy`` holds admission. ``update_prepare`` rises in the
  cycle of ``dfi_phyupd_req``, so an update can begin in either cycle
  unseen by ``own_safe``, and Claim then returns to Window as well.

  While ``own_busy`` is high, no read phase is admitted (``admit`` is
  false) and the update's P1 waits unless ``UpdateForce`` has passed, so P1
  never meets the refresh. A P1 during it would count its Prep, in which
  capture cannot write, as neither fill nor drain, and an update's phase
  would then end 21 bursts above ``wm_low``. W3 and W4 may still serve reads
  of other indices during the refresh, which costs capture nothing while
  the refresh stops it anyway, but such a phase is never the update's
  phase, and the update's Drain does not end while ``own_busy`` is high.
  The REFsb therefore never meets the update's stop within the grant
  limit.
* At the limit, an index other than capture's is requested at once,
  whatever the masks, the mode and the read ages, and is urgent. It does
  not stop capture, and under the zero-loss load it is not expected,
  because it needs an index held off by due and batch reads for a whole
  tREFI. Capture's own index follows the state machine under Refresh: at
  the first ``own_safe`` cycle, and otherwise forced ``ForceLead`` cycles
  before the next tREFI tick. A forced request overrides all of the above,
  closes its banks regardless of hits and of the batch, and may hold a
  batch read until R3 cuts it. A refresh at the limit is not in the latency
  bound, and a forced one is not in the loss bound.

``OwnAge`` keeps a read from turning late between the REFsb of capture's
index and the return of the backlog to 72 bursts, the start from which the
loss budget lets a W5 phase run. From the request the refresh ends after
138 cycles at a backlog of at most 59 + 46 = 105 bursts, and a W3 or W4
phase run during it returns to Write at most 22 cycles later, at 112. The
drain from 112 to 72 takes 278 cycles at 0.144, so ``OwnAge`` is
866 - 138 - 22 - 278 = 428 cycles. The guard counts blocked reads and reads
held out by the chain limit too, because either can become eligible when
it is already late. Reads that arrive after the request are younger still.
Ordinary phases after the refresh need ``admit`` and start only from the
room, so they leave the backlog at 59 as before. A W5 phase after the
refresh that starts at 72 is above 56, so no read joins it and it ends at
108.

An own-index REFsb during an update's Drain is taken at the limit only,
and only before any phase of the Drain has formed. The phase under way at
the request runs to its end (171 cycles, at most 72 bursts), and the
backlog is then back at 59 within 90 cycles, so the request comes at most
261 cycles after the update's. Because no phase formed in between, the
update's drain then has the shape of one that follows a REFsb of capture's
index requested at the update (Update grant limit).

The earlier rule requested the REFsb of capture's index at P1 whatever the
batch held, and a batch read of that index then waited for the refresh
inside its own phase until R3 cut it. The rule before this one forced it
as soon as the debt reached the limit, whatever the backlog.

A PHY update runs three steps. Take r as the first cycle with
``dfi_phyupd_req`` high. The update unit raises ``update_prepare`` in cycle
r, and the mode unit's update state machine (states Idle, Drain, Phase and
Done) leaves Idle for Drain on the edge after r. A P1 decided in cycle r is
an ordinary phase, and no ordinary P1 is decided while ``update_prepare``
is high.

1. Drain. A read phase under way runs to its end as an ordinary phase.
   Write issues writes toward ``wm_low``.
2. The update's read phase. In Drain, the update's P1 is taken in Write
   when ``wm_low`` - ``write_count`` covers the cost of every eligible
   waiting read, so that the phase ends at or below ``wm_low``, or when
   ``UpdateForce`` cycles have passed since r, whatever the cost. Both
   take every eligible read. Drain then moves to Phase. With no unblocked read waiting and the
   write queue at or below ``wm_low``, Drain moves straight to Done.
   A batch formed in Drain by W3, W4 or W5 is the update's phase only while
   ``own_busy`` is low and ``wm_low`` - ``write_count`` covers its cost,
   which is the update's own P1 condition. Otherwise it is an ordinary
   phase and Drain continues, so the update's phase always ends at or
   below ``wm_low`` unless it is forced. Drain also moves to Done only while
   ``own_busy`` is low. ``update_open`` is high in Drain until the first
   batch forms in it.
3. Quiesce. Phase moves to Done when the mode returns to Write or the
   update's batch is done. In Done,
   ``update_drained`` is reported while the mode is Write, or Read with no
   unblocked read pending, and the write queue is at or below ``wm_low``.
   Done takes no further read phase. The update unit holds the scheduler
   at the first of ``update_drained`` and cycle r + ``phyupd_limit`` -
   ``QuiesceCycles``, and acknowledges once the bus is quiet. Every state
   returns to Idle when ``update_prepare`` falls.

``UpdateForce`` is ``phyupd_limit`` - ``UpdatePhaseCycles`` -
``QuiesceCycles`` (171 and 32). A ``phyupd_limit`` below their sum skips
the preparation, and the quiesce then starts at r, as in a power state or
while the init table plays, so no deadline is computed below zero.
Controller updates are quiesced at once. One that falls due while the
refresh debt is at the limit (``refresh_at_limit``) is not started until the
round is paid. Without this, an interval of one or two cycles would start
the next update as soon as the last one ended, the scheduler would almost
never run, and the round at the limit would miss its tick. The interval
count holds at due meanwhile. With the debt within the limit the wait is
at most one tREFI, because the round at the limit is paid before the next
tick, and that round meets at most the one controller update that was under
way when the debt reached the limit.

``phyupd_limit`` is the sum of the drain, update phase and quiesce terms
(Budgets). The quiesce falls in a read phase only at the deadline, and with
the phase under way ending at ``wm_high`` and the measured drain the
deadline comes after the update's phase has ended. This rule answers the
pipeline model's case of an update arriving in Write while P1 and P2 take a
full batch: that phase runs to its end, the drain follows, and the quiesce
waits for Write.

Observed signals
~~~~~~~~~~~~~~~~

The top-level testbench splits each host read's latency into the budget's
terms from the following signals, taken by hierarchical reference from
``eph_dmc``. Their names are kept stable.

.. list-table::
   :header-rows: 1
   :widths: 44 56

   * - Signal
     - Meaning
   * - ``u_scheduler.u_mode.mode``
     - mode state (``ModeWrite``, ``ModePrep``, ``ModeRead``)
   * - ``u_scheduler.u_mode.batch_form``
     - admission pulse, the batch bits are set on that edge
   * - ``u_scheduler.u_mode.batch_size``
     - in the cycle of an ordinary P1, the reads the room admits; all ones
       in every other cycle
   * - ``u_scheduler.u_mode.update_step``
     - update state: 0 Idle, 1 Drain, 2 Phase, 3 Done
   * - ``u_scheduler.u_candidates.batch``
     - batch bit per read queue entry
   * - ``u_scheduler.u_candidates.rq_addr``
     - decoded DRAM address per read queue entry, to match an entry to
       its AR
   * - ``u_refresh.ref_valid``, ``u_refresh.ref_req``
     - refresh requested, its index, all-bank bit and urgent bit
   * - ``u_refresh.own_state``
     - own-index refresh state (Wait, Early, Window, Claim, Forced,
       Busy), to count the requests made from Window (by way of Claim) and
       from Forced
   * - ``u_init_seq.u_phy_update.update_prepare``
     - an update is being prepared
   * - ``u_init_seq.u_phy_update.hold``
     - the scheduler is held for an update

Each cycle of a read's life, from its AR handshake to its first R beat,
goes to exactly one term, in this order of precedence: update while
``hold`` is high, refresh while a refresh of the read's index is requested
or running,
then wait to admission while its batch bit is clear, Prep while the mode
is Prep, Read until its RD is on the DFI, and RD to data after it. Every
return to Write drops the batch, so a read that a phase leaves behind
counts as waiting for admission until its next batch, and the Read term
holds only cycles in Read. The terms add up to the latency.

Pipeline
~~~~~~~~

The scheduler is a ready stage, three select stages and the DFI output
flops. A pick made from the ready stage of cycle ``c`` reaches the DFI in
cycle ``c + 4``, and the timing engine's readiness looks four cycles ahead,
so the look-ahead still equals the depth.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - ready
     - For each pending entry: its next command (column on a hit, PRE on
       another open row, ACT on a closed bank), and whether the timing
       engine's readiness for its bank, bank group and the rank allows that
       command in some slot of cycle ``c + 4``. Refresh masks and the
       ownership masks are applied here. It exports each read entry's bank
       number, from which the batch and index masks are built, so the bank
       is decoded once. As built, a batch bank's PRE and
       ACT go to any batch read of the bank in the owned class, and the age
       order in select 1 makes the oldest one win, so no per-bank search is
       made.
   * - select 1
     - Applies the in-flight masks, which are registered one cycle earlier
       from the commands in select 2, select 3 and on the DFI outputs:
       entries whose bank has a command in flight, and column candidates in
       the bank group of a column command in flight. Each age matrix then
       reduces its class to the oldest candidate of each bank group.
       As built, the masks are per entry, and each class keeps its highest
       priority candidates and reduces their age compare over blocks of 16
       entries by index instead of bank groups.
   * - select 2
     - Reduces the eight bank-group winners of each class to the oldest one,
       with an 8 x 8 age compare of the winners. As built, it ORs each
       entry's block results, which gives the oldest candidate of the class,
       muxes its fields, drops a pick that meets select 3's commands or that
       has no legal slot in its placement cycle (below), drops the column
       pick beside the urgent owner's PRE or ACT, and chooses the column
       command of the mode and the row command by power, refresh, urgent,
       owned, current order (select 3's priorities in the plan). The owned class holds the batch reads in their banks and
       the old capture writes. In Read an old capture write ranks as other
       against the reads, because it goes first among writes only.
   * - select 3
     - Applies the mode, urgent and refresh priorities, picks one column
       command and one row command, and asks the timing engine for the
       earliest legal slot of each. This is the exact check: it uses the
       exact timers and the bank state, so a pick made from stale readiness
       becomes a bubble and its request stays queued. The column command is
       placed first and the row command in the earliest legal slot whose
       clocks stay clear of it, except that the urgent owner's PRE or ACT is
       placed first when the owner changed after select 2 (below). A row
       command that meets the same cycle's column command in one of its
       banks becomes a bubble. The two
       commands and the NOP after each two-clock command are then placed and
       registered onto the DFI outputs.

The ready stage does not see the commands in the three stages behind it. The
masks in select 1 keep two commands for one bank, and two column commands for
one bank group, out of the pipeline. Select 2 drops a column command in the
bank group of select 3's column command, and a row command that meets select
3's commands in one of its banks.

Select 2 also drops every column command, ACT and REFsb whose earliest legal
clock falls after its placement cycle, two cycles later. The bound counts the
column commands and ACTs that the ready stage behind the pick has not seen:
the one in select 3, taken at slot 3 because its slot is not known yet, and
those on the DFI outputs and on the DFI a cycle earlier, at their slots. A
command in slot ``s``, ``g`` cycles before the placement cycle, leaves a legal
slot when ``s`` plus its spacing is at most ``4g + 3``. The spacings are:

* after a column command, tCCD_S, the turnaround in either direction and, on
  the two-rank build, the rank-switch spacing to the other rank,
* after an ACT of the same rank, tRRD_S, or tRRD_L for an ACT of the same
  bank group or a REFsb,
* after a REFsb of the same rank, the longer of tRRD_L and tREFSBRD.

Each ACT and REFsb spacing is raised to tFAW - 3 tRRD_S when that is longer,
because the fourth-last ACT of a rank lies at least 3 tRRD_S before the last.
The slot masks of each spacing are registered from the working set, and so
are the terms of the command a cycle earlier, so the drop adds no compare to
the select 2 path. Select 1 does not mask a pick that select 2 dropped, and
it picks the same request again in the next cycle, ahead of younger ones. The
urgent owner therefore does not lose its turn to a pick that select 3 could
not place.

A hold stops the pipeline at select 2. Select 2 passes nothing while
``hold`` is high, and select 3 places what it holds whether or not ``hold``
is high, because select 2 passed it in a cycle without the hold. A pick is
therefore never lost between select 2 and select 3, and a single cycle
without ``hold`` between two holds (``ctrlupd_interval`` 1) still issues the
pick of that cycle, in the first cycle of the next hold. Under a hold the
scheduler is quiet once select 3 and the DFI outputs are empty, which is at
most two cycles after the hold rises. The first pick after a hold is the
owner's, because no pick made during it was masked. Select 3's commands
in a held cycle count in the in-flight masks and in select 2's drops, as in
any other cycle.

The engine takes in a changed timing set for three cycles (``retiming``) and
places nothing in them, and select 2 passes nothing in them either. The pick
that select 2 passed in the cycle before the first of them is not placed,
and select 1 masks it for two cycles, from select 2's choice and then from
select 3. The ready stage reports nothing ready during the three cycles, and
the flush loads then keep every command waiting for up to tXS + 3 clocks,
so no younger request can be picked ahead of it while the mask lasts.

Select 2 passes no column command in a cycle in which either queue's row
pick is the urgent owner's PRE or ACT and is not dropped. Placed beside it,
a column command placed first could take the only legal slots of a PRE (2
and 3) or of a two-clock ACT (1 to 3), and select 1 would already mask the
owner while younger requests' row commands went ahead. Placed after it, the
column command could find no slot and be masked while younger column
commands went ahead. A dropped column pick is not masked, so its request is
picked again in the next cycle ahead of younger ones, at the cost of one
column slot for each row command of the owner. The owner's row pick is known
from a per-entry owner mask, registered from the owner's entry and queue,
that select 2 reduces with the row pick's fields. A row pick so marked may
still give way to a refresh or power command, and the column command is then
dropped needlessly, which costs a slot and nothing else.

The owner can change between select 2 and select 3, when the old owner's
column command issues, and a request that was not the owner in select 2 may
be the owner in select 3 with a column command beside it. Another request of
the owner's queue can also make a row command in the owner's bank. Select 3
therefore marks a PRE or ACT of the owner's queue in the owner's bank, as the
candidate stage registers them for its own cycle, and the engine places a
marked row command first and the column command in the earliest legal slot
whose two clocks stay clear of it, or not at all. The engine computes both orders side by side and the match
selects one. Only in these cases can a column command lose its turn to the
owner's row command, and select 1 then masks it for two cycles. The exact check in
select 3 catches what is left, such as a PRE that meets the column command of
its cycle or a row that closed in between.

The scheduler is split into units of under about 600 lines each: the
candidate and ready stage, the select stages, the issue stage with the bank
table, and the mode state machine. As built these are ``eph_sched_candidates``
(with ``eph_sched_ready`` and ``eph_sched_oldest`` per queue,
``eph_sched_batch`` for batch formation and admission summaries, and
``eph_sched_refresh_power`` for the refresh and power candidates),
``eph_sched_pick`` (with ``eph_sched_queue_pick`` per queue and
``eph_sched_select`` per class), ``eph_sched_issue`` (with ``eph_bank_table``)
and ``eph_sched_mode`` (with ``eph_sched_admit``, which registers the room
and ``fit``), with shared types in ``eph_sched_pkg``.
``eph_scheduler`` connects them and the timing engine.

As built, the ready stage and the owners differ from the rules above in three
details:

* An other-mode request's PRE also waits for hits of its own queue in the
  bank, so that two such requests cannot close each other's rows.
* A REFsb's PRE waits for the current mode's hits and for hits of a bank's
  owner. An urgent refresh waits for none.
* The urgent owner is registered with its entry, and a request counts as the
  owner only while its entry is still urgent, so a freed or reused entry
  owns nothing during the two cycles before the next owner is found.

A refresh goes ahead of a row request unless only the request is urgent.
Select 2 takes this from one function, both for its choice of row command
and for the ACT holds of a requested refresh.

The worked example of the reference documents ("FR-FCFS Explained", section
"A worked example") comes out as RD A, RD C, then PRE, ACT and RD for B, with
the ACT for D issued before the PRE for B.

Timing engine
-------------

Timers count DRAM clocks. Per bank they track ACT to ACT, ACT to column, ACT
to PRE, column to PRE, PRE to ACT and refresh to ACT. Per bank group they
track tCCD_L, tCCD_L_WR, tRRD_L and tWTR_L. For the rank they track tCCD_S,
tRRD_S, tWTR_S, the read-to-write turnaround, tFAW (the last four ACT times),
tRFC and tPPD (PRE or PREab to the next PRE or PREab). The engine reports
readiness four cycles ahead and places each issued command in the earliest
legal slot of the four, keeping the slot after a two-clock command free,
across the cycle boundary too. The derived spacings and the reset timing set
are listed in the interface document.

``eph_timing_spacings`` registers the derived spacings and each timer's flush
load (its longest spacing) from the working set. The settings register
compares the staged set with the working set in every cycle, leaving out
tREFI and fgr_mode, and registers the result beside its LOAD_TIMING checks.
It raises ``timing_new`` in the first cycle of a set that LOAD_TIMING applied
when that compare found a difference, and the pulse reaches the engine
through the register unit, the top and the scheduler. From that cycle the engine reports nothing ready
and places nothing for three cycles, until the registered values carry the
new set, and then loads every timer with its flush load. The power timers are
loaded too, with tPD, tCSR and the longest of tXP, tXS and tCPDED. A
LOAD_TIMING can follow a refresh or power command, and a spacing of that
command that ran out under the old set may not have run out under the new
one. A LOAD_TIMING that changes only tREFI or the refresh mode, or nothing,
raises no pulse and leaves the running spacings as they are, so firmware can
repeat it without holding the bus. Two LOAD_TIMING commands are at least two
cycles apart (one APB transfer each), and a second pulse during the three
cycles starts them again.

The hold of a changed set runs from cycle A + 2 until the flush loads that
the timers carry from cycle A + 4 have run out. The longest flush load is the
longest of tXS, tRFC, tRFCsb and 391 clocks (tCWL + 8 + tWR or tWTR_L at
their largest) plus 3, so the hold ends at most that spacing plus 19 clocks
after the start of cycle A. The hold cannot be shortened while a timer keeps
only the longest of its spacings and not the command that loaded it, and
changed sets in quick succession would hold the bus for good. The register
unit therefore refuses, with ``EPH_ERR_LOCKED``:

* a LOAD_TIMING that changes a spacing while the read queue holds a request,
* a LOAD_TIMING that changes a spacing, tREFI, fgr_mode or
  ``refresh_limit`` while a refresh round is owed,
* a RUN_INIT while a round is owed or the read queue holds a request, once
  INIT_DONE is set, because a table also flushes every timer.

A round is owed while the refresh debt is above zero, outside self-refresh,
where the account is frozen. The refusals take their flags from flops. The
refresh unit's ``owed_q`` follows the debt's next value, and the power state
masks it in the first self-refresh cycle, in which a round that fell due
during the entry is still counted. The top's ``reads_queued`` registers the
read queue's count, so the queue is read as it was in the setup cycle of
the CMD write, and a read that enters it in the access phase counts as one
that arrives during the hold. Beside the spacing compare, the settings
register registers a compare of tREFI, fgr_mode and ``refresh_limit``
(``refresh_differ``).

LOAD_TIMING refuses a tREFI at or below the longest of tXS, tRFC, tRFCsb and
391, plus 22 clocks (``EPH_ERR_TIMING``). Ticks fall in whole cycles, at
least tREFI / 4 cycles apart rounded down, and the 3 clocks beyond the hold
leave a cycle to spare for that rounding. A kept interval count at or above
a lower tREFI gives one tick and restarts from zero, not one tick a cycle. A
higher tREFI applies from the next tick, so the interval running at the load
ends at the old value, as in the device model's account, and the refresh
unit never falls behind the device.

A changed set is then accepted only with no round owed and no queued read.
At most one tick falls in its hold, so the debt after it is at most one,
below every ``refresh_limit``, and the refresh unit runs on as after any
hold of the bus. The exception is a set that raises tREFI in the cycle of a
tick. The interval that tick begins still runs at the old tREFI and can end
in the hold, and the debt is then at most two, which every ``refresh_limit``
allows. A read that arrives during the hold is served after it, with the
read bounds counted from its end. Changed sets accepted back to back with no
read queued extend the hold, but the tick that makes the debt positive, or a
queued read, stops them, so the same bounds hold from the last one. A
LOAD_TIMING that changes nothing is never refused for these reasons, and one
that changes only the buffer, scrub or policy fields other than
``refresh_limit`` neither holds the bus nor is refused.

Refresh
-------

Refresh is counted in rounds. A round is one REFsb to each of the four bank
indices, in any order, or one REFab. The debt grows by one round every tREFI.
The unit keeps a four-bit mask of the indices already refreshed in the
current round. A REFsb goes only to an index outside the mask, and when the
mask is full the round ends, the mask clears and the debt falls by one. A
REFab is issued only while the mask is empty. This rule exists because the
banks of one index share a refresh row counter in the device, which advances
only once every index has had its REFsb.

Under capture the unit issues REFsb only, because a REFab stops the whole
bus. It avoids the indices in ``capture_index_busy`` (indices holding a
queued capture write) and the index that capture will enter next
(``capture_next_index``, from the trace buffer's next burst address through
the address map). Host reads steer it only once they are due or batched
(Refresh and update coordination, above). Capture stays in
one bank index for 512 bursts, about 1,536 cycles at the zero-loss rate,
longer than tREFI (1,170 cycles), so the round that includes capture's index
can close only once capture has left it. The unit therefore refreshes the
index capture has just left at once (the dwell boundary) and pulls in the
index after it while capture is elsewhere, which needs a postponement limit
of at least 2. Even so at most one round closes per dwell, while 1.31 fall
due, so about every 3.2 dwells the round waits only for capture's own index.
The unit then takes that REFsb deliberately, before the limit. It is
requested with the urgent bit, so its banks are closed regardless of
pending write hits and no column command to the index is picked once the
request is seen. From the request, capture's last WR to the index reaches
the DFI at most 2 cycles later, and the REFsb then stops capture writes for
at most 138 cycles (Budgets). With no traffic the unit pulls in whole
rounds with REFab, down to minus the limit. The largest debt reached is
``REF_MAX_POSTPONE``.

The request of capture's own index is an explicit state machine
(``own_state``), because it has three ways in and they must not overlap.
It is in Wait whenever the round lacks some other index, capture is not
running or the debt is not above zero, and it leaves any state but Busy for
Forced as soon as the force condition holds.

.. list-table:: Own-index refresh states
   :header-rows: 1
   :widths: 14 40 46

   * - State
     - Entered when
     - Requests capture's index
   * - Wait
     - the round lacks an index other than capture's, or nothing is owed
     - never
   * - Early
     - the round lacks only capture's index and 0 < debt < limit - 1
     - two cycles after a P1 with ``own_room`` whose batch holds no read
       of the index, or with no unblocked read pending and the room at
       least 46, never while an update is being prepared
   * - Window
     - as Early with the debt at least limit - 1, or from Claim when the
       mode has left Write
     - as Early
   * - Claim
     - the first ``own_safe`` cycle in Window
     - in the next cycle, if the mode is still Write, no update is being
       prepared or the debt is at the limit, and the round still lacks only
       capture's index with a debt owed
   * - Forced
     - capturing, the debt at the limit, and at most ``ForceLead`` (240)
       cycles to the next tREFI tick, from any state but Busy
     - at once if the round lacks only capture's index, whatever the mode,
       the batch and the update; otherwise after the held request of the
       other index
   * - Busy
     - the request is raised from Early, Window, Claim or Forced
     - held until the REFsb is placed, which closes the round, then Wait

``own_busy`` is high in Claim and Busy. The other indices keep the rules of the round
above, and at the limit they are requested at once. Forced is a level
condition, a registered compare of ``interval_clocks`` with ``trefi`` -
4 x ``ForceLead`` while the debt is at the limit, so it is reached from
Wait as well when the round still lacks another index then.

``ForceLead`` covers an update's stop that starts just before Forced and
one REFsb after it. The stop is the quiesce (32), the update (128, an
assumption on the PHY) and the restart (14), 174 cycles. One REFsb from
the registered compare is the compare and request (2 cycles), the last WR
(2), write to PRE (118 clocks), a PRE bubble (17), tRP (39) and a REFsb
bubble (17), 51.75 cycles, so 52. With the echo that pays the round the sum
is rounded up to 240. An index other than capture's at the limit is
requested at the tick that brings the debt there, a tREFI before the
deadline, and placed long before Forced. Under these conditions the debt
never passes ``refresh_limit``, which is what the interface allows. A PHY
whose update lasts longer than 128 cycles can take it past the limit.

Window opens at the tick that brings the debt to ``refresh_limit`` - 1, or
later when the last other index of the round is refreshed, and Forced comes
at the earliest 2 x 1,170 - 240 = 2,100 cycles after a Window opened at a
tick. Under the zero-loss load the end of every admitted phase that took
every waiting read is an ``own_safe`` cycle: its R2 leaves the backlog at
most 59, the admission checked the headroom, the reads left are younger
than the phase (at most 65 + 101 + 5 = 171 cycles), and none of them is due.
Phases come about every 350 cycles. The longest stretch without such a
phase is an update: its drain, phase and quiesce (777 cycles when the
update's phase is admitted by room, as under the load), its stop (174) and
the first phase after it, which may leave reads out for want of room
(recovery 535 and a phase of 171), about 1,660 cycles. The debt reaches
``refresh_limit`` when no safe moment falls in the 1,170 cycles after
Window opens, which under the load needs an update in that time. That
stretch covers those 1,170 cycles for Windows opening in its first 490
cycles, and updates come every 5,000 cycles, so the limit is expected in
about one Window in ten.

At the limit the update's Drain gives capture's index one more chance, the
first ``own_safe`` cycle of the Drain before any phase forms in it. A tick
that brings the limit after that chance, in the update's phase, its stop
or the recovery after it, leaves from the formation of the update's phase
171 + 174 + 535 + 171 = 1,051 cycles to the end of the next admitted phase,
against 1,170 - 240 = 930 cycles to Forced. Forced is therefore possible
under the load for a limit tick in the first 121 cycles after an update's
phase forms, with the Drain chance missed, and in a Window that opened
late, after the other indices of the round were held off by due and batch
reads into the last tREFI. Neither is expected often. The counts of
own-index requests by state, which zero_loss prints, are the measure of
this rule. On seed 1 of zero_loss (``make test-top``) they were Early 3,
Window 49 and Forced 0, and ``REF_MAX_POSTPONE`` read 3, so no refresh
reached the limit in 200,000 cycles.

A REFsb first closes the open banks of its index, up to eight, with one PRE
a cycle. The refresh candidate does not wait until the bank table shows a
bank closed. It passes over the banks of its own PRE picks of the last three
cycles, which are still between the candidate and the DFI, and from the
fourth cycle the bank table shows the PRE. The mask is registered state
only.

.. list-table:: Refresh PRE picks in flight
   :header-rows: 1
   :widths: 30 70

   * - Register
     - Holds the candidate's PRE pick of
   * - ``ref_pick``
     - the previous cycle, in select 1
   * - ``ref_pre_select2``
     - two cycles back, in select 2
   * - ``ref_pre_select3``
     - three cycles back, in select 3

A pick that select 1 or select 2 drops, or that is not placed, is picked
again 4 cycles after it was made. Capture's last WRs to the eight banks are
at least one burst (2 cycles) apart, so each PRE is picked in the first
cycle its write recovery allows, or one cycle later behind another bank's
retry, and the last PRE follows the last WR by the write-to-PRE spacing
(``tCWL + 8 + tWR``, 118 clocks) plus at most one placement bubble.

The placement puts the column command first, so a PRE whose first legal
slot is slot 2 or 3 finds no free slot when a column command of another
index takes that slot. Its retry comes in a cycle whose four slots are all
legal, of which a column command and the previous cycle's second clock
hold at most three, so it is placed at most 17 clocks after its first legal
slot. The REFsb can lose its first slot in the same way, and its retry
follows 4 cycles later with the same bound.

Once the candidate register holds the REFsb, which is when the bank table
shows the index closed, select 2 picks no ACT to any bank until 2 cycles
after the REFsb is placed. The bank table shows a PRE in the cycle after its
placement, so the hold starts 2 cycles after the last PRE is placed. At most
two ACTs are then still past select 2, placed in the two cycles after the
PRE, the last no later than 11 clocks after it. tRRD_L (12) after that ACT
ends 23 clocks after the PRE, and tFAW (32) after the fourth-last ACT ends
earlier, both before tRP (39), so ACTs of the batch never delay the REFsb.
The REFsb is legal tRP after its last PRE or tREFSBRD (72) after the
previous REFsb, whichever is later, so the hold lasts at most
(72 + 17) / 4 + 2 = 25 cycles. A read of another index can lose that much
to a REFsb, and with Prep's 64 cycles it stays below the term of a read that
meets the REFsb of its own index. A late read's phase skips Prep, so no
REFsb below the limit, nor capture's own short of Forced, is requested in
the 64 cycles before a read turns late (Refresh and update coordination).

A REFsb that is not urgent does not hold the ACT of the urgent owner, because
the urgent owner goes ahead of such a refresh among row commands. The owner
is one request, so it can delay that REFsb by one ACT's tRRD_L and one retry.
The REFsb of capture's own index taken before the limit is urgent, so the
budget terms above do not depend on this case.

Power-down and self-refresh
---------------------------

The power unit (``eph_power``) is a state machine with the states Active,
PdEntry, PowerDown, PdExit, SrEntry, SelfRefresh and SrExit. The block is
idle when the capture state is Idle or Done, init is done and no RUN_INIT is
pending or playing, both queues are empty, no AXI transaction is in flight,
the data path is quiet, and no PHY or controller update is requested or
acknowledged. An idle counter counts consecutive idle cycles and clears when
the block is not idle. Refresh commands and updates do not clear it, and
entry waits while an update is requested or acknowledged, so periodic
updates cannot keep the block out of self-refresh.

* Active to PdEntry when the counter reaches ``idle_pd`` (not zero). PdEntry
  requests PDE from the scheduler, which first closes every bank with PREab
  as for a REFab, so power-down is always precharge power-down.
* Active to SrEntry when the counter reaches ``idle_sr`` (not zero), and
  PowerDown to PdExit and then SrEntry at the same count. SrEntry first lets
  the refresh unit pay every owed round and finish any open round (debt at
  or below zero, mask empty), then requests SRE, with every bank closed.
* PowerDown and SelfRefresh hold the scheduler (``pwr_hold``): nothing but
  the exit command is picked. They leave for PdExit or SrExit when the block
  stops being idle (an AXI request accepted, ARM, RUN_INIT, a controller
  update due) or, in PowerDown only, when the refresh debt reaches
  ``refresh_limit``. The exit command is placed by the timing engine no
  earlier than tPD after PDE or tCSR after SRE, and no other command follows
  it before tXP or tXS.
* After a refresh that woke power-down, the unit pulls in down to minus the
  limit with REFab and, with the idle counter still at or past ``idle_pd``,
  enters power-down again at once.
* Work that arrives in PdEntry, SrEntry, or PdExit on the way to SrEntry
  returns the unit to Active. A PDE or SRE already placed completes, and the
  exit follows after tPD or tCSR.

Power-down does not stop the refresh interval. Self-refresh stops the
refresh account: while the device refreshes itself the debt and the interval
timer are frozen, and at SRX the debt is zero, the round mask empty (it was
empty at SRE) and the interval timer restarts. This is legal because every
row is refreshed by the device during self-refresh, and the controller's
first refresh after SRX falls due one tREFI after exit, as after init.

A PHY update requested in power-down or self-refresh is acknowledged without
an exit, because no command is pending and no data phase is in flight, so
the ack comes within a few cycles. An exit wanted during the update waits
for the update to end. A controller update due in either state wakes the bus
first, is requested once it is Active, and the unit returns to the state
afterwards with the idle count kept.

tXS is tRFC1 + 10 ns (732 clocks) in either refresh mode, because the device
may still be running a normal-mode refresh when SRX arrives. This follows the
DDR4 data sheet definition that the interface document cites, and it has not
been checked against a DDR5 data sheet.

The timing engine tracks tCPDED (PDE to any other command), tPD (PDE to
PDX), tCSR (SRE to SRX), tXP (PDX to the next command) and tXS (SRX to the
next command), and places PDE and SRE only once tRP after the PREab, tRFC or
tRFCsb after a refresh and the last write's data and tWR have passed.

Init and PHY update
-------------------

The init player drives ``dfi_init_start`` after reset, then plays the init
table on RUN_INIT exactly as written, with the scheduler held. A RUN_INIT
accepted in power-down or self-refresh, or in the cycle in which a controller
update starts, first waits for the bus to wake or the update to end. The player raises ``waiting`` from the
cycle after the accepted RUN_INIT's command pulse until INIT_BUSY rises, with
no cycle between them in which neither is high. The register unit counts a
waiting RUN_INIT as init running: STATE.INIT_BUSY reads 1, and every
command, staging write and table write that init running refuses or drops is
refused or dropped, so the table that plays is the one written before
RUN_INIT. IRQ_STATUS.INIT_DONE is set only when the table ends.
Before the first entry, the player quiesces the scheduler as for an update
and waits tRFC + tCWL + 8 + tWR clocks, so that a refresh, a write's
recovery or any other spacing started before RUN_INIT has expired when the
table starts. The scheduler keeps the DFI command bus until the quiesce has
seen it and the data path quiet (hold on, select 3 and the scheduler's DFI
outputs empty, no data phase running). Select 3 still places what it holds
in the first held cycle, which is the launch cycle unless an update's hold
ran straight into it, and that command reaches the DFI a cycle later, as the
bank table, refresh and power units take it. The player drives the bus from
the second cycle after the quiet one until its table ends, and its slots are
empty outside that span, so no cycle has commands from both and no placed
command is dropped. The commands it plays are seen by the scheduler's state. Each
played ACT, PRE, PREab and REFab is passed, in play order and at most one a
cycle through a four-entry event FIFO, to the bank table as a bank event,
which the queues also see. The player stalls while the FIFO is full, which
only stretches a wait. RD, WR and REFsb are refused in the table at write,
because the player has no data path for a column command's data phases and a
played REFsb would fall outside the refresh unit's rounds. When the last wait has passed and the FIFO is empty, the player
pulses ``init_flush``, and the timing engine loads every timer with its full
spacing, as if every command had just been issued to every bank. This is
conservative: a played ACT or REFab near the end of the table cannot
be followed by an illegal scheduler command, at the cost of up to tRFC after
the table. A table may therefore end with banks open or with a refresh.

On a PHY update request the write queue is drained toward ``wm_low``, the
update's one read phase runs, and the scheduler is then quiesced (Refresh
and update coordination, above). At the deadline r + ``phyupd_limit`` -
``QuiesceCycles`` it is quiesced in any case, even in the middle of a write
drain. The ack is raised when no command is in the pipeline
and the last data phase has passed. A request that arrives while the table
plays is acknowledged once the current entry's command and data phases are
done, the entry's wait keeps counting, and the next entry plays only after
both the wait and the update have ended, so the ``phyupd_limit`` bound holds
during a table too. A controller update that falls due during a table is
requested after it. Controller updates at
``ctrlupd_interval`` use the same quiesce. Refresh debt keeps growing during
an update and is paid afterwards. RUN_INIT is refused while an update is
requested or acknowledged and while capture is armed.

Data path
---------

A WR issued in slot ``s`` of cycle ``c`` has its data on DRAM clocks
``4c + s + tCWL`` onward for eight clocks, two or three DFI cycles. The line
is read from the write data buffer (one cycle of latency) early enough and
shifted into its phases. ``wr_done`` pulses in the cycle of the last data
phase with the entry and capture tag. A RD raises read enables for eight
phases from ``tCL`` after its slot and pushes its return slot onto a tag
FIFO. Read data is reassembled into lines in RD order and written into the
return buffer. The return buffer has one write port, and DFI read data has
priority over forwarding copies.

Registers
---------

``eph_regs`` holds the APB phases and connects the parts of the register
unit. ``eph_regs_file`` decodes the address and returns the read data.
``eph_regs_control`` checks and issues the commands and holds the state flags
and the interrupts. ``eph_settings`` holds the staging and working sets,
``eph_counters`` the counters, and on the ECC build ``eph_ecc_regs`` the ECC
registers and logs.

An APB read is decoded in its setup phase. The edge that ends the setup
phase loads a one-hot select for each register that hardware changes, and
loads the value of each register that only an APB write changes (the init
table, the staging set, IRQ_ENABLE, CMD_ERROR, ECC_CTRL and the check and
beat fields of ECC_INJECT). In the access phase ``apb_prdata`` is that value
ORed with the selected flop outputs and gated by the access phase, so a read
returns the value from before the edge that ends its access phase with zero
wait states. ``eph_regs_file`` and ``eph_ecc_regs`` each use one
``eph_read_mux`` for this. The table and staging multiplexers stay off the
path to the port. The select and value flops have no reset, because every
read loads them in its setup phase, also when that phase falls in reset. A
``_LO`` read latches its ``_HI`` word at the edge that ends its access phase,
from the same flops that the ``_LO`` word returns. The commit pointer passes
through one more register before COMMIT_LO and COMMIT_HI, so that a read
covers the bursts passed up to four cycles before its access phase. ARM loads
that register with the buffer base on the edge that clears the pointer.

Fields that describe one event are aligned where the event is sent, so that
they change on one edge:

* The trace buffer holds TRIGGER_SEEN, and sends the trigger and the entry to
  Done as the decisions for the next edge rather than as registered pulses.
  IRQ_STATUS then loads them with the capture state and TRIG_ADDR.
* The counters take each event through one stage. STATE.LOSS,
  STATE.ORDER_ERROR, STATE.POWER, their interrupts and the ECC logs take the
  same stage in the register unit.
* The init player shows the end of a table only as INIT_BUSY falling, so the
  register unit sees the end one cycle later. STATE takes INIT_BUSY's fall
  and INIT_DONE through one register, and IRQ_STATUS.INIT_DONE is set with
  them. The command refusals use the player's own flags.
* The capture writes' part of WRITES_BUSY falls one cycle before the state
  leaves Stopping, so WRITES_BUSY is also held high while the state is
  Stopping.

An IRQ_STATUS bit is set at the edge that follows a cycle with its cause
high, and a clearing write at the same edge loses. ECC_UNCORRECTABLE is
caused by the uncorrectable log's take, so it is set at the edge that loads
the log. ECC_CORRECTED compares the count and the threshold that the next
edge loads, so it is set at the edge of the crossing step or ECC_CTRL write.
The table gives the edge at which each bit is set, as read from the RTL.

.. list-table:: Interrupt set timing
   :header-rows: 1
   :widths: 22 78

   * - Bit
     - Set at
   * - TRIGGER
     - the edge that stores the trigger record, with the capture state,
       STATE.TRIGGER_SEEN and TRIG_ADDR
   * - CAPTURE_DONE
     - the edge that moves the capture state to Done
   * - LOSS
     - four cycles after the edge that ends the cycle of the first dropped
       record, with STATE.LOSS and the loss counters
   * - ORDER_ERROR
     - three cycles after the edge that ends the cycle of the record, with
       STATE.ORDER_ERROR and ORDER_ERRORS
   * - INIT_DONE
     - one cycle after the player's INIT_BUSY falls, with STATE.INIT_BUSY
       falling and STATE.INIT_DONE
   * - UPDATE_TIMEOUT
     - one cycle after the update unit registers the timeout
   * - ECC_UNCORRECTABLE
     - the edge at which the uncorrectable log takes the codeword, with the
       ECC_UNCORRECTABLE count
   * - ECC_CORRECTED
     - the edge at which ECC_CORRECTED or ``ce_threshold`` crosses
   * - FILL_DONE
     - the edge at which ECC_STATUS.FILL_BUSY falls and ECC_STATUS.FILL_DONE
       is set

RAMs
----

Every RAM goes through ``eph_ram_1r1w`` (registered read, one write and one
read port). The wrapper maps arrays over 4,096 bits onto the ASAP7
fakeregfile macros, tiled in width. Arrays at or under 4,096 bits, such as
queue fields, byte masks and the init table, are flops.

.. list-table::
   :header-rows: 1
   :widths: 28 16 16 40

   * - Array
     - Size
     - Bits
     - Mapping
   * - ingress FIFO, one per stream
     - 64 x 256
     - 16,384
     - 4 x fakeregfile_64x64, 32 for eight streams
   * - write data buffer
     - 64 x 512
     - 32,768
     - 8 x fakeregfile_64x64
   * - read return buffer
     - 32 x 512
     - 16,384
     - 12 x fakeregfile_32x46, 40 bits unused

Budgets
-------

Timing
~~~~~~

The clock period is 1.667 ns. At the slow corner a 32-bit add takes about
1.1 ns, so each stage holds about one such add plus its muxing. The paths to
watch are the merge node (a 64-bit compare driving a 256-bit select, with
bounds registered per level), the age-matrix pick over 64 entries, the
row-hit update, the same-address match at insert and slot placement.

Bandwidth
~~~~~~~~~

One burst occupies the data bus for 8 DRAM clocks (2 cycles), so the bus
carries at most 0.5 bursts a cycle.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Load
     - Bursts a cycle
     - Bus share
   * - capture, 2/3 record a cycle
     - 1/3
     - 66.7%
   * - host reads, 64 bytes every 16 cycles
     - 1/16
     - 12.5%
   * - read phase turnarounds, 48 idle clocks per phase of about 16 reads
     - \
     - 3.4%
   * - row chains inside read phases, about 24 cycles per phase
     - \
     - 6.9%
   * - left for recovery after stalls
     - about 0.05
     - 10.5%

A write-to-read turnaround idles the data bus for 46 clocks, because the RD
follows the last WR by ``tCWL + 8 + tWTR_S`` (52 clocks, 70 with tWTR_L in
one bank group) and its data starts tCL after it. A read-to-write turnaround
idles it for 2. A read phase comes about every 350 cycles at the reset
values. About one batch in two holds a chain of reads to one bank on
different rows, and each link idles the bus for about 24 cycles, which the
table charges at one link a phase. A REFab under writes idles the bus for
about 580 clocks (write to PRE 118, tRP 39, tRFC 384, tRCD 39), 12.4% of
tREFI, so capture refreshes with REFsb to idle indices, whose cost is
mostly hidden.

During Prep the batch owns on average about three of the eight banks of
capture's index, so capture writes issue from the other five bank groups,
5/12 burst a cycle against the 1/3 arriving. Prep therefore drains little,
and the budgets below count it as no drain.

Zero-loss test model
~~~~~~~~~~~~~~~~~~~~

The zero-loss test drives the following load, and the block is sized for it.

* Each stream sends 1/12 record a cycle on average (2/3 in aggregate) in
  bursts of 8 records on consecutive cycles, one burst every 96 cycles, with
  a random phase per stream.
* Each stream's timestamps lag the shared timebase by its own skew, fixed
  for the run and drawn between 0 and 512 cycles, and its heartbeat follows
  its own timestamps.
* The host reads 64 bytes at a random address every 16 cycles.
* Refresh runs in FGR mode with REFsb, and a PHY update of 128 cycles from
  ack to the request's drop arrives every 5,000 cycles.

Loss budget
~~~~~~~~~~~

The capture backlog is counted in bursts: the write queue's entries plus
the records held in the stream FIFOs beyond what the skew keeps there.
Capture adds 1/3 burst a cycle. A write phase with capture writes queued
for every bank group could remove 1/2 burst a cycle, a net drain of 1/6,
but a trace of the DFI commands of zero_loss on seeds 2, 3 and 5 measured
0.144 to 0.171 burst a cycle net in write phases (``make test-long``,
``dv/scripts/dfi_trace_summary.py``). The budgets below use 0.144, so a
burst of backlog takes 7 cycles of write phase to remove.

The stream with the largest skew holds the records of the 512 cycles by
which it leads the slowest heartbeat, 512 / 12 = 42.7, so 43 records, plus
up to one burst of 8. That leaves 64 - 51 = 13 records, or 13 x 12 = 156
cycles in which the merger can stand still. Counted burst by burst, the
test's streams hold at most 48 records and lose the first one only after
about 249 cycles, so 156 has some margin. The merger stands still only
while the write queue is full, so a backlog B above 64 bursts costs
(B - 64) x 3 cycles of that margin.

The same trace measured about 400 cycles from an update's request to the
first command after it. That time was the drain, which had not reached
``wm_low`` by the quiesce at r + 256, followed by the update's own stop.
The stop itself is the quiesce (32 cycles), the update (128) and the
restart (14), 174 cycles or 58 bursts. The drain before it now has its own
term and does not stop capture.

.. list-table:: Capture stalls and the backlog they leave
   :header-rows: 1
   :widths: 46 27 27

   * - Case
     - Backlog
     - Merger stall
   * - admitted read phase: cost at most ``room``
     - ``wm_high`` - 5 = 59
     - none
   * - phase cut by R3 (capture bursts above the reserve): R3 within
       ``ModeIdleCycles`` + 1 cycles of the queue reaching 64, and the first
       WR 5 cycles later
     - 64 + 8 = 72
     - 24 cycles
   * - REFsb of capture's index after a P1 with ``own_room``: capture stops
       for the longer of the refresh (140 cycles from P1) and the phase
       (Prep 65 and a stop of at most 102), 56 bursts
     - 59
     - none
   * - REFsb of capture's index at an ``own_safe`` cycle: 138 cycles (write
       to PRE 118 clocks, a PRE bubble 17, tRP 39, a REFsb bubble 17, tRFCsb
       312, tRCD 39, and the registered request), 46 bursts, with no phase
       admitted meanwhile
     - 59 + 46 = 105
     - 123 cycles
   * - the same with a W3 or W4 phase run during the refresh, which returns
       to Write by R3 at most 22 cycles after it
     - 105 + 7 = 112
     - 144 cycles
   * - PHY update after its read phase: the phase ends at ``wm_low``,
       4 bursts more for a stream burst, then the 174-cycle stop
     - 40 + 4 + 58 = 102
     - 114 cycles
   * - PHY update with no read waiting: drained to ``wm_low``, then the
       stop
     - 40 + 58 = 98
     - 102 cycles
   * - PHY update with a REFsb of capture's index in its Drain, requested
       before the update or at the limit before any phase of the Drain: no
       phase formed during the refresh is the update's, Drain ends only
       after the refresh, and the drain to the update's phase, one W5
       phase included, is inside the drain term (Update grant limit)
     - 40 + 4 + 58 = 102
     - 114 cycles
   * - admitted phase whose batch turns late: the write queue level no
       longer ends it, and it runs to its end, which its cost covers
     - 59
     - none
   * - W5 phase formed with at most 56 bursts queued: the first WR is 5
       cycles after R3, and W5 stops capture for at most 125 + 5 cycles
       with a joined fourth link, 44 bursts
     - 56 + 44 = 100
     - 108 cycles
   * - W5 phase just after a phase cut by R3, or ``LateGap`` after the
       previous W5 phase, formed above 56 bursts: no read joins, and W5
       stops capture for at most 101 + 5 cycles, 36 bursts
     - 72 + 36 = 108
     - 132 cycles
   * - W5 phase after a REFsb of capture's index at an ``own_safe`` cycle:
       no read turns late before the backlog is back to 72 (``OwnAge``)
     - at most 108
     - at most 132 cycles
   * - forced REFsb of capture's index, requested k cycles after the switch
       of a W5 phase or just after a phase cut by R3
     - 72 + 54 = 126 at k = 0
     - 186 cycles at k = 0 and one more for each cycle of k, not covered

Every case but the last stays inside the 156 cycles, the largest at 144. A
W5 phase after ``LateGap`` starts from at most 72 bursts, because the gap
drains the 44 bursts of the previous one at 0.144 burst a cycle.

The last row is not covered, and it is confined to Forced, which needs a
limit tick just after an update's phase formed, or a Window that opened
late in its last tREFI (Refresh). Every other REFsb
of capture's index is taken with a P1 whose room covers both (Early), or in
Write from a backlog of at most 59, never while an update is being
prepared, and only when no read can turn late before the backlog is back
at 72. A W5 phase never meets a refresh of the second kind, because it
needs a read that has waited 866 cycles, and no read older than 428 cycles
was waiting at the request. After one of the first kind the backlog is at
most 59, from which a W5 phase ends at 103.

Four further cases are not covered. The update's phase taken at
``UpdateForce`` with the write queue above 20 (possible only with a drain
slower than 0.144 burst a cycle) ends above ``wm_low``, and each burst over
20 costs 3 cycles of the margin. A forced refresh of capture's index during
an update's drain delays the drain by up to 53 bursts (368 cycles) and can
bring ``UpdateForce`` early, because the drain term counts an own-index
REFsb only before the first phase of the Drain. A drain slower than
measured quiesces at the deadline above ``wm_low``. A W5 phase that starts
with a backlog above 80 bursts stalls the merger for more than 156 cycles.
Within the covered cases the backlog is that high only just after an
update's stop or a REFsb of capture's index. W5 then needs a read that no
phase took since (chain position 4 or more, or blocked), because the update's phase takes every
eligible read and ``OwnAge`` holds for the refresh.

Between stalls the spare bus drains the backlog at 0.144 burst a cycle.
The 62 bursts an update leaves are gone within about 540 cycles, and the
53 of a REFsb of capture's index with a phase run during it within about
370, long before the next update 5,000 cycles later.

Host read latency
~~~~~~~~~~~~~~~~~

A read's latency is the sum of six terms, measured as in Observed signals
above: wait to admission, refresh, Prep, Read, update and RD to data. The
durations used are these.

* Prep at most ``PrepLimit`` + 1 (65) cycles, about 20 + 2m for m reads.
  The Prep counter reaches ``PrepLimit`` after 64 cycles in Prep, and P2
  is decided in the next cycle, which is still a Prep cycle, so a Prep
  that runs to its limit lasts 65 cycles as the testbench counts it.
* Read: the oldest read of a batch issues at most 53 cycles after the
  switch (first read of a capture bank), and the last at most
  ``max(20 + 2n, 101)`` cycles after it, or 125 in a W5 phase that a
  fourth link joined, which forms with at most 56 bursts queued. A phase never meets a refresh that is not urgent, so
  the whole phase, P1 to the first WR, is at most 65 + 101 + 5 = 171
  cycles, and 154 when no batch read is third in a capture bank
  (``UpdatePhaseCycles`` is 171).
* Recovery after an update: the stop leaves 102 bursts, and the next phase
  is admitted with the queue at 33 (floor 78) or 25 (floor 102), 479 or 535
  cycles at 0.144.
* RD to first R beat: tCL + 8 clocks, the pipeline and the return path, 25
  cycles.
* Late read: a read still waiting in Write or Prep at ``LateAge`` (866)
  reaches Read within ``ModeIdleCycles`` + 1 cycles, by W5 or by P2 on
  ``late_batch``, at a latency of at most 891 cycles (the age counts from
  the read queue insert, and the AR handshake, the insert stage and the
  registered late bit add 8 cycles). A read already in Read when it turns
  late keeps its phase, because ``late_batch`` takes the write queue level
  out of R3.

``LateAge`` is the limit less every term that can follow it: RD to data
(26 cycles on the ECC build), the scrub RD and ACT that may go ahead of a
host command in the phase (6), Read (101, because the late read is among
the oldest of its batch and older reads of its bank add at most two chain
links), the switch (17) and the 8 cycles above, so ``LateAge`` is
1,024 - 26 - 6 - 101 - 17 - 8 = 866. No REFsb ACT hold is in it, because
no REFsb short of a forced one is requested within ``LateLead`` (64) cycles of a
read turning late. Every read that is eligible when it reaches ``LateAge``
has its first beat within 1,024 cycles whatever the drain rate and
whatever held admission before, unless one of the following happens after
it has waited ``LateAge`` - ``LateLead`` cycles: the machine is held
(``hold``, or an urgent owner of the current mode) or an urgent write takes
it to Write, a stream FIFO reports pressure, which can cut the read's batch
and holds W5 off, or a refresh of its index reaches the limit. The loss budget takes
precedence over pressure, because it is the last guard against record
loss. Each of these, and the reads that are not eligible at ``LateAge``,
is taken up below under the zero-loss load.

A read held out by the chain limit is not eligible, so W5 does not take it
while its three older reads to other rows of its bank wait. In an ordinary
phase those three are positions 0 to 2 of one batch, and the fourth read
is eligible after it and heads the next batch, so it is served like any
other read. After a W5 phase formed with at most 56 bursts queued it joins
the W5 batch (Modes) and has its first beat within 1,000 cycles. After a W5
phase formed above 56 it is outside the bound. After an update's phase it is eligible once
that phase has served its bank, and W5 takes it at ``LateAge`` unless the
update's hold falls after it has waited 802 cycles. That needs the read to
have waited 802 - 171 - 32 = 599 cycles when the update's phase formed.
Every read that arrived after the phase under way at the update's request
was formed had waited at most 171 + 403 = 574 cycles then, so the read must
also have been held out of that earlier phase, which takes five pending
reads to other rows of one bank, or a position-3 read whose older reads
were themselves left out by room. After a REFsb of capture's index in the
update's Drain, the update's phase forms up to 130 + 653 = 783 cycles after
the W5 phase of that Drain, so every read that arrived after that W5 formed
is in the update's phase or outside the bound by the chain limit. The rest
is outside the bound and is kept in the known issues. A read at chain position 4 or more after a W5 phase is
outside the bound in the same way.

The machine is held only for a PHY update under the zero-loss load, because
that load has no AXI writes and its capture writes issue within
``capture_age_cap`` (192) and far below ``age_cap`` (1,000), so no urgent
owner exists. The hold of an update starts after the update's phase, which
takes every eligible read and ends at or below ``wm_low``, and a read that
arrived after that phase formed has waited at most 171 + 32 cycles when
the hold starts. No phase formed while ``own_busy`` is high, nor a W5 phase
above the update's room, is the update's phase, so the hold never follows
an early phase with a long drain. A hold after 802
cycles therefore reaches only the reads of the paragraph above, and an
urgent write that switches to Write does not occur under the load.

FIFO pressure needs the leading stream's FIFO 5 records above its skew and
burst, which is 60 cycles of merger stall, or a backlog above 84 bursts.
An admitted phase cannot reach it: the headroom check at P1 leaves the
backlog at most 59 plus the test's largest excess of bursts over a phase
(about 7), 66 bursts. Under the load the backlog passes 84 only after a
REFsb of capture's index (112 at most, back to 84 within 138 + 22 + 194 =
354 cycles of the request, when no read is older than 428 + 354 = 782),
after an update's stop (102, back to 84 within 125 cycles, when a read that
arrived after the update's phase formed has waited at most
171 + 174 + 125 = 470 cycles), and in a W5 phase that starts above 48
bursts. The first two cannot meet a read at 802. The third cuts a W5 phase
and its late read, and it remains a case outside the bound: W5 starts
above 48 only after a phase cut by R3 or ``LateGap`` after another W5
phase, with a late read that the cut phase did not serve, and it is kept
in the known issues.

A refresh of the read's own index at the limit can hold its row for up to
138 cycles. An index other than capture's is requested at once at the
limit, whatever the reads, and capture's own short of Forced keeps the
rules below the limit, so a read at 802 meets a refresh at the limit only
when another index was held off for a whole tREFI, or in Forced, neither
of which is expected under the zero-loss load (Refresh). A read that meets a REFsb of
its index requested before it fell due is case D below.

A read cut from a batch as the third of a chain in a capture bank (case C)
by R3 at ``wm_high`` is served by W5 at 891 at the latest and has its first
beat at 969. The 1,038 cycles of that case counted the drain from 72 to 25
without W5. A cut by pressure cannot occur in an admitted phase, as above,
so that case is only the W5 phase of the previous paragraph.

.. list-table:: Read latency terms, cycles
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Term
     - Normal
     - A
     - A1
     - B
     - C
     - D
   * - wait to admission
     - 320
     - 717
     - 633
     - 574
     - 725
     - 319
   * - refresh
     - 0
     - 0
     - 0
     - 0
     - 0
     - 138
   * - Prep
     - 60
     - 0
     - 65
     - 65
     - 65
     - 65
   * - Read
     - 20
     - 53
     - 53
     - 53
     - 154
     - 101
   * - update
     - 0
     - 174
     - 174
     - 0
     - 0
     - 0
   * - RD to data
     - 25
     - 25
     - 25
     - 25
     - 25
     - 25
   * - total
     - 425
     - 969
     - 950
     - 717
     - 969
     - 648

The cases are the following.

* A: a read accepted just after the update's phase has formed, when the
  update was requested as a full read queue's phase ended at ``wm_high``.
  Both the update's batch and the next one hold a chain of three reads in a
  capture bank. The read waits for the update's phase (171), the stop (174,
  the update term) and the recovery toward 25, which would admit the next
  phase after 535 cycles. W5 takes the read first, at a latency of 891 at
  the latest (its late bit is registered at 874), and it is the oldest read
  of that phase. Without W5 it would reach 1,021.
* A1: the same with one link in a capture bank, the common case.
* B: a read accepted as an ordinary phase forms without it, with an update
  requested then. The phase under way runs (171), the drain brings the queue
  from 64 to 6 for a full read queue's update phase (403), and the read is
  the oldest of that phase.
* C: a read cut by capture pressure or by R3 as the third of a chain in a
  capture bank, just before its RD (101 cycles into Read), in a phase that
  followed a full one. It waits for the phase before it and the drain to
  25 (405), is cut at a latency of 570, and waits in Write until W5 at 891
  at the latest, where it is the oldest read of its bank (Read 53). The
  drain from 72 to 25 alone would have taken 326 cycles and given 1,038.
* D: a read whose index's REFsb is requested in the cycle before it falls
  due. Admission waits for the refresh, and the read is the third of a
  capture-bank chain.

``age_cap`` is not part of the bound. The latest RD of the bound is at 998
cycles, below ``age_cap``. The cases above use the measured drain rate, and
W5 covers a slower drain and stalls that follow each other, such as an
urgent REFsb of capture's index just after an update, which left two reads
of the ECC scrub test 633 cycles in Write after R3 cut them. A read behind
three older reads to other rows of its bank is not eligible, so it is left
out of a batch, W5 included, and heads the next one, which is a W5 phase
only once ``LateGap`` has passed. It is not covered after an update or a W5
phase. With reads spread over 32 banks, four of the first dozen
reads after an update share a bank in about one update in a hundred.

R data returns in AR order, so a read's first beat also waits for the data
of every older read. Each older read was accepted earlier and meets its own
bound, so this wait ends within the bound of the read that waits.

The zero-loss run measures the terms on its ten slowest reads (``make test``
for seed 1, ``make test-long`` for seeds 2 to 10) from the observed signals
above, and adds a return order term for the cycles a read's data waits
behind older reads. The largest latency on each seed was 860, 837, 804,
807, 821, 806, 791, 698, 796 and 806 cycles, with no record lost. The table
gives the largest value of each term over the ten slowest reads of every
seed. A read's terms do not all come from one read, so the column does not
add up.

.. list-table:: Worst measured terms against the budget, cycles
   :header-rows: 1
   :widths: 40 20 20 20

   * - Term
     - Budget
     - Measured
     - Seeds
   * - wait to admission
     - 725
     - 758
     - 1 to 10
   * - refresh
     - 138
     - 122
     - 1 to 10
   * - Prep
     - 65
     - 65
     - 1 to 10
   * - Read
     - 154
     - 91
     - 1 to 10
   * - update
     - 174
     - 144
     - 1 to 10
   * - RD to data
     - 25
     - 19
     - 1 to 10
   * - return order (not a budget term)
     - \
     - 796
     - 1 to 10
   * - total
     - 969
     - 860
     - 1 to 10

The budget column is the largest value of each term over the cases above.
The measured wait exceeds its row by 33 cycles, which was not analysed. The
measured Prep of 65 cycles is a Prep that ran to ``PrepLimit`` (Host read
latency, above), and its row was 64 before the count was corrected. Every total stays 109 cycles or more under the budget's worst
case, and no W5 phase was taken on these seeds. An earlier measurement gave
660 cycles of Read, because the testbench counted a read as in its batch
from its first batch to its RD.

A read that addresses a bank where capture has a row open closes that row.
The capture write that follows pays tRP and tRCD in that bank group, whose
writes are already spaced by tCCD_L_WR (48 clocks). The other bank groups
keep the bus busy meanwhile while the queue holds capture writes for them,
which it does whenever the bus is short.

Update grant limit
~~~~~~~~~~~~~~~~~~

The specification states ``phyupd_limit`` as the sum of three terms, with
the measured drain rate.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Term
     - Cycles
     - Content
   * - drain
     - 1,593
     - the larger of two starts. A phase under way at the request (171,
       ending at ``wm_high``), then 58 bursts from 64 to the 6 at which a
       full read queue's update phase with a three-read chain is admitted,
       at 0.144 burst a cycle (403), 574 in all. Or a REFsb of capture's
       index in the Drain, requested at most 261 cycles after the update
       (Refresh and update coordination), with a W3 or W4 phase run during
       it (160, ending at 112), the drain to 56 (389), a W5 phase with a
       joined fourth link (130, ending at 100) and the drain from 100 to 6
       (653), 1,593 in all. A W5 phase at the first late read, 439 cycles
       after the refresh's request (``OwnAge``), starts at 72 without a
       join and gives 1,514
   * - update read phase
     - 171
     - ``UpdatePhaseCycles``
   * - quiesce
     - 32
     - ``QuiesceCycles``, the pipeline and the last data phase
   * - ``phyupd_limit``
     - 1,796
     - sum, the reset value

``UpdateForce`` is therefore 1,593 cycles after the request at the reset
value, and the quiesce comes at the latest 1,764 cycles after it, about
2.9 us at 600 MHz. The block assumes that the PHY accepts an update grant
that late. A PHY with a shorter limit needs a smaller ``phyupd_limit``,
and an update after a REFsb of capture's index then takes its phase at
``UpdateForce`` above ``wm_low``, outside the loss bound. Without an
own-index REFsb in the Drain the update's phase is admitted by room after
574 cycles, so the longer limit is used only in that case. The earlier
value (775) left the update's phase to be forced 573 cycles after the
request whenever an update followed a REFsb of capture's index, and the
value before this one (1,100) let a W3, W4 or W5 phase formed early in the
Drain stand as the update's phase, after which reads waited for a drain
from 116 bursts and the stop.

Policy reset values
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Reset
     - Reason
   * - ``batch_time``
     - 320
     - ``batch_min`` reads at the test's rate of one every 16 cycles, so
       that a phase due by time carries enough reads to pay for itself
   * - ``batch_count``
     - 20
     - ``batch_min``, for faster read traffic
   * - ``batch_min``
     - 20
     - the smallest phase that pays for itself: a phase of m reads stops
       capture for 78 cycles (one link in a capture bank) after a Prep of
       20 + 2m cycles (tRP, one ACT every 2 cycles at tRRD_S, tRCD and the
       decisions), and capture's third of a burst a cycle over the stop is
       removed at 0.144, all within the 16m cycles in which its reads
       arrive: 16m >= 20 + 2m + 3.315 x 78, m >= 19.9
   * - ``read_headroom``
     - 13
     - the headroom of the leading stream's FIFO at the test's largest skew,
       64 - 43 - 8: a fuller FIFO means the merger is behind
   * - ``wm_high``
     - 64
     - the queue depth: R3 ends a phase only once the merger is about to
       stand still, and the stream FIFOs' pressure ends it before they lose
       a record
   * - ``wm_low``
     - 40
     - the update's drain target: a full read queue's update phase with a
       three-read chain (34 bursts) is admitted at 6, and the stop from 44
       stalls the merger 114 of its 156 cycles. Each burst more adds 7
       cycles to case A of the latency budget
   * - ``age_cap``
     - 1,000
     - above the latest RD of the latency budget (998), so only starved
       requests reach it
   * - ``capture_age_cap``
     - 192
     - about the residence of a write in a full queue, so that the oldest
       capture write never holds the 256-tag window
   * - ``phyupd_limit``
     - 1,796
     - the sum of the drain, update phase and quiesce terms (Update grant
       limit)

WATERMARK [30:24] is reserved. Admission counts room against ``wm_high``,
not against a fixed write queue level.

Changes against the built units
-------------------------------

The rules above differ from the RTL as built in the points below. No
register field is added. The one reset value that changes is
``phyupd_limit``, from its budget (Update grant limit).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Change
   * - ``rtl/eph_sched_pkg.sv``
     - ``OwnAge`` (428), ``ForceLead`` (240), ``LateGap`` 306,
       ``UpdatePhaseCycles`` 171, ``JoinMargin`` (8), the join's distance
       below ``wm_high``. ``ExitR4`` removed from ``eph_mode_exit_e``, the other
       codes unchanged. The own-index state type (Wait, Early, Window,
       Forced, Busy).
   * - ``rtl/eph_refresh.sv``
     - ``own_state`` register replacing ``own_phase`` and ``take_own``.
       New input ``own_safe``. New output ``own_busy``. Forced from a
       registered compare of ``interval_clocks`` with
       ``trefi`` - 4 x ``ForceLead`` while the debt is at the limit, from
       any state but Busy. At the limit, requests of other indices are as
       built (at once, whatever the masks, urgent), and capture's index is
       left out of the limit's pick. ``own_safe`` is taken while an update
       is prepared only at the limit. ``ref_limit`` (and so
       ``ref_soft_index``) is set for a request of another index at the
       limit and for a forced one. Assertions: no own-index request below
       limit - 1 outside Early's two conditions, none from Window outside
       ``own_safe``, none while an update is prepared below the limit, the
       debt never above ``refresh_limit``, and Busy exactly while a request
       of capture's index is held.
   * - ``rtl/eph_sched_batch.sv``
     - New input ``join_form``. At a formation with ``join_form`` high, a
       pending, settled host read outside a REFsb index is marked when
       exactly three older reads to other rows of its bank are pending
       and every one of them is taken. The chain count is registered one
       past ``ChainLimit`` (``chain_over``), so that three links are told
       from more. A marked read joins, its batch bit set at the next edge,
       when its registered chain position is 2, and only the oldest such
       read of a bank joins, once a batch (``join_bank``). Marks are
       cleared at every formation and drop, at the read's RD and when its
       index gets a REFsb. Assertions: a batch bit that rises outside a
       formation belongs to a marked read, no mark and no join outside a
       batch formed with ``join_form``, and at most one join a bank in a
       batch.
   * - ``rtl/eph_sched_candidates.sv``
     - ``join_form`` passed from the mode machine to the batch unit
   * - ``rtl/eph_sched_admit.sv``
     - ``read_old`` (a host read, pending or blocked, has waited
       ``OwnAge``), a registered per-entry compare, and ``own_safe``,
       registered, from ``mode``, ``room`` at least 0,
       ``capture_pressure``, ``headroom_low``, ``update_prepare`` and
       ``update_open``, ``due_index`` at capture's next index and
       ``read_old``
   * - ``rtl/eph_sched_mode.sv``
     - R4 removed. New input ``own_busy``, which clears ``admit``, holds
       the update's P1 off unless ``update_force``, keeps a W3, W4 or W5
       batch of the Drain ordinary, and keeps Drain from Done. A W3, W4 or
       W5 batch of the Drain is the update's only if ``update_fit`` covers
       it. New output ``update_open``, high in Drain until the first batch
       forms in it. New output ``join_form``, high with a W5 formation
       while ``write_count`` + ``JoinMargin`` is at most ``wm_high``.
       ``eph_mode_late_batch_kept`` without R4. Assertion ``batch_any``
       implies ``read_any``.
   * - ``rtl/eph_scheduler.sv``
     - Ports ``own_safe`` (out) and ``own_busy`` (in), the wiring of the
       admission unit's new inputs, and ``join_form`` from the mode
       machine to the candidates
   * - ``rtl/eph_dmc.sv``
     - wiring of ``own_safe`` and ``own_busy`` between the scheduler and
       the refresh unit
   * - ``rtl/eph_settings.sv``
     - ``phyupd_limit`` reset 1,796
   * - ``dv/tb/eph_tb_pkg.sv``
     - ``default_policy()`` sets ``phyupd_limit`` to 1,796, because every
       top-level test loads it through LOAD_TIMING
   * - ``formal/sched_mode``
     - ``own_busy`` as a free input. Proves that no P1 is taken while it is
       high except a forced update's, that no batch formed while it is
       high is the update's, that R4 is gone (``mode_exit`` never codes
       it), and the existing bounds with ``GapCycles`` as before. The proof
       stays unbounded (``abc pdr``).
   * - ``model/pipeline.m``
     - R4 removed from ``exit_e`` and ``next_exit``. The own REFsb of the
       model follows the state machine at ``REFRESH_LIMIT`` - 1, with
       ``own_safe`` from the model's mode, room, update state and read
       ages, and Forced a fixed lead before the tick. Admission off while
       the own request is held, and the update's phase rule above. ``make
       model`` must pass with the new rule and its flag on.
   * - ``dv/tb/eph_cover_bind.sv``
     - ``reads_drained`` counted from R2 alone
   * - testbench
     - zero_loss prints the requests of capture's index by state (Early,
       Window, Forced), the largest merger stall, and the W5 chain joins,
       counted as batch bits that rise at an edge without ``batch_form``

Sideband ECC and scrubbing
--------------------------

This section describes the ECC build as built. Where the build departs from
the first plan, the subsection "As built" below says how.

The build option ``CFG.ecc`` adds sideband ECC for 40-bit ECC subchannels.
With it off, the block, its ports and its registers are exactly the 32-bit
block described above. With it on, every beat on the DFI carries 32 data
bits and 8 check bits, every line in DRAM holds its check bits, partial
writes become read-modify-writes, and a scrub unit walks a programmed range.

Ports
~~~~~

Only the DFI data ports change on the ECC build.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Port
     - Width, ECC build
     - Function
   * - ``dfi_wrdata``
     - 4 x 80
     - two 40-bit beats per phase, beat ``2k`` in bits [39:0]. Each beat is
       data [31:0] and check bits [39:32].
   * - ``dfi_rddata``
     - 4 x 80
     - the same layout on reads
   * - ``dfi_wrdata_mask``
     - 4 x 8
     - always 0, because every write is a full line

Code
~~~~

Each beat is one codeword of a Hsiao SEC-DED code with 32 data bits and 8
check bits, and a burst is 16 independent codewords. The parity-check
matrix H has 40 columns of 8 bits. The check-bit columns are the unit
vectors, so the code is systematic. The 32 data columns are distinct
weight-3 vectors, chosen so that every row of H holds exactly 12 data ones
(32 x 3 / 8). Balanced rows make every check bit a 12-input XOR, which keeps
the encoder and the syndrome to four XOR levels. Every column has odd
weight and no two are alike, so the syndrome of a single-bit error is its
column, and the syndrome of a double-bit error is a nonzero vector of even
weight, which no column equals.

The data columns are four rotation classes of weight-3 vectors. Walking the
weight-3 vectors in ascending order, a vector opens a class when none of its
eight rotations has been taken, until four classes are open (0x07, 0x0B,
0x0D and 0x13). Data bit ``8k + r`` takes class ``k``'s opening vector
rotated left by ``r`` bits. Every class puts three ones in each row, so
every row holds 12.

H is one constant table in ``eph_ecc_pkg``, written by a generator script
that is committed next to it (``rtl/gen_eph_ecc_h.py``). The script checks
the three rules before it writes the table, and ``make lint`` checks that
the committed table is what the script writes.

Check bits are ``c[i] = XOR of d[j] over the j with H[i][j] set``, and they
are stored XOR ``8'h03``. The syndrome is the read check bits XOR ``8'h03``
XOR the check bits computed from the read data. The constant cancels for
every stored codeword, so it changes no syndrome of a single, double or
poisoned codeword. Without it, a beat read as all zeros would be the clean
codeword of zero data, although it is the most likely pattern of a lost or
unpowered read. With it, such a beat has the syndrome ``8'h03`` and an
all-one beat ``8'hFC``, both even and so uncorrectable. The decoder
classifies the syndrome as follows.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Syndrome
     - Outcome
   * - zero
     - clean, data as read
   * - a data column ``j``
     - correctable, data bit ``j`` inverted
   * - a unit vector
     - correctable check-bit error, data as read
   * - the poison pattern
     - poisoned, which also reads as uncorrectable, data as read
   * - any other
     - uncorrectable, data as read

The poison pattern is ``8'h1F``, applied by inverting those five check bits
of a codeword after encoding. It has odd weight, and every column of H has
weight 1 or 3, so it is not a column and not zero. A poisoned codeword with
one further bit flip has the syndrome ``8'h1F ^ h``, which is nonzero (the
pattern is not the column ``h``) and even, so it reads as uncorrectable and
never as correctable. A genuine triple error can produce the poison syndrome,
which only affects the log's poison bit.

Encoder and decoder
~~~~~~~~~~~~~~~~~~~

``eph_ecc_encode`` and ``eph_ecc_decode`` each take a parameterised number
of beats and add at most one register stage, selected by a parameter. The
decoder's outputs per beat are the corrected data, the syndrome and the
correctable, uncorrectable and poisoned flags.

The encoder sits in ``eph_write_data_path`` after the write data buffer
read. The buffer's registered read and the merge slot feed the merge (below)
and the encoder's four XOR levels, and the first phase-selection register
after the fetch is their register stage. No cycle is added, so the fetch
time, the tCWL check of LOAD_TIMING and the write data timing are those of
the 32-bit block.

The decoder sits in ``eph_read_data_path`` on the registered DFI phases,
before line assembly, so every consumer of read data (the return buffer, the
merge buffer and the scrub unit) sees decoded data. It handles eight
codewords a cycle, two per phase. Syndrome, match against the 40 columns and
correction fit the stage, and its output register is the one stage added.
Host read latency grows by that cycle. The DFI figures (hit 40, conflict
118) do not change, because they are measured at the DFI.

The return buffer holds two error bits per line, one per 256-bit R beat,
set when a codeword in that half was uncorrectable or poisoned. They use 2
of the 40 unused bits of the 12 x fakeregfile_32x46 mapping. The read tag
FIFO carries, per RD, the read's destination (return slot, merge buffer
slot or scrub), its source for the logs and its burst address.

Checking of host reads can be disabled in ``ECC_CTRL``. Host reads then
return data as read with OKAY and are neither counted nor logged. Writes
are still encoded, and read-modify-write and scrub reads are always
decoded, counted and logged, so that no merge puts good check bits over an
error.

Read-modify-write
~~~~~~~~~~~~~~~~~

The block never writes a masked burst on the ECC build. An AXI write chunk
whose mask is not full is done as a read-modify-write. Capture's final half
burst is written as a full line whose second half is zero, so capture never
needs one (R17).

A partial chunk is inserted into both queues in one cycle. The write entry
is marked as a read-modify-write and given a merge buffer slot. The read
entry is tied to the write entry and its merge slot and is not returned to
AXI. Its write queue lookup is made against the queue as it was before the
write's own insert, so it finds the youngest older unissued write to the
line. It is blocked on that entry exactly as a host read behind a partial
write, and unblocked at its column issue. Writes to one line issue in insert
order, so the read then sees every older write. Younger writes to the line
wait behind the read-modify-write entry by the same-address rule, so nothing
changes the line between the read and the write. The read queue's insert
port is taken in the order host read, partial chunk, scrub lookup, and the
loser waits a cycle.

An AXI write chunk whose line has an unissued read-modify-write entry waits
at insert, and the AXI writes behind it wait too. Without this, every later
host write to the line would sit in the write queue behind the
read-modify-write for the whole wait for its read (a read phase, about 400
cycles), and a host that rewrites one line every 16 cycles would hold about
25 entries that capture's budget counts on. An AXI chunk held at insert,
by this rule or by the cap below, does not count as waiting in the
alternation with capture or for the scrub write-back.

The read queue gets ``rmw_max`` + 1 entries on top of ``rq_depth`` on the
ECC build, reserved for read-modify-write reads and the scrub read, so
neither ever takes an entry that a host read needs. These reads are pending
reads like any other for batch formation and ownership. A read-modify-write
read is due by ``batch_time`` like a host read, and the scrub read has its
own rules (below).

The write entry is not pending until the decoded line is in its merge slot.
The merge buffer has ``rmw_max`` + 1 slots of 512 data bits and 16
uncorrectable flags, in flops (2,640 bits), written by the read data path
and read by the write data path. Slot ``rmw_max`` belongs to the scrub.

At issue the write data path reads the write data buffer and the merge slot
in the same cycle and merges them byte by byte under the entry's mask, so
the write data buffer keeps its single write port. The merged line is then
encoded. A codeword is written poisoned when the read flagged it
uncorrectable or poisoned and the mask does not cover all four of its bytes.
A codeword that the mask covers gets fresh check bits whatever the read
found (R17), and the read's error in it is neither counted nor logged, so
that a partial write over a line that was never written does not take the
first-error log. A correctable codeword is written back corrected, so a
read-modify-write also scrubs its line. The merge slot is freed with the
write entry.

At most ``rmw_max`` (4) read-modify-write entries are in the write queue. A
further partial chunk waits at insert, and the AXI writes behind it wait
too. Capture writes do not wait for it, because a held AXI chunk does not
count as waiting. Read-modify-writes and the writes held behind them
therefore take at most four of the 64 write queue entries that capture's
budget counts on. The one exception is a capture write to a line with a
waiting read-modify-write, which capture cannot hold back. It happens only
when the host writes partial lines into the trace buffer while capture
runs, which already spoils the stored image, and no capture bound is
claimed then.

The oldest pointer and ARM
~~~~~~~~~~~~~~~~~~~~~~~~~~

The zero second half of capture's final line lands on record ``H`` mod
``2 * size``, which after a wrap is record ``H - 2 * size``, the oldest
record. On the ECC build, when ``H`` is odd, the oldest pointer is
therefore the address of record ``max(0, H + 1 - 2 * size)``, and ARM is
refused with ``EPH_ERR_ARM_SIZE`` when ``pre_count + 1 + post_count`` is
above ``2 * size - 1``, so that the pre-trigger records are still kept.

Host reads
~~~~~~~~~~

A host read returns corrected data with OKAY. An R beat whose 256 bits hold
an uncorrectable or poisoned codeword carries SLVERR and the data as read,
and the other R beat of the line is OKAY. A read served from the write data
buffer is not checked and is OKAY. Bursts answered with any SLVERR beat are
not counted in HOST_READS and LAT_SUM, as for other error responses.

The decode stage adds a cycle to every read from DRAM, so the bounds for a
read accepted in a power state are 56 cycles in power-down and 239 in
self-refresh on the ECC build, instead of 55 and 238.

Scrubbing
~~~~~~~~~

``eph_scrub`` walks the range ``scrub_base`` to ``scrub_base +
scrub_size - 1`` in burst addresses, one line at a time, and wraps to the
base at the end, counting a pass. It starts lines while
``ECC_CTRL.scrub_enable`` is set, the range is not empty, INIT_DONE is set,
init is not running, no fill runs and the power unit is in its active
state, in any capture state. Before init the scheduler must see no request,
and after a warm reset the DRAM may still be in self-refresh, so an enable
written earlier is kept and takes effect once init is done.

The scrub has one line outstanding. Its burst address is latched when the
line starts and is used for the lookup, the read, the insert compare and
the write-back. A line ends in exactly one of three ways: its data is in the
scrub's merge slot with no correctable codeword, its write-back is dropped,
or its write-back entry is freed. The next line starts ``scrub_interval``
cycles after the previous one started, or when the previous one ends,
whichever is later, so the merge slot and the reserved read entry are
never shared by two lines. An outstanding line always runs to its end, also
when ``scrub_enable`` is cleared. A restart (LOAD_TIMING, or
``scrub_enable`` set again) only sets the position of the next line.

A line starts with a lookup in the write queue for an unissued write to its
burst address, on the read queue's insert port in a cycle that no host read
or partial chunk takes.

* Any unissued write to the line: the line is skipped, because it will be
  rewritten. The walk moves on.
* Otherwise the scrub read enters its reserved read queue entry, with the
  scrub's merge slot as destination.

The scrub read is not counted by ``batch_time`` or ``batch_count``. It joins
a batch only if no host batch read addresses its bank, so it never holds a
bank against a host read, neither by its hit, which would hold the PRE that
a host read to another row needs, nor by its own PRE or ACT. Among batch
reads it comes last: its RD is taken only when no host batch read is a ready
hit, and its PRE and ACT only in a cycle without a ready host batch row
command. R2 counts a batch with host reads done when no host batch read is
left, so such a phase never waits for the scrub read, which then waits for
a later one. R2 drops the batch, and this clears the scrub read's bit
without making it a cut read, so it neither makes the next phase due nor
heads its batch, and ``scrub_wait`` and the bank and index rules above
still decide when it is served.

A scrub read that has waited ``scrub_wait`` cycles makes a read phase due
on its own, through P1 as usual, which needs capture to be safe, only while
no unblocked host read waits, and only while its bank index holds no queued capture write and is not capture's
next index. In capture's index its PRE would wait for capture's write
recovery (118 clocks), so the phase would reach the idle limit of R2 before
its RD and be formed again and again. In a phase that the scrub read alone
made due, it counts as a host batch read for ownership, P2 and R2, so the
phase ends after its RD. Scrub reads are outside the host read bound, and
the scrub read is never the urgent owner.

When the line is back in the merge slot:

* No error: the line ends.
* Only uncorrectable or poisoned codewords: they are counted and logged, and
  the line is not written back.
* A correctable codeword: the scrub inserts a write-back, a write entry with
  an empty mask tied to the scrub's merge slot. The merge at issue writes
  every correctable codeword corrected with fresh check bits, and every
  uncorrectable one poisoned with its data as read, so good check bits never
  cover an error.

The scrub compares every write queue insert with its line from the cycle its
read is inserted until its write-back is inserted. A matching insert, from
capture, the host, a read-modify-write or a fill, drops the write-back,
because the newer write already holds newer data, and any uncorrectable
codeword it does not replace is caught by that write's own read-modify-write
or by the next pass. A write inserted after the write-back is ordered behind
it by the same-address rule. The write-back takes the capture and AXI insert
port only in a cycle in which neither waits.

A host or read-modify-write read looked up while a scrub write-back to its
line is queued does not match it and reads DRAM. The write-back holds what a
read of DRAM decodes to, so both answers are the same, and the scrub never
holds a host read back. The lookup skips the write-back only when it is
the youngest unissued write to the line, and it is then the only one,
because the scrub read was skipped if an older write was unissued, and any
write inserted after the scrub read would have dropped it.

The scrub's read and write-back do not count as work for the power unit.
Its idle counter ignores them, and power-down and self-refresh entry wait
only for an outstanding scrub line to end, because the scrub starts no line
outside the active state, nor once the idle count has reached the entry. Lines resume when other work or a refresh wake
brings the bus back to the active state. An idle block therefore scrubs
only until it enters power-down (``idle_pd`` cycles), and firmware that
wants an idle block scrubbed sets ``idle_pd`` to 0.

Fill
~~~~

The FILL command writes zero data with valid check bits (``8'h03``, the
stored check bits of zero data) over the scrub range. It is accepted only
while the capture state is Idle or Done, init is done and not running, and
no write is in the write queue or on its way to the DFI. The fill unit
inserts one full-line write every 3 cycles at most through capture's insert
port, which is free while capture is disarmed, alternating with AXI when
both wait, and sets ``fill_done`` when the last fill write has left the
DFI.
ARM, LOAD_TIMING, RUN_INIT and FILL are refused with ``EPH_ERR_LOCKED``
while a fill runs. The scrub starts no line during a fill.

Host accesses during a fill are served and ordered with the fill writes by
insert order. The fill offers a write only once a two-bit counter, loaded
with 2 at each fill insert, has run down, so fill writes are at least 3
cycles apart, and it holds each offer until the write queue takes it. The
fill then stands in for capture at the zero-loss rate, and the latency
budget, the admission cost and the loss budget's stall cases hold for it as
they do for capture. It causes no FIFO pressure, which never holds W5 off
during a fill. No fill write is a capture write, so ``capture_age_cap``
does not apply to it.

From the last insert until ``fill_done`` the fill raises ``fill_draining``,
which ``eph_dmc`` ORs into the scheduler's headroom input, so no read phase
is admitted. Without it, a host that always has a read waiting keeps the
room open once the fill stops inserting, P1 follows every return to Write,
and the last fill writes issue only at ``age_cap``, one U phase each.

The fill's budget under a host that has a read waiting in every cycle, with
the reset values, no PHY update and no host writes, has two parts. While it
inserts, the write queue is full only after a phase that outruns its cost,
which R3 cuts with the fill held for at most 24 cycles (the loss budget's
R3 row). The next phase needs the queue back at its admission level, at
most 39 entries for ``batch_min`` reads, which takes 25 bursts at 0.144 a
cycle (174 cycles) after the cut phase's stop of at least 60 cycles. Cuts
are therefore at least 234 cycles apart, and ``S`` lines are inserted
within ``3 S x 234 / 210`` = 3.343 ``S`` cycles. After the last insert the
terms are these.

.. list-table:: Fill tail after the last insert
   :header-rows: 1
   :widths: 70 30

   * - Term
     - Cycles
   * - a read phase under way, P1 to the first WR
     - 170
   * - a full write queue drained at 0.477 burst a cycle (0.144 net and
       capture's 1/3)
     - 134
   * - a REFsb of an index that holds fill writes (refresh term)
     - 138
   * - a W5 phase, which the hold does not stop
     - 106
   * - WR to the last data phase, tCWL + 8 clocks
     - 14
   * - FILL_DONE status delay
     - 2
   * - total
     - 564

The interface gives the sum as ``3.35 S + 570`` cycles. A W5 phase or a
refresh at ``refresh_limit`` during the inserts fills the queue for up to
132 cycles (the loss budget's W5 row), which the bound does not cover. With
no read waiting the fill is paced the same way, so an idle fill takes 3
cycles a line.

Outcomes on one line
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - scrub would read a line with an unissued write (capture, host,
       read-modify-write, fill or a scrub write-back)
     - the line is skipped
   * - capture, host or fill write inserted after the scrub read and before
       its write-back
     - the write-back is dropped, and DRAM holds the newer write
   * - write inserted after the scrub write-back
     - issues after it, and its bytes win
   * - host read while a scrub write-back to the line is queued
     - reads DRAM and returns corrected data, or SLVERR for an
       uncorrectable codeword, the same as after the write-back
   * - scrub read and host read of the line outstanding together
     - both read DRAM. The order is free.
   * - partial host write behind an older queued write to the line
     - its read waits for that write's WR, then merges over it
   * - write to the line inserted after a partial write
     - waits for the read-modify-write's WR, then issues
   * - host read inserted after a partial write to the line
     - blocked until the read-modify-write's WR, then reads DRAM
   * - read-modify-write read finds an uncorrectable codeword that the mask
       covers fully
     - the codeword gets the new data and fresh check bits
   * - read-modify-write read finds an uncorrectable codeword that the mask
       does not cover fully
     - the codeword is written poisoned. Later reads give SLVERR for its R
       beat, and the scrub logs it without writing it back.
   * - capture stop with a held record
     - the final line is written full, with the second half zero
   * - FILL while a host write is queued
     - refused with ``EPH_ERR_LOCKED``
   * - RUN_INIT during a fill
     - refused with ``EPH_ERR_LOCKED``
   * - ``scrub_enable`` set before init is done
     - kept. The first line starts once INIT_DONE is set.
   * - ``scrub_enable`` cleared, or LOAD_TIMING applied, with a scrub line
       outstanding
     - the line runs to its end, write-back included. The next line starts
       at the base, or not at all if the enable is clear.
   * - host write chunk to a line whose read-modify-write waits for its read
     - waits at insert, and the AXI writes behind it too, until the
       read-modify-write's WR
   * - scrub enabled on an idle block
     - lines run until power-down entry and resume on wake

Registers
~~~~~~~~~

The ECC registers exist only on the ECC build. On the 32-bit build their
offsets are unmapped. CMD gains FILL [5] on the ECC build, and IRQ_STATUS and
IRQ_ENABLE gain ECC_UNCORRECTABLE [6], ECC_CORRECTED [7] and FILL_DONE [8].

.. list-table::
   :header-rows: 1
   :widths: 8 18 10 12 52

   * - Offset
     - Register
     - Access
     - Reset
     - Fields
   * - 0x01C
     - ECC_CTRL
     - RW
     - 0x00000001
     - check_enable [0], scrub_enable [1], ce_threshold [31:16] (0 is off)
   * - 0x020
     - ECC_INJECT_DATA
     - RW
     - 0
     - data bits to invert [31:0]
   * - 0x024
     - ECC_INJECT
     - RW
     - 0
     - check bits to invert [7:0], beat [11:8], arm [16]
   * - 0x028
     - ECC_LOG_CLEAR
     - WO
     - 0
     - clear the correctable log [0], the uncorrectable log [1]
   * - 0x0AC
     - SCRUB_BASE
     - staging
     - 0
     - burst address [26:0]
   * - 0x0B0
     - SCRUB_SIZE
     - staging
     - 0
     - size in bursts [26:0]
   * - 0x0B4
     - SCRUB_INTERVAL
     - staging
     - 1024
     - cycles between line starts [23:0]
   * - 0x0B8
     - SCRUB_WAIT
     - staging
     - 2048
     - cycles after which a scrub read makes a read phase due [15:0]
   * - 0x188
     - ECC_CORRECTED
     - RO
     - 0
     - correctable codewords found
   * - 0x18C
     - ECC_UNCORRECTABLE
     - RO
     - 0
     - uncorrectable and poisoned codewords found
   * - 0x190
     - ECC_CE_ADDR
     - RO
     - 0
     - burst address of the first correctable codeword [26:0]
   * - 0x194
     - ECC_CE_INFO
     - RO
     - 0
     - beat [3:0], syndrome [15:8], source [17:16], valid [31]
   * - 0x198
     - ECC_UE_ADDR
     - RO
     - 0
     - burst address of the first uncorrectable codeword [26:0]
   * - 0x19C
     - ECC_UE_INFO
     - RO
     - 0
     - beat [3:0], syndrome [15:8], source [17:16], poisoned [18], valid [31]
   * - 0x1A0
     - ECC_STATUS
     - RO
     - 0
     - fill_busy [0], fill_done [1], scrub_busy [2], inject_armed [3]
   * - 0x1A4
     - SCRUB_POS
     - RO
     - 0
     - burst address of the current scrub line [26:0]
   * - 0x1A8
     - SCRUB_PASSES
     - RO
     - 0
     - completed passes over the range
   * - 0x1AC
     - RMW_COUNT
     - RO
     - 0
     - read-modify-writes issued

Source is 0 for a host read, 1 for a read-modify-write read and 2 for a scrub
read. The counters count codewords, saturate and are cleared by
COUNTER_CLEAR, like the others, and so are SCRUB_PASSES and RMW_COUNT. A log
takes the first codeword of its kind found while its valid bit is low,
holds it until ECC_LOG_CLEAR, and takes an error found in the cycle of the
clearing write. Within one decode cycle, which can hold the end of one line
and the start of the next, the first line in RD order wins, and within a
line the lowest beat. ECC_UNCORRECTABLE in IRQ_STATUS is raised when
the uncorrectable log is taken, and ECC_CORRECTED when ECC_CORRECTED reaches
or passes ``ce_threshold``, once per crossing. The decoder finds up to
eight codewords a cycle, so the counters may step by up to eight.

SCRUB_BASE, SCRUB_SIZE, SCRUB_INTERVAL and SCRUB_WAIT are staging registers
under the existing rules and take effect through LOAD_TIMING, which also
sets the next scrub line to the base. LOAD_TIMING refuses the range with
``EPH_ERR_BUFFER`` when ``scrub_base + scrub_size`` is above 2^27 bursts,
and the policy with ``EPH_ERR_POLICY`` when ``scrub_interval`` or
``scrub_wait`` is zero. STATE.WRITES_BUSY also covers fill writes and
scrub write-backs. ECC_CTRL and the injection registers may be written
at any time. Setting ``scrub_enable`` when it was clear sets the next scrub
line to the base.

Injection inverts the chosen data and check bits of beat ``beat`` of the
first write whose write data buffer read falls in a cycle after the APB
write that sets ``arm``, whatever its source, after encoding and poisoning.
``arm`` clears itself when that write's data has been sent. A fill or scrub write can
therefore carry the injected error.

FILL is refused with ``EPH_ERR_LOCKED`` when its conditions above fail, and
with ``EPH_ERR_BUFFER`` when the scrub range is empty.

Budgets
~~~~~~~

The targets of the requirements hold on the ECC build with scrubbing at its
reset interval and single-bit errors injected by the device model, because
the ECC build changes them by the amounts below.

* Timing: the encoder and decoder are a 12-input XOR per check bit and a
  40-way 8-bit compare per codeword behind registered inputs, well inside
  1.667 ns. The merge adds a 2-input mux per byte ahead of the encoder.
  The read queue's age pick grows from 32 to 37 entries, one more block of
  16 in select 1.
* Host read latency: the decode stage adds 1 cycle. A scrub RD in a read
  phase is taken only when no host batch read is a ready hit, so it can
  delay the next host RD by at most one column spacing, 3 cycles with
  tCCD_L, and its ACT can delay a host ACT by at most tRRD_L, 3 cycles. It
  never shares a bank with a host batch read, so it adds no chain link. A
  scrub RD in the phase before the read adds 2/3 burst of backlog and a
  queued scrub write-back one burst, which lengthen a recovery at 0.144
  burst a cycle by about 12 cycles. ``LateAge`` already counts the decode
  cycle and the scrub's RD and ACT, so the late read bound of 1,024 cycles
  holds on the ECC build as stated. Cases A and C, which W5 serves, reach
  at most 891 + 53 + 6 + 26 = 976 cycles with the RD by cycle 950, and A1
  reaches 950 + 12 + 6 + 1 = 969. The worst covered case therefore grows
  from 969 to 976 cycles, 48 under the limit. A phase made due by the scrub
  alone forms only while no host read waits, so it is not inside these
  cases.
* Loss: a scrub RD adds 2 cycles to a read phase and a queued write-back
  one burst, 5 cycles of merger margin in all. The worst covered merger
  stall grows from 144 to 149 of 156 cycles (a REFsb of capture's index
  with a phase run during it), the W5 row without a join from 132 to 137,
  the W5 row with a joined fourth link from 108 to 113, and the REFsb row
  at an ``own_safe`` cycle from 123 to 128. A phase made due by the scrub alone
  forms only while no host read waits and no capture write to its bank
  index is queued, and lasts
  about 20 cycles without writes, far less than the full read queue's
  phase of the loss budget.
* Utilization on capture alone: the utilization run saturates the bus, so
  capture is never safe and the scrub forms no phase of its own. Its read
  waits in its reserved entry and costs nothing, and the scrub makes no
  progress while capture saturates the bus.

Read-modify-writes are outside the zero-loss load. Each partial write costs
one extra RD (2 cycles of data bus), usually a row activation in its bank
for the read and another for the write, and a wait in the write queue until
a read phase has served its read, about ``batch_time`` plus the phase. Its
write is then a full WR. With four read-modify-writes in the queue, capture
has 60 entries, which costs 4 x 3 = 12 cycles of the merger's 156-cycle
margin when the queue is full.

Scrub reset values
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Reset
     - Reason
   * - ``scrub_interval``
     - 1024
     - one line every 1,024 cycles is one scrub read for 64 host reads of
       the zero-loss load, about 0.2% of the data bus, and it joins host
       read phases (one every 394 cycles or so), so it adds no turnaround
       there. A full pass over 8 GiB then takes 2^27 x 1,024 cycles, about
       229 s, when the scrub line's bank is free of host batch reads at the
       next phase, as it is in most phases.
   * - ``scrub_wait``
     - 2048
     - more than five read phase periods of the host load, so the scrub
       makes no phase of its own while host reads flow. On capture alone at
       the zero-loss rate every line needs a phase of its own, about 20 of
       2,048 cycles (1% of the bus), and a line in capture's bank index
       also waits until capture leaves it, up to about 1,536 cycles. A pass
       over 8 GiB then takes between 2^27 x 2,048 and 2^27 x 3,584 cycles,
       about 458 s to 800 s.
   * - ``rmw_max``
     - 4
     - a build constant. Four read-modify-writes cost capture 12 cycles of
       margin, and a partial write waits at insert only when four are
       already waiting for their reads.

As built
~~~~~~~~

The ECC build is ``EphCfgEcc``. ``EphCfgBuild`` selects it when the macro
``EPH_ECC_BUILD`` is defined, and the file lists ``rtl/eph_dmc_ecc.f`` and
``rtl/eph_dmc_asap7_ecc.f`` define it ahead of the normal lists, so lint,
elaboration, synthesis and the testbench take either build from one source.

The read queue's reserved entries are fixed by index. Entry ``rq_depth + k``
holds the read of merge slot ``k`` and the last entry holds the scrub read,
so no entry is allocated and the scheduler knows the scrub read by its
index. The queue status module leaves them out of the insert pick.

A read-modify-write read is not looked up in the write queue. The write
queue gives it, at the write's own insert, the same-address match that the
write itself is held behind (the youngest older unissued write to the line),
which is the entry that the plan's lookup would find. The read request waits
in a register of ``eph_rmw_track`` until the read queue takes it, and the
read queue holds it in an insert stage of its own, so that host reads
blocked on partial writes can never hold back those writes' own reads. A
blocker that issues while the request waits unblocks it. ``eph_rmw_track``
also holds the merge slot state and the holds at insert.

The read data path decodes on the registered DFI phases and keeps the data
as read beside the decoder for host reads with checking off. The tag FIFO
carries the entry's kind, slot, burst address and covered codewords, and
``check_enable`` is sampled per RD at issue. ``eph_read_ecc_event`` forms
the counts and the first codewords of each decode cycle for the logs. The
return buffer is 514 bits wide, its two error bits in the spare bits of the
register file macros.

The merge buffer (``eph_merge_buffer``) has a registered read port, aligned
with the write data buffer's registered read. The merge, encoder, poison
and injection follow in the cycle after it, and the first phase-selection
register closes it, as planned.

The scheduler's batch formation, eligibility, cut reads and admission
summaries moved from ``eph_sched_candidates`` into ``eph_sched_batch``,
which also applies the scrub read's rules. The registers of the ECC build
are in ``eph_ecc_regs``.

The fill's writes carry tag 1, which no write outside capture uses, so
``eph_fill`` counts its own writes out on ``wr_done`` and host writes
inserted during a fill do not hold ``fill_done``. The fill and capture keep
every offer on capture's insert port until it is taken. ``fill_busy`` stays
high in the cycle of the ``fill_done`` pulse, so ``eph_ecc_regs`` sets
FILL_DONE on the edge at which FILL_BUSY falls.

An ECC_INJECT arm is open until a fetch claims it. ``eph_ecc_regs`` counts
the claimed writes whose data has not been sent and clears the arm's read
back only at the send of the latest claim, so an arm written while an
injected write is on its way is kept for the next write.

The power unit gives the scrub its own start condition, ``scrub_allowed``,
which is the active state less the cycles in which the idle count has
reached ``idle_sr``, or ``idle_pd`` with the refresh account settled. A
line could otherwise start in the very cycle in which power-down became
due. The entry was then withdrawn after its PREab, and on an idle block
this repeated with every line, so the block never entered power-down.

Verification
~~~~~~~~~~~~

The decoder proof in ``make formal`` shows, for all data, that a single-bit
error in any data or check bit is corrected, that every double-bit error is
flagged uncorrectable and never corrected, that a poisoned codeword with or
without one further flip is flagged uncorrectable and never corrected, and
that all-zero and all-one beats are flagged uncorrectable. The same
properties are concurrent assertions, and a unit testbench checks the
encoder and decoder against an independent model of the code written from
this section.

The device model and the PHY model already take 40-bit beats, bit flips
and stuck bits, and the reference model has its own implementation of the
code, checked by a unit testbench. The top-level tests, written once the
block is wired, cover the cases of the table above, reset in
mid-scrub, mid-fill and mid-read-modify-write, a scrub line outstanding
across a clear of ``scrub_enable`` and across LOAD_TIMING, an enable set
before init, scrubbing into power-down and out, host reads during a fill,
and both builds in lint, elaboration and CI.

Two ranks
---------

The build option ``CFG.ranks`` (1 or 2) adds a second rank on the same
subchannel. The two ranks share the CA bus and the data bus and have a chip
select each. Each rank holds 8 GiB, so the AXI address of a two-rank build
has 34 bits. A two-rank build also runs a one-rank DIMM: the LOAD_TIMING
field ``ranks`` gives the ranks present, and with one present the block
behaves as the one-rank build does. ``CFG.ranks`` and ``CFG.ecc`` combine
freely. This section is the plan for the build. The timing engine, the
address map and the data path are built first, and the refresh and
scheduler rules for two ranks follow once the read-service rules they rest
on are final.

Builds
~~~~~~

The macro ``EPH_RANKS_BUILD`` selects the two-rank geometry in ``eph_pkg``,
in the way ``EPH_FORMAL_BANKS`` selects the formal one, and ``EphCfgBuild``
then takes a configuration with ``ranks`` = 2. Without the macro every width,
array and port is exactly that of the one-rank block. The rank is carried
in the top bit of the burst address, of the bank id and of the rank index
(below), so no field of zero width is needed at one rank. The fields added
at one rank are the DFI command's chip select, a constant 1, and the rank
mask and rank fields of the timing set, tied to their reset values because
their registers are absent. None of them reaches a port or a used net, and
synthesis removes them. ``eph_dmc`` stops elaboration
with an error when ``CFG.ranks`` differs from ``MaxRanks``, so a two-rank
configuration cannot be built without the macro's ports.

.. list-table::
   :header-rows: 1
   :widths: 18 26 16 40

   * - Build
     - File list
     - Configuration
     - Runs
   * - base
     - ``rtl/eph_dmc.f``
     - ``EphCfgDefault``
     - its whole suite, ``dv/tests/ci_tests.txt``
   * - ECC
     - ``rtl/eph_dmc_ecc.f``
     - ``EphCfgEcc``
     - its whole suite, ``dv/tests/ecc_tests.txt``
   * - full (ECC and two ranks)
     - ``rtl/eph_dmc_ranks_ecc.f``
     - ``EphCfgRanksEcc``
     - ``dv/tests/ranks_tests.txt``: the two-rank tests and the target
       tests with two ranks present
   * - two ranks without ECC
     - ``rtl/eph_dmc_ranks.f``
     - ``EphCfgRanks``
     - lint and elaboration only

The two-rank build without ECC is not a supported configuration until its
own tests run in ``make check``, because the masked half burst at capture
stop exists only without ECC and no other build runs it. The README lists
the supported builds. ``make synth``, ``pnr``, ``equiv`` and ``gate`` take
the full build with ``RANKS=2``, as they take the ECC build with ``ECC=1``.
The synthesized netlists of the base and ECC builds are checked equal to
those of the revision before the feature, unit by unit, to show that the
one-rank builds did not change.

Shared definitions
~~~~~~~~~~~~~~~~~~

These changes to ``eph_pkg`` are fixed before unit work starts. Every name
not listed keeps its meaning. At one rank each new width equals the old one.
Units size their state from the package and choose their two-rank logic
with ``CFG.ranks``, and ``eph_dmc`` checks that the two agree.
Every ``eph_cfg_t`` literal, the small configurations of the formal
harnesses and unit testbenches among them, gains ``ranks: 1``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Definition
     - Change
   * - ``eph_cfg_t``
     - a last field ``int unsigned ranks``, 1 in ``EphCfgDefault``.
       ``eph_cfg_with_ranks(cfg)`` returns ``cfg`` with ``ranks`` = 2.
       ``EphCfgRanks`` is ``eph_cfg_with_ranks(EphCfgDefault)`` and
       ``EphCfgRanksEcc`` is ``eph_cfg_with_ranks(EphCfgEcc)``.
       ``EphCfgBuild`` is ``EphCfgRanksEcc`` with both macros defined,
       ``EphCfgRanks`` with ``EPH_RANKS_BUILD`` alone, and as now otherwise.
   * - ``RankBits``
     - 1 with ``EPH_RANKS_BUILD``, 0 without
   * - ``MaxRanks``
     - ``1 << RankBits``
   * - ``AddrWidth``, ``BurstAddrWidth``
     - ``33 + RankBits`` and ``27 + RankBits``, so ``eph_addr_t`` and
       ``eph_burst_addr_t`` widen, and with them every request, log and
       pointer that carries an address
   * - ``RankIndexBits``, ``RankIndexes``
     - ``RankBits + BankIndexBits`` and ``1 << RankIndexBits``. A rank index
       is ``{rank, bank index}``, 0 to 7 at two ranks.
   * - ``BankBits``, ``NumBanks``
     - ``RankIndexBits + BankGroupBits`` and ``1 << BankBits``, so the bank
       id ``{rank, bank, bg}`` runs to 63 and every per-bank vector widens
   * - ``RankBanks``, ``RankGroups``
     - ``BankGroups * BanksPerGroup`` (32, the banks of one rank) and
       ``MaxRanks * BankGroups``, the bank groups of all ranks, indexed
       ``{rank, bg}``
   * - ``eph_dram_addr_t``
     - ``bank`` is ``RankIndexBits`` wide and holds ``{rank, bank}``
   * - ``eph_bank_id(bg, bank)``
     - takes a rank index as ``bank`` and returns the ``BankBits``-wide id
       ``{bank, bg}``, so its callers are unchanged
   * - ``eph_dfi_cmd_t``
     - ``bank`` stays the device's bank field, and a first field
       ``logic [MaxRanks-1:0] cs`` holds the chip selects, bit ``r`` for
       rank ``r``
   * - ``eph_bank_evt_t``
     - ``bank`` is a bank id. With ``all`` it names the rank whose banks
       close (PREab or REFab of that rank).
   * - ``eph_ref_req_t``
     - ``index`` is a rank index. With ``all`` its rank names the rank of
       the REFab.
   * - ``eph_hash_t``
     - first fields ``logic two_ranks`` (two ranks present) and
       ``logic [RowBits-1:0] rank``, the rank's row mask, both zero with one
       rank present
   * - ``eph_timing_t``
     - first fields ``logic two_ranks`` (two ranks present) and
       ``logic [7:0] rank_rd_rd``, ``rank_wr_wr``, ``rank_rd_wr`` and
       ``rank_wr_rd``, above the one-rank fields, which keep their bit
       positions. ``EphTimingDdr5_4800`` sets 0, 16, 16, 18 and 14.
   * - ``eph_rank_of(bank)``
     - a function that returns the rank of a bank id as an ``int``, always
       0 at one rank

Addresses
~~~~~~~~~

The rank is burst address bit 27, above the row, XORed with the parity of
the row ANDed with the programmable 16-bit mask ``hash.rank``, as the bank
group and bank bits are hashed. ``eph_addr_map`` forms it beside the other
hashed bits and places it in the top bit of ``dram_addr.bank``. With
``two_ranks`` clear the rank is 0 whatever the mask and bit 27.

With a zero mask each rank is one half of the address space, and sequential
capture stays in one rank until it crosses 8 GiB. With a mask, the rank
changes with the row, so capture changes rank at most once per row, every
2^11 bursts (128 KiB), and at every row with a mask of 1. The AXI port
answers a burst whose last byte lies at or above 2^33 times the ranks
present with DECERR and makes no DRAM access, as for a burst past 2^33
today. The trace buffer may cross the rank
boundary, and LOAD_TIMING refuses a buffer, scrub or fill range that
reaches past the ranks present (registers, below).

Bank state and scheduler stages
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bank table, the queue entries' bank fields, the row-hit updates at
insert and at ACT, the ready stage's per-bank lookups and the per-bank masks
of the select stages cover ``NumBanks`` = 64 banks. The scheduling rules
are unchanged except for the rank order of a read phase (Rank-switch
spacings), and a rank switch is a timing constraint that the ready stage
sees like any other. A PREab or REFab event closes the 32 banks of its rank
only. The select 1 mask of bank groups with a column command in flight is
kept per ``{rank, bg}``.

The ready stage computes a column candidate's readiness a cycle ahead, so
it has not yet seen a column command of the other rank that is in select 2
or select 3. Select 1 therefore masks every column candidate of the other
rank while a column command is in select 2 or select 3. A pick across the
ranks is then made from readiness that includes the last column command,
and it is placed exactly ``rank_rd_rd`` or ``rank_wr_wr`` after it when
nothing else constrains it. Without the mask such a pick lands early, is
refused by the exact check, and is placed 21 to 24 clocks after the first
command in place of 16.

Every command that names a rank (PREab, REFab, PDE, PDX, SRE and SRX) carries
its rank from the candidate to the DFI, in the rank bit of its bank id, and
every bank test on such a command covers the 32 banks of that rank only:

* the refresh candidate in ``eph_sched_candidates`` offers PREab while a
  bank of the refresh's rank is open, and a non-urgent PREab waits for no
  hit outside that rank,
* the issue stage's ``live_open`` tests for PREab and REFab take that
  rank's banks,
* ``eph_cmd_banks`` gives PREab and REFab the banks of their rank, and
  ``eph_cmd_meets`` (the in-flight drop, ``row_drop`` and the select 1
  masks) compares against those banks only,
* the timing engine's ``row_meets_col`` refuses a PREab or REFab only in a
  cycle with a column command to its own rank. PDE, PDX, SRE and SRX still
  keep every column command out of their cycle, because the other rank
  terminates the bus for that command's data.

Capture's writes to one rank therefore never hold off the other rank's
PREab or REFab, which would otherwise wait for a cycle with no column
command and no open bank anywhere, and so have no bound.

The widening lengthens three kinds of path. The ready stage's lookups of
bank state, readiness and ownership by each entry's bank id become 64:1
selects, one 2:1 level more than today. The masks built from the entries
(``used_bank``, ``hit_bank``, the batch and index masks) double in count but
not in depth. The timing engine's look-ahead per bank doubles in count and
its per-group and per-rank terms gain a rank select. The scheduler's last
layouts meet the clock at the slow corner by 23.0 ps (32-bit) and 56.5 ps
(ECC) (``make pnr``), and the whole design's synthesis estimate by 24 ps and
27 ps (``make synth``). One more mux level on the ready stage's paths can
take all of that.
The widened ``eph_scheduler`` and ``eph_timing_engine`` are therefore
synthesized and timed at 600 MHz on the full build before the rest of the
feature is built.

If the ready stage misses, a stage is added in front of it that registers
each entry's bank view (bank open and row match, column, ACT and PRE
readiness, and the ownership and refresh masks of its bank), so the ready
stage starts from registered per-entry bits. The pipeline is then five
cycles deep. The timing engine's look-ahead grows with it (``LookCycles``
from 4 to 5), the select 1 in-flight masks cover one more cycle of issued
commands, and every command waits one more cycle from its request. The DFI
latencies of a hit and a conflict are measured from the command slot and do
not change. The figures that rest on the pipeline depth change with it:

* the first WR after R3 or R2, and with it the constant of ``stop(n)``,
* ``QuiesceCycles`` and the reset value of ``phyupd_limit``,
* the REFsb ACT hold and ``LateLead``,
* the bound on an idle read and the host read budget,
* the three in-flight PRE registers, which gain a fourth.

The loss budget and the update's grant limit are recomputed from these
before that stage is built. The select stages compare each entry's bank id with the
banks of the commands in flight, one bit wider than today, which adds no
logic level. A select stage that misses nonetheless is split in the same
way, with the same cost of one cycle.

Timing engine
~~~~~~~~~~~~~

Every per-bank timer is kept per bank id, and the per-bank-group timers
(tRRD_L, tCCD_L, tCCD_L_WR, tWTR_L) per ``{rank, bg}``. The device-wide
timers are kept per rank: tRRD_S, tFAW (the last four ACTs of the rank),
tCCD_S, tWTR_S, the read-to-write turnaround, tPPD, the entry timer with tRFC
and tRFCsb, and the power timers (tPD, tCSR, and the hold of tCPDED, tXP and
tXS). These constrain one device, so a command to one rank never loads
another rank's device timers. Between ranks only the
shared buses constrain commands. The CA bus keeps its rule that the slot
after a two-clock command is free, across both ranks, and at most one column
and one row command are issued in a cycle. A PREab or REFab is held back by the same
cycle's column command only when that command goes to its own rank, a REFsb
only when it goes to its own rank index, and PDE, PDX, SRE and SRX by any
column command, as today. A PREab, REFab or REFsb checks and
loads only the timers of its own rank's banks.

The data bus takes the four rank-switch spacings. Each is a command-to-
command spacing in DRAM clocks from a column command of one rank to a column
command of the other. They are loaded into the other rank's existing column
timers, so no new timer is needed:

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - Placed command to rank ``r``
     - Loads, rank ``r``
     - Loads, the other rank
   * - RD
     - read timer tCCD_S, write timer ``tCL - tCWL + 10``
     - read timer ``rank_rd_rd``, write timer ``rank_rd_wr``
   * - WR
     - read timer ``tCWL + 8 + tWTR_S``, write timer tCCD_S
     - read timer ``rank_wr_rd``, write timer ``rank_wr_wr``

Each constraint is placed in the earliest legal slot of the four, as now,
through the same legal-slot compare, so no spacing is rounded up to a
cycle. With one rank present the second rank's timers are never consulted,
and its readiness is held off. ``init_flush`` loads every timer of both
ranks with its full spacing. Readiness outputs widen with the state:
``act_look``, ``pre_look``, ``rd_look``, ``wr_look`` and ``trcd_look`` per
bank id, ``refsb_look`` per rank index, and ``refab_look``, ``preab_look``
and the four power looks per rank.

Rank-switch spacings
~~~~~~~~~~~~~~~~~~~~

A burst holds the data bus for 8 clocks (BL16). Between bursts of the two
ranks the bus must also carry the first burst's strobe postamble, the
second burst's strobe preamble, and the change of termination, because the
rank that drove or took the data now terminates and the other rank's
termination is released. The reset values leave an idle gap ``G`` of 8
clocks between the last data clock of one burst and the first data clock of
the next.

The strobe figures are the programmable read and write preamble and
postamble settings of the JEDEC standard "DDR5 SDRAM" (JESD79-5), in its
mode register description: a preamble of at most 4 clocks and a postamble
of at most 1.5 clocks, for reads and for writes. These figures could not be
confirmed with the references at hand, so the largest settings are taken,
and together they round up to 6 clocks. No figure could be found for
the change of non-target termination between ranks, so 2 clocks are taken
for it, and ``G`` is 6 + 2 = 8. A PHY or DIMM that needs more is served by
programming the fields. With the reset set (tCL 40, tCWL 38), the data of a
RD starts tCL after it and that of a WR tCWL after it, which gives:

.. list-table::
   :header-rows: 1
   :widths: 20 40 14 26

   * - Field
     - Spacing
     - Reset
     - Same rank, for comparison
   * - ``rank_rd_rd``
     - ``8 + G``
     - 16
     - tCCD_S, 8
   * - ``rank_wr_wr``
     - ``8 + G``
     - 16
     - tCCD_S, 8
   * - ``rank_rd_wr``
     - ``tCL - tCWL + 8 + G``
     - 18
     - ``tCL - tCWL + 10``, 12
   * - ``rank_wr_rd``
     - ``tCWL - tCL + 8 + G``
     - 14
     - ``tCWL + 8 + tWTR_S``, 52

LOAD_TIMING refuses a set in which any spacing lets two bursts overlap:
``rank_rd_rd`` or ``rank_wr_wr`` below 8, ``rank_rd_wr + tCWL`` below
``tCL + 8``, or ``rank_wr_rd + tCL`` below ``tCWL + 8``.

A write-to-read switch to the other rank pays no tWTR, only the 14-clock
spacing, so a read phase of reads to the rank that capture is not writing is
cheaper than one to capture's rank. On capture alone with the rank mask set,
each rank change costs one ``rank_wr_wr`` spacing, 8 idle clocks every
2^11 bursts, and nothing with the mask clear.

A RD to the other rank costs ``rank_rd_rd`` - tCCD_S = 8 clocks, 2 cycles,
more than a RD to the same rank. ``stop(n)`` assumes one RD every 2 cycles,
so a phase that took its reads in age order could overrun its cost by 2
cycles per switch. A batch of 32 reads alternating between the ranks would
stop capture for 146 cycles against a cost of 28 bursts, and a W5 phase of
32 reads with random ranks would stall the merger for about 177 cycles. The
read phase is therefore served by rank (RS):

* among the ready batch reads, the pick takes those of the rank of the last
  column command, and changes rank only when that rank has no batch read
  ready,
* the mode unit counts the rank changes of a phase, and the admission, the
  W5 row of the loss budget and ``UpdatePhaseCycles`` carry 2 cycles for
  each change that a phase can make.

The bound on the changes per phase, which rests on the chain positions of
the batch, is set and proved in ``formal/sched_mode`` with the read-service
rules, and ``stop(n)``, ``fit``, the W5 row, ``UpdatePhaseCycles`` and the
reset value of ``phyupd_limit`` of the two-rank build are recomputed from
it.

The exact placement holds for ``rank_rd_rd`` and ``rank_wr_wr``, which
meet between column commands of one mode. ``rank_rd_wr`` and
``rank_wr_rd`` occur only at a switch between read and write mode, where
the turnaround through the mode unit adds cycles, and the DFI test gives
their measured range at a mode switch in place of an exact figure.

Commands at the DFI
~~~~~~~~~~~~~~~~~~~

Each command slot carries a chip select per rank (``dfi_cs``), taken from
the rank bit of the command's bank id. RD, WR, MRR and every ACT, PRE and
REFsb name exactly one rank. The scheduler sends
REFab, PREab, PDE, PDX, SRE and SRX to one rank at a time, and to both ranks
in turn where both need them, each placed under its own rank's timers. A
command to both ranks in one slot is not used by the scheduler, because no
reference at hand confirms that DDR5 takes these commands on two chip
selects at once, and sending them in turn keeps each rank's spacings
independent. An init table entry may name both ranks, and then both chip
selects are driven in its slot, as written (Init, below).

On a two-rank DIMM the rank that is not addressed terminates the data bus
for a RD or WR (non-target termination). The block drives no termination
signal of its own. The PHY requests the non-target termination from the
slot's command and chip select, and the PHY model checks that every RD and
WR with two ranks present has it. Both ranks enter and leave power-down and
self-refresh together, so the non-target rank is never in a power state
while the other transfers data.

Data path
~~~~~~~~~

The data path keeps one write alignment and one read enable schedule,
because both ranks use the same timing set, and the shared bus already
orders the bursts. Each write data phase and each read enable phase carries
the chip select of its command's rank (``dfi_wrdata_cs``, ``dfi_rddata_cs``),
so the PHY can apply its per-rank delays. The write and read schedules
carry the rank of each WR and RD for this. Read data returns in RD issue
order across both ranks, so the read tag FIFO, the return buffer and
``wr_done`` are unchanged.

Refresh
~~~~~~~

Refresh debt, the round mask and the postponement count are kept per rank
and bank index, and each rank has its own tREFI tick. The two ticks are
staggered by half a tREFI, so the ranks never fall due together. Rank 0
falls due one tREFI after init or SRX and rank 1 half a tREFI after it.
The device model keeps rank 1's interval on the same half-tREFI phase, so
that a pull-in of rank 1 is counted against the ticks that the block
counts. Counted against ticks at whole tREFI, a rank 1 pulled in to the
limit would appear one refresh further ahead than the limit. These rules are built after the
read-service rules of this revision, and the rules marked (RS) take their
final form from them.

* A rank that capture is not writing is refreshed by REFab, which closes
  that rank's rows only. Capture's rank is the one it writes and also the
  one it will enter within the write queue's reach. That is every rank
  holding a queued capture write, the rank of capture's next burst, the
  rank of the first burst of the next row while capture is within
  ``wq_depth`` bursts of that row, and the rank of the buffer's base while
  capture is within ``wq_depth`` bursts of the buffer's end. No REFab is
  requested for capture's rank. The rank that capture will enter next has
  its debt pulled in with REFab while capture is still farther away (R19).
  A rank that capture leaves with a REFsb round open finishes the round with
  REFsb before it takes REFab, because REFab is requested only with the
  round mask empty.
* With ``refsb_enable`` clear every rank follows the one-rank REFab rules,
  capture's rank included, and the rules above for capture's rank do not
  apply.
* Capture's own rank is refreshed by REFsb, with every rule of the read
  service applied per rank: the busy and next indices of capture, the
  indices of due and batched reads, the dwell boundary, the deliberate REFsb
  of capture's index and its hold rules (RS).
* A REFab below the postponement limit is requested only in a write phase,
  never for a rank that holds a due, cut or batched read, and never while a
  read nears the late age. A read of a rank whose REFab is pending is left
  out of a forming batch, and a phase's cost includes the refresh wait of
  its reads (R20, RS).
* A REFab forced by the postponement limit is urgent, and the zero-loss
  budget carries one such stall, also when it meets capture's entry into
  that rank (R19, RS).
* The postponement limit, the pull-in limit and ``REF_MAX_POSTPONE`` cover
  every rank and index.

The host read bound gains the REFab term of the read's rank, in place of the
REFsb term, where that rank is not capture's, and the PHY update's grant
limit gains the same term (RS). Their values, and the reset value of
``phyupd_limit`` on the two-rank build, are set with these rules. Until then
``phyupd_limit`` resets to 1,796, the one-rank value, which holds with one
rank present.

Power, updates and init
~~~~~~~~~~~~~~~~~~~~~~~

Power-down and self-refresh are entered and left by both ranks together.
Each entry closes the rank with PREab, and PDE or SRE goes to each rank in
turn under that rank's own entry timer, so tRP, tRFC, tRFCsb and the last
write's recovery are met per rank. Before SRE both ranks pay their debt and
close their rounds. Once the first rank's PDE or SRE is placed, the entry
is completed for the other rank whatever work arrives, and a wake-up that
arrives meanwhile exits both ranks after the second entry. Otherwise work
between the two entries would return the unit to Active with rank 0 still
in power-down.

The exit goes to each rank in turn, rank 0 first, and a host read to either
rank wakes both, because the idle condition is bus-wide. The power unit
presents one power command at a time and any command in flight holds the
next back, so the second PDX or SRX reaches the DFI up to 5 cycles (20
clocks) after the first. The exit bounds of a read to rank 1 therefore
become (tPD + 20 + tXP + tRCD + tCL + 8) / 4 + 24 and
(tCSR + 20 + tXS + tRCD + tCL + 8) / 4 + 24 cycles, 60 and 243 with the
reset set, and one cycle more on the full build for the decode stage (61
and 244). A PHY or controller update quiesces the bus as
now, which stops both ranks. With one rank present every command that goes
to each rank in turn goes to rank 0 alone, and the bounds are those of the
one-rank build.

The init table entry gets a rank field: rank 0, rank 1 or both. The table
is played exactly as written, and a both-rank entry drives both chip
selects in its slot. A command that makes the DRAM drive or take data (RD,
WR, MRR) always names one rank, because two ranks answering one MRR would
drive the shared bus together and return one burst for one tag. A word-0
write of an entry that names both ranks for one of these commands is
refused with PSLVERR (R21). ACT and PRE name one rank as well, because
the bank table takes one event for one bank, and a both-rank ACT would
leave rank 1's bank open in the device while the table holds it closed, so a
later ACT would go to an open bank. A word-0 write that names both ranks
for ACT or PRE is refused in the same way. A played PREab or REFab to both
ranks is passed to the bank table as one event per rank, and counts as two
events against ``event_space``. RUN_INIT is refused when an entry
to be played names rank 1 or both while one rank is present, because the
missing rank would never answer.

Registers
~~~~~~~~~

The two-rank build adds three staging registers, locked and applied by
LOAD_TIMING like the other timing fields: HASH_RANK (the rank's row mask),
RANK_CTRL (the ranks present) and T_RANK (the four spacings). The address
registers widen by the rank bit. ``ranks`` resets to 1, because a block that
addresses a rank that is not fitted returns no data, while one rank used on
a two-rank DIMM is safe. LOAD_TIMING refuses ``ranks`` other than 1 or 2,
and a buffer, scrub or fill range past ``2^27`` times the ranks present, so
that capture and the scrub never alias rank 0 through a forced rank bit
(R22). It also refuses a change of ``ranks`` once INIT_DONE is set. A rank
added after init would be used before any init table had set it up, and a
rank dropped would keep its open rows without refresh, so the number of
ranks changes only between reset and the first RUN_INIT. The interface
document gives the offsets, fields and checks. The C header gains the same
offsets and fields, and the refusal code ``EPH_ERR_RANK``.

Verification
~~~~~~~~~~~~

The device model is instantiated per rank behind the PHY model, which
routes each command by chip select, drives read data from the addressed
rank, and checks the data bus between ranks: no two bursts overlap, each
switch keeps the programmed spacing, and every RD and WR has non-target
termination. The reference model maps addresses with the rank bit and the
ranks present. The timing engine's proof covers two ranks of two bank
groups of two banks (``EPH_FORMAL_BANKS`` with ``EPH_RANKS_BUILD``): every
placed command is legal for its rank's timers, and every column command
keeps the four rank-switch spacings after the other rank's last column
command. The same properties are concurrent assertions in the engine.

The full build runs the target tests with two ranks present, capture
crossing ranks with the mask set, host reads spread over both ranks, and
refresh and PHY updates on. An isolated read hit and conflict measure 40 and
118 DRAM clocks on each rank, ``rank_rd_rd`` and ``rank_wr_wr`` are
measured exactly at the DFI from each slot, and ``rank_rd_wr`` and
``rank_wr_rd`` are measured at a mode switch. Directed tests take rank 1's
REFab falling due below and at the limit while capture writes rank 0 at the
zero-loss rate, a lone read of the other rank behind a read, work arriving
in each cycle between the two PDEs and between the two SREs, a rank 1
pulled in to the limit while idle, a rank left by capture with a REFsb
round open, and both-rank ACT, PRE, PREab and REFab entries in the init
table.

.. list-table:: Build-phase changes
   :header-rows: 1
   :widths: 30 70

   * - File
     - Change
   * - ``rtl/eph_pkg.sv``
     - the definitions above
   * - ``rtl/eph_dmc.f`` and the other lists
     - ``rtl/eph_dmc_ranks.f``, ``rtl/eph_dmc_ranks_ecc.f`` and
       ``rtl/eph_dmc_asap7_ranks_ecc.f``, which define ``EPH_RANKS_BUILD``
   * - ``rtl/eph_dmc.sv``
     - the chip select ports under ``EPH_RANKS_BUILD``, the ``CFG.ranks``
       check, rank-wide capture and refresh signals
   * - ``rtl/eph_addr_map.sv``
     - the rank bit and its mask, forced to 0 with one rank present
   * - ``rtl/eph_axi_decode.sv``, ``rtl/eph_axi_port.sv``
     - 34-bit addresses, DECERR past the ranks present
   * - ``rtl/eph_timing_engine.sv``
     - timers per bank id, per ``{rank, bg}`` and per rank, the rank-switch
       loads, the widened looks and their assertions
   * - ``rtl/eph_bank_table.sv``, ``rtl/eph_insert_row_hit.sv``, queues
     - 64 banks, PREab and REFab per rank
   * - ``rtl/eph_sched_*.sv``, ``rtl/eph_scheduler.sv``
     - 64-bank ready and select stages, rank field on commands; the
       refresh and power rules later
   * - ``rtl/eph_data_path.sv``, ``rtl/eph_write_data_path.sv``,
       ``rtl/eph_read_data_path.sv``
     - data chip selects, rank in the read tag
   * - ``rtl/eph_regs.sv``, ``rtl/eph_settings.sv``
     - HASH_RANK, RANK_CTRL, T_RANK, wider address fields, the range and
       spacing checks
   * - ``rtl/eph_init_seq.sv``
     - the rank field, the both-rank entry, per-rank events, the RUN_INIT
       check
   * - ``rtl/eph_refresh.sv``, ``rtl/eph_power.sv``
     - per-rank refresh and power, after the read-service rules
   * - ``sw/include/eph_dmc_regs.h``
     - the new offsets and fields
   * - ``dv/tb/eph_phy_model.sv``, ``eph_ddr5_model.sv``, ``eph_tb.sv``
     - a device per rank, routing and the bus checks
   * - ``dv/model/``
     - the rank bit in the reference model
   * - ``dv/tests/ranks_tests.txt`` and the cases
     - the two-rank tests and the design review's tests
   * - ``formal/timing/``
     - two-rank tasks, with the per-rank legality and rank-switch properties
   * - ``dv/mutants/``
     - rows drawn by the mutant script over the changed units, added to
       the table before any run. The faults that the design needs caught
       (the other rank's spacing loads, the rank bit's hash, the refused
       both-rank entry and the range checks) are covered by named tests,
       not by chosen rows.
   * - ``Makefile``
     - the full build's lint, elaboration, suite and coverage in
       ``make check``, and ``RANKS=2`` for synthesis, layout, equivalence
       and the gate-level run (their tool settings in ``tools/``)
