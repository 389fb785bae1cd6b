Known issues
============

This page lists every failing test, missed or unmeasured target, unbuilt
feature and known weakness of the current design. Each line gives the reason.
A failing test stays in the suite and is also listed in
``dv/tests/known_failures.txt``, so that ``make test`` reports it without
failing.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``tb_diag_no_fault_master``
     - With CTRL.ROLE_MASTER set, so with the master's training PRBS and a
       fine gain of 1, the cable diagnostic of ``long_100m``, which has no
       fault, reads 16 (1/16 slicer unit) at line position 79 (tap 31 of the
       second pass), above the default threshold of 12, and reports a fault.
       As slave the same cable reads 10 at position 89 with every noise seed
       tried. The reading moves with the training pattern and not with the
       noise. The likely path is the hybrid echo, which lies outside the span
       of the second pass and stays in its error, but it was not traced.
       Taking positions 48 to 95 from the first pass, where the hybrid echo is
       cancelled, was tried on a copy and not kept: in the narrow segments of
       the first pass the open at 50 m read -15 at position 62, as much as
       the largest positive value of its segment (+15), and a tie keeps the
       lower position, so it was located there as a short. The lever that
       remains is to cancel the hybrid echo in the second pass, or a wider
       range in segments 6 to 11.
   * - ``top_b2b_long_100m_p200``
     - At +200 ppm, with the slave free-running from a phase drawn from seed
       18 and ACQ_CTRL.EN set, no link within 557,056 clocks (1,081,532
       symbols after the master's first W1 entry, against 2^20). In every
       attempt the slave restarts on its acquisition (``ALP_RSN_ACQ``) or on
       its W1 timeout, and the master on its short W2 wait. A probe run of
       the first 120,000 clocks shows why: after the lock step pair A failed
       its check three times with a decision-directed error power of 80 to
       98 (1/16 slicer unit)^2 and passed on its fourth start with 0.2 and a
       zero share of 0.48, about 45,000 clocks after the slave's W1 entry, so
       the search of codes B to D and the start of pairs B to D did not fit
       in T_ACQ. The twin needs an energy search of pair A before it adapts
       (Weaknesses), which alp_timing does not have.
   * - ``top_b2b_long_100m_p200_retry``
     - Long list. At +200 ppm (seed 19) a check threshold of 0 fails pair A's
       first check and the slave retries (ACQ_STATUS 0x0100 at clock 29,706),
       but as in ``top_b2b_long_100m_p200`` the pairs do not all pass within
       the budget, so there is no link within 586,850 clocks (1,140,886
       symbols after the master's first W1 entry).
   * - ``tb_echo_target``
     - With the present taper the master's cancellers reach 46.7, 43.6, 55.2
       and 52.6 dB on pairs A to D of the 100 m-class channel after 2^18
       symbols in forced W3, taken at the subtraction point with the noise
       through the held FFE removed, so pair B misses the 45 dB target. The
       model run of the same conditions (``check_echo.py --forced``) gives
       46.8, 43.7, 55.0 and 52.3 dB in fixed point and 47.2, 44.0, 61.2 and
       54.6 dB in the twin. With exact taps over the spans, the NEXT
       responses beyond tap 40 limit pair B to 44.7 dB and pair A to 47.5 dB,
       so the NEXT span at bulk delay 14 limits pair B, not the formats or
       the steps (*Number formats*, Echo target run).
   * - ``model_echo_target``
     - On ``long_100m`` the master's cancellers reach 40.5, 42.4, 45.0 and
       46.6 dB in fixed point with the present taper (40.6, 42.4, 42.4 and
       43.7 dB with the earlier one) and 42.5, 43.4, 51.9 and 50.3 dB in the
       twin after the 2^18-symbol W3, against the 45 dB target. The twin misses
       on two pairs as well, so the schedule and the spans (the echo through
       the trained FFE reaches past 96 taps, NEXT past 40) limit it, not only
       the formats.
   * - ``model_acquire_twin``, ``model_acquire_fixed``
     - With the start of every pair decision-directed from the held cursor
       preset and the loops closed from the first symbol, the slave's W1 on
       ``short_5m`` with W1 shortened to 34,816 clocks passes in none of the
       twin's four runs (+200 and -200 ppm, two phases) and in one of the
       fixed point's. In the twin pair A fails all three starts in three runs,
       with the loop frequency 425 to 590 ppm off. In the other runs pairs B
       to D are still retrying at the freeze. The anchor's reference is the
       tilt of the preset, which the trained FFE on this case does not have,
       so the anchor drives the loops while the equalizers converge. The lever
       that remains is a reference that matches the trained FFE (for example
       taken when the pair passes), or a preset of the tap after the cursor
       nearer the trained one.
   * - ``model_acquire_sweep_twin_p200``, ``model_acquire_sweep_twin_m200``,
       ``model_acquire_sweep_fixed_p200``, ``model_acquire_sweep_fixed_m200``
       (long list)
     - The twin's slave W1 passes from 21 of 32 runs at +200 ppm and 23 of 32
       at -200 ppm over ``short_5m``, ``long_100m``, ``long_100m_refl`` and
       ``long_100m_rmax`` and eight phases each (table in the model guide,
       *Timed link results*). In 11 failures pair A fails all three starts
       with the loop frequency run off by 44 to 2,150 ppm, and in 9 a pair B to
       D fails all four starts, seven of them on ``short_5m``. A larger
       ``ka`` passes ``short_5m`` more often and ``long_100m`` far less, so
       the lever is the anchor's reference, as above. A fourth start of pair
       A changes nothing (21 of 32 at +200 ppm), because the failed starts
       leave the loop's integral term run off, which the interface cannot
       clear. The fixed-point sweeps pass from 18 of 32 runs at +200 ppm and
       21 of 32 at -200 ppm, with 1 and 3 of 8 on ``short_5m``.
   * - ``model_link_timed_twin_short_5m``, ``model_link_timed_twin_long_100m``,
       ``model_link_timed_twin_long_100m_refl``, ``model_twin_snr_long_100m``
       (long list)
     - Not run with the new start, because its W1 sweep does not pass and a
       whole timed link takes over an hour on the shared machine. The timed
       twin therefore gives no link-up time, W2 drift or SNR at 200 ppm yet,
       and the master's W2 start with its offset loops has not run in a whole
       link.
   * - ``model_link_twin`` (long list, not in CI)
     - On ``long_100m`` the slave's pair D collapses during its
       decision-directed start in W1: its decisions go to 0 and its equalizer
       gain toward 0, so every nonzero symbol is wrong while ``eq_err`` stays
       small. The other cases and pairs link. The fixed-point run with the
       proposed formats shows the same on one pair of ``long_100m_refl``. The
       model has no restart, which deskew's marker timeout would trigger.
   * - ``top_b2b_long_100m_refl``, ``top_b2b_master_last``,
       ``top_b2b_short_reset`` (long list, not in CI)
     - The slave restarts on lost far-end energy at the end of its W3, so no
       link is reached within the test's budget. In the seed-13 run on
       ``long_100m`` the slave's pair C does not acquire in its
       decision-directed W1 start (``eq_err`` stays near 77 slicer units while
       the other pairs reach 4 to 5 within 4,000 clocks) and drifts to zero
       decisions by clock 53,000. The slave leaves W1 on the frames of the other
       pairs, trains its cancellers, and in W3 that pair's slicer input stays
       below the energy threshold, so the sequencer restarts at the end of W3.
       The sequencer has no check of each pair's acquisition in W1 and no
       retry. The refl and master-last runs show the same restart pattern but
       were not traced. ``top_b2b_long_100m`` (seed 9, in ``make test``) and
       ``top_b2b_short_5m`` (seed 8) link.
   * - ``top_b2b_long_100m_any_phase`` (long list, not in CI)
     - With the slave sampling every pair 85 grid steps (0.66 symbol) after
       the master's DAC instants rather than at each pair's best phase, three
       slave pairs collapse in the decision-directed W1 start, and the slave
       restarts on its W1 timeout. The fixed-point model collapses on the same
       pairs at that phase and links at the best phase. The slave searches the
       phases of pairs B to D only, while its FFE trains, and the timing loop
       that sets pair A is decision-directed, so nothing brings the sampling
       phase near the best one before the decision-directed start.
   * - ``top_b2b_slave_last`` (long list, not in CI)
     - The slave restarts on lost far-end energy in its W3, as above, so the
       master never reaches the ready state and the handshake order is not
       exercised.
   * - ``top_b2b_short_reset_master``, ``top_b2b_echo_rmax`` (long list, not
       in CI)
     - Both ends train through W4 to the ready state with one or two master
       pairs that never acquired in the equalizer start of the master's W2.
       After the four-clock reset of the master in link (seed 14, the first
       link had no symbol error), master pairs B and C collapse to all-zero
       decisions in the second attempt's W2. On ``long_100m_rmax`` (seed 16)
       master pair C collapses to all-zero decisions in W2. The master then
       restarts from the ready state on lost energy (reason 1), because the
       slicer input of a collapsed pair is below the energy threshold (about 4
       slicer units rms in W4 in the probe log of the seed-16 run), and the slave
       follows on lost energy, so both retrain in step and fail again. Without
       the energy rule of the ready state, the master restarted on the deskew
       marker timeout (reason 8), which found no frame on those pairs, and the
       slave waited out its ready timeout. The sequencer has no per-pair check
       or retry of the master's W2 start. The clipping and saturation checks of
       the r_max case and the retrain after a reset of the master are
       therefore not shown.
   * - ``top_irq_sources``
     - Every interrupt source except CLIP is raised, masked, kept by a
       write of 0 and cleared by a write of 1 as specified, with ``irq`` in
       step, and no bound checker fires. After the cable diagnostic, run with
       DIAG_CTRL.PGA 0, the test sets AGC.PGA_MANUAL to 31 in idle, but the
       PGA codes stay 0, so no sample clips and CLIP is never raised.
       *Startup sequencer* holds the diagnostic's PGA code from its start
       until the next entry to the quiet state, which the design follows, so
       the test expects the manual code earlier than the specification gives
       it.
   * - ``top_irq_sources_t``
     - As ``top_irq_sources`` on build T.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Status
     - Figure and reason
   * - Build G area at most 3.5 mm^2
     - missed, third attempt
     - ``make synth`` gives 3.989 mm^2 for build G (3.929 before the fine
       bit of the echo filter, 4.636 before the receiver revision). Against
       the budget per unit: alp_ec 1.092 of 1.05, alp_next 1.211 of 1.10,
       alp_ffe 0.658 of 0.60, alp_dfe 0.328 of 0.20, alp_afe_ctl 0.175 of
       0.08, and the control and register units 0.526 of 0.42 mm^2. The fine
       bit costs 0.058 mm^2. Levers tried that keep the behaviour gained
       nothing: a carry-save form of the canceller trees with one tree per
       canceller (272,817 against 272,959 um^2 for alp_ec alone, because ABC
       already maps the adder trees to about one full adder per input bit),
       area-oriented ABC mapping (``map -a``, 1 % larger) and a delay target
       for ABC. A delay line of latches needs two latches per position
       (54.4 um^2 against 49.0 um^2 for a flip-flop), so it does not pay
       either. The levers that remain change formats: a taper of the FFE
       taps far from the cursor (about 0.019 mm^2 per pair), a taper of DFE
       taps 4 to 15 like the canceller rows, one AGC measurement and log
       block shared by the four pairs (about 0.016 mm^2 per pair), merged DC
       and baseline integrators, and the fine bit on the five tail segments
       of the echo filter only (about 0.03 mm^2). Configuration registers as
       latches behind one write register would save about 0.02 mm^2 without
       a change of behaviour.
   * - No negative setup slack at 16 ns, slow corner (synthesized build G,
       before placement)
     - met, with a small margin
     - ``make synth`` reports +0.462 ns over the flop data pins, with 0.3625
       ns of setup uncertainty (0.3 ns and the 62.5 ps code step). The worst
       path runs from a configuration register of alp_regs through the
       sequencer's gear multiplexer into the error scaling and a lane
       saturation flag of alp_dfe, and alp_ffe follows with 1.764 ns. The
       group slot no longer drives every lane and bank from one register:
       alp_coef_ctl sends the next slot and every canceller core, alp_ec,
       alp_next and pair slice registers its own copy. The same script on
       the branch before that change gave +0.788 ns, so the -8.10 ns of the
       earlier run, whose buffering step left the slot net alone, did not
       recur with this OpenROAD build. Why it differed was not traced. Wire
       delay is not included before
       placement, so the DFE path may fail after it. The lever is a register
       on the step exponents behind the gear multiplexer, which delays a
       gear change by one clock and so changes the specification and the
       model.
   * - Echo cancellation of 45 dB after 2^18 symbols
     - missed
     - In the back-to-back model on the 100 m-class channel the cancellers
       reach 37.8 to 46.6 dB in fixed point and 38.4 to 54.0 dB in the twin
       at the end of each end's canceller window (*Number formats*,
       Fixed-point study), with the earlier canceller taper. At the top
       level ``tb_echo_target`` gives 46.7, 43.6, 55.2 and 52.6 dB on pairs A
       to D with the present taper and the fine bit of the echo filter. Pair B is limited by the NEXT responses
       beyond the 40-tap span, to 44.7 dB with exact taps. A bulk delay of 15
       raises that limit to 46.0 dB and the model's fixed-point figure to
       44.6 dB. ``canc_ec_echo`` reaches 49.1 dB on its synthetic echo
       with the fine bit of the echo filter (44.6 dB without it).
   * - Slicer SNR within 1 dB of the double-precision model at 200 ppm
     - missed in the model at 0 ppm
     - On the 100 m-class channel the fixed-point model in the specified
       formats reaches 30.7 to 33.0 dB and the twin 38.5 to 41.1 dB. Most of
       the loss comes from the DFE coefficient LSB of 1/4 slicer unit and from
       the slave's fine gain re-quantizing the FFE input. The study proposes
       DFE coefficients of 14 bits at 1/16 slicer unit and a wider taper,
       which reach 35.3 to 37.7 dB. With each quantity of the format table
       in double precision in turn (*Number formats*, Precision per
       quantity), the DFE coefficient alone recovers 6.3 of the 7.8 dB, all
       six switched quantities together leave the worst pair 1.2 dB below
       the twin, and a 16-bit DFE coefficient with a 12-bit FFE input leaves
       1.7 dB. In these shortened runs the slave's pair D also collapsed
       in W1 in two fixed-point runs with wider formats (seed 1 with four
       more bits in four formats, seed 2 with all six quantities in double
       precision), so the collapse is not particular to the twin. The timing
       loop and the 200 ppm offset are not modelled.
   * - Link-up within 2^20 symbols, back to back on the three gigabit
       channels with zero symbol errors
     - met on two of three channels at the top level, missed on
       ``long_100m_refl``, second attempt
     - With the slave at each pair's best phase and 0 ppm, the RTL links on
       ``long_100m`` and ``short_5m`` 798,468 symbols after the master enters
       W1, with zero symbol errors over about 69,000 symbols each way
       (``top_b2b_long_100m``, ``top_b2b_short_5m``). The link is not robust
       yet: of nine first attempts with different seeds (8 to 16), three link
       (seeds 8, 9 and 14). Four stop because the slave restarts at the end
       of its W3, which the seed-13 run traces to one slave pair that failed
       to acquire in W1 (rows above), and two (seed 15 on ``long_100m`` and
       seed 16 on the r_max channel) because the ends restart on a deskew
       marker timeout in the ready state. Both trace to pairs that never
       acquired: in the seed-15 run master pair B does not converge in its W2
       start (``eq_err`` power stays near 5,500 squared slicer units) and
       slave pair C collapses to all-zero decisions in W1, and in the seed-16
       run master pair C collapses in W2. ``make test`` runs seed 9, which links. The fixed-point model links on all three channels. The levers
       are a per-pair acquisition check in W1 with a retry of that pair's
       equalizer (eq_err or the fraction of zero decisions), and a phase
       search of pair A before the slave's equalizers start. The check and
       retry now exist behind ACQ_CTRL.EN, and at +200 ppm with a
       free-running slave (``top_b2b_long_100m_p200``) the RTL does not link
       within 2^20 symbols.

Not built yet
-------------

* ``make pnr``, ``make gls`` and ``make xreset`` stop with a message that
  they are not built. ``make formal`` runs the five proofs (DFE equivalence,
  deskew FIFO, timing code step, snapshot consistency, sequencer progress),
  which also run in ``make test``.
* The 100BASE-TX receive mode of build T has unit tests only, and no channel
  case.
* Of the back-to-back runs that the design review names for the slave
  acquisition, only the forced failure of pair A's first check has run
  (``top_b2b_long_100m_p200_retry`` in the long list, which forces it through
  a check threshold of 0): the slave retried, and the run does not link, as
  below. A pair C failure, a fractional skew of 3.5 symbols, a master-side
  failure, a slave that fails every retry, and the sweep over offsets,
  phases and seeds are not run. The build T receive at 100 ppm is not run
  either.
* The model has no snapshot or preload operation, no per-canceller clear and no
  restart. Its timing loop and acquisition steps run only in the timed link,
  which the replay does not use. The replay applies the preloads, captures and
  per-canceller clears itself and takes the decision history from the log.

Weaknesses
----------

* Cable fault location does not fit the taper. Even at PGA code 0, the lowest
  code and the default of DIAG_CTRL.PGA, the reflection of an open or a short
  at 75 m and 100 m on pair A is 6.3 and 7.1 times the range of its canceller
  segment, and at 10 m 1.8 times (``dv/tests/unit/diag/fault_levels.py``).
  Those taps saturate at their range, so the scan reports the first tap of a
  saturated plateau, which is the leading edge of the reflection, and
  DIAG_RESULT.AMPLITUDE gives the segment's range instead of the size of the
  reflection. The tap and the sign still hold in every top-level case. No
  lower PGA code exists. Wider used widths in segments 6 to 11 of alp_ec
  would cost area, and a lower transmit level in the diagnostic would leave
  the hybrid echo a few ADC LSB high, where the ADC's quantization is no
  longer a small noise.
* The second diagnostic pass trains with the hybrid echo outside its span.
  On ``long_100m`` without a fault the slave reads 10 (1/16 slicer unit) at
  line position 89, against 15 for the weakest saturated fault, and the
  master reads 16 at position 79 (``tb_diag_no_fault_master`` above), so no
  single threshold separates every case (*Link diagnostics*, Threshold).
* The top-level fault tests run on pair A, and on pair C for the open at
  100 m only. Pair C has the longest delay per metre, and its reflection of a
  fault at 100 m peaks at line position 141 in the channel model, two
  positions from the end of the span, so a fault past about 102 m on that
  pair is outside it.
* The peak of a far reflection lags its round trip by the spread of the cable.
  At 100 m on pair A the exact coefficient peaks at position 130 against
  128.2 from the round trip and the pulse (``fault_levels.py``), so the
  channel alone uses most of the 2-symbol tolerance there, and the scan
  stays within it only because the saturated plateau begins at 129. A fault
  closer than about 5 m merges with the hybrid echo, whose taps the default
  start position of 8 skips.

* The snapshot proof covers the echo and NEXT canceller banks only, at 32 and
  24 taps with 14-bit states. Snapshots of the FFE and DFE banks, which are
  captured in one clock, are checked by simulation alone. The proof models the
  latch bank and its clock gate at clock level, so the latch hold timing is
  left to static timing.
* With FORCE.FORCE_EN set and FORCE.WINDOW 0, 6 or 7, which the interface page
  does not define, the sequencer stays in the quiet state with no timeout. The
  progress proof exempts every window that FORCE holds.
* The sequencer progress proof holds the role, mode and timer registers at
  their values after reset. A timer written in mid-window is checked by the
  simulation checker alone, because the proof with the timers free in every
  clock did not end within ten minutes. The PDR run time of the proof varies
  from 114 to 368 s between runs, against its 20-minute limit.
* Energy detect reads the slicer input, so a link misses a silent far end
  when the residual echo, NEXT and noise alone have a mean magnitude of
  ``cfg_ed_lo`` or more (12 slicer units by default, an MSE of about 230 for a
  Gaussian residual), which is still below the default MSE limit. The silent
  level behind the thresholds takes the trained FFE as a flat gain, and the
  residual at the slicer input of a top-level link has not been measured.
* In 3 of 84 slave pair starts of the model the decision-directed start in W1
  collapses to an all-zero output (the three-level alphabet sends 0 half the
  time), and the RTL shows the same on one pair in several back-to-back runs.
  With ACQ_CTRL.EN at its reset value 0, the slave leaves W1 on the frames of
  its other pairs, and the sequencer notices the collapsed pair only at the
  end of W3, through energy detect. With EN set, the acquisition check fails
  such a pair on its share of zero decisions and retries it.
  The start also depends on the sampling phase: far from the best phase most
  pairs collapse, in the RTL and in the model alike.
* The baseline-wander loop of *Converter control* takes its sign from the
  FFE's cursor tap, as a stand-in for the sign of the FFE's gain at DC, which
  the loop needs. The two agree only while the other taps do not outweigh the
  cursor at DC. At the end of the twin's link on ``short_5m``
  (``model_link_short_twin``) the gain at DC is 22 to 68 % of the cursor, and
  at the end of the fixed-point links on ``long_100m_inv``
  (``model_link_inverted``, ``model_link_inverted_cursor``) 12 to 26 %, so the
  margin is smaller on the long cable.
* alp_deskew's frame checker and the PCS take each pair's decisions with their
  sign. A pair received inverted whose start keeps the positive cursor preset
  (as every pair of the model link on ``long_100m_inv`` does) delivers
  inverted decisions, so no frame is found on it and the ready state ends with
  ``ALP_RSN_MARKER``. The model's deskew takes the polarity from its
  correlation and inverts such a pair. No top-level run uses an inverted pair.
  In ``replay_b2b_negative_cursor`` every FFE starts at a negative cursor, so
  every slave pair decides inverted, and the slave restarts on its W1 timeout
  because it finds no frame.
* The DC loop of *Converter control* has a time constant of 65,536 clocks and
  starts from zero after a core reset. With the default quiet, W1 and gain
  sub-window timers, and both ends leaving reset together, the slave holds the
  estimate for its canceller training about 84,000 clocks after the reset,
  when about 28 % of an ADC offset present from the reset is still in the
  FFE input. Neither the channel model nor the AFE model of the testbench adds
  an ADC offset, so the loop has met an offset only in the unit tests. The
  model returns ``rx_dc`` with its fraction bits, so ``rx_dc`` is not
  compared.
* The header of the probe log gives 0 for the widths of every unit output
  but ``ffe_x``, because the log writer writes it at the first falling clock
  edge, before the unit probes have sampled. The replay checks a width only
  when it is reported and finds a missing probe point by the ``seen`` bits.
* No top-level run snapshots a canceller bank while it adapts: the
  back-to-back runs do not reach a canceller window and ``tb_echo_target``
  takes no snapshot of its cancellers. The capture rule of the cancellers is
  checked at the top level only with the banks at rest, and by
  ``replay_selftest`` on logs of the model.
* The model and the RTL still differ in two sequencer details: the model
  raises the far-silent mode in master W1 and in master W2 before equalizer
  training, and it holds the slave's DC estimate from the start of its W2
  transmission rather than from its canceller training. The model's link also
  measures the AGC levels as plain mean squares over each step, while
  alp_afe_ctl uses the running mean magnitude of *Converter control*, and it
  starts the slave at each pair's best sampling phase.
* The canceller taper table was derived with a unit FFE cursor and 6 dB of
  margin. With the trained FFE gain (about 1.7 on ``short_5m`` and 2.45 on
  ``long_100m``) most segments from tap 24 on and every NEXT segment reach
  their range in the fixed-point model, and the reflection of
  ``long_100m_refl`` at taps 8 to 23 needs about 310 used LSB against 256.
  The study proposes EC widths 12, 10, 10, 7, 6, 6, 6, 5, 5, 5, 5, 5 and NEXT
  widths 7, 6, 6, 5, 5, at about 0.1 mm^2 more.
* The test runner takes the build folders of each test script from its own
  table (``BUILD_FOLDERS`` in ``dv/scripts/run_tests.py``), which repeats
  what each script does. A script that moves its build folder without a change
  to the table can race again, while a script missing from the table only
  makes its tests run alone.
* ``make coverage`` measures Verilator line and branch points only.
  Continuous assignments carry no line point and no toggle or expression
  coverage is taken, so most of the datapath is measured only through its
  ``?:`` arms. Nine case items of the log tables of ``alp_afe_agc`` and
  ``alp_diag_log`` are never reached by a test.
* The training pattern maps two PRBS bits to 2(b0 - b1), so 0 has
  probability one half and the training power equals that of PAM-5 data,
  not the 1.25 dB above it that the architecture names. A PGA set on it still
  does not clip on data, because both have the same peak.
* The blind error y - 2 U sgn(y) does not converge on the training
  alphabet, whose zeros are all pulled toward +-2 U. In the 200 ppm runs of
  ``top_b2b_long_100m_p200`` pair A's error power rose from about 65 at the
  preset to 110 to 150 in the blind step, and the model's twin finds the same
  at every step from 2^-4 to 2^-9. The acquisition therefore leaves the blind
  step after one window (ACQ_THRESH.SWITCH 230). On the synthetic channel of
  ``eq_blind`` the blind start converges at step 2^-5 but not at 2^-7 to 2^-9
  within 40,000 clocks, and at 2^-6 it settles on the inverted solution, which
  the zero-share check cannot see.
* ACQ_CTRL.EN resets to 0, so the default startup is still the
  decision-directed start of the rows above, because the acquisition has not
  yet linked at 200 ppm. ``top_b2b_long_100m`` and its replay run with it off.
* The anchor's reference is the FFE tilt of the preset, taken at the pair's
  start. The loop settles where the trained FFE has that tilt again, so the
  anchor pulls every pair toward the phase at which the preset's tilt (the
  tap after the cursor at minus half the cursor) is the trained one. Until the
  equalizer has converged, the difference drives the loop's integrator, and
  the gear 0 integral shift and ``ka`` must keep that below the pull-in of the
  Mueller-Muller term (see *Start on the 100 m cases* in the model guide).
