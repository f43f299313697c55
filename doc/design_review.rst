Design review
=============

The architecture was reviewed before design work began. The reviewers had
only the requirements and the plan, and reported only faults they could show
with a failing case. Every finding was fixed in the architecture, and the
fixes are part of the interface and architecture documents. Every test
named below runs in ``make test``, and the tests that fail are in the known
issues.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A host read to another row of a bank that capture holds open waits
       for the age cap, then forces read mode while its PRE still waits for
       write recovery, so writes stop for about 200 cycles and capture
       overflows.
     - high
     - Only current-mode hits hold a row open. An aged other-mode request
       reserves its bank and gets its PRE and ACT in the current phase. An
       urgent request switches mode only once its column command can be
       legal.
     - zero_loss, starvation
   * - R2
     - A write phase entered with no read waiting ends at the first read, so
       every 46-clock turnaround carries one read and the spare bus is
       exceeded.
     - high
     - Read mode starts only when a read batch is ready (batch count or batch
       time).
     - zero_loss, utilization
   * - R3
     - A capture write held at a busy bank while 64 younger writes complete
       lets tag T+64 set bit T, and old completions after a re-ARM set bits
       of the new capture, so the committed pointer passes unwritten data.
     - high
     - A burst is handed over only while it is under 64 ahead of the
       committed one (256 since the rework). ARM waits for the previous
       capture's writes and clears the bitmap.
     - full_capture, rearm, r3_window; ordering model (run, passes, and
       finds both cases with the fix removed)
   * - R4
     - Normal-mode tREFI and tRFC with REFsb are illegal in DDR5, which
       allows REFsb only in FGR mode.
     - high
     - FGR timing set, a refresh mode field, LOAD_TIMING refuses REFsb in
       normal mode, tCCD_L_WR added.
     - apb_errors, random_traffic, refresh_limit_midburst
   * - R5
     - An urgent PREab and a RD to an open bank are picked in one cycle and
       both pass the check against the old state, so the RD meets a closed
       bank.
     - high
     - The issue check compares the row command with the same cycle's column
       command and bubbles the PRE, PREab or REF. Column candidates of an
       urgent refresh are masked from the ready stage on.
     - refresh_limit_midburst; pipeline model (run, passes, and
       finds the case with the fix removed)
   * - R6
     - Under a burst against a half-rate drain, every freed slot goes to a
       new marker, so about 36 markers replace one and half the keepable
       records are lost.
     - medium
     - One episode until 8 slots are free, one marker per episode, and a
       holding register for the record that arrives with the marker.
     - overflow_marker
   * - R7
     - Readiness for the next cycle plus two select stages issues a
       conflict's ACT one cycle late, so the conflict measures 120 to 126
       clocks instead of 118.
     - high
     - The ready stage looks ahead by the ready-to-issue depth, and the
       exact check with a bubble stays at issue.
     - hit_conflict_latency
   * - R8
     - A REFab under writes idles the bus for 580 to 900 clocks, which eats
       the FIFO margin at 512-cycle skew and delays a read by about 890
       cycles.
     - high
     - REFsb only to idle indices under capture, pull-in of the next index,
       postponement limit at least 2, age cap at most about 900, and a
       stated longest PHY update.
     - zero_loss
   * - R9
     - The merger's empty-node bound chained three 64-bit compares in one
       cycle, about 4 ns against 1.667 ns.
     - medium
     - Each node registers the bound it presents.
     - merger formal proof, synthesis timing of the merger
   * - R10
     - RD A in slot 0 and ACT D in slot 1 collide, because ACT, RD, WR, MRR
       and MRW take two CA clocks.
     - high
     - Slot placement keeps the slot after a two-clock command free, across
       the cycle boundary too.
     - worked_example, PHY model check in every test
   * - R11
     - A record with flags 0xA501 was stored as 0x0301 because controller
       fields overwrote flag bits.
     - medium
     - Records are stored bit for bit. Markers use source 0xFFFF and carry
       the stream index in their payload.
     - flags_bit_exact
   * - R12
     - A read blocked until no write to its line remains stays blocked when
       a second write arrives, reaches the age cap and locks the scheduler.
     - high
     - The read is blocked on the one youngest matching write found at
       lookup. A blocked read is neither urgent nor waiting for mode choice.
     - partial_write_order; ordering model (run, passes, and finds
       the hang with the fix removed)

Second review
-------------

A second review worked cases through the fixed plan. Each of its six cases
held, and each was fixed.

S1. After a PHY update 48 writes are queued, so read mode is barred until
the queue drains to the low watermark. Host reads pass the conflict
threshold every 16 cycles, and each one reserves its bank in turn, until all
eight capture banks refuse writes. The bus idles for about 540 cycles and
capture overflows. Reads now reserve banks only as one batch, taken at the
low watermark, and the read phase then lasts until that batch has been
served. Covered by zero_loss. The pipeline model includes the fix but is too
small to show the failing case.

S2. Under capture, REFsb went repeatedly to some bank indices before others
had theirs. The banks of one index share a refresh row counter that advances
only after every index has had a REFsb, so those refreshes were wasted.
REFsb is now issued in rounds with each index once a round, REFab only
between rounds, and postponement and pull-in move whole rounds. The device
model checks the rule in every test.

S3. Every WR restarts the 52-clock write-to-read time, so an urgent read
whose switch waited for its column command to become legal could wait for
ever while writes kept the bus busy. The switch is now decided on the read's
bank state and bank timers alone, and writes are then held until the
write-to-read time has passed and the read has issued. Covered by
starvation. The pipeline model includes the fix but is too small to show the
failing case.

S4. The trigger flag of a dropped record was lost with the record. The loss
marker's flags bit 0 is now the OR of the dropped records' flags bit 0, and
the trace buffer manager triggers on the marker. Covered by overflow_marker.

S5. Records left in the FIFOs, holding registers, pending markers and merge
nodes from one capture entered the next. ARM now flushes all of them and
keeps the heartbeat bounds, so a capture contains only records that arrive
after ARM. Covered by rearm.

S6. A 33-bit pointer read as two 32-bit words during capture could be torn
between the two reads. Reading a ``_LO`` word now latches its ``_HI`` word.
Covered by apb_errors.

Model findings
--------------

Writing and running the protocol models raised three more cases, each fixed
in the specification before RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A read looked up in the same cycle as the WR of its matching partial
       write is blocked on an entry that has already issued and waits for
       ever. With a full-mask match the pin arrives for an entry freed on
       that edge.
     - high
     - A lookup treats a write issuing in the same cycle as issued, and a
       pin on that edge keeps the entry.
     - ordering model (run); lookup_meets_issue
   * - M2
     - Two reads forward from one full-mask write. With a single pin bit the
       first copy unpins the entry, which is freed and reused before the
       second copy.
     - high
     - The pin is a count, and the entry is freed when it returns to zero.
     - ordering model (run); forward_pin_count
   * - M3
     - An urgent write and an urgent read to two rows of one bank take turns
       precharging each other's row, and the mode flips every cycle, so
       neither issues. In a second case a younger urgent write switches away
       from read mode just as an older urgent read is about to issue.
     - high
     - A bank holds one reservation, the oldest urgent request first. The
       oldest urgent request decides the mode, which is held until its
       column command has issued.
     - pipeline model (run); urgent_pair_one_bank (fails, see known issues)

Review of the rework
--------------------

