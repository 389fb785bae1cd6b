Link diagnostics
================

alp_diag measures the mean squared slicer error and the SNR of every pair,
counts clipped ADC samples, detects energy on every pair, and locates a cable
fault from two snapshots of an echo canceller.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``eq_err``
     - in
     - slicer errors, two 12-bit values per pair (even in the low half)
   * - ``dec_soft``
     - in
     - soft values of alp_dfe, two 8-bit values per pair (even in the low
       half), for energy detect
   * - ``clip_inc``
     - in
     - clipped samples of the clock per pair, 2 bits each (the ``clip_inc``
       of alp_afe_ctl)
   * - ``cfg_clip_thresh``
     - in
     - clips of one pair in an MSE window that are allowed
   * - ``mse``, ``mse_valid``
     - out
     - 16-bit MSE per pair in 1/8 slicer unit squared, pulse at every window
       end
   * - ``clip_over``
     - out
     - pulse at a window end when some pair clipped more than
       ``cfg_clip_thresh`` times in the window
   * - ``snr``, ``snr_margin``
     - out
     - SNR and margin per pair, 8 bits each in quarter dB
   * - ``energy_det``
     - out
     - energy detected, one bit per pair
   * - ``scan_start``, ``scan_pass``, ``scan_busy``, ``scan_done``
     - in, in, out, out
     - fault scan control, ``scan_pass`` high for the second pass
   * - ``scan_addr``, ``scan_data``
     - out, in
     - shadow buffer read port
   * - ``fault_found``, ``fault_tap``, ``fault_short``, ``fault_amp``
     - out
     - result of the last diagnostic

MSE
---

A window is 2^15 clocks, which is 2^16 symbols per pair. Windows follow one
another without a gap from the end of core reset. Per pair, the window sum is

.. math::

   S = \sum e^2

over both symbols of every clock of the window, where *e* is the signed 12-bit
``eq_err`` value. The sum is exact. The DFE never produces -2048, and the
squarer counts it as 2047. At the window end the pair's MSE is

.. math::

   \mathrm{mse} = \min(\lfloor (S + 2^{12}) / 2^{13} \rfloor, 65535)

which is the mean square error per symbol in 1/8 slicer unit squared, rounded
to the nearest step (half a step rounds up) and saturated to ``ALP_MSE_W``
bits. The largest value, 65535 (8191.875 slicer units squared), also stands
for every larger mean square error, which is an SNR below 6.0 dB. Raw far-end
training seen through a cleared FFE, about 4,150 slicer units squared
(33,200), is therefore held without saturation. The rounding keeps ``mse``
within a quarter dB of the exact mean square error whenever that is 1.07
slicer units squared or more, which covers every SNR up to 44.8 dB.

All four values change together in the third clock after the clock of the
window's last symbol, and ``mse_valid`` is high for one clock in that clock.
``mse`` reads 0 until the first window has ended. The sequencer compares
``mse`` with ``cfg_mse_thresh``, which is in the same unit.

Clip count
----------

Per pair, the window count is the sum of ``clip_inc`` over the clocks of the MSE
window, with the same alignment as ``eq_err``. It is exact in 17 bits, so a pair
that clips every sample (65536 in a window) is counted in full. At the window
end ``clip_over`` is high for one clock, in the clock of ``mse_valid``, when the
count of some pair is greater than ``cfg_clip_thresh``. The sequencer takes it
as a cause of link loss.

SNR and margin
--------------

The five PAM-5 levels 0, +-128 and +-256 have a mean power of 2^15 slicer
units squared, which is 2^18 in the unit of ``mse``, so the SNR of a pair in
quarter dB is

.. math::

   \mathrm{snr} = 40 \log_{10}(2^{18} / \mathrm{mse})

computed from a constant table. Write mse = 2^e (1 + m/64 + r) with the leading
one at bit *e*, *m* the next six bits (zero-filled below bit 0) and
0 <= r < 1/64. The result is

.. math::

   \mathrm{snr} = \left\lfloor (3468 - A[e] - B[m] + 8) / 16 \right\rfloor

