Verification plan
=================

The block is verified against the interface document by a module-based
SystemVerilog testbench in Verilator 5.052, with assertions on. One
transaction-level reference model, written from the specification without
reading the RTL, predicts the buffer image, the trigger address, the
committed pointer's progress, the status registers and the host read data.
Expected values come from that model or from an independent implementation,
never from the design. Where the model and the RTL disagree, the
specification decides which is fixed.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Function
   * - stream BFMs
     - eight streams with bursts, per-stream skew, heartbeats, trigger flags
       and a dump of every record presented
   * - AXI4 manager BFM
     - bursts of every legal and illegal kind, 16 IDs, random ready
       backpressure on B and R, read data check through the reference model
   * - APB BFM
     - register access with PSLVERR check, LOAD_TIMING, RUN_INIT and capture
       command sequences
   * - PHY model
     - decodes the DFI command slots, flags any CA collision (a command in
       the slot after a two-clock command), applies write data phases at
       tCWL and returns read data at a parameterised delay, 8 clocks by
       default, answers init and update handshakes. Two 40-bit beats per
       phase on the ECC build.
   * - DDR5 device model
     - keeps each bank's open row and data, checks every timing of the
       interface document and tPPD (2 clocks between any two precharges),
       refresh per mode, the REFsb round rule and the refresh deadline. A
       set given by LOAD_TIMING holds from the accepted command on, also
       against commands issued before it. After a RUN_INIT it checks the
       table from the fifth cycle after the launch cycle on, because a
       command that the scheduler picked before the stop reaches the DFI up
       to 4 cycles later. Stores 40-bit beats on the ECC build, and flips or
       sticks chosen bits of a stored beat.
   * - reference model
     - capture (ingress, loss episodes, merge order, layout, trigger,
       pointers), host ordering (global R and B order, forwarding, partial
       blocking, error responses) and registers
   * - DFI trace
     - with ``+dfi_trace=PATH``, every DFI command, PHY update edge, AR
       handshake and first R beat, and the records that the stream bounds
       release to the merger. ``dv/scripts/dfi_trace_summary.py`` prints the slow
       reads with their timeline and the capture backlog's drain after each
       update and refresh

Every test starts from a random initial state of the flops (Verilator's
random reset), runs on a fixed seed, and fails on any assertion, any device
or PHY model error, any mismatch with the reference model, or a timeout.
Assertions run from time zero. Each module's assertions are disabled until a
clock edge has seen its reset asserted, because the random start can break
them before that.

A flag that a test changes after starting processes with ``fork ...
join_none``, and that those processes read, is declared at file scope, not in
the test's task. The two-state simulator hands such a task variable to the
forked process as a copy, so a stop flag cleared by the task is never seen
and the test waits in ``wait fork`` until its watchdog.

Tests
-----

