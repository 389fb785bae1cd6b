Startup sequencer
=================

alp_seq brings a link up between two Alphard-PHY ends, one master and one
slave (``cfg_role_master``). Each end trains its FFE and DFE while it is silent
and the far end transmits, then trains its echo and NEXT cancellers while the
far end is silent, against the echo as its trained FFE shapes it. In the last
window both ends transmit and every filter adapts on the slicer error while the
gears step down to tracking. The two ends then meet in a ready handshake that
ends with an end-of-training frame, and switch to PCS data. The ends coordinate
through the line only. A transmitter is either on or silent, and each receiver
sees the far end through its energy detect and through the flags of the
training frames. Every wait has a timer, and a timer that runs out restarts
training with a reason.

The sequencer also selects the step-size gears, clears coefficient banks before
they are used, holds the DC estimate and the gain where the cancellers need it,
watches the link and retrains, and runs the cable diagnostic.

alp_seq is a wrapper around five parts: the window state machine
(``alp_seq_fsm``), the timers and gears (``alp_seq_timer``), the flag handshake
and link monitor (``alp_seq_link``), the window outputs (``alp_seq_out``) and the
equalizer acquisition and check (``alp_seq_acq``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Ports
     - Direction
     - Meaning
   * - ``cfg_*``
     - in
     - registers, described where they are used below
   * - ``apb_rst_n``
     - in
     - the register file's reset, which ends the held state and the cable
       diagnostic
   * - ``energy_det``, ``mse``, ``mse_valid``, ``clip_over``
     - in
     - energy detect, MSE windows and the clip-count overflow from alp_diag
   * - ``agc_settled``
     - in
     - per pair, the AGC has settled, from alp_afe_ctl
   * - ``tim_code_walking``
     - in
     - per pair, a retry walk of the pair's phase code is in progress, from
       alp_timing
   * - ``level_far``
     - in
     - per pair, the level rule of the cursor preset, from alp_afe_ctl
   * - ``dsk_done``, ``dsk_fail_skew``, ``dsk_fail_timeout``, ``marker_seen``,
       ``far_flags_valid``, ``far_ready``, ``far_short``, ``far_eot``
     - in
     - deskew results and the far end's frames and flags from alp_deskew
   * - ``bank_valid``, ``diag_done``
     - in
     - coefficient bank state and diagnostic completion from alp_coef_ctl
   * - ``dec_sym``, ``eq_err``
     - in
     - decisions and three-level slicer errors of every pair, read by the
       acquisition check
   * - ``tx_mode``, ``tx_ready_flag``, ``tx_short_flag``, ``tx_eot_flag``,
       ``tx_silence``
     - out
     - transmitter mode and frame flags to alp_tx
   * - ``ec_adapt``, ``next_adapt``, ``ffe_adapt``, ``dfe_adapt``, ``canc_off``
     - out
     - adaptation enables per pair
   * - ``rx_far_silent``
     - out
     - per pair, the far end is known to be silent, to alp_dfe (decisions
       forced to zero, DFE feedback off)
   * - ``dc_hold``, ``gain_hold``
     - out
     - hold the DC estimate, and freeze the PGA code and fine gain, in
       alp_afe_ctl
   * - ``coef_clear``, ``bank_cleared``
     - out
     - bank clears and their completion, one bit per bank
   * - ``ec_mu`` to ``tim_ki``, ``tim_ko``, ``err_shift``
     - out
     - step exponents, timing loop shifts and canceller error shift of the
       gear in use
   * - ``agc_clear``, ``agc_meas_echo``, ``agc_meas_far``, ``agc_set``,
       ``blw_run``, ``held_load``
     - out
     - AGC and baseline-wander commands and the held-state load
   * - ``tim_loop_run``, ``tim_loop_hold``, ``tim_loop_clear``
     - out
     - run, hold or clear the common timing loop
   * - ``tim_common_mask``, ``tim_offset_run``, ``tim_pair_start``,
       ``tim_pair_retry``
     - out
     - per pair, the pair may join the common loop's sum, its offset loop
       runs, its start (one clock) and its retry walk (one clock), to
       alp_timing
   * - ``ffe_hold``
     - out
     - per pair, hold the FFE cursor tap (alp_ffe)
   * - ``preset_load``, ``preset_far``
     - out
     - per pair, an acquisition clear of the FFE, and the base preset bit
       (Equalizer acquisition)
   * - ``acq_status``
     - out
     - acquisition status to alp_regs (ACQ_STATUS)
   * - ``dsk_start``, ``rx_enable``
     - out
     - deskew start and PCS receive enable
   * - ``diag_snap_req``, ``diag_busy``, ``diag_ext``, ``diag_result``,
       ``seq_idle``
     - out
     - diagnostic snapshot request, status, second pass and completion, idle
       for preload
   * - ``pga_manual_en``, ``pga_manual``, ``tx_ext_en``, ``tx_ext_pair``
     - out
     - PGA override and diagnostic extension of alp_afe_ctl and alp_tx, see
       Cable diagnostic
   * - ``state``, ``gear``, ``reason``, ``link_up``, ``ev_*``
     - out
     - status and event pulses to alp_regs

Timers
------

Every timer register counts units of 16 clocks (``ALP_TIMER_UNIT_LOG2``). The
units are taken from a free-running prescaler, so a timer of *n* units lasts
between 16(*n* - 1) + 1 and 16 *n* clocks. A timer of 0 expires at once.

.. list-table::
   :header-rows: 1

   * - Register
     - Use
   * - ``cfg_t_quiet``
     - quiet time at every entry to W1
   * - ``cfg_t_w1``
     - W1 length (master), W1 timeout (slave, plus the guard), listening
       timeout (slave), W1 length (100BASE-TX)
   * - ``cfg_t_w2sub``
     - the slave's echo measurement, and the far-end measurement of both ends,
       which runs in four parts of ``cfg_t_w2sub`` / 4
   * - ``cfg_t_w2``
     - slave W2 training after the gap and the sub-window, and the master W2
       timeout together with ``cfg_t_w2sub`` and three guards
   * - ``cfg_t_w3``
     - W3 length (master), W3 length without the guard (slave), cable
       diagnostic training
   * - ``cfg_t_w4``
     - W4 length
   * - ``cfg_t_ready``
     - ready handshake timeout, training-frame stop timeout in link, diagnostic
       snapshot timeout
   * - ``cfg_gear_timer``
     - lengths of gears 0, 1 and 2 (timer *g* in bits 16 *g* + 15 : 16 *g*)
   * - ``cfg_t_acq``
     - the slave's W1 acquisition budget from its W1 entry
   * - ``cfg_t_w2wait``
     - the master's wait at the start of W2 for the slave's transmission

The slave also restarts when no far energy has appeared two guards after its
W3 entry (see Restarts).

The guard is a fixed 64 units (1024 clocks). It covers the latency of the far
end's energy detect, which is at most two energy windows of alp_diag (512 clocks)
plus the receive pipeline to the slicer and three clocks.

The timer values must be the same at both ends. ``cfg_t_quiet`` must be at least
64 units, so that a far end in link has declared the link lost before the quiet
time ends.

Window sequence
---------------

An entry to W1 always passes through the quiet state first. This holds after
either reset, after the link is enabled, and after every restart. In the quiet
state the transmitter is silent for ``cfg_t_quiet`` and the coefficient banks
are cleared.

The ends move from window to window in this order. One end ends a window on its
own timer, and the other end follows when it sees the far end's energy appear
or go away. Energy detect reads the slicer input, after the canceller
subtraction (see *Link diagnostics*). Before the link an end watches it only
while it is silent itself, because its own echo shows there until its
cancellers are trained.

.. list-table::
   :header-rows: 1

   * - Window
     - Master
     - Slave
     - Window ends
   * - quiet
     - silent, banks cleared
     - silent, banks cleared
     - ``cfg_t_quiet``, after which the slave listens until every used pair
       detects energy, once it has seen the far end silent since its quiet
       entry
   * - W1
     - transmits training, measures its own echo power
     - silent, measures far-end power and sets a provisional PGA in four
       steps, then acquires pair A on the common timing loop and pairs B to
       D on their offset loops (Equalizer acquisition)
     - master timer ``cfg_t_w1``, and the slave follows when no used pair has energy
   * - W2
     - silent, and once the far energy has gone away and come back on any pair,
       measures far-end power and sets its PGA for the sum in four steps,
       then acquires all four pairs on their offset loops and trains the FFE
       and DFE
     - stays silent for the guard, then transmits with the loop frequency
       held, measures its own echo for ``cfg_t_w2sub`` with every update
       held, sets its PGA for the sum, then trains EC and NEXT with the far end
       silent for ``cfg_t_w2``, FFE and DFE held
     - slave timer, and the master follows when no pair has energy
   * - W3
     - transmits, trains EC and NEXT with the far end silent, FFE and DFE held
     - silent, timing loop, FFE and DFE adapting from gear 2
     - master timer ``cfg_t_w3``, slave timer ``cfg_t_w3`` plus the guard
   * - W4
     - transmits, every filter adapts while the gears step down
     - transmits, the same
     - timer ``cfg_t_w4``
   * - ready
     - as W4 in the tracking gear, deskew, ready flag, end-of-training flag
     - the same
     - ready handshake
   * - link
     - PCS data, every filter in the tracking gear
     - PCS data, every filter in the tracking gear
     - link monitor

The slave's W3 is longer than the master's by the guard, so the slave cannot
start to transmit while the master still trains its cancellers. The silent gap
at the start of the slave's W2 lets the master's energy detect drop after its
own W1 transmission, so the master sees the slave's energy arrive as a new
event.

The PGA is set for the sum of the own echo and the far-end signal before the
first canceller training at each end. The master has measured its echo in W1 and
measures the far end in W2, before it trains its equalizers. The slave sets a
provisional PGA from the far end in W1, with the fine gain started at
``cfg_fine_init`` by ``agc_clear``, and sets the final one in the W2
sub-window. The AGC in alp_afe_ctl scales the fine gain by the step ratio after
the echo measurement, so the slave's equalizers keep their scale across the
move. The master starts at a fine gain of 1.0.

``gain_hold`` is high from the first clock of the first canceller training of an
attempt until the next entry to the quiet state or to idle, so the AGC's own
PGA code and fine gain never move under trained cancellers. A manual PGA code
(AGC.PGA_MANUAL_EN) still applies at the port. ``dc_hold`` is high while the
cancellers acquire (master W3, slave W2 after its PGA setting, and the cable
diagnostic), because the DC loop would otherwise take part of the own echo out
ahead of the subtraction. ``rx_far_silent`` is high on every pair for the whole
of master W3, slave W2 and the cable diagnostic, because the far end is silent
there. The decisions are then zero and the slicer error is the residual at the
subtraction point, which is what the cancellers acquire on.

Two patterns of the same generator would let a canceller learn the far-end
signal as if it were echo. alp_tx therefore uses a different PRBS polynomial for
master and slave, and no local pattern correlates with a far-end pattern.

Outputs per window
------------------

The table gives the outputs that are not zero. "Acquire" means that the class
adapts with the step of the current gear, and "track" means the step of gear 3.

.. list-table::
   :header-rows: 1

   * - State
     - ``tx_mode``
     - EC, NEXT
     - FFE, DFE, AGC, BLW, timing gains
     - Other outputs
   * - idle
     - SILENT
     - off
     - off
     - ``seq_idle``
   * - quiet
     - SILENT
     - off
     - off
     - ``coef_clear`` for 8 clocks, ``agc_clear`` and ``held_load`` pulses,
       ``tim_loop_clear`` in a cleared attempt
   * - master W1
     - TRAIN
     - off
     - off
     - ``agc_meas_echo``
   * - master W2
     - SILENT
     - off
     - acquire after the PGA setting
     - ``agc_meas_far``, four ``agc_set`` pulses, ``dsk_start`` pulse,
       ``blw_run`` after the PGA setting, the acquisition outputs
   * - master W3
     - TRAIN
     - acquire
     - off
     - ``rx_far_silent``, ``dc_hold``, ``gain_hold``, ``tx_short_flag`` when
       acknowledging
   * - master W4
     - TRAIN
     - acquire
     - acquire
     - ``blw_run``, ``gain_hold``
   * - slave W1
     - SILENT
     - off
     - acquire
     - ``agc_meas_far``, four ``agc_set`` pulses, ``tim_loop_run`` from
       pair A's start, ``blw_run``, ``dsk_start`` pulse, the acquisition
       outputs
   * - slave W2
     - TRAIN after the guard
     - acquire after the sub-window
     - off
     - ``rx_far_silent``, ``agc_meas_echo``, ``agc_set``, ``tim_loop_hold``
       (the clock keeps turning at the held frequency), ``dc_hold`` and
       ``gain_hold`` in the training, ``tx_short_flag`` in a held attempt
   * - slave W3
     - SILENT
     - off
     - acquire
     - ``tim_loop_run``, ``blw_run``, ``gain_hold``, ``dsk_start`` pulse
   * - slave W4
     - TRAIN
     - acquire
     - acquire
     - ``tim_loop_run``, ``blw_run``, ``gain_hold``
   * - ready
     - TRAIN
     - track
     - track
     - ``dsk_start`` pulse, ``tx_ready_flag``, ``tx_eot_flag`` in the last
       frame, ``gain_hold``
   * - link
     - DATA
     - track
     - track
     - ``rx_enable``, ``link_up``, ``gain_hold``

The AGC measurement, the PGA setting and the acquisition run in this order in
a window. The far-end power is measured in four parts of ``cfg_t_w2sub`` / 4
timer units (``ALP_SEQ_FAR_STEPS_LOG2``), each followed by a PGA step, so that
a PGA that starts far off or clipping converges. The own echo is measured once
for ``cfg_t_w2sub``. ``agc_set`` is one clock long and follows each measurement.
The sequencer then waits for every used pair's ``agc_settled`` before it goes
on. The adaptive classes of the slave's W1 and of the master's W2 start when
the PGA has settled. During a measurement step ``agc_mu`` is the AGC exponent
of gear 0 (7 by default, a time constant of 128 clocks), so that each quarter
of ``cfg_t_w2sub`` covers four time constants. The master's echo measurement,
which lasts the whole of W1, uses the tracking gear. ``agc_settled`` is a
level, and the sequencer reads it only from the second timer unit after its
command, so a level left over from the previous command is not taken for the
new one.

The gear counter restarts at every window entry and again when the window's
adaptation starts after its AGC steps. It starts at gear 0, except in W4, where
it starts at gear 2 (``ALP_SEQ_W4_GEAR``), and in the slave's W3, where it also
starts at gear 2 (``ALP_SEQ_W3_GEAR``), because the classes that adapt there
have been trained before. It moves to the next gear when the current gear's
timer expires and stays in gear 3. In the master's W1, where no class adapts,
it stays in gear 0. The ready state and the link set it to gear
3. In W4 every class follows the same counter, so the cancellers and the
equalizers step down together. With ``cfg_gear_manual`` set,
the gear is ``cfg_gear_force``. The step outputs are fields of the ``cfg_gear``
word of the gear in use for each class:

.. list-table::
   :header-rows: 1

   * - Bits of each 32-bit gear word
     - Output
   * - 3:0, 7:4
     - ``ec_mu``, ``next_mu``
   * - 11:8, 15:12
     - ``ffe_mu``, ``dfe_mu``
   * - 19:16, 23:20
     - ``agc_mu``, ``blw_mu``
   * - 27:24, 31:28
     - ``tim_kp``, ``tim_ki``

``tim_ko`` is field *g* of ``cfg_gear_ko`` (bits 4 *g* + 3 : 4 *g*), where *g*
is the receiver's gear, so it follows ``tim_kp``.

The cancellers use the current gear while they acquire and gear 3 otherwise. The
FFE, DFE, AGC, baseline-wander and timing steps follow the same rule for the
receiver. Gear word *g* sits in bits 32 *g* + 31 : 32 *g* of ``cfg_gear``.
``err_shift`` is field *g* (bits 4 *g* + 3 : 4 *g*) of ``cfg_err_shift_gear``,
where *g* is the cancellers' gear, so it changes together with ``ec_mu``.

Equalizer acquisition
---------------------

The equalizers of the slave in W1 and of the master in W2 start
decision-directed on the three-level slicer from the FFE cursor preset, and
every pair must pass an acquisition check before the window may end.
``alp_seq_acq`` runs the pairs in the window's run step, after the PGA
setting, in every attempt. The window state machine reads its ``done`` and
``failed`` levels.

The acquisition takes ``cfg_role_master``, ``cfg_mode_100tx`` and
``cfg_rx_pair`` in the first clock of the run step and keeps them until the
sequencer leaves the step, so the lead pair, the pairs in use and the order of
the start stay as they began (*Interface*, CTRL). A new role or mode that
moves the step to another window ends it. Every pair control (clears,
adaptation, ``ffe_hold``, starts, retries, offset loops, the common mask and
``passed``) is low from the first clock without the run step, apart from the
end of a young clear (Coefficient clearing).

Each pair goes through the states below. A pair changes state only at the end
of a check window of 2^(``cfg_acq_log2``) clocks (4 to 15, smaller values act
as 4), counted on a free-running counter shared by the pairs.

.. list-table::
   :header-rows: 1

   * - Pair state
     - Controls of the pair
     - Leaves at a window end
   * - idle
     - no adaptation
     - on a start, to clear, or to training for a pair that keeps its held
       state
   * - clear
     - FFE and DFE banks cleared (the FFE loads its cursor preset), and in a
       held attempt the pair's echo and NEXT banks too, cursor held
     - to training once ``tim_code_walking`` of the pair is low
   * - training
     - FFE and DFE adapt on the slicer error with the cursor held, the
       pair's offset loop runs if it has one and started cleared
     - after ``cfg_acq_dd_windows`` windows (0 acts as 1), passes or fails on
       the last window
   * - passed
     - FFE and DFE adapt, cursor free, offset loop held
     - stays until the acquisition ends

Each pair keeps a base bit, which ``preset_far`` outputs and ACQ_STATUS.PRESET
shows. When a pair starts in an attempt, cleared or held, the bit takes
``level_far`` of the pair's converter control in that clock. Every retry of
the pair inverts it, and a retry of the lead pair that stops the others leaves
their bits, which their next start sets again from ``level_far``. The bit
keeps its value outside the acquisition and resets to 0. ``preset_load`` is
the FFE part of the acquisition's clears, low in 100BASE-TX mode, and tells the
pair slice to load the preset that the bit selects (*Interface*, Cursor
preset).

``tim_pair_start`` pulses for one clock in the first clock of training. The
FFE then still holds its preset (or its held coefficients). alp_timing takes
the pair's start code in that clock and loads its anchor reference from the
FFE tilt of that clock. A pair whose offset loop runs goes on taking the tilt
into its reference over the anchor hold-off, so its reference is the tilt of
the hold-off's last clock (see *Timing recovery*, Detector). ``ffe_hold`` is
high on a pair in the clear and training states, so the cursor stays at its
preset until the pair passes. alp_timing takes ``ffe_hold`` as its
``cursor_hold``, and in 100BASE-TX mode the receive pair's reference follows
the tilt until the pair passes.

The check of a window passes when the error power is below
``cfg_acq_check`` and the number of zero decisions *Z* over the window's
*N* = 2^(``cfg_acq_log2`` + 1) symbols lies within *N*/2 plus or minus
*N* / 2^(``cfg_acq_zero_band``). The training pattern sends zero half the time, so a
pair that collapsed to zero output fails the zero band even though its error
is small. The error power sums one symbol per clock, even and odd in turn,
of the three-level slicer error: the magnitude in 1/16 slicer units (a one's
complement magnitude of ``eq_err`` shifted right by 3), clamped at 31 and
squared, compared with the threshold times the window length.

In 100BASE-TX mode of build T (``zero_upper`` of alp_seq_acq, which alp_seq
drives from ``cfg_mode_100tx``) the band has no lower bound, and *Z* passes
when it is at most *N*/2 + *N* / 2^(``cfg_acq_zero_band``). Scrambled idle and
random frames send zero half the time, but a frame can hold one MLT-3 level
for long runs, and the baseline-wander stress pattern of ``top_100tx_blw``
sends only 17 percent zeros. A pair that decides such frames correctly must
pass, and a pair that collapsed to zero output still fails.

The slave starts pair A alone (the receive pair in 100BASE-TX mode), and the
common timing loop runs on its detector alone from the clock after its
``tim_pair_start``: ``tim_loop_run`` rises and ``tim_common_mask`` holds pair
A from that clock on. The detector of the start clock was formed before
alp_timing took the anchor reference, so the loop does not take it. Before
pair A's start, and while pair A is cleared and its code walks after a failed
check, ``tim_loop_run`` is low and the mask is empty, so the loop neither
adapts nor turns the phase, and code A stands still. A failed attempt can
leave the loop's frequency far off and the anchor reference stale, and a loop
run on them before the start would move the clock under the cleared
equalizer. Once pair A has passed, pairs B to D start
together at their present codes, each with its offset loop
(``tim_offset_run``). A pair joins ``tim_common_mask`` when it passes, and its
offset loop is then held. The master starts every pair at once, each with its
offset loop and no common loop, and holds each code once its pair passes.

A pair that fails its check is cleared, ``tim_pair_retry`` pulses for it, and
alp_timing walks its code to 32 codes (a quarter symbol) beyond its last
start. The pair starts again once the walk has ended. A failure of the slave's
pair A stops every pair, walks code A and starts pair A again, because the
common loop moves the clock under the others. Every failure at one window end
counts as one retry. A failure after ``cfg_acq_retries`` retries stops every
pair and raises ``failed``.

In a held attempt every pair keeps its code and its banks, goes straight
into training with no offset loop, and only the check runs. A held pair that
fails is retried as a cleared start. Its FFE, DFE, echo and NEXT banks are
cleared, because they were trained at the code that the walk leaves, and its
offset loop runs. A failure of the slave's pair A makes every pair a cleared
start.

The slave restarts with ``ALP_RSN_ACQ`` when ``failed`` rises, or when its
window count reaches ``cfg_t_acq`` before every pair has passed. At that count
the acquisition freezes: the FFE and DFE stop adapting and the offset loops
hold until W1 ends, and the common loop goes on in its current gear. The
slave leaves W1 when the master goes silent, and only with every pair passed
and a valid frame seen, so it never leaves W1 on the other pairs' frames
alone. In the acquisition steps the gear counter stays in gear 0 until every
pair has passed, and then steps on its timers as in any other run step, so the
common loop reaches its narrow gear after the acquisition.

A master whose acquisition fails, or whose far end goes silent before every
pair has passed, stays silent in W2 until the slave's W2 transmission ends
(no used pair has energy) and then restarts with ``ALP_RSN_ACQ``. If its W2
timer runs out first, it restarts at the timer with ``ALP_RSN_ACQ`` as well,
so that STATUS.REASON names the failed start. This happens when a failed
pair's slicer input keeps its energy detect up after the far end has gone
silent. Its W3 never
starts, so the slave, which hears no master two guards after its W3 entry,
restarts with ``ALP_RSN_ENERGY`` and listens after its quiet time.

The timers of both ends are set together. The slave's W1 starts the far end's
energy-detect latency (at most the guard) after the master's, so
``cfg_t_acq`` plus the guard must be below ``cfg_t_w1`` by the margin that the
loop needs to settle. A slave that fails is silent through its quiet time and
then listens for the master's next W1, not for the rest of the W1 that may
still be on the line. In gigabit mode it leaves the listening state only once
it has seen no energy on any used pair since its quiet entry, and then energy
on every used pair. A 100BASE-TX partner is never silent, so this rule is off
in 100BASE-TX mode. The master waits ``cfg_t_w2wait`` at the start of W2 for
the far energy to go away and come back on any used pair, and then restarts
with ``ALP_RSN_W2_TIMEOUT``, so after a failed slave both ends enter their next
W1 within the energy-detect latency of each other. ``cfg_t_w2wait`` must
exceed two guards plus the difference of the ends' W1 exits, because the slave
is silent for a guard at the start of its W2. The slave listens for
``cfg_t_w1`` after its quiet time, which covers the master's next W1 when the
slave fails at least ``cfg_t_w2wait`` plus the guard after its W1 entry. The
AGC steps and the first check take longer than that with the default timers.
A master pair that hears no energy while the others do fails its check, and
the master then waits for the end of the slave's W2 as after any failed
start. After a failed master start the master is
quiet from the end of the slave's W2 plus its energy-detect latency, and the
slave from two guards after that end, so the slave listens at most two guards
after the master's next W1 has begun, and ``cfg_t_acq`` must leave room for
that delay too.

``tim_common_mask`` is the acquisition's mask in the acquisition steps and
every used pair elsewhere. ``tim_offset_run`` is low outside the acquisition
steps.

Coefficient clearing
--------------------

The quiet state holds ``coef_clear`` for 8 clocks on every bank that must be
cleared and then pulses ``bank_cleared`` for one clock on the same banks. The
sequencer fixes the banks of a clear in its first clock. A clear that has
begun always runs on those banks to its ``bank_cleared`` pulse, whatever
``cfg_mode_100tx``, ``bank_valid`` or the other inputs do meanwhile, and no
bank is reported cleared after fewer than 8 clocks of ``coef_clear``. If
``cfg_link_en`` is cleared during a clear, the sequencer stays in the quiet
state, silent, until the pulse and enters idle in the clock after it, at most
9 clocks after the clear began. A cut clear would leave a bank partly cleared
with its valid bit still set, and ``seq_idle`` would let a preload start
beside it.

In a full training every bank that the mode uses is cleared. That is every
bank in gigabit mode, and the eight equalizer banks in 100BASE-TX mode, where
the canceller clocks are gated. In a held attempt only those of them whose
``bank_valid`` bit is low are cleared, so a bank that was never written or
that an aborted preload left behind is never used. The clears of the cable
diagnostic take every bank whatever the mode. In 100BASE-TX mode ``canc_off``
is low in the first clock of every clear of the quiet state or the diagnostic
and in the later clocks of such a clear that takes a canceller bank, so the
clear writes every bank that it reports. ``canc_off`` comes from a register
because it reaches every canceller lane, and since the banks of a clear are
fixed only in its first clock, that clock is always open. The top ties
``canc_off`` low in build G.

The quiet state ends only once its clears have taken every bank that the
attempt needs in that clock. If a new ``cfg_mode_100tx`` or a valid bit that
falls asks for a bank that they left out while ``cfg_link_en`` is set, the
sequencer starts a further clear in the clock after the report, or after the
change when the report has passed. A further clear takes every bank, the
canceller banks also in 100BASE-TX mode, and the attempt leaves the quiet
state only after its report. A quiet state therefore has at most one further
clear, and it lasts at most 9 clocks longer than its quiet time or its first
clear, whichever ends later.

A restart in the quiet state follows the same rules. When the attempt that
restarts is not held and its clear has not reached the clock of its
``bank_cleared`` pulse, the clear runs on with the banks it began with and
reports at its usual time, also when the next attempt is held. Every other
restart in the quiet state, and a link enable during a clear of the
diagnostic, starts a new clear, which also takes the banks of a clear that
had not reached its pulse. Such a bank is cleared without a gap for more than
8 clocks before its pulse.

An acquisition clear lasts at least one check window, and its first four
clocks write every group of the pair's banks once. If ``cfg_link_en`` is
cleared in its first three clocks, the sequencer keeps the run step and the
clear until the fourth clock and enters idle in the clock after it. A new
``cfg_role_master`` or ``cfg_mode_100tx`` that moves the run step to another
window in those clocks also leaves the clear running to its fourth clock, as
long as the window and step stay. A restart in those clocks enters the quiet
state at once, and the quiet state clears the banks of that clear as well,
also in a held attempt, so the clear goes on without a gap and ends with its
``bank_cleared`` pulse. ``alp_seq_acq`` shows such clears on ``clear_fresh``.

Ready handshake
---------------

An end enters the ready state when W4 ends. It pulses ``dsk_start`` and raises its
own ready flag (``tx_ready_flag``) once its receiver is converged and deskewed,
which means that ``dsk_done`` has been seen and the last MSE window of every
used pair was at or below ``cfg_mse_thresh``. Until the first MSE window after a
core reset has ended, the MSE condition is not met.

The far end's ready flag counts as seen after ``cfg_flag_filter`` consecutive
valid frames (``far_flags_valid``) with ``far_ready`` set. A valid frame without
the flag starts the count again. A filter of 0 acts as 1.

The sequencer follows its own frames as alp_tx counts them: a frame starts in
the first clock of a training burst and every 128 clocks after it. When the own
flag is up and the far flag has been seen, the end counts ``cfg_ready_k`` + 1
frame ends. The next frame is the end-of-training frame. ``tx_eot_flag`` is high
for all of it, and the end switches to PCS data in the clock after it ends, so
the frame is always sent whole. At least ``cfg_ready_k`` + 1 complete frames
with the ready flag leave the end after it has seen the far flag, the last of
them with the end-of-training flag. ``cfg_ready_k`` must be larger than
``cfg_flag_filter``.

This rule holds whichever end converges last. The end that converges first
keeps its flag on the line until it has seen the other's flag and then for
``cfg_ready_k`` + 1 more frames. The end that converges last has seen the other's
flag long before, so it switches first, and it still receives the other end's
last training frames in link. Neither end can switch before the other has seen
its flag.

``cfg_t_ready`` bounds the whole ready state. A deskew skew failure restarts with
``ALP_RSN_SKEW`` and a deskew marker timeout with ``ALP_RSN_MARKER``. A loss of
energy on any used pair restarts with ``ALP_RSN_ENERGY``, as in the link. Both
ends transmit in the ready state, so the far end is silent there only because it
has restarted, and an end that waited for ``cfg_t_ready`` instead would start
its next W1 up to ``cfg_t_ready`` after the far end's.

Link monitor
------------

An end counts as in link from the clock after ``far_eot``, which alp_deskew
pulses for the far end's end-of-training frame. A ``far_eot`` that arrives while
the end is still in the ready state is kept for the link. Until then the end
ignores training frames and MSE windows, so the end that switches first does not
take the other's last training frames for a restart. In link, the
training-frame check arms after ``cfg_marker_quiet`` whole frame periods of the
free-running 128-clock grid (0 acts as 1) without ``marker_seen``. This covers
the last frames of the other pairs, which alp_deskew reports up to the skew
after ``far_eot``. If the check has not armed within ``cfg_t_ready`` of the
link entry, the end restarts with ``ALP_RSN_MARKER_STUCK``.

The link is lost when any of these happens:

* any used pair loses energy, from the link entry on, reason ``ALP_RSN_ENERGY``,
* the MSE of any used pair is above ``cfg_mse_thresh`` in ``cfg_mse_windows``
  consecutive windows in link (0 acts as 1), reason ``ALP_RSN_MSE``,
* ``clip_over`` pulses in link, reason ``ALP_RSN_CLIP``,
* a valid training frame arrives (``marker_seen``) once the check is armed,
  reason ``ALP_RSN_LINK_MARKER``.

A lost link pulses ``ev_link_down`` and ``ev_restart`` and goes through the quiet
state, which makes the far end lose the link too. In 100BASE-TX mode the end is
in link from the link entry and the training-frame check is off.

Because energy detect reads the slicer input after the subtraction, an end in
link sees a far end that goes silent. A far end that restarts, is reset or is
disabled is silent for at least ``cfg_t_quiet``, and the end loses its energy
within two energy windows and restarts with ``ALP_RSN_ENERGY`` before that
quiet time ends.

Restarts
--------

A restart records its reason in ``reason``, pulses ``ev_restart`` and enters the
quiet state. ``reason`` keeps its value until the next restart and reads
``ALP_RSN_NONE`` after reset.

.. list-table::
   :header-rows: 1

   * - Reason
     - Cause
   * - ``ALP_RSN_ENERGY``
     - the slave finds no far-end W1 (silence, then energy on every used
       pair) within ``cfg_t_w1`` after the quiet time, the
       far energy in slave W3 goes away after it appeared or has not appeared
       two guards after the W3 entry, or energy is lost in the ready state or
       in link
   * - ``ALP_RSN_CLIP``
     - ``clip_over`` in link
   * - ``ALP_RSN_W1_TIMEOUT``
     - in slave W1, the far end is still on after ``cfg_t_w1`` plus the guard, or it
       went silent before the PGA was set, every pair had passed and a valid
       frame was seen
   * - ``ALP_RSN_W2_TIMEOUT``
     - the master W2 is not finished (far energy, PGA, far end silent again
       after a passed acquisition) within ``cfg_t_w2sub`` + ``cfg_t_w2`` plus
       three guards,
       or the far energy has not gone away and come back within
       ``cfg_t_w2wait``, or the slave's PGA has not settled by the end of its
       W2
   * - ``ALP_RSN_READY_TIMEOUT``
     - the ready state ran for ``cfg_t_ready``
   * - ``ALP_RSN_SKEW``, ``ALP_RSN_MARKER``
     - deskew failure in the ready state
   * - ``ALP_RSN_MSE``, ``ALP_RSN_LINK_MARKER``, ``ALP_RSN_CLIP``
     - link lost by the monitor
   * - ``ALP_RSN_MARKER_STUCK``
     - no end-of-training frame, or training frames that did not stop, within
       ``cfg_t_ready`` of the link entry
   * - ``ALP_RSN_SOFTWARE``
     - a rising edge of ``cfg_restart``, or a change of ``cfg_force_en``
   * - ``ALP_RSN_ACQ``
     - the acquisition check failed after its retries, the slave's budget
       ``cfg_t_acq`` ran out, or, at the master, the slave's W2 transmission
       or the master's W2 timer ended before every pair passed (Equalizer
       acquisition)

