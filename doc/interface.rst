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
sample FIFO is held empty and a partly packed block is discarded. A sample reset that is
asserted while the core is in reset is part of the core reset and makes no gap. The sample count restarts at zero with the first block that
reaches the core after the reset, and that block is not marked as following a gap. The
era restarts at 0. A sample reset that ends before the first block after a core reset has
reached the core makes no gap either.

A sample reset alone empties the sample FIFO and discards a partially packed block. The
core keeps running, and the first block after the reset is treated as following a gap of
unknown length: every active channel gets its sample-loss flag, the SAMPLE_OVERFLOW
interrupt bit is set, and the era advances by one. The sample count cannot include the
samples missed while the sample domain was in reset, so it continues from where it was.

An access in the first cycle after a reset ends is served normally. After ``rst_core_n``
rises, samples from the fourth rising ``clk_sample`` edge on are taken; earlier ones may
be dropped and are then not counted.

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
at every gap. SAMPLE_DROPS counts the dropped blocks whose number reached the core since
core reset (saturating at 2^32-1). A gap of unknown length adds nothing to it, because
the number lost is not known; the era and SAMPLE_OVERFLOW mark such a gap.

The era is a 4-bit counter, 0 after core reset and advanced by each gap of unknown
length. Acquisition results carry the era of their snapshot. A start-with-handoff commit
whose result era is not the current era is refused, and a start that is pending when the
era changes is dropped at its slot and raises START_LATE (see Starts below).

Operations tied to a sample count ``T`` (a start at ``T_start``, a latch at ``T_L``)
match the first block whose last sample is at or after ``T``. If ``T`` is before that
block's first sample, because ``T`` fell in a dropped span or that block has already been
processed, the operation is late.

Interference mitigation
-----------------------

The interference mitigation front end sits in the sample domain between the capture of
``sample_i`` and ``sample_q`` and the packing into blocks, so the correlators and the
acquisition front both see its output. It takes one 4-bit I/Q sample for each valid
input sample and gives one 4-bit I/Q sample back, in the same format. It has a pulse
blanker, two cascaded adaptive notch stages, a requantizer with a gain control and an
output select. The registers live in the core domain, and a configuration crosses to the
sample side only when firmware writes IMF_APPLY. After reset every stage is off and
blanking is disabled, and the output equals the input delayed by ``IMF_LATENCY`` samples,
bit for bit.

Steps and latency
~~~~~~~~~~~~~~~~~

Every register of the datapath advances only on a valid input sample. We call the
``n``-th valid input sample since the sample side left reset *step* ``n`` (``n`` = 0,
1, 2, ...), and the input sample taken at step ``n`` is sample ``n``. Nothing in the
datapath changes between steps, so every delay below is counted in steps.

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``IMF_DELAY`` (``D``)
     - 16
     - length of the blanking delay line
   * - ``IMF_LATENCY`` (``L``)
     - 19
     - ``D + 3``: the output emitted at step ``n`` is sample ``n - 19``

Sample ``j`` is processed as follows:

.. list-table::
   :header-rows: 1

   * - step
     - part
     - work on sample ``j``
   * - ``j``
     - blanker
     - magnitude, threshold compare, pulse detection, threshold sum
   * - ``j + 16``
     - delay line output
     - leaves the delay line with its final blank flag, counted if blanked
   * - ``j + 16``
     - notch stage 1
     - one recursion and update step
   * - ``j + 17``
     - notch stage 2
     - one recursion and update step
   * - ``j + 18``
     - requantizer
     - gain, rounding and saturation
   * - ``j + 19``
     - select
     - output sample ``j`` is emitted

The output is emitted only from step 19 on, so after a reset the first 19 input samples
fill the pipeline and produce no output. From then on each valid input sample pushes
exactly one output sample, and output sample ``k`` is input sample ``k``. The delay line,
the stage registers and every stage state start at zero after a reset, so the parts
process zero samples (not blanked) while the pipeline fills. The output count is the
number of output samples emitted since the sample side left reset.

The sample side is reset by ``rst_sample_n`` and by its own synchronized copy of
``rst_core_n``. Either reset empties the pipeline, returns the active configuration to
the reset values of the registers and marks it not loaded. The sample count of the core
counts packed samples, which are output samples, so for the count the mitigation front
end is invisible except for its constant delay. A timing receiver must subtract
``IMF_LATENCY`` sample periods as a constant group delay.

Windows
~~~~~~~

The adaptive parts work on windows of ``2^WIN`` steps. Window 0 starts at step 0 after a
reset and at each load step (see Configuration crossing), and window
``w + 1`` starts right after window ``w``. A load ends the running window without any
window-end processing. Each window sum below collects the values that its part
produces at the steps of the window, whatever sample that part is working on.

At the last step ``s`` of a window, the window-end values are computed from the sums
including step ``s``. They take effect from step ``s + 2``: step ``s + 1`` still works
with the previous values and its contributions go to the sums of the next window. The
window-end values are the blanker threshold, each stage's ``Pexp``, engaged state and
hold count, and the gain ``g``. When a load falls on step ``s + 1``, the window-end
values are set first and the load then sets what it sets (see Configuration crossing),
and the events and the status bundle of that window end are kept.

Pulse blanker
~~~~~~~~~~~~~

For the input sample ``(I, Q)`` of step ``n`` the blanker forms the magnitude

``m = 2 max(|I|, |Q|) + min(|I|, |Q|)``, 0 to 24,

which is twice ``max + min/2`` (``|-8|`` is 8). The sample is above the threshold when
``16 m > T``, where ``T`` is a 12-bit threshold in units of 1/16 of ``m``. A pulse is
detected at step ``n`` (``det[n]`` = 1) when BLANK_EN is set and at least ``N`` of the
``W`` samples ``n - W + 1`` to ``n`` were above the threshold. Samples before step 0 count
as not above.

Sample ``j`` is blanked when ``det[t]`` = 1 for some ``t`` from ``j - POST`` to
``j + PRE``. ``PRE`` is below ``D``, so the decision for sample ``j`` is complete when it
leaves the delay line at step ``j + 16``. It uses the ``PRE`` and ``POST`` in effect at
that step over the detections as they were made at their own steps. The zero samples
that leave the delay line while it fills are never blanked. A blanked sample leaves the delay line as
``(0, 0)`` with its blank flag set, and the flag travels with it to the output.

In fixed mode (BLANK_ADAPT = 0) ``T`` is THR. In adaptive mode ``T`` starts at THR at
every load and reset, and at each window end

``T <- max(THR, min(4095, (K x (C >> WIN)) >> 3))``

where ``C`` is the window sum of ``min(16 m, T)`` over the blanker's steps of the window.
A window in which every sample is above ``T`` gives ``C >> WIN = T``, so ``T`` grows by
``K/8`` per window until blanking lets go. THR is also the floor, so ``T`` never
collapses to 0.

Counts. At each step the sample leaving the delay line is counted in BLANKED when it is
blanked, and a pulse is counted in PULSES at each step with ``det[n]`` = 1 and
``det[n-1]`` = 0 (``det[-1]`` = 0). The blanker keeps the above-threshold bits of the
last 16 samples and the previous ``det``, and a load clears neither. Both are kept per window (reset at each window start,
17 bits) and in total (32 bits, saturating, reset only by a reset). A window is over the
blanking limit when ``256 x BLANKED_window > LIMIT x 2^WIN``.

Notch stages
~~~~~~~~~~~~

The chain between the delay line and the requantizer carries 12-bit signed I/Q words
with four fractional bits: a sample ``(I, Q)`` that leaves the delay line enters stage 1
as ``(16 I, 16 Q)``. Each stage has a complex zero ``z`` (16-bit I/Q words, two's
complement, 14 fractional bits, so 0x4000 is 1.0), a complex state ``y1`` (22-bit I/Q
words) and a mode: off (0), monitor (1), auto (2) or forced (3). The zero is kept in an
accumulator ``za`` with eight more fractional bits (24-bit I/Q words), and ``z`` is
``za >>> 8``. The filter, the status and the saturation flag see only ``z``.

All products below are complex: ``(a ⊗ b)`` has real part ``aI bI - aQ bQ`` and imaginary
part ``aI bQ + aQ bI``, and ``conj(b) = (bI, -bQ)``. Shifts apply to each part, ``a >>> k``
is ``floor(a / 2^k)``, and ``sat_b(a)`` clamps each part to ``b``-bit two's complement.
Every intermediate value is an exact integer.

At its step a stage takes the input word ``x`` and its blank flag, and with ``y1p`` the
``y1`` left by its previous step computes:

::

   w   = (z ⊗ y1p) >>> 14
   wm  = w >>> M
   xe  = blanked ? sat12(wm) : x
   y1  = sat22(xe + w - wm)
   e   = blanked ? 0 : sat12(xe - wm)
   p   = e ⊗ conj(y1p)
   s   = MU + 2 M + Pexp
   zn  = sat24(za + (((p << 22) + 2^(s-1)) >>> s))
   za <- zn    (mode not off, sample not blanked, and zn within the bound below)

On a blanked sample the stage coasts: ``y1`` rotates on at the interferer's frequency, the
output is 0 and ``z`` holds. In mode off ``za`` is held at 0, so ``y1 = x`` and ``e = x``.
A load that sets ``z`` to a start zero ``Z`` sets ``za = Z << 8``.

The update keeps the zero on or inside the unit circle. With ``c = zn >>> 8`` and
``|c|^2 = cI^2 + cQ^2``, ``zn`` is taken only when ``|c|^2 <= 2^28`` or ``|c|^2 <= |z|^2``,
otherwise ``za`` keeps its value. The second case lets a start zero outside the circle
move inwards, also by steps below one LSB of ``z``, which build up in ``za`` while ``c``
stays equal to ``z``. Outside the circle the pole ``k z`` could leave it too, and a coast of a
few tens of samples (``y1 = z y1p``) would then grow ``y1`` by ``|z|`` per sample, so the
first samples after a pulse would throw ``z`` off. The ``z`` saturation flag is set when
the ``sat24`` clamps, whether or not ``zn`` is then taken, and a rejected update sets no
flag of its own.

