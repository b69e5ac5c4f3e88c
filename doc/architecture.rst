Kapuas-BBP architecture
=======================

Kapuas-BBP tracks up to 64 GPS L1 C/A or GLONASS L1 channels and searches for new
signals at the same time. Samples arrive on their own clock, are packed into blocks of
eight and cross into the core clock domain. There a time-multiplexed correlator bank
advances every channel once per block, a loop processor closes the tracking loops in
hardware, and an FFT acquisition engine searches a 10 ms snapshot of the same stream.
Firmware configures the block over AXI4-Lite and receives measurements on a 64-bit
AXI4-Stream. The ports, registers and record formats are in the interface
specification; this document explains how the units fit together.

::

   sample domain        |  core domain
                        |
   sample_i/q -> kap_sp (capture, pack 8, async FIFO) -> block bus -+-> kap_corr <-> channel state RAM
                        |                                           |     |  ^  ^
                        |                                           |     |  |  +-- shadow slots (kap_loop scheduler)
                        |                                           |     v  +-- loop update slots
                        |                                           |   dump queue -> kap_loop -> records -> kap_host -> AXI4-Stream
                        |                                           |
                        |                                           +-> kap_acqfe -> snapshot ring -> kap_acqseq <-> kap_fft x2
   AXI4-Lite <-> kap_host (registers, staging, latch results, measurement FIFO, interrupts)
                  kap_cgen: seek engine for the scheduler, replicas for the sequencer

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - ``kap_sp``
     - capture, packing into 8-sample blocks, async FIFO, drop counting, 48-bit sample counter, era, block bus
   * - ``kap_corr``
     - one pass per block, one channel per cycle, 8 lanes: carrier and code NCOs, epoch split, E/P/L/N sums, landings, loop update application, latch capture, dumps
   * - ``kap_cgen``
     - LFSR step logic used inside the correlator, the seek engine used by the scheduler, the 2,048-sample replicas used by the sequencer
   * - ``kap_loop``
     - commit scheduler (limit checks, handoff, seek, shadow slots and pending flags), dump queue, loops, measurement records
   * - ``kap_host``
     - AXI4-Lite registers and staging, latch results, measurement FIFO and stream, interrupts
   * - ``kap_acqfe``
     - IF wipe-off, resampler to 2,048 samples per ms, 10 ms snapshot ring, per-bin rotator
   * - ``kap_fft``
     - radix-2² single-path delay feedback FFT, 2,048 and 256 points, one instance forward and one inverse
   * - ``kap_acqseq``
     - request queue, code table, code FFT, per-bin correlation, non-coherent sums, peak search, fine frequency, result queue

The shared wrappers are ``kap_ram_sp``, ``kap_ram_1r1w``, ``kap_sync_bit``,
``kap_sync_rst``, ``kap_async_fifo`` and ``kap_fifo``. Every RAM goes through one of the
two RAM wrappers, which map arrays over 4,096 bits to the ASAP7 platform's fakeram and
fakeregfile macros when ``KAP_ASAP7_MACROS`` is defined.

The pass
--------

Each block starts one pass of the correlator. A slot reads the channel's state word, its
shadow slot, its loop update slot and its pending flag, computes all eight lanes and
writes the state back before the channel comes round again. The slot pipeline is a few
stages deep, so a pass of 64 slots plus its fill fits in the 100 core cycles that a block
takes at 32 MSPS and 400 MHz.

We keep every bit that says whether a RAM word means anything (channel active, update
present, pending commit, sample loss, update expected) in reset flops. After a core
reset no RAM content is trusted, so a stale update or shadow entry can never be applied.

The code NCO and the epoch split live in the correlator rather than in the code
generator unit, because the lane phases are plain adds on the channel state and the
generator only has to supply the chip window. The chip window holds the chips from one
behind to two ahead of the prompt chip, which covers every early, prompt and late chip of
a block because a block crosses at most one chip boundary.

Commits and the in-flight window
--------------------------------

The scheduler in ``kap_loop`` owns the shadow slots, the pending flags and the commit
sequence numbers. We moved them there from the host because a commit has to be decided
in a single cycle against the channel's state: the merge table, the pending flag, the
recorded sequence number and the shadow write all change together. The host only stages
the configuration and holds the B response.

The correlator publishes the channels it is working on, from the cycle it samples a
channel's pending flag to the cycle it writes back that channel's landing. The scheduler
waits while its channel is in that window, and so does the loop processor before it
writes an update slot. This costs at most eight cycles and removes every partial overlap
between a commit and a slot. A commit is therefore either seen by a slot or decided
after it. It also settles the race in which a pending start lands while a new start or
stop for the same channel is being prepared: the new commit is judged against the
channel as it is in its decision cycle.

The pending flag clears only if the landed sequence number equals the recorded one, so a
commit decided after the correlator read the old entry stays pending for the next epoch.

Sample count, gaps and eras
---------------------------

The drop counter that travels with each block is 16 bits wide. A saturated count means
the number of lost blocks is unknown, and the core treats it like a sample-domain reset:
the era advances and nothing is added to the sample count. A start that is pending when
the era changes is dropped at its slot with START_LATE, because its ``T_start`` was
given in the old era's count.

Acquisition ownership
---------------------

Each queued acquisition request carries every setting it needs, including the IF and the
sample-rate word, captured when it is pushed. The code table stays shared, and a write to
an entry that a running or queued request uses is refused, so a search never sees a code
changed under it.

The ring freezes on a 512-sample segment boundary, so the snapshot's first sample count
comes from a small per-segment marker store instead of a search. This adds at most
0.25 ms of waiting to a search, which the cold-search figure includes.

The sequencer has no separate scan pass. The peak and the second peak are tracked while
the non-coherent sums stream past, and the three non-coherent buffers rotate as the
current bin, the best bin so far and the previous code's best bin, which firmware can
read back. The code spectrum is one two-port RAM of 4,096 words, the same bits as the
two 2,048-word halves of a double buffer.
