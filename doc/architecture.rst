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
       write modes, reservations, age cap
   * - timing engine
     - ``eph_timing_engine``
     - bank, bank-group and rank timers, four-ACT window, slot placement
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
     - ``eph_regs``
     - APB registers, LOAD_TIMING checks, command decode, status, counters,
       interrupt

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
aged at ``conflict_threshold`` and urgent at ``age_cap``. A capture write is
also urgent at ``capture_age_cap``, which is far below ``age_cap``, so the
oldest capture write cannot wait out a read batch or a reservation and the
write queue drains before the stream FIFOs lose their headroom. The per-entry
insert pick, age counter, aged and urgent flags and row-hit update are one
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
3. A bank holds at most one reservation. A reserved bank takes no column
   command for another row, and its holder's PRE and ACT are issued inside the
   current phase while the other banks keep working.
4. A request whose age reaches the age cap is urgent. It holds the
   reservation of its bank ahead of any non-urgent request, and the oldest
   urgent request of a bank holds it among urgent ones. Its PRE and ACT go
   first among row commands.
5. No ACT goes to a bank whose refresh has been requested, and column
   candidates of a bank index whose refresh is urgent are masked from the
   ready stage on.

Row commands for the other mode's requests may be issued to banks that the
current mode does not use, and to banks that the request holds.

Modes and batches
~~~~~~~~~~~~~~~~~

The mode is an explicit state machine with two states, Read and Write. The
state names the queue whose row hits take column commands (rule 1). Row
commands for either queue go on in both states, as stated above, so the
target of a switch normally has its rows open before the switch.

Three terms are used below. A ready hit is a pending request, not blocked,
whose bank is open on its row, whose bank is not reserved by a request for
another row, and whose bank index has no urgent refresh. A phase column is a
column command issued since the last switch. ``switch_ok`` is true once the
current phase has issued at least one column command, and also while the
current queue has no pending request (after reset, for example), so the mode
never switches twice without a column command between, except away from an
empty queue.

.. list-table:: Write to Read
   :header-rows: 1
   :widths: 12 58 30

   * - Exit
     - Condition (each also needs ``switch_ok`` and a read ready hit)
     - Bound it gives
   * - W1 urgent
     - an urgent read is a ready hit
     - urgent read issued within the urgent bound
   * - W2 batch
     - the write queue is at or below ``wm_low``, a read batch is ready and
       its rows are open: no waiting read lacks a ready hit, or
       ``batch_count`` reads are ready hits
     - read waits at most a batch plus the drain to ``wm_low``
   * - W3 drained
     - no write is pending
     - the bus never waits on an empty write queue
   * - W4 starved
     - no write column command for ``ModeIdleCycles`` (16) cycles
     - the bus is never idle past 16 cycles while a read hit waits
   * - W5 reserved
     - a read past ``conflict_threshold`` is a ready hit and the write queue
       is at or below ``wm_low``
     - a read that took a reservation is served once its row is open

.. list-table:: Read to Write
   :header-rows: 1
   :widths: 12 58 30

   * - Exit
     - Condition (each also needs ``switch_ok`` and a write ready hit)
     - Bound it gives
   * - R1 urgent
     - an urgent write (``age_cap``, or ``capture_age_cap`` for capture) is a
       ready hit
     - capture write issued within the capture age cap and the urgent bound
   * - R2 batch done
     - every read counted into the batch at entry has issued
     - one read batch per read phase
   * - R3 high watermark
     - the write queue is at or above ``wm_high``
     - the write queue cannot overflow behind a long batch
   * - R4 drained
     - no read is pending
     - the bus never waits on an empty read queue
   * - R5 starved
     - no read column command for ``ModeIdleCycles`` cycles
     - the bus is never idle past 16 cycles while a write hit waits

When several exits hold, the first row of its table names the exit for the
counters. The batch count taken at the Write-to-Read switch is the number of
reads then pending and not blocked. A read batch is ready when
``batch_count`` reads wait or the oldest waiting read has waited
``batch_time`` cycles, counting only reads that are not blocked.

Urgent requests go first among column commands as among row commands: each
age matrix reduces the urgent candidates of its class ahead of the others,
so an urgent hit is not held behind older non-urgent hits.

