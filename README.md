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
- SECDED on every filter word: single-bit correction, tag rebuild from a per-set parity word,
  UNKNOWN and LOST ways, recovery by QUERY and replay.
- Snoop timeouts with a failed-agent mask, poison on AXI and on DAT, read-after-writeback and
  write-after-write ordering, poisoned rewrite after a write error.
- APB registers with first-error capture, counters, interrupt, scrubber, debug window and error
  injection; C header in `sw/include/wf_home_node_regs.h`.

## Documents

- `doc/interface.rst`: ports, flits, credits, agent obligations, protocol table, meeting points,
  AXI, errors and recovery, registers.
- `doc/architecture.rst`: units, pipeline, RAMs and budgets.
- `doc/design_review.rst`: review findings with their fixes and covering tests.
- `doc/model_pipeline.rst` and `doc/model_messages.rst`: the protocol models and their results.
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
- `make elab`: the synthesis elaboration check of both builds (no latch, loop, undriven or
  multiply driven net).
- `make mutants`: the deliberate test bugs of `dv/mutants/table.tsv`. Each row's fault is applied
  to a copy of the tree and run against its test, three at a time (`MUTANT_JOBS`), and the proofs
  `dv/mutants/<id>.eqy` and `<id>_*.eqy` of each row marked equivalent run again on its faulty copy. A row is
  found by its text, so its line number follows edits of the RTL. The target fails on a survivor
  without a passing proof or a waiver, and on a row that is gone, does not build or was not
  judged. `python3 scripts/mutants.py draw --seed N` then removes the rows that are gone or do not
  build and draws replacements from the same units and kinds.
- `make synth`: synthesis of both builds at the slow corner, reports in `build/synth/`.
- `make model`: the rumur protocol models (outside CI; Debian package `rumur`, about 25 minutes on
  8 cores).

CI runs `make lint test elab`, then `make test SIM=verilator`, which runs the same tests in
Verilator, and then `make mutants`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unloaded latency, REQ to ARVALID on a filter miss | at most 6 cycles | 6 cycles | `make perf` (`perf_latency`) |
| Unloaded latency, REQ to SNP on a filter hit | at most 6 cycles | 6 cycles | `make perf` (`perf_latency`) |
| Random reads to distinct lines, large build, filter full, 80-cycle memory | at least 0.45 lines per cycle | 0.469 | `make perf` (`perf_large_throughput`) |
| The same with one injected double-bit filter error per 1,000 requests or more | at least 90% of clean | 0.442, 94.4% of clean | `make perf` (`perf_large_err_rate`) |
| Small build, slow corner, 2.352 ns: worst setup slack of the netlist (ideal clock, no buffering) | 0 or more | -118.9 ps | `make synth` |
| Small build: worst setup slack by the synthesis estimate of the layout | 0 or more | +10 ps | `make synth` |
| Small build: cells, flip-flops, RAM macros, area | | 114,619, 18,588, 26, 51,859 um2 | `make synth` |
| Large build, slow corner, 2.352 ns: worst setup slack of the netlist | 0 or more | -334.5 ps | `make synth` |
| Large build: worst setup slack by the synthesis estimate of the layout | 0 or more | +7 ps | `make synth` |
| Large build: cells, flip-flops, RAM macros, area | | 278,774, 37,507, 66, 174,126 um2 | `make synth` |
| Tests | all pass | 80 passed, 3 known issues, in both simulators | `make test`, `make test SIM=verilator` |
| Mutants | every row killed, proved equivalent or waived (at most two) | 30 rows: 25 killed, 3 proved equivalent, 2 waived, in 5.8 minutes with three jobs on the shared 8-core machine | `make mutants` |
| Protocol models | no error | every run passes; see the model notes for sizes and cuts | `make model` (outside CI) |

The throughput test measures 8,000 cycles after the filter is full, with the fabric latencies of
the architecture note. The slack of the netlist moves by up to about 200 ps between synthesis runs
of the same RTL, because it is timed before any buffering. No layout has been run.

## Known issues

- `top_ue_state_scrub` fails: the scrubber logs an uncorrectable state-word error but starts no
  recovery, so the UNKNOWN entry waits for the next request to its line. The reserved recovery
  trackers are therefore never used.
- `top_ue_tag_two` fails: the injection registers cannot damage two tag words of one set, because
  every write of a set repairs it first, so the LOST broadcast path is reached only by the pipeline
  unit test.
- `top_inj_repeat_period` fails: it expects one injection per PERIOD cycles, while repeat mode
  counts filter row writes and injects at most once every three cycles.
- A failed agent that owned a line is not treated as timed out when its line is evicted or
  recovered, so that line is not written poisoned (design review finding 13).
- Poisoning memory when a requester fails before acknowledging a completion that carried ownership
  is not built (finding 23).
- Answers that a tracker still waits for are dropped once their agent is declared failed; the line
  is then written poisoned instead of keeping the data (finding 24).
- A LOST way whose line has no holders is never reclaimed, so a set whose ways are all LOST stalls
  every miss without holders (finding 26).
- Timing: both builds still miss 2.352 ns on the netlist, after two attempts on each failing path
  (best figures: small -26.4 ps and large -375.6 ps in earlier runs, -118.9 ps and -334.5 ps now).
  The latest paths run from the request FIFO heads into the wait queue and tracker allocation, and
  from the filter's bank select into the C stage.
- The write-after-write hold after a write error (design review finding 16) has no test yet.
- Layout, equivalence of the routed netlist and gate-level simulation (`make pnr`) are not built.
- Line and branch coverage and the formal proofs are not built.
