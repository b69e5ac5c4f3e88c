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
   * - ``kap_imf``
     - interference mitigation between capture and packing: blanker, two notch stages, requantizer, output select, configuration and status crossings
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

The shared wrappers are ``kap_ram_sp``, ``kap_ram_1r1w``, ``kap_ram_rows``,
``kap_sync_bit``, ``kap_sync_rst``, ``kap_async_fifo`` and ``kap_fifo``. Every RAM goes
through one of the three RAM wrappers, which map arrays over 4,096 bits to the ASAP7
platform's fakeram and fakeregfile macros when ``KAP_ASAP7_MACROS`` is defined.

RAMs
----

The channel stores, the dump queue, the measurement FIFO, the latch results and the
result queue are two-port RAMs (``kap_ram_1r1w``) on the platform's register files, and
the snapshot ring and the loop state are single-port RAMs (``kap_ram_sp``). The largest
register file holds 128 words, so the acquisition stores would take many of them: the
non-coherent buffers and the code spectrum alone came to 80, and the FFT delay lines to
30 more, which left kap_acqseq with more nets than tracks at their pin columns.

Those stores are read and written in a fixed order, so they use ``kap_ram_rows``
instead: a single-port RAM that keeps several words in each row. The first words of a
row are held in flops and the last one writes the whole row. A read of a row's first
word fetches the row, and the other words come from a copy of it, so a stream still
moves one word in and one word out per cycle with one cycle of read latency. The RAM has
one port, so a row fetch must never fall in the cycle of a row write on the same RAM,
which means that a stream's write must not trail its read by a multiple of the words per
row. The ``kap_ram_rows`` checker asserts this on every instance.

.. list-table::
   :header-rows: 1
   :widths: 28 18 14 40

   * - store
     - words
     - words per row
     - access
   * - non-coherent buffers, three
     - 2,048 × 32 bits each
     - 8
     - the running sums are fetched at s0 and written back at s4, four sums later; the host reads the published buffer with a fetch per read
   * - code spectrum, two buffers
     - 2,048 × 32 bits each
     - 8
     - a code frame writes one buffer while correlation frames read the other, in the forward engine's output order
   * - FFT delay lines of 128 words and more
     - 128 to 1,024 × 42 bits
     - 6
     - written and read every cycle through slot counters of their own

Each non-coherent buffer and each spectrum buffer is one fakeram7_256x256. The sums stay
in the order in which the inverse engine delivers them, which is the code phase order, so
the host's read address is the row and word directly. The forward engine delivers both
code and correlation frames in bit-reversed order, so the spectrum is kept in arrival
order, the bit reverse of the frequency index. The host reads only the published
buffer, which no stream role holds, and a read while no buffer is published touches no
RAM.

A delay line of ``D`` words keeps ``ceil(D/6)`` rows, and its read runs ``D - 2`` slots
behind its write, which with the RAM read and the read register gives a delay of exactly
``D``. Fetches then fall where the write slot is ``D - 2`` modulo 6, and row writes where
it is 5, so they never meet while ``D - 1`` is not a multiple of 6, which holds for 128,
256, 512 and 1,024. After a reset a line reads nothing until its read slot reaches a row
boundary, because the words before it are not line data. Lines of 64 words and less stay
in flops. Each engine has seven macros: a fakeram7_256x256 for 1,024 words, four
fakeram7_128x64 side by side for 512, and a fakeram7_64x256 each for 256 and 128.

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

Interference mitigation
-----------------------

``kap_imf`` sits in the sample domain between the capture register of ``kap_sp`` and
its packing. The capture register leaves ``kap_sp`` on ``sp_cap_valid``, ``sp_cap_i``
and ``sp_cap_q``, and the mitigated samples come back on ``imf_valid``, ``imf_i`` and
``imf_q`` 19 valid samples later. The registers live in the host, so the unit has two
crossings of its own: the applied configuration goes from the core to the sample side,
and a status bundle comes back at each window end.

Both crossings are instances of ``kap_imf_xfer``, a four-phase request and acknowledge
in which only the request and the acknowledge pass through a ``kap_sync_bit``. The
bundle flops are loaded only when the crossing is idle and hold until the acknowledge
has come back and fallen again, so the destination always reads a settled bundle and
the bundle itself is never synchronized. The constraints bound the path from the bundle
flops to the destination clock to one destination period (one sample period for the
configuration, one core period for the status), which is less than the two flops the
request has to pass. The bundle flops have no reset, because a reset of one side in
mid-transfer must not hand the other side a half-cleared bundle. One configuration
transfer takes about four sample clocks and four core clocks, plus the wait for the
valid sample at which the sample side loads it.

``kap_imf_cfg_core`` keeps a single flag for an apply that has not been sent. It sends
whenever the crossing is idle and either that flag is set or the sample side's loaded
level, synchronized to the core clock, is low. After a reset of the sample side the
applied set therefore goes out again by itself, and after a core reset the register
reset values go out with sequence number 0. The bundle is taken from the applied set at
the moment of the send, so of several applies written during one transfer only the last
is sent. The status crossing runs the other way. The core takes each bundle in the cycle
it sees the request and keeps it as the live status (``imf_stat``), with a one-cycle
``imf_stat_valid``.

In the host, ``kap_host_imf`` holds the nine configuration registers, the applied set
and the read copy of the status. The register block asks it whether a write's address
is listed and its value in range, and refuses the write with SLVERR otherwise, so an
out-of-range value never reaches a register. A write of IMF_APPLY copies the registers
and the next sequence number into the applied set and pulses ``host_imf_apply`` in the
following cycle. BUSY in IMF_APPLY_STATUS stays high from that pulse until the transfer
has finished and the sample side reports loaded. A read of IMF_STAT_WINDOW samples the
live status into the read copy in the same cycle in which it samples the word it
returns, so the window count read always matches the copy. The interrupt bits
IMF_ENGAGE, IMF_RELEASE and IMF_BLANK_LIMIT are set from the events of each bundle in
its arrival cycle.

For example, firmware that turns on stage 1 writes IMF_N1_CFG, IMF_N1_Z and IMF_CTRL,
then IMF_APPLY, and polls IMF_APPLY_STATUS until BUSY is low. The first status bundle
after that carries the new sequence number in IMF_STAT_APPLY and the output count of
the load step in IMF_STAT_APPLY_COUNT.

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
read back. The code spectrum is double-buffered, one buffer per code, and the code FFT
runs at most one code ahead, so no spectrum buffer is read and written in one frame.