As built, W2's open-row condition and exit W5 are additions to the plan: the
plan's W2 switched at the first read ready hit, so a batch that held reads
conflicting with capture's rows opened those rows inside the read phase,
which R5 then cut after 16 cycles, and the zero-loss load lost records to the
extra turnarounds. Reads do not issue in Write, so the time since a read
first waited in the current write phase stands for the oldest read's wait.
Exit R4 is always also R2, because every read counted into the batch leaves
only by issuing, so R2 names it.

Because every switch needs a ready hit of the target, and only the current
mode's hits hold a row open, the target's hit survives the switch unless a
refresh closes its bank. As built, requests of the other mode take no
reservation, aged or urgent, until the current phase has issued its first
column command, so no reservation can take the target's bank before then. The next column command therefore follows
each switch within the urgent bound, or the refresh's tRFCsb. Requests leave
only by issuing, so the state machine cannot deadlock: in either state the
current queue either has a ready hit, or the row rules open one, or the
other queue's ready hit takes exit 4 or 5.

An urgent request whose bank is closed or open on another row takes the
reservation of its bank, and its PRE and ACT go first among row commands
(rule 4). It then becomes a ready hit and exit 1 fires. An urgent read that
is a ready hit holds Read until it has issued, so no exit of Read fires while
one waits. Write is not held the same way, because capture writes turn urgent
at ``capture_age_cap`` and would keep reads out of the bus. Without the hold,
exit R1 followed W1 at once, and the urgent read and the capture write both
waited past the urgent bound. Reads reserve banks
only as one batch: in Write, reads past ``conflict_threshold`` that would
enter the next batch reserve their banks, so their rows open inside the write
phase. Writes past ``conflict_threshold`` reserve their banks at once during
a read phase.

As built, a reservation has a level: 3 for an urgent request, 2 for an aged
request of the other mode, 1 for a read of a ready batch. An urgent write
drops out of level 3 on a bank that an urgent read reserved in the previous
cycle. A read turns urgent only at ``age_cap``, so it is nearly always older
than the capture writes that ``capture_age_cap`` made urgent, and without
this the stream of urgent capture writes kept the read's bank. When a read batch
is ready at ``wm_low`` in Write, every unblocked read reserves its bank (the
batch reserves as one), and W2 waits for those rows. A bank reserved for
another row takes column commands only from a hit that outranks the
reservation: an urgent reserving hit always, an aged reserving hit unless an
urgent reservation waits, and any aged or reserving hit against a batch
reservation. A reservation's PRE waits for reserving hits of at least its
level, and a batch reservation's PRE also for aged hits of either mode, so a
ready batch cannot close the row of an old write. Among column candidates an
urgent one goes before the oldest non-urgent one.

Two bounds are stated and checked by assertions and a proof at small queue
sizes. The urgent bound: an urgent request that is a ready hit of the current
mode issues within 8 cycles unless a refresh or an update holds it. The idle
bound: the DFI carries no command for at most ``ModeIdleCycles`` + 8 cycles
while either queue holds a ready hit whose timers are met and no refresh or
update holds the bus.

As built, the urgent bound holds for the oldest urgent ready hit: one column
command goes every tCCD_S, so with k urgent ready hits whose timers are met
the assertion checks that an urgent column command issues at least every 8
cycles, and the k-th waits up to 8k. The idle bound is not claimed between a
switch and the new phase's first column command when a refresh closed the
target's hit: the phase cannot end before that command (``switch_ok``), which
waits for the refresh, up to tRFCsb or tRFC plus tRCD, about 100 cycles. The
proof in ``formal/sched_mode`` covers the mode machine alone at 4 reads and 4
writes, with the rest of the scheduler abstracted by the assumption that a
phase issues its first column command within 4 cycles.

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
       reservation masks are applied here.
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
       muxes its fields, drops a pick that meets select 3's command, and
       chooses the column command of the mode and the row command by power,
       refresh, urgent, reserved, current order (select 3's priorities in
       the plan).
   * - select 3
     - Applies the mode, urgent and refresh priorities, picks one column
       command and one row command, and asks the timing engine for the
       earliest legal slot of each. This is the exact check: it uses the
       exact timers and the bank state, so a pick made from stale readiness
       becomes a bubble and its request stays queued. A PRE, PREab or REF
       that meets the same cycle's column command to one of its banks also
       becomes a bubble. The two commands and the NOP after each two-clock
       command are then placed and registered onto the DFI outputs.

