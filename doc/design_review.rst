Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and
the plan, and a second time later from the same two documents. Each row gives the
failing case they showed, its severity, the fix now in the design, and the test or run
that covers it. Test names are those of ``dv/tests/cases/regression.list`` and
``dv/tests/cases/units.list``; the README's known-issues list says which of them do not
pass yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - Commit A is pending. The correlator reads the slot, commit B writes it a cycle later and sets pending a cycle after that, and the correlator then clears pending. A lands and B is lost although its response returned.
     - high
     - Pending clears only if the landed sequence number equals the recorded one. A commit is decided in one cycle that never falls inside the channel's slot, and the shadow write, pending flag and sequence number change together in that cycle.
     - ``commit_after_slot``, ``two_writes_one_epoch``, the ``sched_pending`` proof of ``make formal``
   * - DR-2
     - A reconfigure jumps to chip 1,022.95 at 16 MSPS. The wrap falls two lanes later in the same block and needs three sums from a two-sum slot; the short dump drives the loops.
     - high
     - A jump to chip L-1 is refused. The first dump of every run and every dump that began at a start or jump is flagged and produces no loop update.
     - ``jump_last_chips``
   * - DR-3
     - A start 5 ms ahead is replaced by a reconfigure, and the channel never starts. A stop followed by a reconfigure loses the stop.
     - high
     - The merge table of the interface specification fixes the outcome of every pair of pending and new commit kinds.
     - ``merge_table``
   * - DR-4
     - ``T_L`` or ``T_start`` falls in a dropped span and waits forever. Channels lag after an overflow with one dump flagged. After a sample reset a handoff uses too short an elapsed time.
     - high
     - Sample-count operations match the first block whose last sample is at or after T and are late before it. A sticky per-channel sample-loss flag lasts until the next start or reconfigure. An era counter advances at every gap of unknown length, and a handoff across eras is refused.
     - ``late_in_gap``, ``sample_overflow``, ``reset_sample_alone``
   * - DR-5
     - After a core reset a loop update slot still holds an update of generation 1, which the repeated bring-up accepts.
     - high
     - Every validity bit of a RAM word lives in reset flops.
     - ``core_reset_rebring``, ``core_reset_closed``
   * - DR-6
     - The latch is armed partway through the pass that holds ``T_L``, and one latch mixes two sample counts.
     - high
     - The arm is sampled at pass start, entries carry the latch sequence number, and a start is judged at the channel's own slot.
     - ``latch_mid_pass``, ``latch_common``, ``start_replace_race``
   * - DR-7
     - After every start and reconfigure no update is due, so a rule of "an update at every next epoch" raises LOOP_LATE in ordinary operation.
     - medium
     - An update is expected at epoch k+1 only after a full, non-first dump of the current run that reached the dump queue with a loop enabled.
     - ``loop_late_silent``, ``loop_late_closed``, ``corr_loop_late``
   * - DR-8
     - Narrowing the PLL bandwidth of a locked channel needs a reconfigure, which loses lock and bit sync.
     - medium
     - The retune commit swaps only the loop parameters at the epoch.
     - ``retune_locked``, ``merge_table``
   * - DR-9
     - The cold-search budget left out the 10 ms capture, and the fine stage serialized 21,000 cycles per code on the forward engine.
     - high
     - The ring captures continuously while idle, the figure is counted from a request with the ring valid and the capture time is reported beside it, and only the fine stage's 256-point frame uses the forward engine.
     - ``acq_cold_search``
   * - DR-10
     - Per-frame block floating point cannot work in a streaming FFT, and fixed halving loses about 66 dB.
     - high
     - Exponents are set before the frames, one per search and one per code, with per-stage shifts, 20-bit words and a sticky saturation flag.
     - ``fft_unit`` (SQNR at the weakest and strongest levels), ``acq_detection_42dbhz``
   * - DR-11
     - 256 commits within an epoch wrap an 8-bit generation, so a stale update passes.
     - medium
     - The generation advances at landings only, at most once per epoch; the commit sequence number is separate.
     - ``commits_300``
   * - DR-12
     - Two 32-bit adds per stage, or a multiply followed by an add, miss 2.5 ns.
     - medium
     - About 1.8 ns of logic per stage, multiplier outputs registered before any add.
     - ``make synth``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - A new start or stop for a channel is accepted against its pending start, and the old start lands while the scheduler is still preparing the new one. The scheduler then sets a pending start on an active channel, or answers OKAY to a cancel of a start that already ran.
     - high
     - The merge table is evaluated in the commit's decision cycle, which never falls inside the channel's slot. A start that has landed by then makes a new start SLVERR and a stop a stop of the active channel.
     - ``start_replace_race``
   * - SR-2
     - A start pending across a sample reset begins at the wrong code phase, without a flag, because ``T_start`` was given in the old era's count.
     - high
     - The era is stored with each pending start and compared at the channel's slot; a mismatch drops the start with START_LATE.
     - ``start_across_sample_reset``
   * - SR-3
     - Queued searches read the IF and the code table live, so a later register write changes a search already queued.
     - medium
     - Each request captures its settings when pushed, and a write to a code-table entry that a running or queued request uses gets SLVERR.
     - ``acq_code_table_in_use``
   * - SR-4
     - ABORT waits for a frame boundary, which never comes while the search waits for the ring or for result-queue space.
     - medium
     - ABORT ends such a wait at once and completes the request as aborted through status and ACQ_DONE, with no result entry.
     - ``acq_abort_waiting``, ``acq_abort_ring_wait``, ``acq_abort_queued`` (see also CR-1)
   * - SR-5
     - A saturated drop count is taken as exact, so the sample count stays behind for good and a handoff is accepted across the loss.
     - high
     - The drop count is 16 bits, and a saturated count is treated as a gap of unknown length: the era advances and nothing is added to the count.
     - ``overflow_saturated``, ``sp_unit``