The rework of the capture write window, the mode rules, the select pipeline,
the power states and the init table's bank tracking was reviewed as a plan
by a reviewer who had only the requirements and the plan. Its twelve cases
were fixed in the plan before the RTL changed.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - After reset the mode is Read with no read queued, and a switch needs a
       column command in the current phase, so capture writes never issue.
       In a second case an urgent write takes the bank of the read hit that
       allowed a switch to Read, and the read phase has no hit and cannot
       leave.
     - high
     - A switch is also allowed away from an empty queue. Until the first
       column command of a phase, no PRE goes to a bank holding a ready hit
       of the current mode, except an urgent refresh's.
     - mode assertions in every test, scheduler testbench
   * - D2
     - Capture's own index blocks every round for a whole dwell, so at most
       one round closes per dwell while 1.31 fall due. The debt reaches the
       limit about every 3.2 dwells, and a forced REFsb of capture's index
       during a PHY update stops capture writes for 283 cycles against a
       204-cycle budget.
     - high
     - The REFsb of capture's index is taken before the limit, when the
       write queue is at ``wm_low``, so 144 cycles of queue room absorb it.
       The budget counts that case.
     - zero_loss
   * - D3
     - RUN_INIT is accepted one cycle after a REFab or a WR, and the first
       entry plays inside tRFC or before write recovery.
     - high
     - The player quiesces the scheduler and waits tRFC + tCWL + 8 + tWR
       before the first entry.
     - init_open_bank
   * - D4
     - An urgent capture write hit waits behind four older host write hits,
       because column candidates are reduced by age alone, and misses the
       8-cycle urgent bound.
     - medium
     - Urgent candidates go first among column commands too.
     - urgent bound assertion
   * - D5
     - The interface still gave a 64-burst capture window.
     - medium
     - The interface states 256.
     - r3_window
   * - D6
     - A table that closes 32 banks with PRE two clocks apart plays two bank
       events a cycle and overflows the four-entry event FIFO.
     - medium
     - The player stalls while the FIFO is full, which only stretches a wait.
     - init_open_bank
   * - D7
     - A table ending with a REFsb leaves the refresh unit's round mask empty,
       so the next round can refresh that index twice.
     - medium
     - A REFsb entry is refused at INIT_TABLE write.
     - run_init_during_update
   * - D8
     - A controller update falls due during a long table and is acknowledged
       while entries play.
     - medium
     - A controller update due during a table is requested after it.
     - run_init_during_update
   * - D9
     - Every PHY update cleared the idle counter, so with an update every
       5,000 cycles and ``idle_sr`` at 20,000 self-refresh was never entered,
       and a PHY request in power-down forced an exit.
     - medium
     - Updates do not clear the idle counter and do not end a power state.
       Entry waits while an update is active.
     - power_phyupd
   * - D10
     - A request that arrives during the PREab before PDE, or while SRE waits
       for refreshes to be paid, had no defined outcome, and the latency
       bound was relative to an undefined state.
     - medium
     - Work in any entry state returns to Active, completing a command
       already placed. The bound is absolute from the AR handshake.
     - pd_entry_exit, sr_entry_exit
   * - D11
     - A PHY update request during a table waited for the current entry's
       wait, up to 16,384 cycles, far beyond any ``phyupd_limit``.
     - medium
     - The ack comes once the entry's command and data are done, and the
       wait keeps counting during the update.
     - run_init_during_update
   * - D12
     - The host read latency after an update was counted as 600 cycles, but
       84 bursts are then queued, about 700 cycles. tXS was tRFC2 + 10 ns,
       shorter than a normal-mode refresh the device may run at SRX.
     - medium
     - Both figures corrected, tXS is tRFC1 + 10 ns (732 clocks).
     - zero_loss latency histogram, sr_entry_exit

Review of the arbitration
-------------------------

The read/write arbitration was redesigned around read phases that fall due
by time, capture protection from the write queue level and the stream
FIFOs, bank ownership, and a prepared PHY update. The plan was reviewed as
before, and each finding below was fixed in the plan before RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - The REFsb of capture's index was taken at P1 only when no batch read
       addressed the index, which a batch of 16 random reads almost never
       allows, so it went urgent at the limit at an arbitrary time. Next to
       an update the backlog reached 150 bursts, a merger stall of 257
       cycles. Refresh was also starved, because batch and due reads cover
       every index nearly always.
     - high
     - The REFsb of capture's index is requested at P1 whatever the batch
       holds, never while an update is prepared. Other REFsb requests avoid
       only batch indices, and only at the request.
     - update_on_capture_refresh, zero_loss
   * - F2
     - ``age_cap`` (900) was below the plan's own latency bound, and an
       urgent read switched to Read with capture critical, where R3 followed
       its RD at once. One read a phase then became the steady state and
       capture fell behind for good.
     - high
     - ``age_cap`` resets to 1,000, above the bound. A read at ``age_cap``
       forms a whole batch and R3 is held off until that batch is done.
     - urgent_read_batch
   * - F3
     - A REFsb requested for an index could not start once a read there fell
       due, while the request's ACT mask held the read. Neither moved until
       the refresh went urgent.
     - high
     - The batch check is made only at the request. A requested REFsb goes
       ahead, and the budget counts a read that meets it.
     - refresh_meets_due_read
   * - F4
     - A P1 late in an update's preparation took the REFsb of capture's
       index, whose end met the quiesce, leaving a backlog of 132 bursts and
       a stall of 204 cycles.
     - high
     - No REFsb of capture's index is requested while an update is
       prepared. The loss table was recomputed for adjacent stalls.
     - update_on_capture_refresh
   * - F5
     - Batch reads chained in one bank on different rows need about 25
       cycles a link, and R5 ended the phase before the last link, leaving
       a read for the next phase, up to 1,096 cycles later during an update.
     - medium
     - Read has no idle exit while batch reads remain, and the budget counts a
       chain link. The idle bound is not claimed while a batch read waits
       for its row.
     - read_chain_batch
   * - F6
     - The interface still specified the exits W1 to W5 and R1 to R5, the
       immediate quiesce, ``conflict_threshold`` and the old reset values,
       and had no ``wm_read``. With ``wm_read`` at or above ``wm_high`` the
       machine could alternate Write and Prep every cycle.
     - medium
     - The interface was rewritten, ``wm_read`` added to WATERMARK and
       LOAD_TIMING refuses unless ``wm_low`` <= ``wm_read`` < ``wm_high``.
     - apb_errors, register_smoke
   * - F7
     - The latency terms left out the writes still in flight at P2, tWTR_L
       within a bank group (70 clocks), and the registered P1 and P2
       decisions.
     - low
     - Counted in the budget (20 cycles for turnaround and decisions).
     - zero_loss latency histogram
   * - F8
     - The argument that a refresh of a due read's index has always ended
       by P2 was wrong: a REFsb started just before the read fell due ends
       about 23 cycles after P2.
     - low
     - Withdrawn. The budget counts a refresh of the read's own index in
       the Prep term (127 cycles).
     - refresh_meets_due_read
   * - F9
     - The bandwidth table still used batches of 8, and the argument that a
       reopened capture row costs nothing assumed one blocked bank group,
       while a batch owns about three of capture's eight banks.
     - low
     - Table recomputed for 16-read phases and row chains. Prep counts as
       no drain in the budgets.
     - zero_loss

Review of the refresh closing
-----------------------------

