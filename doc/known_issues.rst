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
   * - ``top_snr_long_100m_p200``
     - With the walk bound of the offset loops the clean-clone ``.ci/run``
       gives 38.1, 38.4, 36.6 and 39.8 dB at the master and 37.8, 36.2, 37.7
       and 38.0 dB at the slave, so master pairs B and C and slave pairs B
       and D are 1.1 to 3.4 dB below the twin's file. A bound of half a
       symbol on the code's distance from its start code gave 37.4, 26.6,
       37.0 and 39.6 dB at the master (*Weaknesses*). The rest of this entry
       gives the revisions before any bound.
       With the master's preset scaled by its AGC ratio the clean-clone
       ``.ci/run`` of this revision gives 38.1, 38.1, 36.6 and 39.8 dB at the
       master and 37.8, 36.2, 37.7 and 38.0 dB at the slave, so master pairs B
       and C and slave pairs B and D are 1.4 to 3.4 dB below the twin's file,
       and the test still fails. That file was written by the twin before it
       had the specified AGC and the preset rule, and it was not written
       again. The figures below are of the revisions before.
       The RTL links: at +200 ppm from the phase of seed 18 the link comes
       up in the first attempt with no symbol error (798,434 symbols from
       the master's first training symbol), and slave code A wraps from 127
       to 0 with no assertion error. With the slave's held frequency started
       from the running average of ``loop_freq`` and the slave's common loop
       closed from the clock after pair A's start, the slicer SNR in link is
       34.2, 36.8, 37.0 and 37.6 dB at the master and 37.8, 36.2, 37.8 and
       37.9 dB at the slave in the clean-clone ``.ci/run`` of this revision,
       where ``top_b2b_long_100m_p200`` gives 34.2, 36.7, 36.9, 37.5 and
       37.9, 36.1, 37.7, 37.9 dB. With the average alone the figures were
       36.7, 38.3, 36.4, 35.7 and 36.7, 36.2, 38.1, 36.1 dB, and before both
       35.4, 38.0, 36.6, 35.1 and 36.8, 36.2, 38.2, 36.4 dB. Master pairs A
       to C and slave pairs B and D are now 1.5 to 3.9 dB below the twin, and
       the rest of this entry traces the figures of the average alone. The
       twin links the same case
       (``python3 dv/model/twin_case.py --case long_100m --ppm 200``, which
       wrote ``dv/tests/cases/long_100m/twin_snr_p200.txt``) with 38.1, 39.5,
       40.0 and 38.4 dB at the master and 33.2, 37.7, 38.1 and 39.8 dB at the
       slave, against which the test fails on the 1 dB limit. The twin
       runs the same channel and offset with its own seed and timing loop,
       and its slave pair A is 3.5 dB below the RTL's. In the probe log the
       slave's clock now drifts 1.0 code against the master over W2 (7.0
       codes before), and the master's pairs hold 36.2, 39.1, 36.3 and
       34.9 dB at the end of W2, where they fell by 2.0 to 3.1 dB over the
       second half of W2 before. Each pair's link figure is now within
       0.8 dB of its figure at the end of W2 at the master and of its figure
       at the end of W1 at the slave. What remains below the twin is
       therefore set before the cancellers train, by the codes that the
       offset loops of the starts find (master codes 61, 24, 61 and 10, slave
       codes B to D 127, 6 and 77 after one retry of pair D) and by the
       formats (*Slicer SNR* below).
   * - ``top_robust_cable_change_held_p200`` (long list)
     - The held retrain after the cable changes from ``long_100m`` to
       ``short_5m`` does not link, because neither end acquires on
       ``short_5m`` with the cursor preset of the run. The first link comes
       up at 798,434 symbols (seed 75, +200 ppm). The cable is cut at master
       clock 450,421 and restored as ``short_5m`` 8,192 symbols later, and
       both ends enter W1 at clocks 467,207 and 467,465 (reason 1) for the
       held attempt. The slave's held pairs fail their checks, its retries
       as cleared starts fail too (ACQ_STATUS 0x0310), and it restarts with
       ``ALP_RSN_ACQ``, so the master's W2 wait ends with
       ``ALP_RSN_W2_TIMEOUT``. The same repeats in step every 86,016 clocks
       (T_W1, T_W2WAIT and T_QUIET) in 11 of the 12 full attempts after it,
       in most of them with pair A still in its start when the status is
       sampled. In the tenth the slave passes (0x130f), and the master's W2
       start then fails on all four pairs (0x2300). The
       test's wait ends 1,179,648 clocks after the cut with 13 W1 entries
       at each end and no checker error. This is the start of
       ``robust_short_5m_*`` below, on a cable that the held state does not
       fit, so finding 29's second attempt cannot link until a preset that
       follows the channel is built.
   * - ``top_robust_fail_master_b_p200``
     - Long list. Both ends restart in step, but the second attempt cannot
       link within the target. Master pair B reads zero from the master's
       W2 entry (clock 81,944), fails its check, and the master waits,
       silent, until the slave's W2 transmission ends. It restarts with
       ``ALP_RSN_ACQ`` at clock 217,115 and the slave with
       ``ALP_RSN_ENERGY`` about two guards later, and they enter their second
       W1 at clocks 233,479 and 235,016, 434,144 symbols after the master's
       first training symbol. In that attempt the slave's W1 and the master's
       W2 start pass (ACQ_STATUS 0x100f at both), but the test's link wait
       ends at 557,056 clocks with both ends in W3. With the default timers the
       budget in symbols from the master's first training symbol is as
       follows. The failed attempt lasts the master's W1 (131,072), then the
       slave's W2 as the master sees it (the slave's energy-detect delay of
       at most 1,030, the guard of 2,048, T_W2SUB of 4,096 and T_W2 of
       262,144, and 1,030 more until the master's energy detect drops), then
       the quiet time (32,768), about 434,200 symbols or 0.41 of 2^20. A
       first attempt links at 798,434 symbols (0.76) in
       ``top_b2b_long_100m_p200``, so the second attempt links near
       1,232,600 symbols, 1.18 of 2^20 and about 184,000 symbols late. A
       link within 2^20 after a failed master W2 start would need that much
       taken out of one of the two attempts. The failed one is fixed by the
       slave's W2, which the master cannot end early because the slave's
       energy detect sees its own untrained echo there. The next one would
       need, for example, W2 and W3 of about 2^17.4 symbols each instead of
       2^18, and those timers are set by the twin's schedule. Neither is
       changed, so this case misses the link-up target.
       The runs that force the failure at the slave,
       ``top_robust_fail_slave_a_p200``, ``top_robust_fail_slave_c_p200``
       and ``top_robust_fail_slave_c_every_p200``, have run and pass
       (*Verification*, Acquisition robustness, gives what they force). In
       each the slave restarted with ``ALP_RSN_ACQ`` after the forced pair's
       starts failed, listened through the rest of the master's first W1,
       and both ends entered their second W1 at clocks 102,423 and 102,665
       (242 clocks apart). The links came up 970,722, 970,468 and 970,468
       symbols after the master's first training symbol (0.93 of 2^20) with
       no symbol error over about 69,000 symbols each way. With the loop
       cleared at every cleared attempt ``top_robust_fail_slave_a_p200``
       links at 970,466 symbols, with the same W1 entries.
   * - ``robust_short_5m_p200_g0`` (long list)
     - With the register reset values and the channel-following preset,
       7 of 8 of the 200 ppm runs on ``short_5m`` link in the first
       attempt of both ends (797,954 to 798,724 symbols, no symbol error over
       69,022 symbols or more each way). Every pair of both ends starts
       from FFE_INIT.INIT (2.25), because the far-end logs on this channel
       (472 to 488) lie above FFE_PRESET.LEVEL. In ``robust_short_5m_p200_g0``
       (seed 220) the slave passes its W1 in every attempt (after two retries
       in the first), but the master's W2 start fails on all four pairs
       (ACQ_STATUS 0x2300, retries spent) in the first two attempts, and the
       test ends at 557,056 clocks with 3 master and 3 slave W1 entries and
       no link. Before the change all 8 runs failed, with FFE_INIT 0x21933
       (3.15) as the slave's preset. What makes the master's start fail at
       this phase (its scaled preset, its offset loops or the phase the
       slave's clock leaves it) was not traced. The master's slicer SNR in
       the runs that link is 24.0 to 42.0 dB, below 30 dB on one or two pairs
       in three of them.
   * - ``robust_short_5m_p0_g0`` (long list)
     - From the register reset values at 0 ppm (seed 200) both ends link in
       their first attempt at 798,722 symbols, but the master-to-slave data
       has 11 symbol errors in 69,567 symbols. The slave's far-end logs are
       478 to 488, so every pair starts from NEAR, and its pair C failed its
       first check and passed on the retry, which takes FAR (ACQ_STATUS
       0x130f, PRESET 0x4). In link that pair reads 19.0 dB against 39.1 to
       42.3 dB on the other slave pairs. A pair can therefore pass its check
       at the preset that does not fit its channel and train to a poor
       equalizer. The lever is a check that also bounds the error power more
       tightly, or a retry that keeps the level rule's preset and moves only
       the phase, as the twin's runs suggest (its pairs that passed on a
       retry nearly all did so with the preset of their first start).
   * - The other runs of the sweep ``robust_*`` (long list)
     - Not run with the present command lines. The sweep generator no longer
       writes FFE_INIT 0x21933, so every run starts from the register reset
       values and its channel-following cursor preset, and of the new lines
       only the eight 200 ppm runs on ``short_5m`` and
       ``robust_short_5m_p0_g0`` (above), and
       ``robust_long_100m_refl_p200_g64``, ``robust_long_100m_rmax_p200_g32``,
       ``robust_long_100m_m200_g0`` and ``robust_long_100m_inv_m200_g32``
       (each in the first attempt at 798,466 to 798,468 symbols with no symbol
       error) have run. On the
       100 m cases the reset values start every pair from FFE_PRESET.FAR
       (3.15), the value that the earlier lines wrote, and differ from them
       where a pair retries, which now alternates with 2.25, and in the
       master's scaling. With the earlier lines, on the RTL of the revision
       before the channel-following preset (ec810c0), 34 runs at 0, 10 and
       50 ppm were made (30 on that revision and 4 on the same RTL with the
       MSE change): every one linked in the first attempt of both ends at
       798,434 or 798,436 symbols with no symbol error, on ``long_100m`` (all
       four phases at 0 ppm and 8 runs at 10 and 50 ppm), ``long_100m_refl``
       (4 and 5), ``long_100m_rmax`` (4 and 4) and ``long_100m_inv`` (1 and
       4). So the slave has run free-running at 0, 10 and 50 ppm, and the
       detector's unstable null did not stop a start in those runs. On that
       RTL the 200 ppm runs of ``long_100m`` and ``long_100m_inv`` linked too
       (16 of 16), and the other 200 ppm runs (``long_100m_refl`` and
       ``long_100m_rmax``) ran only on a681ce1, where 11 of 11 linked and five
       ``long_100m_rmax`` runs did not run.
   * - ``top_seq_held_apb_reset`` (long list)
     - After an APB reset of the master in a link with RETRAIN_HELD
       (``short_5m``, register reset values), the master's next attempt is a
       full training, as *Startup sequencer*, Retrain and held state
       requires. That attempt ends on the master's W2 timeout (reason 3)
       against the slave, whose own attempt is held. The second full attempt
       links with no symbol error in 96,000 symbols each way, but master pair A
       reads 38.2 dB against 42.9 dB in the first link, more than the test's
       limit of 3 dB below it. The run was made on the sequencer mend before
       the offset-loop bound and the reset walk of the phase codes. Why a full
       master fails its first attempt against a held slave was not traced.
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
   * - ``model_acquire_sweep_twin_p200``, ``model_acquire_sweep_fixed_p200``
       (long list), ``model_acquire_sweep_fixed_p200_floor``
     - With the preset rule and the leak of slave pair A's anchor reference,
       the slave W1 at +200 ppm over ``short_5m``, ``long_100m``,
       ``long_100m_refl`` and ``long_100m_rmax``, eight phases each, passes
       from 28 of 32 runs in the twin and 26 of 32 in the fixed point
       (28 and 28 before the leak). The -200 ppm sweeps pass 32 of 32 in
       both. In the twin pair A fails all three starts on ``short_5m`` from
       phase 0, on ``long_100m_refl`` from phases 32 and 80 and on
       ``long_100m_rmax`` from phase 96. In the fixed point pair A fails all
       three starts on ``long_100m`` from phases 80, 96 and 112, on
       ``long_100m_refl`` from phase 80 and on ``long_100m_rmax`` from phase
       96, and from ``long_100m`` phase 48 pairs B to D fail all four starts.
       ``model_acquire_sweep_fixed_p200_floor`` runs the fixed-point sweep in
       ``make test`` and requires at least 28 passed runs, the figure before
       the leak, so it fails with 26. The RTL's ``top_b2b_long_100m_p200``
       links in its first attempt with the leak. No rule was found that
       gives 28 again and still keeps slave code A from walking at 0 ppm on
       ``rc_frac_delay``, so the miss stands at 26 of 32 after two attempts.
       The rules below ran in the fixed-point model, on this sweep and on the
       W1 of ``rc_frac_delay`` and ``rc_frac_delay_shorter`` at 0, +200 and
       -200 ppm from four phases with the presets of
       ``top_anchor_frac_delay_p0``. There the leak passes 23 of 24 runs and
       no leak 17 of 24, with ``rc_frac_delay`` at 0 ppm failing pair A's
       three starts from three of four phases and the loop frequency at its
       limit. Without a leak the sweep gives 29 of 32. A leak only in the
       first 2,048 clocks of pair A's start gives 31 of 32 but fails a
       -200 ppm run (long_100m, phase 64, pairs B to D). A leak only in the
       first 1,024 clocks, or only from 1,024, 2,048 or 4,096 clocks on,
       gives 23 to 31 of 32 and fails ``rc_frac_delay`` at 0 ppm. A leak only
       while the loop frequency stays within 128 units of its running average
       gives 29 to 31 of 32, but code A then walks 427 codes in
       ``timing_anchor_unreachable`` and 1,141 steps over two failed starts
       on ``rc_frac_delay``. A reference taken again at the pass or every
       1,024 clocks gives 19 of 32. A dead band, a clamp of the reference,
       a leak on one sign of the difference or against the Mueller-Muller
       term give 23 to 30 of 32 and fail ``rc_frac_delay`` at 0 ppm where
       they ran.
   * - ``model_link_timed_twin_short_5m``, ``model_link_timed_twin_long_100m``,
       ``model_link_timed_twin_long_100m_refl`` (long list)
     - With the preset rule (table in the model guide, *Timed link
       results*), ``short_5m`` passes from 13 of its 16 runs: at -200 ppm all
       eight pass, and at +200 ppm the slave's pair A fails all three W1
       starts from two phases (259 and 318 ppm off), and from a third the run
       links but the slave's phase drifts 0.094 symbol over W2, past the 1/16
       symbol that the run allows. ``long_100m`` passes from 12 of its 16
       runs: at -200 ppm all eight pass, and at +200 ppm the slave's pair C fails all four W1 starts from
       two phases with the loop within 0.7 ppm, the master's pair B passes
       its W2 check from one phase on its second start, with the near preset,
       and then decides every symbol wrong, and the master's pair D fails all
       four W2 starts from another. Every run that linked did so 797,184
       symbols after the master's first training symbol with no symbol error
       and a slicer SNR of 24.0 to 47.6 dB on ``short_5m`` and 21.3 to
       40.9 dB on ``long_100m``. ``long_100m_refl`` was not run to the end,
       because a whole link of its 16 instances takes about two hours on the
       shared machine.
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
   * - ``top_b2b_negative_cursor`` (long list, not in CI)
     - Every FFE starts at a negative cursor of INIT -2.25 (seed 9, slave at
       the best phase). On the present start, which holds the cursor at its
       preset until the pair passes its check, that magnitude fails as the
       reset value does on ``long_100m``: the slave's pair A fails its check
       in every attempt, the slave restarts on its check (reason 14) or its
       W1 timeout (reason 2) and the master on its W2 wait (reason 3), so
       there is no link within 557,056 clocks. With the tilt negated on a
       negative cursor and the loop cleared at every cleared attempt the run
       is the same, with seven W1 entries at each end, so the magnitude of
       the preset is the cause and not its sign. The run that passed was on
       the earlier start with the energy search.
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

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Status
     - Figure and reason
   * - Build G area at most 3.5 mm^2
     - missed, fourth attempt
     - ``make synth`` gives 4.160 mm^2 for build G (4.148 before the sum
       registers of each NEXT canceller, 4.147 before the fixed
       banks of a quiet-state clear, 4.144 before the leak of slave pair A's
       anchor reference, 4.140 before the offset-loop
       bound, the reset walk of the phase codes and the acquisition's run gate,
       4.098 before the two
       cursor presets with the master's scaling in alp_afe_ctl, the MSE
       fraction bits, the signed FFE tilt, the loop clear and the
       held-frequency average, 4.089 before the anchor hold-off of alp_timing
       and the diagnostic's hybrid-echo path, 3.989 before the 16-bit DFE
       coefficients, the per-pair detectors and offset loops of alp_timing
       and the registered FFE tilt; 4.636 before the receiver revision).
       Against the budget per unit: alp_ec 1.092 of 1.05, alp_next 1.222 of
       1.10, alp_ffe 0.681 of 0.60, alp_dfe 0.349 of 0.20, alp_afe_ctl 0.205
       of 0.08 (0.177 before the presets), and the control and register units
       0.611 of 0.42 mm^2 (alp_timing 0.075 of it, the anchor about 0.020). The
       16-bit DFE coefficient, which brought the slicer SNR about 6 dB closer
       to the twin, costs about 0.019 mm^2 after the taper of taps 4 to 15 to
       12 bits. Levers tried that keep the behaviour gained nothing: a
       carry-save form of the canceller trees with one tree per canceller
       (272,817 against 272,959 um^2 for alp_ec alone, because ABC already
       maps the adder trees to about one full adder per input bit),
       area-oriented ABC mapping (``map -a``, 1 % larger) and a delay target
       for ABC. A delay line of latches needs two latches per position
       (54.4 um^2 against 49.0 um^2 for a flip-flop), so it does not pay
       either. The levers that remain change formats or spans, and together
       they come to about 0.2 mm^2, short of the 0.64 mm^2 gap: a taper of
       the FFE taps far from the cursor (about 0.019 mm^2 per pair), one AGC
       measurement and log block shared by the four pairs (about 0.016 mm^2
       per pair), merged DC and baseline integrators, the fine bit on the
       five tail segments of the echo filter only (about 0.03 mm^2), and
       configuration registers as latches behind one write register (about
       0.02 mm^2 without a change of behaviour). Closing the rest needs
       narrower canceller coefficient state or shorter spans than the
       requirements fix.
   * - No negative setup slack at 16 ns, slow corner (synthesized build G,
       before placement)
     - met, with a small margin
     - ``make synth`` reports +0.144 ns over the flop data pins, with 0.3625
       ns of setup uncertainty (0.3 ns and the 62.5 ps code step). The worst
       path starts at a configuration register, passes the sequencer's
       ``acq_run``, the common loop's detector sum and loop arithmetic of
       alp_timing, and ends in the step and walk-count logic of the offset
       loops. With the acquisition's own run gate on its offset enables and
       common mask in that path it had -0.109 ns, so alp_seq takes both
       before that gate and selects them with ``acq_run`` alone. alp_afe_ctl
       follows with +1.220 ns. Both resets are timed in one clock, and their
       worst path has +4.035 ns. Build T is synthesized but not timed, and
       its ``canc_off`` reaches every canceller lane from one register and
       an AND gate, which only placement buffers. Wire delay is not included before placement,
       so these paths may fail after it. The levers are a register on the
       cursor sign into the baseline loop of alp_afe_ctl and on the anchor's
       shifted term, each one clock of delay.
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
     - missed in the model and the RTL at 0 ppm and in the RTL at +200 ppm
     - In the RTL link at 0 ppm (``top_b2b_long_100m``) the pairs reach
       35.5, 37.5, 37.0 and 37.9 dB at the master and 37.3, 36.9, 38.3 and
       38.0 dB at the slave, against the twin's 40.1, 38.5, 41.1, 40.0 and
       39.5, 38.8, 40.9 and 28.4 dB, so seven pairs are 1.0 to 4.6 dB below.
       An earlier revision without the anchor hold-off gave 38.9 and
       40.2 dB on the master's pairs A and C in the same run, and the same
       slave figures. The probe logs of the two revisions trace that loss to
       the codes that the master's start finds. Its four offset loops run
       from clock 87,046 for 5,120 clocks. Without the hold-off the anchor
       reference is the preset's tilt (3,225), the codes are held at 105, 54,
       119 and 59 and the trained FFEs settle at tilts of 3,160 to 3,450.
       With it the reference is the tilt about 1,024 clocks after the start
       (about 2,640, 1,570, 2,480 and 4,350), when each FFE has trained at
       whatever code its loop has reached, and the codes end at 5, 95, 1 and
       22, which is 28, 41 and 10 codes later on pairs A to C and 37 codes
       earlier on pair D. At the end of W2 the master's pairs read 39.9, 38.1,
       39.9 and 37.9 dB without the hold-off and 35.6, 38.5, 36.4 and 37.0 dB
       with it, and the loss on pairs A and C carries into the link. The
       anchor locks each pair where its trained FFE's tilt equals the
       reference, and the best tilt differs from pair to pair, so neither
       reference is right for every pair. A reference that finds the best
       code needs a measure of the slicer error against the code, and any
       change of the reference must pass the model's W1 sweep on
       ``short_5m``, where the preset's tilt walked the offset loops of pairs
       B to D. Neither was done, and the hold-off is kept.
       The held-frequency average leaves this link as it was. The command of
       ``replay_b2b_long_100m`` (the same run with a snapshot every 4,096
       clocks) wrote a probe log that is byte for byte the log of the
       revision before, because the slave's fixed phase leaves its integral
       term at the limit of its range, where the average equals it. That run
       reads 35.5, 37.5, 36.9 and 37.9 dB and 37.3, 36.9, 38.3 and 38.0 dB.
       With the signed tilt and the loop clear, ``top_b2b_long_100m`` links
       at 798,468 symbols and reads 35.5, 37.5, 37.0 and 37.9 dB and 37.3,
       36.9, 38.3 and 38.0 dB, and ``top_b2b_long_100m_p200`` links at
       798,436 symbols and reads 34.2, 36.7, 36.9, 37.5 and 37.9, 36.1, 37.7,
       37.9 dB, as before.
       At +200 ppm (``top_snr_long_100m_p200``, slave free-running from the
       phase of seed 18) the pairs reach 36.7, 38.3, 36.4 and 35.7 dB at the
       master and 36.7, 36.2, 38.1 and 36.1 dB at the slave with the
       held-frequency average (35.4, 38.0, 36.6, 35.1 and 36.8, 36.2, 38.2,
       36.4 dB before it in ``top_b2b_long_100m_p200``, and 31.7, 34.3,
       36.3, 34.7 and 36.0, 36.6, 35.9, 36.9 dB before the hold-off), against
       the twin's 38.1, 39.5, 40.0 and 38.4 dB and 33.2, 37.7, 38.1
       and 39.8 dB, so six pairs are 1.2 to 3.7 dB below. The average took
       the slave's drift over W2 from 7.0 codes to 1.0 code and the master's
       decline over W2 away (*Weaknesses*), which gained 1.3 dB on master
       pair A and 0.3 to 0.6 dB on pairs B and D.
       On the 100 m-class channel the fixed-point model in the specified
       formats, with the DFE coefficient of 16 bits at 1/64 slicer unit,
       reaches 37.2 to 40.4 dB and the twin 39.2 to 41.9 dB, 1.1 to 2.7 dB
       apart on the eight pairs (``model_link_fixed``, ``model_link_twin``,
       with the specified AGC and the preset rule). With the earlier 12-bit
       coefficient at 1/4 slicer unit the same model gave 31.4 to 33.3 dB.
       Most of the loss that remains comes from the slave's fine gain
       re-quantizing the FFE input and the floor of the slicer input to the
       slicer unit. With each quantity of the format table in double
       precision in turn (*Number formats*, Precision per quantity, run with
       the 12-bit DFE coefficient), the DFE coefficient alone recovered 6.3
       of the 7.8 dB, all six switched quantities together left the worst
       pair 1.2 dB below the twin, and a 16-bit DFE coefficient with a 12-bit
       FFE input left 1.7 dB. In these shortened runs the slave's pair D also collapsed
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
       were a per-pair acquisition check with a retry of that pair's
       equalizer. The check and retry now run in every attempt, and
       ``top_b2b_long_100m`` links with them (every slave pair passed at
       its first start, the master retried one pair once), but the seeds 8
       to 16 have not been run again with them.