Code review
-----------

The landed block was reviewed as code against the interface specification. Each row
gives the fault shown, its severity, the fix and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CR-1
     - ABORT while a request waits for room in a full result queue, with its next code's frame still in the engines. The request completes once the result stage is idle, the code's coarse result closes a few cycles later and is pushed as a result of the next request, and WAIT_QUEUE stays set. An abort between the last result push and completion also marks as aborted a request that pushed every result.
     - high
     - An aborted request completes only after the coarse result of every code whose last frame was issued has arrived and been dropped. An abort in or after the cycle of the last result push is ignored.
     - ``acq_abort_waiting``, ``acq_abort_ring_wait``, ``acq_abort_queued``, the acquisition unit test, and the acquisition checker's ``a_no_result_after_abort`` (no result pushed between an accepted ABORT and the aborted request's completion), which checker fault K32 makes fire
   * - CR-2
     - The detection and false-alarm trials ran at 4.096 MSPS, below the sample port's 10 MSPS floor, so the detection figures were not measured on the input the block is specified for.
     - medium
     - The trial sets run at the default 16 MSPS, with spot checks at 10 and 32 MSPS for the two ends of the resampler. At 16 MSPS the trials first missed the detection target (56 of 64), until the rule that judges a trial was corrected (CR-7).
     - ``acq_detection_42dbhz`` (seeds epidote, spinel, zircon) and ``acq_false_alarm`` in ``make test``
   * - CR-3
     - The closed-loop runs tracked GLONASS at 5 MSPS only, so GPS tracking at a specified sample rate and from an acquisition-grade start was never shown.
     - medium
     - GPS pull-in at 10 MSPS at 45 and 42 dB-Hz from a handoff, a GPS retune of locked channels, GLONASS at 10 MSPS, and zero disturbance with 64 channels in closed loop at 32 MSPS.
     - ``gps_pull_in_45dbhz``, ``gps_pull_in_42dbhz``, ``gps_retune_locked``, ``glonass_pull_in_10msps``, ``reconfig_zero_disturbance_32msps``
   * - CR-4
     - From a random initial state a checker's counter property fires at the first clock edge, before any reset was seen, so checkers could not run from a random state.
     - low
     - Every checker's properties are gated on its unit's synchronized reset having been seen asserted.
     - the Verilator runs of ``dv/tests/cases/verilator_ci.list``
   * - CR-5
     - The sequencer placed its inverse-FFT halvings by a fixed pattern that differed from the FFT engine's own schedule, which left a 0.4 % gain in the published sums.
     - low
     - One rule places the halvings of every frame kind, written once in the interface specification. The gain against NumPy is now below 0.2 %.
     - ``acq_numpy_correlation``, ``fft_unit``
   * - CR-6
     - A search without the fine stage hands a channel over up to 250 Hz off, the edge of the narrow FLL discriminator's range, and with the typical loop set alone the carrier runs off to 280 Hz.
     - medium
     - The interface specification gives a procedure for a start from a bin edge: the wide FLL with a faster shift, then a retune to the typical set once carrier lock has held over two estimator periods. The typical set alone still cannot pull in from there, which ``gps_pull_in_bin_edge`` keeps showing as a listed known issue.
     - ``gps_pull_in_bin_edge_wide``
   * - CR-7
     - The detection trials judged a trial on its coarse best bin, within 300 Hz of the truth. A detection with the right code phase whose best bin was the farther of the two bins around the true Doppler (301 to 392 Hz away) counted as missed, although the fine stage reported the Doppler within 10.3 Hz and that is the Doppler a handoff takes. Five of the eight misses at 16 MSPS (seed epidote) were of this kind.
     - medium
     - A trial is judged on the Doppler its result reports (the fine one when the fine stage ran), with the code phase within one chip as before, and the test prints the count judged on the best bin beside it (56 of 64 for epidote). The detection target is unchanged. Every snapshot and result still matches the reference model.
     - ``acq_detection_42dbhz`` (seeds epidote, spinel, zircon)