The plan to close a REFsb's banks one PRE a cycle, and the budget terms
built on it, was reviewed as before. Each finding below was fixed in the
plan before RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - The term counted tRRD_L after one ACT of the batch. With ACTs to
       other indices on the DFI at clocks 16, 24 and 32 after the last PRE,
       the REFsb was dropped in select 2, its retry bubbled, and every cycle
       in which the refresh pick was dropped let another pending ACT
       through, each costing 16 clocks more. The delay was bounded only by
       the ACT requests pending.
     - high
     - Once the candidate register holds the REFsb, select 2 picks no ACT
       until the REFsb is placed. At most three ACTs are then past select
       2, the last within 11 clocks of the PRE, so tRRD_L and tFAW end
       before tRP and cost nothing.
     - refresh_meets_due_read, ``eph_sched_refsb_act_hold``
   * - C2
     - The pass-over mask covered select 1, select 3 and the DFI but not
       the refresh pick in select 2, so the candidate picked that bank
       again. Eight ready banks gave PREs two every four cycles, and the
       budget case ended a cycle late.
     - low
     - The candidate passes over its own picks of the last three cycles:
       the candidate register and registered copies at select 2 and
       select 3. The bank table covers the DFI.
     - refresh_meets_due_read, ``eph_sched_ref_pre_once``
   * - C3
     - A PRE legal only from slot 2 or 3 of a cycle loses that slot to a
       column command of another index, which the placement puts first,
       and reaches the DFI up to 17 clocks late. The REFsb can lose its
       first slot the same way.
     - medium
     - Counted: a retry comes 4 cycles later in a cycle whose four slots
       are legal, so each bubble costs at most 17 clocks. The term counts
       one for the last PRE and one for the REFsb.
     - refresh_meets_due_read
   * - C4
     - The read term relied on capture's WRs to the index stopping 2 cycles
       after P1, which holds only because capture's own-index REFsb is
       requested urgent, masking column candidates. The plan called a
       request urgent only at the limit. Under its stated rules the term
       would be about 198 cycles.
     - medium
     - The refresh rules state that the REFsb of capture's index taken
       before the limit is requested urgent.
     - refresh_meets_due_read
   * - C5
     - The stall of the REFsb of capture's index before the change was
       given as about 153 cycles, while the plan's own terms give 130 + 7 x
       3 = 151.
     - low
     - Corrected.
     - \-

Review of the switch limit
--------------------------

The Murphi pipeline model found two states in which the mode machine could
not leave its phase: Prep with the batch owning the bank of every pending
write before the first WR (PM1), and Read whose only batch read sits in a
bank that an urgent write owns (PM2). Every exit but P1 and P3 needed
``switch_ok``, which needed a column command of the phase. The scheduler
unit case ``test_mode_release`` reaches the same state in Write. The plan
added a time limit to ``switch_ok``, first ``PrepLimit`` cycles, and was
reviewed before the RTL landed.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - With a 64-cycle limit, R2 to Write for a write hit, a due read's PRE
       to the same bank and P1 at the next cycle leave the DFI idle from
       about cycle 15 to 69 while the read is a ready hit with its timers
       met, so the 24-cycle idle bound fails.
     - medium
     - The limit is ``ModeIdleCycles`` (16) cycles without a column
       command, the count W4 already uses, so the idle bound of
       ``ModeIdleCycles`` + 8 holds. Held cycles are not counted.
     - ``test_mode_release``, ``eph_sched_idle_bound``
   * - S2
     - The specification, the scheduler's ``eph_sched_no_thrash`` and the
       pipeline model still required a column command between every two
       switches, so the fixed machine broke all three.
     - low
     - The specification's switch rule states the limit, the assertion
       allows a switch ``ModeIdleCycles`` cycles after the last one, and
       the model uses the limit. The proof in ``formal/sched_mode`` no
       longer assumes when a phase issues.
     - ``make formal``, ``make model``

Review of the read service
--------------------------

