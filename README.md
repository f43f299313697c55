# Ephraim-DMC

Ephraim-DMC is a capture-memory controller for one 32-bit DDR5-4800 subchannel, or, as a build
option, one 40-bit subchannel with sideband ECC. It merges eight
timestamped probe streams into one time-ordered trace, writes the trace into a circular buffer in
DRAM, and serves an AXI4 port from which the host uploads the buffer while capture runs. A
reordering FR-FCFS scheduler drives a DFI-style 1:4 interface. The block runs on one 600 MHz clock,
a quarter of the 2,400 MHz DRAM clock, and is written in SystemVerilog.

```
 streams 0..7 ──► ingress ──► merger ──► trace buffer ──┐
 (valid, record,   (64-record   (8-way      (bursts, trigger,│
  heartbeat)        FIFOs)       tree)       committed ptr)  ▼
                                                     write queue ◄── AXI writes
 AXI4 ◄──► AXI port ──► read queue ◄── forwarding ──►   (64 x 64 B)
  ▲            ▲            │                               │
  │      return buffer      ▼                               ▼
  │       (32 x 64 B) ◄─ data path ◄── scheduler + timing engine ◄── refresh
  │            ▲            │               │                      ◄── init, PHY update
 APB ─► registers           ▼               ▼
                      DFI write/read data   DFI commands (4 slots per cycle)
```

## Features

- Eight stream ports without ready, each with a 64-record FIFO, order-error checks, loss episodes
  with one loss marker each, a heartbeat bound, and the all-ones timestamp reserved.
- A pipelined tree of 2-way merge nodes that emits one record per cycle in stable
  (timestamp, stream) order.
- A trace buffer manager with pre- and post-trigger accounting, stream and forced triggers, the
  exact trigger address, and a committed pointer that advances over the contiguous prefix of
  completed capture writes, with a 256-tag window.
- A 256-bit AXI4 subordinate (16 IDs, 32 reads and 16 writes outstanding, INCR and WRAP) with
  forwarding from the write data buffer.
- A 64-entry write queue and a 32-entry read queue with XOR bank hashing, row-hit bits and a shared
  entry status unit, and an FR-FCFS scheduler in a four-stage select pipeline. Its Write, Prep and
  Read mode machine serves host reads in batches that fall due by time or count and are admitted
  against the room capture has for them (the phase's cost in bursts against the write queue's free
  entries and the fullest stream FIFO's headroom), takes the oldest reads first, never fewer than a
  programmed minimum, and gives each bank one owner (the oldest urgent request of both queues, or
  the read batch). A read that has waited 866 cycles takes the bus to Read without waiting for
  room, so that it still gets its data within the host read limit, and a read that the chain limit
  holds out of that phase joins it once the reads ahead of it in its bank have issued. A timing
  engine places each command in the earliest legal DRAM clock of the four, and meets the spacings of
  a new timing set also from commands issued before it.
- PHY updates are granted within a limit stated as the sum of three terms: the write queue drains
  toward its low watermark, the update's one read phase runs, and the bus is quiesced.
- REFab and REFsb (fine-granularity mode) in rounds, steered away from capture's bank indices and
  from the indices of due and batched reads, with postponement and pull-in. The REFsb of capture's
  own bank index goes through an explicit state machine that takes it at a safe moment in a write
  phase once the debt is one round below the postponement limit, holds read phases off while it
  runs, and forces it a fixed lead before the tick that would pass the limit. Power-down and
  self-refresh after programmed idle times.
- An init table player whose bank changes reach the scheduler's state (a table refuses RD, WR and
  REFsb entries), PHY- and controller-initiated update handshakes, and APB registers with counters
  and an interrupt, in which the fields that describe one event change on one clock edge. The C
  register header is `sw/include/eph_dmc_regs.h`.
