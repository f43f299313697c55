Known issues
============

Every item below stands until it is fixed and its test passes. A failing test
stays in the suite and is listed in ``dv/tests/known_failing.txt``, so that
``make test`` reports it without failing.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - zero_loss (200,000 cycles) loses records
     - At the zero-loss load 1,395 records were lost in the last run
       (``make test``), mostly on the stream with the least skew headroom. The
       losses are short stalls of the trace buffer's 64-tag window behind one
       old capture write whose row was closed by a read batch or by a refresh
       of capture's own bank index. The host read latency maximum was 928
       cycles, inside the 1,024-cycle limit.
   * - zero_loss_short (20,000 cycles) loses records
     - The same cause. Depending on the random stimulus it passes or loses a
       few hundred records (162 in the last ``make test`` run).
   * - refresh of capture's bank index under capture
     - Capture stays in one bank index for about 1,536 cycles, longer than
       tREFI, and REFsb rounds must include that index, so about one refresh
       of it every three dwells stalls capture. The refresh unit cannot tell
       which index capture uses, because ``index_busy`` counts reads as well.
       A write-only busy mask from the scheduler is the planned change.
   * - ctrlupd_interval fails, scheduler idle with ready reads
     - Under eight AXI workers on two rows of reads and two of writes, the
       DFI carries no command for about 900 cycles while row-hit reads are
       queued, and the reads issue only near the age cap. It happens with
       controller updates off too, so the update logic is not the cause. The
       test's other checks (update interval, quiesce, request and ack) pass.
   * - surviving mutants
     - ``make mutants`` killed 20 of the 28 rows that build. Rows 1 and 26
       are waived with reasons in ``dv/mutants/waivers.txt``. Rows 2 and 10
       (update timeout compares), 5 and 23 (controller update handshake) and
       9 and 15 (scheduler refresh echo and batch count) survive and need
       tests that reach those lines.
   * - hit_conflict_latency fails on slot coverage
     - Every measured hit is exactly 40 DRAM clocks and every conflict exactly
       118, but the test's stimulus never places a PRE in slot 1 or a measured
       RD in slot 3. The stimulus needs a primer that ends in those slots. The
       scheduler's unit testbench does measure all four slots and passes.
   * - timing closure at 600 MHz
     - Synthesis of the full design at the slow corner missed by 192 ps
       (``make synth``, run before the scheduler's last fix round and not
       repeated since). The scheduler's first select stage (in-flight masks,
       the 64-entry age pick and the bank state lookup) is the failing path,
       at -145 ps alone and -324 ps after layout of the unit. Two attempts
       were made in this round. The write data FIFO to write queue path
       across units also needs a look after the fix.
   * - hold at the fast corner in unit layouts
     - The ingress, merger and data path units fail hold at their input
       ports when laid out alone, because the SDC's minimum input delay is
       counted from the clock at the port while the capturing registers sit
       about 250 ps down the clock tree. Inside the block these inputs come
       from registers on the same tree. The unit constraints need a virtual
       clock or larger minimum delays.
   * - loss marker count of review R6
     - With the 8-slot resume rule, a 200-record burst against a half-rate
       drain gives three markers, not the one the review expected. The test
       uses a 155-record burst for the single-marker case and checks each
       marker of a longer burst.

Checks not run in CI
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - coverage
     - ``make coverage`` runs outside ``make check`` for its run time. It
       measured 97.3% of RTL lines and 96.7% of branches over the top-level
       tests, before the scheduler's last fix round and the three newest
       tests. The test plan's cover points are not yet written as
       covergroups, so ``--coverage-user`` collects none.
   * - formal
     - ``make formal`` runs outside ``make check``: the merger proof takes
       about 5 minutes and the timing engine proof about 9. Both are bounded
       (merger depth 14, and 12 with flush; timing engine depth 16). The
       unbounded attempts did not finish and are not claimed.
   * - mutants of the units other than the ingress and merger
     - Each row of a unit tested at the top level needs a build of the
       top-level testbench, about a minute each on eight cores, and two
       scheduler rows still survive, so ``make check`` runs only the ingress
       and merger rows (``make mutants-ci``). ``make mutants`` runs every
       row.
   * - four-state simulation, gate level, layout, equivalence
     - Release targets (``make test-4state``, ``make gate``, ``make pnr``,
       ``make equiv``), run by hand. The gate-level check ran in the
       four-state simulator, not in Icarus, because Icarus cannot read the
       configuration struct's constant in the package.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - power-down and self-refresh
     - Not built. The ``idle_pd`` and ``idle_sr`` fields are stored and have
       no effect, and the scheduler has no port for power requests.
   * - directed top-level test of the 64-tag window
     - A capture write held at a blocked bank while 64 younger writes
       complete (review R3) is covered by the ordering model only. The
       trigger on the buffer wrap during a refresh is not yet a directed
       test either.
   * - directed tests from the protocol models
     - lookup_meets_issue, forward_pin_count and urgent_pair_one_bank are
       planned and not yet written.
   * - init commands and the scheduler's state
     - Commands played from the init table are not seen by the timing engine
       or the bank table, which take every bank as closed afterwards. An init
       table must therefore end with all banks precharged.
   * - RUN_INIT during an update
     - A RUN_INIT accepted while a PHY or controller update is acknowledged
       would play commands during the update. RUN_INIT is not yet refused in
       that case.
   * - all-ones timestamps
     - A record whose timestamp is all ones can wait in a right subtree of
       the merger until a flush. The value should be reserved by the
       specification.