Reads over the 1,024-cycle limit on two zero-loss seeds led to a revision
of read phase admission, of the refresh of a batch read's bank index and of
the PHY update. The rules were first checked against the failing cases
R14 to R16 below, and the revised plan was then reviewed by working cases
through it, which gave V1 to V10.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R14
     - A REFsb is requested for an index with no queued request, and a read
       to a closed row of that index then joins the batch. Rule 5 bars its
       ACT, and holding the REFsb until the read's RD would bar the REFsb,
       so the batch idles the bus until R3 cuts the read, phase after
       phase, until the debt reaches the limit.
     - high
     - A REFsb is not requested for an index holding a batch or due read.
       A read whose index already has a REFsb requested is left out of a
       batch if it is not due, and a due one holds admission until the
       REFsb is placed, which the budget counts as one refresh term. A
       refresh at the limit overrides both.
     - top-level tests of a read to a closed row of an index whose REFsb
       was just requested and of a batch read whose index's REFsb falls
       due in the phase; ``eph_sched_idle_bound``
   * - R15
     - With the write queue at 58 of 64 a room of two reads gives a
       16-cycle phase, the cut reads are due at once, and one- and
       two-read phases follow every 45 cycles, serving 1.5 reads a period
       while 2.8 arrive.
     - high
     - A phase is admitted only when the room covers ``batch_min`` reads,
       the count that pays for a phase's stop at the measured drain, and a
       cut read makes the next phase due but does not bypass that rule.
     - top-level test of a near-full write queue with a batch waiting;
       zero_loss seeds 1 to 10; ``formal/sched_mode``; ``test_admit_room``,
       ``test_short_phase`` and ``test_cut_read`` (scheduler unit
       testbench)
   * - R16
     - The plan both stopped the scheduler at once and ran one read phase
       first. Stopping at once with the queue at 40 and the leading stream
       at 43 of 64 loses records in a 400-cycle hold, and serving the phase
       first leaves a read arriving after it to wait about 1,155 cycles.
     - medium
     - One procedure: drain toward ``wm_low``, then the update's read phase
       with its cost inside the drain target, then the quiesce. The
       specification gives ``phyupd_limit`` as the sum of the three terms.
     - top-level tests of an update after a full read queue's phase and
       during the REFsb of capture's index
   * - V1
     - The Read term of 18 + 24 + 2n is not a bound: a batch read in a bank
       where capture holds a row waits 49 cycles for write recovery, tRP and
       tRCD, and three or more reads share a bank in most batches, so the
       first phase after an update overruns and a read reaches about 1,040
       cycles.
     - high
     - The stop has a floor from the deepest eligible chain (54, 78 or 102
       cycles in capture's banks), the room must cover it before the phase
       is admitted, and a read behind three older reads to other rows of
       its bank waits for the next batch.
       The budget is recomputed with it. The worst covered case is 1,021
       cycles, and such a read just after an update is stated as not
       covered. Measured: 860 cycles at most on zero_loss seeds 1 to 10.
     - zero_loss seeds 1 to 10; top-level test of an update after a full
       read queue's phase; ``test_chain_limit`` (scheduler unit testbench)
   * - V2
     - The update's drain term had no slack: a phase under way that overran
       to 64 made the forced update phase leave 11 reads behind the stop,
       with latencies up to 1,119 cycles.
     - high
     - The drain term starts from a phase under way ending at ``wm_high``,
       the update's phase takes every eligible read, also when forced, and
       the limit is 775.
     - top-level test of an update after a full read queue's phase
   * - V3
     - A REFsb requested in the cycle of P1 or the next one does not yet see
       the new batch's indices, so a batch read meets the refresh inside its
       phase, the case the revision set out to remove.
     - high
     - A batch read whose index gets a REFsb below the limit leaves the
       batch at once as a cut read. W3, W4 and U leave such reads out too.
     - ``test_refsb_trim`` (scheduler unit testbench)
   * - V4
     - The specification was not revised, and its LOAD_TIMING check
       ``wm_low > wm_read`` refuses the new reset values, so capture could
       never be armed.
     - high
     - The specification gives admission, the REFsb rules, the update steps
       and the ADMIT register, and LOAD_TIMING checks ``wm_low`` against
       ``wm_high`` and the new fields.
     - apb_errors; every top-level test loads the policy through
       LOAD_TIMING
   * - V5
     - The REFsb of capture's index after the batch reads of that index had
       issued ran after the phase, not with it, so capture stopped for 53
       bursts, not 46.
     - medium
     - That REFsb goes only two cycles after a P1 whose batch holds no read
       of the index and whose room covers 56 bursts, or while no read
       waits.
     - case_own_index_at_read_phase (power unit testbench); top-level test
       of an update during the REFsb of capture's index
   * - V6
     - ``batch_min`` was derived with a Prep of 10 cycles, but the ACTs of
       a batch's banks are spaced by tRRD_S, so Prep is 19 to 30 cycles and
       16 reads do not pay for a phase.
     - medium
     - Prep is taken as 20 + 2m, which gives ``batch_min`` 20, and
       ``batch_count`` and ``batch_time`` follow it.
     - zero_loss seeds 1 to 10 (reads per phase)
   * - V7
     - The phase cost left out the end of the phase (R2 and the first WR's
       pick) and used two different turnaround figures.
     - medium
     - The stop is 20 + 2n from the DFI's point of view, including the
       end, and one figure is used throughout.
     - loss and latency budgets
   * - V8
     - The update could reach Done with no read waiting, and a read
       arriving then waited for the deadline if the drain needed the
       update's phase to be over.
     - low
     - ``update_drained`` is reported in Done whatever ran before, and
       Done takes no read phase.
     - ``formal/sched_mode``; ``test_update_steps`` (scheduler unit
       testbench)
   * - V9
     - A P1 decided in the request cycle could be read as the update's
       phase.
     - low
     - The update state machine leaves Idle on the edge after r, and no
       ordinary P1 is decided while ``update_prepare`` is high.
     - ``formal/sched_mode``
   * - V10
     - The refresh stop was given as 136 and 138 cycles, the urgent bit of
       capture's own REFsb was unclear, the forced update phase below
       ``batch_min`` was undefined, the deadlines wrapped for a small
       ``phyupd_limit``, and case C could not occur as described.
     - low
     - One figure (138), the urgent bit defined, the forced phase takes
       every eligible read, a limit under 202 skips the preparation, and
       the cases are restated.
     - case_phy_prepare (power unit testbench, limits 400 and 201)
   * - PM5
     - Found by the pipeline model on the first version of the plan. The
       update's read phase was admitted with room for capture's own REFsb,
       nothing cleared that room at the quiesce, and the REFsb was
       requested as the update ended, on top of the update's backlog, which
       lost a record.
     - high
     - No REFsb below the limit is requested during a read phase, except
       capture's own just after an ordinary P1, and none while an update is
       prepared.
     - ``make model`` (pipeline_update run)
   * - PM6
     - Found by the pipeline model after the RTL was built. The stop's floor
       counts a bank as capture's only when a pending write hits its open
       row. A capture ACT picked in the cycle of P1 turns a bank counted as
       another into a capture bank, R3 cuts the same batch read a second
       time, and the model's batch bound fails.
     - medium
     - Not fixed in the RTL on this revision. The model counts a bank as
       capture's when a pending write addresses it, and passes with that
       reading. The zero-loss seeds and the directed read-service tests stay
       within the limit, but no test makes this case.
     - ``make model`` with the model's reading; no directed test yet

Review of the late read
-----------------------

The late read phase (W5), with the batch dropped on every return to Write,
was reviewed on paper before its RTL, from the architecture and interface
documents only. The findings below were fixed in the architecture. The
tests that they name do not exist yet and are to be written with the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - A read already in a batch when it turns late is not served in time.
       P1 wins over W5 and the read waits out Prep (first beat at 1,063),
       or R3 cuts the ordinary batch at ``wm_high`` after ``LateAge`` and
       W5 serves it again (1,054).
     - high
     - ``late_batch`` is set once a batch read is late. P2 then ends Prep
       at once, and the write queue level leaves ``capture_critical``
       until the batch is done, so only FIFO pressure cuts it. This also
       replaces the R3 hold-off of U batches. The proof's late read
       property says "reaches Read".
     - ``test_late_in_batch`` (scheduler unit testbench),
       ``formal/sched_mode``
   * - L2
     - Holding R3 off for a W5 batch removes the loss backstop. An urgent
       REFsb of capture's index at ``refresh_limit`` in a W5 phase started
       at 72 bursts keeps the phase open for about 190 cycles and stalls
       the merger about 213 cycles against 156.
     - high
     - No batch holds R3 or P3 off against FIFO pressure, and a late read
       cut by pressure is outside the host read bound. The case is a row of
       the loss budget. It stays over the margin (186 cycles with the
       REFsb requested at the switch), because the refresh alone stops
       capture for 46 bursts, and it is listed as not covered, as is an
       urgent REFsb just after a phase cut by R3.
     - ``test_late_refresh_cut`` (scheduler unit testbench)
   * - L3
     - A read kept out of a W5 batch by the chain limit is eligible and
       late as soon as W5 serves the older reads of its bank, so a second
       W5 follows about 5 cycles later and the backlog reaches 128 bursts,
       a 192-cycle merger stall.
     - medium
     - W5 waits ``LateGap`` (250) cycles after the previous W5 phase, the
       time to drain its 36 bursts at 0.144 burst a cycle. Only reads
       outside the bound can be late in that gap.
     - ``test_late_repeat`` (scheduler unit testbench),
       ``formal/sched_mode``
   * - L4
     - ``LateAge`` left out the ACT hold of a REFsb of another index (25
       cycles), which Prep hides in ordinary phases and which W5 does not
       have. A third link in a capture bank gets its first beat at 1,049.
     - medium
     - No REFsb below the limit is requested while an eligible host read
       has waited ``LateAge`` - 64 cycles (``read_near_late``), the
       longest time from a request to the end of its hold. ``LateAge``
       stays 866, and the W5 phase keeps its 106-cycle stop. Lowering
       ``LateAge`` to 841 instead would have made the W5 stop 131 cycles,
       a 161-cycle stall on the ECC build.
     - ``case_refsb_near_late`` (power unit testbench)
   * - L5
     - The interface document had no W5 and no ``LateAge`` and still said
       that only P3 and U drop the batch, so a model written from it flags
       every W5 phase.
     - medium
     - The interface text is revised with the RTL. It gives the W5 row,
       ``LateAge``, ``LateGap`` and ``LateLead`` as fixed values, the late
       batch rule, the REFsb rule, and that every return to Write drops
       the batch.
     - top-level tests through the reference model
   * - L6
     - R2 drops a batch that still holds the scrub read, which by the
       literal rule becomes a cut read and heads the next batch, around
       ``scrub_wait`` and the scrub's bank and index rules.
     - low
     - Dropping the batch clears the scrub read's bit without making it a
       cut read.
     - ``test_scrub_drop`` (scheduler unit testbench)
   * - L7
     - Case A used W5 at 871, not 891. The ECC loss and latency text kept
       figures from before W5.
     - low
     - Case A is 969 cycles (wait 717). On the ECC build the worst covered
       case is 976 cycles, and the worst covered merger stall 137.
     - \-
   * - L8
     - Found in integration, not by the review. With the R3 hold-off gone, a
       U batch whose read is urgent below LateAge (``age_cap`` programmed
       under 866) was cut by R3 at ``wm_high``.
     - medium
     - U sets ``late_batch``, so only FIFO pressure cuts a U batch.
     - urgent_read_batch

Review of sideband ECC
----------------------

The architecture review found two faults in the first outline of sideband
ECC (R17 and R18). The detailed plan in the architecture was then reviewed by
one reviewer, who had the plan, the architecture and the interface, and who
worked cases through it with the reset values. The last column names the
proofs and the top-level tests of the ECC build (``make test-ecc``) that
make each case. The tests listed in ``dv/tests/known_failing.txt`` have not
passed on this revision (``doc/known_issues.rst``), and a case without a
test is listed there too.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R17
     - Capture stops with one held record, written as a half burst to a line
       never written. Its read-modify-write reads garbage, poisons every
       beat that decodes as uncorrectable, the new record's included, and
       the upload of the last record returns SLVERR.
     - medium
     - Capture's final half burst is a full line with a zero second half.
       Only codewords that the write does not fully replace are poisoned.
       SLVERR is per 256-bit R beat. The zero half lands on the oldest
       record after a wrap, so the oldest pointer skips it when ``H`` is
       odd, and ARM needs ``pre_count + 1 + post_count`` of at most
       ``2 * size - 1``.
     - ecc_final_half, ecc_final_half_upload, ecc_arm_size,
       ecc_half_write
   * - R18
     - A codeword poisoned by inverting two check bits has an even
       syndrome. A later upset of one of them leaves a single column,
       which decodes as a correctable check-bit error, returns bad data
       with OKAY, and the scrub writes good check bits over it.
     - medium
     - Poison is the fixed pattern ``8'h1F``, of odd weight 5, which no
       column of H (weight 1 or 3) equals. A poisoned codeword, and one
       with any single further flip, reads as uncorrectable.
     - ``make formal`` (ecc, ``eph_ecc_poison_flagged``,
       ``eph_ecc_poison_single_flagged``), ``make test-unit-ecc``,
       ecc_poison_flip (host read), ecc_poison_scrub (scrub)
   * - E1
     - A clear and set of ``scrub_enable``, or LOAD_TIMING, while a scrub
       read is in flight starts the next line at the base. The old line's
       data then lands in the shared merge slot and is written back to the
       new line, or to the old line without the drop check.
     - high
     - A line's address is latched at its start. A line ends when its data
       shows no correctable codeword, its write-back is dropped or its
       write-back entry is freed, and no line starts before that. An
       outstanding line always runs to its end. A restart only sets the
       next position.
     - scrub_enable_clear, scrub_load_timing, scrub_enable_toggle
   * - E2
     - ``scrub_enable`` written before RUN_INIT lets the scrub insert a
       read, and the scheduler issues ACT and RD before init, or to a DRAM
       still in self-refresh after a warm reset.
     - high
     - No scrub line starts before INIT_DONE or while init runs. The
       enable is kept until then.
     - scrub_before_init, scrub_init_rerun
   * - E3
     - A scrub read that hits a bank's open row holds the PRE that a host
       batch read to another row of that bank needs, until the scrub's RD,
       which comes last in the phase. The worst latency grows to about
       1,017 cycles, not 946.
     - medium
     - The scrub read joins a batch only if no host batch read addresses
       its bank. The latency and loss budgets now also count the scrub RD
       in the previous phase and a queued write-back: 956 cycles and a
       113-cycle merger stall. That bound did not hold after an update and
       an urgent REFsb of capture's index, and the late-read exit W5 now
       bounds every eligible read at 1,024 cycles.
     - ecc_zero_loss, ecc_scrub_host_bank and ecc_scrub_host_bank_dense
   * - E4
     - A phase made due by the scrub alone for a line in capture's bank
       index reaches the idle limit of R2 before its RD, because the PRE
       waits for capture's write recovery. The phase is formed again and
       again, wasting about a third of the bus, and the stated 0.7% cost
       and 229 s pass do not hold on capture alone.
     - medium
     - The scrub makes a phase of its own only when no host read waits and
       its bank index holds no capture write and is not capture's next.
       In such a phase it counts as a host batch read, so the phase ends
       after its RD. Pass times are stated for capture alone, and that the
       scrub stops while capture saturates the bus.
     - ecc_utilization, ecc_scrub_capture_index (passes)
   * - E5
     - Host writes to a line whose read-modify-write waits for its read sit
       behind it in the write queue, about 25 entries at one write every
       16 cycles, against a stated cost of four entries.
     - medium
     - An AXI chunk to a line with an unissued read-modify-write waits at
       insert, with the AXI writes behind it. A capture write to such a
       line is the stated exception, with no capture bound claimed.
     - ecc_rmw_younger_waits, ecc_rmw_younger_held, without capture
   * - E6
     - With the scrub at its reset interval, each line restarts the idle
       counter, so the block never reaches ``idle_sr`` and rarely
       ``idle_pd``.
     - medium
     - Scrub reads and write-backs are not work for the power unit. The
       scrub starts lines only in the active state, entry waits for an
       outstanding line, and lines resume on wake. An idle block scrubs
       until power-down, which is stated.
     - scrub_power, scrub_self_refresh
   * - E7
     - A read-modify-write read over a line never written counts and logs
       uncorrectable codewords that the write replaces, which takes the
       first-error log and its interrupt from a real error found later.
     - medium
     - Codewords that the mask covers fully are neither counted nor
       logged.
     - ecc_half_write
   * - E8
     - A beat read as all zeros is the clean codeword of zero data, so a
       lost or unpowered read returns zeros with OKAY and the scrub counts
       it clean.
     - medium
     - Stored check bits are XOR ``8'h03``, removed before the syndrome.
       An all-zero beat has syndrome ``8'h03`` and an all-one beat
       ``8'hFC``, both uncorrectable. Fill writes ``8'h03`` as the check
       bits of zero data.
     - ``make formal`` (ecc, ``eph_ecc_stuck_flagged``),
       ``make test-unit-ecc``
   * - E9
     - The merge buffer was given as 2,576 bits, but five slots of 512
       data bits and 16 flags hold 2,640.
     - low
     - Corrected.
     - \-
   * - E10
     - One decode cycle can hold the end of one line and the start of the
       next, so "lowest beat first" can log the later line. The plan did
       not say whether a clear or a same-cycle error wins, or what clears
       SCRUB_PASSES and RMW_COUNT.
     - low
     - The first line in RD order wins, then the lowest beat. An error in
       the cycle of ECC_LOG_CLEAR is taken by the cleared log.
       COUNTER_CLEAR clears both counters.
     - ecc_log_order (fails, see known issues)
   * - E11
     - Injection armed while a write's data is being sent could hit that
       write or the next, so the test cannot predict the line.
     - low
     - The target is the first write whose buffer read falls in a cycle
       after the APB write that sets ``arm``.
     - ecc_inject_rearm
   * - E12
     - The order of the partial chunk and the scrub lookup on the read
       queue's insert port was not given, nor whether an AXI chunk held at
       the cap counts as waiting, which decides whether capture and the
       write-back lose insert cycles.
     - low
     - Order host read, partial chunk, scrub lookup. A held AXI chunk does
       not count as waiting.
     - ecc_rmw_capture_scrub (passes)
   * - E13
     - RUN_INIT was not refused during a fill. A fill inserting a write a
       cycle keeps the write queue above ``wm_read``, so host reads during
       a fill were served only at ``age_cap``, about 1,060 cycles.
     - low
     - RUN_INIT is refused while a fill runs. While an unblocked read
       waits, the fill inserts only while the queue is under ``wm_read``,
       so reads keep the host read bound. With ``wm_read`` removed, fill
       writes are instead spaced 3 cycles apart, and no read phase is
       admitted while the fill's last writes drain.
     - fill_host_reads, fill_refusals
   * - E14
     - The power-down and self-refresh read bounds (55 and 238 cycles)
       were not updated for the decode stage.
     - low
     - 56 and 239 cycles on the ECC build.
     - ecc_power_bounds (passes)

Review of the own-index refresh
-------------------------------

The state machine for the REFsb of capture's bank index, the W5 chain join
and the longer update grant limit were reviewed on paper before their RTL,
by working cases through the architecture and interface documents with the
reset values. The findings below were fixed in the architecture.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - The tick that brings the debt to ``refresh_limit`` finds the round
       short of capture's index and one other, held off by due reads and
       then by an update's preparation. Forced, 64 cycles before the next
       tick, falls inside the update's 174-cycle stop and the debt reaches
       5. With two indices missing, the second is placed after the tick,
       and capture's index forced just after a stop stalls the merger for
       216 cycles. The lead's own sum was 49.75 cycles, not 48.
     - high
     - At the limit another index is requested at once, whatever the masks,
       and urgent. Forced is a level condition reached from any state but
       Busy, with ``ForceLead`` 240: an update's stop of 174 cycles (an
       update of at most 128 cycles is an assumption on the PHY) and one
       REFsb of 52. At the limit capture's index may also be taken at a
       safe cycle of the update's Drain before any phase forms there. A
       forced REFsb of capture's index stays outside the loss bound.
     - power unit ``case_own_forced``, ``eph_refresh_debt_within_limit``
       in every top-level test, refresh_limit_midburst,
       update_on_capture_refresh, the zero_loss counts by state
   * - O2
     - A W5 phase that starts at 72 bursts, just after an R3 cut, ``LateGap``
       after another W5 or after an own-index REFsb, takes a joined fourth
       link and stops capture for 130 cycles. The backlog reaches 116 and
       the stall 156 cycles, 161 on the ECC build, and the ECC budget still
       gave the figures before the join.
     - high
     - A read joins only a W5 phase formed with at most ``wm_high`` - 8
       (56) entries queued, which ends at 100 (108 cycles, 113 on ECC). A
       W5 phase formed higher takes no join and ends at 108 (132, 137 on
       ECC), and its position-3 read is outside the bound. The ECC budget
       now gives 149 as the worst covered stall and 969 for case A1.
     - zero_loss, ecc_zero_loss. The join is not built yet (known
       issues), so no test takes it
   * - O3
     - An update requested just after a REFsb of capture's index takes a W4
       or W5 phase of the refresh's recovery as its own phase and goes to
       Done with the backlog at 112 to 116. No phase follows until the queue
       reaches ``wm_low`` and the stop ends, and reads that arrived after
       that phase wait past 1,024 cycles, and again after pressure cuts the
       next W5.
     - high
     - A W3, W4 or W5 batch formed in Drain is the update's only while
       ``own_busy`` is low and ``wm_low`` less the write queue covers it.
       Otherwise it is ordinary and Drain goes on, and Drain ends only with
       ``own_busy`` low. The drain term is 1,593 cycles and
       ``phyupd_limit`` 1,796, with a PHY that accepts that grant time as
       an assumption.
     - scheduler unit ``test_update_own_busy``, ``test_update_steps`` and
       ``test_own_safe``, update_on_capture_refresh, zero_loss
   * - O4
     - The testbench's ``default_policy()`` kept ``phyupd_limit`` at 775 and
       loads it through LOAD_TIMING in every top-level test, so no test ran
       the new grant limit.
     - low
     - ``default_policy()`` takes the reset value, 1,796.
     - zero_loss and every top-level test
   * - PM7
     - Found by the pipeline model on the revised plan. ``own_safe`` is
       registered from the mode of the cycle before, so a REFsb of
       capture's index from Window can be requested in the cycle after P1,
       W3, W4, W5 or U has left Write, and a P1 decided in the request
       cycle itself still sees ``own_busy`` low. In the model an update's
       stop ended with the write queue at 3 of 4, W4 and the request came
       on one edge, the read phase waited through the REFsb, a second W4
       followed at a full queue, and a record was lost. The request path
       of Window passes the read-phase check, so the RTL has the same
       window.
     - high
     - Fixed. Window requests in two steps: the ``own_safe`` cycle enters
       Claim, where ``own_busy`` is already high and no request is raised,
       and the request follows a cycle later only if the mode is still
       Write, otherwise the state returns to Window. Assertions check that
       a request from Claim is raised only in Write and that ``own_busy``
       is high in the cycle before it. The model's ``FIX_OWN_SAFE_EDGE`` is
       the same decision.
     - ``make test-unit-power`` (``case_own_claim``), zero_loss seed 1