Every test below runs in ``make test`` from ``dv/tests/ci_tests.txt`` on a
fixed seed. A test listed in ``dv/tests/known_failing.txt`` fails and is
listed in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 20 48 32

   * - Test
     - Checks
     - Cover points
   * - worked_example
     - A(0,5), B(0,7), C(0,5), D(1,2) with row 5 open in bank 0: DFI order
       RD A, RD C, PRE B, ACT B, RD B, ACT D before PRE B, and slot legality
     - ACT and PRE in one cycle with a column command
   * - hit_conflict_latency
     - isolated read hit is 40 clocks and conflict 118 from the first
       command's slot, each from all four slots
     - first command in slot 0, 1, 2, 3
   * - random_traffic
     - random capture, AXI reads and writes of every burst kind on fixed
       seeds, with backpressure, checked end to end
     - forwarding hit, partial block, WRAP, half chunk, every bank group
   * - starvation
     - a row-hit flood to one row while a host read waits for another row of
       that bank: with 20 writes in flight the read issues after
       ``batch_time`` and within the Prep term, and no WR reaches the bank
       later than 64 cycles of Prep after it is due (plus the placement of a
       REFsb of its index, 60 cycles, when one is seen), because in Prep a
       bank whose open row a pending write hits is not yet owned. With 36
       writes in flight it issues within ``age_cap`` and the urgent terms.
       The admission rule of this revision admits that case too, so its
       read is served when due and U to Read is not reached by it
     - P1 by a due read, batch owning a bank
   * - partial_write_order
     - partial W1 to line X, read R to X, then W2 to X from another ID: R
       returns W1's bytes over old data or W2's, and nothing hangs
     - read blocked, unblocked on W1's issue
   * - writes_busy_host
     - with four host writes held in the queue, STATE.WRITES_BUSY is set
       and LOAD_TIMING is refused with ``EPH_ERR_LOCKED``. Once the bit
       clears, every line is in DRAM, LOAD_TIMING is accepted and the lines
       read back. It runs on both builds
     - none
   * - refresh_limit_midburst
     - postponement limit reached while read hits flow: refresh issues, no
       same-cycle bank conflict, device model clean
     - urgent refresh, bubbled PRE, REFsb round completed, REFab between
       rounds
   * - reset_midtraffic
     - reset in Armed with the streams, host reads and writes and APB
       accesses running, then an APB read, an AXI request and a record in
       the first cycle after release, every register with a reset value in
       the interface document read back, and after a new bring-up a capture
       under host traffic checked against the model
     - reset in Armed
   * - reset_triggered, reset_stopping, reset_done
     - as reset_midtraffic, with the reset in Triggered, Stopping and Done.
       Each reset follows a STATE read that shows the state. Stopping is
       reached by a DISARM behind 32 host reads, so capture writes wait in
       the queue
     - reset in Triggered, Stopping and Done
   * - full_capture
     - a capture that wraps the buffer several times, with one capture
       write held at a refreshing bank while younger writes complete: image,
       pointers every cycle
     - commit passing a long gap
   * - eight_way_tie
     - eight streams present equal timestamps: stored in stream order
     - tie at every tree level
   * - silent_stream
     - one stream sends only heartbeats while the others burst: merge order
       and no loss
     - bound from heartbeat at every level
   * - skew_512
     - streams 512 cycles apart at the test rate: no loss, order exact
     - FIFO occupancy above 40
   * - overflow_marker
     - 200-record burst against a half-rate drain: one marker with the
       exact span and count, kept records exact, trigger flag on a dropped
       record triggers on the marker
     - marker with flag set
   * - flags_bit_exact
     - random source and flag values, including 0xA501, stored bit for bit
     - every flag bit set and clear
   * - trigger_on_wrap
     - trigger record at the buffer wrap during a refresh: trigger address,
       post count, half burst at stop
     - trigger at index ``2*size``
   * - trigger_last_slot
     - trigger record at index ``2*size - 1``, the upper half of the last
       burst of the buffer: trigger address, post count, even count at stop
     - trigger at index ``2*size - 1``
   * - rearm
     - ARM refused while capture writes are in flight, accepted after, and
       no record from before ARM appears
     - flush with records in every stage
   * - host_upload
     - AXI reads of the buffer during capture, ``_LO`` and ``_HI`` pointer
       reads with the capture running
     - ``_HI`` read after a ``_LO`` whose upper bit changed
   * - axi_errors
     - every error case of the interface document, with beat counts, zero
       data and order against good bursts
     - each error kind, before and after init
   * - apb_errors
     - every PSLVERR case, every command refusal code, every LOAD_TIMING
       check one at a time (``batch_min`` and ``read_headroom`` included),
       and the policy edges that pass (``wm_low`` one below ``wm_high``,
       ``batch_time`` one below ``age_cap``, ``batch_min`` 1 and 32,
       ``read_headroom`` 0 and 64), with WATERMARK and ADMIT reading back
     - each code
   * - zero_loss
     - the load of the architecture's zero-loss model for 200,000 cycles
       with refresh and PHY updates: no loss, exact order, read latency
       histogram printed and maximum at most 1,024 cycles, and the ten
       slowest reads split into latency terms (below), with the count of
       urgent REFsb of capture's index, at ``refresh_limit`` and before it,
       the REFsb of capture's index by the state that raised it, and the W5
       chain joins counted as batch bits that rise outside a formation,
       printed. Seed 1 runs in ``make test``, seeds 2 to 10 in ``make
       test-long``
     - PHY update mid-drain, turnaround count and reads per turnaround
   * - utilization
     - capture alone for 100,000 DRAM clocks with refresh: data bus busy at
       least 85%
     - REFsb pulled in
   * - lookup_meets_issue
     - a read looked up in the cycle its matching write issues, for a
       partial and a full-mask write (model finding M1)
     - same-cycle lookup and issue
   * - forward_pin_count
     - two reads forwarded from one full-mask write, with a third write
       waiting for an entry (model finding M2). Pinned reads accepted while
       the return buffer has room are all forwarded. With the buffer full,
       all but the one that takes the slot freed into the R output stage are
       looked up after the write's WR and read DRAM.
     - pin count of 2
   * - urgent_pair_one_bank
     - an urgent read and an urgent write to two rows of one bank (model
       finding M3): the older goes first, and a younger hit on the open row
       waits for both
     - urgent owner of either queue
   * - update_on_capture_refresh
     - the zero-loss load with one stream at skew 512 and a PHY update
       requested as a REFsb of capture's index reaches the DFI, at most one
       every 5,000 cycles, until three updates have met one: no loss, exact
       order, read latency at most 1,024 cycles, ack within
       ``phyupd_limit``
     - update meeting a capture refresh
   * - urgent_read_batch
     - reads waiting with the write queue at ``wm_high`` and a small
       ``age_cap``: none issues before ``age_cap``, the mode reaches Read
       by U (``exit_next``) before the first RD, and every read of the
       batch issues before the next WR
     - U to Read, R3 held until the batch is done
   * - refresh_meets_due_read
     - single reads under capture, to capture's bank index and to the
       others: no REFsb below ``refresh_limit`` is requested for a read's
       index from 4 cycles after it falls due, or from 2 cycles after it
       enters a batch, until its RD (requests taken from ``u_refresh``, the
       debt from the device model), each read has its first data within
       ``batch_time`` + 138 + 45 cycles and the refresh time it met, and at
       least three meet a REFsb request of their index
     - REFsb requested before a read falls due
   * - read_chain_batch
     - three reads to three rows of one bank in one batch: oldest first,
       no WR between them, each within its chain links
     - chain of two links with writes waiting
   * - prepared_update
     - a PHY request with reads waiting and writes above ``wm_low``: the
       reads issue before the ack, nothing issues after
       r + ``phyupd_limit``/2, a read arriving meanwhile waits for the end
       of the update
     - read phase of an update, drain cut at half the limit, drain to
       ``wm_low``
   * - r3_window
     - a capture write held behind host row hits while more than 64 younger
       capture writes complete: the committed pointer, read back to back,
       never passes it and equals at every read the value that the
       interface document gives for the read's cycle, and capture goes on
       (review finding R3)
     - tag window past 64 in flight and full
   * - trigger_wrap_refresh
     - the trigger record on the buffer wrap while a refresh is in its tRFC
       window
     - trigger at the wrap with a refresh running
   * - all_ones_ts
     - the reserved all-ones timestamp is an order error, an all-ones
       heartbeat ends its stream, and the other streams merge without a
       flush
     - ended stream at every tree level
   * - all_streams_end
     - the streams end one at a time, in a random order, while a stream
       whose heartbeat stands still holds the others' records in the merger,
       two of them with a record in the cycle of their all-ones heartbeat.
       The last end releases them: every paired record is handed on and
       committed while armed, and RECORDS counts the paired ones only. DISARM then gives Done, a half burst for
       an odd count and ``IRQ_CAPTURE_DONE``, and the buffer image, commit
       pointer and an AXI read of the whole wrapped trace match the model
     - merger drained with every stream ended (``eph_props_progress``)
   * - stream_end_in_loss
     - a stream ends in the middle of a loss episode while the merger is held:
       its marker is written after the stream's heartbeat is all ones, sorts
       ahead of the later records of the other streams, and is counted in
       ``LOSS_STREAM``, then the trace is checked as in all_streams_end
     - stream ended with a marker pending
   * - arm_in_loss
     - a loss episode left open when DISARM stops capture with the merger
       held: records in Done are discarded uncounted, ARM clears
       ``STATE.LOSS``, and the next capture holds neither the held records
       nor the episode's marker, with ``LOSS_STREAM`` unchanged
     - ARM during a loss episode
   * - marker_holding
     - a stream sends on every cycle while its full FIFO drains, so a record
       arrives in the cycle its marker is written. The record after the
       episode is stored right after the marker, and the buffer image and
       ``LOSS_STREAM`` match the model. The cycle in which the FIFO has 8
       free slots again is the design's, so the model takes the episode's
       length from ``LOSS_STREAM``
     - holding register used
   * - refresh_requested_read
     - under the zero-loss streams, a read to a closed row of the bank
       index that capture has just left, whose REFsb is requested then,
       with 15 more reads so that a batch is due at once: the REFsb issues
       between the read's AR and its RD in at least 3 of 8 trials, no REFsb
       of its index is requested while the read is due or has its batch bit
       set unless a refresh reached ``refresh_limit``
       (``REF_MAX_POSTPONE``), and the DFI is idle for at
       most tRP + tRFCsb + tRCD in runs over the idle bound while the read
       waits (design review R14)
     - batch read meeting a requested REFsb
   * - refresh_due_in_phase
     - 8 reads to capture's index and 8 to others, issued as capture
       writes the last column of the index, so that the index's REFsb
       falls due while the batch waits: capture leaves the index between
       the first AR and the last RD to it in at least 3 of 8 trials, the
       index's REFsb is not requested while a batch read of the index that
       issues after it has its batch bit set, unless a refresh reached
       ``refresh_limit``, and the idle check of refresh_requested_read holds
       (review R14)
     - REFsb due during a batch
   * - read_phase_near_full
     - a full read queue's phase, then a PHY update of the zero-loss model
       with another 32 reads accepted during it: the capture backlog
       reaches 56 bursts before their first RD in at least half the
       trials, and the phases that carry them average at least four reads
       a turnaround, which is printed (review R15)
     - read batch waiting with the write queue near full
   * - update_after_full_phase
     - under the zero-loss load, a PHY update requested within 8 cycles of
       the end of a phase that carried a full read queue, with a read
       accepted at the request: the case is met in at least half the
       trials, and the five slowest reads are split into terms (review R16)
     - update after a full read queue's phase
   * - refsb_at_phase_start
     - 40 batches of ``batch_count`` (20) reads, 4 of them to capture's
       index, over the zero-loss host load: no read of capture's index
       holds its batch bit from 2 cycles after a REFsb request of that
       index until the REFsb, unless the request came from Forced, every
       read that waits through such a REFsb has its first data within
       1,024 cycles, and at least two REFsb of capture's index are
       requested while reads of the index wait with none batched or due
       (by age, by count or as a cut read). The own-index state that
       raised each REFsb is printed with those reads. The host load is
       added because without it the queue empties after each batch, so
       Early takes every REFsb of capture's index with no read waiting
       and the case cannot occur
     - REFsb of capture's index with reads of the index waiting
   * - phase_cut
     - 32 reads in chains of four rows in each bank of one index, accepted
       during a PHY update: in at least one trial reads of the first phase's
       batch issue only in a later phase
     - read phase cut by capture pressure
   * - update_in_batch
     - under the zero-loss load with one stream at skew 512, a PHY update
       requested k mod 4 cycles (k = 0 to 7) after the admission pulse
       (``batch_form``) of the first P1 once 32 reads are sent in a read
       phase and writes have resumed, or at the end of Prep if that comes
       first: in at least two trials ``update_prepare`` rises in Write or
       Prep with batch reads set (pipeline model case PM4). The batch's
       rows are mostly opened in Write before P1, so Prep lasts only a few
       cycles
     - update arriving in Prep with a full batch
   * - late_phase_capture_refresh
     - under the zero-loss streams and host load, with ``read_headroom`` at
       64 so that no ordinary phase is admitted, a W5 phase steered to just
       before the refresh interval boundary at which the REFsb of
       capture's index next reaches ``refresh_limit`` (Loss sequences,
       below): in at least one of six trials a W5 phase starts while that
       REFsb is owed (Loss sequences). The state that raised each such
       REFsb and whether an urgent REFsb at the limit met the W5 phase are
       printed, with the backlog, merger stall and fullest stream FIFO
       after each urgent request
     - W5 while capture's REFsb is owed at ``refresh_limit`` - 1
   * - late_read_index_refresh
     - late_phase_capture_refresh with every host read from the resume
       until W5 sent to capture's index: in at least one of six trials a
       read of that index that has waited 802 cycles or more is still
       waiting when the REFsb of its index is requested at the limit
     - late read meeting a refresh of its index at the limit
   * - late_read_chain_limit
     - late_phase_capture_refresh with four reads to four rows of one bank
       of another index, sent 216 cycles after the reads resume: in at
       least one of six trials the fourth, left out by the chain limit,
       misses a W5 phase that starts after its AR and ends before its RD,
       and its terms are printed
     - read left out of a W5 batch by the chain limit after an update
   * - cut_phase_capture_refresh
     - under the zero-loss streams and host load at the reset register
       values, at a boundary that brings capture's index to
       ``refresh_limit`` - 1 with every other index of the round
       refreshed, a PHY update of the zero-loss model 300 to 600 cycles
       ahead of the reads (in steps of 100 across the trials) and then 32
       reads in chains of four rows in every bank of another index, sent
       90 to 135 cycles before the boundary: in at least one of eight
       trials R3 cuts a read phase while the REFsb of capture's index is
       owed (Loss sequences). The same figures as in
       late_phase_capture_refresh are printed
     - R3 cut while capture's REFsb is owed at ``refresh_limit`` - 1
   * - power_registers
     - T_POWER and CAPTURE_AGE reset values and masks, the new LOAD_TIMING
       refusals, STATE.POWER and the entry counters, with 0x0AC and 0x188
       unmapped
     - each new refusal
   * - pd_entry_exit
     - power-down after ``idle_pd`` idle cycles, exit by a host read with its
       latency against the bound, a read at PDE and a read during the PREab
     - work in each entry state
   * - sr_entry_exit
     - self-refresh after ``idle_sr`` with owed rounds paid first, exits by a
       host read, ARM and RUN_INIT, and a capture from self-refresh
     - each exit cause
   * - pd_refresh_due
     - the refresh debt reaching the limit in power-down wakes the bus, and
       the block returns to power-down
     - refresh wake
   * - sr_long
     - self-refresh over several tREFI with the device model's deadline
       check across entry and exit
     - refresh account restarted at SRX
   * - power_phyupd
     - a PHY update in power-down and in self-refresh, acknowledged within
       ``phyupd_limit`` without an exit
     - update in each power state
   * - update_timeout
     - a PHY update on an idle bus and with traffic queued at the reset
       ``phyupd_limit``, then with limits below 202 (no preparation, so the
       ack comes no later than with it): at the measured ack delay no
       interrupt, one below it exactly one IRQ_UPDATE_TIMEOUT per request,
       and no DFI command while the ack is high
     - ack on the limit, ack one cycle late
   * - init_open_bank
     - an init table that ends with a bank open and a REFab, followed at
       once by host traffic, and after each of the three tables the row
       counters checked against the device log as in row_class_counts, so
       the first column command on the bank that a table left open must
       count as a miss
     - bank event FIFO full, flush
   * - run_init_during_update
     - RUN_INIT refused during an update, a PHY update during a table, a
       controller update held until a table ends, and a REFsb entry refused
     - update in a table wait
   * - reset_in_sr, reset_in_pd
     - reset in self-refresh and in power-down, with the same accesses and
       register checks as reset_midtraffic. The DRAM stays in the state
       until an init table that starts with SRX or PDX, and a host read
       after it returns the line
     - reset in self-refresh and in power-down
   * - apb_read_timing
     - HOST_READS, LAT_MAX and LAT_SUM_LO with the R handshake held to the
       setup or the access cycle of a read, ROW_HITS read back to back
       under 24 row-hit RDs, ORDER_ERRORS under a run of order errors and
       ORDER_STREAMS against one, STATE.LOSS, LOSS_TOTAL and LOSS_STREAM
       through a loss episode, and STATE (Stopping to Done, WRITES_BUSY)
       against the last data phase of the half burst written at DISARM.
       Every read is compared with the port events of the cycles before its
       access phase (below), and every register must have met an event in
       the setup cycle and one in the access cycle of some read
     - none
   * - apb_hi_latch
     - ``_HI`` reads of the five pairs without a ``_LO`` read return 0 after
       reset, also once every pointer has bit 32 set, each ``_LO`` latches
       its own ``_HI`` only, and a second reset empties the latches. Then
       COMMIT_LO and COMMIT_HI are read in pairs for 12,000 cycles on a
       128-burst buffer across 2^32: no pair lies outside the buffer, at
       least two crossings fall in the setup cycle and two in the access
       cycle of a ``_LO`` read, and a ``_HI`` read 24 cycles later returns
       the latch after the pointer has crossed
     - none
   * - irq_set_timing
     - INIT_DONE, UPDATE_TIMEOUT, ORDER_ERROR, LOSS and CAPTURE_DONE, each
       with a clearing write swept over the event cycle (below), the bit
       read back and ``irq`` watched in every cycle. INIT_DONE runs after a
       reset per trial, with STATE read in the event cycle and the next
     - clear one cycle before, in and after the event
   * - apb_locked_writes
     - writes to read-only registers and unaligned offsets refused with
       CMD_ERROR unchanged, write-only registers read 0, IRQ_ENABLE bits
       of the other build, IRQ_STATUS writes that clear no set bit, and the
       commands and staging, INIT_LEN and INIT_TABLE writes refused while a
       table plays and in Armed, Triggered, Stopping (held by a PHY update)
       and Done, each refusal leaving STATE as it was, and an accepted
       command clearing CMD_ERROR
     - none
   * - precharge_spacing
     - under the zero-loss streams with one stream at skew 512 and a host
       read to a random row every 16 cycles for 20,000 cycles, no PRE or
       PREab within 2 clocks of the previous one at the DFI, besides the
       device model's tPPD check, with no loss and every read's data
     - none
   * - load_timing_retime
     - an idle block with ``idle_pd`` drawn from 60 to 160 and ``idle_sr``
       0, and 16 LOAD_TIMING commands that alternate the reset set with one
       of tRFC 298 and tRFCsb 186, each 0 to 120 cycles after a refresh or
       PDE at the DFI and written again while refused with code 1 for a
       round owed: the device model holds every spacing of the new set from
       the accepted command on, also from the refresh before it
     - none
   * - init_wait_locked
     - tPD and tCSR of 240 clocks, ``idle_pd`` 40 and ``idle_sr`` 300, and
       a RUN_INIT written just after PDE and again just after SRE. Before
       the bus leaves the state, a second RUN_INIT, LOAD_TIMING and ARM are
       refused with code 1, and writes of T_REFI, INIT_LEN and three init
       table words complete with PSLVERR, leave their words and CMD_ERROR
       as they were, and do not change the table that the device model
       sees played. STATE.INIT_BUSY reads 1 in every read from the RUN_INIT
       access phase + 2 to the table end + 1, IRQ_STATUS.INIT_DONE reads 1
       from the table end + 2 only, ``irq`` rises in that cycle, and
       LOAD_TIMING is accepted after the table
     - none
   * - run_init_refresh_close
     - 24 trials. In each, capture writes bank index 0 until the refresh
       round lacks only that index, the streams then send 0.6 record a
       cycle for 48 cycles, and DISARM lets the pulled-in REFsb of index 0
       close the banks that capture left open. RUN_INIT of a table of two
       MRW and an MPC, which changes no bank, is timed from the WRs at the
       DFI so that its launch cycle falls from 9 cycles before to 2 cycles
       after the cycle in which the scheduler places the PRE to the bank of
       capture's last WR, the write-to-PRE spacing after that WR. Each
       offset is swept twice. In every cycle each command slot of
       ``sched_cmd`` must appear on the DFI in the same slot and cycle, the
       device model must flag nothing (a REFsb or REFab with a bank open
       included), and after each table a read in every bank must return
       its line. Three tREFI of refresh and reads of every bank follow the
       trials. Fails unless at least two trials had a scheduler command
       placed from the launch cycle on. On RTL whose init player took the
       DFI command bus in the cycle after the launch cycle, every such
       command was lost, and the REFsb that followed the table met the
       bank still open. It runs on both builds
     - none
   * - handover_random
     - In neither list. Rounds of capture with host traffic, DISARM, RUN_INIT
       of short random tables (with and without PREab or REFab, INIT_LEN 0
       included), LOAD_TIMING of the working set or another legal one,
       idle stretches for the power states, and PHY and controller updates
       at small intervals, with commands at the APB's rate. Every slot the
       scheduler places must reach the DFI unchanged, and capture must
       reach Done after each DISARM. The device model keeps its refresh
       account over later tables. It fails on some seeds on model refresh
       reports (known issues)
     - none
   * - load_timing_repeat
     - tREFI 2000 and REFab refresh. LOAD_TIMING of the unchanged set and of
       a set with a longer tREFI alone, each written just after a REFab with
       8 reads waiting and just after a PDE with 4 reads that wake the bus,
       and two runs of 8 LOAD_TIMING commands back to back on the APB with
       12 reads in flight, one of them just after a REFab. No device model
       flag, every read returns its line, and the device sees one RD for
       every read. It runs on both builds
     - none
   * - load_timing_same_set
     - host requests every 8 to 24 cycles for 20,000 cycles, while
       LOAD_TIMING of the unchanged reset set is written every 100 to 170
       cycles, then a longer tREFI loaded with the traffic stopped (it is
       refused while a round is owed, which under this traffic is nearly
       always), and the same set repeated under traffic. A third of the
       requests are full-line writes after every second load of the first
       2,000 cycles of each half. No device model flag, every read returns
       its line within 1,024 cycles of its AR, and the REFab and REFsb paid
       to each bank index stay within ``refresh_limit`` of the tREFI ticks
       since the init table, with the interval count kept across the
       change. Then 8 periods of 170 cycles alternate tRFC 400 and 384,
       each load written again while refused: no device model flag, every
       read within 1,024 cycles, and every refusal one of the rows of the
       command refusals table. It runs on both builds
     - none
   * - load_timing_churn
     - power-down and self-refresh off, no capture, and 48 periods of 177
       cycles, each writing the staging registers alternately with the reset
       set and with tRP 21, tRCD 26, tRAS 43, tRC 65, tCL 55, tCWL 54 and
       tWR 46, then LOAD_TIMING, a refused load written again next period,
       and a host read after every second attempt. The device model's
       refresh check and largest debt stay within ``refresh_limit`` 4,
       every read returns its line with its first beat within 344 cycles of
       its AR (a hold, then PREab, REFab, ACT, RD and tCL, and 24 cycles),
       and at least 9 loads are accepted. load_timing_churn_varied draws
       each period from 100 to 180 cycles. Both run on both builds
     - none
   * - load_timing_refusal
     - changed sets every 80 cycles from the end of init until a tick
       leaves a round owed, and a read held behind a changed set's hold and
       another during a PHY update. In each case a changed spacing,
       RUN_INIT, the unchanged set, tREFI alone and ``refresh_limit`` alone
       are refused or accepted as the command refusals table gives, with
       CMD_ERROR and STATE checked, then accepted once neither holds, with
       a RUN_INIT that plays its table. It runs on both builds
     - none
   * - urgent_owner_spacing
     - tCL 27, tCWL 16, tRCD 22, tRP 14, tRAS 37, tRC 57, tRRD_S/L 11/15,
       tCCD_S/L/L_WR 9/9/13, tFAW 45, tWR 79, tWTR_S/L 2/21, tRTP 10,
       tRFC/tRFCsb 330/156, tREFI 2715 and ``refresh_limit`` 4, capture from
       eight streams at the zero-loss rate, host reads of 1 to 6 beats
       about every 24 cycles and full or partial writes about every 40,
       for 30,000 cycles. The urgent owner rule is checked by
       ``eph_sched_urgent_bound``, and some host reads must become urgent.
       It runs on both builds
     - none
   * - max_timing_set
     - the largest set LOAD_TIMING accepts (tCL and tCWL 128, tRCD 120, tRP
       128, tRAS 127, tRC and every tRRD, tCCD, tFAW, tWR, tWTR and tRTP
       255, tRFC and tRFCsb 1023, tREFI 65535, ``refresh_limit`` 8), with
       capture at one record per 1,024 cycles a stream, a read about every
       600 cycles and a write about every 900, for ``refresh_limit`` + 2
       tREFI intervals: no loss, every read's and write's data, at least one
       refresh, and the scheduler's idle and urgent bounds. It runs on both
       builds
     - none
   * - owner_row_first
     - ``age_cap`` 191, ``batch_time`` 190 and ``capture_age_cap`` 103,
       capture from eight streams at 67 records per 1,024 cycles each, and
       three rounds of 6,000 cycles in which a host write of one full or
       partial line comes with probability 1/5 a cycle and a one-line read
       with probability 1/3 while fewer than 28 reads are outstanding, each
       to a random line of rows 0x100 to 0x103 of a random bank. Every
       request is answered within 50,000 cycles of its round, every read
       returns the latest write, the host lines hold their last writes, and
       some reads wait ``age_cap`` cycles or more. The load is beyond the
       bus, so records are lost: the stored records other than markers keep
       the model's merge order, and the record count equals the records
       offered less LOSS_TOTAL plus the markers. The urgent owner's PRE and
       ACT are checked in every top-level test by ``eph_owner_watch``
       (below). It runs on both builds
     - none
   * - update_interval_one, update_interval_two, update_interval_three
     - ``refresh_limit`` 2 and ``ctrlupd_interval`` 1, 2 or 3, buffer base
       0x3000000 and 16,384 bursts, pre_count 0 and post_count 3,000, eight
       streams at about 4% each, and for 9,000 cycles a 2-beat read every 30
       cycles with a full-line write in one of three of those slots. Once
       every host request is answered the streams stop, and DISARM must reach
       Done within a bound that the test computes from the work left. Every
       read returns the latest write, the refresh debt counted from the DFI
       stays within the limit, and the stored records keep the merge order
       with a loss account that matches LOSS_TOTAL. They run on both builds
     - none
   * - phy_update_gaps
     - the PHY raises ``dfi_phyupd_req`` again 1, 2 or 3 cycles after the
       ack drops, in three captures under stream and host load: every ack
       within ``phyupd_limit``, no command or data enable while the ack is
       high, every read's data, no loss and the model's image, and Done
       after DISARM within a bound. It runs on both builds
     - none
   * - row_class_counts
     - capture from eight streams at 40 records per 1,024 cycles each, with
       300 host reads of 1 to 4 beats to other rows, one every 8 to 40
       cycles; after DISARM the trace is read back. With the bus quiet,
       ROW_HITS must equal the RD and WR commands in the device log since
       reset that follow an earlier column command on their bank since its
       last ACT, ROW_MISSES plus ROW_CONFLICTS the other RD and WR commands,
       and ROW_CONFLICTS at most those of them whose bank the scheduler last
       closed with a PRE (a refresh's PRE looks the same on the bus, so the
       split between misses and conflicts is bounded, not exact). A column
       command during the counter reads fails the check. Also no loss and
       the model's image. It runs on both builds
     - none
   * - counter_clear
     - eight host reads with hits and a conflict: HOST_READS, LAT_MAX and
       LAT_SUM, the row counters checked against the device log as in
       row_class_counts, and every counter at zero after COUNTER_CLEAR
     - none
   * - update_every_cycle_refresh
     - ``refresh_limit`` 2 and ``ctrlupd_interval`` 1, for 20,000 cycles of
       capture at 0.3 record a cycle with a host request every 30 cycles
       (every fourth a write): the refresh debt of every bank index,
       counted from the REF commands at the DFI against tREFI ticks from
       the end of the init table, is never above the limit, nor is the
       device model's. The largest latency of the reads that finished is
       printed, with no bound, because none is stated at this setting
     - none
   * - update_every_two_cycles_refresh
     - update_every_cycle_refresh with ``ctrlupd_interval`` 2
     - none
   * - init_table_column_refused
     - word-0 writes of RD and WR into INIT_TABLE entries, inside and
       beyond INIT_LEN, completing with PSLVERR and leaving the word as it
       was, as a REFsb write does. The table PREab, ACT, MRW, PREab around
       them then plays with no RD, WR or data phase at the DFI
     - none
   * - command_refusal_order
     - RUN_INIT and ARM with several rows failing at once, from reset with
       PHY_READY held low and with a PHY update requested, before init,
       during the first init table and during a later one, and
       LOAD_TIMING with every check failing and the checks taken away one
       by one: each CMD_ERROR is the code of the first failing row, from
       the reference model
     - none
   * - batch_read_row_wait
     - tRC 255 clocks with tRCD and tRAS 216, and ``batch_count`` 1. Each
       of 24 trials opens row 40 in bank groups 0 to 3 with writes that
       leave the queue, then sends a read to a new row of another bank
       group and a read hit to row 40, which W3 takes into one batch, and
       six cycles later host writes to the open rows. The first read's RD
       waits tRCD after its ACT in Read while those writes are hits. No
       assertion fires (the idle bound included), every read returns the
       DRAM line and every write lands. Fails unless a Read phase was idle
       25 cycles with writes queued
     - Read phase idle for tRCD
   * - urgent_owner_long_wait
     - the row timing of batch_read_row_wait, tREFI 65,535 clocks and
       ``refresh_limit`` 8. A PHY
       update holds the scheduler while a write, a read, a write and a read
       are accepted 40 cycles apart, and ends 4,600 cycles after the first.
       All four must have waited past 4,095 cycles, the first ACT after the
       update goes to the first write's bank, no assertion fires, and the
       data is correct
     - urgent owner past 4,095 cycles
   * - update_read_phase_idle
     - ``read_headroom`` 64, so that the REFsb of capture's index comes
       only from Forced, ``phyupd_limit`` 700, ``wm_high`` 31 and
       ``wm_low`` 1, the zero-loss streams and a host read every 16
       cycles, for about 36,600 cycles. Each update of 128 cycles is
       requested once capture's index is at the limit, timed so that its
       quiesce comes 118 to 138 cycles after the forced request, and the
       forced REFsb then falls in the drain after the update's own read
       phase. No assertion fires (the idle bound included), every read is
       correct, and the buffer image is checked only when no record was
       lost, because no zero-loss bound is stated for these values. Fails
       unless the DFI carried no command for more than 24 cycles, with the
       scheduler not held (``hold``), within tRFCsb of a REFsb of
       capture's index issued after an update's read phase, while a host
       read waited on an open row of its own
     - update's phase followed by capture's REFsb and an idle bus
   * - urgent_capture_writes
     - ``age_cap`` 88, ``capture_age_cap`` 84 and ``batch_time`` 64, the
       zero-loss streams and a host read every 16 cycles. At the start of
       every read phase eight full-line host writes go to one new row of a
       bank index, one in each bank group, so that they turn urgent during
       the phase and become ready hits one after another while capture
       writes past ``capture_age_cap`` issue between them. No assertion
       fires (the urgent bound included), and reads and written lines are
       correct. No zero-loss bound is stated for these values, so
       LOSS_TOTAL is printed and the buffer image is checked only when it
       is 0. Fails unless a host write issued after waiting ``age_cap``
       cycles
     - urgent host writes among capture writes
   * - capture_refresh_update_prepare
     - the zero-loss streams with skews up to 256, a host read every 16
       cycles, a host write every 64, and PHY updates of 1 to 200 cycles,
       half of them at random times and half when only capture's index is
       left in the round at ``refresh_limit`` - 1, for 60,000 cycles. No
       REFsb of capture's index below the limit may be requested while an
       update is prepared, no assertion fires, no loss, exact order, data
       correct. The count of updates requested in that refresh state is
       printed, and the test fails if it is zero
     - update request with only capture's index owed
   * - near_late_other_refresh
     - tREFI drawn from 900 to 2,400 clocks and ``refresh_limit`` from 2 to
       8, the zero-loss streams with skews up to 300, a host read every 16
       cycles and a host write every 61, for 60,000 cycles: no assertion
       fires and the host data is correct. No zero-loss bound is stated for
       these values, so LOSS_TOTAL is printed and the buffer image is
       checked only when it is 0. The REFsb requests of
       other indices below the limit while capture's own REFsb is forced
       and a host read has waited 802 cycles are printed. Fails unless that
       forced state met such a read
     - forced own REFsb with a near-late read