The codes ``ALP_RSN_W3_TIMEOUT`` and ``ALP_RSN_W4_TIMEOUT`` are not used, because
W3 and W4 have no wait of their own.

Clearing ``cfg_link_en`` returns the sequencer to idle from any state, silent and
without a reason. A link that was up pulses ``ev_link_down``. The delays are a
bank clear of the quiet state and the first four clocks of an acquisition
clear, which end first (Coefficient clearing).

Retrain and held state
----------------------

Held state is the trained coefficients together with the PGA codes, phase codes,
fine gains and loop frequency that they were trained under. It is valid for a
held retrain from the link entry until a core reset, an APB reset, a cable
diagnostic, the quiet entry of an attempt that is not held, or a change of
``cfg_role_master``, ``cfg_mode_100tx`` or ``cfg_rx_pair``. Each of the first
four clears the banks in use or their valid bits. A change leaves the banks
valid but alters what they and the codes stand for. In slave role code A
steers the clock, while in master role every code is an offset. A 100BASE-TX
link trains only the equalizers of its receive pair, so the other pairs'
equalizers and the canceller banks hold what an older training left. A held
attempt therefore runs only on state that a link in its own role, mode and
receive pair left.

A change counts in any clock, also while the link is enabled. An attempt that
is under way stays held or full as it began, and the link that it reaches sets
the held state again. The exception is a 100BASE-TX link whose acquisition
began with other values than those of its link entry, which leaves the held
state ended. You should make these changes only while ``cfg_link_en`` is low
(*Interface and registers*, Control and transmit).