Review of two ranks
-------------------

The architecture review found five faults in the first outline of two ranks
(R19 to R23), and their fixes are part of the architecture's section on two
ranks. The tests named in the last column are written with the feature and
have not run yet. Tests and runs for the refresh rules of two ranks come
with those rules, after the read-service rules they build on.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R19
     - With the rank mask set, capture writes rank 0 while rank 1 has no
       batched read, so rank 1 gets its REFab. Capture's next burst falls in
       rank 1 and waits for PREab, tRP, tRFC and tRCD, about 116 cycles,
       while 39 bursts queue up. A PHY update that lands in this stall holds
       capture for about 516 cycles, and the stream that leads by 512
       cycles overflows. The outline also gave a rank change every 32 KiB,
       where a row of bursts is 128 KiB.
     - high
     - The rank that capture will enter within the write queue's reach
       counts as capture's rank and gets no REFab, and its refreshes are
       pulled in before capture reaches it. The zero-loss budget carries one
       REFab stall forced by the postponement limit, also at capture's
       entry into the rank. A rank change comes at most once per 128 KiB.
     - ranks_zero_loss (full build, mask set), ranks_refab_entry (a REFab
       at the limit of the rank capture enters, a PHY update in the stall)
   * - R20
     - Capture writes rank 0 and rank 1's REFab is requested with no batch
       formed. A phase of 8 reads to each rank is admitted on its own cost,
       and the rank 1 reads cannot issue for about 116 cycles. The bus idles
       about 87 cycles in Read, capture pressure cuts the phase, and the
       rank 1 reads wait a second time, which is how the released block's
       reads passed 1,024 cycles.
     - medium
     - A REFab below the limit is requested only in a write phase, never for
       a rank holding a due, cut or batched read, and never while a read
       nears the late age. Reads of a rank whose REFab is pending stay out
       of a forming batch, a phase's cost includes the refresh wait of its
       reads, and the update's grant limit gains the REFab term.
     - ranks_read_phase_refab (reads of both ranks while the other rank's
       REFab falls due), ranks_update_refab (a PHY update meeting a REFab),
       both with no loss and reads within 1,024 cycles
   * - R21
     - An init table MRR that names both ranks makes both devices drive DQ
       tCL after the command. The shared bus carries two bursts at once, and
       the data path pushes one tag for one burst.
     - high
     - RD, WR and MRR always name one rank. A word-0 write of an entry that
       names both ranks for one of them completes with PSLVERR.
     - ranks_init_refused (the refused writes), ranks_init_table (per-rank
       MRR and both-rank MRW entries played as written)
   * - R22
     - A two-rank build with one rank present and a 128 KiB buffer from
       8 GiB - 64 KiB. The rank bit is forced to 0, so capture past 8 GiB
       overwrites rank 0 at the same offset, uploads of that half get
       DECERR, and a scrub write-back for 8 GiB + x can overwrite a newer
       host write to x.
     - medium
     - LOAD_TIMING refuses a buffer, scrub or fill range that reaches past
       the ranks present.
     - ranks_load_refused (with one and with two ranks present),
       ranks_buffer_cross (a buffer across the rank boundary, two present)
   * - R23
     - The outline moved the ECC tests to the two-rank build, so the
       one-rank ECC build that had passed them would only be linted. The
       two-rank build without ECC, the only one with a masked half burst at
       capture stop, would never be simulated.
     - medium
     - The base, ECC and full builds are test builds, and the base and ECC
       builds keep their whole suites. The two-rank build without ECC is
       supported only once its own tests run in ``make check``, and the
       README lists the supported builds.
     - ``make check`` on the three test builds, within the half-hour aim