Every read service test above (refresh_requested_read to
cut_phase_capture_refresh) also runs the zero-loss streams with one stream at skew 512, and checks no
loss, the exact order and buffer image against the reference model, every
read's data, and every read's first R beat within 1,024 cycles of its AR.
A test whose case did not occur fails. update_on_capture_refresh is the
review's other update case (an update during the REFsb of capture's
index).

Loss sequences
~~~~~~~~~~~~~~

The own-index refresh states exist for a W5 phase, or a phase cut by R3,
that comes while the REFsb of capture's index is owed with the debt at
``refresh_limit`` - 1 or more and the round lacking only that index.
Before them such a phase could be followed by an urgent REFsb of
capture's index at the limit. The loss sequence tests steer these cases
at the zero-loss test model's largest skew (one stream at 512 cycles) and
burst (8 records), with the zero-loss host load and PHY updates of 128
cycles. The case is taken from the device model's debts at the W5 switch
or the R3 cut: capture's index owes at least ``refresh_limit`` - 1 rounds
and every other index owes fewer. For each case the test prints the
state of ``u_refresh.own_state`` at the switch and the state that then
raised the REFsb (the state before Busy), counts the REFsb by that state,
prints a case whose index capture left before the REFsb as such, and
prints whether the earlier case, an urgent REFsb at the limit in or
just after the phase, occurred as well.

late_phase_capture_refresh and its two variants set ``read_headroom`` to
64. At the reset value of 13 the ordinary phases, which come about every
350 cycles under the load, take the waiting reads long before any reaches
``LateAge``, so no W5 phase can be steered. With 64 no ordinary phase
is admitted and ``own_safe`` never holds, so the REFsb of capture's index
is raised from Forced, or from Window only after a P1 whose room covers
it. cut_phase_capture_refresh keeps every register at its reset value.
The steering rests on the following:

* Once the debt stands at the limit, the REFsb of capture's index reaches
  it every fourth refresh interval boundary (4,680 cycles). The W5 tests
  aim at the fourth boundary after the last such REFsb.
  cut_phase_capture_refresh aims at the next boundary when the device
  model's debts show capture's index two rounds short of the limit and
  every other index below it, so that Window opens at that boundary. A
  REFsb of capture's index at the limit is a request on
  ``u_refresh.ref_req`` with its urgent bit set while the device model's
  debt of the index stands at the limit.
* W5 needs writes pending for the whole ``LateAge``, or W3 and W4 serve the
  read first. With ``read_headroom`` at 64 no ordinary phase is admitted,
  and a PHY update whose own phase holds chains of three rows in every
  bank of capture's index leaves a backlog that keeps writes pending. The
  host reads pause from the update's request until its phase is formed.
  On seed 1 W5 came about 1,090 cycles after they resumed, and the tests
  resume them that long, less 20 to 80 cycles, before the boundary.
* In cut_phase_capture_refresh the update's stop leaves the backlog that
  the chained reads' phase is admitted against near the boundary. The
  chains run the phase past its cost, so that R3 cuts it, and while it is
  in Read no ``own_safe`` cycle falls.

The transitions are taken from ``mode``, ``mode_next`` and ``exit_next`` of
the mode unit, which the cover binds already sample. The merger's stall is
the longest run of cycles in which its output is valid and not taken, and
the fullest stream FIFO the largest ingress lane fill from the request on,
both counted by binds of the testbench.

.. list-table:: Loss sequence tests on this revision, seed 1 (``make sim-one`` and ``make test-one``)
   :header-rows: 1
   :widths: 28 12 60

   * - Test
     - Result
     - Figures
   * - late_phase_capture_refresh
     - pass
     - 6 trials, 2 W5 phases, both while capture's index owed 4 rounds
       (the limit) with the round lacking only it and ``own_state`` in
       Window. Both REFsb were raised from Forced, 113 and 197 cycles
       after the switch (Early 0, Window 0, Forced 2). The earlier case
       occurred once among 8 urgent REFsb at the limit (backlog up to 92
       bursts, merger stall up to 61 cycles, fullest stream FIFO 48
       records). No loss, latency maximum 970 cycles (wait 682, refresh
       100, Read 25, update 144, RD to data 19), ``REF_MAX_POSTPONE`` 4
   * - cut_phase_capture_refresh
     - pass
     - In the whole-list build, 8 trials, 6 R3 cuts, 1 of them (trial 3,
       update 300 cycles ahead of the reads, cycle 30,231) while capture's
       index owed 3 rounds with the round lacking only it and
       ``own_state`` in Window. Its REFsb was requested by way of Claim 27
       cycles after the cut. The earlier case did not occur, since no
       REFsb of capture's index reached the limit. No loss, latency
       maximum 701 cycles, ``REF_MAX_POSTPONE`` 3. Seeds 2 to 4 made the
       case 2, 2 and 1 times
   * - late_read_index_refresh
     - fail
     - 6 trials, 12 W5 phases, 9 urgent REFsb of capture's index at the
       limit, 1 of them in or right after a W5 phase with a late read of
       the index waiting, so the case was met. 32 records were lost and
       five reads took 1,044 cycles (Failing tests in the known issues)
   * - late_read_chain_limit
     - fail
     - no fourth chain read was left out of a W5 batch in 6 trials, so the
       case did not occur, and two reads took 1,044 and 1,030 cycles. No
       loss (Failing tests in the known issues)

The two late read tests gave the same figures before and after the case
counts were added to ``ls_late_phase``, which changed neither their
stimulus nor their checks.
update_on_capture_refresh passed on seeds 1 to 4 (``make test-one
SEED=n``), each with three updates at a REFsb of capture's index. The
latency maxima were 853, 666, 758 and 765 cycles and the longest PHY ack
waits 459, 590, 594 and 604 cycles.

Host read latency terms
~~~~~~~~~~~~~~~~~~~~~~~

zero_loss and the update cases split each slow read's latency into the
terms of the architecture's latency budget, from the signals that the
architecture names as observed (Scheduling, Observed signals), the DFI and
the AXI port. Each cycle from the AR handshake to the first R beat goes to
one term, the first that applies:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Term
     - Cycles
   * - return order
     - from the read's RD up to the last R beat of an older read. R data
       returns in AR order across all IDs, so a read that issued early waits
       for every older read. The budget's RD to data term is this term and
       the next together
   * - RD to data
     - from the read's RD, the first RD to its bank, row and column after
       the AR, to its first R beat, less the return order term
   * - update
     - while the update unit's ``hold`` is high
   * - refresh
     - while a refresh is requested (``ref_valid``) and the next refresh on
       the DFI is a REFsb of the read's bank index or a REFab, or while such
       a refresh runs, from its command for tRFCsb (or tRFC)
   * - wait to admission
     - while no read queue entry with the read's address has its batch bit
       set
   * - Prep
     - while the mode is Prep
   * - Read
     - the rest, up to the RD. The cycles of it in which the mode was Write
       are printed too