Interference mitigation review
------------------------------

The plan of the interference mitigation front end was reviewed before its design work by
a reviewer who had only the requirements and the plan. Rows IMF-1 to IMF-7 are that
review. Rows IMF-8 to IMF-10 were found later, while the model and the RTL were written
from the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - IMF-1
     - A stage is engaged on a CW of 4 LSB with M = 8 and a 56-sample pulse is blanked to zero. With ``x = 0`` the stage puts the inverted jammer into the whole blanked span, and the jammer leaks for about 256 samples after every pulse.
     - high
     - On a blanked sample the stage coasts on ``x = w >>> M``, so ``y1 = w``, ``e = 0`` and ``z`` holds.
     - ``imf_cw_pulses``; unit runs ``imf_blank_engaged_gain`` and ``imf_random``
   * - IMF-2
     - Before a stage engages the gain settles on the jammer's level. At the engage the level drops about 7 times at 20 dB JNR, and about 23 windows pass at one gain step per window with most output samples rounding to zero.
     - medium
     - At an engage or release ``g`` jumps by four steps per octave of the stage's measured power ratio, then resumes one step per window.
     - ``imf_gain_jump_20db``; unit run ``imf_gain_jump``
   * - IMF-3
     - An apply is in flight, firmware applies a second set and starts editing a third. A resend would carry the half-edited registers under the second set's sequence number.
     - high
     - IMF_APPLY copies the registers and the sequence number into an applied set, and every transfer and resend takes the applied set.
     - ``imf_apply_in_transfer``; unit runs ``imf_apply_race`` and ``imf_sample_reset``; the ``imf_cfg`` proof of ``make formal``
   * - IMF-4
     - A wideband level rise of 12 dB blanks every sample of a window, and an adaptive threshold from the mean of unblanked samples is 0/0, so the stream stays zero or blanking silently stops.
     - high
     - The threshold is ``K/8`` times the mean of ``min(16 m, T)`` over the whole window, floored at THR, so a fully blanked window raises it by ``K/8`` and blanking lets go.
     - ``imf_level_step_12db``; unit run ``imf_level_step``
   * - IMF-5
     - The LMS step ``>>> (MU + Pexp)`` ignores the ``2^M`` gain of ``y1``, and ``z`` saturates within a few samples at M = 8, MU = 6.
     - medium
     - The plan's fix, ``>>> (MU + M + Pexp)``, still saturated ``z`` at MU = 0 and 1 for every M in the model (IMF-8). The step is now ``>>> (MU + 2M + Pexp)`` on a zero with eight more fractional bits.
     - unit run ``imf_extremes``
   * - IMF-6
     - Firmware reads the first status register and never the last, so a hold on the status blocks the next window's update or tears the next read.
     - medium
     - A read of IMF_STAT_WINDOW copies the live status into a read copy, and nothing is held.
     - ``imf_partial_status_read``
   * - IMF-7
     - An engage and a release inside skipped windows (core slow or in reset) raise no interrupt.
     - medium
     - Events are sticky on the sample side until a bundle carries them. A core reset also resets the sample side, whose configuration then has every stage off, so no event can arise during it and events not yet carried are cleared with the core's interrupt state.
     - ``imf_events_core_reset``; unit runs ``imf_skip`` and ``imf_core_reset``
   * - IMF-8
     - With the step ``>>> (MU + M + Pexp)`` an NLMS gain of up to ``2^(1-MU)`` meets a resonator that remembers about ``2^M`` samples. A CW at 15 dB JNR drove ``z`` to saturation at MU = 0 and 1 for M = 2 to 9 in the model, and at M = 9 the update rounded away before the stage could move.
     - high
     - The step is normalized by ``2^(2M)`` and the zero is accumulated with eight more fractional bits. In model runs of 300,000 samples with the same CW, every M and MU then ran without saturation, and the stage converged from a start zero of 1.0 for MU up to 8 at M = 2 to 6 and up to 2 at M = 9.
     - unit run ``imf_extremes``
   * - IMF-9
     - After a load lowers ``H`` below a stage's running hold count, a release tested on equality never comes.
     - low
     - A stage releases once its hold count is ``H`` or more.
     - unit run ``imf_random``
   * - IMF-10
     - A CW with 64-sample pulses every 640 samples, blanked. While a stage converges its zero can sit a few percent outside the unit circle, the coast ``y1 = z y1p`` then grows ``y1`` by ``|z|`` per blanked sample, and the first samples after the pulse throw ``z`` to saturation. In the model this happened at MU = 0 to 2 for every M.
     - high
     - An update is taken only if it leaves the zero on or inside the unit circle, or moves it inwards. In the same model runs every M and MU then ran without saturation.
     - ``imf_cw_pulses``; unit run ``imf_random``