A review of the revised plan found eleven more (R24 to R34). Their fixes
are in the same section of the architecture, and the tests named for them
come with the units they cover. Of these, only the timing unit testbench at
two ranks (``make test-unit-timing-ranks``) is written, and it passes.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R24
     - Capture writes rank 0 at the zero-loss rate while rank 1's REFab
       falls due. The refresh candidate offers PREab while any bank is open,
       and rank 0 always holds capture's rows. A non-urgent PREab waits for
       hits in every bank, the issue stage takes REFab only with no bank
       open, PREab and REFab claim all 64 banks in the in-flight masks, and
       the engine refuses them in any cycle with a column command. Rank 1's
       REFab has no bound, and the device model reports a missed refresh.
     - high
     - PREab, REFab, PDE, PDX, SRE and SRX carry their rank. The candidate's
       open-bank test, the hit test of a non-urgent PREab, the issue stage's
       open-bank tests, the in-flight and select 1 masks and the engine's
       check of a PREab or REFab against the same cycle's column command
       look only at that rank's 32 banks. A power command still keeps every
       column command out of its cycle, because the other rank terminates
       the bus for its data.
     - timing unit testbench at two ranks (a REFab beside a column command
       of the other rank), ranks_refab_busy (rank 1's REFab below and at the
       limit under capture on rank 0)
   * - R25
     - The read phase's stop assumes one RD every 2 cycles, but a RD to the
       other rank costs 2 cycles more. 32 reads alternating between ranks
       stop capture for 146 cycles against a cost of 28 bursts, random
       ranks about 115 cycles (39 bursts, 11 over the room), and a 32-read
       W5 phase stalls the merger about 177 cycles, over the 156 of the
       loss budget. The update's phase overruns ``UpdatePhaseCycles``.
     - medium
     - A read phase is served by rank, changing rank only when the current
       one has no batch read ready. The admission, the W5 row and
       ``UpdatePhaseCycles`` carry 2 cycles per rank change that a phase
       can make, with the bound set and proved with the read-service rules.
     - formal/sched_mode with the rank order, ranks_read_mixed (reads of
       both ranks in one phase under the zero-loss load)
   * - R26
     - A hit A to rank 0 and a hit B to rank 1. Select 1 picks B from
       readiness that has not seen A, B lands 8 clocks after A, is refused
       and masked for two cycles, and is placed 21 to 24 clocks after A in
       place of the 16 of ``rank_rd_rd``.
     - medium
     - Select 1 masks the column candidates of the other rank while a column
       command is in select 2 or select 3. Exact placement is claimed for
       ``rank_rd_rd`` and ``rank_wr_wr`` only, and the two mixed spacings
       are given as minimums measured at a mode switch.
     - timing unit testbench at two ranks (each same-mode spacing placed
       exactly from each slot), ranks_switch_latency (a lone read of the
       other rank at the DFI)
   * - R27
     - An init table ACT or PRE to both ranks pushes one bank event for two
       devices. The bank table then holds rank 1's bank closed while the
       device has it open, and a later ACT goes to an open bank.
     - high
     - A word-0 write that names both ranks for ACT or PRE is refused with
       PSLVERR. A both-rank PREab or REFab is split into one event per rank
       and counts as two against ``event_space``.
     - ranks_init_refused, ranks_init_table (both-rank PREab and REFab with
       the event queue nearly full)
   * - R28
     - The exit bounds took the two exits one cycle apart. The power unit
       presents one power command at a time and a command in flight holds
       the next, so the second PDX reaches the DFI 5 cycles after the first.
     - medium
     - The bounds are (tPD + 20 + tXP + tRCD + tCL + 8) / 4 + 24 and
       (tCSR + 20 + tXS + tRCD + tCL + 8) / 4 + 24 cycles, 60 and 243, and
       61 and 244 on the full build.
     - ranks_power_bounds (a read to rank 1 in power-down and in
       self-refresh)
   * - R29
     - Work that arrives between the two ranks' PDE (or SRE) returns the
       power unit to Active with rank 0 still in power-down, and the next
       command to rank 0 is illegal.
     - medium
     - Once the first rank's PDE or SRE is placed, the entry is completed
       for both ranks, and both then exit.
     - ranks_power_entry (work in each cycle between the two PDEs and
       between the two SREs)
   * - R30
     - Rank 1's interval is offset by half a tREFI. Idle pull-in takes it to
       -4, its tick at T/2 brings -3, one more pull-in follows, and a model
       that counts ticks at whole tREFI counts -5 and reports a refresh
       ahead of the limit.
     - medium
     - The device model keeps rank 1's interval on the same half-tREFI
       phase, and the claim that rank 1's first refresh is early and
       therefore safe is dropped.
     - ranks_pull_in (both ranks idle to the pull-in limit)
   * - R31
     - Capture leaves a rank with a REFsb round open. REFab needs the round
       mask empty, so the rank gets no REFab. With ``refsb_enable`` clear,
       the rule that capture's rank takes no REFab leaves it with no refresh
       below the limit.
     - low
     - A rank left with an open round finishes it with REFsb before REFab.
       With ``refsb_enable`` clear every rank follows the one-rank REFab
       rules.
     - ranks_refresh_leave (capture changes rank mid-round),
       ranks_refab_only (``refsb_enable`` clear)
   * - R32
     - The plan named its new mutant rows by hand, where the rows are drawn
       by the script on lines chosen with shuf, faults come from the fixed
       operator list, and later draws only add rows.
     - medium
     - New rows are drawn by the mutant script over the changed units. The
       faults the design needs caught are covered by named tests.
     - the mutant run of the draw
   * - R33
     - The five-stage fallback recomputed only the host read budget. One
       more stage also moves the first WR after R3 and R2, the constant of
       ``stop(n)``, ``QuiesceCycles`` and ``phyupd_limit``, the REFsb ACT
       hold, ``LateLead``, the idle bound and the in-flight PRE registers.
     - low
     - The architecture lists these, and the loss budget and the update's
       grant limit are recomputed before that stage is built.
     - none while the fallback is not built
   * - R34
     - ``RANKS=1`` reads as one rank but selected the two-rank build.
     - low
     - The variable is ``RANKS=2``.
     - ``make synth RANKS=2``