The fields of ``ref_req`` are not among the observed names, so a request's
bank index is taken from the refresh command that ends it.

The idle check counts DFI cycles without a command, in runs longer than
the 24-cycle idle bound, outside a PHY update and the 16 cycles after it.
The capture backlog is the records that every stream's bound has released
to the merger, in bursts, less the WRs issued, which the DFI trace module
counts in every run.

Register access timing
~~~~~~~~~~~~~~~~~~~~~~

The registers below are checked against their delay ``d`` from the table
in the interface's "Status timing" section. A read
whose access phase is in cycle ``A`` must show every event of the cycles up
to ``A - d`` and none later, so each check places one read at ``A = p + d - 1``,
which must not show an event of cycle ``p``, and one at ``A = p + d``, which
must. Reads run back to back, two cycles apart, so every sweep is made twice
with the run moved by one cycle. A run that misses either placement fails.
When a check fails, apb_read_timing prints the delays that every read of the
run would have matched.

.. list-table:: Events behind the registers
   :header-rows: 1
   :widths: 36 64

   * - Register or bit
     - Event and its cycle
   * - HOST_READS, LAT_MAX, LAT_SUM
     - R handshake of a single-beat burst answered OKAY, with the latency
       from its AR handshake. COUNTER_CLEAR is written before each burst,
       so LAT_MAX must step from 0
   * - ROW_HITS
     - RD to a row opened before the read's AR, with no other command on
       its bank or bank index in the run
   * - ORDER_ERRORS, ORDER_STREAMS, IRQ ORDER_ERROR
     - the cycle the record is presented with its valid. ORDER_ERRORS must
       step by one for the record read in ORDER_STREAMS
   * - LOSS_TOTAL, LOSS_STREAM
     - each dropped record, in the cycle it is presented
   * - STATE.LOSS, IRQ LOSS
     - the first dropped record of an episode. The streams' bounds are held,
       so every later record is dropped too and the first one follows from
       the final LOSS_STREAM count. Every dropped record sets IRQ LOSS, so
       the interrupt sweep drives one record more than the FIFO takes
   * - STATE Done and WRITES_BUSY low, IRQ CAPTURE_DONE
     - the last write data phase of the half burst that DISARM leaves, which
       is the only capture burst in flight, so it is also ``s(K)``
   * - STATE Triggered, TRIGGER_SEEN, IRQ TRIGGER
     - the store of the trigger record after FORCE_TRIGGER, taken from the
       first cycle with ``irq`` high, because the store has no port event
   * - STATE.POWER, PD_ENTRIES, SR_ENTRIES
     - PDE, SRE, PDX and SRX in the DFI command slots, with an idle
       threshold of 40 cycles for power-down alone and then for
       self-refresh alone, and a host read every 300 cycles
   * - STATE.PHY_READY
     - the first cycle with ``dfi_init_complete`` high after a reset in
       which the PHY model holds it low
   * - STATE.INIT_BUSY, STATE.INIT_DONE, IRQ INIT_DONE
     - the RUN_INIT access phase, and ``E`` computed from the slot and wait
       of the table's last command
   * - IRQ UPDATE_TIMEOUT
     - cycle ``r + phyupd_limit``, with the ack high in no cycle up to it
   * - ECC logs, IRQ ECC_UNCORRECTABLE, ECC_CORRECTED
     - the first ``dfi_rddata_valid`` cycle of a read whose beat 0 holds the
       flipped codeword. The logs are checked by ECC_LOG_CLEAR writes
   * - ECC_STATUS FILL_BUSY and FILL_DONE, IRQ FILL_DONE
     - the FILL access phase, and the last write data phase of the fill's
       only WR
   * - RMW_COUNT
     - the only WR on the DFI after a partial write

A clearing write to IRQ_STATUS whose access phase is in cycle ``W`` must
leave the bit set for ``W <= p + d - 1`` and clear it for ``W >= p + d``.
``irq`` must rise in ``p + d`` and, after a clear, fall in ``W + 1``. Each
sweep places a clear one cycle before, in and one cycle after the set cycle
``p + d - 1``.

The interface gives no delay for the trigger store, so its interrupt sweep
places its clears against the store delay measured in its first trial and
leaves out a trial whose store moved. A read in the cycle after a write's
access phase cannot be made, so for a bit set by an APB write (INIT_BUSY,
FILL_BUSY, the capture state after ARM) only the read at ``p + d`` is
checked. An ARM with its access phase in ``p`` is checked to capture the
records of cycles from ``p + 2`` on, with a record in each of ``p + 1`` to
``p + 4``, three of them stored and none counted as lost. RECORDS, OLDEST
and TRIG_ADDR have no port event and are not timed. The committed pointer
has its own delay, which r3_window checks.

Related fields in one poll
~~~~~~~~~~~~~~~~~~~~~~~~~~

Firmware polls one field until it changes and then reads a related field in
the next access. Related fields change on the same edge, so the read that
first shows the change also shows its partner, and ``irq``, which follows
IRQ_STATUS in the cycle of a read, agrees with that read. Each test polls
STATE or ECC_STATUS back to back from the command that starts the event,
checks every read of the poll, then reads the partner register. Trials are
repeated with the poll moved by one cycle until the first changed reads of
two trials lie one cycle apart against the same port event, so that both
phases of the edge are read.

.. list-table::
   :header-rows: 1
   :widths: 24 48 28

   * - Test
     - Checks in every read
     - Port event
   * - pair_trigger_seen
     - capture state Triggered exactly when TRIGGER_SEEN is set, ``irq``
       for IRQ_STATUS.TRIGGER equal to TRIGGER_SEEN, and TRIG_ADDR_LO in
       the next access equal to the third record's address
     - rise of ``irq``, because the trigger store has no port event
   * - pair_stopping_busy
     - Stopping with WRITES_BUSY set and Done with it clear, then
       IRQ_STATUS.CAPTURE_DONE set in the next access
     - last data phase of the half burst that DISARM leaves, ``s(K)``
   * - pair_done_irq
     - as pair_stopping_busy, and ``irq`` for IRQ_STATUS.CAPTURE_DONE high
       exactly in the reads that show Done
     - as pair_stopping_busy
   * - pair_init_done
     - ``irq`` for IRQ_STATUS.INIT_DONE equal to STATE.INIT_DONE, then
       IRQ_STATUS.INIT_DONE set in the next access. Each trial resets the
       block
     - ``E`` of the table's last entry
   * - ecc_pair_fill (ECC build)
     - exactly one of FILL_BUSY and FILL_DONE set, ``irq`` for
       IRQ_STATUS.FILL_DONE equal to FILL_DONE, then IRQ_STATUS.FILL_DONE
       set in the next access
     - last data phase of a one-line fill

ecc_log_counter_edges reads the log's INFO word, the counter and the
IRQ_STATUS bit of one kind of codeword around the cycle ``V`` of the
``dfi_rddata_valid`` phase that carries it, taken from the DFI as the read's
data comes back. Six host reads of a line with one flipped codeword (one
data bit for the correctable kind, two for the uncorrectable kind) give each
register reads at ``V + 2`` to ``V + 9``, with the logs and counters cleared
and ``ce_threshold`` at 1 before each read. Each register must first show the
codeword at ``V + 4`` or ``V + 5``, never drop it again, and all three must
show it from the same cycle. The codeword is placed in beat 0 and in beat 15,
whose phases are the first and the last of the line.

Power spacings
~~~~~~~~~~~~~~

With the reset timing set the power unit spaces PDE to PDX, and PDX to the
next command, further apart than tCPDED and tXP, so a timing engine whose
hold were shorter would pass the power tests. power_spacing_holds programs
tPD 2, tCSR 4, tCPDED 80, tXP 160 and tXS 1000 through LOAD_TIMING, in the
block and the device model alike, and reads lines at the entry (the read
accepted as PDE or SRE issues) and well inside each state. Each spacing must
come within 8 clocks of its programmed value, so that the timing engine's
hold places it, and the device model checks that none is shorter.
power_spacing_model_check keeps the block at the reset spacings, with tPD 2
and tCSR 4, and gives the device model the long value of one spacing at a
time. Each of the three phases must be flagged, which shows that the model's
tCPDED, tXP and tXS checks fire on the controller's own commands.

ECC build
---------

``make sim-build-ecc`` builds the top-level testbench a second time, from
``rtl/eph_dmc_ecc.f`` (the macro ``EPH_ECC_BUILD``), with the same coverage
options. The testbench's ``CFG`` and the models' ``Ecc`` follow the macro,
and the tests of ``dv/tests/tests_ecc.svh`` exist only on this build. ``make
test-ecc`` runs ``dv/tests/ecc_tests.txt`` with the known failures of
``dv/tests/known_failing.txt``, ``make test`` runs both lists, and ``make
coverage`` merges the passing runs of both builds.

On the ECC build a line that no test has written reads as good codewords of
the device's location pattern, as after FILL, so that the 32-bit tests read
valid data. A test that wants never-written lines to hold non-codewords
clears ``untouched_codewords`` in the device model. The device can also
invert one random bit of a RD's data on its way out
(``upset_per_million``), only in a beat that reads clean, so the stored line
and every expected value stay as they were and each upset is exactly one
correctable codeword.