Not built yet
-------------

* ``make gls`` and ``make xreset`` stop with a message that they are not
  built. ``make formal`` runs the five proofs (DFE equivalence,
  deskew FIFO, timing code step, snapshot consistency, sequencer progress),
  which also run in ``make test``.
* The reference model has no 100BASE-TX link of its own. Its channel reader
  needs every through path, so it cannot read the crossover case
  ``tx100_100m``, and its timing loop runs only in the timed gigabit link. A
  100BASE-TX run of build T is checked through the probe replay, which
  compares the pair slices with the timing codes and controls taken from the
  log (``replay_100tx_m100``).
* Of the back-to-back runs that the design review names for the slave
  acquisition, ``top_b2b_long_100m`` (0 ppm, slave at the best phase),
  ``top_b2b_long_100m_p200`` (+200 ppm) and the ``top_robust`` runs at
  200 ppm of the handshake order, the echo at r_max, the half-symbol phase,
  the wraps of code A, a fractional skew of 3.5 symbols and a reset of
  either end in link have run with the decision-directed start and its
  offset loops, and all linked in their first attempt with no retry forced.
  A cleared retrain after a cut links too, and so does the held retrain at
  200 ppm (``top_retrain_held_p200``), on the short timers with its codes
  held and no symbol error, and the preloaded retrain. The forced failures
  of slave pairs A and C and of master pair B (finding 28) have run (Failing
  tests), and build T against build T in 100BASE-TX links
  (``top_100tx_b2b``). The sweep over offsets, phases and seeds has not run
  in full with the present command lines. The sequencer's unit
  tests (``seq_acq``, ``seq_acq_fail_master``, ``seq_acq_fail_slave``) cover
  those orders against a scripted line only.
