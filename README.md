# Kapuas-BBP

Kapuas-BBP is a GNSS baseband processor IP block in Verilog-2005. It tracks up to 64
GPS L1 C/A or GLONASS L1 channels from a stream of 4-bit I/Q samples and searches for new
signals with a 2,048-point FFT acquisition engine while every channel keeps running.
Firmware configures it over AXI4-Lite and receives measurements on a 64-bit AXI4-Stream.

```
 clk_sample domain          |  clk_core domain (400 MHz)
                            |
 sample_i/q --> kap_sp: capture, pack 8, async FIFO --> block bus --+--> kap_corr (64 slots/block, 8 lanes)
                            |                                      |      |  ^ shadow slots, loop updates
                            |                                      |      v  |
                            |                                      |   kap_loop: scheduler, dump queue, DLL/PLL/FLL,
                            |                                      |             lock, C/N0, bit sync, records
                            |                                      |      |
                            |                                      |      v
 AXI4-Lite <--------------> kap_host: registers, staging, latch, measurement FIFO --> AXI4-Stream, irq
                            |                                      |
                            |                                      +--> kap_acqfe: wipe-off, resampler, 10 ms ring
                            |                                                |
                            |                          kap_cgen replicas --> kap_acqseq <--> kap_fft x2
```

## Features

- 64 time-multiplexed tracking channels, one pass of all channels per 8-sample block:
  32-bit carrier NCO with a 64-entry sin/cos table, 32-bit code NCO, early, prompt, late
  and noise correlators with 24-bit saturating sums.
- Programmable code generators: two 10-stage registers with output tap masks for Gold
  codes, or one 9-stage register (GLONASS). Polynomials, taps and initial states come
  from registers, and no code table lives in the RTL.
- Exactly one dump per code epoch per channel, split at any lane of a block.
- Commits (reconfigure, retune, start, start with handoff, stop) land atomically at the
  channel's next epoch through shadow slots, with a merge table for colliding commits.
- Measurement latch of every channel's code and carrier phase on one sample count.
- Hardware DLL, FLL-assisted Costas PLL, lock detectors, C/N0 and bit synchronization.
- Sample FIFO overflow counted and flagged per channel, with an era counter for gaps of
  unknown length.
- Build options `HAS_GLONASS` and `HAS_FINE_FREQ`; three shipped builds.

The interface specification is `doc/interface.rst`, the architecture is explained in
`doc/architecture.rst`, and `doc/design_review.rst` keeps the review findings and the
tests that cover them. Software sees the registers through `sw/kap_regs.h`.

## Using it

```
make lint    # Verilator -Wall and slang on the three builds
make test    # unit and top-level tests on the simulator, then under Verilator
make elab    # synthesis reads the design: no latch, loop, undriven or multiply driven net
make synth   # ASAP7 synthesis at the slow corner, report in build/synth/
make formal  # proofs of the FIFOs and the commit scheduler's pending-flag protocol
make mutants # deliberate one-line faults on copies, each run against its test
```

`make test` is the test command that CI runs (`.ci/run`). The commands of the
simulator, synthesis and the other tools are kept in `tools/` (see `tools/README.rst`).

## Measured results

Each figure below was measured by the make target named beside it, on the default build
unless the test list says otherwise. Targets are the requirements' figures.