The step is normalized by the input power through ``Pexp`` and by ``2^(2M)``: one
``2^M`` for the resonance gain of ``y1`` and one for the resonator's memory of about
``2^M`` samples, which the adaptation must not outrun. With this step a stage is stable
for every ``MU`` from 0 to 15 at every ``M``, and ``MU`` trades the speed of convergence
against the jitter of ``z``. The extra fractional bits of ``za`` let the small steps of a
large ``M`` and ``MU`` accumulate, and the step is rounded to nearest, because a floor
would add half an LSB of ``za`` towards minus infinity at every step, which at a large
``M`` and ``MU`` is far more than the step itself. A stage with a large ``M``
converges slowly from a start zero far from the interferer, so firmware can acquire with
a small ``M`` and then apply a larger one, which keeps ``z`` because the mode does not
change.

The stage output register takes ``e`` while the stage is engaged and ``x`` otherwise, with
the blank flag, and a *filtered* flag that is the incoming flag (0 into stage 1) or'ed
with the stage's engaged state. Stage 2 takes stage 1's output register as its input
``x``.

Powers. Each stage sums ``xI^2 + xQ^2`` (input) and ``eI^2 + eQ^2`` (output) over its
steps of the window in 40-bit sums, skipping blanked samples (``x`` here is the stage's
input word, before the coast). The window means are ``P_in = S_in >> WIN`` and
``P_out = S_out >> WIN`` (24 bits). At each window end ``Pexp`` becomes
``floor(log2(P_in))``, or 0 when ``P_in`` is 0. ``Pexp`` is 15 after a reset and after a
load that turns the stage on from off.

Engaged state. Forced mode is always engaged, off and monitor never are. In auto mode, at
each window end:

* a stage that is not engaged engages when ``16 S_in > R_ON x S_out``;
* an engaged stage counts the window in its hold count when ``16 S_in < R_OFF x S_out``,
  and clears the hold count otherwise; when the hold count is ``H`` or more (a load can
  lower ``H`` below a running count) the stage releases and the hold count clears.

``R_ON`` and ``R_OFF`` are unsigned Q4.4. An engage or release in auto mode raises the
stage's event. Changes of the engaged state caused by a load raise none.

Saturation of ``za`` (only at an update), ``y1``, or ``e`` (only on a sample that is not
blanked) sets the stage's sticky saturation flags. The clamp of ``wm`` on a blanked
sample sets none. ``Pexp`` is updated at every window end in every mode, and the hold
count changes only in auto mode.

Requantizer and select
~~~~~~~~~~~~~~~~~~~~~~

The requantizer takes stage 2's output word ``c`` and the gain index ``g`` (0 to 63) and
computes, for each part,

``q = sat4((c x G[g mod 8] x 2^(g div 8) + 2^14) >>> 15)``

with ``G`` = 128, 140, 152, 166, 181, 197, 215, 235, that is ``round(128 x 2^(i/8))``.
``g`` = 32 is unity gain (``q`` equals the sample for an unfiltered word) and each step
is 2^(1/8). Saturation of ``q`` sets a sticky flag, whether or not the select uses ``q``.

At the select step the output is ``q`` when the sample's filtered flag is set, and
otherwise the sample as it left the delay line (``(0, 0)`` when blanked), delayed to the
same step. So while no stage is engaged the output is the raw sample with blanking
applied, and a stage that engages or releases never moves a sample in time.

Gain control. In fixed mode (GAIN_AUTO = 0) ``g`` is GAIN. In automatic mode the
requantizer sums ``|qI| + |qQ|`` over its steps of the window (``A``), whether or not
the select uses ``q``, and at each window end, with ``A16 = (16 A) >> WIN``:

* if a stage engaged or released at this window end, ``g`` jumps by
  ``J = (LG(S_in) - LG(S_out)) >>> 1`` of that stage, up for an engage and down for a
  release, both stages' jumps added, and the band test below is skipped;
* otherwise ``g`` rises by 1 when ``A16 < LOW``, falls by 1 when ``A16 > HIGH``, and
  stays otherwise.

The jumps of both stages are added and ``g`` is then clamped once to 0 to 63. ``LG(x)`` is a log in eighths of an octave: 0 for
``x`` = 0, else ``8 e + f`` with ``e = floor(log2 x)`` and ``f`` the three bits of ``x``
below its leading one (``floor(x x 8 / 2^e) - 8``). So ``J`` is four steps per octave of
the stage's power ratio. At a load ``g`` becomes GAIN when the new set is in fixed mode,
or when it is in automatic mode and the previous set was not; otherwise ``g`` is kept.

Configuration crossing
~~~~~~~~~~~~~~~~~~~~~~

Firmware writes the IMF registers in any order; they have no effect until IMF_APPLY is
written. A write to IMF_APPLY copies every IMF configuration register into the applied
set, with the next 4-bit apply sequence number (1 for the first apply after a core
reset, wrapping from 15 to 0). A later apply overwrites the applied set, whether or not
the earlier one has been sent.

The core side sends the applied set to the sample side by a four-phase request and
acknowledge through two-flop synchronizers. It starts a transfer when it is idle and
either an apply has not yet been sent or the sample side reports that it is not loaded
(its *loaded* level, synchronized). The bundle flops hold still from the request until
the acknowledge has returned, so a bundle is never applied in part. An apply written
while a transfer is in flight is sent after that transfer ends, and only the latest
applied set is sent. While the sample side is not loaded the core side sends the applied
set again without being asked (after a core reset, the applied set is the registers'
reset values with sequence number 0).

The crossings rely on the clock ratio of "Clocks and resets": the core clock rises
between any two sample clock edges, and a sample-side reset lasts at least three core
clock edges. With both clocks running and a valid sample at every sample clock, an apply
is loaded within 14 rounds, where a round is the time in which both clocks have risen
at least once, and a transfer is complete within 10 rounds.

The sample side loads a bundle at the first step after it sees the request, and only at
a step, so with the sample clock stopped or no valid samples an apply stays pending. The
loaded set is in effect from that step (the *load step*) on, for every part: at the load
step the blanker uses it on sample ``n``, stage 1 on sample ``n - 16``, and so on. What the
load sets below is in place before the load step's own work, so the load step already
runs with it. A value that the load keeps (an auto stage's engaged state and hold count,
``Pexp``, a kept ``g``) follows the window-end rule, so after a window end at step ``s``
and a load at ``s + 1`` it still has its old value at ``s + 1``. At the load the sample
side:

* starts window 0 at the load step;
* sets ``T`` to THR;
* for each stage turned on from off, sets ``z`` to the stage's Z register, ``y1`` to 0,
  ``Pexp`` to 15 and the hold count to 0; a stage turned off gets ``z = 0``,
  ``y1 = 0``; a forced stage is engaged and an off or monitor stage is not; an auto stage
  keeps its engaged state and hold count;
* sets ``g`` as given under Gain control;
* clears the sticky saturation flags when IMF_CTRL.CLEAR_FLAGS is set in the set;
* records the set's sequence number and the load step's index ``n`` minus 19, modulo
  2^32 (the output sample emitted at the load step, or a wrapped negative value while the
  pipeline fills), and sets *loaded*.

Status crossing
~~~~~~~~~~~~~~~

At each window end the sample side captures a status bundle, if the previous bundle's
handshake has finished, and sends it to the core side by the same kind of handshake. A
window end whose bundle cannot be captured is skipped, and the next bundle carries the
number of windows skipped since the previous bundle (8 bits, saturating). Events (a stage
engaged, a stage released, a window over the blanking limit) are sticky on the sample
side until a bundle carries them, so a skipped window loses none. A core reset resets the
sample side too, so events not yet carried are discarded with the rest of the core's
interrupt state, and none can arise while the core is in reset, because the reset
configuration has every stage off and blanking disabled. The window count counts window
ends since reset modulo 2^32, skipped ones included; a window cut short by a load is not
counted and sends no bundle.

The bundle is captured at step ``s + 1`` after a window end at step ``s``. It holds the
values of the window that ended: the window count, the sequence number in effect and its
load record, the loaded flag, each stage's ``z`` after step ``s``, ``P_in`` and ``P_out``,
the per-window and total blanking counts and the sticky saturation flags as they stand
after step ``s``, the window-end values of ``T``, the engaged states and ``g`` (before a
load in step ``s + 1`` changes them), ``A16``, the skipped count and the events.

The core side updates its live status from each bundle as it arrives and raises
IMF_ENGAGE, IMF_RELEASE and IMF_BLANK_LIMIT from the bundle's events. A read of
IMF_STAT_WINDOW copies the live status into a read copy, and the other status registers
return the read copy. So a set read from IMF_STAT_WINDOW on is consistent, and a read
that stops early holds nothing. Before the first read the read copy is 0.

Registers
~~~~~~~~~