with A[e] = round(16 * 40 log10(2) * e), B[m] = round(16 * 40 log10(1 + m/64))
and 3468 = round(16 * 40 log10(2) * 18). An mse of 0 gives 255, and every other
mse gives 24 to 217 (6.0 to 54.25 dB). Against the exact 40 log10(2^18 / mse)
the result is at most 0.76 quarter dB high and 0.49 quarter dB low, because
*r* is truncated (at most 0.27 quarter dB, and only for an mse of 128 or more)
and the tables and the sum are rounded. Together with the rounding of ``mse``,
``snr`` is within a quarter dB of the SNR of the window's exact mean square
error whenever that is 1.57 slicer units squared or more (an SNR of 43.2 dB or
less). The tables are in ``rtl/alp_diag_log.v``, which
``dv/scripts/gen_diag_log_table.py`` generates.

``snr_margin`` is snr - ``cfg_snr_req`` as a signed 8-bit value, saturated to
-128 and +127. The SNR is computed for one pair per clock, pair A in the clock
of ``mse_valid``, and all four values show from the fourth clock after it. The
margin follows the SNR and ``cfg_snr_req`` at once. Both read 0 until the first
window has ended.

Energy detect
-------------

Energy detect works on the soft values ``dec_soft`` of alp_dfe, which are the
slicer input after the echo and NEXT subtraction, in units of 4 slicer units
and saturated to 8 bits. An end therefore sees the far end alone once its
cancellers are trained, including while it transmits itself. The soft values
are on the ports in the same clock as ``eq_err`` of the same symbols.

An energy window is 256 clocks (512 symbols per pair) and lies on the same grid
as the MSE windows. Each soft value *s* counts with its one's complement
magnitude, *s* for *s* >= 0 and -1 - *s* below zero, which needs no adder and
takes -128 as 127. Per pair, the window level is

.. math::

   L = \lfloor \textstyle\sum m / 2^7 \rfloor

over both symbols of every clock, where *m* is that magnitude. This is 4 times
the mean magnitude of the soft value, so *L* is the mean magnitude of the
slicer input in slicer units, about 1.5 below it because each soft value is
truncated. It runs from 0 to 508. A magnitude needs no multiplier and serves
detection as well as the power would. At each window end, ``energy_det`` of the
pair is set when L >= ``cfg_ed_hi`` and cleared when L < ``cfg_ed_lo``.
Otherwise it keeps its value. It is low after reset. The new value appears in
the third clock after the clock of the window's last symbol, so energy that
starts or stops at the slicer input is detected within two windows plus three
clocks.

Where the sequencer reads it
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slicer input carries the far-end signal through the FFE, plus whatever echo
and NEXT the cancellers leave, plus noise. The table gives every state in which
*Startup sequencer* acts on ``energy_det``, and what the slicer input holds
there.

.. list-table::
   :header-rows: 1

   * - State
     - The end itself
     - Slicer input
   * - slave listening after the quiet time
     - silent, FFE and cancellers cleared
     - the master's training through the cleared FFE at the PGA and fine gain
       after ``agc_clear``, or noise
   * - slave W1, waiting for the master to go silent
     - silent, FFE trained
     - the master's training at one level step per 128 slicer units, then
       noise
   * - master W2, waiting for the slave's energy to go away, come back and
       go away again
     - silent, FFE cleared until its training in W2, cancellers cleared
     - the tail of its own W1 echo, then the slave's training through the
       untrained FFE, then through the trained FFE, then noise
   * - slave W3, far energy kept
     - silent, FFE trained, cancellers trained in W2
     - the master's training
   * - ready state, on either end
     - transmits, every filter trained
     - the far end's training, or residual echo, NEXT and noise once it is
       silent
   * - link, on either end, and the 100BASE-TX link
     - transmits, every filter trained
     - the far end's data, or residual echo, NEXT and noise once it is silent

An end that transmits while its cancellers are not yet trained (master W1 and
W3, slave W2, the cable diagnostic) sees its own echo at the slicer input and
keeps ``energy_det`` high, but the sequencer ends those states on timers and
never reads ``energy_det`` there. W4 does not read it either. By the ready
state both ends have trained their cancellers, so a far end that goes silent
takes the level down to the residual and ``energy_det`` drops, which ends the
ready state or the link. A pair whose equalizer has collapsed to zero
decisions drops it too, because its slicer input is then below ``cfg_ed_lo``. In 100BASE-TX mode the cancellers are off
and the own transmitter works on another pair.

