Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the architecture. A second reading of the architecture
against the requirements added the cases R1 to R6. Each row gives the failing case, its
severity, the fix in the design, and the test or run that covers it. A test
name refers to an entry of the test lists in ``dv/tests``. Where the covering
test does not pass yet, the known-issues page says so.

Architecture review
-------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Receiver-ready livelock. The master trains its equalizers last, so it
       has already seen the slave's flag when it converges and switches to
       data at once. Its own flag is never seen, the slave times out, and the
       same order repeats on every attempt.
     - high
     - An end switches to data only after the far end's flag has passed its
       flag filter and its own flag has been sent for K marker periods, with
       K above the far end's filter.
     - ``seq_ready_master_last``, ``seq_ready_slave_last``
   * - 2
     - PGA set on one signal, frozen, then used on another. A master PGA set
       on echo alone clips on a strong far end, a slave PGA set on the far end
       leaves its echo too small or clips, and a PGA move after training
       leaves the echo wrong by the step ratio.
     - high
     - Each end sets the PGA once for summed echo and far-end power before its
       first canceller training. The slave measures its echo in a W2
       sub-window with updates held. The fine gain compensates every PGA
       step.
     - ``afe_agc_set``, ``afe_agc_provisional``, ``afe_agc_fine_step``,
       ``afe_agc_clip_step``
   * - 3
     - The slave AFE clock contract contradicted itself, so the slave's echo
       moved with the loop or pairs B to D sampled at twice the loop phase.
     - high
     - Code A steers one clock for the DAC and every ADC. Codes B to D are
       static offsets held from before W2.
     - ``tb_afe_contract``
   * - 4
     - Saturation inside rearranged sums breaks bit-exactness of the unrolled
       DFE and the fast-FIR FFE.
     - medium
     - Exact internal sums, one saturation at the slicer input and at the FFE
       output, summed subfilter 11 x 15 bits.
     - ``eq_dfe_serial``, ``eq_dfe_formal``, ``eq_ffe_frozen``
   * - 5
     - The area recounts to about 3.8 mm^2 once lanes, delay lines, tree
       registers and snapshot paths are counted.
     - high
     - Bottom-up budget, one gradient term per update, errors scaled once per
       pair, fast-FIR FFE, narrower widths from the fixed-point study,
       tap-tapered range, early calibration by synthesis.
     - ``make synth-units`` (cancellers alone) and ``make synth``
   * - 6
     - Tracking-gear updates are below one LSB of the 16-bit state, so
       truncation biases them and round-to-nearest makes a dead zone.
     - medium
     - Unbiased dithered rounding of every update.
     - ``canc_ec_track``, ``canc_next_track``, ``model_selfcheck``
   * - 7
     - The ``make pnr`` top is itself past 40,000 cells.
     - medium
     - ``make pnr`` lays out every unit on its own at full size, from one
       configuration and the chip's SDC (*Synthesis and layout*). The reduced
       top at reduced tap counts was not built, because the tap counts also
       set the shadow buffer, the transfer width and the diagnostic segments.
     - ``make pnr``
   * - 8
     - Bit-exact replay of every coefficient every clock is too slow for CI.
     - medium
     - Vectorized model. Outputs and codes every clock, coefficient writes by
       checksum, full sets at intervals.
     - ``make test`` run time
   * - 9
     - A reset during snapshot or preload stops the core's half while the
       register file carries on, so later operations are refused forever or a
       half-written bank is used.
     - high
     - One core-side state machine. Either reset aborts it with status and an
       error completion. A partly written bank is invalid and cleared before
       use. The shadow buffer and window answer PSLVERR while busy.
     - ``regs_abort_core_snapshot``, ``regs_abort_core_preload``,
       ``regs_abort_apb_snapshot``, ``regs_abort_apb_preload``,
       ``regs_abort_core_scan``, ``regs_abort_apb_scan``,
       ``tb_reset_during_snapshot``, ``tb_reset_during_preload``
   * - 10
     - A short reset of one end in link lets it restart unnoticed, and the
       windows of the two ends then overlap.
     - high
     - Every entry to W1 begins with a quiet time longer than the far end's
       loss detection, and an end in link that receives a training frame
       declares the link lost.
     - ``seq_quiet``, ``seq_reset_master_in_link``,
       ``seq_reset_slave_in_link``, ``seq_monitor_marker``
   * - 11
     - Retrain from held coefficients under a new PGA and phase code leaves
       the echo wrong, and a bank never written would be used.
     - high
     - Held state includes PGA, phase codes, fine gain and loop frequency. A
       per-bank valid bit forces a clear.
     - ``seq_stale_retrain``, ``seq_case_preload_reset``
   * - 12
     - The phase code must wrap at 200 ppm, but a saturating accumulator pins
       it.
     - medium
     - The code is a modulo-128 position stepped by one when a saturating
       fractional register passes one code.
     - ``timing_slave_p200``, ``timing_slave_m200``,
       ``timing_formal_step``
   * - 13
     - A 96-tap echo span reaches only about 85 m, so an open at the end of a
       100 m cable is outside it.
     - medium
     - Two-pass measurement through a shared 48-symbol extension of the delay
       line.
     - ``tx_lines_bulk`` (line positions with the extension),
       ``diag_unit_scan``, ``seq_diag``, and ``tb_diag_*`` (open and short
       at 10, 36, 50, 75 and 100 m, no fault on ``long_100m`` as slave, a
       false fault as master, which is a known failure)