- The ECC build (`CFG.ecc`, selected by the macro `EPH_ECC_BUILD`): a Hsiao SEC-DED code over
  each 32-bit beat with 8 check bits on the DFI, corrected host reads with SLVERR on each R beat
  that holds an uncorrectable or poisoned codeword, read-modify-write for partial host writes with
  poisoned write-back of codewords it cannot correct, a scrub unit that walks a programmed range
  and writes corrected lines back, a FILL command that writes the range with zero at one line
  every 3 cycles with a stated length bound while the host reads, counts,
  first-error logs, interrupts and error injection.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | the RTL, with `eph_dmc.f` (flop RAMs) and `eph_dmc_asap7.f` (RAMs on the ASAP7 register file macros), and `eph_dmc_ecc.f` and `eph_dmc_asap7_ecc.f` for the ECC build |
| `dv/` | testbench, reference model, unit testbenches, mutant table and scripts |
| `formal/` | SymbiYosys harnesses |
| `model/` | Murphi protocol models |
| `doc/` | interface specification, architecture, design review, verification plan, known issues |
| `syn/` | timing constraints and layout settings |
| `sw/` | register header |
| `tools/` | everything that names the in-house synthesis, simulation, layout and equivalence tools (see `tools/README.rst`) |

## Running

`make check` runs the checks of every landing: `lint` and `elab` on both builds, `test` (unit
testbenches, then the top-level tests on a build of each option with line, branch and cover point
coverage: `test-top` runs `dv/tests/ci_tests.txt` on the 32-bit build and `test-ecc` runs
`dv/tests/ecc_tests.txt` on the ECC build), `coverage` (both builds merged), `formal` and `mutants`
(every row of the mutant table, on one copy of the RTL that carries all rows and selects one at run
time, `dv/mutants/README.rst`). CI calls it through `.ci/run`. The steps run side by side under one
`make -j` of `JOBS` job slots (all cores by default), and the output of each is printed when it
ends. The two top-level builds start first and compile their C++ on those slots, the model's
evaluation at -O1 and the test code at -O0. The mutant run, niced, starts once the front ends of
both builds are done, and the unit testbenches, one at a time, once both are built. On a clean
clone of this revision's final RTL and tests with an empty HOME, `.ci/run` passed in about 26
minutes at eight jobs, beside another simulation, on an 8-core machine with 23 GB: lint, elab, the nine formal tasks, the unit
testbenches, both top-level lists (116 passing runs on the 32-bit build and 100 on the ECC build,
with the three tests listed as failing), coverage (98.6% of 4,339 lines, 97.7% of 2,066 branches,
296 of 296 cover point bins), and the mutant run of all 70 active rows (62 killed, 6 proved
equivalent, 2 waived). The commits after that run change only documents and one comment of the RTL.
Other targets are `formal-deep` (the deeper proofs), `test-long` (zero_loss on seeds 2 to 10),
`test-long-ecc` (ecc_zero_loss on seeds 2 to 10 and ecc_zero_loss_stored on the ECC build),
`model`, `synth`, `pnr`, `equiv`, `gate` and `test-4state`. The whole design is past 40,000 cells,
so `make pnr` lays it out unit by unit (`eph_ingress`, `eph_merger`, `eph_trace_buffer`,
`eph_axi_port`, `eph_write_queue`, `eph_read_queue`, `eph_scheduler`, `eph_refresh`, `eph_power`,
`eph_init_seq`, `eph_data_path`, `eph_regs`, and `eph_scrub` and `eph_fill` on the ECC build) from
the one `syn/config.mk` and `syn/eph_dmc.sdc`. `ECC=1` runs `synth`, `pnr`, `equiv` and `gate` on
the ECC build.

## Measured results