* The model's start needs a preset of the tap after the cursor at minus half
  the cursor preset. Without it the twin's pair A did not pass on
  ``long_100m`` at +200 ppm in 8 runs. The specified FFE clear loads only the
  cursor tap, so the RTL start lacks it.
* The master's cursor preset is not scaled by its far-end to summed power
  ratio. A scaling would also need room: with the default preset of 2.25 and
  FFE coefficients of at most 4.0, a ratio above about 3.2 (5 dB) saturates
  the preset.
* *Startup sequencer* ignores a cable diagnostic start in 100BASE-TX mode,
  while the interface page refuses the request at once with DIAG_DONE. The
  two agree only for a mode switch after the start, which is the case that
  ``top_irq_sources_t`` runs.
* The top-level MSE check (``top_diag_mse_energy``) compares the registers
  with the probe's ``eq_err`` for a receiver held in the quiet state with a
  cleared FFE, once with the far end silent (MSE 0) and once with it sending
  raw training (MSE about 4,150). MSE windows in a link are not compared
  with the testbench's own sum.
* The pattern generators are checked on the DAC codes at every clock, and
  raw training at the far end only through PAIR_STATUS.PATTERN_OK, because
  the receive output carries no meaning outside the link. The fixed pattern
  is not checked at the far end.