Thresholds
~~~~~~~~~~

The script ``dv/tests/unit/diag/energy_levels.py`` computes the window level
for the default transmit shaping on ``short_5m``, ``long_100m`` and
``long_100m_refl`` (every pair, 8 sampling phases).

.. list-table::
   :header-rows: 1

   * - Signal at the slicer input
     - Level, slicer units
   * - far-end training PRBS, FFE trained (level step 128)
     - 126.7
   * - far-end training frame with its header, FFE trained
     - 132.1
   * - far-end PAM-5 data, uniform levels, FFE trained
     - 151.3
   * - far-end training, cleared FFE (INIT 0x0800 on the cursor and minus
       half of it on the tap after), PGA code 16, fine gain 0x2AB, lowest case
     - 27.4
   * - noise of the channel cases, FFE trained
     - 0.15
   * - echo and NEXT cancelled by 30 dB, FFE trained, taken as a flat gain
     - 2.1
   * - Gaussian residual of MSE 328 (SNR 20 dB) and 1024 slicer units
       squared (the default ``cfg_mse_thresh`` of 8192, 15 dB)
     - 14.5, 25.5

The lowest far-end level is that of a receiver whose FFE is still cleared,
and the highest silent level is that of a link whose residual is large. The
defaults ``cfg_ed_hi`` = 16 and ``cfg_ed_lo`` = 12 leave 4.7 dB below the
cleared-FFE far end and 15.1 dB above a residual of 30 dB echo cancellation.
The cleared-FFE level scales with FFE_INIT.INIT and FINE_INIT, so you lower
``cfg_ed_hi`` with them. A silent far end is missed when the residual alone
has a mean magnitude of 12 slicer units or more (an MSE of about 230 slicer
units squared for a Gaussian residual).

Fault location
--------------

The cable diagnostic of *Startup sequencer* trains the echo canceller of one
pair in two passes and lets this unit scan a snapshot of it after each pass.
In the first pass, tap *k* of the canceller holds line position *k*. In the
second pass the pair's symbols go through the 48-symbol extension of alp_tx,
so tap *k* holds line position *k* + 48. The two scans give one result over
the line positions from ``cfg_diag_start_tap`` to 143.

.. list-table::
   :header-rows: 1

   * - Pass
     - ``scan_pass``
     - Taps scanned
     - Line positions
   * - first
     - 0
     - ``cfg_diag_start_tap`` to 47
     - the tap
   * - second
     - 1
     - ``cfg_diag_start_tap`` - 48 to 95, from 0 when the start tap is below 48
     - the tap + 48

Positions 48 to 95 are taken from the second pass, where they fall in
segments 0 to 5 of the taper, because the first pass holds them in segments 6
to 11, whose ranges are the narrowest.

The hybrid echo lies at line positions 0 to about 8, which the echo taps of
the second pass do not reach. In that pass the three NEXT cancellers of the
pair read its symbols before the extension and train together with the echo
canceller (*Startup sequencer*, Cable diagnostic), so they cancel line
positions 0 to 39. Left in the error, the hybrid echo would raise the
readings of the second pass on a cable without a fault above the threshold
(see Threshold). Together the three cancellers hold 192 (1/16 slicer unit) at
positions 0 to 7, against a hybrid echo of 253 at position 3 with a fine gain
of 1 (``fault_levels.py``), so a master leaves about a quarter of it in the
error and a slave, at FINE_INIT, about a tenth.

Scan
~~~~

A ``scan_start`` pulse while ``scan_busy`` is low starts one pass, and
``scan_pass`` in that clock tells which. ``scan_addr`` steps from the first to
the last tap of the pass, one entry per clock, and ``scan_data`` must carry the
entry of ``scan_addr`` in the same clock. A pass of *n* entries takes *n* + 2
clocks from ``scan_start`` to ``scan_done``. A first pass with a start tap
above 47 has no entry and takes 2 clocks. ``scan_busy`` is high from the clock
after ``scan_start`` until ``scan_done``, which pulses for one clock.

A snapshot word is a canceller state, with 16 - *W_s* bits below the used
value of its segment *s* (see *Echo and NEXT cancellers*, Number formats). The
scan compares the used values

.. math::

   u = \mathrm{word} \ggg (16 - W_s)