The IMF registers follow the rules of the register map. A write of a value out of range
gets SLVERR and changes nothing. The range checks look at the fields only, and compare N
with the W and R_OFF with the R_ON of the same write. The band check is computed without
wrap, so no HIGH is accepted once LOW is 227 or more. CLEAR_FLAGS is stored like any
other bit, so every later apply carries it until firmware writes it back to 0. The configuration registers (0x4000 to 0x4020) take
effect only through IMF_APPLY.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x4000
     - IMF_CTRL
     - W
     - [0] BLANK_EN, [1] BLANK_ADAPT, [3:2] stage 1 mode, [5:4] stage 2 mode, [6] GAIN_AUTO, [12:8] WIN (6 to 16), [31] CLEAR_FLAGS; reset 0x0000_0A00
   * - 0x4004
     - IMF_BLANK
     - W
     - [4:0] W (1 to 16), [12:8] N (1 to W), [19:16] PRE (0 to 15), [31:24] POST; reset 0x1004_0408
   * - 0x4008
     - IMF_BLANK_THR
     - W
     - [11:0] THR, [21:16] K (9 to 63); reset 0x0018_0100
   * - 0x400C
     - IMF_BLANK_LIMIT
     - W
     - [7:0] LIMIT in 1/256 of a window; reset 0x0000_0020
   * - 0x4010
     - IMF_N1_CFG
     - W
     - stage 1: [3:0] M (2 to 9), [7:4] MU, [11:8] H (1 to 15), [23:16] R_ON (0x10 or more), [31:24] R_OFF (0x10 to R_ON); reset 0x1830_0426
   * - 0x4014
     - IMF_N1_Z
     - W
     - stage 1 start zero: [15:0] real, [31:16] imaginary; reset 0x0000_4000
   * - 0x4018
     - IMF_N2_CFG
     - W
     - stage 2, as IMF_N1_CFG; reset 0x1830_0426
   * - 0x401C
     - IMF_N2_Z
     - W
     - stage 2 start zero; reset 0x0000_4000
   * - 0x4020
     - IMF_GAIN
     - W
     - [5:0] GAIN (0 to 63), [15:8] LOW, [23:16] HIGH (at least LOW + (LOW >> 3) + 2); reset 0x0050_3820
   * - 0x4030
     - IMF_APPLY
     - WO
     - any write copies 0x4000 to 0x4020 into the applied set and sends it
   * - 0x4034
     - IMF_APPLY_STATUS
     - RO
     - [3:0] sequence number of the last apply, [4] BUSY: an apply has not yet been sent, a transfer is in flight, or the sample side is not loaded (also while it is held in reset)
   * - 0x4040
     - IMF_STAT_WINDOW
     - RO
     - window count; a read first copies the live status into the read copy
   * - 0x4044
     - IMF_STAT_APPLY
     - RO
     - [3:0] sequence number in effect, [4] loaded, [15:8] windows skipped before this bundle
   * - 0x4048
     - IMF_STAT_APPLY_COUNT
     - RO
     - output count at the load step minus 19, modulo 2^32
   * - 0x404C
     - IMF_STAT_N1_Z
     - RO
     - stage 1 ``z``: [15:0] real, [31:16] imaginary
   * - 0x4050
     - IMF_STAT_N1_PIN
     - RO
     - [23:0] stage 1 ``P_in``
   * - 0x4054
     - IMF_STAT_N1_POUT
     - RO
     - [23:0] stage 1 ``P_out``
   * - 0x4058
     - IMF_STAT_N2_Z
     - RO
     - stage 2 ``z``
   * - 0x405C
     - IMF_STAT_N2_PIN
     - RO
     - [23:0] stage 2 ``P_in``
   * - 0x4060
     - IMF_STAT_N2_POUT
     - RO
     - [23:0] stage 2 ``P_out``
   * - 0x4064
     - IMF_STAT_GAIN
     - RO
     - [0] stage 1 engaged, [1] stage 2 engaged, [13:8] ``g``, [31:16] ``A16``
   * - 0x4068
     - IMF_STAT_THR
     - RO
     - [11:0] ``T``
   * - 0x406C
     - IMF_STAT_BLANKED
     - RO
     - [16:0] blanked samples in the window
   * - 0x4070
     - IMF_STAT_PULSES
     - RO
     - [16:0] pulses in the window
   * - 0x4074
     - IMF_STAT_BLANKED_TOTAL
     - RO
     - blanked samples since reset, saturating
   * - 0x4078
     - IMF_STAT_PULSES_TOTAL
     - RO
     - pulses since reset, saturating
   * - 0x407C
     - IMF_STAT_FLAGS
     - RO
     - sticky: [0] stage 1 ``z``, [1] stage 1 ``y1``, [2] stage 1 ``e``, [3] stage 2 ``z``, [4] stage 2 ``y1``, [5] stage 2 ``e``, [6] requantizer saturated

The reset values give blanking off, both stages off, fixed unity gain and ``WIN`` = 10.
The stage fields decode as ``M`` = 6, ``MU`` = 2, ``H`` = 4, ``R_ON`` = 3.0 and
``R_OFF`` = 1.5, the blanker fields as ``W`` = 8, ``N`` = 4, ``PRE`` = 4, ``POST`` = 16,
``THR`` = 256 (``m`` above 16) and ``K`` = 24, and the gain band as 56 to 80 sixteenths.

Interrupts 11 to 13 (see Interrupts) come from the status bundles: IMF_ENGAGE when a
bundle reports an engage of either stage, IMF_RELEASE for a release and IMF_BLANK_LIMIT
for a window over the blanking limit.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - IMF_APPLY while a transfer is in flight
     - the new applied set is sent after the transfer ends; of several such applies only the last is sent
   * - register write while a transfer is in flight
     - no effect on the transfer, which carries the applied set
   * - load in the step that ends a window
     - the load wins: the window ends without window-end processing and window 0 starts at the load step
   * - sample reset in mid-transfer
     - the sample side drops its acknowledge and returns to the reset state, not loaded; if the request is still up it loads the same set once it leaves reset, otherwise the core side sends the applied set again because the sample side is not loaded; either way the latest applied set ends up loaded
   * - core reset in mid-transfer
     - both sides return to reset (the sample side through its copy of the core reset); the applied set is the reset values
   * - status read across a window end
     - the read copy taken at the IMF_STAT_WINDOW read stays until the next such read; a bundle that arrives meanwhile updates only the live status
   * - status bundle against a W1C of its interrupt bit
     - the event wins
   * - IMF_APPLY and an IMF register write in one cycle
     - cannot meet: only one write is outstanding

Interference test stimulus
~~~~~~~~~~~~~~~~~~~~~~~~~~

The interference tests of the top-level testbench make their interference in the IF
synthesis of the reference model. Noise, satellites and interferers are summed as
complex values, scaled by the gain of a slow AGC and converted by a 4-bit ADC that
rounds to the nearest integer and clips to -8 to 7 on each part.

The AGC holds the continuous part of the input, which is the noise and every CW that is
on, at ``sigma`` = 2 LSB per part. It does not see the pulses, because a real front
end's AGC is far too slow to follow them, so pulses clip at full scale. A CW at a JNR of
``J`` (as a power ratio) therefore leaves the noise at ``2 / sqrt(1 + J)`` LSB per part.
A level step of the whole input, which the AGC has not yet followed, can be applied on
top of this.

The JNR of an interferer is its power over the noise power in the sampled band, which
is ``2 sigma_n^2`` for complex noise of ``sigma_n`` per part. For a pulse train it is
the power while a pulse is on. The interferers are:

.. list-table::
   :header-rows: 1

   * - interferer
     - settings
   * - CW
     - offset from the IF, JNR, optional linear sweep (rate in Hz/s and a span, after which it starts again)
   * - pulse train
     - carrier offset from the IF, JNR, width, period and a jitter of the period (uniform, either sign); every pulse has a random phase

The interferers' random draws use a stream of their own from the model's generator, so
a seed gives the same noise and satellites with or without a jammer, and the tests can
compare the two runs directly.

Expected losses. The table gives the C/N0 loss of the ADC for a weak signal at each
stimulus the tests use, computed before any test run by numerical integration. For one
part of the input with mean ``mu`` (the interferer's instantaneous value) and Gaussian
noise of ``sigma_n``, the mean output, mean square output and slope of the mean output
are exact sums over the 15 thresholds. They are averaged over the phase of the
interferer (4096 phases, or a grid of 512 by 512 for two tones at unrelated
frequencies). The signal gain ``g`` is the mean slope, and the loss is
``-10 log10(g^2 sigma_n^2 / P)`` with ``P`` one of:

* ADC alone: the mean output variance about the mean output at each phase, so the
  interferer and its deterministic products are not counted;
* mitigation off: the mean square output, with the interferer's output counted as white
  noise;
* ideal notch: the mean square output less the power of the interferer's fundamental,
  which is the interferer removed after quantization, its harmonics and
  intermodulation products left in and counted as white noise;
* ideal blanker (pulses): the samples of the blanked fraction set to zero and the rest
  as without pulses.

The pulse row is for 50 us pulses every 500 us (10 % duty, 8000 samples at 16 MSPS),
where ``PRE + POST`` = 20 samples of guard make a blanked fraction of 0.1025. The program
``dv/model/kap_adc_loss.py`` prints the table.

.. list-table::
   :header-rows: 1

   * - interference
     - JNR (dB)
     - ``sigma_n`` (LSB)
     - ADC alone (dB)
     - mitigation off (dB)
     - ideal notch or blanker (dB)
   * - none
     - 
     - 2.000
     - 0.09
     - 0.09
     - 0.09
   * - one CW
     - 12
     - 0.487
     - 1.30
     - 12.34
     - 1.30
   * - two CWs
     - 12 each
     - 0.350
     - 2.25
     - 15.26
     - 2.26
   * - one CW
     - 15
     - 0.350
     - 2.20
     - 15.10
     - 2.21
   * - one CW
     - 20
     - 0.199
     - 4.30
     - 19.84
     - 4.67
   * - pulses, 10 % duty
     - 30
     - 2.000
     - 0.52
     - 4.45
     - 0.56

The tests compare each run with the same seed without the interferer, so the figure to
read against is the difference to the first row. With an ideal notch a CW at 15 dB costs
2.1 dB and two CWs at 12 dB cost 2.2 dB, which leaves about 0.8 dB of the tests' 3 dB for
the notch stages and the requantizer. At 20 dB even an ideal notch leaves 4.6 dB, so
the 20 dB test judges the gain control and not C/N0. Pulses with an ideal blanker cost
``10 log10(1 / (1 - 0.1025))`` = 0.47 dB.

Two effects are left out of the table. The requantizer converts noise held inside the
default gain band (``A16`` from 56 to 80, about 2.2 to 3.2 LSB per part) with a further
loss of 0.05 to 0.07 dB. A CW close to the signal's carrier is despread by the code's
spectrum rather than as white noise, which makes it up to ``10 log10(f_s T_c)`` = 11.9 dB
worse at 16 MSPS than the mitigation-off column says, so that column is the best case.
The same holds for the intermodulation products that the ADC makes of two CWs, which
the ideal-notch column counts as white noise. One of them can land close to a carrier
and cost a few tenths of a dB more than the table gives.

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
     - [0] HAS_GLONASS, [1] HAS_FINE_FREQ, [15:8] CHANNELS, [31:24] major and [23:16] minor release, 0x0100 for release 1.0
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
     - [0] active, [1] commit pending, [4:2] pending kind (0 when none is pending), [5] sample loss, [8] carrier lock, [9] code lock, [10] bit sync, [23:16] sequence number of the last accepted commit
   * - 0x2000 + 32c + 4w
     - LATCH_RES[c][w]
     - RO
     - latch entry of channel c, words w = 0 to 4, see Latch
   * - 0x3000 to 0x3FFF
     - acquisition
     - 
     - see Acquisition registers
   * - 0x4000 to 0x40FF
     - interference mitigation
     - 
     - see Interference mitigation, Registers

Addresses of channels at or above ``CHANNELS`` are unmapped.

Simultaneous AXI accesses: the slave accepts a write (address and data) and a read in
the same cycle. A read that is accepted in the same cycle as a write to the same register
returns the value before the write. Only one write is outstanding: the next write is not
accepted until the B response of the previous one has been taken. Reads are not held up
by an outstanding COMMIT. The ready outputs are registered, so an access offered in the
first cycle after a reset ends is accepted one cycle later. A read of the acquisition
range that gets SLVERR returns 0.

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
The sum is exact, not modulo 2^32, for the limit check.

Limits. The code mode, increment and chip checks apply to a reconfigure and to both
starts; a start with handoff does not check STG_CODE_CHIP, and its propagated chip is
taken modulo L. The handoff era is compared, and the era of a start recorded, in the
decision cycle. The staging registers cannot change while a COMMIT is outstanding, since
the next write waits for its response. A commit is refused (SLVERR, nothing changes)
when:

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

A stop that cancels a pending start writes no entry and takes no sequence number. An
accepted commit that writes an entry takes the channel's next 8-bit commit sequence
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

Every commit landing (not a loop update) advances the channel's 8-bit generation (0
after reset). Starts and reconfigures also advance its 8-bit run number and restart its
16-bit epoch counter. The
carrier phase stays continuous across every landing and only its frequency changes; a
start sets the carrier phase to zero.