The ready stage does not see the commands in the three stages behind it. The
masks in select 1 keep two commands for one bank out of the pipeline, and the
exact check catches what the masks do not, such as a rank-level turnaround
started by a command to another bank group.

The scheduler is split into units of under about 600 lines each: the
candidate and ready stage, the select stages, the issue stage with the bank
table, and the mode state machine. As built these are ``eph_sched_candidates``
(with ``eph_sched_ready`` per queue), ``eph_sched_pick`` (with
``eph_sched_select`` per class), ``eph_sched_issue`` (with
``eph_bank_table``) and ``eph_sched_mode``, with shared types in
``eph_sched_pkg``; ``eph_scheduler`` connects them and the timing engine.

The worked example of the reference documents ("FR-FCFS Explained", section
"A worked example") comes out as RD A, RD C, then PRE, ACT and RD for B, with
the ACT for D issued before the PRE for B.

Timing engine
-------------

Timers count DRAM clocks. Per bank they track ACT to ACT, ACT to column, ACT
to PRE, column to PRE, PRE to ACT and refresh to ACT. Per bank group they
track tCCD_L, tCCD_L_WR, tRRD_L and tWTR_L. For the rank they track tCCD_S,
tRRD_S, tWTR_S, the read-to-write turnaround, tFAW (the last four ACT times)
and tRFC. The engine reports readiness four cycles ahead and places each
issued command in the earliest legal slot of the four, keeping the slot after
a two-clock command free, across the cycle boundary too. The derived spacings
and the reset timing set are listed in the interface document.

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
the address map). Host reads do not steer the choice: a REFsb may go to an
index that holds queued host reads, which then wait tRFCsb. Capture stays in
one bank index for 512 bursts, about 1,536 cycles at the zero-loss rate,
longer than tREFI (1,170 cycles), so the round that includes capture's index
can close only once capture has left it. The unit therefore refreshes the
index capture has just left at once (the dwell boundary) and pulls in the
index after it while capture is elsewhere, which needs a postponement limit
of at least 2. Even so at most one round closes per dwell, while 1.31 fall
due, so about every 3.2 dwells the round waits only for capture's own index.
The unit then takes that REFsb deliberately, before the limit, in the first
cycle that the write queue is at or below ``wm_low`` (input ``write_low``).
The REFsb stops capture writes for about 127 cycles, which the queue's 48
free entries (144 cycles of capture) absorb. When the debt reaches ``refresh_limit`` rounds, the indices
still missing from the current round are requested urgent, and their banks
are closed regardless of pending hits. With no traffic the unit pulls in
whole rounds with REFab, down to minus the limit. The largest debt reached is
``REF_MAX_POSTPONE``.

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
may still be running a normal-mode refresh when SRX arrives.

The timing engine tracks tCPDED (PDE to any other command), tPD (PDE to
PDX), tCSR (SRE to SRX), tXP (PDX to the next command) and tXS (SRX to the
next command), and places PDE and SRE only once tRP after the PREab, tRFC or
tRFCsb after a refresh and the last write's data and tWR have passed.

Init and PHY update
-------------------

The init player drives ``dfi_init_start`` after reset, then plays the init
table on RUN_INIT exactly as written, with the scheduler held. A RUN_INIT
accepted in power-down or self-refresh first waits for the bus to wake.
Before the first entry, the player quiesces the scheduler as for an update
and waits tRFC + tCWL + 8 + tWR clocks, so that a refresh, a write's
recovery or any other spacing started before RUN_INIT has expired when the
table starts. The commands it plays are seen by the scheduler's state. Each
played ACT, PRE, PREab and REFab is passed, in play order and at most one a
cycle through a four-entry event FIFO, to the bank table as a bank event,
which the queues also see. The player stalls while the FIFO is full, which
only stretches a wait. REFsb is refused in the table at write, because a
played REFsb would fall outside the refresh unit's rounds. When the last wait has passed and the FIFO is empty, the player
pulses ``init_flush``, and the timing engine loads every timer with its full
spacing, as if every command had just been issued to every bank. This is
conservative: a played ACT, REFab or REFsb near the end of the table cannot
be followed by an illegal scheduler command, at the cost of up to tRFC after
the table. A table may therefore end with banks open or with a refresh.