of every segment, so every magnitude is in 1/16 slicer unit whatever the
segment of the tap. It keeps the largest \|u\| by a running compare, and on a
tie the lower line position stays. The first pass starts from magnitude 0 at
position ``cfg_diag_start_tap``, and the second pass goes on from the peak of
the first. After reset the peak is 0 at position 0, so a second pass that no
first pass preceded starts from there.

.. list-table::
   :header-rows: 1

   * - Result
     - Value
   * - ``fault_tap``
     - line position of the largest \|u\|, 0 to 143
   * - ``fault_amp``
     - \|u\| in 1/16 slicer unit
   * - ``fault_short``
     - high when *u* is negative (a short inverts the reflection)
   * - ``fault_found``
     - high when ``fault_amp`` is above ``cfg_diag_thresh``

The results change only in the clock of ``scan_done`` of a second pass. They
keep their values through the first pass of the next diagnostic and are 0
after reset. With no entry above 0, ``fault_tap`` is the start tap.

Where a fault appears
~~~~~~~~~~~~~~~~~~~~~

At the default bulk delay of 14, an echo whose peak arrives *t* symbols after
the DAC instant of its symbol is at line position *t* + *c*, where *c* is the
FFE cursor tap (FFE_INIT.CURSOR, 2 by default), because the canceller learns
the echo through the cleared FFE. For a fault at *d* metres on a pair with a
delay of *v* ns per metre, *t* is the round trip 2\ *dv* / 8 ns plus the delay
from the DAC instant to the peak of the transmitted pulse, which is 1.2
symbols through the front-end filters of the channel model. The spread of the
cable delays the peak of a far reflection further. On pair A the exact
coefficient peaks at position 16 for the fault at 10 m (15.7 from the round
trip and the pulse) and at 130 for the fault at 100 m (128.2), from the
script below. Position 143 is about 112 m at 5 ns per metre.

Gain of the measurement
~~~~~~~~~~~~~~~~~~~~~~~

The taper holds the echo of the gigabit channels, whose reflections are small.
The reflection of an open or a short is not, so the diagnostic runs at its own
PGA code (DIAG_CTRL.PGA, 0 by default), which is the lowest code and a gain of
1/4 of code 16. Even at that code an open or a short beyond about 60 m passes
the ranges of the narrow segments. The script
``dv/tests/unit/diag/fault_levels.py`` gives the exact coefficient at the peak
of each fault case on pair A, at PGA code 0, a fine gain of 1, the default
shaping taps and the FFE clear value, against the range of the segment that the
scan reads it from. The diagnostic starts with an AGC clear, so its fine gain
is FINE_INIT (0.85 by default) and the coefficients of a slave are that much
smaller.

.. list-table::
   :header-rows: 1

   * - Case
     - Peak, 1/16 slicer unit
     - Position
     - Range
     - First saturated position
   * - ``fault_open_10m``
     - 899
     - 16
     - 512
     - 16
   * - ``fault_open_36m``
     - 388
     - 49
     - 4096
     - none
   * - ``fault_open_50m``
     - 317
     - 66
     - 512
     - none
   * - ``fault_open_75m``
     - 203
     - 98
     - 32
     - 97
   * - ``fault_open_100m``
     - 113
     - 130
     - 16
     - 129
   * - ``long_100m`` (no fault)
     - 3.1
     - 13
     - 512
     - none

The shorts are the same with the sign inverted. Where the reflection passes
the range, its taps saturate at the range of their segment, and the scan
reports the first saturated tap, which is the leading edge of the reflection
and lies at or before its peak. ``fault_amp`` is then the range of that
segment and not the size of the reflection, but the tap and the sign hold.

Threshold
~~~~~~~~~

On ``long_100m``, whose largest exact coefficient past position 8 is 3.1 (at
position 13), the diagnostic reads 3 at position 11 as slave
(``tb_diag_no_fault``) and 4 at position 50 as master, with the master's
training PRBS and a fine gain of 1 (``tb_diag_no_fault_master``). A saturated
fault in the narrowest segments reads 15 (open) or 16 (short). The default
``cfg_diag_thresh`` of 12 lies between the two.