Starts. A pending start is judged at the channel's slot in every pass. If ``T_start`` is
within the block (``C <= T_start <= C + 7``) the channel starts at lane ``T_start - C``. If
``T_start < C``, or the block's era differs from the era current when the start was
accepted, the start is late: the channel stays idle, the pending flag clears and
START_LATE is raised. A late start is not a landing, so the generation and run do not
change. Otherwise it keeps waiting.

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

A dump carries the generation, commit sequence number, run, loop parameters and NCO
words under which it was made. A commit landing at its closing epoch counts from the next
dump, so the sequence number of a stop appears in no dump.

Dump queue. The correlator writes every dump into a queue of 128 entries. If the queue is
full the dump is dropped, DUMP_DROPS counts it and DUMP_DROP is raised. Tracking itself
never waits.

Measurement records
-------------------

Each dump yields one record of eight 64-bit beats on the AXI4-Stream, ``tlast`` on the
eighth. Records appear in the order their dumps were written. The measurement FIFO holds
512 beats. Tracking never waits for the stream: when a record does not fit in the FIFO's
free space it is dropped whole, MEAS_DROPS counts it and MEAS_DROP is raised. A record
is taken if at most 504 beats are held at its first beat; a beat leaving in the same
cycle does not count as free. MEAS_LEVEL counts every beat not yet taken by the stream. The stream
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

An entry written by an earlier arm reads with valid 0, also once the sequence number comes
round again after 256 arms. Entries not written since reset read 0. A channel that is
idle, waiting for ``T_start``, has a commit pending, or has its sample-loss flag is
captured with valid 0 and the matching reason bits set. The reason bits are set
independently, so a channel waiting for ``T_start`` has idle, pending and waiting set. A
commit counts as pending until the sample where it lands, and a late start is not
pending in its own block. The phase fields (words 1 to 4) of an idle channel read 0.
The epoch counter of an entry counts the channel's epochs from the start of its run up to
and including sample ``T_L``. It reads 0 at the sample where the run began (a start, or
the landing epoch of a reconfigure), and any later epoch at ``T_L`` counts itself.

LATCH_ARM clears the done and late bits of LATCH_STATUS. A done or late report for the
current arm sets its bit and disarms. A report for an arm that has since been replaced
still raises its interrupt but leaves LATCH_STATUS alone.

Loop updates
------------

The loop processor takes dumps in queue order. For a full dump that is not the first of
its run, and with any loop enabled in the dump's loop parameters, it writes new carrier
and code NCO words into the channel's update slot, tagged with the run number. The
correlator applies an update at the channel's next epoch, and only if it belongs to the
current run. A reconfigure or stop landing at the same epoch wins and the update is
discarded; a retune landing at that epoch applies it. An update is expected at epoch
``k + 1`` exactly when the dump closed at epoch ``k`` was written to the dump queue (not
dropped) and was a full, non-first dump of the current run with a loop enabled. An expected update that is missing raises LOOP_LATE.
An update is applied once. An update that arrives after its epoch is applied at the
channel's following epoch if it still belongs to the current run.
With every loop disabled (loop parameters 0, the reset value) a channel runs open loop on
its configured words.

Loops
-----

The loop processor runs the tracking loops of every channel in hardware. It takes
the dumps in queue order, one at a time, and keeps a state record for each channel.
Each dump either initializes the channel's loops or runs one tracking step. A
tracking step measures the carrier phase, the carrier frequency and the code phase
error from the dump's sums, updates the lock indicators, the C/N0 estimate and the
bit synchronization, and computes new carrier and code NCO words. The words go to the
channel's update slot, and the correlator applies them at the channel's next epoch.
Every dump, whatever its kind, yields one measurement record, and the lock, bit sync,
navigation bit and C/N0 fields of the record are the values after that dump.

All arithmetic below is on exact integers unless a width is given. ``a >>> n`` is an
arithmetic shift right, that is ``floor(a / 2^n)``, and ``a << n`` is ``a x 2^n``.
"Signed n-bit" values are two's complement. Angles are in units of 2^-16 cycle
(65,536 units make a full turn).

Loop parameters
~~~~~~~~~~~~~~~

The 64 loop parameter bits are STG_LOOP1 in [63:32] and STG_LOOP0 in [31:0].

The 64 loop parameter bits travel with each dump (the parameters in force when the dump
was made), so a retune changes the loops from the first dump after it lands. Reserved
bits must be written 0 and are ignored. The value 0 turns every loop and estimator off,
so a run that starts with it writes no update and reports 0 in all record fields of this
section.

.. list-table::
   :header-rows: 1

   * - bits
     - name
     - meaning
   * - [4:0]
     - PLL_K1
     - PLL proportional shift, 0 turns the PLL off
   * - [9:5]
     - PLL_K2
     - PLL integral shift, 0 drops the integral term
   * - [14:10]
     - FLL_KF
     - FLL shift, 0 turns the FLL off
   * - [18:15]
     - DLL_KD
     - DLL shift, 0 turns the DLL off
   * - [21:19]
     - EST_LOG
     - estimator period of 2^EST_LOG dumps, 0 turns C/N0 and both lock detectors off
   * - [25:22]
     - CARR_ON
     - carrier lock threshold, unsigned Q0.4
   * - [29:26]
     - CARR_OFF
     - carrier unlock threshold, unsigned Q0.4
   * - [31:30]
     - PLD_LOG
     - coherent group of 2^PLD_LOG dumps for the phase lock detector
   * - [47:32]
     - AID_RATIO
     - code-to-carrier ratio for carrier aiding, unsigned, ratio x 2^26, 0 turns aiding off
   * - [53:48]
     - CODE_ON
     - code lock threshold in dB-Hz, 0 turns code lock off
   * - [54]
     - BIT_LEN
     - bit length: 0 for 20 epochs, 1 for 10 epochs
   * - [58:55]
     - BS_K
     - bit synchronization count, 0 turns bit synchronization off
   * - [59]
     - FLL_WIDE
     - 1 for the four-quadrant FLL discriminator
   * - [63:60]
     - 
     - reserved, must be written 0; STG_LOOP1 reads them back as written

A loop is enabled when PLL_K1, FLL_KF or DLL_KD is non-zero. AID_RATIO alone enables
nothing.

The shifts set the loop gains relative to the NCO units, so they depend on the sample
rate. With ``N`` samples in a code period, a phase error of one 2^-16 cycle unit moves
the carrier word by ``2^(K-16)``, which removes a fraction ``2^K x N / 2^32`` of that
error per epoch. For GPS at 16 MSPS (``N`` about 16,000) the closed-loop tests use
PLL_K1 = 15, PLL_K2 = 11 and FLL_KF = 10, and DLL_KD = 7, which removes about 6 % of the
code error per epoch. With the FLL on, the FLL cancels the frequency step of the PLL's
proportional term, so the phase error settles at about ``2^K2 / (2^K1 + 2^KF)`` per epoch,
which is why PLL_K2 sits four below PLL_K1. Each doubling of the sample rate takes one off
every shift. A typical set adds
EST_LOG = 5, PLD_LOG = 2, CARR_ON = 13 (0.81), CARR_OFF = 10 (0.63), AID_RATIO = 43,577
(1.023 MHz / 1575.42 MHz), CODE_ON = 30 and BS_K = 8.

Pulling in from a bin edge. A search without the fine stage can hand a channel over up
to 250 Hz off, half of a 500 Hz bin. That is the edge of the narrow FLL discriminator's
range, and with the typical set alone the carrier then runs off. For such a start,
firmware starts the channel with the typical set except for FLL_WIDE = 1 and an FLL_KF
two above the typical shift (12 at 16 MSPS, 13 at 10 MSPS). The four-quadrant
discriminator has a 500 Hz range, so the error stays well inside it, and the faster FLL
shortens the time to carrier lock. Once carrier lock has held over two estimator
periods (the record 2^EST_LOG dumps after the first record with carrier lock still
reports it), firmware retunes the channel to the typical set. A lock at the end of the
first period can be false while the FLL is still pulling in, and a retune to the narrow
set at that point can lose the carrier again. The retune keeps the loop state, so only
the gains change. We do not keep the wide set after lock, because every data bit
transition throws the wide discriminator by half a cycle, which at FLL_KF = 13 moves
the carrier word by about 9.5 Hz at 10 MSPS. For example, a GPS channel at 10 MSPS and
42 dB-Hz handed over 248 Hz and 0.32 chip off reports carrier lock at dump 192, runs
under the typical set from dump 226 and reaches bit sync at dump 420, with a C/N0 of
42.10 dB-Hz (``make test``, gps_pull_in_bin_edge_wide).