Review of the released RTL
--------------------------

A review of the RTL and constraints of the release found the faults below.
Each was fixed in the RTL or the flow, and the rule it broke is stated in the
interface.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1
     - Capture with host reads to random rows gives a PRE in slot 3 of one
       cycle and a PRE in slot 0 of the next, one clock apart, where DDR5
       needs tPPD (2 clocks) between precharges of a rank.
     - high
     - A per-rank 2-clock timer from every PRE and PREab, placed like the
       other spacings and part of the look-ahead. The device model checks
       it.
     - precharge_spacing, every capture test with host reads; timing unit
       testbench and proof
   * - V2
     - Prep with a batch that is empty when it shows holds the bus for
       ``PrepLimit`` (64) cycles while reads are ready hits, past the idle
       bound.
     - medium
     - P3 takes Prep with an empty batch back to Write at once.
     - scheduler unit testbench; ecc_prep_empty_batch
   * - V3
     - The idle bound assertion fires after an update's read phase and
       while a batch read waits for tRCD, and the urgent bound assertion
       counts one run across different and non-owner urgent requests.
     - low
     - Both assertions check the bounds as stated, and the interface's
       exception list names the two idle cases.
     - scheduler unit testbench; batch_read_row_wait,
       urgent_capture_writes, update_read_phase_idle
   * - V4
     - A LOAD_TIMING that lengthens tRFC soon after a REFab lets the next
       REFab and a PDE follow at the old spacing.
     - high
     - A changed set holds the engine for three cycles and then re-times
       every timer as after an init table.
     - load_timing_retime; timing unit testbench and proof
   * - V5
     - An init table RD or WR gets no read enables or write data, so the
       device writes from an undriven bus.
     - high
     - RD and WR are refused at the table's word-0 write, as REFsb is.
     - init_table_column_refused; register control unit testbench
   * - V6
     - Window claims the REFsb of capture's index in the cycle in which
       ``dfi_phyupd_req`` rises, and the request follows below the limit
       while the update is prepared.
     - medium
     - The Claim step requests only while no update is prepared, or at
       the limit.
     - capture_refresh_update_prepare; power unit testbench
   * - V7
     - A REFsb of another index is requested below the limit while a read
       is near late, because the exemption looked at the own state and not
       at the request picked.
     - medium
     - The exemptions key on the request picked.
     - near_late_other_refresh; power unit testbench
   * - V8
     - A controller update interval of 1 or 2 cycles keeps the bus in
       updates, and the refresh debt passes the limit.
     - high
     - A due controller update is not started while the debt is at the
       limit.
     - update_every_cycle_refresh, update_every_two_cycles_refresh; power
       unit testbench
   * - V9
     - Once a write's and a read's ages both saturate at 4,095, the urgent
       owner moves to the younger read.
     - medium
     - A read-by-write order matrix orders the two queues' oldest urgent
       requests by acceptance for waits of any length.
     - urgent_owner_long_wait; scheduler unit testbench
   * - V10
     - ARM during the first init table gives CMD_ERROR 7 instead of 1.
     - low
     - Every command's checks follow the order of its refusal rows.
     - command_refusal_order; register control unit testbench
   * - V11
     - The layouts' ports have no driving cell or load, and the whole
       design's equivalence check ran with its pulse guard off.
     - medium
     - Inputs are driven by a cell behind a register and outputs carry a
       load of pins and wire. The guard is on, with plain controls for the
       reset synchronizer's clears.
     - ``make pnr``, ``make equiv``