* The model has no snapshot or preload operation, no per-canceller clear and no
  restart. The replay applies the preloads, captures and per-canceller clears
  itself and takes the decision history from the log.
* The model's timing loop (``TimingLoop`` of the model package) runs only in the
  timed link and differs from *Timing recovery* in several points, so the
  replay runs its own timing unit written from that page
  (``dv/model/replay_timing.py``). The model's loop floors the anchor instead
  of rounding it, does not clamp the detector to 12 bits, clamps the offset
  increments of codes B to D at half a code instead of one, holds the common
  loop's fraction during a walk of code A, leaves a walking pair's offset
  loop out of the running set, has no held load, energy hold or
  ``sat_event``, and its start neither ends a walk nor clears *P* of the
  master's code A. It also takes the new anchor reference into the detector
  of the start clock, where the design takes it from the next clock on. On
  the log of ``replay_b2b_long_100m_p200`` the model's loop first leaves the
  design at clock 87,050 of the master, four clocks after the master's W2
  start of all four pairs: it keeps code C at 0 where the design steps it to
  1, while the replay's timing unit follows the design in every clock.

Weaknesses
----------

* Hold at registered output ports is not met before placement and is not
  checked. A minimum-delay report on the build G netlist of ``make synth``
  (slow corner, 16 ns) gives -0.07 ns of hold slack on registered outputs
  such as ``irq`` and ``m_pcs_rx_soft``, because the output flop's clock to
  output delay (0.23 ns) is below the 0.3 ns hold uncertainty with an output
  minimum delay of 0. ``make synth`` reports hold on the reset paths only.
  In ``make pnr`` the clock tree and the hold repair of each unit take its
  output ports into the hold check at the fast corner (*Synthesis and
  layout*, Results).
