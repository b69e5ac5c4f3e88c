Kapuas-BBP interface specification
==================================

Kapuas-BBP tracks up to 64 GPS L1 C/A or GLONASS L1 channels from a stream of 4-bit
I/Q samples and searches for new signals with an FFT acquisition engine at the same
time. This document gives what is seen at the ports and registers, to the bit where
the reference model needs it. Every address, field and width below is also a
localparam in ``rtl/include/kap_defs.vh`` and a macro in ``sw/kap_regs.h``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk_core``
     - in
     - 1
     - core clock, 400 MHz nominal, at least 10 times the sample rate
   * - ``rst_core_n``
     - in
     - 1
     - core reset, active low, asynchronous assertion
   * - ``clk_sample``
     - in
     - 1
     - sample clock, up to 32 MHz
   * - ``rst_sample_n``
     - in
     - 1
     - sample reset, active low, asynchronous assertion
   * - ``sample_valid``
     - in
     - 1
     - qualifies ``sample_i`` and ``sample_q`` on a rising ``clk_sample`` edge
   * - ``sample_i``, ``sample_q``
     - in
     - 4 each
     - two's complement sample, -8 to 7
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite slave on ``clk_core``: 16-bit address, 32-bit data, ``wstrb``, ``awprot`` and ``arprot`` (ignored)
   * - ``m_axis_tvalid``, ``m_axis_tready``, ``m_axis_tdata``, ``m_axis_tlast``
     - 
     - 1, 1, 64, 1
     - measurement stream master on ``clk_core``
   * - ``irq``
     - out
     - 1
     - level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is non-zero

Parameters of ``kap_bbp``: ``CHANNELS`` (1 to 64, default 64), ``HAS_GLONASS`` (default 1)
and ``HAS_FINE_FREQ`` (default 1). The three shipped builds are the default, the default
with ``HAS_GLONASS = 0`` and the default with ``HAS_FINE_FREQ = 0``.

Clocks and resets
-----------------

Each reset is synchronized in its own domain, so it asserts at once and releases two
clock edges after the pin rises. No port accepts a transfer while the logic behind it is
in reset. During a core reset ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axil_bvalid``, ``s_axil_rvalid``, ``m_axis_tvalid`` and ``irq`` are low. Samples
arriving while either domain is in reset are dropped and not counted.

A core reset alone clears every register, flag, queue and channel of the core domain. The
sample FIFO is held empty. The sample count restarts at zero with the first block that
reaches the core after the reset, and that block is not marked as following a gap. The
era restarts at 0.

A sample reset alone empties the sample FIFO and discards a partially packed block. The
core keeps running, and the first block after the reset is treated as following a gap of
unknown length: every active channel gets its sample-loss flag, the SAMPLE_OVERFLOW
interrupt bit is set, and the era advances by one. The sample count cannot include the
samples missed while the sample domain was in reset, so it continues from where it was.

An access in the first cycle after a reset ends is served normally.

Samples and the sample count
----------------------------

Valid samples are packed in groups of eight into blocks, the first sample in lane 0. The
sample count is the index of a sample since the first block after the core reset, so
lane ``k`` of a block tagged ``C`` has sample count ``C + k``. Every block tag is a
multiple of 8 plus the tag of the first block (0), so every tag is a multiple of 8.

The sample FIFO holds 8 blocks. If it is full when a block is packed, the block is
dropped and counted, and the next block that enters the FIFO carries the number of
blocks dropped before it (16 bits, saturating). The core adds ``8 x dropped`` to the
sample count before tagging that block, so the count stays true to time, and marks it as
following a gap. A saturated count means the number lost is unknown: that block is
treated exactly as the first block after a sample reset (gap of unknown length, era + 1,
nothing added to the count).