Receiver revision
-----------------

The first synthesis and the first back-to-back runs showed that the receiver
as planned could not link or meet the area target. The far-end signal swamped
the canceller error ahead of the FFE in tracking, the five-level slicer found
false solutions on the three-level pattern, the frame's fixed symbols gave
every line a mean that the DC loop removed ahead of the cancellers, the PGA was
set on a signal with half the peak of data, and build G came to 4.64 mm^2. The
cancellers now subtract after the FFE and adapt on the slicer error, training
uses the levels -2, 0 and +2 with a three-level slicer and an end-of-training
flag, the frame has zero mean, each end trains its FFE and DFE before its
cancellers, and the area budget is set per unit. A reviewer with only the
requirements and the revised architecture then worked cases through it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 14
     - A slave whose echo is 10 dB above the far end sets its W1 PGA on the
       far end alone. In W2 the PGA drops by about 3.3 and a fine gain raised
       by 3.3 clips the 10-bit FFE input on a fifth of the samples.
     - high
     - The fine gain never exceeds 1. The slave starts W1 at 1/r_max
       (FINE_INIT) and W2 only raises it toward 1. In link the PGA holds, and
       a clip count over CLIP_THRESH in an MSE window loses the link.
     - ``afe_agc_provisional``, ``afe_agc_fine_step``; back-to-back links
       ``top_b2b_short_5m`` and ``top_b2b_long_100m`` with no clipping after
       W2
   * - 15
     - Every fine-gain step moves every canceller target, because the echo
       reaches the subtraction point through the fine gain and the FFE. A 1.6
       percent tracking step takes the residual echo from -45 dB to about -36
       dB until the cancellers follow.
     - high
     - The PGA and fine gain move only in the acquisition windows before the
       first canceller training and are frozen until retrain. There is no
       fine-gain tracking loop, and the FFE absorbs slow drift.
     - ``afe_agc_fine_track`` (nothing moves while held), the gain-hold
       assertion of the sequencer checker, slicer SNR of the back-to-back
       links against the twin
   * - 16
     - The end that switches to data first still receives the other end's
       last training frames, takes the marker for a restart and drops the
       link on every attempt.
     - high
     - An end counts as in link, for the marker rule and the MSE monitor,
       only from the first symbol after the far end's end-of-training frame.
     - ``seq_ready_master_last``, ``seq_ready_slave_last``,
       ``top_b2b_master_last``, ``top_b2b_slave_last``
   * - 17
     - Short retrain timers cannot be agreed in W1, because the master cannot
       hear the silent slave's flag, so the windows slip on every held
       retrain.
     - medium
     - W1 always runs its full timer. Short timers apply from W2 on, once
       each end has heard the far end's flag and shows its own.
     - ``seq_case_short``, ``seq_case_short_one_side``
   * - 18
     - The area budget was not reachable with the levers named, because the
       FFE and DFE had none and a taper that must fit the fault channels'
       reflections saves little.
     - high
     - FFE partial products summed per subfilter in one compressor tree with
       shared input multiples, DFE tap sum and subtraction in one tree, taper
       from the gigabit channels only with fault location at a reduced PGA
       code, and budgets of 3.45 mm^2 in all.
     - ``make synth`` per unit against the budget

