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
   * - zero_loss (200,000 cycles) loses records and misses the read latency
     - ZERO_LOSS_FIGURES
   * - zero_loss_short (20,000 cycles, seeds 1 to 5)
     - ZERO_SHORT_FIGURES
   * - eph_sched_urgent_bound fires under load
     - URGENT_BOUND_TEXT
   * - urgent_pair_one_bank
     - URGENT_PAIR_TEXT
   * - hit_conflict_latency fails on slot coverage
     - Every measured hit is exactly 40 DRAM clocks and every conflict
       exactly 118, but with the four-stage select pipeline the test's
       primers never place a conflict's PRE in slot 3 (``make test``). The
       scheduler's unit testbench measures both figures from all four slots
       and passes.
   * - hold at the fast corner in unit layouts
     - The ingress, merger and data path units failed hold at their input
       ports when laid out alone, because the SDC's minimum input delay is
       counted from the clock at the port while the capturing registers sit
       about 250 ps down the clock tree. Inside the block these inputs come
       from registers on the same tree. The unit constraints need a virtual
       clock or larger minimum delays. Not rerun on this revision.
   * - mutant table on rewritten files
     - MUTANT_TEXT
   * - loss marker count of review R6
     - With the 8-slot resume rule, a 200-record burst against a half-rate
       drain gives three markers, not the one the review expected. The test
       uses a 155-record burst for the single-marker case and checks each
       marker of a longer burst.

Weaknesses found
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - assertions before the first reset
     - From a random initial state the block's concurrent assertions can
       fire in the cycles before ``rst_n`` is first asserted, because
       ``disable iff`` sees a reset that has not yet happened. The testbench
       holds assertions off until the first reset. The assertions should
       carry that gate themselves.
   * - tXS reset value
     - tXS is taken as tRFC1 + 10 ns (732 clocks), so that it covers a
       normal-mode refresh running at SRX. This was not checked against the
       text of the DDR5 standard.
   * - flush after an init table
     - The timer flush does not load the power spacings (tCPDED, tXP, tXS),
       because an init table plays no power command. A table that did would
       not be covered.
   * - specification questions from verification
     - Open readings: whether a COMMIT read in cycle A may cover bursts whose
       last data phase was in cycle A - 1, whether RECORDS counts a record
       waiting for its partner, and when the forwarding lookup is decided
       relative to AR acceptance once the return buffer is full. The tests
       accept either reading.

Checks not run in CI
--------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Reason
   * - coverage
     - COVERAGE_TEXT
   * - formal
     - ``make formal`` runs outside ``make check`` for its run time. The
       merger proof is bounded at depth 14 (12 with flush), the timing
       engine's at depth 16 with look-ahead 3 and 4 (about 20 minutes each),
       and the mode machine's is an unbounded proof. An unbounded proof of
       the timing engine with the power spacings did not finish in 58
       minutes and is not claimed.
   * - mutants of the units other than the ingress and merger
     - Each row of a unit tested at the top level needs a build of the
       top-level testbench, so ``make check`` runs only the ingress and
       merger rows (``make mutants-ci``). ``make mutants`` runs every row.
   * - four-state simulation, gate level, layout, equivalence
     - Release targets (``make test-4state``, ``make gate``, ``make pnr``,
       ``make equiv``), run by hand. The gate-level check runs in the
       four-state simulator, not in Icarus, because Icarus cannot read the
       configuration struct's constant in the package.
