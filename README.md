# Kapuas-BBP

Kapuas-BBP is a GNSS baseband processor IP block in Verilog-2005. It tracks up to 64
GPS L1 C/A or GLONASS L1 channels from a stream of 4-bit I/Q samples and searches for new
signals with a 2,048-point FFT acquisition engine while every channel keeps running.
Firmware configures it over AXI4-Lite and receives measurements on a 64-bit AXI4-Stream.

This is release 1.0, and the BUILD register reads version 0x0100. The figures below were
re-run for it from a clean clone, except the coverage figures, and the known issues at
the end list what is unmet or unfinished.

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
- FFT acquisition beside tracking: a 10 ms snapshot ring at 2,048 samples per ms,
  forward and inverse radix-2^2 engines with one frame every 2,048 cycles, up to 32
  codes by 29 Doppler bins with non-coherent sums, a peak-to-second-peak ratio test, a
  code-stripped 256-point fine-frequency stage, a 4-entry request queue with ABORT and a
  32-entry result queue. A result can start a channel through hardware handoff.
- Build options `HAS_GLONASS` and `HAS_FINE_FREQ`; three shipped builds.

The interface specification is `doc/interface.rst`, the architecture is explained in
`doc/architecture.rst`, and `doc/design_review.rst` keeps the review findings and the
tests that cover them. Software sees the registers through `sw/kap_regs.h`.

## Using it

```
make lint          # Verilator -Wall and slang on the three builds
make test          # unit and top-level tests on the simulator, a few runs under Verilator
make elab          # synthesis reads the design: no latch, loop, undriven or multiply driven net
make formal        # proofs of the FIFOs and the commit scheduler's pending-flag protocol
make mutants       # deliberate one-line faults on copies, and one fault per bound checker
make coverage      # every unit and top-level run under Verilator, line, branch and cover points
make synth         # ASAP7 synthesis at the slow corner, full block and every unit alone
make synth-builds  # the same for the two reduced builds
make pnr           # place and route of the full block under the stock ASAP7 flow
make eqcheck       # equivalence of each synthesized unit to its RTL
make gate-sim      # the synthesized netlist in the simulator from an unknown state
```

`make test` is the test command. CI (`.ci/run`) runs `make lint`, `make test`, `make elab`,
`make formal` and `make mutants` on a clean clone. It does not run `make coverage`,
`make synth`, `make synth-builds`, `make pnr`, `make eqcheck` or `make gate-sim`, each of
which takes longer than a CI run allows or needs the layout platform. The commands of the
simulator, synthesis, the router and the equivalence checker are kept in `tools/` (see
`tools/README.rst`).

## Measured results

Each figure below was measured by the make target named beside it, on the default build
unless the test list says otherwise. Targets are the requirements' figures. The
closed-loop and acquisition runs use sample rates inside the specified 10 to 32 MSPS
unless the row says otherwise.