The reference model's ECC side has three parts. The capture model writes
the final half burst as a full line with a zero second half, takes the
oldest record as ``max(0, H + 1 - 2 * size)`` for an odd count ``H``, and
refuses ARM above ``2 * size - 1`` records. ``eph_ecc_ref_pkg`` gives what a
host read returns from a stored line (data and OKAY or SLVERR per R beat,
with the codewords counted), what a read-modify-write stores from the line it
reads and the chunk's bytes and strobes (fresh check bits over the corrected
data, poison over the data as read for an uncorrectable codeword that the
strobes do not cover whole, fresh check bits for a codeword they cover), the
first codeword of each kind for the logs, skipping covered codewords, and the
inversion of an injection. The host memory model is unchanged, because a
read-modify-write stores the same bytes as a masked write. The tests compute
the expected stored line from the device's line before the write, so flips,
stuck bits and poison planted in the device are part of the prediction, and
then compare DRAM codeword by codeword.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Checks
   * - ecc_registers
     - reset values of every ECC register, ECC_CTRL and ECC_INJECT fields,
       a clean read counted in HOST_READS and not in the ECC counters
   * - ecc_host_corrected
     - a data-bit and a check-bit error return corrected data with OKAY,
       ECC_CORRECTED counts codewords, the CE log takes the first (source 0,
       beat, syndrome) and holds it until ECC_LOG_CLEAR, IRQ_STATUS and the
       ``irq`` pin show ECC_CORRECTED at the crossing of ``ce_threshold``
       only, never with the threshold at 0, again after COUNTER_CLEAR, and
       a host read leaves DRAM unchanged
   * - ecc_host_uncorrectable
     - a double error in one R beat and a correctable one in the other give
       SLVERR with the data as read on the first and OKAY on the second, a
       poisoned codeword the same, the UE log (poisoned bit included) and
       interrupt, a held log taking nothing, and HOST_READS, LAT_SUM and
       LAT_MAX unchanged by a burst with SLVERR
   * - ecc_double_detect
     - 24 double errors, in data, in check bits and across both, each
       flagged and never corrected, and all-zero and all-one beats flagged
   * - ecc_check_disabled
     - with ``check_enable`` clear, single, double and poisoned codewords
       return the bits as read with OKAY, nothing is counted or logged, and
       the same lines are flagged again once it is set
   * - ecc_inject
     - five injections (data bit, check bit, double data, data and check,
       the top data bit) on chosen beats: ECC_INJECT and
       ECC_STATUS.inject_armed until the write's data is sent, the stored
       codeword inverted as asked, the next write untouched, the read back
       corrected or flagged, counts and first logs
   * - ecc_inject_rearm
     - ECC_INJECT written again at 20 delays after the WR of the injected
       write. Before that write's fetch the new arm replaces the open one,
       and from the fetch on, also while the first write's data is on its
       way, it injects the next write. The arm reads 0 once both writes are
       sent, and the sweep must show both outcomes with six delays after
       the fetch
   * - ecc_rmw_outcomes
     - partial writes over clean, correctable, uncorrectable, poisoned and
       fully covered codewords: stored codewords against the model, DRAM
       bytes as after a masked write, correctable ones written back
       corrected and counted with source 1, uncorrectable ones poisoned and
       read back with SLVERR and the poisoned log bit, covered ones written
       fresh and neither counted nor logged, RMW_COUNT
   * - ecc_poison_flip
     - a poisoned codeword with one more flip in data or check bits reads
       as uncorrectable, with the syndrome ``8'h1F`` XOR the column
   * - ecc_rmw_behind_write
     - a partial write behind a full write to the line, both held in the
       queue, merges over the full write and not over the old line, whose
       every codeword was uncorrectable
   * - ecc_rmw_younger_waits
     - a full write to a line whose read-modify-write waits, and the write
       to another line behind it, are answered only after the
       read-modify-write's WR, and the line ends with the younger data
   * - ecc_rmw_max
     - seven partial chunks and a full one: those after the fourth are
       answered only after the first read-modify-write's WR, every line
       ends as the model says, RMW_COUNT counts seven
   * - ecc_final_half
     - captures on a 16-burst buffer stopping on odd and even counts after
       a wrap: the buffer image with the zero half, the oldest pointer and
       the other status registers against the model
   * - ecc_arm_size
     - ARM refused with ``EPH_ERR_ARM_SIZE`` at ``2 * size`` records and
       accepted at ``2 * size - 1``
   * - ecc_zero_loss
     - the zero-loss test's load and update schedule for 200,000 cycles with
       scrubbing at its reset interval over the buffer and the host's lines,
       and a 1% chance per RD of one upset: no loss, exact order, the buffer
       image, every read's data with OKAY, every read within 1,024 cycles,
       ECC_CORRECTED equal to the upsets and ECC_UNCORRECTABLE zero
   * - ecc_final_half_upload
     - captures over never-written lines that stop on an odd count, before
       and after a wrap: every codeword of the captured lines valid, the
       final line's second half zero, no read-modify-write and nothing
       counted, and every line read back over AXI with OKAY
   * - ecc_half_write
     - 32-byte writes over lines with double errors in both halves and over
       a never-written line: the other half stored poisoned and read with
       SLVERR, the written half OKAY, errors under the written half neither
       counted nor logged, so that a scrubbed error later takes the log
   * - ecc_poison_scrub
     - a codeword poisoned by a read-modify-write with one more data flip,
       and a poisoned codeword with a check-bit flip beside a correctable
       one: the scrub counts and logs both, writes only the second line
       back, keeps the poison, and host reads give SLVERR
   * - ecc_inject_sources
     - the injection on a read-modify-write over poison, a scrub write-back
       and one fill write, and ``arm`` cleared after each
   * - ecc_rmw_younger_held
     - with the scheduler held, a full write to a line whose
       read-modify-write waits for its read gets no B, nor the write behind
       it, until after the read-modify-write's WR; a host read of the line
       reads DRAM after that WR
   * - scrub_drop_fill, scrub_drop_capture
     - a FILL, and a capture write completing the line, between the scrub
       read of a line with a correctable error and its write-back: one WR
       after the read and the newer data in DRAM
   * - scrub_host_together
     - a scrub read and a host read of one line queued together: two RDs,
       corrected data with OKAY, one write-back, and ECC_CORRECTED equal to
       the reads ahead of the write-back
   * - reset_mid_scrub_writeback
     - reset between a scrub read and its write-back, then the accesses of
       the first cycle: the line still reads as its data
   * - ecc_utilization, ecc_hit_conflict
     - utilization and hit_conflict_latency with scrubbing at its reset
       interval and upsets in the read data, ECC_CORRECTED equal to the
       upsets
   * - ecc_rmw_read_wait
     - 32 rounds of 48 host reads issued one AR a cycle, with one partial
       write (16 rounds) or ``rmw_max`` partial writes (16 rounds) started
       0 to 45 cycles after the first AR: each read-modify-write read's wait
       from its write's insert to its own read queue insert, and the host
       read inserts within it, which must be at most ``rq_depth`` (32).
       Every host read's data and response, every merged line codeword by
       codeword and read back, the counters. At least one read must wait
       behind a host read
   * - ecc_zero_loss_stored
     - ecc_zero_loss with a single-bit flip stored in a buffer line that
       capture has written, four lines ahead of the scrub, at every fourth
       scrub line from 20,000 to 150,000 cycles: every flipped line read
       again and stored clean at the end, ECC_CORRECTED equal to the upsets
       plus the flips, and the checks of ecc_zero_loss
   * - ecc_scrub_host_bank
     - the zero-loss load and update schedule for 200,000 cycles with
       scrubbing at the reset interval and wait over 64 lines of one bank
       index, each with a correctable codeword, in a row that no host read
       uses: no loss, exact order, the buffer image, every read's data and
       latency within 1,024 cycles, no scrub RD while a host batch read
       (``probe_batch``) holds another row of its bank, every scrubbed line
       written back corrected and counted once, and at least one batch
       with a host read in the bank of the next scrub line
   * - ecc_scrub_host_bank_dense
     - the same for 100,000 cycles with half of the host reads in the scrub
       range's bank index. That is not the load of the latency target, so
       the latency is printed and not checked
   * - ecc_scrub_capture_index
     - scrubbing at the reset interval and wait over 64 lines of one bank
       index that capture passes through. On capture alone at the zero-loss
       rate with PHY updates for 120,000 cycles: at least one line every
       3,584 cycles, every Read phase (``probe_mode``) carries a RD, no
       loss and the buffer image. On a saturated bus for 100,000 DRAM clocks:
       utilization of at least 85%, no scrub RD and SCRUB_POS unchanged
   * - ecc_log_order
     - the cycle in which the uncorrectable log takes a host read's
       codeword, from ECC_UE_INFO reads swept over 28 cycles, and
       IRQ_STATUS set in that cycle. ECC_LOG_CLEAR swept the same way with
       the log holding an older codeword: a clear up to the take cycle
       leaves the new codeword in the log and raises ``irq``, a later one
       leaves the log empty with no interrupt, and the sweep must hit the
       take cycle.
       Two-line reads with errors at the end of the first line and the
       start of the second: the logs take the first line in RD order and
       its lowest beat, and at least one read must put both lines into one
       decode cycle. COUNTER_CLEAR sets SCRUB_PASSES and RMW_COUNT to zero,
       leaves the logs, and both count again
   * - ecc_rmw_capture_scrub
     - under the zero-loss streams, at the scrub RD of a line with a
       correctable codeword, five partial chunks each with a read of its
       line in the same cycle, a full write behind them and eight host
       reads beside them: the fifth chunk and the write behind it are
       answered only after the first read-modify-write's WR, the
       write-back's WR falls between the fifth chunk's AW and its B and is
       the line's only WR, a read beside its chunk returns the old or the
       merged line, every later read and stored line as the model says,
       RMW_COUNT steps by five, ECC_CORRECTED by one, no loss and the
       buffer image
   * - ecc_power_bounds
     - host reads accepted 20, 120 and 500 cycles into power-down and 40
       and 400 cycles into self-refresh: first R beat within 56 and 239
       cycles, one PDX or SRX each, data and counts from the model, LAT_MAX
       equal to the slowest, and the entry counters
   * - ecc_ce_threshold_write
     - ECC_CORRECTED in IRQ_STATUS raised by a write of ``ce_threshold``
       down to the count, not by writes that leave the count at or above
       the threshold, a write of 0, a write above the count or a write
       after COUNTER_CLEAR, and raised again by counting up to it
   * - ecc_forwarded_read
     - with the scheduler held, a read of a line with a double, a poisoned
       and a correctable codeword behind a queued full write: the write's
       data with OKAY, no RD of the line, HOST_READS only, both logs empty
       and no ECC interrupt. The stored line afterwards is the write's
   * - fill_done_status
     - FILL_DONE kept through a FILL refused for an empty range and through
       COUNTER_CLEAR, with no interrupt, then cleared by the next accepted
       FILL while fill_busy is set, and set again at its end
   * - fill_read_share
     - a fill of 2,048 lines while 16 IDs keep 32 host reads outstanding:
       every read within 1,024 cycles with its data and OKAY, FILL_DONE
       within ``3.35 S + 570`` cycles, and the range zero
   * - scrub_enable_toggle
     - ``scrub_enable`` cleared and set again with a scrub line held by the
       scheduler, and 0, 2, 5 and 9 cycles after a line's RD: the
       outstanding line keeps SCRUB_POS, ends with one write-back of its
       own, the base is the next line read and only after that write-back,
       and every line of the range holds its data. At least two of the
       swept restarts must find the line outstanding
   * - scrub_init_rerun
     - RUN_INIT issued right after a scrub line ends, with SCRUB_INTERVAL
       100: SCRUB_POS unchanged and no scrub RD while INIT_BUSY is set, and
       the walk goes on with the next line. Init must last over two
       intervals for the case to count
   * - scrub_self_refresh
     - scrubbing on an idle block with ``idle_pd`` 0 and ``idle_sr`` 1500:
       SRE within 1,996 cycles of the enable with lines read before it, no
       SRX, no scrub RD and SCRUB_POS unchanged over 1,000 cycles in
       self-refresh, the waking read within 239 cycles, lines again before
       the next SRE, and the walk in order
   * - scrub_capture_wrap_count
     - scrub_capture_wrap over two passes with ECC_CORRECTED counted from
       the device log: a scrub RD finds a planted flip when the flip came
       before it and no WR of the line came in between. A flip within 64
       clocks of a command to its line widens the allowed range instead.
       Also the buffer image, no loss, every line clean and the walk order
   * - ecc_reset_idle
     - reset applied alone for 16 cycles to an idle block with interrupts
       pending, both logs and the counters set, FILL_DONE and an armed
       injection: ``irq`` low in every cycle of it, the APB read completing
       at the second edge after the release, AR and AW accepted within two
       cycles and answered SLVERR with zero data, and every register at its
       reset value
   * - ecc_irq_timing
     - the take cycle of each log from twelve ECC_LOG_CLEAR writes, then
       ECC_UNCORRECTABLE and ECC_CORRECTED (``ce_threshold`` 1, counter
       cleared) with seven clearing writes swept over that cycle, a write of
       ``ce_threshold`` down to the count raising ``irq`` in the next cycle,
       and FILL_DONE of a one-line fill swept over its last data phase
   * - ecc_prep_empty_batch
     - the random reads and full and partial writes of random_traffic from
       12 workers and partial line writes from 12 more, 60 operations each,
       with the scrub running over 4,096 lines that the host does not use:
       a Prep phase whose batch shows empty (every read queue entry, the
       reserved ones included) must leave Prep within 4 cycles, no
       assertion fires (the idle bound included), and every read and
       written line is correct. Fails unless some Prep phase formed an
       empty batch

reset_mid_scrub checks that a scrub line is outstanding when the reset is
applied, reset_mid_fill that the fill has not ended, and reset_mid_rmw that
the read-modify-write's WR has not issued.

On an idle block a scrub line takes a few tens of cycles, far less than the
APB writes of a LOAD_TIMING. scrub_load_timing therefore holds the scheduler
with a PHY update while it loads, so that the line found outstanding under
the hold is still outstanding at the command. For the first load the line's
correctable codeword is planted only then.