Software can supply held state instead. With ``cfg_use_loaded`` and
``cfg_held_valid`` set, the quiet state pulses ``held_load``, which loads the
held PGA codes, fine gains, phase codes and loop frequency from the registers
into alp_afe_ctl and alp_timing, and the coefficients come from preloaded
banks. No change of role, mode or receive pair ends loaded state, because the
sequencer cannot know where software took it from. You must load state that a
link in the role, mode and receive pair of the attempt left.

An attempt is held when it starts from loaded state, or when
``cfg_retrain_held`` is set and the held state is valid. A held attempt clears
only invalid banks, keeps the PGA and phase codes, skips the AGC
measurements and the PGA setting, and runs only the acquisition check. The
windows keep their lengths, so the two ends stay in step.

``tim_loop_clear`` is high in every clock of the quiet state of an attempt that
is not held, and low everywhere else. It sets the integral term of the common
timing loop to zero, so every cleared attempt starts pair A from zero frequency,
as a retry of pair A does within an attempt. A held attempt keeps the loop
frequency, either the one it left the link with or the one that ``held_load``
loads.

A held or loaded attempt that restarts before it reaches the link invalidates
all held state. The next attempt clears every bank and runs the full gain
setting, acquisition and timers, so stale state is never tried twice. Loaded
state is used again only after ``cfg_held_valid`` has been cleared and set by
software.