Channel state
~~~~~~~~~~~~~

The loop processor keeps the following state for each channel. After a core reset no
channel has valid state.

.. list-table::
   :header-rows: 1

   * - name
     - width
     - contents
   * - ``valid``
     - 1
     - the state belongs to a run; cleared by a core reset and by a stop dump
   * - ``run``, ``epoch``
     - 8, 16
     - run number and epoch counter of the last dump taken
   * - ``f0``, ``inc0``
     - 32, 32
     - carrier word (signed) and code increment of the run's initializing dump
   * - ``nu``
     - 48
     - carrier frequency integrator, the carrier word in [47:16] and 16 bits of fraction;
       it wraps modulo 2^48
   * - ``prev_i``, ``prev_q``, ``prev_ok``
     - 16, 16, 1
     - reduced prompt of the last dump taken, and whether the FLL and the bit
       synchronization may use it
   * - ``count``, ``p_acc``, ``n_acc``
     - 8, 39, 39
     - dumps so far in the estimator period, prompt and noise power sums
   * - ``gi``, ``gq``
     - 31, 31
     - prompt sums of the current coherent group (signed)
   * - ``d_acc``, ``c_acc``
     - 40, 39
     - phase lock detector sums (``d_acc`` signed)
   * - ``cn0``
     - 16
     - C/N0 estimate, dB-Hz in unsigned Q8.8
   * - ``carr_lock``, ``code_lock``, ``bit_sync``
     - 1, 1, 1
     - indicators
   * - ``hist[0..19]``
     - 4 each
     - bit transition histogram, saturating at 15
   * - ``phase``, ``bit_start``
     - 5, 5
     - epoch phase within a bit, and the phase of a bit's first epoch after sync
   * - ``nav_acc``
     - 29
     - prompt I sum of the current bit (signed)

The channel's status bits in CH_STATUS (carrier lock, code lock, bit sync) are
``carr_lock``, ``code_lock`` and ``bit_sync`` while ``valid`` is set, and 0 otherwise.
LOCK_CHANGE is raised whenever the carrier lock or the code lock status bit of a channel
changes, whatever the cause.

Which step a dump takes
~~~~~~~~~~~~~~~~~~~~~~~

A first or partial dump initializes the channel's state and takes no tracking step.
Every other dump takes a tracking step, which continues from the stored state when all
of these hold:

* the channel's state is valid and its ``run`` equals the dump's run number;
* the dump's epoch counter is ``epoch + 1`` modulo 2^16, so no dump of the channel was
  dropped in between.

Otherwise the state is first initialized from the dump and the tracking step then runs on
it. This happens when the queue dropped dumps of the channel. The loops restart, but the
update that the correlator expects is still written.

Initialization sets ``valid`` = 1, ``run`` and ``epoch`` from the dump, ``f0`` = the
dump's carrier word, ``inc0`` = the dump's code increment, ``nu = f0 << 16`` (modulo
2^48), ``prev_i = PI >>> 8``, ``prev_q = PQ >>> 8``, ``prev_ok`` = 0, and every other
field 0. The record of a first or partial dump carries 0 in the carrier lock, code lock,
bit sync, navigation bit valid, navigation bit and C/N0 fields, and no update is written.

Tracking step
~~~~~~~~~~~~~

``PI``, ``PQ``, ``EI``, ``EQ``, ``LI``, ``LQ``, ``NI`` and ``NQ`` are the dump's 24-bit
signed sums. The steps run in the order below, and each sees the state as the earlier
steps left it.

1. Reduced values, each signed 16-bit: ``ir = PI >>> 8``, ``qr = PQ >>> 8``,
   ``inr = NI >>> 8``, ``qnr = NQ >>> 8``.

2. Estimators. If EST_LOG is 0, ``count``, ``p_acc``, ``n_acc``, ``gi``, ``gq``,
   ``d_acc``, ``c_acc``, ``cn0``, ``carr_lock`` and ``code_lock`` are set to 0 and the
   step ends. Otherwise, with ``g = min(PLD_LOG, EST_LOG)``:

   * ``p_acc += ir^2 + qr^2``, ``n_acc += inr^2 + qnr^2``, ``gi += PI``, ``gq += PQ``,
     ``count += 1``;
   * if ``count`` is now a multiple of 2^g, the coherent group ends:
     ``ig = gi >>> (8 + g)`` and ``qg = gq >>> (8 + g)``, each limited to -2^15 and
     2^15 - 1 (the limit only acts after a retune has changed PLD_LOG or EST_LOG
     mid-group), ``d_acc += ig^2 - qg^2``,
     ``c_acc += ig^2 + qg^2``, and ``gi = gq = 0``;
   * if ``count >= 2^EST_LOG``, the estimator period ends with the three evaluations
     below, and then ``count``, ``p_acc``, ``n_acc``, ``gi``, ``gq``, ``d_acc`` and
     ``c_acc`` are set to 0.

   C/N0. With ``s = p_acc - n_acc``: if ``s <= 0`` or ``n_acc = 0``, ``cn0 = 0``;
   otherwise ``cn0 = ((LOG(s) - LOG(n_acc)) x 771) >>> 10 + 7680``, limited to 0 and
   65,535. This is 10 log10 of the signal-to-noise power ratio per dump plus 30 dB for the
   1 ms period, in Q8.8. With 4-bit samples the mean estimate after carrier lock is within
   1 dB of the signal's C/N0, and each estimate over 16 or more dumps within 4 dB.

   Code lock. If CODE_ON is 0, ``code_lock = 0``. Otherwise ``code_lock`` is set when
   ``cn0 >= CODE_ON x 256`` and cleared when ``cn0 < CODE_ON x 256 - 512``, and is kept
   in between.

   Carrier lock. ``q = DIV(|d_acc|, c_acc)``, an estimate of cos 2φ in Q0.16. If
   CARR_ON is 0, ``carr_lock = 0``. Otherwise a clear ``carr_lock`` is set when
   ``d_acc >= 0`` and ``q >= CARR_ON x 4096``, and a set ``carr_lock`` is cleared when
   ``d_acc < 0`` or ``q < CARR_OFF x 4096``.

3. PLL discriminator: ``phi = ANGLE(PI, PQ)``, the Costas phase error atan(PQ / PI).

4. FLL discriminator. If ``prev_ok`` is 0, ``omega = 0``. Otherwise
   ``cross = prev_i x qr - prev_q x ir``, ``dot = prev_i x ir + prev_q x qr`` and
   ``omega = ANGLE(dot, cross)``, the phase advance of the prompt since the last dump.
   With FLL_WIDE = 1 the wide form of ANGLE is used.

   The narrow form folds ``dot`` into the right half-plane, so a data bit flip between
   the two dumps does not throw the FLL by half a cycle. Its range is a quarter cycle per
   epoch (250 Hz for a 1 ms period). The wide form doubles the range and is meant for
   signals without data, and for the pull-in from a bin edge described under Loop
   parameters.

5. DLL discriminator: ``mE = MAG(EI, EQ)``, ``mL = MAG(LI, LQ)``,
   ``q = DIV(|mE - mL|, mE + mL)``, and ``dq = q >>> 1`` if ``mE >= mL``, else
   ``-(q >>> 1)``. ``dq`` is the normalized early-minus-late envelope in Q1.15. It is
   positive when the signal is ahead of the prompt replica.

6. Bit synchronization and navigation bits. ``B`` is 20, or 10 with BIT_LEN = 1. First
   ``phase = phase + 1``, or 0 if that is ``B`` or more (a retune may shorten ``B``). A transition is seen when
   ``prev_ok`` is 1 and the sign bits of ``ir`` and ``prev_i`` differ.

   If ``bit_sync`` is 0, ``carr_lock`` (after step 2) is 1, BS_K is not 0 and a
   transition is seen, then ``hist[phase]`` is incremented (saturating at 15). After such
   an increment, and only then, if ``hist[phase] >= BS_K`` and ``2 x hist[j] < hist[phase]`` for every other ``j`` of the
   20 bins, then ``bit_sync = 1`` and ``bit_start = phase``.

   If ``bit_sync`` is 1 (including a sync reached just now), then ``nav_acc = PI`` when
   ``phase = bit_start`` and ``nav_acc += PI`` otherwise. If the next phase (``phase +
   1``, or 0 if that reaches ``B``) equals ``bit_start``, this dump ends a bit: its
   record has navigation bit valid = 1 and navigation bit = 1 when ``nav_acc < 0``, else
   0. The Costas loop leaves the sign of the data ambiguous, so firmware resolves the
   polarity from the preamble.

7. Carrier loop, on ``nu`` modulo 2^48 with ``phi`` and ``omega`` sign-extended:

   * if PLL_K1 and PLL_K2 are both non-zero, ``nu += phi << PLL_K2``;
   * if FLL_KF is non-zero, ``nu += omega << FLL_KF``;
   * ``t = nu + (phi << PLL_K1)`` if PLL_K1 is non-zero, else ``t = nu`` (modulo 2^48);
   * the new carrier word ``f_new`` is ``t[47:16]``, read as signed.

8. Code loop. ``a = (f_new - f0) >>> 6`` limited to -2^17 and 2^17 - 1,
   ``aid = (a x AID_RATIO) >>> 20`` and ``dll = (dq << DLL_KD) >>> 9`` if DLL_KD is
   non-zero, else 0. The new code increment ``inc_new = inc0 + aid + dll`` is limited to
   0x0100_0000 and 0x1FFF_FFFF, the range a commit may set.