The review tests ran on a build of the worktree with the results below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Result
   * - ecc_power_bounds
     - passed. Reads took 40 cycles out of power-down and 218 out of
       self-refresh.
   * - ecc_scrub_capture_index
     - passed. 115 lines in 120,000 cycles, 1,043 cycles a line on average
       and 3,076 at most, 1 Prep and 115 Read phases with none lacking a
       RD, Read mode in 1.39% of the cycles, no loss. Saturated, 100.0%
       utilization, no scrub RD and SCRUB_POS unchanged.
   * - ecc_rmw_capture_scrub
     - passed. Scrub RD in cycle 2,997, its write-back's WR in 3,019, the
       first read-modify-write's WR in 3,097 and the fifth chunk's B in
       3,106. All five reads beside their chunks returned the old line.
   * - ecc_log_order
     - passed. The ECC_UE_INFO reads put the take 3 cycles after the first
       read data, and IRQ_STATUS is set at 3. 13 of the 28 clears came up
       to the take, one of them in its cycle, and left the new codeword in
       the log with ``irq``. The later clears left the log empty. The
       two-line reads (3 with both lines in one decode cycle) and the
       counter case passed.
   * - ecc_scrub_host_bank
     - passed with W5. The latency maximum was 949 cycles (805 in the
       scrub's bank index), 190 scrub RDs, 262 batches with a host read in
       the bank of the next scrub line, no scrub RD beside a host batch read
       on another row of its bank, no loss, and every read's data and
       scrubbed line correct. Before W5 three reads took 1,052, 1,042 and
       1,038 cycles. The two slowest, accepted at cycles 31,096 and 31,112
       during a PHY update, were in capture's bank index 3. An urgent REFsb
       of that index followed the update, W4 took them into a batch with
       64 writes queued, and R3 cut them at 31,470. The write queue then
       stayed at 59 to 60 entries for 400 cycles while the merger caught
       up, so no phase was admitted until U at 32,103. W5 now takes them at
       31,966 and their RDs issue by 32,015. Their terms are now 616 cycles
       of wait, 117 of refresh, 91 and 62 of Read (none in Write), 106 and
       122 of update and 19 of RD to data.
   * - ecc_scrub_host_bank_dense
     - passed, with a latency maximum of 941 cycles and 5 W5 phases.

The tests below were added after the ECC test list was compared with the
feature's required tests. They ran in Verilator on seed 1, on a build of the
ECC testbench from the commit that added them.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Result
   * - ecc_ce_threshold_write
     - failed. Writing ``ce_threshold`` from 5 down to the count of 2 set
       neither IRQ_STATUS.ECC_CORRECTED nor ``irq`` (see known issues).
       Every other step of the test passed.
   * - ecc_forwarded_read
     - passed. The read was answered while the scheduler was held.
   * - fill_done_status
     - passed.
   * - fill_read_share
     - passed on seeds 1 to 5 (``make test-ecc`` runs seed 1, and seeds 2
       to 5 ran on the same build through ``dv/run_tests.sh``). The fill
       took 6,541, 6,609, 6,673, 6,513 and 6,749 cycles
       against the bound of 7,430, and the slowest host read 775 cycles.
   * - scrub_enable_toggle
     - passed. The swept restarts came 1, 3, 6 and 10 cycles after the
       line's RD, and all four found the line outstanding.
   * - scrub_init_rerun
     - passed. Init ran for about 900 cycles, nine scrub intervals.
   * - scrub_self_refresh
     - passed. SRE came 1,533 cycles after the enable, with 30 lines read
       before it, and the waking read took 218 cycles.
   * - scrub_capture_wrap_count
     - passed. Of 75 flips planted, capture overwrote most before the
       scrub reached them. Six scrub reads found one, one more read was
       within 64 clocks of its flip, and ECC_CORRECTED read 6. Five lines
       were passed over with a capture write waiting.
   * - ecc_reset_idle
     - passed.
   * - reset_state, reset_midtraffic, reset_triggered, reset_stopping,
       reset_done, reset_in_pd, reset_in_sr
     - passed on the ECC build.

The ECC list also runs utilization (85% on capture alone),
hit_conflict_latency (40 and 118 clocks at the DFI), register_smoke,
writes_busy_host, full_capture, host_upload, random_traffic, apb_read_timing,
apb_hi_latch, irq_set_timing, apb_locked_writes and the reset
tests reset_state, reset_midtraffic, reset_triggered, reset_stopping,
reset_done, reset_in_pd and reset_in_sr unchanged. partial_write_order
is left out, because it waits for the B of a second partial write to a line
while the scheduler is held, and on the ECC build that write is held at
insert until the first one's WR. The scrub, fill, reset and power tests of
the ECC build are in their own files of ``dv/tests/ecc``.

In ``make check`` on a clean clone, before the tests of the last table were
added, every test of both lists passed except ecc_scrub_host_bank and
ecc_log_order, the two then listed as known failures. ecc_zero_loss had no loss and a latency maximum of 982
cycles, utilization and ecc_utilization measured 100.0%, and coverage was
counted over the 76 and 55 passing runs. The cover points of the ECC build
are listed under Cover points.

ecc_rmw_read_wait and ecc_zero_loss_stored also passed in the four-state
simulator on the ECC build's RTL, from unknown registers on seed 1.
ecc_zero_loss_stored is in the long list, and passed in Verilator on seed 1
when it was added.

ecc_rmw_read_wait takes the read queue's entries in use from
``rq_pending`` and ``rq_blocked`` of ``eph_dmc``, their lines from
``rq_burst``, and the write queue's read-modify-write inserts from
``u_write_queue.g_merge.take_rmw``. These are the names that the cover
binds use, not the architecture's observed signals, so a rename stops the
build. The netlist has none of them, and the test fails there. Entries
``rq_depth`` to ``rq_depth + rmw_max - 1`` hold the read-modify-write reads.
An insert is a cycle in which an entry becomes used or changes its line.

ECC long runs
~~~~~~~~~~~~~

``dv/tests/ecc_long_tests.txt`` holds ecc_zero_loss on seeds 2 to 10, with
the load, scrub settings, upset rate and update schedule of seed 1, and
ecc_zero_loss_stored on seed 1. ``make test-long-ecc`` runs it outside
``make check``, because a run takes 6 to 15 minutes on a shared machine.

Seeds 2 to 10 ran with ``dv/run_tests.sh`` on that list, two at a time, on
the ECC testbench built from the revision before the two new tests, whose
RTL and ecc_zero_loss are those of this one. Every seed passed with no
record lost, the merge order exact, the buffer image and every read's data
as the model gives them, ECC_CORRECTED equal to the upsets and
ECC_UNCORRECTABLE zero. The scrub reached lines 0xBD to 0xC2 with no pass
completed. The terms are those of the slowest read, as the test prints
them.

.. list-table:: ecc_zero_loss, seeds 2 to 10, 200,000 cycles
   :header-rows: 1
   :widths: 8 12 12 10 10 10 10 10 10 8

   * - Seed
     - Latency maximum
     - Wait to admission
     - Refresh
     - Prep
     - Read (in Write)
     - Update
     - Return order
     - RD to data
     - Upsets
   * - 2
     - 798
     - 0
     - 100
     - 2
     - 546 (523)
     - 130
     - 0
     - 20
     - 132
   * - 3
     - 862
     - 192
     - 118
     - 2
     - 458 (395)
     - 72
     - 0
     - 20
     - 109
   * - 4
     - 864
     - 0
     - 99
     - 2
     - 680 (650)
     - 63
     - 0
     - 20
     - 115
   * - 5
     - 811
     - 776
     - 0
     - 2
     - 14 (0)
     - 0
     - 0
     - 19
     - 126
   * - 6
     - 906
     - 163
     - 119
     - 50
     - 501 (466)
     - 53
     - 0
     - 20
     - 130
   * - 7
     - 734
     - 518
     - 0
     - 2
     - 50 (0)
     - 144
     - 0
     - 20
     - 126
   * - 8
     - 696
     - 512
     - 0
     - 2
     - 18 (0)
     - 144
     - 0
     - 20
     - 135
   * - 9
     - 768
     - 471
     - 99
     - 16
     - 18 (0)
     - 144
     - 0
     - 20
     - 137
   * - 10
     - 924
     - 10
     - 117
     - 20
     - 757 (727)
     - 0
     - 0
     - 20
     - 139

Seed 1 gave 982 cycles in ``make test-ecc``. Over the ten slowest reads of
seeds 2 to 10 the largest terms were 776 cycles of wait to admission, 218
of refresh, 65 of Prep, 757 of Read, 144 of update, 846 of return order and
20 of RD to data. Wait, refresh, Prep and Read exceed the rows of the
32-bit budget (705, 138, 64 and 101), as they do on the 32-bit build,
where the known issues name batch bits through write phases and two REFsb
for a young read. These reads were not analysed one by one. Every total
stayed within 1,024 cycles, and the largest, 924, is below the ECC build's
worst case of 956.

ecc_zero_loss also ran on seeds 1 to 10 in the four-state simulator, whose
random draws differ from Verilator's, so its loads are other samples of the
same load. Every seed passed, with latency maxima of 962, 914, 853, 710,
867, 803, 824, 733, 967 and 771 cycles.

ecc_zero_loss_stored passed on seed 1 in Verilator. It stored 30 flips in
lines 0x18 to 0x8C, and the scrub wrote every one of those lines back
clean. ECC_CORRECTED read 144, the 114 upsets and the 30 flips,
ECC_UNCORRECTABLE 0, no record was lost, the order was exact and the
latency maximum was 809 cycles. In the four-state simulator seeds 1 to 3
passed, with 31, 31 and 30 flips all written back and latency maxima of
825, 894 and 762 cycles.

Read-modify-write reads behind host reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The wait is measured from the cycle the write queue takes a partial chunk
to the cycle its read enters its reserved read queue entry. With no host
read at the insert port it is 3 cycles. Host reads take the port first, so
a read that meets a stream of host reads waits until the host reads stop,
and they stop once 32 are in flight, because the AXI port and the return
buffer hold 32. The bound is ``rq_depth`` (32) host read inserts ahead of
the read.

.. list-table:: ecc_rmw_read_wait, seed 1, four-state simulator and Verilator
   :header-rows: 1
   :widths: 22 16 20 22 20

   * - Partial writes a round
     - Rounds
     - Longest wait, cycles
     - Host read inserts in it
     - Longest AW to write insert
   * - 1
     - 16
     - 33
     - 32
     - 3
   * - 4 (``rmw_max``)
     - 16
     - 33
     - 32
     - 35

The longest wait came with the partial write started together with the
first AR, and it shrank by 3 cycles for every 3 cycles of offset. 37 of
the 80 reads waited behind at least one host read. With four partial
writes, the third and fourth chunks were taken by the write queue only after
the second read had entered the read queue, up to 35 cycles after their AW,
and their B waited with them. Their own reads then waited 3 or 4 cycles.

Partial chunks held under capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

ecc_rmw_capture_hold runs the zero-loss streams of zero_loss (bursts of 8,
2/3 record a cycle in all, skews up to 512 cycles) and, in eight rounds,
ecc_rmw_read_wait's 48 host reads with ``rmw_max`` + 1 partial writes started
0 to 35 cycles after them. RECORDS is read back to back throughout, and
every step of it is a burst handed to the write queue. Every chunk held 16
cycles or more between its AW and its insert must see capture hand on at
least one burst meanwhile, every B must come back OKAY, and after the stop
no record may be lost, the buffer image must match the model and every
merged line must be in DRAM.

Writes around a scrub lookup
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

scrub_write_in_lookup scrubs a one-line range every 800 cycles on an idle
block and plants a correctable codeword before each lookup. The lookup of a
line that is read is seen as its read entering the scrub's reserved read
queue entry. A host write to the line has its AW moved from 8 cycles before
the predicted lookup to 17 cycles after it (full lines) and to -4, 2, 6, 10,
14 and 40 cycles (partial chunks). A write still unissued at the lookup
makes the line skipped. A write inserted between the lookup and the scrub
RD must drop the write-back, so the line gets one WR. A later write may
follow the write-back. DRAM must hold the host's line in every case, merged
over the corrected line for a partial chunk. scrub_capture_in_lookup starts
the capture buffer at the scrub line and drives its first two records after
the lookup, while capture keeps the scrub read out of its own phase, and
checks that DRAM holds the records and that the line gets no WR but
capture's.

Unit testbenches
----------------

The merger, the scheduler, the timing engine, and the power unit with the
init player have testbenches of their own (``make test-unit``). The timing
engine's places every command kind at look-ahead 3 and 4 against spacings
computed from the timing set, also as the first command after a flush. One
set has tWTR_S above tWTR_L, so that the flush's rank read spacing alone
decides the first read. The same testbench runs on the two-rank geometry
(``make test-unit-timing-ranks``). There it repeats every placement on
rank 1 and on rank 0 with two ranks present, places an ACT in the first slot
after the other rank's ACT, and places each of the four rank-switch spacings
from each slot in both directions. It also checks that a PREab or REFab is
placed beside a column command of the other rank and refused beside one of
its own, that a PDE or SRE is refused beside any column command, and that
rank 1 is never ready with one rank present. The power unit's runs the power and refresh
units against a scheduler stand-in. At a dwell boundary with an empty
round, the index after capture's new one must be refreshed first while the
index capture left still holds queued writes, and the index it left next,
ahead of any other free index. The init player's checks bank
events, the flush and updates during a table, and that the player drives
the DFI command bus only once the scheduler stand-in has been seen quiet
after the launch, with the stand-in quiet 1, 3 and 9 cycles after its hold
rises, as a command placed in the launch cycle keeps it. The merger's
drives 3 and 8 streams with random bounds and records and checks the output
against a stable sort. The scheduler's drives the queue and refresh
interfaces from a small queue model and checks every command against the
device model's timing rules, the worked example, and that every request is
served within the age cap plus the longest conflict and refresh. A read
that R3 cuts while the headroom check keeps admission closed must leave no
batch bit in Write and issue within ``LateAge`` + 126 cycles by W5. Before
W5 it waited 1,081 cycles for U. A read held by a row-hit flood above the
admission level is served by W5 in the same time. In the chain join case
five reads wait in one bank, three on rows 10 to 12 and two on row 13, and
W5 forms with ``wm_high`` at 64 as a hold ends on a write queue of 56 or 57
entries. At 56 both row-13 reads must be marked at the formation, the older
must enter the batch within 4 cycles of the first RD and have its RD
within 125 cycles of the switch, and the younger must stay out of the
batch. At 57 neither may be marked or join. In ``make test-unit-scheduler``
the read entered the batch 3 cycles after the first RD and had its RD 95
cycles after the switch, and the phase at 57 returned to Write after 68
cycles. Seed 1 of zero_loss (``make test-one TEST=zero_loss``) counted no
join in its 200,000 cycles. The case of two W5 phases
``LateGap`` apart queues five late reads to other rows of one bank,
because the fourth now joins the first W5 batch. The fifth stays out at
chain position 4 and makes the second W5 phase. When an
urgent read and a REFsb of another index wait for the same REFab's tRFC, an
urgent REFsb must go before the read's ACT and one that is not urgent after
it.

The fill unit's testbench (``tb_eph_fill``, in ``make test-unit-scrub``)
lends it the insert port as ``eph_dmc`` does, alternating with AXI writes
and closed while a write queue stand-in is full. It checks that fill
writes are at least 3 cycles apart and that every due offer is shown and
held, that a 300-line fill takes exactly 3 cycles a line, also against AXI
writes that always wait and then get two inserts for each fill write, and
that it ends within ``3 S`` plus the stand-in's longest send time.
``fill_draining`` must be high from the last insert to ``fill_done``,
FILL_BUSY must stay high through the ``fill_done`` pulse, and a model of
ECC_STATUS.FILL_DONE must never read low with it. Seeds 1 to 3 run in CI.

The ECC encoder and decoder have a testbench of their own (``make test-unit-ecc``, part of ``make
test-unit``). It holds its own model of the code, built from the
architecture's description of H and of the syndrome classes, and checks
that the model keeps the rules of H and of the poison pattern. Four beats a
cycle pass through a direct and a registered build of each module. Every
single and double flip of six data words (zero, all ones, 0xA5A5A5A5,
bit 0 alone, bit 31 alone and one random word), clean and poisoned, comes
first, then 200,000 random codewords with zero to three flips and one in
four poisoned, and one cycle of all-zero and all-one beats. Encoded words and every decoder output (data, flags and
syndrome) are compared with the model. The proof's harness is instantiated
too, with a random word and two random flips each cycle, so its assertions
run in simulation. Seeds 1 to 3 run in CI, each in under a second. A copy
with the poison pattern changed to 0x2F failed the comparison, and one that
no longer corrected check-bit errors fired ``eph_ecc_single_corrected``.

The error logs of the ECC register unit have a testbench of their own
(``make test-unit-ecc-regs``, part of ``make test-unit``). It drives
``eph_ecc_regs`` with decode events and ECC_LOG_CLEAR writes, and after
every cycle reads both logs as APB reads do, with a setup cycle that loads
the unit's read selects and the value taken in the following cycle. Directed cases take codewords into empty
logs, hold them against later ones, clear one log alone, clear each log and
both in the cycle of a new codeword (one of them poisoned), and clear a log
in the cycle after its take. A threshold case then steps the correctable
count and writes ``ce_threshold``, and ``irq_corrected`` must be high in
exactly the cycles whose edge takes the count, or the threshold, from below
to at or above it (by a step, by a lower threshold, with an upper count bit
set), and low after a clear or with a threshold of 0. 20,000 random cycles follow, with a clear of
each log in one cycle of six and a codeword of each kind in one cycle of
four. A log must hold the codeword of every cycle in which its valid bit was
low or its clear was written, and ``irq_uncorrectable`` must be high in the
cycle of each take of the uncorrectable log, so that IRQ_STATUS is set at
the edge that loads the log, and low otherwise. Seeds 1 to
3 run in CI, each in under a second, and seed 1 counts 621 takes in a
clearing cycle. Two copies with a planted fault, built by hand on seed 1,
failed it: the uncorrectable take gated by the old valid bit alone, and the
correctable clear given priority over the take.

The register control unit has a testbench of its own (``make
test-unit-regs-control``, part of ``make test-unit``). It drives
``eph_regs_control`` with APB writes and the state inputs, checks every
command's refusal code, PSLVERR and the command pulses against the rows of
the interface's refusal tables, taken in order, and writes all 16 command
codes into an init table entry's word 0, of which exactly RD, WR and REFsb
must be refused. Directed cases are followed by 20,000 random ones on each
of seeds 1 to 3. Built against the register control of the release it
failed with 474 errors on seed 1: ARM during the first table gave code 7,
and word 0 took RD and WR.

The testbench's side of ECC exists ahead of the block's ECC build. The
device model and the PHY model take a parameter ``Ecc`` (default 0, the
32-bit build). With it set, the device stores a line as 16 beats of 40 bits,
beat ``i`` at bits [40i+39:40i] with its check bits in the top byte, its
back-door write stores fresh check bits, and the PHY model carries two beats
per phase and flags any write data mask. On both builds the device can flip
chosen bits of a stored beat once (``flip_bits``, undone by the next write)
and stick chosen bits of a beat on every read (``stick_bits`` until
``release_bits``). ``dv/model/eph_ecc_ref_pkg.sv`` implements the code again
from the architecture's text, with the stored constant 0x03, the syndrome
classes, the poison pattern 0x1F and the host read's response per 256-bit R
beat. Codewords 0 to 7 of a line form the first R beat. In an R beat with
SLVERR, correctable codewords come back corrected, because the decoder sits
ahead of line assembly.

Its testbench (``make test-unit-ecc-model``, part of ``make test-unit``)
checks the construction of H, all-zero and all-one beats, and every single
and double flip of 82 data words, clean and poisoned. It then writes 128
random lines through the PHY model, hits one beat in three with one flip,
two flips, poison or poison and one flip, as upsets or as stuck bits, and
reads each line back. Every beat read must carry the hit and decode to the
class the hit implies, the host read must give the matching responses and
counts, and a rewrite must clear an upset and keep a stuck bit. Seeds 1 to
3 run in CI, each in well under a second. Seven copies with a planted
fault, built by hand on seed 1, failed it: the stored constant removed, the
poison pattern made even, check-bit errors not corrected, SLVERR always on
the first R beat, stuck bits ignored on read, old bits kept through a write
in the device, and check bits dropped by the PHY model. The top-level
testbench on the ECC build is described under "ECC build" below. The
direct-drive self-test (model_selftest) still assumes 64-bit phases and runs
on the 32-bit build only.

Four-state and gate-level runs
------------------------------

Verilator starts every flop from a random value, so an unknown left behind by
a missing reset can pass unseen. The four-state simulator starts every
register unknown (X) and runs the same testbench with every assertion on. A
run passes only when the test passes and no assertion fails.

.. list-table::
   :header-rows: 1
   :widths: 26 16 38 20

   * - Check
     - Make target
     - Tests
     - Result
   * - RTL from unknown state
     - ``make test-4state``
     - register_smoke, worked_example, full_capture, random_traffic,
       pd_entry_exit, init_open_bank, eight_way_tie, all_ones_ts, rearm,
       sr_entry_exit, reset_midtraffic, reset_in_sr (seed 1)
     - all pass, 96 s
   * - synthesized netlist through reset from unknown state
     - ``make gate``
     - ``dv/gate/eph_gate_reset_tb.sv``
     - pass
   * - synthesized netlist, top-level tests
     - ``make gate``
     - register_smoke, worked_example, full_capture (seed 1)
     - all pass, 154 s with the reset check

The reset tests changed after the runs in the table. On this revision the
six reset tests (reset_midtraffic, reset_triggered, reset_stopping,
reset_done, reset_in_sr and reset_in_pd) were run through
``make test-4state`` with ``FOUR_STATE_TESTS`` naming them, and all pass
(28 s). The other tests of the list were not run again.

Both gate-level checks take the netlist that ``make synth`` writes for
``eph_dmc``. The reset testbench holds ``rst_n`` low for 8 cycles with idle
inputs, releases it and runs 64 idle cycles. It fails if any control output is
unknown in any cycle, or if a ready, valid, data enable or DFI command
output is not quiet in reset. The control outputs are the AXI ready and
valid signals, ``apb_pready``, ``apb_pslverr``, the DFI command fields and
data enables, the update and init handshakes, and ``irq``. The top-level
tests reach the netlist through ``dv/gate/eph_dmc_gate_shell.sv``, an
``eph_dmc`` with the top's parameters around it, so the testbench is used
unchanged.

Every reset test (reset_midtraffic, reset_triggered, reset_stopping,
reset_done, reset_in_sr and reset_in_pd) starts an APB read in the cycle of
the reset release, so its access phase is held through the synchronizer's
last reset cycle. An AXI read and write wait through the reset, and stream 0
sends a record on every cycle. The access phase must complete, and the AR and
the AW must be accepted, in the first cycle after the synchronized release.
Two assertions of the register block state the rule of the interface
document there. ``eph_regs_quiet_in_reset`` requires ``pready``
and ``pslverr`` low at every edge that samples the block in reset, and
``eph_regs_ready_in_access`` requires ``pready`` in every access phase from
the first cycle after the synchronized release. A planted fault that held
``pready`` low for one cycle after the release fired the second in
reset_midtraffic, and one that raised ``pready`` in reset fired the first.

Formal proofs
-------------

SymbiYosys proves the merger and the timing engine at small sizes, the
scheduler's mode machine alone, and the ECC decoder for all data. ``make formal`` runs every job file under
``formal/`` through ``formal/run.py``, one process per task and ``JOBS``
tasks at a time, longest first, and fails unless every task ends in PASS. A
missing tool, a task that leaves no status and a proof that ends undecided
all fail the run. Tasks named ``deep_*`` run only in ``make formal-deep``,
which is outside CI. Each run prints the depth, engine, wall time and
processor time of every task.

The merger harness (``formal/merger``) builds ``eph_merger`` with 3 streams,
4-bit timestamps and 3-bit sequence numbers, so the tree has three nodes and
holds at most 6 records. Each input record names its stream and carries that
stream's next sequence number. Inputs are free apart from the rules of the
lane interface: a record offered and not taken stays, and the presented bound
never falls. The flush task also raises ``flush`` at any cycle. An
unbounded proof by abc pdr had settled two of the merger's properties after
six minutes, so the merger proof is bounded. Its depth is the largest that
fits CI, and the deep tasks go one cycle further.

The timing harness (``formal/timing``) offers any column command and any row
command in every cycle, under a small timing set (tRCD 5, tRP 3, tRAS 7,
tRC 10, tRFC 20, tRFCsb 12, tXS 24 clocks), and checks each placed command
and each readiness report against its own record of every bank's last
commands. The CI tasks build the engine with two bank groups of two banks
(``EPH_FORMAL_BANKS``), which keeps the per-bank, per-group and per-index
rules in play. The deep tasks build it with all 32 banks. Every timer and
every recorded distance is overwritten or saturates within a few cycles, so
k-induction at depth 8 proves the properties for all time.

The mode harness (``formal/sched_mode``) builds ``eph_sched_mode`` with 4
write and 4 read entries. The ready-stage summaries, the urgent owner,
capture pressure, the update request and the column commands on the DFI are
free inputs, constrained only to agree with each other (a hit is pending,
the counts match, the owner's hit is a hit of its queue) and with a legal
policy held constant. Nothing is assumed about when a phase issues or when
the batch's rows open, so a phase that never issues is covered. The harness
measures the mode machine's bounds in the architecture with counters of its
own, and abc pdr proves them for all time.

The ECC harness (``formal/ecc``) encodes a free 32-bit word twice, clean
and poisoned, and decodes five codewords made from it: the clean one, the
clean one with one flip, with two distinct flips, the poisoned one, and the
poisoned one with one flip. It also decodes an all-zero and an all-one
beat. The flip positions are free over all 40 bits.
The direct task builds both modules without their register, and the
registered task with it, delaying the expected data to match. Nothing in
either depends on earlier cycles beyond the two stages, so k-induction at
depths 2 and 4 proves the properties for all time. Copies with the poison
pattern set to a column (0x07) or to an even pattern (0x03), one with
two data columns alike, and one without the check-bit inversion, each
failed in the base case.

.. list-table:: Formal tasks, with times measured on a shared machine running
   other jobs (wall time) and the processor time of the task
   :header-rows: 1
   :widths: 16 30 18 12 12 12

   * - Task
     - Properties
     - Size
     - Depth
     - Engine
     - Time (wall, processor)
   * - merger_bmc
     - order, ties in stream order, nothing lost, duplicated or invented,
       at most 6 records held, a drained tree empties within 6 cycles
     - 3 streams, 4-bit timestamps
     - 13
     - smtbmc bitwuzla
     - 171 s, 154 s
   * - merger_flush
     - the same, with flush at any cycle
     - 3 streams, 4-bit timestamps
     - 12
     - smtbmc bitwuzla
     - 122 s, 104 s
   * - timing_look3, timing_look4
     - per-bank legality of every placed command, readiness reports for
       the end of the look-ahead, power spacings, the flush
     - 2 bank groups of 2 banks, look-ahead 3 and 4
     - unbounded (k-induction, 8)
     - smtbmc bitwuzla
     - 26 s, 23 s and 33 s, 22 s
   * - timing_ranks_look3, timing_ranks_look4
     - as timing_look3 and timing_look4 for each rank, and the four
       rank-switch spacings after the other rank's last RD and WR
     - 2 ranks of 2 bank groups of 2 banks, look-ahead 3 and 4
     - unbounded (k-induction, 8)
     - smtbmc bitwuzla
     - 73 s, 32 s and 70 s, 30 s
   * - sched_mode
     - switch rule, read-phase, Prep, capture and urgent bounds, a read
       phase only with capture safe, no drain reported in Prep
     - 4 reads, 4 writes
     - unbounded
     - abc pdr
     - 135 s, 95 s
   * - ecc_direct, ecc_registered
     - clean data kept, every single flip corrected, every double flip
       flagged uncorrectable, a poisoned codeword flagged poisoned and
       uncorrectable with and without one further flip, never corrected,
       all-zero and all-one beats flagged
     - 32 data bits, all values
     - unbounded (k-induction, 2 and 4)
     - smtbmc bitwuzla
     - 15 s, 9 s and 20 s, 14 s
   * - merger_deep_bmc, merger_deep_flush (``make formal-deep``)
     - as merger_bmc and merger_flush
     - 3 streams, 4-bit timestamps
     - 14 and 13
     - smtbmc bitwuzla
     - 375 s, 243 s and 323 s, 196 s
   * - timing_deep_look3, timing_deep_look4 (``make formal-deep``)
     - as timing_look3 and timing_look4
     - 32 banks, look-ahead 3 and 4
     - unbounded (k-induction, 8)
     - smtbmc bitwuzla
     - 384 s, 257 s and 405 s, 279 s

``make formal`` took 171 s with three tasks at a time and 305 s of
processor time in all. The longest task, merger_bmc, bounds the wall time
when three cores are free. On the same machine loaded to about 20 on 8
cores, the run took 562 s.
The ECC tasks were added later and timed alone (``formal/run.py --only
ecc``, two at a time), so the whole run's times above do not include them,
and the two-rank timing tasks were timed with the job's other tasks alone
(``formal/run.py --only timing``, three at a time, 73 s).
``make formal-deep`` took 728 s with three tasks at a time and 975 s of
processor time.

Each property is one expression, as the prover needs, and each merger and
timing property also has a concurrent counterpart that runs in simulation.
The merger's counterparts are the same ``eph_merger_props`` module, bound to
the top-level merger by ``dv/tb/eph_merger_check.sv``. Top-level records
carry no stream or sequence number, so that module holds every accepted
record with its number and looks up the leaving record among them. The
timing engine's counterparts are its own assertions, which keep the clock of
each bank's last commands. Both run in every top-level test, in Verilator
and in the four-state simulator (``make test-4state``).

.. list-table:: Proved properties and their concurrent counterparts
   :header-rows: 1
   :widths: 40 22 38

   * - Property
     - Proof
     - Concurrent assertion
   * - records leave in nondecreasing timestamp order
     - merger, 13 (12 with flush)
     - ``eph_props_ts_order``, ``eph_merger_out_order``
   * - equal timestamps leave in stream order
     - merger, 13 (12)
     - ``eph_props_tie_order``
   * - a leaving record was accepted and not yet sent
     - merger, 13 (12)
     - ``eph_props_stream_known``, ``eph_props_no_duplicate``
   * - each stream's records leave in turn, none skipped
     - merger, 13 (12)
     - ``eph_props_seq_next``
   * - the tree holds no more records than its buffers
     - merger, 13 (12)
     - ``eph_props_capacity``
   * - a drained tree empties within its capacity in cycles
     - merger, 13 (12)
     - ``eph_props_progress``
   * - ready only with valid
     - merger, 13 (12)
     - ``eph_merger_in_ready_valid``
   * - tRCD, tRP, tRC, tRAS, tRTP and write recovery per bank
     - timing, unbounded
     - ``eph_timing_trcd``, ``eph_timing_trp``, ``eph_timing_trc``,
       ``eph_timing_tras``, ``eph_timing_trtp``, ``eph_timing_write_to_pre``
   * - tRAS, tRTP and write recovery on every bank under PREab
     - timing, unbounded
     - ``eph_timing_preab``
   * - tRFC and tRFCsb before ACT
     - timing, unbounded
     - ``eph_timing_trfc``, ``eph_timing_trfcsb``
   * - readiness never reported before the timers allow the command by the
       end of the look-ahead (tRCD, tRP, tRC, tRAS, tRTP, write recovery)
     - timing, unbounded
     - ``eph_timing_look_trcd``, ``eph_timing_look_trp``,
       ``eph_timing_look_trc``, ``eph_timing_look_tras``,
       ``eph_timing_look_trtp``, ``eph_timing_look_write_to_pre``
   * - PDE and SRE after tRP, tRFC, tRFCsb and write recovery, placed and
       reported
     - timing, unbounded
     - ``eph_timing_power_entry``, ``eph_timing_look_power_entry``
   * - tPD and tCSR before PDX and SRX, placed and reported
     - timing, unbounded
     - ``eph_timing_power_down_exit``, ``eph_timing_self_refresh_exit``,
       ``eph_timing_look_power_down_exit``,
       ``eph_timing_look_self_refresh_exit``
   * - tCPDED, tXP and tXS before any command, placed and reported
     - timing, unbounded
     - ``eph_timing_col_power_settled``, ``eph_timing_row_power_settled``,
       ``eph_timing_look_power_settled``
   * - a clean codeword decodes to its data with no flag
     - ecc, unbounded
     - ``eph_ecc_clean``
   * - a single flip in any of the 40 bits is corrected
     - ecc, unbounded
     - ``eph_ecc_single_corrected``
   * - a double flip is flagged uncorrectable and not corrected
     - ecc, unbounded
     - ``eph_ecc_double_flagged``
   * - a poisoned codeword is flagged poisoned and uncorrectable, and with
       one further flip still uncorrectable, never corrected
     - ecc, unbounded
     - ``eph_ecc_poison_flagged``, ``eph_ecc_poison_single_flagged``
   * - an all-zero or all-one beat is flagged uncorrectable
     - ecc, unbounded
     - ``eph_ecc_stuck_flagged``

``dv/tb/eph_owner_watch.sv`` is bound into ``eph_scheduler`` in every
top-level test on both builds. When select 3 holds a PRE or ACT of the urgent
owner's queue in the owner's bank, the engine takes the offer outside a
re-timing, and a legal slot is left that the previous cycle's second clock
does not block, the command must be placed, or the watch raises an error
naming the cycle, bank and command. It reads no signal that the select 3
mark added, so it also runs against the RTL before that mark. The scheduler
unit testbench makes the same check in every case, and the timing engine's
``eph_timing_row_first_earliest`` checks that a marked row command takes its
earliest legal slot.

The ECC properties are one module, ``eph_ecc_props``, used by the proof and
by the ECC unit testbench, where they run on random codewords. They are not
bound into the top-level testbench.
The proofs use the same names, except for the handshake rule
(``eph_formal_ready_valid``) and the timing harness's split of
``eph_timing_preab`` and the two power entry checks by cause
(``eph_timing_tras_preab``, ``eph_timing_entry_after_write`` and the like).

To see that the counterparts fire, single faults were planted in copies of
the RTL and one top-level test was run on each in the four-state simulator.
A tie broken to the right (eight_way_tie) fired ``eph_props_tie_order``. A
merge node that wrote its spare entry in the wrong case (full_capture) fired
``eph_props_seq_next``, ``eph_props_no_duplicate``,
``eph_props_stream_known`` and ``eph_props_capacity``, and one that lost
records taken from the right fired ``eph_props_capacity``. A tRCD one clock
short (worked_example) fired ``eph_timing_trcd``, a look-ahead one cycle too
long fired six of the ``eph_timing_look_*`` assertions, and tPD left out of
the power-down exit timer (pd_entry_exit) fired
``eph_timing_look_power_down_exit``. Two properties rest on the proofs
alone. ``eph_props_progress`` is triggered at the top level only in
all_streams_end and stream_end_in_loss, the tests that end every stream, and
no planted fault was run against it there. PDX left out of the hold timer,
which enforces tXP, passed pd_entry_exit.

Mutants
-------

Thirty one-line RTL faults are drawn once with ``shuf`` over the units' lines,
half in control logic. A script picks each fault from a fixed list of
operators and writes the table (old text, new text, test that must catch
it), which is committed before any run. Each mutant is applied to a copy and
run against its test. A survivor gets a new test or is proved equivalent,
and at most two are waived with a reason. A unit's share joins CI when its
own tests first pass.

Cover points
------------

Most cover points are covergroups in ``dv/tb/eph_cover.sv``, one instance in
the testbench that watches the block's ports on the falling clock edge, when
every port is stable. Beyond the ports it reads only testbench state: the
settings the test loaded, the DDR5 model's refresh debt, the init table, and
the reference model's ingress lanes. FIFO occupancy, the holding register,
the tag window and the mode switches are sampled from the RTL's own signals
by small cover modules that ``dv/tb/eph_cover_bind.sv`` binds into
``eph_ingress_lane``, ``eph_commit_tracker`` and ``eph_sched_mode``, on the
rising edge and outside reset. Their covergroups keep the group names of the
test plan, so ``cg_marker``, ``cg_capture`` and ``cg_mode`` have points in
both places. The instances of one bound module count together.

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Covergroup
     - Cover points
     - Sampled on
   * - ``cg_command``
     - command and slot, column command and bank group
     - every ACT, RD, WR and PRE on the DFI
   * - ``cg_pair``
     - column and row command in one cycle
     - a cycle that carries RD or WR and ACT or PRE
   * - ``cg_refresh``
     - debt, round, PRE after a column command
     - every REFab and REFsb, with the DDR5 model's debt before it (pulled
       in at 0 or less, at the limit at ``refresh_limit``), its place in the
       round, and whether a PRE to one of its banks came within 8 cycles of a
       column command to that bank
   * - ``cg_burst``
     - direction and burst kind, WRAP length, half chunk
     - every AW and AR handshake of a burst without an error, with a half
       chunk at its start or its end, or at the wrap point of a WRAP burst
       of 4 or more beats that starts in the upper half of a line
   * - ``cg_lookup``, ``cg_forward``
     - lookup outcome, pin count, lookup meeting issue, unblocked on issue
     - each line of a read burst against the host writes whose chunk has
       been accepted and whose WR has not appeared on the DFI: forwarded if
       the youngest has a full mask, blocked if it is partial. The pin count
       is the number of reads forwarded from one write. A lookup meets the
       issue when the write's WR follows the read's AR within 4 cycles, and a
       blocked read is unblocked when its RD follows its write's WR.
   * - ``cg_axi_error``
     - error kind and direction
     - every B and last R beat with an error response, with the kind found
       from the burst's attributes and the last INIT_DONE read, in the order
       of the error table
   * - ``cg_apb``
     - PSLVERR case, refusal code, ``_HI`` after a changed ``_LO``
     - every PSLVERR, every CMD_ERROR value read back, and a ``_HI`` read
       within 16 cycles of its ``_LO`` whose value differs from the last
       such read
   * - ``cg_merge``
     - tie level, heartbeat bound level, ended stream level
     - every record, against the other streams: an equal last timestamp, a
       stream silent for 256 cycles whose heartbeat still rises, and a
       stream ended by an all-ones heartbeat. The level is the merge tree
       level at which the two streams meet.
   * - ``cg_waiting``
     - records in one stream FIFO
     - every change of a lane's FIFO count to a value above 0 (bound into
       ``eph_ingress_lane``)
   * - ``cg_flags``
     - flag bit and value
     - the first record with each flag bit set and clear
   * - ``cg_marker``
     - marker flag, holding register
     - every loss marker in the DFI write data, and every load of a lane's
       holding register (``load_hold``, bound into ``eph_ingress_lane``)
   * - ``cg_capture``
     - trigger place, records ahead of commit, commit step
     - the RECORDS read after Done (the trigger index is ``H - 1 -
       post_count``, at ``2*size - 1`` or ``2*size``, with a refresh within
       tRFC of the flagged record), and every COMMIT read during a capture
       for the commit step. The bursts ahead of commit are the commit
       tracker's ``in_flight`` at every change (bound into
       ``eph_commit_tracker``).
   * - ``cg_flush``
     - records waiting, arriving, loss episode open
     - every accepted ARM
   * - ``cg_reset``
     - capture state, power state
     - every reset, with the capture state last read or commanded and the
       power state from the DFI
   * - ``cg_power``
     - work in each power phase, exit cause, PHY update in each power state,
       self-refresh over several tREFI
     - AXI requests, ARM and RUN_INIT, every PDX and SRX with the work that
       came before it and the time since SRE, and every rising
       ``dfi_phyupd_req``. The power phase follows PREab, PDE, SRE, PDX and
       SRX on the DFI.
   * - ``cg_init``
     - table ends with a bank open, ends with REFab, PHY update in a table
     - every accepted RUN_INIT and every PHY update while its table plays
   * - ``cg_mode``
     - switch to Read, switch to Write, reads per read phase, PHY update in
       a phase, urgent read and write on one bank
     - every switch of the column mode, by the exit taken (bound into
       ``eph_sched_mode``). To Read: ``urgent_read`` is U, ``due_read`` P2,
       ``write_gap`` W4 and ``other`` W3 or W5. To Write: ``reads_drained`` is R2
       with no read pending, ``read_gap`` R2 with reads still pending
       outside the batch, and ``other`` R3 or U. The reads of a phase are the
       RDs issued between two WRs, and a PHY update is counted in the mode
       in which ``update_prepare`` rises. The urgent pair is inferred at the
       ports.