A held end keeps its equalizers, so the master can read the slave's frames in
W2. The short-retrain exchange uses this:

1. The slave in a held attempt sets ``tx_short_flag`` in W2. W1 and W2 keep their
   full length because the ends cannot agree on anything shorter before then.
2. A master in a held attempt that sees the slave's short flag (filtered like the
   ready flag) in W2 acknowledges it with its own short flag throughout W3.
3. From the acknowledgement on, both ends shift ``cfg_t_w3``, ``cfg_t_w4`` and
   the gear timers right by ``cfg_short_shift``. The master shortens from its
   W3 entry. The slave shortens once it has seen the acknowledgement, measured
   from its own W3 entry, and keeps the guard.

Both ends measure W3 from their own W3 entry, which the energy detect aligns to
within the guard, so the shortened windows still meet. The shortened W3 must be
longer than ``cfg_flag_filter`` + 2 frame periods plus the guard, so that the
slave sees the acknowledgement in time.

100BASE-TX mode
---------------

With ``cfg_mode_100tx`` set (build T), the partner is a standard 100BASE-TX
transmitter, or another build T. The sequencer uses only pair
``cfg_rx_pair``. After the quiet state it listens for energy, then runs the
slave W1 steps without the frame check for ``cfg_t_w1``, and enters the link
with PCS data. ``canc_off`` is high except in the clocks of a bank clear that
Coefficient clearing gives, and the link monitor watches MSE and energy only.

