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
  prints one line per test and `N passed, N failed`. `SIM=poppy` runs the same list in the team
  simulator.
- `make elab`: the synthesis elaboration check of both builds (no latch, loop, undriven or
  multiply driven net).
- `make mutants`: the mutant table `dv/mutants/table.tsv` for the units whose tests pass.
- `make synth`: synthesis of both builds at the slow corner, reports in `build/synth/`.
- `make model`: the rumur protocol models (outside CI).