* ``top_deskew_skew8`` and ``top_deskew_skew9`` run the full back-to-back
  training on ``short_5m`` (about 450,000 and 415,000 clocks), since a skew
  failure restarts training only in the ready state, which force mode does
  not reach. They took 218 and 206 s with two tests at a time on this
  machine and 696 and 264 s when it was loaded by other builds.
* In 100BASE-TX mode the cable diagnostic's clear now reports the clock-gated
  canceller banks as cleared, so their valid bits can be set although their
  contents were not written.
* The deskew checker checks alignment only after a deskew search has ended,
  so the loopback output is checked by the top-level loopback tests alone.
  Setting CTRL.LOOPBACK after a search has ended sets the offsets to 0, which
  the checker's rule that offsets hold while done would report. No test
  covers that order.
* The sequencer progress proof was first written without the line refill wait
  of the cable diagnostic and failed on the merged design. Its bound now
  includes the wait. With the full wait of 7 timer units the PDR run took
  from 7 to over 20 minutes, so the proof shortens the wait to one unit, as it
  shortens the timer unit and the guard, and the full wait is checked by the
  simulation checker alone.
* The slave's acquisition (ACQ_CTRL.EN) is off by default, because it does not
  link at 200 ppm yet. With it off, the slave still starts with the
  decision-directed W1 start that collapses on some pairs and phases.