The role applies in this mode too. In slave role (the default, against a
standard transmitter) the receive pair acquires on the common loop, which
steers code A, so the transmitter is loop-timed. In master role, against
another build T in slave role, ``tim_loop_run`` stays low, the clock runs free,
and the receive pair acquires with its offset loop, whose code is then held.
Two loop-timed ends facing each other would have no frequency reference.

A standard transmitter sends idle whenever it is on, so a slave hears it as
soon as it listens. Two build T ends need a rule for who transmits first,
because each one listens before its W1. In this mode ``tx_mode`` is data
(and the PCS is taken) in these states as well as in the link:

* a master sends from the end of its quiet state, through listening and W1,
* a slave sends in W1 from the clock in which its receive pair has passed
  its check (``acq_done``).

The slave therefore acquires on the master's signal, and the master hears a
slave whose clock already follows its own, so the master's offset loop sees a
fixed phase. The master still listens for ``cfg_t_w1``, so the slave must pass
its check within ``cfg_t_w1`` less ``cfg_t_quiet`` and two guards of its W1
entry, or the master restarts with ``ALP_RSN_ENERGY``. The quiet state is
silent in both roles, so a restart at either end still takes the energy away
from the other end.

Force mode
----------

For bring-up and tests, ``cfg_force_en`` holds the sequencer in window
``cfg_force_window`` (1 to 4 for W1 to W4, 5 for the link) with that window's
normal outputs. The sequencer enters the forced window from the quiet state,
skips the energy wait at its start, runs the window's steps and gears, and
neither leaves it nor restarts on a timer or on the link monitor. Other values
of ``cfg_force_window`` hold it in the quiet state after the clear. Setting or
clearing ``cfg_force_en`` while the link is enabled restarts training with
``ALP_RSN_SOFTWARE``, and ``cfg_force_window`` is read when the quiet state
ends.

