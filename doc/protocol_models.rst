Protocol models
===============

Two Murphi models were checked before the queue and scheduler RTL was
written. ``model/ordering.m`` models host and capture requests that meet on
one burst address. ``model/pipeline.m`` models the scheduler pipeline cycle
by cycle. Both are run by ``model/run.sh`` with Rumur, outside CI, and each
has constants named ``FIX_...`` that turn one review fix off.
``model/run.sh --faults`` runs every model once with each fix off and expects
an error each time.

Ordering model
--------------

Scope
~~~~~

The model has a write queue of 2 entries, a read queue of 2 entries, a
return buffer of 2 slots and two burst addresses, one contested and one
other. A line has two halves, and a partial write writes the low half only.
A run makes at most 4 requests, drawn from 3 capture bursts, 2 AXI writes, 2
AXI reads and one re-ARM. Capture tags are scaled from 64 to a window of 2,
which is the smallest window at which tags can alias.

Every write gets a version number at insert. Memory holds, per address and
half, the version that last wrote it. The events are: capture insert, AXI
write insert, AR acceptance, lookup, a lookup meeting the WR of its match on
one clock edge, write issue, read issue, forwarding copy and unpin, R in AR
order, capture completion in issue order, commit advance, ARM, and a read
reaching the age cap. An urgent read forces read mode, and writes do not
issue while one waits.

Checks
~~~~~~

* Data: each half of a returned line was written by a write to that address
  that wrote that half, and is no older than the newest write to it that was
  in the write queue or DRAM when the AR was accepted.
* Order: a write never issues ahead of an older unissued write to its
  address, and R follows AR order.
* Commit: the committed pointer never passes a capture write that has not
  completed, and tags in flight stay inside the window.
* Unexpected events are errors: a pin, unpin or copy of a free entry, a
  completion whose bitmap bit is already set, read data for a slot that does
  not wait, an insert without a free entry, and a blocked read whose blocking
  entry no longer holds a write to its address.
* Deadlock: the liveness property "every request completes" requires that
  from every reachable state a state with empty queues, an empty return
  buffer, no completion pending and the commit equal to the handed count can
  be reached.

Left out
~~~~~~~~

AXI IDs (R and B follow one global order), bursts of more than one chunk,
error responses, the scheduler's policy other than urgency (any pending
request may issue at any time), the return buffer's single write port, DRAM
timing, and records inside capture bursts. B is taken as sent at insert,
which makes the data check stricter than the specification's. Runs of 5
requests reach about 13 million states, and their liveness proof did not
finish in five minutes, so runs were cut to 4 requests. The tag window is
as large as the write queue, where the design's is four times its depth, so
tags alias sooner in the model than in the design. Capture and AXI writes
are inserted by separate events, not by one insert a cycle that alternates
between them.

Decisions
~~~~~~~~~

Writing the model required these decisions, which are now in the interface
and architecture documents.

* A write reaches DRAM in WR order, and a RD issued after a WR to the same
  line reads that write's data. The model updates memory at WR.
* A lookup in the cycle in which the matched write issues treats that write
  as issued (finding M1).
* The forwarding pin is a count (finding M2).
* A queue entry is freed once its data has been read for the DFI, before its
  last data phase. ``wr_done.entry`` can therefore name an entry that has
  already been reused, so completions are matched to capture bursts by tag,
  never by entry.
* A blocked read never becomes urgent, so it cannot force read mode.

Pipeline model
--------------

This section records the pipeline model as it was checked against the
earlier mode rules (exits W1 to W5 and R1 to R5, reservation levels), and the
decisions taken from it. ``model/pipeline.m`` now follows the Write, Prep and
Read machine, and its scope and results are given in ``verification.rst``.
The runs below were not repeated on it.

Scope
~~~~~

The model has two banks, each in its own bank group and both of bank index
0, two rows, two queue entries shared by reads and writes, and two DFI slots
per cycle. Banks and rows are scalarsets, so states that differ only by a
renaming of banks or rows are checked once. One rule firing is one
controller cycle, in which the environment may insert one request and
request a refresh. Each cycle runs the ready stage and the select stage on
the state at the start of the cycle, then the issue stage on the picks made
three cycles earlier, then shifts the pipeline registers, chooses the mode,
ages the requests and advances the timers. A pick made from the ready stage
of cycle ``c`` issues in cycle ``c + 4``, as in the design, and the ready
stage looks ahead by exactly that depth. The model's one select stage does
the work of the design's first two, and its issue stage that of the third
with the DFI output registers.

.. list-table:: Model timing, DRAM clocks
   :header-rows: 1

   * - tRCD
     - tRP
     - tRAS
     - RD to PRE
     - WR to PRE
     - tCCD_S
     - tCCD_L
     - tRRD
     - WR to RD
     - RD to WR
     - tRFC
   * - 4
     - 4
     - 5
     - 2
     - 6
     - 2
     - 4
     - 2
     - 9
     - 3
     - 6

The ready stage does not see the writes in flight behind it, so readiness is
stale across a write. The policy constants are a conflict threshold of 1
cycle, an age cap of 2, watermarks of 2 and 1, and a refresh that turns
urgent 4 cycles after it is requested. The model includes the bank state
table, the look-ahead readiness, both select stages with the age order, the
exact check and bubble at issue, bank locks for commands in flight, the
same-cycle row and column check, refresh blocking of ACT, urgent refresh
masking column candidates and closing banks, the single reservation per
bank, the age cap, the batch rule of the second review (S1) and the urgent
switch with held writes (S3).

Checks
~~~~~~