9. If a loop is enabled, the update ``{run, inc_new, f_new}`` is written to the channel's
   update slot. Then ``prev_i = ir``, ``prev_q = qr``, ``prev_ok = 1`` and ``epoch`` takes
   the dump's epoch counter.

The record of a tracking dump carries ``carr_lock``, ``code_lock``, ``bit_sync`` and
``cn0`` as they stand after these steps, and the navigation bit of step 6.

A stop dump takes its step like any other and then clears ``valid``, so the channel's
status bits read 0 after its record. Its update, if any, is written and then discarded by
the correlator because the stop lands at that epoch.

ANGLE and MAG
~~~~~~~~~~~~~

Both come from one vectoring CORDIC on a vector ``(x0, y0)``. If ``x0 = y0 = 0`` the
angle and the magnitude are 0. Otherwise the vector is first moved into the right
half-plane: if ``x0 < 0`` then ``x = -x0``, ``y = -y0``, else ``x = x0``, ``y = y0``. The
angle accumulator ``z`` starts at 0, except in the wide form with ``x0 < 0``, where it
starts at 0x8000. Then for ``i = 0`` to 13, with all three updated from the old values:

* if ``y >= 0``: ``x += y >>> i``, ``y -= x >>> i``, ``z += A[i]``;
* if ``y < 0``: ``x -= y >>> i``, ``y += x >>> i``, ``z -= A[i]``.

``z`` is kept modulo 2^16. ANGLE is the final ``z`` read as signed 16-bit, and MAG is
the final ``x``, which is about 1.6468 times the length of the vector. The table is
``A[i] = round(2^16 atan(2^-i) / 2π)``:

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
     - 12
     - 13
   * - A[i]
     - 8192
     - 4836
     - 2555
     - 1297
     - 651
     - 326
     - 163
     - 81
     - 41
     - 20
     - 10
     - 5
     - 3
     - 1

For example, ANGLE(3 x 2^20, 4 x 2^20) = 9,673 (53.13 degrees) and its MAG is
8,633,766; ANGLE(-3 x 2^20, 4 x 2^20) = -9,673 in the narrow form and 23,095 in the wide
form.

DIV
~~~

``DIV(n, d)`` with ``0 <= n <= d`` is a restoring division that returns 16 quotient bits.
If ``d = 0`` it returns 0. Otherwise ``r = n`` and ``q = 0``, and 16 times:
``r = 2r``, ``q = 2q``, and if ``r >= d`` then ``r -= d`` and ``q += 1``. The result is
``q``, which is ``floor(n x 2^16 / d)`` for ``n < d`` and 65,535 for ``n = d``. For
example DIV(1, 3) = 21,845.

LOG
~~~

``LOG(x)`` for ``x >= 1`` is ``log2(x)`` in units of 2^-10. With ``e`` the position of the
leading one of ``x`` (``2^e <= x < 2^(e+1)``) and ``f`` the six bits below it,
``f = (x << 6 >>> e) - 64``, ``LOG(x) = 1024 e + T[f]`` with
``T[f] = round(1024 log2(1 + f / 64))``:

.. list-table::
   :header-rows: 1

   * - f
     - T[f] to T[f+7]
   * - 0
     - 0, 23, 45, 68, 90, 111, 132, 153
   * - 8
     - 174, 194, 214, 234, 254, 273, 292, 311
   * - 16
     - 330, 348, 366, 384, 402, 419, 436, 454
   * - 24
     - 470, 487, 504, 520, 536, 552, 568, 584
   * - 32
     - 599, 614, 629, 644, 659, 674, 689, 703
   * - 40
     - 717, 731, 745, 759, 773, 787, 800, 813
   * - 48
     - 827, 840, 853, 866, 879, 891, 904, 916
   * - 56
     - 929, 941, 953, 965, 977, 989, 1001, 1012

For example LOG(100) = 6 x 1024 + T[36] = 6,803, and with ``p_acc = 4 x 2^25`` and
``n_acc = 2^25`` the C/N0 is ``((LOG(3 x 2^25) - LOG(2^25)) x 771) >>> 10 + 7680`` =
8,902 (34.77 dB-Hz).

Timing
~~~~~~

The loop processor takes at most 300 core cycles per dump, record included. The update
of a dump is written before the record's last beat and never while the correlator has
the channel in flight.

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
   * - 11
     - IMF_ENGAGE
     - a status bundle reported that a notch stage engaged
   * - 12
     - IMF_RELEASE
     - a status bundle reported that a notch stage released
   * - 13
     - IMF_BLANK_LIMIT
     - a status bundle reported a window over the blanking limit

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

Acquisition
-----------

The acquisition engine searches a 10 ms snapshot of the sample stream for up to 32
codes at a time. The front end mixes every sample down with the acquisition IF,
resamples the result to exactly 2,048 complex 8-bit samples per millisecond and writes
it into a ring of 20,480 samples. A search freezes the ring, and the sequencer then
correlates the snapshot with each requested code by FFT: for every Doppler bin and
every non-coherent millisecond one 2,048-sample frame passes through the Doppler
rotator, the forward FFT, a multiply by the conjugate code spectrum, the inverse FFT and
a magnitude-squared stage, and is added into a non-coherent sum. The best bin's peak
and second peak decide detection, a fine stage refines the Doppler of a detected code,
and each code yields one entry in the result queue.

Front end
~~~~~~~~~

The front end takes every block from the block bus. Its settings are the front
configuration: the IF word ``IF``, the resampler word ``R`` and the output shift ``SH``.
While no request is running and the request queue is empty, the front configuration
follows the registers ACQ_IF, ACQ_RATE and ACQ_FE_SHIFT. A running request sets it to the
values captured when that request was pushed.

The front end restarts at the first block after a core reset, at every block that
follows a gap (known or unknown length), at the first block after the front
configuration changes value, and at the first block after a frozen snapshot is
released. A restart at the block tagged ``C0`` sets the IF phase ``theta``, the
resampler phase ``rho`` and both accumulators to 0 and the output index to 0. From
there every input sample ``(I, Q)`` (4-bit) is processed in order, exactly as follows.

1. ``i = theta[31:24]``, ``c = COS[i]``, ``s = SIN[i]``, where
   ``COS[i] = round(127 cos(2 pi (i + 0.5) / 256))`` and
   ``SIN[i] = round(127 sin(2 pi (i + 0.5) / 256))``. For ``i = 0`` to 7 the cosine
   is 127, 127, 127, 127, 126, 126, 125, 125.
2. ``aI = aI + (I c + Q s)`` and ``aQ = aQ + (Q c - I s)``.
3. ``theta = (theta + IF) mod 2^32``.
4. If ``rho + R >= 2^32`` the sample closes an output sample: the output is
   ``(sat8(rnd(aI, SH)), sat8(rnd(aQ, SH)))`` and both accumulators return to 0.
5. ``rho = (rho + R) mod 2^32``.

Here ``rnd(a, n) = floor((a + 2^(n-1)) / 2^n)`` for ``n > 0`` and ``rnd(a, 0) = a``,
and ``sat8`` clamps to -128 to 127. The first input sample of an output sample is the
sample after the one that closed the previous output (for output 0, sample ``C0``).
For ``f_s`` samples per second, ``R = round(2,048,000 x 2^32 / f_s)`` gives 2,048
outputs per millisecond (0x20C4_9BA6 at 16 MSPS). ``R`` must be at least 0x0400_0000.

Snapshot ring
~~~~~~~~~~~~~

Output ``j`` since the restart is written at ring position ``j mod 20480``. The ring
is divided into 40 segments of 512 samples. It is valid once 20,480 outputs have been
written since the restart, which takes 10 ms. A restart makes it invalid again.

A search holds the ring. The ring freezes at the first segment boundary at which it is
valid while held, that is after output ``J - 1`` has been written, with ``J`` a
multiple of 512 and ``J >= 20480``. The snapshot is outputs ``J - 20480`` to ``J - 1``,
and snapshot sample ``n`` is output ``J - 20480 + n``. While the ring is frozen no
output is written, gaps and configuration changes are ignored, and blocks are still
taken from the bus. The snapshot carries:

* ``T_s``, the sample count of the first input sample of snapshot sample 0;
* its era, the era of block ``C0`` (every gap restarts the ring, so a snapshot never
  spans two eras);
* its power ``P``, the sum of ``I^2 + Q^2`` over the 20,480 snapshot samples (30 bits);
* the ring start ``C0``.

A request that starts while the ring is invalid, or not at a segment boundary, waits.
From a valid ring the wait for the boundary is at most 512 outputs (0.25 ms).

The ring is released when a request completes, unless the request at the head of the
queue at that moment has REUSE set and the same front configuration. That request then
starts on the same snapshot with no wait and reports the same ``T_s``. Otherwise the
front end restarts at the next block, and the next snapshot is valid 10 ms later.

Search order
~~~~~~~~~~~~

Requests run one at a time in push order. A request searches the codes whose bits are
set in ACQ_CODES, in ascending entry number. For each code it searches bins
``b = 0`` to ``BINS - 1`` in ascending order, with the rotator word
``w_b = (BIN_START + b x BIN_STEP) mod 2^32``, and for each bin the non-coherent
milliseconds ``m = 0`` to ``K - 1`` (``K`` = ACQ_NONCOH). Millisecond ``m`` uses snapshot
samples ``2048 m`` to ``2048 m + 2047``. Every code yields exactly one result entry,
detected or not, in code order. A rotator word is a frequency in units of
2,048,000 / 2^32 Hz (2,097.152 words per Hz) relative to the IF, so the default 29
bins from -7 kHz to +7 kHz in 500 Hz steps are ``BIN_START = 0xFF20_0000``
(-14,680,064) and ``BIN_STEP = 0x0010_0000``.

Correlation
~~~~~~~~~~~

