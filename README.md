# Wedgefield-HN

Wedgefield-HN is one home-node slice of a 64-core server processor. It is the point of coherence
for the lines the fabric routes to it: a 32,768-entry, 16-way sparse snoop filter with SECDED ECC,
64 transaction trackers and MOESI directory coherence with direct owner-to-requester data. It
recovers the holders of a damaged filter entry by a broadcast QUERY and rebuilds the entry. The
slice ends at an AXI4 256-bit master to memory and an APB4 slave for configuration, error logs and
error injection.

```
 REQ --> [ingress: credits, hazard CAM, wait queue] --> [filter pipeline: 4 banks, ECC, bypass, victim]
               ^ alloc / release / hand-off                           | result
               v                                                      v
         [tracker table, completion wait] <------------------> [snoop dispatch and collection] --> SNP
               |   \--> RSP OUT                                       ^
               v                                                     RSP IN
         [memory and data path] <--> AXI4 master, DAT IN --> , --> DAT OUT
         [RAS: registers, error logs, scrubber, debug window, injection] <--> APB4, irq
```

The repository also holds the first companion block of the same fabric, the coherent private L2
(`wf_l2`): the caching agent that the home serves, 1 MB in 16 ways with MOESI state, 16 MSHRs, an
8-entry writeback buffer and a 32-entry core request table. It keeps the agent obligations of the
home's interface specification and adds a forwarded-data beat that goes from owner to requester.
It is built against either fabric build and has its own documents in `doc/l2/`.

```
 core req --> [core request table] --> [tag pipeline: 4 banks, ECC, PLRU] <-- [snoop unit] <-- SNP
 core rsp <--/        ^                     |        |                           |--> RSP out
                      |               [MSHR file] [writeback buffer]             |
                      |                 |  ^ RSP in, DAT in      |               |
                      \---------- [data array and data path] <---/---------------/--> DAT out
                                  [RAS and APB registers] <--> APB4, irq
```

## Builds

| | large | small |
| --- | --- | --- |
| caching agents | 64 | 16 |
| filter | 32K entries, 16 ways | 8K entries, 8 ways |
| sharer field | four exact pointers, 16-bit coarse vector past four | exact 16-bit vector |
| trackers | 64 | 32 |
| file list | `rtl/wf_large.f` | `rtl/wf_small.f` |

Both builds use one RTL. `rtl/macros.f` adds the behavioural models of the ASAP7 RAM macros for
simulation and lint; synthesis takes the macros from their libraries.

## Features

- Credit-based REQ, SNP, RSP and DAT channels, two RSP-in lanes, 256-bit data in two beats.
- Hazard CAM and per-line wait queue with atomic hand-off; one tracker reserved for waiters that
  already hold their line.
- Filter pipeline with one op per cycle over four banks, same-set bypass, tree-PLRU victim choice
  over ways not in flight, and back-invalidation with its own tracker pool.
- MOESI protocol table with forwarding from the owner straight to the requester, completion-wait
  entries that free read trackers at completion, and the writeback races of the interface
  specification.
- SECDED on every filter word: single-bit correction, tag rebuild from a per-set parity word that
  covers the lost flag, UNKNOWN and LOST ways, and a saturating lost-line count that keeps a set in
  broadcast mode while lines of it may have holders without a tag. LOST ways are reused by
  allocation, so a set never stops allocating.
- Recovery by QUERY broadcast and replay, for requests and for lines that the scrubber or a
  blocked allocation posts to the recovery trackers. QUERY contexts are freed when the answers are
  in, and the rebuilt holder sets wait in a register file.
- Snoop timeouts with a failed-agent mask that only a reset clears; failed owners count as timed
  out, their lines are written poisoned where the data may be lost, and requests from failed
  agents are refused (an error DAT for reads, WB_ERR for PUTX). No COMP_ACK or writeback-data wait
  starts on a failed agent, so a COMP_ACK or DAT-in beat held in the fabric past its wait is
  dropped and logged whatever its epoch. COMP_ACK and DAT in are checked against their expected
  agent and epoch, and each is taken only while its home index waits for it, never in the cycle
  its wait expires.