A master forced into W3 transmits training and trains its cancellers with a far
end that is absent or silent, which is how the echo target is measured.

A forced link pulses no deskew start and waits for no end-of-training frame.
With ``cfg_loopback`` set, alp_deskew lets the receive output through at
offsets of 0 and switches the slicers to five levels from the link entry (see
*Deskew*, Loopback), so a forced link with loopback returns the PCS symbols
without any training.

Cable diagnostic
----------------

A rising edge of ``cfg_diag_start`` while the sequencer is idle starts the
cable diagnostic, which runs two passes on pair ``cfg_diag_pair``. In each pass
the sequencer clears every bank, waits ``ALP_SEQ_DIAG_FILL`` (7) timer units
with the transmitter silent, transmits training on that pair alone and trains
its echo canceller through the gears for ``cfg_t_w3``, with ``rx_far_silent``,
``dc_hold`` and ``gain_hold`` high. It then pulses ``diag_snap_req``, and
alp_coef_ctl snapshots the echo canceller and alp_diag scans it (see *Link
diagnostics*, Fault location). The first ``diag_done`` starts the second pass,
and the second returns the sequencer to idle. A ``diag_done`` that comes
before the first pass's ``scan_done``, because a reset aborted the scan, ends
the diagnostic with that completion. The wait of each pass covers the
24 clocks of the extension and the 56 clocks of the line, so the canceller
trains only on a line that holds the history of its own pass.

In the second pass the echo taps reach past the hybrid echo, so the sequencer
also trains the three NEXT cancellers of pair ``cfg_diag_pair`` (``next_adapt``
of that pair, with the NEXT step of the gear), and ``diag_ext`` makes alp_tx
copy that pair's symbols before the extension onto the other three lines (see
*Transmitter*). Those cancellers then learn the hybrid echo and the first 40
line positions, which keeps them out of the echo canceller's error.

The start of the diagnostic pulses ``agc_clear``, so the fine gain starts at
``cfg_fine_init``. The sequencer then overrides three register settings:

.. list-table::
   :header-rows: 1

   * - Output
     - Diagnostic
     - Otherwise
   * - ``pga_manual_en``, ``pga_manual``
     - high, ``cfg_diag_pga`` as it was at the start, from the start until
       the next entry to the quiet state, except in idle while
       ``cfg_pga_manual_en`` is high
     - ``cfg_pga_manual_en``, ``cfg_pga_manual``
   * - ``tx_ext_en``, ``tx_ext_pair``
     - ``diag_ext``, ``cfg_diag_pair``, until the return to idle
     - ``cfg_diag_ext_en``, ``cfg_diag_ext_pair``
   * - ``diag_result``
     - ``diag_done`` of the second pass, until the return to idle
     - ``diag_done``, or a start refused in 100BASE-TX mode

The PGA code stays at the diagnostic's code after the return to idle, because
the gain must not move under a trained canceller until the next attempt
clears or loads the AGC (see *Converter control*). That attempt's
``agc_clear`` or ``held_load`` and the return of the PGA code come in the same
clock. A manual code is the one exception: in idle, ``cfg_pga_manual_en``
high gives ``pga_manual`` = ``cfg_pga_manual`` in the same clock, because you
set it to choose the gain yourself, and no canceller adapts in idle.

``diag_ext`` is high in the second pass, from the clock after the first
``diag_done`` to the return to idle. alp_diag takes it as ``scan_pass`` and
alp_tx as ``diag_copy``.
``diag_result`` is the completion that the register file shows, so the first
pass raises no interrupt. A pass whose ``diag_done`` does not come within
``cfg_t_ready`` of its request returns the sequencer to idle. ``diag_busy`` is
high from the start to the return. Setting ``cfg_link_en`` ends the diagnostic
early, and so does an APB reset (``apb_rst_n`` low). After the reset the
sequencer returns to idle in the clock after the first reset clock, or, during
a bank clear, in the clock after the clear's report.

In 100BASE-TX mode the echo cancellers are gated, so every start is refused.
``diag_result`` pulses in the clock of the start, which sets DIAG_DONE, and
nothing is cleared, trained or scanned. In gigabit mode a start that arrives
while the sequencer is not idle, or while ``apb_rst_n`` is low, is ignored.

Status
------

.. list-table::
   :header-rows: 1

   * - ``state``
     - Meaning
   * - 0
     - idle
   * - 1
     - quiet
   * - 2
     - slave listening for the far end
   * - 3 to 6
     - W1 to W4
   * - 7
     - ready handshake
   * - 8
     - link
   * - 9
     - cable diagnostic

``seq_idle`` is high in the idle state while ``cfg_link_en`` is low. Preload is
accepted only then. ``gear`` is the gear counter, or ``cfg_gear_force`` while
``cfg_gear_manual`` is set. ``link_up`` is high in the
link state, and ``ev_link_up``, ``ev_link_down`` and ``ev_restart`` are
one-clock pulses.

Control inputs
--------------

``cfg_restart`` and ``cfg_diag_start`` act on their rising edges and
``cfg_force_en`` on both edges, so a register that holds them high has no
further effect. Every other input is read as a level.

Verification
------------