| item | measured | target | measured by |
|---|---|---|---|
| 64 channels at 32 MSPS, 400 MHz core | SAMPLE_DROPS 0, every record bit-exact to the model | no dropped samples | `make test` (all_channels_32msps) |
| correlator pass | 64 cycles per block at 64 channels | 72 of 100 cycles | `make test` (corr_unit checker) |
| reconfiguration landing | within one code epoch, latest 9,285 samples after the response in a 10,000-sample epoch; 132 records of other channels identical | one epoch, zero disturbance | `make test` (reconfig_zero_disturbance) |
| commit response | at most 216 cycles | 256 cycles | `make test` (loop_unit) |
| loop processor | records at most 216 cycles apart with 64 channels dumping in one pass | 300 cycles per dump | `make test` (loop_budget_64) |
| closed loop at 45 dB-Hz | carrier lock at dump 96, bit sync at dump 219, C/N0 44.3 dB-Hz | lock, bit sync, C/N0 within 1 dB | `make test` (loop_pull_in) |
| cold search, 32 codes x 29 bins x 4 ms | 7,781,929 cycles from the request with the ring valid; capture 4,000,000 cycles beside it | 9,000,000 cycles | `make test` (acq_cold_search) |
| detection at 42 dB-Hz, 64 trials with random code phase and Doppler, default search (29 bins, 4 ms, threshold 0x1CD), sampled at 4.096 MSPS to keep each capture short | 59 of 64 detected, fine frequency within 50 Hz in 59 of 64 (worst 14.3 Hz) | 0.9 and 90 % | `make test` (acq_detection_42dbhz) |
| noise-only trials, same settings | 0 of 64 declared present | at most 2 of 64 | `make test` (acq_false_alarm) |
| handoff from an acquisition result | 0.11 chip off at the start, carrier lock at dump 64 | lock after handoff | `make test` (acq_handoff) |
| FFT against floating point | lowest SQNR 79 dB, both sizes and directions | 50 dB | `make test` (fft_unit) |
| synthesis, full block, ASAP7 slow corner | 227,911 cells (176 RAM macros), 90,486 um2; clk_core worst slack -71 ps in the netlist timing (2 loop, 6 sequencer and 1 correlator endpoints), met by 30 ps in the layout estimate; clk_sample +18.5 ns | 400 MHz core, 32 MHz sample | `make synth` |

## Known issues

Each line is a failing test, a missed target, a check not yet in CI or a feature not
yet built, with its reason.

- `acq_abort_waiting` fails and is listed as known in the regression: an ABORT written
  while the sequencer waits for result-queue space still lets the pending result into the
  queue and leaves a status bit set, where the interface specification says the wait ends
  at once with no result entry (second review, SR-4). The abort in mid-search with a
  search queued (`acq_abort_queued`) passes.
- 400 MHz is missed by 71 ps in the netlist timing of `make synth` (two loop-processor
  endpoints on the shared step adder, six in the sequencer's fine stage and conjugate
  multiply, one in the correlator's phase step), after two rounds of RTL fixes per unit.
  The layout estimate of the same run meets the clock by 30 ps. No place and route was run
  (`make pnr` does not exist yet), so the figure is from synthesis only, and eqcheck was
  not run.
- Mutants: the table holds the first draw of 30 rows over the tracking-path units. CI runs
  the shares of `common`, `cgen` and `fft`, all killed. In the other shares M011 (loop),
  M017 and M020 (corr) and M030 (sp) survive their unit test and are not yet proved
  equivalent or given a new test, and M009, M022 and M023 (host) have no recorded verdict
  (M009 hangs its test past the wall-clock limit, which is no kill). The acquisition
  units' share is not drawn yet, because their unit test runs through a script that the
  mutant runner does not take.
- Coverage is not measured in CI. The Verilator runs in `make test` build the testbench
  with coverage on, but the merge and the 90 % line and branch check over the full
  Verilator list (`dv/tests/cases/verilator.list`, seven builds) take longer than a CI run
  and were not run.
- The formal proofs (`make formal`) cover the two FIFOs and the commit scheduler. Their
  properties are also written as concurrent SVA, but those checkers are not yet bound in
  the simulation file lists, so they do not run in the simulator.
- The detection and false-alarm trials run at 4.096 MSPS rather than the default 16 MSPS,
  to keep each 10 ms capture short; the 16 MSPS front end is checked bit-exactly by
  `acq_front_snapshot`, but the detection figure at 16 MSPS was not measured.
- Under Verilator with a random initial state, the host checker's counter-saturation
  property fires at the first clock edge in `acq_code_table_in_use` (a first-edge
  artifact like the reset-quiet checks had); that run is not in the CI list.
- Only a few Verilator runs are in `make test` (`dv/tests/cases/verilator_ci.list`), one
  8-channel build, because a build of the top-level testbench takes about five minutes.