At a gap every active channel gets a sticky sample-loss flag. The channel's NCOs did not
advance over the dropped samples. The flag marks all its dumps and latch entries until
the channel's next start or reconfigure lands. The SAMPLE_OVERFLOW interrupt bit is set
at every gap. SAMPLE_DROPS counts the blocks dropped since core reset (saturating at
2^32-1).

The era is a 4-bit counter, 0 after core reset and advanced by each gap of unknown
length. Acquisition results carry the era of their snapshot. A start-with-handoff commit
whose result era is not the current era is refused, and a start that is pending when the
era changes is dropped at its slot and raises START_LATE (see Starts below).

Operations tied to a sample count ``T`` (a start at ``T_start``, a latch at ``T_L``)
match the first block whose last sample is at or after ``T``. If ``T`` is before that
block's first sample, because ``T`` fell in a dropped span or that block has already been
processed, the operation is late.

Register map
------------

Registers are 32 bits wide at 4-byte aligned addresses. A write must have every
``wstrb`` bit set; any other write, and any access to an address not listed, gets SLVERR
and changes nothing (a read then returns 0). Address bits [1:0] are ignored. Reserved
bits read 0 and are ignored on writes. "W" registers read back what was written, "WO"
registers read 0, "RO" registers ignore writes with OKAY. Reset values are 0 unless given.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x0000
     - ID
     - RO
     - 0x4B415042
   * - 0x0004
     - BUILD
     - RO
     - [0] HAS_GLONASS, [1] HAS_FINE_FREQ, [15:8] CHANNELS, [31:16] version 0x0001
   * - 0x0008
     - STATUS
     - RO
     - [3:0] current era
   * - 0x0010
     - SAMPLE_COUNT_LO
     - RO
     - [31:0] of the sample count (the count of the next sample to reach the core); a read also latches [47:32] into SAMPLE_COUNT_HI
   * - 0x0014
     - SAMPLE_COUNT_HI
     - RO
     - [15:0] bits [47:32] latched by the last SAMPLE_COUNT_LO read
   * - 0x0018
     - SAMPLE_DROPS
     - RO
     - blocks dropped at the sample FIFO, saturating
   * - 0x001C
     - DUMP_DROPS
     - RO
     - dumps dropped at a full dump queue, saturating
   * - 0x0020
     - MEAS_DROPS
     - RO
     - measurement records dropped at a full measurement FIFO, saturating
   * - 0x0024
     - MEAS_LEVEL
     - RO
     - [9:0] beats in the measurement FIFO
   * - 0x0030
     - IRQ_STATUS
     - W1C
     - one bit per event, see Interrupts
   * - 0x0034
     - IRQ_ENABLE
     - W
     - one bit per event
   * - 0x0100
     - STG_CODE_MODE
     - W
     - [0] code mode: 0 Gold (two 10-stage registers), 1 single 9-stage register
   * - 0x0104
     - STG_POLY
     - W
     - [9:0] G1 feedback mask, [25:16] G2 feedback mask
   * - 0x0108
     - STG_INIT
     - W
     - [9:0] G1 initial state, [25:16] G2 initial state
   * - 0x010C
     - STG_MASK
     - W
     - [9:0] G1 output mask, [25:16] G2 output mask (prompt code)
   * - 0x0110
     - STG_NZ_MASK
     - W
     - [9:0] G1 output mask, [25:16] G2 output mask (noise code)
   * - 0x0114
     - STG_CARR_IF
     - W
     - carrier NCO word of the IF
   * - 0x0118
     - STG_CARR_DOPP
     - W
     - signed carrier NCO word of the Doppler
   * - 0x011C
     - STG_CODE_RATE
     - W
     - nominal code NCO increment
   * - 0x0120
     - STG_CODE_RATIO
     - W
     - code-to-carrier ratio, unsigned Q0.32
   * - 0x0124
     - STG_CODE_CHIP
     - W
     - [9:0] chip, [31] JUMP (reconfigure only)
   * - 0x0128
     - STG_CODE_FRAC
     - W
     - chip fraction, Q0.32
   * - 0x012C
     - STG_LOOP0
     - W
     - loop parameters, low word (see Loop parameters)
   * - 0x0130
     - STG_LOOP1
     - W
     - loop parameters, high word
   * - 0x0134
     - STG_T_START_LO
     - W
     - [31:0] of ``T_start``
   * - 0x0138
     - STG_T_START_HI
     - W
     - [15:0] bits [47:32] of ``T_start``
   * - 0x013C
     - STG_HO_CHIP
     - W
     - [9:0] chip of the acquisition result at ``T_s``
   * - 0x0140
     - STG_HO_FRAC
     - W
     - chip fraction of the result at ``T_s``
   * - 0x0144
     - STG_HO_TS_LO
     - W
     - [31:0] of ``T_s``
   * - 0x0148
     - STG_HO_TS_HI
     - W
     - [15:0] bits [47:32] of ``T_s``
   * - 0x014C
     - STG_HO_ERA
     - W
     - [3:0] era of the result
   * - 0x0150
     - COMMIT
     - WO
     - [5:0] channel, [10:8] kind (0 reconfigure, 1 retune, 2 start, 3 start with handoff, 4 stop)
   * - 0x0180
     - LATCH_T_LO
     - W
     - [31:0] of ``T_L``
   * - 0x0184
     - LATCH_T_HI
     - W
     - [15:0] bits [47:32] of ``T_L``
   * - 0x0188
     - LATCH_ARM
     - WO
     - any write arms the latch at ``T_L``
   * - 0x018C
     - LATCH_STATUS
     - RO
     - [7:0] latch sequence number, [8] armed, [9] done, [10] late
   * - 0x1000 + 4c
     - CH_STATUS[c]
     - RO
     - [0] active, [1] commit pending, [4:2] pending kind, [5] sample loss, [8] carrier lock, [9] code lock, [10] bit sync, [23:16] sequence number of the last accepted commit
   * - 0x2000 + 32c + 4w
     - LATCH_RES[c][w]
     - RO
     - latch entry of channel c, words w = 0 to 4, see Latch
   * - 0x3000 to 0x3FFF
     - acquisition
     - 
     - see Acquisition registers