* ``make pnr`` lays out the units one by one, not the reduced top of the
  architecture (one pair slice with alp_tx, alp_timing, alp_seq and alp_regs
  at reduced tap counts), because the tap counts also set the shadow buffer,
  the transfer width and the diagnostic segments, and the RTL does not scale
  them apart. Every unit is laid out at full size instead.
* A unit layout holds each port to the chip's port delays, and the two sides
  of a unit boundary do not add up to one clock. A driving unit may deliver an
  output as late as 10.84 ns into the clock, while the receiving unit counts
  on 4.8 ns, so a path that crosses units is timed whole only by
  ``make synth``, at the slow corner and before placement. For hold, each
  receiving unit counts on the minimum input delay of 0.8 ns while a driving
  unit promises only the 0 ns of the minimum output delay, so hold across a
  unit boundary is not checked in full anywhere.
* The glue logic of ``alp_pair_slice`` and ``alp_top`` (the preset selection
  and the capture and saturation buses, about 0.03 mm^2 in all) is not laid
  out on its own. It is timed only by ``make synth``.
* The layouts take the flow's own synthesis, which gives larger netlists than
  ``make synth`` (alp_ec 334,009 against 272,959 um^2, alp_ffe 210,314
  against 170,450 um^2). The layouts therefore show the timing of the flow's
  netlists, and the area figures of the README remain those of
  ``make synth``.
* The platform has one RC rule set, so the slow and the fast corner of the
  sign-off read the same extracted parasitics.
* Hold is repaired only before detailed routing, on estimated parasitics,
  and the sign-off reads extracted ones. The margin of that repair is 0.05 ns,
  and 0.15 ns in alp_tx, alp_deskew and alp_regs, whose hold slack fell by
  up to 0.1 ns between the two. The other layouts met hold at the fast corner
  by as little as +0.011 ns (alp_dfe_t) and +0.016 ns (alp_ffe_g), so a change
  of their RTL may miss hold at sign-off with the same margin.
* An offset loop that reaches its bound of 112 steps is held there while its
  detector pulls on, short of a lock that lies further away. In
  ``top_robust_frac_delay_p200`` master codes B and C and slave codes B, C
  and D reach their bounds in a start (the anchor, against a reference taken
  while the FFE still converged, drives them there at up to one step per
  clock), and slave code D ends its one start at its bound, 112 codes below
  its start code. A bound of half a symbol, measured as the code's distance
  from its start code, held master code B of ``top_b2b_long_100m_p200`` 64
  codes below its start code, where an earlier revision without a bound had
  taken it on to 104 codes below, and its slicer SNR in link fell from 38.2
  to 26.6 dB. An anchor reference that the trained FFE reaches would remove
  the drive toward the bound, and it was not built.
* A retry walk steps its code up only, to 32 codes beyond the pair's last
  start code. An offset loop that ended its start more than 32 codes above
  that start code therefore reaches the next start code one symbol further
  on, which moves the pair's decisions by one symbol against the other
  pairs. Each retry can add one symbol in this way, within the 8 symbols
  that deskew covers. In ``top_robust_frac_delay_p200`` slave codes B and C
  end 156 and 169 steps (counted without the wrap) from where they began,
  after one retry each.

* The link-up target leaves room for one failed slave attempt on
  ``long_100m`` and no more. In ``robust_long_100m_p200_g96`` the slave's
  pair A did not pass in its first W1, and the link came up in the second master
  attempt at 970,468 symbols, 172,032 symbols later than the first-attempt
  links of the sweep (798,434 and 798,436), so a second failed attempt would
  miss 2^20 symbols.