The unit testbench in ``dv/tests/unit/seq/`` runs two sequencers, a master and a
slave, through a scripted line. The line model delays each transmitter and its
frame flags, raises energy detect per 256-clock window with hysteresis, and shows
the own echo in energy detect while the end transmits with its echo canceller
not yet trained. It delivers the far
end's flags, ``marker_seen`` and ``far_eot`` at the end of every complete
training frame that the receiver can decode, counting frames from the start of
the far end's training burst. Its MSE is low once the receiver has trained and
the far end transmits, or when the far end is silent and the own echo is
cancelled. It also answers ``agc_set``, ``tim_pair_retry`` (a walk of 32
clocks), ``dsk_start`` and ``diag_snap_req``, and gives each pair training
decisions, zero half the time, while the far end transmits and zero decisions
otherwise or on a pair set to collapse. Each end checks its outputs every clock against the window
table above, including ``rx_far_silent``, ``dc_hold``, ``gain_hold`` and
``err_shift``, that ``rx_far_silent`` is never high while the far end's signal is
on the line, that the slave's ``tim_loop_run`` in W1 is high exactly from the
clock after pair A's start until its retry, that ``tim_loop_clear`` is high
exactly in the quiet state of an attempt that is not held, that the cancellers acquire with the far end on only in W4, that
every switch to data follows one whole end-of-training frame on the own frame
grid, and that every W1 entry follows the full quiet time. You run a test with
``dv/tests/unit/seq/run.sh NAME``, and ``TB_BUILD_DIR`` moves the build.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``seq_link``
     - both ends through W1 to W4 to the link in the window order, window
       lengths, four far-end measurement parts of ``cfg_t_w2sub`` / 4 and their
       PGA steps per end, the slave's echo measurement, four pair starts and
       no retry per end with offset loops at both ends, every bank cleared, master
       equalizers trained in W2 and held in W3, the tracking gear reached in
       W4, the first gear of W3 and W4, one end-of-training frame sent and
       received per end
   * - ``seq_ready_master_last``, ``seq_ready_slave_last``
     - the handshake with either end converging last, no restart
   * - ``seq_eot_master_last``, ``seq_eot_slave_last``
     - the same with the ready flags about 20 frames apart: the end that
       converged last switches first, receives the other's training frames and
       its end-of-training frame in link, and the other end receives it in the
       ready state
   * - ``seq_eot_missing``
     - without the far end's end-of-training frame a bad MSE and a training
       frame leave the link up, and the end restarts with
       ``ALP_RSN_MARKER_STUCK`` after ``cfg_t_ready``
   * - ``seq_timeout_energy``, ``seq_timeout_w1``,
       ``seq_timeout_w2``, ``seq_timeout_ready``, ``seq_timeout_skew``,
       ``seq_timeout_marker``, ``seq_w3_energy``
     - every wait's timeout and its reason
   * - ``seq_ready_energy``
     - the master restarts from the ready state on a deskew marker timeout,
       and the slave, still in the ready state, restarts with
       ``ALP_RSN_ENERGY`` within the master's quiet time; both then link
   * - ``seq_monitor_mse``, ``seq_monitor_marker``, ``seq_monitor_clip``,
       ``seq_monitor_stuck``, ``seq_software``
     - link loss by MSE, by a training frame and by ``clip_over`` (ignored
       before the link), the other end's loss of energy within the quiet time,
       frames that never stop, software restart on an edge only
   * - ``seq_holds``, ``seq_far_silent``
     - ``dc_hold`` and ``gain_hold`` per state for both roles (dc_hold over
       master W3 and the slave W2 training, gain_hold from there through the
       link and low after a restart), and ``rx_far_silent`` over exactly
       master W3 and slave W2
   * - ``seq_quiet``
     - quiet time at W1 entries after reset, link enable and restart
   * - ``seq_link_off_in_clear``
     - ``cfg_link_en`` cleared three clocks into the quiet state's clear, at
       link enable and after a link lost on a cut line: the clear is held
       8 clocks and reported on every bank, idle follows 9 clocks after the
       quiet entry, ``seq_idle`` follows, and the ends link again
   * - ``seq_acq_link_off``
     - ``cfg_link_en`` cleared in clock 1, 2, 3 or 6 of the master's
       acquisition clear: the clear lasts 4 clocks, or 6 when it was older,
       idle follows in the next clock with no clear, adaptation or active
       pair, and there is no restart
   * - ``seq_acq_restart_held``
     - a restart into a loaded attempt in clock 2, 3 or 8 of the master's
       acquisition clear: the held quiet state clears the FFE and DFE banks of
       a clear in its first three clocks, continuing it, and reports them,
       and clears no bank after a later restart
   * - ``seq_quiet_restart_held``
     - with ``cfg_held_valid`` set, a restart into a loaded attempt in clock
       2 to 10 of a full attempt's quiet-state clear (its 8 clocks, its
       report and the clock after it): every bank is cleared exactly 8
       clocks and reported once before W1, the loaded attempt clears nothing
       else, loads the held state once and is held in W1
   * - ``seq_quiet_restart_full``
     - a restart into a full attempt 100, 300 or 500 clocks into the quiet
       state of a loaded attempt whose banks are all valid, and 3 clocks into
       the clear of a loaded attempt with bank 16 invalid: every bank is
       cleared for at least 8 clocks and reported once before W1, and the
       attempt is not held
   * - ``seq_quiet_mode_change``
     - ``cfg_mode_100tx`` set in clock 2 to 6 of a gigabit full attempt's
       quiet-state clear: every bank is cleared 8 clocks and reported once,
       and every bank is valid; ``cfg_mode_100tx`` cleared in clock 6, 7 or 8
       of a 100BASE-TX full attempt's clear of the equalizer banks, in the
       clock of its report, or in clock 100, with every bank valid before:
       every bank is cleared at least 8 clocks before each report, the
       canceller banks are reported once, no clear is cut, and the master
       enters W1 with every bank valid. No canceller clear runs with
       ``canc_off`` high.
   * - ``seq_quiet_valid_change``
     - an APB reset at the end of clock 2 to 9 of the quiet state of a loaded
       attempt whose banks are all valid: no bank is cleared or reported, the
       master is idle 9 clocks after the quiet entry or in the clock after
       ``cfg_link_en`` fell, and no bank is valid; the same in clock 3 or 6
       with ``cfg_link_en`` set again two clocks after the reset: every bank
       is cleared 8 clocks and reported once, and the held attempt enters W1
       with every bank valid
   * - ``seq_acq_role_change``
     - ``cfg_link_en`` cleared in the master's acquisition after every pair
       started: no pair control in idle; and ``cfg_mode_100tx`` cleared,
       ``cfg_rx_pair`` changed or ``cfg_role_master`` set in the clear of a
       100BASE-TX slave's receive pair B: pair B alone stays active and
       cleared, and nothing is active in idle
   * - ``seq_case_held_fail``, ``seq_case_loaded_fail``
     - a failed held or loaded attempt is followed by a full attempt
   * - ``seq_case_marker_quiet``
     - the first end in link sees training frames and keeps the link
   * - ``seq_case_slave_acq``
     - the slave's common loop runs in W1 only from the clock after pair A's
       start, on pair A alone, no offset
       loop before pair A passed and none on pair A, a pair B that fails once
       retried (five pair starts), every pair in the common mask after W1
   * - ``seq_acq_fail_slave``
     - a slave pair that never passes: ``ALP_RSN_ACQ`` after two retries, the
       master's W2 wait ends with ``ALP_RSN_W2_TIMEOUT``, both ends then link
       with full quiet times, equally many W1 entries at both ends and the
       slave's last one within three guards after the master's
   * - ``seq_acq_fail_master``
     - a master pair that never passes: the master stays silent until the
       slave's W2 ends and restarts with ``ALP_RSN_ACQ`` within a guard of it,
       the slave restarts with ``ALP_RSN_ENERGY`` within three guards of it,
       and both link on the next attempt with one restart each, entering
       their last W1 within three guards of each other
   * - ``seq_acq_dead_master``
     - the same with the master's pair B also without energy, so the
       slave's W2 shows on three pairs only: the master's wait still ends,
       and pair B fails its check instead
   * - ``seq_acq_fail_master_then_slave``
     - a master pair that fails in W2 gives ``ALP_RSN_ACQ``, and a slave pair
       that fails in the next attempt ends the master's next W2 wait with
       ``ALP_RSN_W2_TIMEOUT``, the reason that the master then shows in its
       third W1; both ends link after it, in step
   * - ``seq_acq_fail_master_stuck``
     - the failed master start of ``seq_acq_fail_master`` with the energy
       detect of master pair D held up after the slave's W2: the master's W2
       runs to its timer and ends with ``ALP_RSN_ACQ``, and both ends link
       after it, in step
   * - ``seq_case_preload_reset``
     - full training after a reset, held training only from loaded state
   * - ``seq_case_short``, ``seq_case_short_one_side``
     - shortened W3 and W4 after the acknowledgement, full lengths otherwise
   * - ``seq_reset_master_in_link``, ``seq_reset_slave_in_link``
     - a four-clock reset of one end in link retrains both ends, the other
       end on its loss of energy within the quiet time
   * - ``seq_stale_retrain``
     - a held retrain after link loss clears only the invalid bank
   * - ``seq_apb_reset_held``
     - with ``cfg_retrain_held`` set at both ends, an APB reset of the master
       in link: the master's next attempt is not held, clears every bank,
       measures, runs its offset loops, sends no acknowledgement and keeps the
       full W3
   * - ``seq_held_mode_change``
     - both ends link in 100BASE-TX mode with ``cfg_retrain_held``, leave the
       link and the mode together and wait in idle with only the equalizer
       banks valid, then start a gigabit attempt with ``cfg_retrain_held``:
       each end's attempt is not held, clears every bank, measures, runs its
       offset loops, sends no short flag and keeps the full W3, and both ends
       link
   * - ``seq_held_role_change``
     - after a gigabit link with ``cfg_retrain_held``, both ends go idle and
       swap roles in the clock that sets ``cfg_link_en`` again: both attempts
       are not held, clear every bank and measure, the new master keeps the
       full W3, no short flag is sent, and both ends link
   * - ``seq_held_rx_pair_change``
     - after a 100BASE-TX link on pair B with ``cfg_retrain_held``, a software
       restart gives a held attempt at both ends that clears and measures
       nothing. ``cfg_rx_pair`` set to pair C in link and a second restart give
       a full attempt at both ends that clears the eight equalizer banks, and
       both ends link
   * - ``seq_force``, ``seq_diag``, ``seq_mode100``
     - force mode (with the holds of a forced W3), the cable diagnostic (two
       passes, each with a clear, at least 80 clocks of silence before its
       training and its own snapshot request, one AGC clear at the start, the
       PGA override, the extension and the NEXT adaptation of the diagnosed
       pair in the second pass only, a completion only
       after the second pass, the extension back after it and the PGA code
       back at the next attempt, a completion without its scan that ends the
       diagnostic) and its timeout, 100BASE-TX mode
   * - ``seq_diag_100tx``
     - a diagnostic start in 100BASE-TX mode, in idle and while listening:
       one ``diag_result`` in the clock of the start, no diagnostic state,
       snapshot request or bank clear
   * - ``seq_apb_reset_diag``
     - an APB reset in the first pass's training returns the sequencer to
       idle within 4 clocks, silent and with no snapshot request, and one in
       the first clock of a pass's clear holds the clear 8 clocks, reports it
       and reaches idle 9 clocks after the clear began
   * - ``seq_mode100_b2b``
     - two ends in 100BASE-TX mode, the master sending PCS data in every
       clock of its listening state and W1 and none in its quiet state, the
       slave silent until its receive pair passes and then sending, no
       common loop at the master, both ends in link with no restart