On a PHY update request, the scheduler stops issuing at once, even in the
middle of a write drain. The ack is raised when no command is in the pipeline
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
   * - read batch turnarounds, 48 idle clocks per batch of 8 reads
     - \
     - 9.4%
   * - left for recovery after stalls
     - about 0.057
     - 11.4%

A write-to-read turnaround idles the data bus for 46 clocks, because the RD
follows the last WR by ``tCWL + 8 + tWTR_S`` (52 clocks) and its data starts
tCL after it. A read-to-write turnaround idles it for 2. At one read every 16 cycles,
``batch_count`` 8 makes a batch about every 128 cycles, which costs
48 / 512 of the bus. A REFab under writes idles the bus for about 580 clocks
(write to PRE 118, tRP 39, tRFC 384, tRCD 39), 12.4% of tREFI, so capture
refreshes with REFsb to idle indices, whose cost is mostly hidden.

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

While no capture write issues, the merger runs until the write queue is
full and then stops, and every stream FIFO fills at 1/12 record a cycle. The
stream with the largest skew already holds the records of the 512 cycles by
which it leads the slowest heartbeat, 512 / 12 = 42.7, so 43 records, plus up
to one burst of 8. That leaves 64 - 43 - 8 = 13 records, or 13 x 12 = 156
cycles. Ahead of the FIFOs, the write queue takes capture bursts until it is
full. A stall that starts at ``wm_high`` (48 entries) leaves 16 entries,
32 records, or 48 cycles of capture. The tag window does not bind, because
it is four times the queue depth. The capture path therefore absorbs
156 + 48 = 204 cycles in which no capture write issues.

.. list-table:: Longest stalls of capture writes
   :header-rows: 1
   :widths: 50 20 30

   * - Stall
     - Cycles
     - Bound
   * - PHY update, 128 cycles from ack to drop, with 14 cycles of quiesce
       before the ack and 14 of restart after the drop
     - 156
     - the test's update length
   * - REFsb of capture's own index, taken at ``wm_low`` about every 3.2
       dwells: write to PRE 118 clocks, tRP 39, tRFCsb 312, tRCD 39
     - 127
     - absorbed by the write queue's 48 free entries
   * - one read phase: a batch of 8 reads, the write-to-read turnaround of
       46 clocks and read-to-write of 2
     - 28
     - exit R2 or R3

The longest single stall is the PHY update, 156 of the 204 cycles. A PHY
update that starts during the REFsb of capture's index stops capture writes
for 127 + 156 = 283 cycles, and because that REFsb is taken only at
``wm_low``, the queue then has 144 cycles of room, so the budget for that
case is 156 + 144 = 300 cycles. The
longest PHY update the buffers cover is 204 - 28 = 176 cycles from ack to
drop, because quiesce and restart add 28, and the test uses 128. A read phase and a forced REFsb never overlap
an update, because the scheduler issues nothing during it.

After a 156-cycle stall about 52 capture bursts and 10 reads are queued. At
the spare rate of about 0.057 bursts a cycle they drain in about 1,100
cycles, so updates must be at least about 2,000 cycles apart. The test's
5,000 leaves room for a refresh round in between.

Host read latency
~~~~~~~~~~~~~~~~~

A read that arrives in a write phase waits for a batch (about 128 cycles at
the test's rate) and for the write queue to drain to ``wm_low``. A read
accepted at the start of a PHY update that began at ``wm_high`` waits the
156 cycles of the update, then the drain of 84 bursts (the 64 in a full
queue less ``wm_low``, and 36 bursts of records held in the FIFOs) at a net
1/6 burst a cycle, about 504 cycles, about 700 cycles in all against the
1,024-cycle limit. A read that
conflicts with a row that capture holds open is served through the conflict
threshold (250 cycles), and the age cap (900 cycles) bounds the worst case.