- Poison on AXI and on DAT, read-after-writeback and write-after-write ordering, writes in the
  order their data became complete, and poisoned rewrites after every write error until memory
  takes the line.
- APB registers with first-error capture, counters (recoveries and lost events included),
  interrupt, scrubber, debug window and error injection into one word or two tag words of a row;
  C header in `sw/include/wf_home_node_regs.h`.

## Documents

- `doc/interface.rst`: ports, flits, credits, agent obligations, protocol table, meeting points,
  AXI, errors and recovery, registers.
- `doc/architecture.rst`: units, pipeline, RAMs and budgets.
- `doc/design_review.rst`: review findings with their fixes and covering tests.
- `doc/model_pipeline.rst` and `doc/model_messages.rst`: the protocol models and their results.
- `doc/formal.rst`: the formal proofs, their sizes and modes.
- `doc/test_plan.rst`: features, protocol rows, meeting points, errors and review rows mapped to
  their tests and cover points, and how `make coverage` counts them.
- `tools/README.rst`: which tool runs each step.
- `doc/l2/interface.rst`, `doc/l2/architecture.rst` and `doc/l2/registers.rst`: the L2's
  interface specification, microarchitecture and registers (C header
  `sw/include/wf_l2_regs.h`); `doc/l2/test_plan.rst` maps its features and review rows to tests,
  and `doc/l2/model_messages.rst` and `doc/l2/model_pipeline.rst` record its protocol models.

## Use

The test command, which CI runs:

```
make lint test elab
```

- `make lint`: Verilator `-Wall` and slang on both builds, for the home node and for the L2
  (`rtl/l2/wf_l2_small.f` and `rtl/l2/wf_l2_large.f`).
- `make test`: the unit and top-level tests of `dv/` in the simulator, with assertions on. It
  prints one line per test and `N passed, N failed`. `tools/README.rst` names the default
  simulator, and `SIM=verilator` runs the same list in Verilator.
  A test that claims a race names its race counters with `+need_cover=`. The counters live in
  `dv/tb/wf_tb_race_cover.sv`, are printed at the end of every test, and fail a test when a named
  one is zero.
- `make elab`: the synthesis elaboration check of both builds of the home node and of the L2 (no
  latch, loop, undriven or multiply driven net).
- `make test` also runs the L2's tests: its top-level testbench in `dv/l2/` (core model, a
  behavioral home and fabric that follow the home's protocol table, and a C reference model over
  DPI) and the snoop unit's bench in `dv/unit/l2_snoop/`. `make test-l2-verilator` runs the same L2
  lists in Verilator.
- `make mutants`: the deliberate test bugs of `dv/mutants/table.tsv`. Each row's fault is applied
  to a copy of the tree and run against its test, three at a time (`MUTANT_JOBS`), and the proofs
  `dv/mutants/<id>.eqy` and `<id>_*.eqy` of each row marked equivalent run again on its faulty copy. A row is
  found by its text, so its line number follows edits of the RTL. The target fails on a survivor
  without a passing proof or a waiver, and on a row that is gone, does not build or was not
  judged. `python3 scripts/mutants.py draw --seed N` then removes the rows that are gone or do not
  build and draws replacements from the same units and kinds.
- `make perf`: the latency, throughput and error-rate runs of `dv/perf.txt`, each failing below
  its target, with the figures printed.
- `make synth`: synthesis of both builds at the slow corner, reports in `build/synth/`.
- `make formal`: the SymbiYosys proofs of `dv/formal/`, `FORMAL_JOBS` at a time (4 by default).
  It prints one line per proof with its mode and result and `N passed, N failed`, and fails unless
  every proof passes.