* No illegal command: a device model applies the commands of each cycle in
  slot order and checks bank state, every timer, the slot after a two-clock
  command, and that no ACT goes to a bank whose refresh was requested.
* No request lost: an entry leaves the queue only by its own column command,
  and no entry is picked twice.
* Bounded service: the oldest urgent request must issue within 48 cycles of
  reaching the age cap, and a refresh within 16 cycles of its request. The
  longest case is a read that waits for a conflict, an ACT bubbled by a
  refresh request, the refresh itself and a younger urgent write whose row
  was open, and is then bubbled by the write-to-read time that the ready
  stage had not seen. With the pipeline three stages deep it needed 33
  cycles. At the design's four stages every command on that path waits one
  cycle more, and the read was still waiting after 40 cycles, so the bound
  is 48. The age cap was lowered from 3 to 2 at the same time, to keep the
  run within five minutes.

Left out
~~~~~~~~

Four slots per cycle (two are modelled, so an ACT never shares a cycle with
a column command), tFAW, the distinction between tRRD_S and tRRD_L, more
than one bank index and so the REFsb round rule, MRW, MPC and power
commands, PHY update quiesce, ``batch_count`` and ``batch_time`` (a batch is
every read waiting when the write queue reaches the low watermark), and a
third queue entry. With three entries the run had explored about 4.5
million states, with work still queued, when it was stopped at five minutes,
so the model was cut to two. A refresh is requested at most once while a
watched request waits, because tREFI is far longer than the service bound.

The model keeps the read and write mode rules of the plan, which the design
has since changed. It has no ``switch_ok``, so its mode may switch twice
without a column command between, no exit needs a ready hit of the target,
exits R3, R5, W4 and W5 are missing, and the urgent exits follow only the
oldest urgent request that holds its bank. It holds the mode for an urgent
write as for an urgent read, where the design holds only Read. It also
leaves out the three reservation levels, the urgent write that drops out on
a bank an urgent read reserved, the rule that the other mode reserves
nothing before the phase's first column command, and ``capture_age_cap``.
These rules are to be brought into the model with the rework of read and
write arbitration.

Decisions
~~~~~~~~~

* A bank holds at most one reservation: the oldest urgent request, else the
  oldest aged request of the other mode (finding M3).
* The oldest urgent request decides the mode, and the mode is held until
  that request's column command has issued (finding M3).
* "The read phase is held until the batch is served" was read as: once a
  batch is taken at the low watermark, read mode lasts until every read of
  the batch has issued.
* An urgent refresh closes a bank that an urgent request holds. The request
  then waits for the refresh and a new ACT, which the service bound covers.

Results
-------

Both models were run with Rumur v2025.02.02 on a shared machine with other
jobs running, each inside the five-minute limit. ``make model`` gives the
checker ``JOBS`` threads.

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - Run
     - States
     - Time
     - Result
   * - ordering
     - 967,312
     - 29 s, 2 threads
     - no error, liveness proved
   * - pipeline
     - 1,249,860
     - 212 s, 2 threads
     - no error

The pipeline model at four stages with the earlier urgent bound of 40 cycles
and age cap of 3 stopped after 1,477,689 states and 258 s on 3 threads with
"urgent request not served within the bound", the case given under Checks.

With each fix turned off the models gave the results below, on the
machine's eight threads. The pipeline runs were made with the earlier three
pipeline stages, urgent bound and age cap, and were not repeated. The
search is multi-threaded, so a run that fails can stop at a different first
error and state count from one run to the next.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Fix off
     - States
     - Result
   * - ordering, FIX_TAG_WINDOW (R3)
     - 10,570
     - completion tag already set in the bitmap
   * - ordering, FIX_ARM_GUARD (R3)
     - 5,892
     - committed pointer passed a write still in flight
   * - ordering, FIX_BLOCK_ONE (R12)
     - 1,026,070
     - liveness violated: a partial write, two reads and a capture write to
       one line, the partial write issues, a read turns urgent and no write
       can issue again
   * - ordering, FIX_PIN_COUNT (M2)
     - 1,881
     - a pinned entry is freed before its second copy
   * - ordering, FIX_SAME_CYCLE (M1)
     - 179
     - a read is blocked on an entry that issued in its lookup cycle (other
       runs stop first at the full-mask case, a pin landing on a freed entry)
   * - pipeline, FIX_SAME_CYCLE (R5)
     - 113,106
     - column command to a closed bank
   * - pipeline, FIX_ONE_RESERVATION (M3)
     - 825,814
     - urgent request not served within the bound, the mode flipping every
       cycle
   * - pipeline, FIX_URGENT_SWITCH (S3)
     - 1,129,594
     - no error
   * - pipeline, FIX_BATCH_RESERVE (S1)
     - 669,852
     - no error

S1 and S3 are not shown at this size. With two entries the write queue is
always at or below the low watermark when a read waits, so the ordinary batch
rule already switches to read mode, and no flood of writes or reservations
can build up. Those two fixes are covered by the starvation and zero_loss
tests instead.

Findings
--------

The pipeline model found M3 as a counterexample while it was being written:
an urgent read and an urgent write to two rows of one bank precharged each
other's row in turn while the mode flipped every cycle, and in a second trace
a younger urgent write took the mode from an older urgent read whose column
command was already in flight. M1 and M2 came up as decisions while the
ordering model was written, and the model confirms each with its rule turned
off. The remaining counterexamples during development were service bounds
set too low for the model's own timing, and the bounds above were raised
until the longest legal case fitted. The directed tests lookup_meets_issue,
forward_pin_count and urgent_pair_one_bank reproduce M1, M2 and M3.