With the NEXT cancellers left out of the second pass, the same two tests read
10 at position 89 as slave and 15 at position 79 as master, the second a false
fault. Those readings moved with the training pattern and not with the noise
seed. The hybrid echo then stays in the error of the second pass, where it
drives the 6-bit canceller error of the last gears into saturation and adds
gradient noise to every tap, and the saturated error correlates with shifts of
the training PRBS that fall inside the span.

Verification
------------

The unit testbench in ``dv/tests/unit/diag/`` checks the unit against a
reference written from this page. You run a test with
``dv/tests/unit/diag/run.sh NAME``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``diag_unit_mse``
     - MSE of three windows of random errors (small with one pair near the
       top of the range, full scale with saturation, tiny) and of one window
       whose sums lie on either side of a rounding step (4096 and 4095, and
       1000 steps plus 4095 and 4096) against the formula above, SNR and
       margin of every pair, every error value through the squarer, and the
       SNR of every MSE value from 0 to 65535 against the formula above
   * - ``diag_unit_energy``
     - 40 windows of random soft values per pair (including -128 and 127, and
       windows exactly at and one below each threshold) against the level
       above, the thresholds and the hysteresis, in the clock after each window
       and in the middle of the next
   * - ``diag_unit_clip``
     - three windows of clips on all pairs: every pair at or below the
       threshold, one pair one above it, and one pair clipping every sample
       against a threshold of 65535; ``clip_over`` only in the clock of
       ``mse_valid``
   * - ``diag_unit_scan``
     - both passes against a reference written from this page: a second pass
       of zero words right after reset, an open in the first pass, a short in the second, no fault, a full-scale entry at the
       last position, raw words of different segments against their used
       values, a tie across the passes, a peak on either side of the boundary,
       an empty first pass, start taps of 0, 47, 60 and 127, the length of
       every pass, results held through the first pass, and a start while
       busy

The top-level tests ``tb_diag_*`` of ``dv/tests/tb.tests`` run the whole
diagnostic at the master of the back-to-back testbench, with the slave's clock
stopped, on the fault cases of ``dv/channel/gen_channels.py``. Every
diagnostic register keeps its default, CTRL.ROLE_MASTER is clear unless the
table gives the master role, and ``T_W3`` is 4096 units (2^17 symbols per
pass). The channel model's position is the FFE cursor plus the
pulse peak and the pair's round trip from the case's meta file. A test fails
when the located tap is more than 2 symbols from it, when the sign is wrong,
when the PGA code of the pair differs from DIAG_CTRL.PGA while the diagnostic
trains, or when ``long_100m`` reports a fault. The tests give these
results:

.. list-table::
   :header-rows: 1

   * - Case, pair
     - Channel model
     - Located tap, sign, amplitude
     - Off by
   * - open 10 m, A
     - 15.70
     - 16, open, 511
     - +0.30
   * - short 10 m, A
     - 15.70
     - 16, short, 512
     - +0.30
   * - open 36 m, A (boundary of the passes)
     - 48.20
     - 49, open, 328
     - +0.80
   * - short 36 m, A
     - 48.20
     - 49, short, 330
     - +0.80
   * - open 50 m, A
     - 65.70
     - 66, open, 268
     - +0.30
   * - short 50 m, A
     - 65.70
     - 66, short, 267
     - +0.30
   * - open 75 m, A
     - 96.95
     - 98, open, 31
     - +1.05
   * - short 75 m, A
     - 96.95
     - 98, short, 32
     - +1.05
   * - open 100 m, A
     - 128.20
     - 129, open, 15
     - +0.80
   * - short 100 m, A
     - 128.20
     - 129, short, 16
     - +0.80
   * - open 100 m, C
     - 139.45
     - 140, open, 15
     - +0.55
   * - ``long_100m``, A
     - no fault
     - none (largest 3 at 11)
     -
   * - short 100 m, A, master role
     - 128.20
     - 129, short, 16
     - +0.80
   * - ``long_100m``, A, master role
     - no fault
     - none (largest 4 at 50)
     -

Each run takes about 40 s.

The bound checker ``dv/checkers/alp_diag_check.sv`` asserts one-clock
``mse_valid`` and ``scan_done`` pulses, ``clip_over`` only with ``mse_valid``,
at most one change of ``energy_det`` per energy window, the end of every scan
that no reset cuts with ``scan_done``, and an address that only counts up and
stays within the 96 entries.