The rotator takes snapshot sample ``2048 m + k`` (``k = 0`` to 2,047) as
``(I, Q)`` (8-bit) and the phase ``phi = (k x w_b) mod 2^32``, which restarts at 0 for
every frame. With ``c`` and ``s`` from the table above at ``phi[31:24]``, the rotated
sample is ``y = (I c + Q s) + j (Q c - I s)``. The replica ``r[k]`` of a code is +1 for
chip bit 0 and -1 for chip bit 1 of chip ``floor(k L / 2048)``, with ``L`` = 1,023
(mode 0) or 511 (mode 1) and the chips defined in Tracking arithmetic.

For every frame the engine computes a scaled estimate of the circular correlation

``c_m[tau] = sum over k of y_m[k] r[(k - tau) mod 2048]``, ``tau = 0`` to 2,047,

and adds ``|c_m[tau]|^2`` into the bin's non-coherent sum. Two exponents fix the scale.
They are chosen before the frames, so all frames of a code share one scale and peaks
compare across bins.

Each kind of FFT frame halves its words a set number of times ``h``, given below, and
one rule places those halvings on the frame's ``S`` radix-2 stages (11 at 2,048 points,
8 at 256, stage 0 first). An excess starts at ``2h - S``. At each stage ``s = 0`` to
``S - 1`` it grows by 1, and if it is then above 0, stage ``s`` halves its output and
the excess drops by 2. A halving rounds half away from zero. For example, six halvings
in 11 stages fall on stages 0, 1, 3, 5, 7 and 9, and one halving falls on stage 9. The
rule is the FFT engine's own shift schedule, and it keeps the halvings late, where the
words are large, so that their rounding adds little gain.

* The search exponent ``E_f`` comes from the snapshot power:
  ``E_f = min(11, max(-4, floor((bitlength(P) - 19) / 2)))``, where ``bitlength(x)`` is
  the number of bits of ``x`` (0 for 0). The forward FFT takes ``y x 2^max(0, -E_f)``
  and halves ``max(0, E_f)`` times.
* The code exponent ``E_c`` comes from the code spectrum. The code FFT takes
  ``2^17 r`` and halves at every stage. Its output, rounded to a quarter
  (``rnd(v, 2)``) and saturated to 16 bits per component, is the stored spectrum
  ``C``, which is about 16 times the DFT of ``r``. With ``M`` the largest ``|Re C|``
  or ``|Im C|`` over all 2,048 bins, ``E_c = bitlength(M)``. The product of the
  forward output and ``conj(C)`` is shifted down by ``E_c`` with rounding and
  saturated to 20 bits, and the inverse FFT halves six times.

Each inverse output ``(u, v)`` gives the magnitude ``floor((u^2 + v^2) / 256)``, and
the non-coherent sum ``S[tau]`` of a bin adds the ``K`` magnitudes with saturation at
2^32 - 1. With ``E = E_f + E_c``,

``S[tau] = 2^(10 - 2E) x sum over m of |c_m[tau]|^2``

to within the rounding of the FFTs. Both exponents are reported with every result.

Accuracy of the sums
~~~~~~~~~~~~~~~~~~~~

``S_ref[tau]`` is the right side of that equation for the same snapshot and replica,
computed in double precision (the tests use NumPy) and clamped at 2^32 - 1 like ``S``.
The acquisition tests compare ``S`` with it by two figures: the error energy over the
2,048 sums of a bin at least 40 dB below the reference energy, and peaks within 2 %.
The snapshots of the tests meet both, but neither figure holds for every snapshot,
because how close ``S`` comes to ``S_ref`` depends on the level of the sums, and ``P``
does not set that level. ``E_f`` follows the power of the whole snapshot, while the
sums of a bin follow the power of their ``K`` frames and how that power falls on the
spectrum of the replica. A frame that holds little of ``P`` gives sums close to the
rounding of the FFTs. So does a frame whose power lies where the replica's spectrum is
weak, such as near 1.024 MHz from the bin, even when it holds more than its share of
``P``.

What holds for every snapshot is a bound with an allowance. It needs only that no word
saturates: no FFT stage (FFT_SAT stays 0), no component of the stored spectrum and no
component of the product. The last two hold while every component of ``16 DFT(r)`` is
below 32,700 and every component of ``2^(4 - E) DFT(y_m) conj(DFT(r))`` below 2^18,
with ``DFT`` the 2,048-point transform. For frame ``m`` of a bin let

* ``Y_m = 2^(10 - 2E) x sum over k of |y_m[k]|^2``, the mean of the sums that one frame
  of white noise of the same power would give, and
* ``Z_m = 2^(10 - 2E) x sum over tau of |c_m[tau]|^2``, the frame's part of the
  reference summed over ``tau``.

With

``u_m = 0.12 sqrt(Y_m) + 0.00022 sqrt(Z_m) + 8.4 + G / 2^E_c``  and
``U = sum over m of u_m^2``,

where ``G`` is 54,100 for ``E_f`` of 0 or less, and 28,500, 17,000, 12,400, 11,400 and
12,100 for ``E_f`` of 1 to 5 (``P`` stays below 2^30, so ``E_f`` never exceeds 5),
every sum of every bin satisfies

``S_ref - 2 sqrt(U S_ref) - K <= S <= S_ref + 2 sqrt(U S_ref) + U``.

Two bounds follow from it for every snapshot, up to their edges:

* PEAK is within ``2 sqrt(U PEAK_ref) + U + K`` of the reference peak ``PEAK_ref``.
  That is within 2 % wherever ``PEAK_ref >= 10,200 (U + K)``.
* The error energy over the 2,048 sums of a bin is at most
  ``(2 sqrt(U x sum over tau of S_ref) + 45.3 (U + K))^2``. That is 40 dB below the
  reference energy only where it is at most 10^-4 of it.

The constants take the engines' arithmetic at its worst. Every rounding in the code,
forward and inverse FFTs and in the product is taken at half an LSB, and all of them
add in phase. Every twiddle and every component of the stored spectrum is taken at its
largest error. The first term of ``u_m`` covers the errors of the stored spectrum and
of the forward twiddles, which grow with the frame. The second covers those of the
inverse twiddles, which grow with the correlation. 8.4 covers the rounding in the
product and in the inverse FFT, and ``G / 2^E_c`` the rounding in the forward FFT as
the stored spectrum weighs it. Because it is a worst case, the allowance is wide. For
example, with ``K = 1``, ``E_f = 3`` and ``E_c = 12``, a frame of white noise with
``Y_m = 50,000`` (its share of a snapshot with ``P`` near 32.5 million) has ``u_m``
near 40. The 2 % bound on the peak then holds only for peaks above about 17 million,
25 dB above the mean of the sums, and the bound on the error energy of a bin of such
noise comes to about 11 dB below the reference energy.

Peak, second peak and detection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each bin the peak is the largest ``S[tau]`` and its index the smallest ``tau``
holding that value. The second peak is the largest ``S[tau]`` whose circular distance
from the peak index is more than 2 (``min(|d|, 2048 - |d|) > 2``). The best bin is the
bin with the largest peak, the lowest bin on a tie. Both are tracked while the sums
stream by. The code is detected when

``PEAK > 0`` and ``PEAK x 256 >= THRESHOLD x SECOND``

with THRESHOLD in unsigned Q8.8 (0x01CD is 1.80). Both products are exact integers.
A snapshot without energy gives PEAK 0 and SECOND 0, and the first condition keeps
such a request from declaring every code present.

The code phase at ``T_s`` follows from the peak index ``tau`` of the best bin: with
``q = (2048 - tau) mod 2048`` and ``v = q x L``, the chip is ``floor(v / 2048)`` and the
fraction (Q0.32) is ``(v mod 2048) x 2^21``. These are the values that the Handoff
paragraph takes as the result chip and fraction at ``T_s``.

Fine frequency
~~~~~~~~~~~~~~

When the build has ``HAS_FINE_FREQ = 1``, the request has FINE set and the code is
detected, the fine stage refines the Doppler. With ``b`` the best bin and ``tau`` its
peak index, it forms for every snapshot sample ``n = 0`` to 20,479

``z_n = r[(n - tau) mod 2048] x y_n``,

where ``y_n`` is the rotated sample with the continuous phase ``(n x w_b) mod 2^32``.
It sums ``z_n`` over 80 dumps of 256 samples (``d_0`` to ``d_79``), scales each dump to
``e = sat16(rnd(d, E_f + 7))`` per component, and squares it to
``q = sat20(Re(e)^2 - Im(e)^2) + j sat20(2 Re(e) Im(e))``, which removes the data sign.
The 80 values, padded with 176 zeros, go through a 256-point forward FFT that halves
six times (stages 0 to 4 and 6). The fine bin ``k`` is the index of the largest
``Re^2 + Im^2`` of its output (the lowest index on a tie), read as signed
(``k - 256`` for ``k >= 128``). A step is 15.625 Hz, which is ``2^15`` rotator words,
so the reported Doppler word is ``w_b + k x 2^15``. A data-bit flip inside the snapshot
does not move the peak.

Without the fine stage, or when it does not run, the Doppler word is ``w_b`` and the
fine bin is 0.

Results
~~~~~~~

The result queue holds 32 entries. The head entry is shown in ACQ_RES_W0 to
ACQ_RES_W7, and a write to ACQ_RES_POP removes it. When the queue is full the
sequencer waits until there is room, and never drops a result. A read of a result word
after a pop returns the new head. ACQ_RESULT is raised as each entry is pushed.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - W0
     - [0]
     - VALID: the queue is not empty (all other words read 0 when it is)
   * - W0
     - [1], [2]
     - DETECTED, FINE (the fine stage ran)
   * - W0
     - [7:4]
     - era of the snapshot
   * - W0
     - [12:8]
     - code entry
   * - W0
     - [20:16]
     - best bin ``b``
   * - W0
     - [31:24]
     - tag of the request
   * - W1
     - [31:0]
     - ``T_s`` bits [31:0]
   * - W2
     - [15:0], [25:16]
     - ``T_s`` bits [47:32], chip at ``T_s``
   * - W3
     - [31:0]
     - chip fraction at ``T_s`` (Q0.32)
   * - W4
     - [31:0]
     - Doppler word, signed, in rotator words
   * - W5
     - [31:0]
     - PEAK, the best bin's peak ``S``
   * - W6
     - [31:0]
     - SECOND, the best bin's second peak
   * - W7
     - [10:0]
     - peak index ``tau``
   * - W7
     - [15:11]
     - code exponent ``E_c`` (0 to 16)
   * - W7
     - [23:16]
     - fine bin ``k``, signed
   * - W7
     - [28:24]
     - search exponent ``E_f``, signed