Addresses of channels at or above ``CHANNELS`` are unmapped.

Simultaneous AXI accesses: the slave accepts a write (address and data) and a read in
the same cycle. A read that is accepted in the same cycle as a write to the same register
returns the value before the write. Only one write is outstanding: the next write is not
accepted until the B response of the previous one has been taken. Reads are not held up
by an outstanding COMMIT.

Channel configuration and commits
---------------------------------

Firmware writes a channel configuration into the staging registers and then writes
COMMIT with a channel number and a kind. The staging registers are shared by all
channels and are only read when a COMMIT is written. The B response of a COMMIT write
returns after the commit has been decided, at most 256 core cycles after the write is
accepted. OKAY means accepted (or accepted with no change where the table says so),
SLVERR means refused with nothing changed.

.. list-table::
   :header-rows: 1

   * - kind
     - takes effect
     - code phase
     - loop state
   * - 0 reconfigure
     - at the channel's next epoch
     - JUMP = 0: continues at chip 0 of the new code with the fraction it had; JUMP = 1: the staged chip and fraction
     - restarts (new run)
   * - 1 retune
     - at the channel's next epoch
     - continues
     - kept; only the loop parameters change
   * - 2 start
     - at sample ``T_start`` of an idle channel
     - the staged chip and fraction
     - starts (new run)
   * - 3 start with handoff
     - at sample ``T_start`` of an idle channel
     - propagated from the staged acquisition result
     - starts (new run)
   * - 4 stop
     - at the channel's next epoch, after its last dump
     - none
     - ends

A reconfigure, start or start with handoff takes every staged field: code mode,
polynomials, initial states, output and noise masks, carrier IF and Doppler, code rate and
ratio, code chip and fraction, and loop parameters. A retune takes only the loop
parameters. A stop takes nothing.

