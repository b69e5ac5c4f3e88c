# Kapuas-BBP

Kapuas-BBP is a GNSS baseband processor IP block in Verilog-2005. It tracks up to 64
GPS L1 C/A or GLONASS L1 channels from a stream of 4-bit I/Q samples and searches for new
signals with a 2,048-point FFT acquisition engine while every channel keeps running.
Firmware configures it over AXI4-Lite and receives measurements on a 64-bit AXI4-Stream.

The BUILD register reads version 0x0100. Release 1.0 was marked before the block was
laid out unit by unit, and it now stands: `make synth` and `make pnr` pass for every
unit from a clean checkout, `make eqcheck` and `make gate-sim` pass on those netlists,
and both reduced builds meet the core clock in `make synth-builds`. The interference
mitigation front end is the first feature after that mark. Its closure is not complete,
because `make coverage` has not yet run whole on this tree, so the version field stays
at 1.0 until it is. The figures below name the make target that measured them, and the
known issues at the end list what is unmet or unfinished.

```
 clk_sample domain          |  clk_core domain (400 MHz)
                            |
 sample_i/q --> kap_sp: capture --> kap_imf: blanker, 2 notches, requantizer
                            |       |
                            |    kap_sp: pack 8, async FIFO --> block bus --+--> kap_corr (64 slots/block, 8 lanes)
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
- Interference mitigation between capture and packing, at a constant latency of 19
  samples in every mode: a pulse blanker with a fixed or adaptive threshold and blanking
  before and after each pulse, two cascaded complex adaptive notch stages (off,
  monitor, auto with engage and release hysteresis, forced) that coast over blanked
  samples, and a requantizer back to 4 bits with fixed or automatic gain. Its settings
  cross to the sample clock as one applied set, and a status bundle comes back at the
  end of each window, with interrupts for engage, release and the blanking limit.
- Build options `HAS_GLONASS` and `HAS_FINE_FREQ`; three shipped builds.

The interface specification is `doc/interface.rst`, the architecture is explained in
`doc/architecture.rst`, and `doc/design_review.rst` keeps the review findings and the
tests that cover them. Software sees the registers through `sw/kap_regs.h`.

## Using it

```
make lint          # Verilator -Wall and slang on the three builds, alone and with the checkers
make test          # unit and top-level tests on the simulator, a few runs under Verilator,
                   # and a check that a known run fails only as listed