The Doppler in Hz is the signed word times 2,048,000 / 2^32. For a tracking channel at
sample rate ``f_s`` the carrier Doppler word is the Doppler in Hz times
``2^32 / f_s``.

Requests, abort and queues
~~~~~~~~~~~~~~~~~~~~~~~~~~

A write to ACQ_PUSH captures every search setting (ACQ_IF, ACQ_RATE, ACQ_FE_SHIFT,
ACQ_BIN_START, ACQ_BIN_STEP, ACQ_BIN_COUNT, ACQ_CODES, ACQ_NONCOH, ACQ_THRESHOLD and
ACQ_OPTIONS) into a new entry of the request queue and gives it the next 8-bit tag
(1 to 255, then 1 again). Later register writes change no queued or running request.
Up to four requests wait in the queue beside the running one. A push gets SLVERR and
changes nothing when the queue holds four requests, ACQ_CODES is 0, ACQ_BIN_COUNT is not
1 to 32, ACQ_NONCOH is not 1 to 10, or ACQ_RATE is below 0x0400_0000.

A request starts, leaving the queue, in the cycle after the previous one completes, or
at most two cycles after its push when the sequencer is idle. It completes when its
last result has been pushed. ACQ_DONE is raised at every completion, whether normal or
aborted.

A write to ACQ_ABORT aborts the running request. Everything the sequencer does up to and
including the cycle in which it acknowledges the write (the cycle before
``s_axil_bvalid`` rises for it) stands, so a frame issued in that
cycle runs to its end and a result pushed in that cycle stays in the queue. From the
next cycle on no frame is issued and no result of the request is pushed. The partial
code and every result not yet pushed are discarded, including a result that waits for
room in the result queue and a code whose last frame is still in the engines. A wait
for the ring or for room ends at once, and WAIT_RING or WAIT_QUEUE clears. The request
completes as aborted (ACQ_STATUS.ABORTED, ACQ_DONE) with no result entry of its own as
soon as the frames already issued have left the engines. With no frame in the engines,
as in a wait for the ring, ACQ_DONE is raised within 10 cycles of the write. In every
case it is raised within 10,000 cycles of the write. Results pushed before the abort
stay in the queue. Queued requests are not affected and start in turn.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - abort with no request running
     - OKAY, no effect
   * - abort in the cycle the running request pushes its last result, or after
     - OKAY, no effect: the request completed normally and ABORTED stays 0
   * - abort in the cycle another result of the running request is pushed
     - the result stays in the queue and raises ACQ_RESULT
   * - pop, then abort while a result waits for room
     - the waiting result is pushed in the cycle after the pop and stays (the sequencer serves one register access at a time, so a pop and an abort never act in the same cycle)
   * - abort, then push
     - the pushed request is queued and starts after the aborted one completes
   * - push while a request is being aborted
     - queued as usual; the abort applies only to the request running when it was written
   * - pop against a result push
     - both act; a pop of an empty queue does nothing
   * - push to a full request queue
     - SLVERR, nothing changes
   * - code table write to an entry that a running or queued request uses
     - SLVERR, nothing changes
   * - register write while a request runs
     - takes effect for later pushes (and for the front when the sequencer is idle)

No result of an aborted request is pushed after the ABORT write is acknowledged.

Code table
~~~~~~~~~~

The code table holds 32 entries with the fields of a channel's code configuration
(mode, G1 and G2 feedback masks, initial states and output masks). An entry is used by
a request whose ACQ_CODES bit for it is set, from the push until the request
completes. A write to any register of a used entry gets SLVERR and changes nothing.
With ``HAS_GLONASS = 0`` a write of mode 1 gets SLVERR. Entries read 0 after reset.

Timing
~~~~~~

The forward engine runs every frame back to back: per code one code FFT (overlapped
with the previous code's last frame) and ``BINS x K`` correlation frames of 2,048
cycles. A fine stage runs beside those frames. It strips the code from the 20,480
snapshot samples, one per cycle, and then takes one 256-cycle frame of the forward
engine ahead of any other frame. Each code that the fine stage refines adds at most
23,010 cycles to the request (22,946 for a 511-chip code). The whole stage is added when
the code is the last of the request, and down to about its 256-cycle frame when later
codes' frames run beside it. ACQ_CYCLES counts the core cycles
of a request from its start to its completion, and ACQ_RING_WAIT the part of them
spent waiting for the ring. A search of 32 codes, 29 bins and ``K = 4`` that starts with
the ring valid completes in at most 9,000,000 cycles, including the wait for a segment
boundary.

FFT saturation sets the sticky ACQ_STATUS.FFT_SAT bit, which raises FFT_SAT as it
sets, and results are still reported. The sums, peaks and bins of a request during which an FFT stage
saturated are not specified to the bit, because the engines' internal word widths are
not part of this specification. A write to ACQ_SAT_CLEAR clears the bit.

Acquisition registers
~~~~~~~~~~~~~~~~~~~~~

Registers follow the rules of the register map. The settings registers below take
effect at the next push. Reset values are 0 unless given.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x3000
     - ACQ_IF
     - W
     - IF word per input sample
   * - 0x3004
     - ACQ_RATE
     - W
     - resampler word ``R``, reset 0x20C4_9BA6 (16 MSPS)
   * - 0x3008
     - ACQ_FE_SHIFT
     - W
     - [3:0] output shift ``SH``, reset 5
   * - 0x300C
     - ACQ_BIN_START
     - W
     - signed rotator word of bin 0, reset 0xFF20_0000 (-7 kHz)
   * - 0x3010
     - ACQ_BIN_STEP
     - W
     - rotator word step, reset 0x0010_0000 (500 Hz)
   * - 0x3014
     - ACQ_BIN_COUNT
     - W
     - [5:0] bins, 1 to 32, reset 29
   * - 0x3018
     - ACQ_CODES
     - W
     - one bit per code table entry
   * - 0x301C
     - ACQ_NONCOH
     - W
     - [3:0] non-coherent milliseconds ``K``, 1 to 10, reset 4
   * - 0x3020
     - ACQ_THRESHOLD
     - W
     - [15:0] ratio threshold, unsigned Q8.8, reset 0x01CD
   * - 0x3024
     - ACQ_OPTIONS
     - W
     - [0] FINE, reset 1 (reads 0 and is ignored with ``HAS_FINE_FREQ = 0``), [1] REUSE
   * - 0x3040
     - ACQ_PUSH
     - WO
     - any write pushes a request
   * - 0x3044
     - ACQ_ABORT
     - WO
     - any write aborts the running request
   * - 0x3048
     - ACQ_SAT_CLEAR
     - WO
     - any write clears FFT_SAT
   * - 0x3050
     - ACQ_STATUS
     - RO
     - [0] BUSY, [1] RING_VALID, [2] RING_HELD, [3] WAIT_RING, [4] WAIT_QUEUE,
       [5] ABORTED (the last completed request was aborted), [6] FFT_SAT,
       [10:8] requests waiting, [21:16] results in the queue
   * - 0x3054
     - ACQ_TAGS
     - RO
     - [7:0] tag of the last accepted push, [15:8] tag of the running request (0 when
       idle), [23:16] tag of the last completed request
   * - 0x3058
     - ACQ_CYCLES
     - RO
     - cycles of the running or last request, saturating
   * - 0x305C
     - ACQ_RING_WAIT
     - RO
     - cycles of the running or last request spent waiting for the ring, saturating
   * - 0x3060
     - ACQ_SNAP_TS_LO
     - RO
     - ``T_s`` [31:0] of the last frozen snapshot
   * - 0x3064
     - ACQ_SNAP_TS_HI
     - RO
     - [15:0] ``T_s`` [47:32]
   * - 0x3068
     - ACQ_SNAP_START_LO
     - RO
     - ring start ``C0`` [31:0] of the last frozen snapshot
   * - 0x306C
     - ACQ_SNAP_START_HI
     - RO
     - [15:0] ``C0`` [47:32]
   * - 0x3070
     - ACQ_SNAP_POWER
     - RO
     - [29:0] snapshot power ``P``
   * - 0x3074
     - ACQ_SNAP_INFO
     - RO
     - [3:0] era, [12:8] ``E_f`` (signed), [16] a snapshot has been frozen since reset
   * - 0x3080 + 4w
     - ACQ_RES_W0 to W7
     - RO
     - head result entry, see Results
   * - 0x30A0
     - ACQ_RES_POP
     - WO
     - any write removes the head entry
   * - 0x30B0
     - ACQ_CORR_INDEX
     - W
     - [10:0] index into the published sums; reads the current index
   * - 0x30B4
     - ACQ_CORR_DATA
     - RO
     - published ``S[index]``; each read advances the index by 1 (mod 2,048)
   * - 0x30B8
     - ACQ_CORR_INFO
     - RO
     - [0] valid, [12:8] code entry, [20:16] bin, [31:24] request tag of the published sums
   * - 0x3200 + 16e
     - ACQ_TBL_MODE[e]
     - W
     - [0] code mode of entry ``e``
   * - 0x3204 + 16e
     - ACQ_TBL_POLY[e]
     - W
     - [9:0] G1 feedback mask, [25:16] G2 feedback mask
   * - 0x3208 + 16e
     - ACQ_TBL_INIT[e]
     - W
     - [9:0] G1 initial state, [25:16] G2 initial state
   * - 0x320C + 16e
     - ACQ_TBL_TAPS[e]
     - W
     - [9:0] G1 output mask, [25:16] G2 output mask

The published sums are the sums ``S`` of the best bin of the last code that finished
its coarse search. They stay until the next code finishes. A read of ACQ_CORR_DATA
while ACQ_CORR_INFO.valid is 0 returns 0.