Derived words. The carrier NCO word is ``STG_CARR_IF + STG_CARR_DOPP`` (modulo 2^32, read
as signed). The code NCO increment is
``STG_CODE_RATE + ((STG_CARR_DOPP x STG_CODE_RATIO) >>> 32)``, where the product is of a
signed 32-bit and an unsigned 32-bit number, exact in 64 bits, shifted arithmetically.

Limits. A commit is refused (SLVERR, nothing changes) when:

* the channel is at or above ``CHANNELS``, or the kind is above 4;
* the code mode is 1 and the build has ``HAS_GLONASS = 0`` (reconfigure and starts);
* the derived code increment is below 0x0100_0000 or at or above 0x2000_0000 (at most one
  chip boundary in eight samples);
* the staged chip is not below L (1,023 for mode 0, 511 for mode 1) for a start, or for a
  reconfigure with JUMP = 1;
* a reconfigure with JUMP = 1 jumps to chip L-1, so the next wrap is always more than a
  block away;
* a start with handoff whose result era is not the current era, or whose ``T_start`` is
  before ``T_s``;
* the merge table below refuses it.

Merge table. A commit meets the channel's pending commit as follows. "Active" means the
channel is tracking; "idle" means it is not.

.. list-table::
   :header-rows: 1

   * - pending
     - new reconfigure or retune
     - new start (either kind)
     - new stop
   * - none, channel idle
     - SLVERR
     - accepted
     - OKAY, no change
   * - none, channel active
     - accepted
     - SLVERR
     - accepted
   * - reconfigure or retune
     - replaces it
     - SLVERR
     - replaces it
   * - start (either kind)
     - SLVERR
     - replaces it, new ``T_start``
     - cancels the start at once
   * - stop
     - SLVERR
     - SLVERR
     - OKAY, no change

Decision. A commit is decided in one cycle, its decision cycle, against the channel's
state in that cycle. Limit checks, handoff propagation and the code generator seek happen
before it. The decision cycle never falls while the correlator is processing that
channel's slot (from the read of its pending flag to the write-back of its state), so
every commit is decided either before or after a slot, never during one. In particular,
if a pending start is taken by the correlator while a new start or stop for that channel
is being prepared, the new commit is judged against the now active channel: a new start
gets SLVERR, a new stop is accepted as a stop of the active channel.

An accepted commit that writes an entry takes the channel's next 8-bit commit sequence
number (the first after reset is 1), writes the entry and sets the channel's pending flag
in its decision cycle. A commit that replaces a pending one overwrites it, and the
replaced one never lands: its sequence number is skipped in the dumps.

Landing. At each slot of a channel with a commit pending, the correlator applies it if its
effect point (the channel's epoch for reconfigure, retune and stop; ``T_start`` for a
start) falls in that slot's block. A commit whose B response has returned is therefore
applied at the first epoch of that channel in a block processed after its decision. At a
landing the pending flag clears. A commit decided after the slot read stays pending for
the channel's next epoch. Two commits to one channel within one epoch: the second
replaces the first if the first is still pending, otherwise it lands at the following
epoch.

Every landing advances the channel's 8-bit generation (0 after reset). Starts and
reconfigures also advance its 8-bit run number and restart its 16-bit epoch counter. The
carrier phase stays continuous across every landing and only its frequency changes; a
start sets the carrier phase to zero.

Starts. A pending start is judged at the channel's slot in every pass. If ``T_start`` is
within the block (``C <= T_start <= C + 7``) the channel starts at lane ``T_start - C``. If
``T_start < C``, or the block's era differs from the era current when the start was
accepted, the start is late: the channel stays idle, the pending flag clears and
START_LATE is raised. Otherwise it keeps waiting.