* After a failed master W2 start on ``short_5m`` the master's energy detect
  can stay up after the slave's W2 has ended. In
  ``top_robust_cable_change_held_p200``, after the slave passed its tenth W1
  and the master's start failed on all four pairs (ACQ_STATUS 0x2300), the
  master's W2 lasted 136,192 clocks, exactly its timer (T_W2SUB, T_W2 and
  three guards), while the slave had left its W2 at least 1,800 clocks before
  the timer, as its next W1 entry shows. The master therefore restarted on
  the timer, with ``ALP_RSN_W2_TIMEOUT`` (3), which is what the sweep runs
  read. A master whose start has not passed now restarts with
  ``ALP_RSN_ACQ`` at the timer as well (*Startup sequencer*, Equalizer
  acquisition, and ``seq_acq_fail_master_stuck``). The ends stayed in step
  (the slave's next W1 entry came 769 clocks after the master's). Which
  master pair kept its energy up, and why, was not traced, because the run
  wrote no probe log. Note that the master's W2 timer leaves it only about
  1,000 clocks (two guards less both ends' energy-detect delays) to see the
  end of the slave's W2.
* With slave pair A set to collapse in the sequencer unit testbench, a case
  that no registered test runs, the testbench's check of ``tim_loop_run`` in
  W1 reports two one-clock mismatches (the loop run low where the check,
  which ends it at pair A's ``tim_pair_retry``, expects it high) about
  112 clocks apart, before the slave restarts with ``ALP_RSN_ACQ``. It was
  not traced, so it is open whether the check or ``alp_seq`` has the clock
  of the retry wrong.
* The slave's held frequency through W2 now starts from a running average
  of ``loop_freq`` over about 4,096 adapting clocks (*Timing recovery*, Held
  frequency), because the integral term wanders. In ``top_b2b_long_100m_p200``
  on the revision before, the slave's W1 ended in the default gear 3 (``kp``
  8, ``ki`` 5, as the test writes only GEAR0 to GEAR2, whose gear 2 has
  ``ki`` 7), and ``loop_freq`` wandered from 3,322 to 3,388 over the last
  16,384 clocks of W1 (200 ppm is 3,355.4). It held 3,359, and the slave's
  code A steps show a drift of 7.0 codes against the master over W2 (3,344
  and 22 codes in an earlier revision). While the slave drifted, the master's
  pairs, whose codes are held from their start and whose FFE and DFE train on
  the slave's signal, fell from 36.7, 39.5, 37.2 and 35.7 dB at clock
  131,072 to 33.7, 37.0, 35.2 and 32.6 dB at the end of W2, and in link they
  stay 0.6 to 1.5 dB below their W2 peak, where at 0 ppm they end within
  1 dB of their W2 figures. The replay's timing unit on the logged inputs of
  that run gives the average 3,356 at the W2 entry. With the average in the
  design the slave held 3,356 in the same run and drifted 1.0 code over W2,
  and the master's pairs read 36.2, 39.1, 36.3 and 34.9 dB at the end of W2
  and 36.7, 38.3, 36.4 and 35.7 dB in link (``top_snr_long_100m_p200``). In
  ``top_retrain_held_p200`` (seed 52) the slave held 3,354 in the W2 of the
  first link and again in the W2 of the held retrain, and over each its code A
  took 6,865 steps in 134,142 clocks, 3.1 codes fewer than at exactly
  200 ppm. The master's pairs read 38.2, 37.6, 36.1 and 34.0 dB at the end of
  the retrain's W2 and 38.1, 37.3, 36.5 and 36.0 dB in the link after it, which
  W3 and W4 reach on the short timers. On the revision before the average the
  same run fell to 20.1 to 23.4 dB at the master after the retrain with one
  symbol error. That fits the larger drift of the held frequency then, but
  that revision was not traced. A hold from the slave's acquisition freeze, as the model's timed
  link has, was not added: in that run the slave's last nonzero decision
  came 448 clocks before its W1 exit, and the loop did not move after it.
  The last clocks of the master's signal moved ``loop_freq`` from 3,368 to
  3,359, which the average takes in at 1/4,096 each. The average costs 4,875 um^2 in alp_timing alone. A
  leaky sum ``M + loop_freq - (M >>> 12)`` would keep the time constant with
  one adder fewer.
* In the slave's W1 the common timing loop runs on pair A's detector before
  pair A's start has taken its anchor reference. In the log of
  ``replay_b2b_long_100m_p200`` ``tim_loop_run`` rises with
  ``tim_common_mask`` at pair A in clock 18,893, but ``tim_pair_start`` of
  pair A comes only in clock 20,487, after the pair's clear state. Until then
  the reference is the reset value 0, so the anchor adds (3225 + 32) >>> 6 =
  50 to the detector in every clock (``ffe_tilt`` of the preset is 3225), the
  integral term reaches the top of its range in clock 19,539 (``sat_event``,
  ``loop_freq`` 32767, about 1,950 ppm) and is still there at the start. The
  first check of pair A then fails on error power (89,299 against 26,624),
  ``loop_freq`` is at -32768 at the first retry, and pair A fails all four
  starts of the attempt. *Timing recovery* asks for ``pair_start`` before a
  pair's detector is used, while *Startup sequencer* gives the slave's W1
  ``tim_loop_run`` and a mask holding pair A from the acquisition's first
  step. The replay's timing unit follows the design here, so the replay
  passes.

* The integral term of the slave's common loop still saturates within a
  failing attempt. In ``top_robust_fail_slave_a_p200``, with the loop
  cleared through the quiet state of every cleared attempt
  (``tim_loop_clear``), the slave's pair A fails all four starts of the
  first attempt, ``sat_event`` is high in 3,994 clocks of the slave's probe
  log, and ``loop_freq`` is 32,745 in the clock before the quiet state. The
  clear sets it to 0 in the next clock, and pair A's first start of the
  second attempt begins at 0 and passes. The link comes up 970,466 symbols
  after the master's first training symbol (970,722 before the clear), with
  no symbol error over 69,022 and 69,541 symbols. On that run's probe log
  the replay's timing unit and the model's loop (``replay_timing.py``) equal
  the design's codes and ``loop_freq`` in every clock of both ends.
* The replay compares the timing unit at its ports only. The fractional
  phase and offset registers are internal, so a wrong fraction shows only
  through a code step or ``loop_freq`` that it changes. *Startup sequencer*
  says that the acquisition error power takes one symbol per clock, even and
  odd in turn, but not which comes first. The replay takes the even symbol in
  the first clock of the window and prints the sum of the other order beside
  it. In every check replayed so far both orders gave the same verdict by a
  wide margin. Gear 0 is not timed, because its restart after the AGC steps
  is not in the log.
* The replay's timing unit follows the 100BASE-TX rules of *Timing recovery*
  (receive pair only, no offset loop on code A in slave role), but no
  100BASE-TX log has been replayed with timing records (``replay_100tx_m100``
  was not rerun), so those rules are not compared with the design yet.
* Each unit group of the replay builds its own arrays from the log, up to
  about 2.3 GB resident. With eight group processes on the 557,408 clocks of
  the 200 ppm run beside other jobs, the kernel killed two of them for memory
  on a 24 GB machine. A killed process makes the replay fail with ``FAIL:
  replay cannot run``, so give fewer jobs on a loaded machine.

* The architecture's *Verification architecture* says that a forward step
  of code A shortens one slave clock, while *Timing and the AFE clock* gives
  both signs and the AFE model and the reference model lengthen the clock on
  a forward step. The wrap runs follow the AFE model, so a slave 200 ppm fast
  (``+ppb_slave=200000``) must wrap code A from 127 to 0
  (``top_robust_wrap_p200``) and a slow one from 0 to 127.
* ``+slave_start_grid`` places the slave's phase for the slave clock given by
  ``+slave_phase_clock``, about the master's first W1 entry, and not for the
  slave's own W1 entry, which depends on its energy detect. At 200 ppm the
  phase walks about 1/40 symbol per 1,000 clocks, so the grid points of the
  sweep at that offset are starting phases near W1, not exact phases at it.
* The forced failures zero a pair's ADC samples on the port, because the
  registers give no per-pair control of the check. A zeroed slave pair A also
  leaves its provisional PGA at the top of its range until the retry sets it
  again.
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
* In the second diagnostic pass the hybrid echo, which lies outside the
  extended echo taps, is cancelled by the diagnosed pair's three NEXT
  cancellers, whose tapered ranges hold 192 (1/16 slicer unit) together at
  line positions 0 to 7, 96 at 8 to 23 and 48 at 24 to 39. The hybrid echo of
  every fault case and of ``long_100m`` is about 253 at position 3 with a
  fine gain of 1 (``dv/tests/unit/diag/fault_levels.py``), so a master leaves
  about a quarter of it in the error of the second pass and a slave, at
  FINE_INIT, about a tenth. The reflection of an open or a short closer than
  about 29 m (line positions 8 to 39) passes those ranges by far, so most of
  it stays in the error of the second pass, and the scan takes its position
  from the first pass. No top-level case has a fault between 10 m and 36 m,
  so the readings that such a reflection leaves in the second pass are not
  measured. On ``long_100m``
  without a fault the largest reading is 3 as slave and 4 as master, against
  the threshold of 12 and 15 for the weakest saturated fault (*Link
  diagnostics*, Threshold).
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
  their values after reset and ties the acquisition check settings to their
  reset values. A timer written in mid-window is checked by the simulation
  checker alone, because the proof with the timers free in every clock did
  not end within ten minutes. With the proof's short timers no acquisition
  check decides, so the acquisition's retries and its restart after the last
  retry are checked in simulation alone. The first PDR engine searches the
  same way at any load, but its processor time depends on the exact model
  (115 s and 247 s for both engines in two runs on this revision), so a
  change of the sequencer can move it against the 20-minute limit.
* Energy detect reads the slicer input, so a link misses a silent far end
  when the residual echo, NEXT and noise alone have a mean magnitude of
  ``cfg_ed_lo`` or more (12 slicer units by default, an MSE of about 230 for a
  Gaussian residual), which is still below the default MSE limit. The silent
  level behind the thresholds takes the trained FFE as a flat gain, and the
  residual at the slicer input of a top-level link has not been measured.
* In 3 of 84 slave pair starts of the model the decision-directed start in W1
  collapses to an all-zero output (the three-level alphabet sends 0 half the
  time), and the RTL shows the same on one pair in several back-to-back runs.
  The acquisition check fails such a pair on its share of zero decisions and
  retries it 32 codes further on. The start also depends on the sampling
  phase: far from the best phase most pairs collapse, in the RTL and in the
  model alike.
* The baseline-wander loop of *Converter control* takes its sign from the
  FFE's cursor tap, as a stand-in for the sign of the FFE's gain at DC, which
  the loop needs. The two agree only while the other taps do not outweigh the
  cursor at DC. At the end of the twin's link on ``short_5m``
  (``model_link_short_twin``) the gain at DC is 30 to 66 % of the cursor, and
  at the end of the fixed-point links on ``long_100m_inv``
  (``model_link_inverted``, ``model_link_inverted_cursor``) 8 to 19 %, so the
  margin is smaller on the long cable.
* alp_deskew reads each pair's sign from its training frames only, when a
  deskew search ends, and holds it until the next ``start``. An equalizer that
  passed through zero gain and came back with the other sign during the link
  would keep a small error and an unchanged MSE, so its pair would leave
  inverted until the next retrain. No run has shown such a flip.
* Only pair C is crossed in a top-level case. On ``long_100m_inv`` the RTL
  links at +200 ppm with pair C decided inverted at both ends and the other
  pairs upright, PAIR_STATUS.INVERTED reads 0x4 at both ends, and the PCS
  data has no symbol error (``top_b2b_long_100m_inv_p200``). A crossed pair
  A, whose frames carry the far flags, is checked in ``deskew_polarity``
  only.
* ``formal_seq_progress`` took 1,191.5 s of its 1,200 s limit at a load of
  16 to 24 with two other sequencer proofs running beside it, and 327.1 s at
  a load of 8 to 10, on the same proof model (*Verification*, Formal
  proofs). On this revision it took 394 s and 831 s at loads of 15 to 19. On
  a loaded machine it can fail on time alone.
* ``ffe_tilt`` is negated while the cursor tap is negative, so the anchor
  acts on a negative FFE as on an upright one, but the anchor reference is
  not taken again when the cursor changes sign. The cursor is held from the
  pair's clear until its check, so the sign is fixed through every start. A
  cursor that passes through zero in tracking turns the tilt against the old
  reference until the next start of the pair. No run has shown such a flip.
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
* ``tb_corner_snapshot`` logs the words that it reads back (tags 100 to 123)
  with a snapshot clock taken from the testbench's cycle count, which differs
  from the clock numbers of the probe log by 0 or 1 from run to run (0 in its
  seed-83 run, 1 in a seed-85 run of the same binary). No replay compares
  those records, so its model check rests on the capture records, which
  carry the log's own numbers. ``tb_echo_snapshot`` numbers its clocks by the
  log writer's count.
* The model and the RTL still differ in two sequencer details: the model
  raises the far-silent mode in master W1 and in master W2 before equalizer
  training, and it holds the slave's DC estimate from the start of its W2
  transmission rather than from its canceller training. The model's link
  takes the running mean magnitude, the logs and the code rule of *Converter
  control*, but moves the PGA code in the clock after each capture, without the
  step's 21 clocks and its settle time, and the fixed-phase link starts the
  slave at each pair's best sampling phase.
* The canceller taper table was derived with a unit FFE cursor and 6 dB of
  margin. With the trained FFE gain (about 1.7 on ``short_5m`` and 2.45 on
  ``long_100m``) most segments from tap 24 on and every NEXT segment reach
  their range in the fixed-point model, and the reflection of
  ``long_100m_refl`` at taps 16 to 23 needs about 350 used LSB against 256.
  The study (``model_study``, with the specified AGC and the preset rule)
  proposes EC widths 12, 9, 10, 7, 6, 6, 6, 5, 5, 5, 5, 5 and NEXT widths 7,
  6, 6, 5, 5, at about 0.1 mm^2 more.
* The test runner takes the build folders of each test script from its own
  table (``BUILD_FOLDERS`` in ``dv/scripts/run_tests.py``), which repeats
  what each script does. A script that moves its build folder without a change
  to the table can race again. A script missing from the table makes its
  tests fail, and ``--groups`` names them.
* ``make coverage`` measures Verilator line and branch points only.
  Continuous assignments carry no line point and no toggle or expression
  coverage is taken, so most of the datapath is measured only through its
  ``?:`` arms. Nine case items of the log tables of ``alp_afe_agc`` and
  ``alp_diag_log`` are never reached by a test.
* The training pattern maps two PRBS bits to 2(b0 - b1), so 0 has
  probability one half and the training power equals that of PAM-5 data,
  not the 1.25 dB above it that the architecture names. A PGA set on it still
  does not clip on data, because both have the same peak.
* The slave's preset is scaled by r_max only through FFE_INIT.INIT and
  FFE_PRESET.FAR, which software must write as the needed cursors times
  r_max together with FINE_INIT as 1024 / r_max. The core does not check
  that they agree.
* A held start loads no preset but notes the level rule's base, so the first
  cleared retry of a held pair takes the other base (*Interface*, Cursor
  preset). After a cable change the level rule would be the better first
  choice. No held retrain has run with two different presets.
* The master's shift *n* is fixed at its PGA steps, so a held retrain, which
  takes no step, keeps the shift of the last step, and a core reset sets it to
  0. A preloaded start after a core reset therefore loads the unscaled base
  on a cleared retry. No run covers it.
* FFE_INIT.INIT keeps its reset value of 2.25, which is too small for the
  held-cursor start on the 100 m-class channel on its own: with it as the
  only preset, ``top_b2b_long_100m`` did not link within 557,056 clocks on
  an earlier revision. The 100 m cases now start from FFE_PRESET.FAR (3.15)
  through the level rule, and INIT stays the preset of short cables and of
  every clear outside the acquisition, because the cable diagnostic's
  readings scale with it and its tests were not run with another value.
  The back-to-back test lines of CI still write FFE_INIT 0x21933, which makes
  NEAR equal to FAR.
* FFE_PRESET.LEVEL (461) was set from the far-end logs of ``long_100m``
  (442 to 450 at both ends) and ``short_5m`` (472 to 486), 11 units (about
  2 dB of power) from each, as *Interface*, Cursor preset lists them. The
  logs of ``long_100m_refl``, ``long_100m_rmax`` and ``long_100m_inv`` were not
  measured, so whether their pairs start from FAR is not known. A far end
  whose log falls on the wrong side of LEVEL still gets the other preset on
  its first retry.
* After a failed master start the slave restarts two guards after its W3
  entry and listens again after its quiet time, so it enters its next W1 up
  to about 100 timer units (1,600 clocks) after the master's next W1 began.
  With the default T_W1 of 0x1000 and T_ACQ of 0xE00 that still leaves about
  400 units of margin, but no back-to-back run has exercised it.
* Until the equalizer has converged, the difference between the FFE tilt and
  the anchor's reference drives the loop's integrator, and the gear 0
  integral shift and ``ka`` must keep that below the pull-in of the
  Mueller-Muller term (see *Start on the 100 m cases* in the model guide).
  Slave pair A starts from the preset's tilt and follows its start's FFE only
  through the leak, with a time constant of 2^(ka + 2) clocks.
* The top-level MSE checks cannot find the window's alignment from the
  registers in a link. In ``top_corner_link_mse`` the MSE is 4.75 to 9.38
  slicer units squared (38 to 75 steps of 1/8). The 48 clocks of the
  alignment search hold 96 symbols per pair, whose squares add up to about
  900 at these levels against a step of 8,192 in the window sum, so the
  first alignment tried (24 clocks early) already gives every register
  exactly. That is about 0.006 dB of MSE, so the quarter-dB comparison is not
  affected.
* The MSE is kept in 1/8 slicer unit squared, so below an exact MSE of 1.07
  slicer units squared (an SNR above 44.8 dB) its rounding can be off by more
  than a quarter dB, and below 1.57 (above 43.2 dB) so can the SNR and
  SNR_MARGIN. MSE_THRESH steps by 1/8 slicer unit squared, which is more than
  0.5 dB of SNR above 45.0 dB.
* In the slave's W1 the third of the four far-end PGA steps moves the code
  of most pairs up by 1 to 3 codes and the fourth moves it back (pair B at a
  line gain of 3: 16, 7, 6, 9, 7), so the third measurement part reads the
  far end low. The same pattern shows at line gains of 1 and 4, with and
  without clipping, in runs of ``top_corner_agc_clip``. Only the last step
  sets the code that the window keeps, and that code was within 1.03 codes
  of the target in every run, but the cause was not traced.
* With the far end silent in link, the energy window level of both ends is
  0, because the residual of 1.61 to 2.02 slicer units rms at the
  subtraction point leaves every soft value at 0 or -1, whose one's
  complement magnitude is 0 (``top_corner_link_mse``). The default ED_LO of
  12 lies 15.5 dB or more above that residual's rms, so a silent far end is
  seen with a wide margin, but the level gives no measure of the residual.
* The pattern generators are checked on the DAC codes at every clock, and
  raw training at the far end only through PAIR_STATUS.PATTERN_OK, because
  the receive output carries no meaning outside the link. The fixed pattern
  is not checked at the far end.
* ``top_deskew_skew8`` and ``top_deskew_skew9`` run the full back-to-back
  training on ``short_5m`` (about 450,000 and 415,000 clocks), since a skew
  failure restarts training only in the ready state, which force mode does
  not reach. They took 218 and 206 s with two tests at a time on this
  machine, 696 and 264 s when it was loaded by other builds, and 335 and
  344 s one at a time at a load of 12 to 17.
* In 100BASE-TX mode the cable diagnostic's clear now reports the clock-gated
  canceller banks as cleared, so their valid bits can be set although their
  contents were not written.
* The deskew checker checks alignment only after a deskew search has ended,
  so the loopback output is checked by the top-level loopback tests alone.
* The sequencer progress proof was first written without the line refill wait
  of the cable diagnostic and failed on the merged design. Its bound now
  includes the wait. With the full wait of 7 timer units the PDR run took
  from 7 to over 20 minutes, so the proof shortens the wait to one unit, as it
  shortens the timer unit and the guard, and the full wait is checked by the
  simulation checker alone.
* The timing anchor moves in whole detector units. One unit of
  ``(tilt - reference) >> ka`` is 2^ka tilt LSBs, so an FFE can drift by up to
  half of that before its anchor responds. In the unit test's FFE model that
  is about one code of FFE delay at ``ka`` 6 and about four codes at ``ka`` 8,
  where a probe run with a slightly biased detector settled four codes off.
  The anchor reference is zero after reset, so a pair's detector is right only
  after the sequencer has raised its ``pair_start``.
* The offset loops of codes B to D keep 12 fractional bits, so ``ko`` of 13 to
  15 floors their increment and biases them downward by up to 2^-13 code per
  clock. Code A's offset loop in master role runs in the common loop's
  register, so its increment saturates at half a code where those of codes B
  to D saturate at one.
* alp_timing alone synthesizes to 59,614 um^2 (14,942 um^2 of it flip-flops),
  against 51,526 um^2 for the unit with the energy search that it replaces.
  The anchor costs about 14,600 um^2 of that, in four tilt references and four
  subtract, shift and add paths, and the offset gain shifters about
  3,900 um^2 (both measured by removing them from a copy). The command is
  ``ALP_TOP=alp_timing ALP_FLIST=<(printf 'rtl/alp_afe_clamp.v\nrtl/alp_timing_product.v\nrtl/alp_timing.v\n')
  ALP_LIBERTY=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
  yosys -q -c syn/synth.tcl``.
* With the acquisition running in every attempt, the sequencer progress proof
  took 545 s of process time (958 s of wall time at a load of about 14 on
  eight cores) in a run of ``sby`` on ``dv/formal/seq/seq.sby`` without a
  limit, and proved every property. A run of ``dv/formal/seq/run.sh`` at a
  load of about 16 reached the script's 20-minute limit with one property
  undecided, so the proof can fail on a loaded machine.
* The acquisition defaults of the anchor gain (ACQ_CTRL.KA 6) and of the
  offset loop gains (GEAR_KO 6, 7, 8 and 9 for gears 0 to 3) are starting
  values, the gains with which the timing unit tests lock. The twin runs
  ``ka`` 8, ``kp`` 5, 6, 7 and 8, ``ki`` 6, 4, 5 and 7 and ``ko`` 6, 6, 8 and
  10 (*Start on the 100 m cases* in the model guide), while the GEARn
  defaults give ``ki`` 1, 2, 3 and 5, an integral gain 32 times the twin's in
  gear 0, where the twin's loop ran off already at ``ki`` 3. In one batch of
  the twin's W1 runs ``ka`` 6 passed 2 of 8 runs where ``ka`` 8 passed 6
  (*Anchor reference study* in the model guide). The RTL keeps its values
  until the twin's W1 sweep passes, because the RTL takes the twin's
  schedule only then, so the two have not been run with the same gains.
* The W1 sweeps of the model and the twin (``model_acquire_sweep_*``) now run
  with the anchor hold-off, the loop clear and the anchor dropped in a clock
  with both decisions zero, and with the preset rule. In the RTL, which has both, ``top_b2b_long_100m`` and
  ``top_b2b_long_100m_p200`` link as before (798,468 and 798,436 symbols,
  no symbol error), but at 0 ppm the master's pairs A and C are 3.4 and
  3.2 dB below the slicer SNR of an earlier revision without the hold-off.
  That loss comes from the anchor reference of the master's start (*Slicer
  SNR* under Targets).