Review of the re-time pulse and the waiting RUN_INIT
----------------------------------------------------

The plan to re-time the timing engine on a pulse from the settings register,
in place of its copy of the working set, and to count a RUN_INIT that waits
for the bus as init running, was reviewed before its RTL was finished. The
review worked LOAD_TIMING against placed commands, init flushes, refreshes,
power commands and back-to-back loads, and RUN_INIT against power states,
controller updates, every command and reset, and found the faults below.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - The pulse re-times on every accepted LOAD_TIMING, also one that
       applies an unchanged set. Each then holds the bus for tXS and the
       three cycles (about 186 cycles with the reset set), so a LOAD_TIMING
       of the same set every 180 cycles places no refresh at all. The
       interface leaves the running spacings alone for such a load.
     - high
     - The settings register compares the staged set with the working set
       (tREFI and fgr_mode aside) every cycle, as it checks the staged set,
       and raises the pulse only for a load of a changed set.
     - ``eph_settings_new_on_change``; load_timing_same_set
   * - T2
     - STATE.INIT_BUSY leaves out the wait. A RUN_INIT accepted in the
       cycle a controller update falls due waits for the update while
       STATE reads INIT_BUSY 0 and, after an earlier table, INIT_DONE 1.
     - medium
     - STATE.INIT_BUSY reads the waiting RUN_INIT too, from d = 2 after
       every accepted RUN_INIT.
     - register control and init player unit testbenches;
       init_wait_locked
   * - T3
     - The ECC build's scrub starts a line while a RUN_INIT waits, in the
       update case above and in the cycle the bus wakes for it, although
       scrub lines start only while init is not running.
     - medium
     - The scrub takes the waiting RUN_INIT as init running.
     - none: the scheduler is held through the update and the table, so
       a line started in the wait shows at no port
   * - T4
     - The interface did not say that init running includes the wait, and
       still gave INIT_BUSY as high only while the table plays.
     - low
     - The interface defines init running as a RUN_INIT waiting or
       playing, with the STATE bit and its delay to match.
     - document change

Review of the refusal of changed timing sets
--------------------------------------------

The plan to refuse a LOAD_TIMING of a changed set while a refresh round is
owed or a read is queued, so that the hold of changed sets in quick
succession cannot stop refresh and reads, was reviewed before its RTL was
written. The review worked loads every few cycles, power-down and
self-refresh, RUN_INIT, updates, the scrub, both rank counts and tREFI down
to the lowest accepted value, and found the faults below. The plan was
changed as given in the architecture (Timing engine).

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - A changed set accepted in power-down, then a host AR: the flushed
       power hold keeps the ACT until about 187 cycles after the load,
       against the power-down read bound of 55 cycles, and the plan's claim
       of a delay of at most three cycles is false.
     - medium
     - The read bounds count from the end of a LOAD_TIMING hold or an init
       table, and the plan states the hold window.
     - document change
   * - N2
     - A LOAD_TIMING that only lowers tREFI, with the interval count near
       the old tREFI, gives one tick a cycle until the count falls below
       the new value: 12 ticks with tREFI 385, so the debt passes a limit
       of 4. In power-down at debt 3 a smaller drop gives two ticks.
     - high
     - A kept count at or above the new tREFI gives one tick and restarts,
       and a load that changes tREFI, fgr_mode or ``refresh_limit`` is
       refused while a round is owed.
     - register control and refresh unit testbenches; load_timing_refusal
   * - N3
     - RUN_INIT every 135 cycles with INIT_LEN 0: each quiesces the
       scheduler and flushes every timer, so no REFab issues, the debt
       passes 4 after about 5,850 cycles and a queued read is never served.
     - high
     - Once INIT_DONE is set, RUN_INIT is refused while a round is owed or
       the read queue holds a request.
     - register control unit testbench; load_timing_refusal
   * - N4
     - tRFC 200, tRFCsb 150, tREFI 201, ``refresh_limit`` 2, loaded just
       after init: at least three ticks fall in the 735-clock hold, so the
       debt reaches three before a REFab can issue.
     - medium
     - LOAD_TIMING refuses tREFI not above max(tXS, tRFC, tRFCsb, 391) +
       22, the largest hold window, so at most one tick falls in it.
     - register control unit testbench
   * - N5
     - A round owed at SRE stays owed through self-refresh and would refuse
       every changed load there. On the two-rank build one rank's debt
       alone would let the other rank's account pass its limit. After a
       pull-in to -4, back-to-back loads hold the bus until the debt turns
       positive, not until the first tick.
     - low
     - A round is owed while either rank's debt is above zero, outside
       self-refresh. The plan's wording was corrected.
     - register control unit testbench
   * - N6
     - The refusal row said the staged set differs in any field but tREFI
       and fgr_mode, which would refuse a change of BUF_BASE, while the plan
       refused only spacing changes. A load that lowers only
       ``refresh_limit`` below the debt passed the limit at once.
     - low
     - Both say a spacing (a timing field other than tREFI and fgr_mode),
       and ``refresh_limit`` joins the owed refusal.
     - document change; register control unit testbench


Review of the hold at select 2 and the owner's row command
----------------------------------------------------------

The plan to stop the pipeline at select 2 under a hold, so that a single
cycle without ``hold`` between two updates still issues a pick, and to place
the urgent owner's PRE or ACT ahead of the column command of its cycle, was
reviewed before its RTL was written. The review worked holds of one to
several cycles with one-cycle gaps (controller updates at intervals 1 and 2,
PHY requests dropped early, RUN_INIT's launch and flush, power entry), every
slot combination of an owner's PRE or ACT beside a column command, and the
quiesce, and found the hold part sound. The faults below changed the owner
part to the rule in the architecture (Pipeline): select 2 passes no column
command beside the owner's row command, and select 3 keeps its order.

.. list-table::
   :header-rows: 1
   :widths: 5 33 8 30 24

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Owner write 38's ACT legal from slot 2 placed first, old capture write
       5's WR legal from slot 1 beside it: the WR finds no two free clocks
       and is not placed, select 1 masks write 5 for two cycles, and a
       younger write's WR issues two cycles ahead of it, against the order
       among writes.
     - high
     - Select 2 drops the column pick in a cycle in which the owner's PRE or
       ACT passes, so it is picked again unmasked; select 3 places the column
       command first as before, and the engine needs no row-first order.
     - owner_row_first, eph_owner_watch, scheduler unit testbench
   * - H2
     - The plan's "clear of the row command and of its second clock" lets a
       WR in slot 0 share slot 1 with an owner's PRE there.
     - medium
     - Gone with H1's fix, because the order of select 3 is unchanged.
     - timing unit testbench (placement sweep)
   * - H3
     - The plan said a changed set's lost pick is masked for one cycle and
       then picked again; it is masked for two, and order is kept because the
       ready stage reports nothing for three cycles and the flush loads then
       hold every command, not because it is picked again.
     - medium
     - The architecture states that mechanism.
     - document change
   * - H4
     - The plan left open whether select 3's command in a held cycle counts
       in the in-flight masks; left out, select 1 picks the placed request
       again and the exact check makes a bubble of it.
     - low
     - Select 3's commands count in the masks and drops in every cycle.
     - scheduler unit testbench (hold gaps)