Handoff. For a start with handoff the code phase at ``T_start`` is
``phase(T_s) + (T_start - T_s) x inc``, where ``phase(T_s)`` is the staged result chip and
fraction (chip x 2^32 + fraction), ``inc`` is the derived code increment and the product
is exact. The fraction is bits [31:0] of the sum. The chip is the sum shifted right by
32, taken modulo L.

Tracking arithmetic
-------------------

This section is exact to the bit. The reference model and the RTL must agree on every
dump.

Code generator. Bit ``i`` of a register state is stage ``i+1``. One step computes
``fb = parity(state & poly)``; a 10-stage register becomes ``{state[8:0], fb}`` and the
9-stage register (mode 1, in bits [8:0]) becomes ``{0, state[7:0], fb}``. In mode 1 the
G2 register is unused. The chip bit of a state is
``parity(g1 & g1_mask) ^ parity(g2 & g2_mask)`` (mode 1: ``parity(g1 & g1_mask)``), and
the noise chip bit uses the noise masks. Chip ``n`` of the code is the chip bit after
``n`` steps from the initial states. A chip bit 0 is the replica value +1, a chip bit 1 is
-1. For GPS PRN 1 the feedback masks are 0x204 and 0x3A6, both initial states 0x3FF and the
output masks 0x200 and 0x022; its first ten chips are 1100100000. For GLONASS the
feedback mask is 0x110, the initial state 0x1FF and the output mask 0x040. The code
length L is 1,023 in mode 0 and 511 in mode 1. Polynomials must be primitive, so the
registers repeat with period L and chip ``L + n`` equals chip ``n``.

Carrier NCO. A channel keeps a 48-bit carrier phase ``theta`` (16-bit cycle count in
bits [47:32], fraction in [31:0]) and a signed 32-bit frequency word ``F``. Sample ``k``
of a run has phase ``theta + k x F`` with ``F`` sign-extended to 48 bits, modulo 2^48.
The table index is ``theta[31:26]``. The wipe-off values are
``cos[i] = round(15 cos(2 pi (i + 0.5) / 64))`` and
``sin[i] = round(15 sin(2 pi (i + 0.5) / 64))``; for ``i = 0`` to 15 the cosine is
15, 15, 15, 14, 14, 13, 12, 11, 10, 9, 8, 6, 5, 4, 2, 1, and the rest follows by symmetry.
For a sample ``(I, Q)`` the baseband is ``Ib = I cos + Q sin`` and ``Qb = Q cos - I sin``.

Code NCO. A channel keeps a chip index ``c``, a 32-bit fraction ``f`` and an increment
``inc`` below 2^29. Sample ``k`` has the code phase ``p = c x 2^32 + f + k x inc``. Its
prompt chip is ``floor(p / 2^32)``, its early chip ``floor((p + 2^31) / 2^32)`` and its
late chip ``floor((p - 2^31) / 2^32)``, all taken modulo L to index the code.

Epochs. An epoch is the first sample whose prompt chip reaches L (its code phase wraps
from chip L-1 to chip 0). From that sample on the chip index counts from 0 again. An
epoch can fall on any sample, including lane 0 of a block, and every channel can have an
epoch in the same block.

Correlation. For each sample of a dump the correlator adds ``s x Ib`` and ``s x Qb`` to
the early, prompt and late sums, ``s`` being the replica value of the early, prompt or
late chip, and adds the noise code's prompt-chip replica value times ``Ib`` and ``Qb`` to
the noise sums. Sums are 24-bit two's complement and saturate at -2^23 and 2^23-1 after
each block's addition. The chips of a dump always come from its own code: the early chip
after chip L-1 is the code's own chip 0 (and 1), and the late chip before chip 0 is the
code's own chip L-1.

Dumps. A dump covers exactly the samples from one epoch (or a start, or a jump) up to the
sample before the next epoch (or the stop). It closes at the epoch and carries the epoch
sample count, which is the count of that epoch sample. The carrier phase reported with a
dump is ``theta`` at the epoch sample under the NCO words of the closing dump.