Slave acquisition
-----------------

The first back-to-back links came up only at 0 ppm with the slave placed at
each pair's best phase, because the decision-directed start on the three-level
slicer can settle at zero output. The architecture added a blind start, a loop
on pair A, a search of codes B to D, a per-pair check and retry, an FFE
anchor and a narrow gear before W2. One reviewer with only the requirements
and the revised architecture hunted faults in the startup at up to 200 ppm.
Where this table says that a run is not done, no test covers the case yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 19
     - The slave's check and retries fall after the master's fixed W1 has
       ended: its check window holds silence, a retried pair starts on
       silence, and a failed slave leaves the master waiting in W2 until its
       timer, so the ends can fall out of step on every attempt.
     - high
     - The slave's acquisition has a budget (T_ACQ) from its W1 entry, after
       which its FFE and DFE freeze and a pair that has not passed restarts
       the slave with ``ALP_RSN_ACQ``. A failed slave is silent through its
       quiet time and then listens for the master's next W1, once it has
       heard the far end silent, so it never joins the rest of the W1 on the
       line. The master waits T_W2WAIT for the slave's W2 transmission
       and then restarts. The rules that tie T_ACQ, T_W2WAIT, T_W1 and T_QUIET
       together are in *Startup sequencer*, Equalizer acquisition.
     - ``seq_acq`` (freeze, retries running out), ``seq_acq_fail_slave``.
       At the top level ``top_robust_fail_slave_a_p200`` and
       ``top_robust_fail_slave_c_every_p200`` (long list) force the
       failures, and both link with the ends in step (known issues).
   * - 20
     - Codes B to D were set after those pairs had trained, so their
       equalizers resumed up to half a symbol from their training phase.
     - high
     - Pairs B to D start only once pair A has passed, and each finds its
       code with its own offset loop during its own start, which then holds
       the code until retrain.
     - ``seq_acq`` and the bound ``alp_seq_acq_check`` (no pair B to D active
       before pair A passed), ``timing_slave_p200`` (offset loops). The
       fractional skew of 3.5 symbols at 200 ppm is
       ``top_robust_skew_3p5_p200`` (long list), which links in its first
       attempt with no symbol error.
   * - 21
     - A per-pair retry moved the shared clock under pairs that had passed.
     - high
     - A failure of pair A restarts every pair. A retry of B to D clears that
       pair alone and walks its own code, and a pair's detector joins the
       common sum only after it passes and its offset loop is held.
     - ``seq_acq`` (pair A failing once, pair B retried at +32 codes), the
       common-sum assertion of ``alp_timing_check`` and ``timing_retry``.
       At the top level ``top_robust_fail_slave_a_p200`` and
       ``top_robust_fail_slave_c_p200`` (long list) link with the ends in
       step.
   * - 22
     - The master's W2 equalizer start was the decision-directed start that
       collapses, with no check or retry, and its FFE preset started at a
       gain near 0.45.
     - high
     - The master runs the decision-directed start from the held cursor
       preset, with an offset loop per pair, check and retry, on all four
       pairs at once in W2. Each master pair scales its base preset down by
       the part of its AGC's measured ratio that falls short of r_max, in
       whole PGA codes (*Interface*, Cursor preset).
     - ``seq_acq`` (master start with a retry), ``seq_acq_fail_master``,
       ``timing_master``, and ``afe_agc_set`` and the other ``afe_agc_*``
       tests, which check both scaled presets after every PGA step against a
       reference of that rule. ``top_robust_fail_master_b_p200`` (long list)
       restarts both ends in step but cannot link within 2^20 symbols after
       a failed W2 start with the default timers (known issues).
   * - 23
     - The measurement list could pass while the requirement was missed: 200
       ppm only, no time limit, link-up timed in one attempt.
     - high
     - Link-up is counted from the master's first W1 entry across restarts.
     - ``top_b2b_long_100m_p200`` (+200 ppm, free-running slave at a phase
       drawn from the seed), which links in 798,436 symbols. The sweep over
       offsets, phases and seeds (``robust_*``, long list) has run its 200 ppm
       runs on ``long_100m``, ``long_100m_refl`` and part of
       ``long_100m_rmax`` (19 of 19 link) and on ``short_5m`` (0 of 8 link),
       and on the revision before the channel-following preset its 200 ppm
       runs of ``long_100m`` and ``long_100m_inv`` (16 of 16 link in the first
       attempt). The sweep now starts from the register reset values, and of
       its runs only the 200 ppm runs on ``short_5m`` have run (7 of 8 link in
       the first attempt). The four ``top_b2b_reset_values_*`` runs (long
       list) link on ``short_5m`` and ``long_100m`` at +200 and -200 ppm with
       no FFE_INIT write. The other runs have not run (known issues).
   * - 24
     - The pattern's share of zeros was given as one half and one third, so
       a check band centred on one half could fail every pair.
     - low
     - The check band is centred on one half of the window's symbols, with a
       width of 2^-ZERO_BAND of them.
     - ``seq_acq`` (band limits). ``tx_frame_mean`` checks the pattern
       symbol by symbol against its PRBS mapping, but no test counts the
       share of zeros itself.
   * - 25
     - In 100BASE-TX the acquisition named pair A, which carries only the own
       echo in build T.
     - low
     - In 100BASE-TX mode the lead pair is the receive pair, the check covers
       the receive pair only and, in slave role, the common loop steers code
       A from the receive pair's detector.
     - ``seq_acq`` (receive pair alone), ``timing_slave_100tx``,
       ``top_100tx_p100`` and ``top_100tx_m100`` (both pass).
   * - 26
     - Each backward step of code A shortens one slave clock by 62.5 ps.
     - low
     - The SDC adds that step to the 0.3 ns of setup uncertainty, with that
       reason.
     - ``make synth``, whose slow-corner timing of build G carries 0.3625 ns
       of setup uncertainty (README, Measured results)

