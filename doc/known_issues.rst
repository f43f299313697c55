Known issues
============

Every item below stands until it is fixed and its test passes. A failing test
stays in the suite and is listed in ``dv/tests/known_failing.txt``, so that
``make test`` reports it without failing.

Release 1.0 is commit ``ac9eda2`` on the main branch, and no tag marks it.
The list at that commit is the release's. Items settled since then have left
the list below.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - loss marker count of review R6
     - With the 8-slot resume rule, a 200-record burst against a half-rate
       drain gives three markers, not the one the review expected. The test
       uses a 155-record burst for the single-marker case and checks each
       marker of a longer burst.
   * - late_read_index_refresh
     - Two of its settings lie outside the zero-loss load. ``read_headroom``
       is 64 instead of its reset value, so no ordinary phase is admitted
       and ``own_safe`` never holds, and the REFsb of capture's index is
       raised mostly from Forced (of the five W5 phases that came while it
       was owed, three were followed by a forced one and two by one from
       Window). From each resume until W5 the
       host reads all go to capture's bank index instead of random
       addresses, which slows the write drain. On seed 1 the case was met
       in one of six trials (9 urgent REFsb of capture's index at the
       limit, 12 W5 phases), 32 records were lost, and five reads accepted
       from cycle 27,844 had their first beat after 1,044 cycles. The
       slowest waited 729 cycles for admission, 108 behind a refresh of its
       index and 143 for an update, and the other four waited behind it in
       AR order. After the REFsb of trial 3 the backlog reached 182 bursts
       and the fullest stream FIFO 64 records. The loss budget and the host
       read bound cover only the zero-loss load, and neither claims a bound
       for these settings, in which the forced REFsb of capture's index is
       the uncovered case of the loss budget.
   * - late_read_chain_limit
     - Its ``read_headroom`` is 64 instead of the reset value, as in
       late_read_index_refresh, and its chain is four reads to four rows
       of one bank of an index other than capture's, sent at a set time
       after the update. The other host reads are random, as in the
       zero-loss load. On seed 1 the fourth chain read was left out of a
       W5 batch in none of six trials. No W5 phase started after its AR and
       ended before its RD, so the case did not occur, and the fourth
       read's latency was 643 to 932 cycles. Two other reads missed 1,024 cycles.
       The read accepted at cycle 28,252 took 1,044 cycles (wait 775,
       refresh 95, Read 105, update 50, RD to data 19), and the read at
       28,268 took 1,030 cycles, 414 of them behind older reads in AR
       order. No record was lost. With ``read_headroom`` at 64 the
       REFsb of capture's index comes from Forced, which the host read
       bound leaves out, so the specification claims no bound for it.

   * - ecc_prep_empty_batch
     - The test needs a Prep phase whose batch is empty when its bits show.
       With host reads, full and partial writes and the scrub, no such
       phase formed in 21,503 cycles on seeds 1 and 2, so it fails on its
       case count. In Write no RD takes a batch read, so the batch can only
       empty when a refresh request that keeps reads out of batches, for
       the one bank index that holds every batch read, is raised in the P1
       cycle or the next. The test's reads cover every index. The
       scheduler unit testbench makes the case and checks the return to
       Write.

   * - whole-design equivalence with the pulse rule
     - ``make equiv`` runs ``eph_dmc`` with the pulse rule on and plain
       controls for the clears of the reset synchronizer. It gave no answer
       on either build. The 32-bit proof ended undecided after 3,582 s (the
       synchronizer's stages have no partner register in the reference) and
       again after about 47 minutes with 2,182 registers unpaired. A second
       setting, with paired registers, proved a small synchronizer design
       but ended undecided on ``eph_dmc`` after about 7 minutes, because
       synthesis copies and merges registers. The ECC build's runs were
       stopped after 22 and 35 minutes without an answer. Every unit's
       synthesized netlist was proved equal on both builds, and ``eph_dmc``
       was last proved equal with the rule off, on the revision before.
       Naming the reset for the proof gave no answer either (a third
       setting, run on the RTL before the re-time pulse and the init lock
       were finished). On a design of one synchronizer and a counter the
       rule still found no partner for the synchronizer's last stage, and
       the 32-bit ``eph_dmc`` proof ended undecided at its 45-minute budget
       with 2,127 registers unpaired. Holding the reset input inactive
       leaves clears that are not plain, and that job is refused. Paired
       registers need a reference with no x, and the top's reference has
       one where a FIFO of three entries (the AXI read FIFO) can address a
       fourth entry that does not exist. The ECC build was not run with
       these settings. On the final RTL the 32-bit job ended after 676 s
       with no relation between the registers found, and the ECC build's
       job was not run.

Weaknesses found
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - cut_phase_capture_refresh on other seeds
     - The test runs at the reset register values and steps the update's
       lead through 300, 400, 500 and 600 cycles across its trials. In a
       build of the whole list it made its case (an R3 cut while the REFsb
       of capture's index is owed at ``refresh_limit`` - 1 with the round
       lacking only that index) once or twice on each of seeds 1 to 4, all
       at leads of 300 and 400 cycles, so the case remains narrow.
   * - Window requests with ``batch_count`` reads waiting
     - In refsb_at_phase_start a REFsb of capture's index was requested from
       Window while at least ``batch_count`` host reads waited, some of
       them to that index: once on seeds 1, 2 and 4 (seed 1 at cycle
       25,483 with 28 reads pending, 8 to the index) and three times in
       six requests on seed 5. If ``read_due`` by count makes every waiting
       read due, capture's index was then in ``due_index``, which
       ``own_safe`` excludes. The architecture does not say whether
       ``due_index`` holds the reads made due by count, so the test prints
       these requests and does not count them as its case, and it does not
       fail on them.
   * - registers whose timing is not fully tested
     - RECORDS, OLDEST and TRIG_ADDR change on hand-over to the write queue,
       which no port shows, so no test places one of their changes around a
       read. The trigger store has no port event either, so TRIGGER_SEEN and
       the TRIGGER interrupt are checked against the cycle in which ``irq``
       rises. A read cannot have its access phase in the cycle after a
       write's, so for INIT_BUSY, FILL_BUSY and the capture state after ARM
       only the read at ``p + d`` is made. POWER reads 3 while the bus enters
       or leaves a state, which has no port event, so apb_read_timing takes 3
       in every read except the one right after a power command.
   * - return order in the latency budget
     - R data returns in AR order across all IDs, so every read accepted
       after a slow read waits for its data, which zero_loss prints as the
       return order term of its slowest reads. The budget's RD to data term
       (25 cycles) counts only a read's own return, so the bound holds for
       the reads behind only while it holds for the read ahead of them.
   * - two REFsb for a young read
     - In refresh_requested_read every read met two REFsb of its own index
       back to back (183 to 194 cycles in the refresh term, 136 in the
       budget for one). The second was requested before the read was due
       and before it was in a batch, which the refresh rules allow.
   * - cases outside the host read bound
     - A read that is eligible when it has waited ``LateAge`` (866) cycles
       is served within 1,024 cycles, by W5 from Write or by P2 when it is
       already in a batch. The architecture (Host read latency, Loss
       budget) names what can still take a read past the bound, and which
       of these the zero-loss load allows:

       * A read held out by the chain limit that the update's hold reaches
         after it has waited 802 cycles. It must also have been held out of
         the phase before the update's, which takes five pending reads to
         other rows of one bank or a position-3 read whose older reads were
         left out by room. It can occur under the load. No test makes it
         under the zero-loss load, and late_read_chain_limit, which
         changes ``read_headroom``, no longer makes its own case either.
       * A read at chain position 4 or more after a W5 phase, or held out
         of a W5 phase formed above 56 bursts. It can occur under the load.
       * A hold after 802 cycles for any other reason. Under the load the
         machine is held only for an update, whose hold reaches only the
         reads of the first item.
       * An urgent write that switches the mode to Write. It cannot occur
         under the load, which has no AXI writes, and capture writes issue
         within ``capture_age_cap`` (192), far below ``age_cap``.
       * FIFO pressure after 802 cycles. It cannot meet a read at 802
         after a REFsb of capture's index or an update's stop. It can cut
         a W5 phase that starts above 48 bursts, after a phase cut by R3 or
         ``LateGap`` after another W5 phase, with its late read.
       * A read cut by FIFO pressure as the third of a chain (case C). A
         cut by pressure cannot occur in an admitted phase, so it is only
         the W5 phase of the item above.
       * A refresh of the read's index at the limit. It needs another index
         held off for a whole tREFI, or a forced REFsb of capture's index,
         neither expected under the load.

       No directed test makes any of the cases that can occur under the
       zero-loss load.
   * - forced REFsb of capture's index
     - A forced REFsb of capture's bank index, ``ForceLead`` (240) cycles
       before the tick that would take the debt past ``refresh_limit``,
       stops capture whatever the backlog. After a W5 phase or a phase cut
       by R3 the backlog reaches 126 bursts and the merger stall 186 cycles
       or more, past its 156-cycle margin, and the loss budget does not
       cover it. Every other REFsb of that index is taken from a backlog of
       at most 59. Forced can still occur under the zero-loss load when the
       limit tick falls in the first 121 cycles after an update's phase
       forms and the Drain gave no safe cycle, or in a Window that opened
       late in its last tREFI. zero_loss prints the own-index requests by
       state, and a forced one on a seed that loses a record is this case.
       With ``read_headroom`` at 64 most such REFsb are forced.
       late_phase_capture_refresh then met two W5 phases followed by a
       forced REFsb 113 and 197 cycles after the switch on seed 1 and lost
       no record, and late_read_index_refresh lost 32 records.
   * - W5 chain join shown in the unit testbench alone
     - The scheduler unit testbench makes the join and checks its marks and
       timing. No top-level test is known to make one. zero_loss counts the
       joins and seed 1 counted none, so the longer W5 stop (130 cycles, 44
       bursts) and a joined read's first beat within 1,000 cycles are not
       measured at the top level.
   * - update grant limit
     - ``phyupd_limit`` is 1,796 cycles (about 2.9 us), the sum of its
       budget with a REFsb of capture's index and a W5 phase in the
       update's drain. The block assumes that the PHY accepts the ack that
       late. With a smaller limit such an update takes its phase at
       ``UpdateForce`` above ``wm_low``, and the stop then stalls the
       merger past its margin. ``ForceLead`` assumes an update of at most
       128 cycles from the ack to the request's drop.
   * - capture's own REFsb taken early
     - Below ``refresh_limit`` - 1 the REFsb of capture's index is taken
       only in a phase whose room covers its 46 bursts, or while no read
       waits with the same room, so under the zero-loss load it is mostly
       taken in Window (50 of 53 requests on seed 1 of zero_loss), and the
       debt reaches 3 of the limit of 4.
   * - tXS reset value
     - tXS is taken as tRFC1 + 10 ns (732 clocks), so that it covers a
       normal-mode refresh running at SRX. This is the DDR4 data sheet
       definition that the interface document cites. No DDR5 data sheet's
       self-refresh table was available to check it against. If the DDR5
       minimum is tRFC1 alone (708 clocks), the reset value is 24 clocks
       longer than needed, which costs exit latency but is safe.
   * - rank-switch reset values
     - The two-rank build's rank-switch spacings reset to an idle data bus
       gap of 8 clocks, from a strobe preamble of 4 clocks and a postamble
       of 1.5 clocks taken as the largest DDR5 settings, and 2 clocks for
       the change of non-target termination. The preamble and postamble
       figures could not be confirmed against the DDR5 standard with the
       references at hand, and no figure was found for the termination
       change. A PHY or DIMM that needs a longer gap must program T_RANK.
   * - flush after an init table
     - The timer flush does not load the power spacings (tCPDED, tXP, tXS),
       because an init table plays no power command. A table that did would
       not be covered.
   * - power spacings at the top level
     - The power unit placed PDX 32 clocks after PDE with tPD 2 and the
       reset tCPDED of 12, and the first command 20 clocks after PDX with
       the reset tXP of 18 (power_spacing_model_check), so a shorter tCPDED
       or tXP hold is not caught by full_capture or pd_entry_exit.
       power_spacing_holds programs tCPDED 80, tXP 160 and tXS 1000, and
       each spacing came at exactly its value, so a shorter hold would place
       a command that the device model flags, as power_spacing_model_check
       shows for each spacing. No RTL copy with a shortened hold was run
       against it.
   * - slot coverage of hit_conflict_latency
     - Reaching slot 3 with a conflict's PRE depends on the select
       pipeline's phase when the primer's hold ends. A change in the pick
       rhythm can move it again, and the test then fails on slot coverage.
   * - cover points
     - FIFO occupancy, the tag window, the holding register and the mode
       switches are sampled inside the block. The other cover points are
       sampled at the ports, so a hit there shows the stimulus, not the
       internal state.
       ``eph_props_progress`` of the merger is triggered at the top level
       only by all_streams_end and stream_end_in_loss, for a few cycles at
       the end of each, and no planted fault has fired it there.
   * - pipeline protocol model
     - ``make model`` fails on time. The run with PHY updates finds no
       error but took 454 s on 2 threads of a shared machine, past the
       five-minute limit of ``model/run.sh``, after its grant limit gained
       the share of a REFsb of capture's index in the Drain.
       ``model/pipeline.m`` checks the revised read
       service (admission by capture room with the stop's floor, eligible
       and cut reads, the REFsb rules against the batch, and the update's
       drain, read phase and quiesce) at 2 banks of one bank index, 4
       writes and 2 reads, in two runs, one with the urgent owner and no
       PHY update and one with PHY updates and no urgent owner, because a
       run with both did not finish in five minutes. PM4 (a quiesce inside
       a read phase losing a record) no longer occurs. The model counts a
       bank as capture's for the stop's floor when a pending write
       addresses it. With the plan's text, a pending write hitting the open
       row, a capture ACT picked in the cycle of P1 leaves a batch read
       classed as another bank's, R3 cuts it a second time and the batch
       bound fails (PM6). At this size the model cannot reach the chain
       limit, a phase shortened by room, ``batch_min`` above one read, or a
       REFsb of another bank index, and it leaves out the pipeline stages,
       forwarding, AXI writes and ``capture_age_cap``.
   * - starvation's urgent case
     - Its flood is sized so that the room never covers ``batch_min``
       reads (42 writes), so no phase is admitted and its read is served by
       W5, with its RD 912 cycles after acceptance. LateAge (866) is below
       ``age_cap`` (1,000), so the switch to Read by an urgent read (U) is
       not reached by that test. urgent_read_batch checks that its batch
       reaches Read by U before its first RD (one switch, 408 cycles
       after the oldest AR with ``age_cap`` at 400).
   * - record of the marker's cycle
     - marker_holding takes the episode's length from ``LOSS_STREAM``,
       because the cycle in which the FIFO has 8 free slots again is not
       seen at the ports. A design that counted the record of the marker's
       cycle into the episode, instead of keeping it in the holding register,
       would look like one whose FIFO freed its eighth slot a cycle later,
       and would pass. The test does catch a held record that is lost,
       duplicated or stored out of order.
   * - mutant rows carried by one copy
     - ``make mutants`` builds each testbench once from a copy of the RTL
       that carries every row and selects one at run time. Each row is
       elaborated alone, but the simulator compiles it only together with
       the other rows. Row 23 is proved equivalent from the update
       machine's reset state only (``dv/mutants/eqy/23.eqy``), and the
       waiver of row 1 is argued from the RTL, not proved.
   * - ECC mutant rows
     - Rows 62 to 73 give the merge buffer, the read-modify-write tracker,
       the read path's ECC events, the ECC registers, the codec and the
       batch unit two rows each. Rows 64, 66, 67 and 69 name top-level
       tests of the ECC build, because no unit testbench holds
       ``eph_rmw_track`` or ``eph_read_ecc_event``, and row 69 survived
       the ECC registers' testbench, which does not check the injection
       arm. The proofs of rows 65 and 71 read their units in the ECC
       configuration only, and the batch unit, which the 32-bit build also
       holds, is not proved there. Rows up to 61 were drawn from a random
       source that repeated the seed's text, which made shuf take
       neighbouring lines.
   * - fill writes found by tag
     - The fill counts its own writes out of the DFI by write tag 1, so
       every other write that is not capture's must carry tag 0. Only a
       simulation assertion checks this.
   * - fill rate on an idle host
     - The fill inserts one line every 3 cycles whether or not a host read
       waits, so a fill on an idle bus takes 3 cycles a line where the data
       bus could take one every 2. Spacing the writes only while a read
       waited left the queue full after each read phase and the fill's last
       writes waiting for ``age_cap``, and broke the length bound in
       fill_read_share on three of five seeds.
   * - fill length bound
     - The bound of ``3.35 S + 570`` cycles under a host that always has a
       read waiting rests on the loss budget's stall rows and on R3 cuts
       at least 234 cycles apart, which is argued and not proved. A W5
       phase or a refresh at the refresh limit during the fill adds up to
       132 cycles each, and fill_read_share does not count them, so its
       bound check would fail if one occurred. Its host keeps 32 reads
       outstanding, which leaves a read waiting in the read queue in most
       cycles but not in every one.
   * - read-modify-write reads behind host reads
     - A read-modify-write's read waits in ``eph_rmw_track`` until the read
       queue takes it, and host reads take the insert port first, so its
       wait is bounded only by the host read queue's depth. In
       ecc_rmw_read_wait the longest wait was 33 cycles, behind 32 host
       read inserts, which is the bound of ``rq_depth`` (32) reached
       exactly.
   * - partial chunks held behind waiting reads
     - While two read-modify-write reads wait for the read queue's insert
       port, a third partial chunk is not taken by the write queue until
       the second read has entered, and its B and the AXI writes behind it
       wait with it (35 cycles from its AW in ecc_rmw_read_wait). The
       interface document names only a fifth partial chunk, and a host
       chunk to a line whose read-modify-write waits, as held at insert.
       Under the zero-loss streams (ecc_rmw_capture_hold, seed 1, in a
       one-test build and in a build of the whole list, whose random
       streams differ) the third and fourth chunks were held up to 165 and
       161 cycles and the fifth up to 407 and 286, while capture handed at
       least 6 and 20 records to the write queue in every hold of 16 cycles
       or more and lost none.
   * - ECC zero-loss margin and upsets
     - ecc_zero_loss keeps every read within 1,024 cycles on seeds 1 to 10.
       On the final RTL the maxima were 812 cycles on seed 1 (``make
       test-ecc``) and 774, 861, 798, 856, 790, 730, 756, 740 and 797 cycles
       on seeds 2 to 10 (``make test-long-ecc``), against 864 on seed 1 of
       the 32-bit build. Its upsets are transient inversions on the way out
       of the device, so the scrub finds none of them in DRAM.
       ecc_zero_loss_stored stores single-bit flips in buffer lines ahead
       of the scrub under the same load, and the scrub corrected and wrote
       back every one of them (30 on seed 1).
   * - ECC cases without a test
     - The review cases E3, E4, E10, E12 and E14 have tests
       (``dv/tests/ecc/review_cases.svh``). ecc_scrub_capture_index (E4),
       ecc_power_bounds (E14), ecc_rmw_capture_scrub (E12) and, since W5,
       ecc_scrub_host_bank (E3) and ecc_log_order (E10) passed.
       scrub_drop_capture makes its case only when a record becomes a
       capture write within about 12 cycles of the scrub read, and counts
       the rounds in which it did. scrub_write_in_lookup places host writes
       from 8 cycles before the line's lookup to 40 after it. On seed 1, 4
       of its 32 lines were skipped, 11 writes were inserted between the
       lookup and the scrub RD (5 of them issued after the RD, with the
       write-back dropped) and 8 came after the RD. The capture write of
       scrub_capture_in_lookup issued ahead of the scrub RD, so the
       capture case with the write-back dropped is not made.
   * - insert order of E12
     - The order of host read, partial chunk and scrub lookup on the read
       queue's insert port, and whether a held AXI chunk counts as waiting,
       are not visible at the ports. ecc_rmw_capture_scrub checks only
       their outcomes: the held chunk's B, the data, the scrub write-back
       and no loss. A read sent with its chunk returned the old line in all
       five cases, so the case in which the partial chunk
       is inserted first did not occur.
   * - scrub pass time on capture alone
     - The architecture states 2,048 to 3,584 cycles a line on capture
       alone at the reset values. ecc_scrub_capture_index measured 1,043
       cycles a line on average, with 1 Prep and 115 Read phases, so most
       lines were read in phases that did not start through P1 after
       ``scrub_wait``. The test checks only the stated upper figure.
   * - 32-bit tests left off the ECC list
     - partial_write_order waits for the B of a second partial write to a
       line while the scheduler is held, and on the ECC build that write is
       held at insert until the first one's WR. apb_errors and the power
       register tests take the ECC build's register offsets as unmapped.
       None of them runs on the ECC build.
   * - timing margins
     - With the ports' driving cell and load, ``make synth`` meets the clock
       by 22 ps on the 32-bit build and 18 ps on the ECC build. The least
       setup margin of a layout at the slow corner is 31.4 ps (the ECC
       build's scheduler). At the fast corner most layouts hold
       by less than the 10 ps that hold repair aims at, the least being
       6.0 ps (``eph_data_path``, 32-bit build). The driving cell's input
       transition is a slow-corner figure and also applies at the fast
       corner, which is lenient for hold at the inputs, and ``rst_n`` has no
       driving cell.
   * - file length
     - ``eph_timing_engine`` holds about 525 lines of logic and the rest of
       its 1,038 lines are assertions, since the derived spacings, flush
       loads and the re-time count moved to ``eph_timing_spacings``.
       ``eph_dmc`` has 1,029 lines of instances and wiring, and ``eph_scheduler``
       (621) and ``eph_sched_candidates`` (613) are just above 600. The
       register unit, the read data path, the write queue and the
       scheduler's candidates unit were split, and every other file is under
       600 lines.
   * - coverage of early returns
     - The simulator counts an ``if`` arm of a function whose body is a
       ``return`` as not hit even when it runs (``eph_settings`` line 155
       reads 0 while ``cg_apb.refusal.timing`` is hit). ``dv/coverage_summary.py``
       checks the 90% over all RTL, not per file.
   * - testbench lines in coverage
     - ``dv/coverage.vlt`` leaves the testbench's own lines out of the
       coverage build, so that its C++ builds within the machine's memory.
       Cover point bins of the testbench are still counted.
   * - short controller update intervals
     - A controller update is not started while the refresh debt is at
       ``refresh_limit``, so the debt stays within the limit at any
       ``ctrlupd_interval`` (update_every_cycle_refresh,
       update_every_two_cycles_refresh). Below about 1,024 cycles the
       updates still take most of the bus. Host reads then waited up to
       2,983 cycles at an interval of 1 on the unmended RTL, and the REFsb
       of capture's index can be expected to come from Forced, which the
       loss budget does not cover (not measured). No bound is claimed for
       such settings, and UPDATE accepts them. At intervals 1 to 3 under
       update_interval_one, _two and _three the scheduler issues one pick in
       each free cycle between updates, capture reaches Done, and records
       can be lost, so the tests check the stored order and the loss account
       instead of a loss-free image.
   * - controller update acknowledged late
     - A controller update started just below the limit holds the bus
       until ``dfi_ctrlupd_ack``. The refresh bound assumes the ack within
       128 cycles, as ``ForceLead`` does for PHY updates. A PHY that takes
       longer can take the debt past the limit.
   * - refresh during a later init table
     - A RUN_INIT after the first is accepted only with no round owed and
       keeps the refresh account, and the rounds that fall due while its
       table plays are paid after it. A table whose waits add up to more
       than ``refresh_limit`` tREFI intervals takes the debt past the limit.
       Firmware must keep later tables short.
   * - bounds during an update's preparation
     - The idle and urgent bound assertions count no cycle from the update's
       request to the end of its quiesce, which may last ``phyupd_limit``
       (1,796) cycles, because the interface lets an update hold the bus
       from cycle r. A stall of the drain before the update's stop is
       therefore caught only by the update's grant limit.
   * - MRR data
     - The init player keeps the data bus free for an MRR's data but raises
       no read enable for it, and the device model returns no MRR data, so
       a table MRR reads nothing back.
   * - re-timing on a new timing set
     - A LOAD_TIMING that changes a spacing holds every command for three
       cycles and then for up to tXS + 3 clocks. The engine's proof takes
       the settings register's pulse as a free input that comes with every
       change of the set and may come without one, and switches between two
       sets whose spacings are at most 24 clocks, so it does not cover the
       reset set's values. In its sets and in the timing unit testbench's,
       tXS outlasts every derived spacing, so a reload one cycle early
       breaks no spacing there: the proof passes with it, and the unit
       testbench finds it only by placing commands at exact clocks. The
       scheduler's unit testbench applies no set.
   * - tREFI changed at the top level
     - When LOAD_TIMING lowers tREFI, the block gives one tick at once if its
       interval count has reached the new value, while the device model
       times that interval with the old value. A shorter tREFI could
       therefore draw a false early refresh flag while the idle block pulls
       refreshes in, and the top-level LOAD_TIMING tests lower tREFI only
       where the model's check allows it.
   * - changed sets and init tables refused under steady reads
     - A LOAD_TIMING that changes a spacing, and a RUN_INIT after the
       first, are refused while the read queue holds a request, so a steady
       host read stream, or on the ECC build a frequent scrub, can keep them
       refused for as long as it lasts. Firmware must pause its reads and
       retry. Under host traffic the block postpones refresh, so a round is
       owed most of the time and a change of tREFI or ``refresh_limit`` is
       refused until the traffic stops (load_timing_same_set). The read
       queue flag is registered, so a read that enters the queue in the
       access cycle does not refuse the command and waits for the hold.
   * - idle bound beside a held urgent owner
     - The idle bound counts no cycle in which the urgent owner keeps the
       mode with its timers unmet and no other request of its mode could
       issue, as the mode rules require. A quiet bus while a ready hit of
       the other queue waits behind such an owner is therefore not caught
       by that assertion.
   * - column command beside a new owner's row command
     - When the urgent owner changes between select 2 and select 3, or
       another request of the owner's queue makes a PRE or ACT in the owner's
       bank, that row command is placed ahead of the column command passed
       beside it, which can then find no slot. Select 1 masks that column command
       for two cycles, so a younger column command of the mode can issue
       first once in each such case.
   * - device model's account after a later init table
     - The device model clears its refresh debt and restarts its interval at
       the end of every init table, while the block keeps its account
       across a RUN_INIT after the first, so the model's refresh checks are
       off after such a table. load_timing_refusal plays one. A probe that
       ran RUN_INIT up to 16 times between write bursts, each table holding
       a REFab, drew a model report of bank indices 0 to 3 refreshed ahead
       by 5 against the limit of 4, alike before and after the bus hand-over
       at RUN_INIT was mended. The block does not count a REFab played from
       the table toward its pull-in, and the interface does not say whether
       it should, so the model and the specification are settled together.
   * - refresh reports under random command sequences
     - handover_random, in neither list, mixes capture, DISARM, later
       RUN_INITs with and without PREab or REFab, LOAD_TIMING of the same
       or other sets (``refresh_limit`` and tREFI included), PHY and
       controller updates and power states at the APB's rate, and checks
       that every command the scheduler places reaches the DFI. It keeps
       the device model's refresh account over later tables. Over 24 seeds
       a build, the RTL before the bus hand-over was mended failed 20
       (32-bit) and 18 (ECC), mostly on the launch cycle's command lost.
       The final RTL lost no command and failed 3 seeds on each build:

       * A LOAD_TIMING that lowers ``refresh_limit`` below the rounds
         already pulled in is accepted, and the next refresh takes an
         index past the new limit (5 of the 6 failures; 32-bit seed 1,
         limit 5 to 3 with every index 4 ahead, then a REFab). The refusal
         rules cover only owed rounds.
       * A REFab played from a table in the middle of an open REFsb round
         (32-bit seed 5) was followed by a second REFsb to one index in
         that round. The interface does not say what a table REFab does to
         an open round.

       At ``ctrlupd_interval`` 1 to 5, RUN_INIT was refused 400 times in a
       row in 39 rounds, and LOAD_TIMING in 15, as the refusal rules allow.
   * - init player unit testbench in four states
     - The testbench leaves the register control unit's ``refresh_owed``
       and ``reads_queued`` inputs unconnected. Verilator reads them as 0
       and the bench passes. The four-state simulator reads them as x, and
       ``eph_regs_control_rerun_held`` fires in the case of a later RUN_INIT
       in power-down. CI runs the bench in Verilator only.
   * - scheduler testbench's turnaround
     - The scheduler unit testbench's reference model requires tCCD_S
       between an RD and a WR as well as tCL + 10 - tCWL, which the timing
       engine and the device model do not. It never shows with the reset
       set, but with tCCD_S above about 12 clocks it would report false
       violations, so its cases with long spacings raise only tCCD_L or
       tCCD_L_WR.
   * - urgent owner at the top level
     - The urgent owner rule is checked at the top level only by the
       scheduler's assertion and by ``eph_owner_watch``, which reads the
       scheduler's signals, because the testbench cannot see the owner from
       the DFI, so a gate-level run does not check it.
   * - tPPD at the top level
     - precharge_spacing found one pair of precharges one clock apart on
       seed 1 of the unmended RTL, so a change in the pick rhythm could hide
       the fault from it. zero_loss_short and update_on_capture_refresh
       also found it. tPPD is checked per rank only by the timing engine's
       unit testbench and proof, because the device model has no rank.
   * - review case made in the unit testbench alone
     - The empty Prep batch was not made at the top level, and
       ecc_prep_empty_batch fails on its case count. The scheduler unit
       testbench makes it and fails on the unmended RTL.
   * - losses at settings outside the zero-loss load
     - On seed 1 near_late_other_refresh (tREFI 1,509 clocks,
       ``refresh_limit`` 2) lost 8,937 records, urgent_capture_writes
       (``age_cap`` 88) 9,552 and update_read_phase_idle (``read_headroom``
       64, ``phyupd_limit`` 700) 28. Zero loss is stated for the reset
       values only, so these tests check the buffer image only when no
       record was lost.
   * - split between row misses and conflicts
     - The row counters' check takes ROW_HITS and the sum of ROW_MISSES and
       ROW_CONFLICTS exactly from the device log, but ROW_CONFLICTS only as a
       bound, because a refresh's PRE and a request's PRE look the same on
       the bus. A fault that moves counts between misses and conflicts
       within that bound passes. On seed 1 of row_class_counts (``make
       test``) ROW_CONFLICTS read 299 against a bound of 362.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - two-rank support
     - Partly built. The shared definitions of the two-rank geometry
       (``CFG.ranks``, the rank bit of the burst address and bank id, the
       rank-switch fields of the timing set and the rank fields of the hash
       settings), the timing engine per rank with the four rank-switch
       spacings, the address map's rank bit and the AXI decode's DECERR past
       the ranks present are built. The engine's unit testbench
       (``make test-unit-timing-ranks``) and proof (``make formal``, tasks
       ``ranks_look3`` and ``ranks_look4``) run at two ranks. The address
       map's and the decode's two-rank logic has only been linted, because
       no testbench runs it yet. The scheduler, bank table, queues,
       refresh, power, init sequencer, registers, settings, data path, the
       chip select field of the DFI command, top-level ports and the
       two-rank file lists are not built, so no two-rank build elaborates.
       The refresh unit keeps one account, and the register unit's owed
       flag must take the OR of both ranks' once refresh is built per rank.
   * - refresh management counters, timestamp-delta compression,
       multi-segment capture, timestamp-range search
     - Later features of the requirements, not started.

Checks not run in CI
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - deep formal tasks
     - ``make formal-deep`` runs outside CI for its run time. It repeats the
       merger proof one cycle deeper (depth 14, 13 with flush) and proves
       the timing engine with all 32 banks, where ``make formal`` proves it
       with two bank groups of two banks.
   * - zero_loss on seeds 2 to 10
     - ``make test-long``, about two minutes a seed on an idle machine.
   * - ecc_zero_loss on seeds 2 to 10, ecc_zero_loss_stored
     - ``make test-long-ecc`` runs ``dv/tests/ecc_long_tests.txt``, 6 to
       15 minutes a run.
   * - four-state simulation, gate level, layout, equivalence, synthesis
     - Release targets (``make test-4state``, ``make gate``, ``make pnr``,
       ``make equiv``, ``make synth``), run by hand, each on one build at a
       time (``ECC=1`` for the ECC build). On the final RTL ``make synth``
       ran on both builds and both meet the clock. ``make pnr`` laid out
       every unit on both builds with the ports' driving cell and load: the
       init player on the final RTL, and the others on RTL that differs
       from it in none of their files. Every one routed with no DRC
       violation and no unrouted net and met setup and hold at both
       corners. ``make equiv`` proved every unit of both builds equal on
       the final RTL and gave no answer for ``eph_dmc`` on the 32-bit
       build (listed above); its ECC job was not run. ``make gate`` passed on
       both builds on the final RTL. ``make test-4state`` passed its 16
       tests on the final RTL.