make elab          # synthesis reads the design: no latch, loop, undriven or multiply driven net
make formal        # proofs of the FIFOs, the commit scheduler and the mitigation crossings
make mutants       # deliberate one-line faults on copies, and one fault per bound checker
make coverage      # every unit and top-level run under Verilator, line, branch and cover points
make synth         # ASAP7 synthesis at the slow corner, full block and every unit alone
make synth-builds  # the same for the two reduced builds
make pnr           # place and route of each unit alone under the stock ASAP7 flow
make eqcheck       # equivalence of each synthesized and each routed unit to its RTL
make gate-sim      # the synthesized netlist in the simulator from an unknown state
```

`make test` is the test command. CI (`.ci/run`) runs `make lint`, `make test`, `make elab`,
`make formal` and `make mutants` on a clean clone. It does not run `make coverage`,
`make synth`, `make synth-builds`, `make pnr`, `make eqcheck` or `make gate-sim`, each of
which takes longer than a CI run allows or needs the layout platform. The full block is
far past 40,000 cells, so it is synthesized and timed whole (`make synth`) but laid out
unit by unit: `make pnr` takes each of the nine units as its own top, from one
configuration (`syn/config.mk`) and one unit SDC (`syn/kap_unit.sdc`), at full size,
because none of them has a parameter that shrinks it without changing its structure.
`make coverage` runs shorter variants of five closed-loop runs, listed with their reasons
in `dv/tests/cases/verilator.list`, which keep their full length on the simulator. The
commands of the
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
| reconfiguration landing, 8 channels at 10 MSPS | latest 9,285 samples after the response in a 10,000-sample epoch; 132 records of other channels identical | one epoch, zero disturbance | `make test` (reconfig_zero_disturbance) |
| reconfiguration landing, 64 channels in closed loop at 32 MSPS | latest 31,642 samples after the response in a 32,000-sample epoch; 1,979 records of the 60 other channels identical | one epoch, zero disturbance | `make test` (reconfig_zero_disturbance_32msps) |
| commit response | at most 216 cycles | 256 cycles | `make test` (loop_unit) |
| loop processor | records at most 217 cycles apart (214.0 on average) with 64 channels dumping in one pass, at the test's loop set (EST_LOG 4, estimators every 16th dump); a set that runs the estimators more often takes more cycles per dump | 300 cycles per dump | `make test` (loop_budget_64) |
| closed loop, GPS at 10 MSPS and 45 dB-Hz, handoff 198 Hz and 0.47 chip off | carrier lock at dump 448, bit sync at dump 760, 4 navigation bits right, C/N0 44.39 dB-Hz | lock, bit sync, C/N0 within 1 dB | `make test` (gps_pull_in_45dbhz) |
| closed loop, GPS at 10 MSPS and 42 dB-Hz, handoff 158 Hz and 0.42 chip off | carrier lock at dump 416, bit sync at dump 840, 4 navigation bits right, C/N0 41.59 dB-Hz | lock, bit sync, C/N0 within 1 dB | `make test` (gps_pull_in_42dbhz) |
| retune of two locked GPS channels at 10 MSPS | 3 retunes, lock and bit sync kept, 5 navigation bits per channel, none wrong | lock, bit sync and bits continuous | `make test` (gps_retune_locked) |
| closed loop, GPS at 10 MSPS and 42 dB-Hz from a bin edge, handoff 248 Hz and 0.32 chip off, wide FLL then the typical set | carrier lock at dump 192, typical set from dump 226, bit sync at dump 420, 4 navigation bits right, C/N0 42.10 dB-Hz | lock, bit sync, C/N0 within 1 dB | `make test` (gps_pull_in_bin_edge_wide) |
| closed loop, GLONASS at 10 MSPS and 45 dB-Hz, handoff 97 Hz off | carrier lock at dump 288, bit sync at dump 520, 4 navigation bits right, C/N0 44.54 dB-Hz | lock, bit sync, C/N0 within 1 dB | `make test` (glonass_pull_in_10msps) |
| handoff from an acquisition result, GLONASS at 10 MSPS | 0.112 chip off at the start, code lock at dump 32, carrier lock at dump 32 | lock after handoff | `make test` (acq_handoff) |
| cold search, 32 codes x 29 bins x 4 ms | 7,783,886 cycles from the request with the ring valid; capture 4,000,000 cycles beside it | 9,000,000 cycles | `make test` (acq_cold_search) |
| detection at 42 dB-Hz, 64 trials at 16 MSPS with PRN, code phase, code Doppler and carrier Doppler drawn from the model's generator, default search (29 bins of 500 Hz, 4 ms, threshold 0x1CD) | 60 of 64 detected (0.938), judged on the reported Doppler with the code phase within one chip (59 of 64 also have their best bin within 300 Hz); fine frequency within 50 Hz in 60 of 64 (worst 13.4 Hz) | 0.9 and 90 % | `make test` (acq_detection_42dbhz, epidote) |
| detection spot checks, 16 trials each, same settings | 16 of 16 at 10 MSPS (worst fine error 10.9 Hz), 15 of 16 at 32 MSPS (worst 11.7 Hz) | 0.9 and 90 % | `make test` (acq_detection_42dbhz, spinel and zircon) |
| noise-only trials, 16 MSPS, same settings | 0 of 64 declared present | at most 2 of 64 | `make test` (acq_false_alarm) |
| data-bit flip inside the fine window | fine error -8.12 Hz, the model's figure | within one 15.625 Hz step | `make test` (acq_bitflip_fine) |
| ABORT | ACQ_DONE 7 cycles after an abort in a ring wait, 9 and 3,552 cycles in a wait for result-queue room, 6,060 cycles in mid-search | 10 cycles with no frame in the engines, 10,000 in every case | `make test` (acq_abort_ring_wait, acq_abort_waiting, acq_abort_queued) |
| FFT against floating point | lowest SQNR 80.4 dB, both sizes and directions | 50 dB | `make test` (fft_unit) |
| mitigation latency and reset state | output equal to the input 19 samples later, bit for bit, nothing emitted while the pipeline fills | constant `IMF_LATENCY` in every mode | `make test` (imf_passthrough) |
| mitigation against its model | every output sample and status bundle of 23 unit runs equal to the model (every mode, blanker fixed and adaptive, extremes of M and MU, applies during transfers, resets, stopped sample clock, 48 skipped windows) | bit-exact | `make test` (imf_ unit runs) |
| one CW at 15 dB JNR, 8 GPS channels at 45 dB-Hz, 16 MSPS | stage 1 engaged, zero 2.2 Hz from the jammer; C/N0 44.23 dB-Hz jammer-free, 42.17 with the notch (2.06 dB loss, 2.1 dB for an ideal notch after the ADC); mitigation off 11.68 dB-Hz, 1 of 8 channels in carrier lock | zero within 2 kHz, loss within 3 dB | `make test` (imf_cw_15db) |
| two CWs at 12 dB JNR each | both stages engaged, each on its own jammer, 46.5 and 14.4 Hz off; C/N0 44.12 to 41.54 dB-Hz (2.58 dB loss, 2.2 dB ideal) | loss within 3 dB | `make test` (imf_two_cw_12db) |
| pulses at 10 % duty and 30 dB JNR | blanked fraction 0.1022 inside 0.0998 to 0.1024; C/N0 loss 0.43 dB | loss at most 1.47 dB | `make test` (imf_pulses_10pct) |
| CW and pulses together | 329,088 blanked outputs, all zero; zero 13.5 Hz from the jammer; output power 18.55 in the 32 samples after each blanked span against 17.22 elsewhere; C/N0 41.45 dB-Hz, 8 of 8 channels locked | blanked span zero, no residual beyond the model's | `make test` (imf_cw_pulses) |
| acquisition with a CW at 15 dB JNR, 45 dB-Hz codes | 16 of 16 detected with the notch engaged; mitigation off 0 of 16, with the FFT saturated in every request | 14 of 16 | `make test` (imf_acq_cw_15db) |
| gain jump at an engage, CW at 20 dB JNR | g 35 to 54 at the engage, A16 67 in the next window | inside the band 56 to 80 within one window | `make test` (imf_gain_jump_20db) |
| wideband level step of 12 dB, adaptive blanker | blanking over 2 windows after the step, threshold 258 to 774, equal to the model | bounded release | `make test` (imf_level_step_12db) |
| apply while 64 channels track at 32 MSPS | SAMPLE_DROPS 0, every code phase continuous, 192 records equal to the model with the change at the reported output count | no sample dropped, records exact | `make test` (imf_apply_64ch_32msps) |
| mitigation crossings | no bundle taken in part, the last applied set in effect once idle, a transfer within 10 rounds of both clocks and an apply loaded within 14, proved unbounded at a 3-bit bundle | stated bound | `make formal` (imf_xfer, imf_cfg) |
| synthesis, full block, ASAP7 slow corner | 286,456 cells (85 RAM macros), 96,682.8 um2; clk_core worst slack +207.7 ps in the netlist timing (kap_loop's power sums, from the loop processor's one-hot state to the 40-bit accumulator `w_d_acc`), met by 197 ps in the layout estimate; clk_sample +940.7 ps against the 2,500 ps bound of the FIFO crossing | 400 MHz core, 32 MHz sample | `make synth` |
| synthesis, every unit alone | clk_core worst slack: kap_sp +388.7 ps, kap_imf +1,215.4, kap_cgen +320.4, kap_corr +360.8, kap_loop +105.6 (port to port, `corr_inflight_ch` to `loop_upd_wr`; its worst register path +267.7), kap_host +342.1, kap_fft +381.6, kap_acqfe +266.9, kap_acqseq +253.6; kap_imf clk_sample +2,057.2 ps, its notch recursion within one sample clock | slack >= 0 | `make synth` |
| synthesis, reduced builds | clk_core +264.7 ps without GLONASS (the fine stage's phase), 286,100 cells; +272.8 ps without the fine stage (an FFT twiddle sum), 264,014 cells; clk_sample +955.3 and +982.8 ps | slack >= 0 | `make synth-builds` |
| layout, kap_sp alone | setup +950.1 ps at WC and +1,227.6 at BC, hold +30.2 ps at WC and +19.5 at BC (TNS 0 in all four), 843 um2 at 45.0 %, 5,798 instances, no macros, 0 violations, every net routed | every net routed, 0 violations, setup and hold >= 0 at WC and at BC | `make pnr` |
| layout, kap_imf alone | setup +1,061.8 ps at WC and +1,224.1 at BC, hold +42.9 ps at WC and +20.0 at BC, 3,816 um2 at 42.9 %, 28,758 instances, no macros, 0 violations, every net routed | same | `make pnr` |
| layout, kap_cgen alone | setup +994.3 ps at WC and +1,213.0 at BC, hold +43.0 ps at WC and +19.5 at BC, 885 um2 at 42.8 %, 6,500 instances, no macros, 0 violations, every net routed | same | `make pnr` |
| layout, kap_corr alone | setup +320.2 ps at WC and +358.7 at BC, hold +42.6 ps at WC and +13.5 at BC, 8,609 um2 at 40.4 %, 42,911 instances, 11 macros, 0 violations, every net routed | same | `make pnr` |
| layout, kap_loop alone | setup +43.1 ps at WC and +227.0 at BC, hold +31.9 ps at WC and +12.0 at BC, 11,182 um2 at 28.5 %, 35,904 instances, 23 macros, 0 violations, every net routed | same | `make pnr` |
| layout, kap_host alone | setup +250.3 ps at WC and +863.8 at BC, hold +53.2 ps at WC and +20.2 at BC, 4,482 um2 at 37.8 %, 21,958 instances, 7 macros, 0 violations, every net routed | same | `make pnr` |
| layout, kap_fft alone, full size (55,478 cells) | setup +689.5 ps at WC and +1,100.8 at BC, hold +55.9 ps at WC and +13.2 at BC, 16,651 um2 at 36.9 %, 65,099 instances, 7 macros, 0 violations, every net routed | same | `make pnr` |
| layout, kap_acqfe alone | setup +177.5 ps at WC and +284.5 at BC, hold +59.5 ps at WC and +16.5 at BC, 17,681 um2 at 36.1 %, 25,816 instances, 20 macros, 0 violations, every net routed | same | `make pnr` |
| layout, kap_acqseq alone, full size (167,737 cells) | setup +31.5 ps at WC and +221.1 at BC, hold +44.7 ps at WC and +11.6 at BC, 57,716 um2 at 26.4 %, 203,585 instances, 24 macros, 0 violations, every net routed | same | `make pnr` |
| equivalence of the synthesized netlists to the RTL | all nine units equivalent (exit 0, 3 s to 279 s), the full block equivalent from its named resets (exit 0, 761 s) | every unit | `make eqcheck` |
| equivalence of the routed unit netlists to the RTL | all nine units equivalent (exit 0, 3 s to 272 s) | every unit | `make eqcheck` |
| synthesized netlist from an unknown state | every control output known for 400 core cycles after reset on the 286,456-cell netlist of `make synth`, and a copy with irq cut off fails the check; start_across_sample_reset on a 4-channel netlist passes with 5 records bit-exact to the model (939 s beside other work) | all known, records bit-exact | `make gate-sim` |
| line and branch coverage of the RTL | not yet measured on this tree in one run; release 1.0 had 99.5 % of lines and 98.3 % of branches from 74 of 80 runs spread over several runner calls | 90 % per unit, every cover point hit | `make coverage` |
| Verilator build of a top-level coverage model | 429 to 615 s each, one compile job each, four models built at once beside other work at a load of about 19 on 8 cores, in a run of `make coverage` at JOBS=4 that did not finish | about 5 minutes | `make coverage` (its builds) |
| mutants | 54 deliberate test bugs: 49 killed, 4 proved equivalent by eqy (each proof fails on its control fault), 1 waived; 53 of 53 checker faults fire their checker | every row killed or proved, at most 2 waived | `make mutants` |

## Known issues

Each line is a failing test, a missed target, a check not yet in CI or a step not yet
done, with its reason.

- `syn/macro_pin_tracks.tcl` still slides every macro whose pins sit on one edge by
  less than half a track after macro placement, so that each pin sits on a track of the
  layer above. The congestion itself is mended by pin-side halos sized from each macro's
  pin count (`syn/macro_halos.tcl`), but without the slide the via pads of the register
  files run past their pins. It was not tried without the slide on the single-port
  macros.
- `gps_pull_in_bin_edge` fails and is listed as known. From a handoff 235 to 250 Hz off
  (the edge of a 500 Hz bin, as a search without the fine stage can hand over), the
  interface specification's typical loop parameters at 10 MSPS do not hold the narrow
  FLL inside its 250 Hz range, and the carrier runs off to 280 Hz. Model and design agree
  record for record. The list accepts this failure of the pull-in checks alone (lock,
  bit sync, navigation bits, C/N0, and the final frequency and code offset), so a model
  or scoreboard error, an assertion or a time-out still fails `make test`. The
  specification's procedure for a bin edge (wide FLL with a faster
  shift, then the typical set once carrier lock has held over two estimator periods)
  pulls in from there, as `gps_pull_in_bin_edge_wide` shows at 42 dB-Hz. The coverage
  list runs `gps_pull_in_bin_edge_short`, the same start stopped after 400 code periods,
  which fails the same way and is listed as known there on the same terms.
- The detection trials count a trial as detected on the Doppler its result reports, the
  fine one when the fine stage ran. Judged on the coarse best bin alone,
  `acq_detection_42dbhz` has 59 of 64 within 300 Hz at 16 MSPS (epidote, 0.922), 15 of 16
  at 10 MSPS and 15 of 16 at 32 MSPS. The test prints both counts.
- The full-block equivalence proof passes only with its resets named, so it holds from
  the end of reset. With two clocks the checker does not look at glitches or crossings
  in kap_sp, kap_imf or the block. The mitigation crossings are proved instead by
  `make formal`, which assumes the specified clock ratio (the core clock rises between
  any two sample clock edges, and a sample-side reset lasts at least three core clock
  edges); with a sample clock faster than the core the proof finds an apply that is lost
  after a sample reset.
- `make gate-sim` runs `start_across_sample_reset` (300,000 core cycles) and not
  `one_channel` (985,000), because the simulator reaches only a few hundred core cycles
  per second on the netlist. `one_channel` can be run there with
  `GATE_TEST=one_channel GATE_SEED=ash GATE_TIMEOUT=3600`.
- The loop checker's cover point `c_back_to_back` cannot be hit: the record writer starts
  a record only from idle, so a record's first beat comes at least two cycles after the
  previous record's last. It is excluded with that reason.
- Mutant M033 (the fine stage's dump-valid reset value) is waived: it only acts if the
  fine stage starts within three cycles of reset, which the sequencer cannot do, and its
  equivalence proof did not finish. M032's proof masks the capture's data outputs while
  their valid is low, which relies on the ring ignoring data without valid.
- The crossing constraints use `set_max_delay -ignore_clock_latency`, because neither
  timer takes `-datapath_only`.
- A notch zero that reaches the unit circle while its mean update points outwards stops
  moving, because the bound rejects every step that leaves the circle, tangential part
  included. A jammer that drifts while the zero sits on the circle is then not followed.
  The performance tests acquire with a small M and step M up, as the specification
  advises, and a drifting jammer is not tested.
- The results of an acquisition request that saturated the FFT are not specified to the
  bit, so `imf_acq_cw_15db` reports its mitigation-off trials (0 of 16, FFT_SAT in every
  request) without the model comparison. The acquisition model has no saturation rule.
- `make coverage` has not yet finished in one run on this tree, so the coverage figures
  of the block, of kap_imf and of its cover points are not measured yet. A run started
  at JOBS=4 beside other work did not finish: under Verilator with coverage the
  interference performance runs take about ten times their simulator time
  (`imf_acq_cw_15db` 981 s, `imf_cw_pulses` 1,081 s, `imf_two_cw_12db` 3,251 s), and
  `imf_cw_15db` hit its 3,600 s limit. They need shorter variants in the coverage list,
  as the long closed-loop runs have. The measured durations of the other runs give about
  36 minutes at JOBS=8 without them.
- At a release in auto mode the gain jumps by the power ratio of the release window,
  which with the jammer gone is close to 0 dB, so the gain does not return to where it
  was before the engage and recovers at one step per window.
- No unit or top-level test freezes the snapshot ring after it has wrapped, so the
  running power total (`ACQ_SNAP_POWER`), which takes off the power of the segment that
  each close replaces, in two halves with a borrow between them, is checked only while
  the segments it takes off are still empty (the first 40 after the ring starts).
  Planted faults in that borrow and in the carry of the add that follows were caught by
  no run of `make test`.
- The top-level checker follows records that the measurement FIFO drops, but not
  dumps that the dump queue drops (DUMP_DROPS). A run with dump drops would make its
  record properties fire on the next record of that channel. No top-level test drops a
  dump, because placing those losses in stream order needs marks along the dump queue
  as well.