Acquisition stores review
-------------------------

The move of the non-coherent buffers, the code spectrum and the FFT delay lines to
single-port RAMs with several words per row was reviewed as a change of the plan, by a
reviewer who had the requirements, the plan and the affected RTL.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - RAM-1
     - After a core reset no buffer is published, yet the published-buffer pointer names the buffer that the first code's bin 1 sums into. A firmware read of the correlation data, which returns 0, still enables that RAM. With one port the read lands on a row fetch or a row write of the running sums, and a row of sums is lost or read stale in the first search after reset.
     - medium
     - The host reads only the published buffer, which no stream role holds, and a read while no buffer is published touches no RAM.
     - ``acq_corr_reads_after_reset``; the ncoh checker's ``a_host_published``, ``a_published_port`` and ``a_published_write``
   * - RAM-2
     - The non-coherent buffers at 4 sums per row with the read-modify-write pipeline of the time: row r is fetched when sum 4r enters and written 8 cycles later, in the cycle in which row r + 2 is fetched. The port is taken twice every 4 cycles, and a checker that compares rows never fires.
     - medium
     - The rule is per RAM: a stream's write must not trail its read by a multiple of the words per row. The sums use 8 per row with a lag of 4, the delay lines 6 per row with lengths whose ``D - 1`` is not a multiple of 6.
     - the ``kap_ram_rows`` checker's ``a_one_access`` on every instance, with a deliberate checker fault; ``common_unit`` and ``common_macros_unit`` at every configuration used
