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
  out, their lines are written poisoned where the data may be lost, and reads from failed agents
  get an error completion. COMP_ACK and DAT in are checked against their expected agent and
  epoch, and a COMP_ACK is taken only while its home index waits for one.
- Poison on AXI and on DAT, read-after-writeback and write-after-write ordering, poisoned rewrite
  after a write error.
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

## Use

The test command, which CI runs:

```
make lint test elab
```

- `make lint`: Verilator `-Wall` and slang on both builds.
- `make test`: the unit and top-level tests of `dv/` in the simulator, with assertions on. It
  prints one line per test and `N passed, N failed`. `tools/README.rst` names the default
  simulator, and `SIM=verilator` runs the same list in Verilator.
  A test that claims a race names its race counters with `+need_cover=`. The counters live in
  `dv/tb/wf_tb_race_cover.sv`, are printed at the end of every test, and fail a test when a named
  one is zero.
- `make elab`: the synthesis elaboration check of both builds (no latch, loop, undriven or
  multiply driven net).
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
- `make model`: the rumur protocol models (outside CI; Debian package `rumur`, about 25 minutes on
  8 cores).
- `make pnr`: synthesis, layout of each build under the OpenROAD flow for ASAP7 with
  `syn/config.mk` and `syn/wf_home_node.sdc`, the report check of `scripts/pnr_report.py`,
  equivalence of the routed netlist with the RTL, the reset check from unknown state of
  `dv/gate/`, and for the small build one top-level test on the synthesized netlist (outside CI,
  `PNR_BUILDS` picks the builds). `tools/README.rst` names the tool of each step.

CI runs `make lint test elab`, then `make coverage`, which runs the same tests in Verilator, then
`make formal` and `make mutants`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unloaded latency, REQ to ARVALID on a filter miss | at most 6 cycles | 6 cycles | `make perf` (`perf_latency`) |
| Unloaded latency, REQ to SNP on a filter hit | at most 6 cycles | 6 cycles | `make perf` (`perf_latency`) |
| Random reads to distinct lines, large build, 128 sets full, 80-cycle memory | at least 0.45 lines per cycle | 0.470 | `make perf` (`perf_large_throughput`) |
| The same over all 2,048 sets, the whole filter full | at least 0.45 lines per cycle | 0.466 | `make perf` (`perf_large_throughput_all`) |
| The same with one injected double-bit filter error per 1,000 requests (tag, state and parity words by their share of the bits) | at least 90% of clean | 0.465 against 0.466, 99.8%; 24 errors in the window (13 tag, 10 state, 1 parity), one per 968 requests, 6 recoveries | `make perf` (`perf_large_err_rate`) |
| Small build, slow corner, 2.352 ns: worst setup slack of the netlist (ideal clock, no buffering) | 0 or more | -240.2 ps | `make synth` |
| Small build: worst setup slack by the synthesis estimate of the layout | 0 or more | +24 ps | `make synth` |
| Small build: cells, flip-flops, RAM macros, area | | 123,007, 19,307, 27, 52,876 um2 | `make synth` |
| Large build, slow corner, 2.352 ns: worst setup slack of the netlist | 0 or more | -256.5 ps | `make synth` |
| Large build: worst setup slack by the synthesis estimate of the layout | 0 or more | +12 ps | `make synth` |
| Large build: cells, flip-flops, RAM macros, area | | 306,767, 38,684, 67, 177,831 um2 | `make synth` |
| Tests | all pass | 150 passed, 0 failed, no known issues, in the simulator in a clean-clone run of `.ci/run`; the same list in Verilator under `make coverage` (150 passed) | `make test`, `make coverage` |
| Line coverage of `rtl/` | at least 90% | 99.2% (3,074 of 3,100), in a clean-clone run of `.ci/run` | `make coverage` |
| Branch coverage of `rtl/` | at least 90% | 97.9% (1,145 of 1,169) | `make coverage` |
| Cover points of the test plan | none at zero | 263 of 263 reached | `make coverage` |
| Formal proofs | every proof passes | 9 passed: 8 complete (`prove`), `hazard` bounded at 6 cycles, in a clean clone of the final main; see `doc/formal.rst` | `make formal` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 30 rows: 26 killed, 2 proved equivalent, 2 waived, in a clean clone of the final main | `make mutants` |
| Protocol models | no error | every run passes, every fault run fails as required; see the model notes for sizes and cuts | `make model` (outside CI) |

The plain throughput test confines its lines to 128 of the 2,048 sets, so that part of the filter
is full and every allocation evicts after a short warm-up. The all-sets run fills the whole filter
(32,768 lines, set by set) before it measures 20,000 cycles. The error-rate run fills the filter,
then measures a clean window and a window with errors of 50,000 cycles each, with the scrubber at
an interval of 16 cycles (one pass over the sets every 32,768 cycles) in both. The word of each
injection is drawn at random in proportion to the filter's bits per set, check bits included:
560 in the tag words (43.0%), 704 in the state words (54.0%) and 39 in the parity word (3.0%). The
run prints these shares, the injections of each word and the recoveries of the window. All three
use the fabric latencies of the architecture note and 16 SNP and 16 DAT-out credits. The slack of
the netlist moves by up to about 200 ps between synthesis runs of the same RTL, because it is timed
before any buffering.