| item | measured | target | measured by |
|---|---|---|---|
| 64 channels at 32 MSPS, 400 MHz core | SAMPLE_DROPS 0, every record bit-exact to the model | no dropped samples | `make test` (all_channels_32msps) |
| correlator pass | 64 cycles per block at 64 channels | 72 of 100 cycles | `make test` (corr_unit checker) |
| reconfiguration landing, 8 channels at 16 MSPS | latest 9,285 samples after the response in a 10,000-sample epoch; 132 records of other channels identical | one epoch, zero disturbance | `make test` (reconfig_zero_disturbance) |
| reconfiguration landing, 64 channels in closed loop at 32 MSPS | latest 31,644 samples after the response in a 32,000-sample epoch; 1,979 records of the 60 other channels identical | one epoch, zero disturbance | `make test` (reconfig_zero_disturbance_32msps) |
| commit response | at most 216 cycles | 256 cycles | `make test` (loop_unit) |
| loop processor | records at most 217 cycles apart (214.0 on average) with 64 channels dumping in one pass | 300 cycles per dump | `make test` (loop_budget_64) |
| closed loop, GPS at 10 MSPS and 45 dB-Hz, handoff 198 Hz and 0.47 chip off | carrier lock at dump 448, bit sync at dump 760, 4 navigation bits right, C/N0 44.39 dB-Hz | lock, bit sync, C/N0 within 1 dB | `make test` (gps_pull_in_45dbhz) |
| closed loop, GPS at 10 MSPS and 42 dB-Hz, handoff 158 Hz and 0.42 chip off | carrier lock at dump 416, bit sync at dump 840, 4 navigation bits right, C/N0 41.59 dB-Hz | lock, bit sync, C/N0 within 1 dB | `make test` (gps_pull_in_42dbhz) |
| retune of two locked GPS channels at 10 MSPS | 3 retunes, lock and bit sync kept, 5 navigation bits per channel, none wrong | lock, bit sync and bits continuous | `make test` (gps_retune_locked) |
| closed loop, GPS at 10 MSPS and 42 dB-Hz from a bin edge, handoff 248 Hz and 0.32 chip off, wide FLL then the typical set | carrier lock at dump 192, typical set from dump 226, bit sync at dump 420, 4 navigation bits right, C/N0 42.10 dB-Hz | lock, bit sync, C/N0 within 1 dB | `make test` (gps_pull_in_bin_edge_wide) |
| closed loop, GLONASS at 10 MSPS and 45 dB-Hz, handoff 97 Hz off | carrier lock at dump 288, bit sync at dump 520, 4 navigation bits right, C/N0 44.54 dB-Hz | lock, bit sync, C/N0 within 1 dB | `make test` (glonass_pull_in_10msps) |
| handoff from an acquisition result | 0.112 chip off at the start, code lock at dump 32, carrier lock at dump 64 | lock after handoff | `make test` (acq_handoff) |
| cold search, 32 codes x 29 bins x 4 ms | 7,783,786 cycles from the request with the ring valid; capture 4,000,000 cycles beside it | 9,000,000 cycles | `make test` (acq_cold_search) |
| detection at 42 dB-Hz, 64 trials at 16 MSPS with random code phase, code Doppler and carrier Doppler, default search (29 bins of 500 Hz, 4 ms, threshold 0x1CD) | 61 of 64 detected (0.953), judged on the reported Doppler with the code phase within one chip (56 of 64 also have their best bin within 300 Hz); fine frequency within 50 Hz in 61 of 64 (worst 20.5 Hz) | 0.9 and 90 % | `make test` (acq_detection_42dbhz, epidote) |
| detection spot checks, 16 trials each, same settings | 16 of 16 at 10 MSPS (worst fine error 18.5 Hz), 15 of 16 at 32 MSPS (worst 10.9 Hz) | 0.9 and 90 % | `make test` (acq_detection_42dbhz, spinel and zircon) |
| noise-only trials, 16 MSPS, same settings | 1 of 64 declared present | at most 2 of 64 | `make test` (acq_false_alarm) |
| data-bit flip inside the fine window | fine error -8.12 Hz, the model's figure | within one 15.625 Hz step | `make test` (acq_bitflip_fine) |
| ABORT | ACQ_DONE 7 cycles after an abort in a ring wait, 9 and 3,549 cycles in a wait for result-queue room, 6,020 cycles in mid-search | 10 cycles with no frame in the engines, 10,000 in every case | `make test` (acq_abort_ring_wait, acq_abort_waiting, acq_abort_queued) |
| FFT against floating point | lowest SQNR 80.4 dB, both sizes and directions | 50 dB | `make test` (fft_unit) |
| synthesis, full block, ASAP7 slow corner | 233,983 cells (176 RAM macros), 91,303 um2; clk_core worst slack +23.5 ps in the netlist timing (the loop's DLL divider input), met by 43 ps in the layout estimate; clk_sample +644 ps against the 2,500 ps bound of the FIFO crossing | 400 MHz core, 32 MHz sample | `make synth` |
| synthesis, every unit alone | clk_core worst slack: kap_sp +0.5 ps, kap_cgen +320.4, kap_corr +358.1, kap_loop +7.9, kap_host +64.4, kap_fft +394.1, kap_acqfe +126.7, kap_acqseq +99.9 | slack >= 0 | `make synth` |
| synthesis, reduced builds | clk_core +8.1 ps without GLONASS (met by 144 ps in the layout estimate), +75.1 ps without the fine stage | slack >= 0 | `make synth-builds` |
| layout, full block at 400 MHz, ASAP7 | 40 % utilization, the 233,983-cell netlist of `make synth` with 176 macros, detailed route complete with 202 router violations (269 and 14,939 in the two earlier attempts); after global route worst setup +359.5 ps at WC and hold +4.0 ps at BC; no final reports (see known issues) | 0 violations, setup >= 0 at WC, hold >= 0 at BC | `make pnr` |
| equivalence of the synthesized netlists to the RTL | all eight units equivalent (exit 0), the full block equivalent from its named resets (exit 0, 588 s) | every unit | `make eqcheck` |
| synthesized netlist from an unknown state | every control output known for 400 core cycles after reset, and a copy with irq cut off fails the check; start_across_sample_reset on a 4-channel netlist passes with 5 records bit-exact to the model | all known, records bit-exact | `make gate-sim` |
| line and branch coverage of the RTL | 99.5 % of lines and 98.3 % of branches over the block; every unit at 98.9 % of lines and 96.2 % of branches or more; all 23 requirement cover points and every checker cover point of that tree hit, but one that cannot be reached; 74 of 80 runs, on the tree before the release (see known issues) | 90 % per unit, every cover point hit | `make coverage` |
| Verilator build of a top-level coverage model | 229 s at 4 channels, 231 s at 8 and 274 s at 64, one compile job each, at a load of about 10 on 8 cores | about 5 minutes | `make coverage` (its builds) |
| mutants | 42 deliberate test bugs: 37 killed, 4 proved equivalent by eqy (each proof fails on its control fault), 1 waived; 32 of 32 checker faults fire their checker | every row killed or proved, at most 2 waived | `make mutants` |

## Known issues

Each line is a failing test, a missed target, a check not yet in CI or a step not yet
done, with its reason.

- `gps_pull_in_bin_edge` fails and is listed as known. From a handoff 235 to 250 Hz off
  (the edge of a 500 Hz bin, as a search without the fine stage can hand over), the
  interface specification's typical loop parameters at 10 MSPS do not hold the narrow
  FLL inside its 250 Hz range, and the carrier runs off to 280 Hz. Model and design agree
  record for record. The specification's procedure for a bin edge (wide FLL with a faster
  shift, then the typical set once carrier lock has held over two estimator periods)
  pulls in from there, as `gps_pull_in_bin_edge_wide` shows at 42 dB-Hz.