``alp_seq_acq`` has its own testbench in ``dv/tests/unit/acq/``
(``seq_acq``). A pair model answers each pair's state with decisions and
errors of a chosen behaviour per attempt: good, collapsing to zero decisions,
noisy, or a fixed error magnitude and zero count. A code model follows the
pulses as alp_timing does: a start takes the present code, a retry walks one
step per clock to the start code plus 32 with ``code_walking`` high, and an
offset loop steps the code now and then. The windows are 16 clocks.

.. list-table::
   :header-rows: 1

   * - Scenario of ``seq_acq``
     - What it checks
   * - slave, every pair good
     - done without retry, one start and one clear per pair, an offset loop
       on B to D and never on A, the common mask 1111 at the end
   * - slave, pair B fails once
     - pair B alone retried, its second start 32 codes beyond its first,
       pair B outside the common mask until it passes, no passed pair cleared
   * - slave, pair A fails once
     - pair A alone walks by 32 and starts again, B to D start once after it
   * - slave, pair C never passes
     - ``failed`` after exactly ``cfg_retries`` + 1 attempts of pair C, every
       pair idle after it
   * - slave, held retrain
     - every pair passes with no clear, no offset loop, no walk and every code
       unchanged
   * - slave, held retrain, pair C fails once
     - pair C alone cleared with its canceller banks, walked and started
       again with its offset loop, no offset loop on the held pairs
   * - master, pair B fails once
     - all pairs together with offset loops, pair B retried alone 32 codes on
   * - master, check limits
     - error powers 9 and 16 against a threshold of 16 and zero counts 20,
       16, 21 and 12 of 32 against a band of 4: pairs A and D pass, B and C
       are retried
   * - master, zero band without a lower bound
     - ``zero_upper`` high, as in 100BASE-TX mode, zero counts 20, 21, 4 and
       0 of 32 against a band of 4: pairs A, C and D pass, B is retried
   * - slave, freeze in the start of pairs B to D
     - no adaptation, no offset loop and no state change while frozen, done
       after it
   * - 100BASE-TX slave and master, receive pair B alone
     - the receive pair as the only pair, on the common loop in slave role
       and on its offset loop in master role
   * - slave, run ends in pair A's clear, with ``held`` rising; master, run
       ends in training
     - every pair control low in the first clock without ``run``

Every scenario also checks that no pair B to D runs before pair A passed in
the slave, that no pair starts while its code walks, that no pair joins the
common mask before it passes, that the lead pair of the slave is in the mask
exactly from the clock after its start until its clear, that the cursor
is held from a pair's clear to its pass, and that ``clear_fresh`` is high in
exactly the first three clocks of each clear.

The bound checker ``dv/checkers/alp_seq_acq_check.sv`` asserts that no pair
adapts while cleared, that a passed pair is never cleared and its cursor is
free, that the cursor is held while its pair is cleared, that canceller banks
are cleared only with their pair in a held attempt, that nothing is active
from the first clock without ``run``, after a failure or on an unused pair,
one-clock starts and retries, no start while the pair's code walks or in its
retry clock, no offset loop on the lead pair of an ordered start, on a passed
pair or while frozen, a common mask that holds the lead pair from the clock
after its start until its clear and other pairs only once passed, a master
mask of exactly the passed pairs, ``done`` only with every used pair passed,
and no other pair active before the lead pair passed. Both testbenches bind
it.

The bound checker ``dv/checkers/alp_seq_check.sv`` asserts one-clock command
and event pulses, clears of at least four clocks, ``bank_cleared`` only after 8
clocks of clear, PCS data only in the link and only after a clock with ``tx_eot_flag``,
``tx_eot_flag`` only with the ready flag, no adaptation before the first quiet
state, ``dc_hold`` only with canceller adaptation and ``rx_far_silent``, no
equalizer adaptation while ``rx_far_silent`` is high, ``gain_hold`` whenever
``dc_hold`` is high and falling only into the quiet or idle state, and a reason
that changes only with ``ev_restart`` or to ``ALP_RSN_NONE`` by a reset. An
attempt that is held but not loaded may start only when ``cfg_role_master``,
``cfg_mode_100tx`` and ``cfg_rx_pair`` have not changed since the last link
entry. It also
bounds every state except idle by its timer: a state may last at most
16 *n* + 2 clocks from its entry or from the last restart, where *n* is the
window limit above in the present clock (the quiet time plus one unit, the
diagnostic 2 (``cfg_t_w3`` + ``cfg_t_ready`` + ``ALP_SEQ_DIAG_FILL`` + 2)), and
the link only until its training-frame check has armed. A write that changes
the limit allows at least 16 + 2 clocks after it, because a timer lowered
below the units already spent ends the window within one unit. Force mode is
exempt, and the count starts again when FORCE releases the window.

The bound checker ``dv/checkers/alp_seq_progress_check.sv`` states the progress
rules over window entries: every waiting window ends within its timer bound, W1
follows a full quiet time, and a restart reaches W1 through the quiet state.
``formal_seq_progress`` proves the same rules for every input sequence that
its harness allows, at a reduced timer unit, as *Verification*, Formal proofs,
describes.
The harness instantiates alp_seq with ``BUILD_T`` at 0, in which the zero band
of the acquisition check keeps its lower bound in 100BASE-TX mode too. Build T
generates the rule without it, which only changes which decisions pass a
check, and the harness leaves the decisions free, so the proof covers every
order of passes and failures either rule can give. The proof of build G
searches clause for clause as it did before the rule. With the rule in every
build, the proof took 1,605 s at a load average near 20, past the runner's
limit of 1,200 s, and a second run at a load near 10 had not finished after
7 minutes, where the sequencer without the rule passed in 187 s.

The review case of the training pattern (different PRBS polynomials for master
and slave) belongs to alp_tx and is tested there. This testbench checks the
sequencer's side of it, that no canceller acquires while the far end transmits
outside W4.