`make pnr` ran on both builds at an earlier commit of this release, before the last timing fixes in
the tracker table, CAM and snoop unit and before RREADY and BREADY were held low during the
initialization sweep, so its figures are those of that RTL. The small build was laid out whole
and passed every step. The large build did not route in two whole-block attempts, and it was not
laid out at reduced sizes or unit by unit.

| Layout figure, `make pnr` | Small build | Large build |
| --- | --- | --- |
| Cells after layout, RAM macros | 148,890, 27 | 289,042 after synthesis, 67 |
| Standard-cell area, core, utilization | 55,773 um2, 96,662 um2, 57.7% | 185,955 um2, 58% |
| Routed nets, router DRC violations | 152,372 of 152,372, 0 | unrouted nets left, 268 violations (561 at 45% utilization) |
| WC setup and hold slack at 2.352 ns | +409.1 ps, +32.7 ps | +194.6 ps, +14.2 ps after clock tree |
| BC setup and hold slack | +1036.5 ps, +12.6 ps | not reached |
| Ports without a minimum and a maximum delay | 0 | not reached |
| Routed netlist equal to the RTL | proved | not run, no routed netlist |
| Synthesized netlist equal to the RTL | proved | proved |
| Control outputs known after reset from unknown state | synthesized and routed netlist | synthesized netlist |
| `top_random_bp_1` on the synthesized netlist | passed | not required |
| Layout run time, peak memory | 31 min, 2.8 GiB | 46 min, 6.2 GB |

The equivalence runs treat unknown values of the reference as free and do not check glitches on
clocks and asynchronous clears, because the reference keeps the reset synchronizer as one register
(`tools/README.rst`). The port delays refer to a virtual clock that layout gives the insertion
delay of the clock tree.

## Known issues

Main is not release 1.0. The layout and timing sign-off below is not met, and row 42 of the
design review leaves a data corruption with a failed agent open.

- Data corruption with a failed agent (design review row 42). A writeback beat held in the fabric
  past its timeout, until its tracker has been allocated three more times and waits again for the
  same agent's data, is written as another line's data. Every expired wait now moves the epoch on,
  which narrows the window, but only a wider epoch in the flits closes it. The DAT-in check also
  races the expiry service by one cycle, so a beat taken as its wait expires meets the poisoned
  write (assertion `PoisonAndData_A`) or is written while its agent is declared failed. No test
  reaches either case.
- Review findings without a test of their own case: a DAT held past the snoop timeout by DAT-out
  credits (row 39), an epoch wrap to the same agent (row 41) and a slice reset with flits held in
  the fabric (row 43).
- Timing: both builds still miss 2.352 ns on the netlist timed with an ideal clock and no
  buffering (`make synth`), after two rounds of RTL fixes this release: small -240.2 ps, large
  -256.5 ps on the final RTL (best figures of this release, one commit earlier: small -34.5 ps,
  large -196.6 ps). The synthesis estimate of the layout meets in both builds. The worst paths left
  run from ingress's lookup register into a tracker entry's phase (small), and in the large build
  from the snoop issue arbiter's last grant to the SNP flit and from the snoop unit's forward
  flags into the tracker table's DAT-out arbiter and epochs. The figures were measured before
  the port delays moved to the virtual clock of the layout, which changes only the port paths,
  and they move by up to about 200 ps between synthesis runs of similar RTL.
- Layout of the large build: two whole-block attempts did not route (best: 268 router DRC
  violations with unrouted nets, at 55% utilization). The faults sit at the pin edge of a 128x64
  read-buffer register file that the macro placer put against the die edge. The layout at reduced
  sizes or unit by unit was not run, so neither the routed equivalence nor the WC and BC sign-off
  of the large build exist (`make pnr`).
- The layout figures were measured at an earlier commit of this release, and the small build was
  not laid out again after the last RTL changes.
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
- An error event lost in the cycle just before software clears `EVT_LOST` is not counted there,
  though its class's overflow flag is set. `RCV_COUNT` likewise misses a recovery start in the
  cycle before its clear (`doc/formal.rst`, findings).
- The slice drops SNP and DAT-out credits that the fabric returns in the two cycles after
  `rst_ni` rises, while the reset synchronizer still holds the slice in reset. The interface
  specification lets the fabric return them at any time after reset, and no test does this.
- Formal limits: the tracker progress proof starts at the first wait on an agent, so allocation
  up to that wait is covered by simulation only (`doc/formal.rst`).
- The combinational units check their rules with immediate assertions, which skip unknown values.
  The rule that a written entry never lists its owner as a sharer is checked by the proof only,
  because the commit decision also runs on the stale row of an idle stage.
- A test list given to `make test` names its testbench by its own folder, so a list kept outside
  `dv/` does not build.