- The detection trials count a trial as detected on the Doppler its result reports, the
  fine one when the fine stage ran. Judged on the coarse best bin alone, as before,
  `acq_detection_42dbhz` (epidote) has 56 of 64 within 300 Hz, below 0.9. The test
  prints both counts.
- `make pnr` misses its target after two attempts. Detailed route ends with violations:
  14,939 in the first attempt, mostly M4 spacing at the pins of the fakeregfile_128x64
  macros, which the pin-edge alignment removed, then 269 in the second, and 202 in the
  re-run on the release netlist, 192 of them on M5, V4 and V5. In the second attempt
  these sat at the pin columns of the same macros, where the router reports more nets
  than tracks. Extraction then stops at the places where two nets touch (18 in the
  re-run), so the flow writes no final reports, and the setup and hold figures are from
  global route. The next step is wider channels at the register-file
  pin edges.
- The full-block equivalence proof passes only with its resets named, so it holds from
  the end of reset. With two clocks the checker does not look at glitches or crossings
  in kap_sp or the block.
- `make gate-sim` runs `start_across_sample_reset` (300,000 core cycles) and not
  `one_channel` (985,000), because the simulator reaches only a few hundred core cycles
  per second on the netlist. `one_channel` can be run there with
  `GATE_TEST=one_channel GATE_SEED=ash GATE_TIMEOUT=3600`.
- `make coverage` has not finished every run in one go on a loaded machine. The figures
  come from its runs on the tree before this release's testbench changes (the RTL then
  differed only in the version field), spread over several runner instances in parallel
  and merged by its report: 74 of 80 runs left data. `glonass_pull_in_10msps` and
  `gps_retune_locked` hit the 3,600 s limit under Verilator, `gps_pull_in_45dbhz`,
  `gps_pull_in_42dbhz` and `gps_pull_in_bin_edge` were stopped unfinished, and
  `host_unit` (cedar) failed on a testbench flaw since fixed. On the release tree,
  `host_unit` (cedar) and `gps_pull_in_bin_edge_wide` (3,485 s) pass under Verilator with
  coverage, and the other five closed-loop runs had not finished (three of them after 70
  minutes, two after 35). The runner takes the unit models last, after every top-level
  run.
- `acq_detection_42dbhz` (zircon, 32 MSPS) fails under Verilator only and is listed as
  known there: the trials shuffle their PRNs with the simulator's own random stream, so
  Verilator runs another trial set, and 14 of 16 are detected, every result matching the
  model. On the simulator the same seed detects 15 of 16.
- The loop checker's cover point `c_back_to_back` cannot be hit: the record writer starts
  a record only from idle, so a record's first beat comes at least two cycles after the
  previous record's last. It is excluded with that reason.
- Mutant M033 (the fine stage's dump-valid reset value) is waived: it only acts if the
  fine stage starts within three cycles of reset, which the sequencer cannot do, and its
  equivalence proof did not finish. M032's proof masks the capture's data outputs while
  their valid is low, which relies on the ring ignoring data without valid.
- Three acquisition tests (`acq_result_queue_full`, `acq_request_queue_full`,
  `acq_code_table_in_use`) and three closed-loop runs (`loop_pull_in`, `retune_locked`,
  `loop_budget_64`) still run at 4.096 or 5 MSPS, outside the specified range, as the
  regression list says. Their checks do not depend on the sample rate.
- The crossing constraints use `set_max_delay -ignore_clock_latency`, because neither
  timer takes `-datapath_only`.
- kap_loop built alone keeps 12 endpoints within 50 ps of the clock (worst +7.9 ps), and
  kap_sp alone +0.5 ps. Both meet the clock, with little margin for layout.
- Release 1.0 is marked with the layout target unmet and the coverage run unfinished, as
  above. The acquisition checker's newest cover point (`c_abort_result_held`) has not
  been through a coverage run.