* The replay's timing unit (``dv/model/replay_timing.py``) now has the held
  loop with ``loop_run`` low, the anchor drop with two zero decisions, the
  anchor hold-off, the anchor's rest after a core reset and the loop clear on
  a retry of pair A, and ``replay_selftest`` checks each rule on directed
  inputs. On this revision ``replay_b2b_long_100m`` matches the design in
  every timing output in 450,430 clocks of each end, from the first core
  reset through the link, with every acquisition check and gear time agreeing
  (20 minutes with four processes). ``replay_corner_agc_clip`` and
  ``replay_corner_snapshot`` match too (47,345 clocks per end and 48,831
  clocks of the master), as does ``replay_frozen_model``. With the start of a
  hold at the running average of ``loop_freq``, ``python3
  dv/model/replay_timing.py LOG --end 1`` finds the unit equal to the design
  in every clock of the slave in the log of ``replay_b2b_long_100m``'s run and
  in the log of ``top_snr_long_100m_p200``, whose slave starts its W2 hold at
  3,356, and so does the model's ``TimingLoop``. The whole replay was not run again, because that run's log is byte
  for byte the log that it matched before, and the other replayed runs end
  before a slave's W2. The unit without those rules left the slave of
  ``replay_corner_agc_clip`` at clock 18,894 (``loop_freq`` 31 against 6),
  where the anchor of pair A acts before its first start. Some wording is
  read one way where *Timing recovery* leaves a choice, and no log has
  decided it yet. The start flag that ends the anchor's rest after a core
  reset is taken as registered, so the detector of the clock of the first
  ``pair_start`` has no anchor. The decisions that count as zero for the
  anchor drop are those that the detector counts as zero (-4, -3 and +3
  included). No 100BASE-TX log has been replayed, so the hold-off and the
  loop clear of the receive pair in that mode are not compared with the
  design.