Phase from each pair's detector
-------------------------------

The slave acquisition above did not link at 200 ppm in the twin or in the
RTL. The reduced-constellation blind error does not converge on the training
alphabet, and the energy search cannot find a phase at one sample per symbol
on a 100 m cable. The architecture now gives every pair its own
Mueller-Muller detector, finds the offset codes by first-order offset loops
that are held after each pair's start, and starts every pair
decision-directed from a held cursor preset with its loop closed. The energy
search, the blind step and the lock step were removed. The revision was
reviewed in the same way, with these results.

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 27
     - The slave's cursor preset ignored its W1 fine gain of 1/r_max. With
       the echo 10 dB above the far end, a symbol of 2 reaches the slicer at
       about 0.6, inside the zero band, so the start collapses on every
       retry.
     - high
     - The slave's preset is scaled by r_max, and the FFE coefficient range
       holds the larger of the two ends' presets.
     - ``seq_acq`` (slave preset) and ``top_robust_echo_rmax_p200`` on
       ``long_100m_rmax`` (long list), which links in its first attempt with
       no symbol error. The preset is scaled by
       software through FFE_INIT (*Registers*)
   * - 28
     - A master whose W2 start failed restarted at once, while the slave
       still transmitted in W2, so the slave's cancellers took in the
       master's signal and the ends fell to their timers out of step.
     - high
     - A master whose start fails stays silent until the slave's W2
       transmission ends and then restarts, and the slave restarts on lost
       energy in W3. The master's W2 wait ends on far energy from any pair,
       so a pair that hears nothing fails its check instead of ending the
       wait on the timer while the slave transmits.
     - ``seq_acq_fail_master``, ``seq_acq_dead_master``; at the top level
       ``top_robust_fail_master_b_p200`` (long list), in which both ends
       restart in step but the second attempt ends past 2^20 symbols
       (known issues)
   * - 29
     - A held retrain reran the offset loops under held cancellers, and one
       code moved leaves a held echo canceller at 37 to 40 dB.
     - medium
     - In a held retrain every offset code keeps its held value and only the
       check runs. A pair that fails retries as in a cleared start, with its
       canceller banks cleared.
     - ``seq_acq`` (held retrain keeps the codes, held failure);
       ``top_retrain_held_p200`` (long list) links in its held attempt on
       the short timers with no code moved and no symbol error, and
       ``top_robust_cable_change_held_p200`` does not link after the change
       to ``short_5m``, where neither end acquires with the run's cursor
       preset (known issues)
   * - 30
     - Two build T ends in 100BASE-TX both loop-time their transmitters, so
       their loop integrators ramp together to the limit.
     - medium
     - The role register applies in 100BASE-TX: slave against a standard
       transmitter, master with a free-running clock and the receive code
       found once by its offset loop.
     - ``seq_acq`` (both roles in 100BASE-TX),
       ``timing_master_100tx``, ``seq_mode100_b2b``; ``top_100tx_b2b``
       (long list, passes: both ends link, no symbol error, slave loop within
       1 ppm of the ends' offset)

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 7 30 25

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - With one PRBS at both ends and a loop-timed slave, the far-end pattern
       can equal a delayed copy of the local one for the whole of W4, so an
       echo tap learns part of the far-end signal and turns it into
       interference once data starts.
     - high
     - Master and slave use different PRBS polynomials, selected by role.
     - ``tx_pattern_corr``
   * - R2
     - A held retrain that fails, for example after a cable change, restarts
       with the same stale gain, phase and coefficients on every attempt.
     - high
     - A failed held or preloaded attempt invalidates all held state, so the
       next attempt clears every bank and runs the full gain setting, phase
       search and normal timers.
     - ``seq_case_held_fail``, ``seq_case_loaded_fail``
   * - R3
     - The first end to enter link receives the other end's remaining
       training frames and drops the link, whenever the ends become ready at
       different times.
     - high
     - The in-link training-frame check is armed only after frames have been
       absent for a programmable number of marker periods, and a timeout
       restarts training if they never stop.
     - ``seq_case_marker_quiet``, ``seq_monitor_stuck``
   * - R4
     - At the slave, pairs B to D have no phase acquisition, so fractional
       skew between pairs cancels the summed timing detector.
     - high
     - In slave W1 pair A acquires alone on the common loop, then pairs B to
       D find their codes with their own offset loops, and each joins the
       common sum only once it has passed its check.
     - ``seq_case_slave_acq``, ``seq_acq``; the offset loops themselves in
       the timing unit tests
   * - R5
     - Preloading after a core reset restores coefficients without the gain
       and phase they were trained at.
     - high
     - PGA codes, phase codes, fine gains and loop frequency are readable and
       loadable with a held-valid bit, and the gain setting is skipped and
       every phase code kept only when these are held or loaded.
     - ``seq_case_preload_reset``, ``regs_header_g``
   * - R6
     - The ends cannot agree on short retrain timers before the windows that
       use them, so their windows overlap on every held attempt.
     - high
     - W1 and W2 keep full length. The slave sends its short-retrain flag in
       W2, the master acknowledges it in W3, and only what follows the
       acknowledgement is shortened.
     - ``seq_case_short``, ``seq_case_short_one_side``