Landings at an epoch. When a commit or a loop update lands at the epoch sample ``k = e``,
samples before ``e`` belong to the old dump under the old words and samples from ``e`` on
to the new dump under the new words. The carrier phase at ``e`` is the old phase
advanced by ``e`` old steps, and from ``e`` it advances by the new word. The code phase at
``e`` is chip 0 with the fraction the old code reached at ``e`` (reconfigure without
jump, retune, loop update), or the staged chip and fraction (reconfigure with jump), and
it advances by the new increment. A stop ends the channel at ``e``. At a start in lane
``s``, sample ``s`` has carrier phase 0 and the staged (or propagated) code phase.

Flags. A dump is *first* if it is the first dump of its run, and *partial* if it began at
a start or a jump rather than at an epoch. A dump is marked *loss* if the channel's
sample-loss flag was set when it closed, and *stop* if it is the last dump before a stop.

Dump queue. The correlator writes every dump into a queue of 128 entries. If the queue is
full the dump is dropped, DUMP_DROPS counts it and DUMP_DROP is raised. Tracking itself
never waits.

Measurement records
-------------------

Each dump yields one record of eight 64-bit beats on the AXI4-Stream, ``tlast`` on the
eighth. Records appear in the order their dumps were written. The measurement FIFO holds
512 beats. Tracking never waits for the stream: when a record does not fit in the FIFO's
free space it is dropped whole, MEAS_DROPS counts it and MEAS_DROP is raised. The stream
follows AXI4-Stream rules: once ``m_axis_tvalid`` is high it stays high with stable
``tdata`` and ``tlast`` until ``m_axis_tready`` is high.

.. list-table::
   :header-rows: 1

   * - beat
     - bits
     - field
   * - 0
     - [63:56]
     - record type, 0x01
   * - 0
     - [55:50]
     - channel
   * - 0
     - [49], [48], [47], [46]
     - first, partial, loss, stop
   * - 0
     - [45], [44], [43]
     - carrier lock, code lock, bit sync
   * - 0
     - [42], [41]
     - navigation bit valid, navigation bit
   * - 0
     - [39:32]
     - generation
   * - 0
     - [31:24]
     - sequence number of the last commit landed on the channel
   * - 0
     - [23:16]
     - run number
   * - 0
     - [15:0]
     - epoch counter: epochs since the run began, counting the one that closes this dump
   * - 1
     - [47:0], [63:48]
     - epoch sample count, carrier cycle count at the epoch
   * - 2
     - [31:0], [63:32]
     - carrier phase fraction at the epoch, carrier frequency word in effect for the dump
   * - 3
     - [31:0], [47:32]
     - code increment in effect for the dump, C/N0 in dB-Hz (unsigned Q8.8, 0 until estimated)
   * - 4, 5, 6, 7
     - [23:0], [47:24]
     - I and Q sums of prompt, early, late and noise

Unlisted bits are 0.

Latch
-----

Firmware writes ``T_L`` into LATCH_T_LO and LATCH_T_HI and then writes LATCH_ARM. Each
arm advances the 8-bit latch sequence number and replaces any earlier arm. The arm is
sampled when a pass starts, so every slot of a pass sees the same decision, and an arm
written during a pass takes effect from the next pass. In the pass for the block that
holds ``T_L`` the correlator captures for every channel, at lane ``T_L - C``, the code
phase (generation, epoch counter, chip, fraction) and the carrier phase (cycles,
fraction), writing one entry per channel tagged with the sequence number. LATCH_DONE is
raised after the pass. If ``T_L`` is before the block of the first pass that sees the arm
(already past, or inside a dropped span), LATCH_LATE is raised and nothing is captured.
Either way the latch disarms, unless it was armed again in the meantime.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - [7:0]
     - latch sequence number of the entry
   * - 0
     - [8]
     - valid: the entry belongs to the current sequence number and the channel was tracking with no commit pending and no sample loss
   * - 0
     - [9], [10], [11], [12]
     - idle, commit pending, sample loss, waiting for ``T_start``
   * - 0
     - [23:16]
     - generation
   * - 1
     - [15:0], [25:16]
     - epoch counter, chip
   * - 2
     - [31:0]
     - code phase fraction
   * - 3
     - [15:0]
     - carrier cycle count
   * - 4
     - [31:0]
     - carrier phase fraction