* *Startup sequencer* still says that alp_timing takes the anchor reference
  in the clock of ``tim_pair_start``, which holds now only for a pair with no
  offset loop.
* A bank clear of the quiet state runs to its report when CTRL.LINK_EN is
  cleared during it, and the sequencer enters idle only after that
  (*Startup sequencer*, Coefficient clearing). The 47 and 48 reports of
  clears shorter than four clocks, in a preloaded retrain on ``short_5m`` at
  0 ppm and in ``top_robust_retrain_preloaded_p200``, came from that order,
  and the latter now passes (``seq_link_off_in_clear`` covers the order in
  ``make test``).
* A write that clears CTRL.ROLE_MASTER while a master is in its W2 makes the
  window state machine and the window outputs treat W2 as the slave's from
  the clock that holds the new value, because they follow the role in every
  clock, unlike the acquisition. The master
  then transmits training: for one clock when LINK_EN falls with it (CTRL = 0
  or an APB reset), for up to four when that clock falls in the first three
  of an acquisition clear, and for the rest of W2 when LINK_EN stays set. In
  the sequencer testbench a CTRL = 0 write in the master's W2 made the slave
  see the master's signal while its ``rx_far_silent`` was high, so the unit
  tests of the acquisition change no master's role. A 100BASE-TX master whose
  LINK_EN falls in the first three clocks of its receive pair's clear sends
  PCS data until the clear's fourth clock and then goes idle.