Figures from the last runs of this revision, on the 32-bit build unless the row names the ECC build.
The final RTL is that of commit `a8623ed`, and every figure is of it unless the row says otherwise;
later commits change one comment of the RTL and no logic.
Targets are the requirements'; a miss is listed in `doc/known_issues.rst`.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| Lossless capture at 2/3 record per cycle for 200,000 cycles with host reads, refresh and PHY updates | zero loss, exact order | no loss, order exact on seeds 1 to 10 | `make test` (seed 1), `make test-long` (seeds 2 to 10) |
| Host read latency under the zero-loss load, 200,000 cycles | at most 1,024 cycles, histogram printed | maxima 870 (seed 1), 889, 789, 806, 817, 740, 783, 703, 797 and 705 cycles (seeds 2 to 10); on every seed the REFsb of capture's bank index was taken before the postponement limit (Early 3 or 4, Window 47 to 52, Forced 0 on each seed), and the largest postponement was 3 of the limit of 4 | `make test`, `make test-long` |
| The same load for 20,000 cycles, seeds 1 to 5 | zero loss, reads within 1,024 cycles | no loss; latency maxima 777, 889, 649, 802 and 779 cycles | `make test` |
| PHY update requested during the REFsb of capture's index, skew 512, reads waiting | no loss, reads within 1,024 cycles | no loss, with each update requested when a REFsb of capture's index is seen at the DFI, three in the run; latency maximum 632 cycles on seed 1 (update_on_capture_refresh). Seeds 2 to 4 were not run on this revision | `make test` (seed 1), `make test-one SEED=n` |
| Directed read-service cases (a REFsb meeting a read or a batch, a near-full write queue, updates after a full phase and in Prep, a phase cut by capture pressure, an urgent read's batch) | no loss, reads within 1,024 cycles | all pass | `make test` |
| A W5 phase or an R3 cut while the REFsb of capture's index is owed at `refresh_limit` - 1 | no loss, reads within 1,024 cycles | cut_phase_capture_refresh: no loss, 729 cycles (seed 1). late_phase_capture_refresh, which sets `read_headroom` to 64 so that only W5 serves reads: no loss, 979 cycles (seed 1) | `make test` |
| Data-bus utilization on capture alone, 100,000 DRAM clocks, refresh included | at least 85% | 100.0% (utilization) | `make test` |
| ECC build: the zero-loss load for 200,000 cycles with scrubbing at its reset interval and one upset in 1% of RDs | zero loss, exact order, reads within 1,024 cycles | no loss, order exact, latency maximum 840 cycles, 127 upsets all corrected (ecc_zero_loss, seed 1); no loss and order exact on seeds 2 to 10 with maxima 777, 708, 843, 798, 754, 703, 640, 800 and 915 cycles and every upset corrected, and ecc_zero_loss_stored passes (30 stored flips written back clean) | `make test-ecc` (seed 1), `make test-long-ecc` (seeds 2 to 10) |
| ECC build: utilization, hit and conflict | at least 85%; 40 and 118 DRAM clocks | 100.0% (utilization); hit_conflict_latency passes | `make test-ecc` |
| ECC build: the zero-loss load with the scrub over 64 lines of one bank index, each with a correctable codeword | reads within 1,024 cycles, no loss | no loss, maxima 866 cycles (ecc_scrub_host_bank) and 932 cycles (ecc_scrub_host_bank_dense) | `make test-ecc` |
| Isolated read hit, RD slot to first read enable | 40 DRAM clocks | 40 from each of the four slots (hit_conflict_latency, scheduler testbench) | `make test` |
| Isolated conflict, PRE slot to first read enable | 118 DRAM clocks | 118 from each of the four slots (hit_conflict_latency, scheduler testbench) | `make test` |
| Worked example of the reference documents | RD A, RD C, then B with D's ACT first | as required (worked_example, scheduler testbench) | `make test` |
| Clock at the slow corner, whole design | 600 MHz (1,667 ps) | met by the layout estimate, 10 ps to spare with 299,599 cells (32-bit build), 18 ps with 344,978 cells (ECC build) | `make synth`, `make synth ECC=1` |
| Each unit laid out alone, slow and fast corners, both builds | no negative slack, no router DRC, all nets routed | every unit laid out on both builds with the ports' driving cell and load, 0 DRC, 0 unrouted nets and no negative slack; worst setup +37.2 ps (`eph_init_seq`, slow corner), worst hold +6.0 ps (`eph_data_path`, 32-bit build, fast corner). The init player was laid out on the final RTL (+37.2 ps setup, +10.2 ps hold, both builds), the others on RTL that differs from it in none of their files (`tools/README.rst`). Every layout is a full run of the stock flow: no ECO script or metal-change patch exists in the tree | `make pnr`, `make pnr ECC=1` |
| Routed unit netlists against the RTL | equal | every layout in `tools/README.rst` equal | `make pnr` (`equiv-routed`) |
| Synthesized netlists against the RTL | equal | every unit of both builds equal. `eph_dmc` with the pulse rule on gave no answer: on the 32-bit build after 676 s, and after three settings on earlier revisions (listed); its ECC job was not run on the final RTL | `make equiv`, `make equiv ECC=1` |
| Synthesized netlist from unknown state | every control output known after reset, one top-level test passes | 32-bit, reset check and register_smoke, worked_example, full_capture pass; ECC build, reset check and register_smoke, full_capture, ecc_host_corrected, scrub_correct, fill_zero pass | `make gate`, `make gate ECC=1` |
| Power-down and self-refresh exit, host read from AR to first data | 55 and 238 cycles (reset timing set) | 39 and 217 cycles (pd_entry_exit, sr_entry_exit) | `make test` |
| RTL line and branch coverage of the passing top-level tests | 90%, cover points hit or waived | both builds merged: 98.6% of 4,339 lines and 97.7% of 2,066 branches over the 116 32-bit and 100 ECC passing runs, all 296 cover point bins of both builds hit | `make coverage` (in `make check`) |

Other runs: `make formal` passes its nine tasks, with the merger's bounded proof (order, no loss or
duplication, depth 13, 12 with flush), the timing engine's unbounded proof at two bank groups of two
banks for one rank and for two ranks (per-rank legality, tPPD, the four rank-switch spacings and the
re-timing on the settings register's pulse, between two timing sets), the mode
machine's unbounded proof with free inputs (admission by room, the minimum read count, cut reads,
the update's steps, the late-read exits with LateGap shortened to 20 cycles, the hold of admission
while capture's REFsb is claimed or requested, and Read and Prep returning to Write only by R2, R3,
U or P3) and the ECC decoder's proof for all data; `make formal-deep` adds the merger at depth 14
(13 with flush) and the timing engine with all 32 banks, and was not run on this revision. `make
model` was not run on this revision, whose pipeline model takes Prep with an empty batch back to
Write by P3; on the revision before, the ordering model (967,312 states) and the pipeline model's run
with the urgent owner passed, and the run with PHY updates found no error but took 454 s, past its
five minutes (`doc/protocol_models.rst`). `make test-4state` passed its 16 tests on the final RTL. The mutant
table's result is in `dv/mutants/README.rst`, and every open item in `doc/known_issues.rst`.

Sideband ECC, the first of the later features, is built as the ECC build and tested at the top
level, and every test of its list passes but ecc_prep_empty_batch, which does not make its case
(listed). Two ranks, the second, is planned and reviewed in
`doc/architecture.rst` and `doc/design_review.rst`, and only its package definitions, the timing
engine per rank, the address map's rank bit and the AXI decode's DECERR past the ranks present are
built, tested in the timing engine's unit testbench and proof alone. No two-rank build elaborates
yet (`doc/known_issues.rst`).

Release 1.0 is commit `ac9eda2` on the main branch. No tag marks it. Its RTL, testbench,
constraints and make files are those of commit `3f1b7da`, and the two commits between them change
only the README, the known issues, the verification plan and `tools/README.rst`. The release's
results are the figures that the README and `tools/README.rst` of that commit give for the final
revision. Run logs are not kept in the repository, so it does not show the commit on which each of
those runs was made. The release carries the misses that `doc/known_issues.rst` lists at that
commit, the host read limit on two of the five long zero-loss seeds among them, and that list
names no data corruption or hang. Later commits are not part of the release.

The simulator is Verilator 5.052. The in-house tools for synthesis, layout, four-state simulation
and equivalence are named only in `tools/`.