- `make coverage`: the test list of `make test`, run once in Verilator with line, branch and user
  coverage. It prints the test results and `N passed, N failed` as `make test` does, then the
  merged line and branch figures per RTL file and in total, and the count of every cover point of
  `doc/test_plan.rst`. It fails on a failed test, below 90% of the lines or of the branches of
  `rtl/`, on a cover point at zero and on a test that left no coverage data. Exclusions stand in
  `dv/coverage_exclusions.txt` with their reasons. `COVERAGE_WORST=N` also lists the unreached
  lines and branches of the N least covered files, and `build/coverage/coverage.info` holds the
  merged data for lcov.
- `make model`: the rumur protocol models of the home node and of the L2 (outside CI; Debian
  package `rumur`, about 25 minutes on 8 cores for the home node's, and 14 minutes on four threads
  for the L2's, `make -C model l2-messages l2-pipeline`).
- `make pnr`: synthesis, layout of each build under the OpenROAD flow for ASAP7 with
  `syn/config.mk` and `syn/wf_home_node.sdc`, the report check of `scripts/pnr_report.py`,
  equivalence of the routed netlist with the RTL, the reset check from unknown state of
  `dv/gate/`, and for the small build one top-level test on the synthesized netlist (outside CI,
  `PNR_BUILDS` picks the builds). `tools/README.rst` names the tool of each step. The small build
  is laid out whole. The large build is laid out with 1,024 filter sets instead of 2,048 (define
  `WF_LAYOUT_SF_SETS`, set only by the layout steps), for the reason given in the known issues. It
  keeps 64 agents, 64 trackers, 16 ways and every datapath width, and has 39 RAM macros instead of
  67. `make synth` always synthesizes and times the full size.

CI runs `make lint test elab`, then `make coverage`, which runs the home node's tests in Verilator,
then `make test-l2-verilator`, `make formal` and `make mutants`. Coverage, formal proofs and
mutants cover the home node only; they are not built for the L2 yet.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unloaded latency, REQ to ARVALID on a filter miss | at most 6 cycles | 6 cycles | `make perf` (`perf_latency`) |
| Unloaded latency, REQ to SNP on a filter hit | at most 6 cycles | 6 cycles | `make perf` (`perf_latency`) |
| Random reads to distinct lines, large build, 128 sets full, 80-cycle memory, 4 SNP credits, agents that answer a snoop and send COMP_ACK without delay | at least 0.45 lines per cycle | 0.470 | `make perf` (`perf_large_throughput`) |
| The same over all 2,048 sets, the whole filter full, with 16 SNP credits and agents that answer a snoop in 4 cycles and send COMP_ACK in 1, as in the architecture note's budget | at least 0.45 lines per cycle | 0.466 | `make perf` (`perf_large_throughput_all`) |
| The same with one injected double-bit filter error per 1,000 requests (tag, state and parity words by their share of the bits) | at least 90% of clean | 0.465 against 0.466, 99.8%; 24 errors in the window (13 tag, 10 state, 1 parity), one per 968 requests, 6 recoveries | `make perf` (`perf_large_err_rate`) |
| Small build, slow corner, 2.352 ns: worst setup slack of the synthesized netlist with an ideal clock and no buffering (not the timing sign-off, which is the layout's) | 0 or more | -125.1 ps | `make synth` |
| Small build: worst setup slack by the synthesis estimate of the layout (wires, clock tree, port buffers) | 0 or more | +2 ps | `make synth` |
| Small build: cells, flip-flops, RAM macros, area | | 122,856, 19,365, 27, 52,903 um2 | `make synth` |
| Large build, full size, slow corner, 2.352 ns: worst setup slack of the synthesized netlist with an ideal clock and no buffering (not the timing sign-off) | 0 or more | -293.7 ps | `make synth` |
| Large build, full size: worst setup slack by the synthesis estimate of the layout | 0 or more | +3 ps | `make synth` |
| Large build, full size: cells, flip-flops, RAM macros, area | | 305,635, 38,811, 67, 177,848 um2 | `make synth` |
| Tests | all pass | 237 passed, 0 failed, no known issues, in the simulator in a clean-clone run of `.ci/run` on the final RTL and testbenches (184 of the home node, 50 of the L2's top, 3 of the L2's snoop unit); the home node's 184 in Verilator under `make coverage` and the L2's 53 under `make test-l2-verilator`, all passed | `make test`, `make coverage`, `make test-l2-verilator` |
| Line coverage of `rtl/` | at least 90% | 99.3% (3,140 of 3,163), in the same run | `make coverage` |
| Branch coverage of `rtl/` | at least 90% | 98.0% (1,178 of 1,202) | `make coverage` |
| Cover points of the test plan | none at zero | 278 of 278 reached | `make coverage` |
| Formal proofs | every proof passes | 9 passed, every one complete (`prove`), the ingress hazard proof by induction, in the clean-clone run of `.ci/run`; see `doc/formal.rst` | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 30 rows: 27 killed, 2 proved equivalent, 1 waived, in the same run | `make mutants` |
| Protocol models | no error | home node: every run of the message model passes and every fault run fails as required; its pipeline model did not change and was not rerun. L2: every run of both models passes and each of the 13 fault runs fails as required (14 minutes on four threads). See the model notes for sizes, cuts and run times | `make model` (outside CI) |

The plain throughput test confines its lines to 128 of the 2,048 sets, so that part of the filter
is full and every allocation evicts after a short warm-up. The all-sets run fills the whole filter
(32,768 lines, set by set) before it measures 20,000 cycles. The error-rate run fills the filter,
then measures a clean window and a window with errors of 50,000 cycles each, with the scrubber at
an interval of 16 cycles (one pass over the sets every 32,768 cycles) in both. The word of each
injection is drawn at random in proportion to the filter's bits per set, check bits included:
560 in the tag words (43.0%), 704 in the state words (54.0%) and 39 in the parity word (3.0%). The
run prints these shares, the injections of each word and the recoveries of the window. All three
use the fabric latencies of the architecture note and 16 DAT-out credits. The slack of
the netlist moves by up to about 200 ps between synthesis runs of the same RTL, because it is timed
before any buffering.

The timing sign-off is the layout's WC and BC slack at 2.352 ns. The slack of the synthesized
netlist in the table above takes an ideal clock and no buffering, and the estimate beside it adds
wires, the clock tree and port buffers. Neither replaces the layout figures below.

The steps of `make pnr` ran on the final RTL of the home node, build by build, and both builds
pass every step. The small build is laid out whole. The large build is laid out with 1,024 filter
sets (39 RAM macros) and every other size and width of the large configuration (see Known issues
for the full size). Its register files are placed by `syn/macro_place.tcl`
(halos on the macros' pin sides, files unmirrored in rows facing the core), and
`syn/macro_align.tcl` then sets every macro on the routing grid: pins on M4 tracks, the pin column
midway between two M5 tracks with the inner one blocked, and the pin edge at least 1 um from the M5
supply stripes. `syn/macro_check.tcl` stops the layout if a macro breaks these rules. The large
build places its cells at a density of 0.60, repairs hold with a 20 ps margin, repairs its routed
design once more on extracted parasitics, and has its ports placed by `syn/io_pins.tcl`.

| Layout figure, `make pnr` | Small build, whole | Large build, 1,024 filter sets |
| --- | --- | --- |
| Cells after layout, RAM macros | 152,333, 27 | 400,450, 39 |
| Area of cells and macros, core, utilization | 56,344 um2, 97,318 um2, 57.9% | 119,176 um2, 202,703 um2, 58.8% |
| Routed nets, router DRC violations | 155,822 of 155,822, 0 | 407,091 of 407,091, 0 |
| WC setup and hold slack at 2.352 ns | +563.4 ps, +58.7 ps | +96.9 ps, +57.6 ps |
| BC setup and hold slack | +1125.0 ps, +15.2 ps | +885.5 ps, +21.6 ps |
| Ports without a minimum and a maximum delay | 0 | 0 |
| Routed netlist equal to the RTL | proved (about 4 min, four threads) | proved (6.4 min, eight threads, `EQ_THREADS=8`) |
| Control outputs known after reset from unknown state | synthesized and routed netlist | synthesized and routed netlist |
| `top_random_bp_1` on the synthesized netlist | passed | not required |
| Layout run time, peak memory | 14.8 min on a loaded machine, 2.80 GiB | 14.2 min on a loaded machine (eight threads), 6.1 GiB |

The equivalence runs treat unknown values of the reference as free and do not check glitches on
clocks and asynchronous clears, because the reference keeps the reset synchronizer as one register
(`tools/README.rst`). The port delays refer to a virtual clock that layout gives the insertion
delay of the clock tree.

## Known issues

This is release 1.0 of the home node. Both builds pass every step of `make pnr` on its final RTL,
and `make coverage` and `make formal` pass. No known issue of the home node is a data corruption.
The one known hang needs a memory that never accepts a write of a line, which the interface
specification does not allow.

- A line whose every write is answered with an error is written again after each response for
  good, and its writeback entry and every request to the line wait for ever (hang). The interface
  specification makes it a memory obligation to answer OKAY after a bounded number of errors,
  because a bound on the rewrites would let a later read return the line's old data unpoisoned
  (design review row 55). No test has a line that never takes a write.
- Review findings whose own case no test reaches (`doc/design_review.rst`): a snoop answer checked
  in the cycle its timeout is found (row 48), a PUTX answered WB_STALE after its agent failed while
  it waited (row 50), two dropped responses of one unit in one cycle (row 52), a slice reset with
  flits held in the fabric (rows 43 and 53), a timeout bound of 1 to 3 (row 54), CAP_SRC.IDX of an
  AXI_WR event (row 58) and a drained memory port with a line that keeps failing (row 59).
  Each is stated in the interface specification.
- Rules of the specifications that no test checks: the cycles of the first credits and of
  RREADY and BREADY after reset, a write of SNP_TIMEOUT while waits run (a bound of 0 included),
  and INJ_CTRL.ARM written during the initialization sweep. The W1C sweep of ERR_STATUS against
  an event uses class RSP_DROP only.
- Gaps of the specification found while writing it down: recovery answers that agents may not
  send (QRY_M or QRY_E beside QRY_S answers, or two owners) are rebuilt as O with the first owner
  kept, and a snoop whose flits all went unsent, because every destination had failed, starts its
  timer with no flit on the port. Neither is stated.
- The testbench's write-order check pairs a write with a writeback whose data it saw on DAT in, so
  a write of other data, or data from an agent that the testbench has marked dead, is left out
  rather than flagged (each test prints how many it left out). Its check that no read of a line
  leaves while a write of it is unanswered sees only writes already on AW, and a read issued while
  the write still waits inside the buffer is caught by the data and poison checks alone. The
  stalled-rewrite tests reach their meeting cycle in about one round in ten.
- Forwarded data that a failed owner sends late can only be told apart by the requester. The
  interface specification makes this an agent obligation (a requester whose request ended with a
  poisoned DAT holds that transaction id back), and the testbench's agents neither delay forwarded
  data past a forward timeout nor check the obligation (design review row 49).
- `top_cack_wrap_same_agent` relies on the home placing the late read's DAT on the completion-wait
  entry that its filler traffic cycled. It fails, rather than passing silently, if a change of the
  RTL moves that choice.
- Timing: the synthesized netlist timed with an ideal clock and no buffering misses 2.352 ns in
  both builds (`make synth`, small -125.1 ps, large -293.7 ps), against the target of 0 or more in
  the results table. It moves by up to about 200 ps between synthesis runs of similar RTL. The
  synthesis estimate with wires and buffering meets in both builds, and the layout, which is the
  timing sign-off, meets at WC and BC in both builds.
- Layout of the large build at full size: before the routing-grid rule of `syn/macro_align.tcl`
  it did not route (571 router DRC violations at the pin edges of two read-buffer files at 57.4%
  utilization, earlier 268 at 55% with the stock placer), so `make pnr` lays out the large build
  with 1,024 filter sets, as the requirements allow past 40,000 cells. One trial layout of the full
  size with the scripts and settings of `make pnr` has since closed (405,489 cells, 67 macros, 0
  router DRC violations, WC +192.1 / +51.6 ps and BC +861.0 / +19.3 ps setup and hold, every port
  timed), but its equivalence and reset checks were not run, and `make pnr` was not moved to the
  full size.
- The message model's last runs took 5 to 14.4 minutes each on a heavily loaded machine (3.5
  minutes or less on an idle one), and were not cut below their earlier depth bounds
  (`doc/model_messages.rst`).
- The hazard proof closes by induction with one solver in about four to five minutes; the other
  solvers tried did not finish (`doc/formal.rst`).
- A parity-word error, or a LOST way reused by an allocation, leaves its set in broadcast mode
  until that lost line is requested again with holders (a parity-word error for good, because its
  count is sticky at 15). Every miss in such a set costs a QUERY broadcast. The error-rate run
  draws parity words by their 3% share of the bits, so its window of about 23,000 requests holds
  about one parity-word error and shows almost no cost. The sets in broadcast mode add up over a
  longer run: at the same rate about 95 sets, which saturate the RSP-in lanes, are reached after
  about 3 million requests from parity-word errors alone, and after about 95,000 requests if every
  error hit a parity word or a pair of tag words (design review row 36).
- In the large build an entry rebuilt by QUERY keeps two sharers exact and goes coarse with three
  or more, where a normal entry keeps four pointers. This is safe (a superset) and stated in the
  interface specification.
- Formal limits: the tracker progress proof starts at the first wait on an agent, so allocation
  up to that wait is covered by simulation only (`doc/formal.rst`).
- The combinational units check their rules with immediate assertions, which skip unknown values.
  The rule that a written entry never lists its owner as a sharer is checked by the proof only,
  because the commit decision also runs on the stale row of an idle stage.
- A test list given to `make test` names its testbench by its own folder, so a list kept outside
  `dv/` does not build.

### Private L2

The L2 is built and tested at its own top against a behavioral home. It is not yet proven against
the home's RTL, and is not part of the home's release.

- Not built yet: the system testbench with four L2s and the small build of `wf_home_node` (so
  review row L3, a system reset in mid-traffic, has no test), the L2's figures in `make perf`
  (LOAD and STORE hit rates and latency, miss throughput, snoop answer time), its synthesis in
  `make synth`, and its line and branch coverage, formal proofs and mutants. No L2 latency or
  throughput figure is claimed here.
- Held transaction ids: a line that memory returns poisoned holds a new (MSHR, generation) pair on
  every read, and no forwarded data ever releases them. After 128 such reads of one line without a
  write of the release register, the next miss to that line waits for ever (hang, found by the
  message model's `held_pair` fault run; `doc/l2/model_messages.rst`). An MSHR whose eight
  generations are all barred is lost until the release register is written.
- A WB_GO for a writeback entry in I, which a correct home never sends, is dropped and logged, and
  the entry stays allocated, so every later request to its line waits for ever.
- A poison-set op that reaches the tag pipeline after its line was taken and fetched again into the
  same way marks the new, good copy poisoned (a false error, no data loss).
- A LOAD that a fill performs on the clean half of a half-poisoned line completes without error,
  while the same LOAD after the install completes with error, because the line's poison bit covers
  both halves.
- Review rows without a test of their own case: L10 (a park on a resource freed in the same cycle,
  reached only by the random runs, with no counter), L17 (a full poison-set queue) and L19 (a
  writeback entry freed before a queued forward read its data). Model counterexamples whose cases
  have no directed test of their own: `mshr_bypass`, `way_bypass`, `walk_wake`, `early_fill` and
  `stale_early` (`doc/l2/model_pipeline.rst`).
- Timing of the L2 is estimated only: the tag pipeline's T2 stage at about 2.0 ns of the 2.352 ns
  period, not synthesized.
- The pipeline model's `deep` run needs four threads to stay under five minutes (307 s on two).