* The sequencer keeps a young acquisition clear running after a new
  CTRL.ROLE_MASTER or CTRL.MODE_100TX with LINK_EN set only while the window
  state machine stays in its window and step. If the state machine, following
  the new role, leaves the window in those three clocks on its timer, the
  clear is cut and the bank keeps its valid bit. This was found by reasoning,
  and no test covers it.
* ``.ci/run`` takes longer than its half-hour aim. On a clean clone of this
  revision before its last change, with nothing else running, it took
  3,204 s, and ``formal_seq_progress`` failed at its former limit of 1,200 s
  (it took 685 s on the revision before). Its proof now has 2,400 s and the
  runner 2,700 s, because its engines race and their run time varies that
  much on one machine. The rerun of that test alone on the same clone is
  given in the README. On the revision before, the whole run took 2,112 s,
  with 13,853 s of processor time
  (11,175 s on the revision before the fixed-point sweep floor and the
  quiet-state clear mend, whose sequencer proof now takes 685 s). The
  longest chain of ``make test`` is the probe build of build G followed by
  ``replay_b2b_long_100m``, and most of the build is Verilator in one thread:
  552 s of CPU time to verilate the probe testbench, of which the RTL alone
  takes 20 s. The rest goes to Verilator's gate and delayed stages on the
  test sequence, into which every test task is inlined. At a load average of
  20 to 40 on the eight cores, verilation alone took 17 minutes and the whole
  build 27 minutes. Keeping the register and wait tasks out of line was tried
  on a copy and Verilator refuses it, because the tasks reach into the
  module's variables. The replay of ``replay_b2b_long_100m`` now follows the
  simulation's log, so the chain is the build, the simulation and the last
  clocks of the replay, and the processor time of all jobs (12,594 s in the
  clean-clone run before, 11,345 s in the present one) is the tighter
  bound. The probe build itself was not changed.
* The replay of ``replay_b2b_long_100m`` runs ten processes beside its
  simulation, which together held up to 11.5 GB (1.46 GB in the largest).
  On a machine that cannot spare that much, a process can be killed for
  memory, and the test then fails with ``replay cannot run``.
* The slicer SNR that ``top_100tx_b2b`` prints (20.4 dB at the master and
  19.7 dB at the slave) is taken over the whole run from link enable, with the
  quiet, listening and acquisition clocks in it, because the test clears the
  probe statistics only at its start and not before the compare as
  ``top_100tx_p100`` does. It is therefore no figure of the link, and no test
  gives the SNR of two build T ends in 100BASE-TX mode. The test passes on its
  symbol compare, which found no error.
* A build T slave that acquires on the baseline-wander stress pattern
  (``top_100tx_blw``) decides it without error but at a slicer SNR of
  20.1 dB, against 35.6 dB when the same pattern follows a link on random
  frames (``top_100tx_blw_link``). A likely cause, not confirmed, is that an
  FFE trained on long runs of one level sees little but their DC, which
  leaves its taps around the cursor poorly set.
* In 100BASE-TX mode the peak measurement of the AGC sees on random frames
  a smaller peak than a later frame with long runs of one level reaches. With
  the default AGC.TARGET, random frames on ``tx100_100m`` set PGA code 24,
  and the stress pattern that follows in ``top_100tx_blw_link`` then peaks at
  469 LSB, 0.75 dB below the ADC's full scale. A stronger channel or a
  measurement that catches a lower peak would clip such frames. A lower
  AGC.TARGET in 100BASE-TX mode gives more headroom and was not tried.
* The replay's timing unit does not follow the 100BASE-TX rules that this
  revision adds to *Timing recovery* (the anchor reference that follows the
  tilt while the receive pair's cursor is held) and to *Startup sequencer*
  (the zero band without a lower bound in 100BASE-TX mode), and
  ``replay_100tx_m100`` was not rerun on this revision.
* The shaping FIR keeps its taps in 100BASE-TX mode, so a build T whose
  TX_SHAPE is left at the reset value, instead of the value that the interface
  page recommends for this mode, sends MLT-3 at about half the standard's
  amplitude with a post-cursor of one third, and a build T slave facing it
  does not acquire on ``tx100_100m``.
* In a held 100BASE-TX attempt the acquisition can issue canceller clears to
  banks whose clocks are gated, because it clears a pair's canceller banks
  with the pair in every held attempt. Found by reading the sequencer, not
  tested.
* A change of CTRL.ROLE_MASTER, CTRL.MODE_100TX or CTRL.RX_PAIR while an
  attempt runs ends the held state but not the attempt. An attempt that began
  held goes on with its held banks and codes under the new values until it
  restarts or links, and the link that it reaches sets the held state again
  in every case but the one that *Startup sequencer*, Retrain and held state,
  names. The interface asks for these changes only while CTRL.LINK_EN is
  clear. Found by reading the sequencer, not tested.
* A forced link (FORCE.WINDOW 5) sets the held state as a trained link does,
  although no window trained the banks before it, so a later attempt with
  CTRL.RETRAIN_HELD set is held on whatever the forced link left. Found by
  reading the sequencer, not tested.
* A preload whose setup phase is at quiet entry + 9, the bound that
  *Interface and registers*, Preload gives, was accepted even on the
  revision that reached idle one clock later, so the coefficient control
  reads the sequencer's idle a clock later than that bound suggests. Seen in
  ``tb_seq_link_off_in_clear`` runs, not traced.
* The leak of slave pair A's reference ends at the pair's pass, and after
  it the reference holds. A trained FFE that later leaves that tilt at every
  code, for example after a change of the cable in link, would again drive
  code A. Found by reasoning, not tested. On ``rc_frac_delay`` slave pair A
  reads only 23 to 26 dB in link, against 35 to 42 dB on the other pairs,
  with and without the leak. Not traced.
* A reset of both domains sets the phase codes to 0 at once, so in slave role
  it can change one clock by up to a quarter period. The interface therefore
  asks for at least three clocks of such a reset, so that the changed clock
  ends inside it, but nothing in the design or the testbench checks that
  length. The replay takes every reset after the first as a core reset alone,
  because the probe log does not record ``apb_rst_n``, so a run with a later
  reset of both domains would show a phase code mismatch there.
* The clip count of an MSE window that begins in training and ends in link
  holds the clips of training as well, so a link can be lost with reason 13
  (ADC clipping in link) although no sample clips in link. In a run of
  ``top_seq_held_after_100tx`` without the fixed slave phase (seed 104), the
  master's pairs A, C and D clipped 66 times at PGA code 31 in W2 of a full
  gigabit attempt, before its PGA setting, and the first window end after
  the link entry, about 1,500 clocks later, took the master out of the link
  with reason 13. No master ADC sample in the link came above a magnitude of
  392. Found by a run, not tested further.
* Without the fixed slave phase, so with the slave loop-timed, the full
  gigabit attempt of ``top_seq_held_after_100tx`` with ``+retrain=cleared``
  (seed 104) links in its first attempt on ``rc_gigabit``, but the master
  receives 62 symbol errors in 95,992 symbols in the 12,000 clocks after the
  link, with master slicer SNR of 19.6 to 20.5 dB against 30.7 to 32.4 dB at
  the fixed best phase. Not traced.
* The W1 sweeps of the model (``model_acquire_sweep_*``) run the loop gains
  of the model's ``Acquisition`` class (ka 8, ki 6, 4, 5 and 7, ko 6, 6, 8
  and 10), which the model guide proposes as register reset values, and not
  the present reset values (ACQ_CTRL.KA 6, GEARn KI 1, 2, 3 and 5, GEAR_KO 6,
  7, 8 and 9). With the reset values the fixed-point +200 ppm sweep passes 25
  of 32 runs with the leak of slave pair A's reference and 26 of 32 without
  it, so the sweep's figure is not the RTL's at its reset values.
* One fixed-point W1 sweep separates two rules only by two or more runs. With
  noise seed 2 instead of 1 the +200 ppm sweep passes 27 of 32 with the leak
  and 30 of 32 without it (26 and 29 with seed 1), and one clock more of
  latency in a leak gate moved a rule from 31 to 29 of 32.
* A further clear of the quiet state takes every bank, also in a held
  attempt, so a held attempt whose mode changes or whose valid bit falls
  with CTRL.LINK_EN set loses its valid banks too and trains them from zero
  under its held codes. Found by reading the sequencer, not tested.