On the ECC build the testbench adds the groups below. Those sampled inside
the block come from cover modules that ``dv/tb/eph_cover_bind.sv`` binds into
``eph_read_ecc_event``, ``eph_write_queue``, ``eph_data_path``,
``eph_ecc_regs`` and ``eph_dmc`` only when ``EPH_ECC_BUILD`` is defined, so
the 32-bit build neither elaborates nor counts them. The port groups exist on
both builds and sample only on the ECC build. ``cg_rmw``, ``cg_fill`` and
``cg_inject`` have points in both places.

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Covergroup
     - Cover points
     - Sampled on
   * - ``cg_ecc_decode``
     - source, outcome, their cross
     - every codeword that the decoder counts (checked and not covered by a
       read-modify-write's chunk), once per source and outcome in a cycle.
       The source is host, read-modify-write or scrub, the outcome clean,
       corrected, uncorrectable or poisoned (bound into
       ``eph_read_ecc_event``).
   * - ``cg_slverr``
     - SLVERR alone, SLVERR with OKAY
     - the last R beat of a read burst without an error of the error table
       that had an R beat with SLVERR, by whether another beat of the burst
       was OKAY
   * - ``cg_rmw``
     - behind an older write, younger write held, cap reached, read outcome,
       write outcome
     - a partial chunk inserted while an older write to its line is queued,
       the first cycle of an AXI chunk held because its line has a
       read-modify-write waiting for its read, or held as a partial chunk
       with every read-modify-write slot busy (bound into
       ``eph_write_queue``). Every line filled into a read-modify-write
       slot, as clean, corrected or holding an uncorrectable codeword, and
       every merge fetched for the DFI that poisons a codeword, that finds
       an uncorrectable codeword under a chunk that writes it whole, or, for
       the scrub's slot, that poisons one (bound into ``eph_data_path``).
   * - ``cg_scrub``
     - line end, dropped by, capture wrap during a line, pass during
       capture, host read waiting on the line
     - every write-back inserted, every skipped line, and every correctable
       line ended without a write-back, with the source (capture, host or
       fill) of the first insert to the line after its lookup. A capture
       insert to the buffer base after the buffer's last line while a scrub
       line is outstanding, a SCRUB_PASSES step in a capture state other
       than Idle and Done, and a host read entry of the scrub line in the
       read queue while the line is outstanding (bound into ``eph_dmc``).
   * - ``cg_fill``
     - refused, started, done
     - every FILL answered with PSLVERR, at the register port, and every
       accepted FILL and ``fill_done`` (bound into ``eph_dmc``)
   * - ``cg_inject``
     - armed, fired
     - every ECC_INJECT write with ``arm`` set that is not refused, at the
       register port, and every injection sent, by the number of bits it
       inverts (bound into ``eph_ecc_regs``)
   * - ``cg_ecc_irq``
     - interrupt 6, 7 or 8 raised
     - the set pulse of IRQ_STATUS.ECC_UNCORRECTABLE, ECC_CORRECTED and
       FILL_DONE (bound into ``eph_ecc_regs``)
   * - ``cg_ecc_reset``
     - scrub busy, fill busy, read-modify-write busy
     - every reset, with ``scrub_busy``, ``fill_busy`` and any
       read-modify-write whose WR has not issued in the cycle before it
       (bound into ``eph_dmc``)

Bins that no passing test reaches are listed with their reasons in
``dv/coverage_waivers.txt``.

Coverage
--------

The top-level testbench is built once, with line, branch and user coverage
(``--coverage-line --coverage-user``), and ``make test`` runs every test of
the list on that build. ``dv/run_tests.sh`` passes each run a coverage file
of its own and lists the runs that pass. ``make coverage`` merges the data of
those runs with ``verilator_coverage``, so a known failure counts for
nothing, and ``dv/coverage_summary.py`` prints the RTL line and branch
figures per file and every cover point bin with its hits. It fails when lines
or branches are under 90%, when a bin is unhit and not waived, when a waived
bin is hit, and when any file is missing or any line of the data is not
understood.

RTL lines are excluded from the count only in ``dv/coverage.vlt``, each with
its reason. None is excluded on this revision.

On this revision ``make check`` (through ``.ci/run`` on a clean clone) merged
the 86 passing runs of the top-level list and the 85 passing runs of the ECC
list and measured 98.7% of 4,137 RTL lines and 97.8% of 1,968 branches, with
all 296 cover point bins of both builds hit, so none is waived.

.. list-table:: RTL changed in this revision, merged over both lists
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``eph_refresh.sv``
     - 98.0%
     - 96.8%
   * - ``eph_sched_mode.sv``
     - 95.0%
     - 93.5%
   * - ``eph_sched_admit.sv``
     - 100%
     - 87.5%
   * - ``eph_sched_batch.sv``
     - 100%
     - 100%
   * - ``eph_sched_refresh_power.sv``
     - 98.5%
     - 100%
   * - ``eph_timing_engine.sv``
     - 100%
     - 96.6%
   * - ``eph_regs.sv``
     - 100%
     - 100%
   * - ``eph_regs_file.sv``
     - 100%
     - 100%
   * - ``eph_regs_control.sv``
     - 98.9%
     - 93.5%
   * - ``common/eph_read_mux.sv``
     - 100%
     - 100%
   * - ``eph_trace_buffer.sv``
     - 100%
     - 100%
   * - ``eph_fill.sv``
     - 100%
     - 100%
   * - ``eph_scrub.sv``
     - 96.9%
     - 98.0%
   * - ``eph_read_enable.sv``
     - 100%
     - 100%
   * - ``eph_write_entries.sv``
     - 100%
     - 100%
   * - ``eph_axi_decode.sv``
     - 100%
     - 100%

The misses in the new files are the write-back dropped while it waits for its
insert (``eph_scrub``), the state machine's ``default`` arm, which no state
value reaches, and the log fields taken from the second line of a cycle for an
uncorrectable codeword (``eph_read_ecc_event``). ECC lines that both builds
instrument are missed at FILL refused for a zero SCRUB_SIZE (``eph_regs``),
reached only by the failing fill_refusals. Verilator counts the ``if`` arm of
a ``return`` inside a function as unhit even when it is taken, so the
LOAD_TIMING checks of ``eph_settings`` read as misses on both builds.
In ``make check`` the top-level tests run once, on the coverage build, and
``make coverage`` merges their data, which takes seconds.

Merge-order cross-check
-----------------------

Long runs (skew_512, silent_stream, zero_loss) dump every record presented
to the stream ports with its stream index and cycle. After the run the
buffer image is read back over AXI. A NumPy script takes the dumped records
of the capture window, sorts them with a stable sort by timestamp after
ordering them by stream index, and compares the result with the image record
for record. This check is independent of the reference model's merge code,
so a shared misreading of the merge rule shows up as a mismatch. Any loss
marker in the image fails the comparison unless the test expects loss.

Protocol models
---------------

Two Murphi models are run by ``make model`` (``model/run.sh``) with Rumur,
outside CI. The ordering model's scope and results are in the protocol model
document. Each counterexample of the earlier revisions became a directed
test in the table above.

The pipeline model (``model/pipeline.m``) checks the revised read service:
admission by capture room with the stop's floor, eligible and cut reads,
the REFsb rules against the batch, and the update's drain, read phase and
quiesce, with the Write, Prep and Read machine, bank ownership and the
urgent refresh. Its scope, sizes, checks and the decisions its writer had to
make are in the protocol model document. It runs twice, once with the
urgent owner and no PHY update and once with PHY updates and no urgent
owner, because a run with both did not finish in five minutes.

``make model`` gave the results below with 2 threads on a loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 25 25 20 30

   * - Run
     - States
     - Time
     - Result
   * - ordering
     - 967,312
     - 16 s
     - no error
   * - pipeline
     - 646,448
     - 16 s
     - no error
   * - pipeline_update
     - 11,783,580
     - 197 s
     - no error

The pipeline model passes with its own reading of the stop's floor, which
counts a bank as capture's when a pending write addresses it. With the
architecture's reading (a pending write hitting the open row) the batch
bound fails (case PM6, in the known issues).