An entry written by an earlier arm reads with valid 0. A channel that is idle, waiting for
``T_start``, has a commit pending, or has its sample-loss flag is captured with valid 0
and the matching reason bit set.

Loop updates
------------

The loop processor takes dumps in queue order. For a full dump that is not the first of
its run, and with any loop enabled in the dump's loop parameters, it writes new carrier
and code NCO words into the channel's update slot, tagged with the run number. The
correlator applies an update at the channel's next epoch, and only if it belongs to the
current run. A reconfigure or stop landing at the same epoch wins and the update is
discarded; a retune landing at that epoch applies it. An update is expected at epoch
``k + 1`` exactly when the dump closed at epoch ``k`` was a full, non-first dump of the
current run with a loop enabled. An expected update that is missing raises LOOP_LATE.
With every loop disabled (loop parameters 0, the reset value) a channel runs open loop on
its configured words.

Loop parameters
---------------

The 64 loop parameter bits (STG_LOOP1 in [63:32], STG_LOOP0 in [31:0]) are specified in
the Loops section. The value 0 disables every loop.

Interrupts
----------

IRQ_STATUS bits are set by events and cleared by writing 1. When an event and a W1C of
the same bit meet in one cycle the event wins and the bit stays set. ``irq`` is high while
``IRQ_STATUS & IRQ_ENABLE`` is non-zero.

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - event
   * - 0
     - SAMPLE_OVERFLOW
     - a block followed a gap (dropped blocks, or a sample reset)
   * - 1
     - DUMP_DROP
     - a dump was dropped at the full dump queue
   * - 2
     - MEAS_DROP
     - a record was dropped at the full measurement FIFO
   * - 3
     - LOOP_LATE
     - an expected loop update was missing at an epoch
   * - 4
     - START_LATE
     - a pending start was late or crossed an era change
   * - 5
     - LATCH_DONE
     - a latch captured
   * - 6
     - LATCH_LATE
     - a latch was late
   * - 7
     - LOCK_CHANGE
     - a carrier or code lock indicator changed
   * - 8
     - ACQ_DONE
     - an acquisition request completed or was aborted
   * - 9
     - ACQ_RESULT
     - an acquisition result was pushed
   * - 10
     - FFT_SAT
     - an FFT stage saturated

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - commit against the channel's epoch
     - decided before the channel's slot read: lands at that epoch; after: stays pending for the next epoch
   * - commit written 1 to 8 cycles after the channel's slot read
     - decided after the slot; lands at the following epoch; the earlier pending commit, if any, lands at this epoch
   * - two commits within one epoch
     - the second replaces the first if the first is still pending (merge table), else lands at the next epoch
   * - loop update against a commit at one epoch
     - reconfigure and stop win and discard the update; a retune applies it
   * - latch against an epoch
     - the latch captures the state at lane ``T_L - C``, in the dump the sample belongs to
   * - latch armed in mid-pass
     - sampled at the next pass start
   * - start judged at the slot
     - by the channel's own slot in each pass
   * - replacing or cancelling a start while it lands
     - judged against the state in the decision cycle (see Decision)
   * - W1C against an event
     - the event wins
   * - AXI read and write of one register in one cycle
     - the read returns the old value
   * - pop against push (acquisition result queue, measurement FIFO)
     - both act; a pop of an empty queue does nothing
   * - abort against push and completion
     - see Acquisition

Acquisition registers
---------------------

The acquisition registers occupy 0x3000 to 0x3FFF and are specified in the Acquisition
section.
