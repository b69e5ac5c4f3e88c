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
make mutants # deliberate one-line faults on copies, each run against its test
```

`make test` is the test command that CI runs (`.ci/run`). The commands of the
simulator, synthesis and the other tools are kept in `tools/` (see `tools/README.rst`).

## Measured results

RESULTS

## Known issues

KNOWN
