Converter control (alp_afe_ctl)
===============================

alp_afe_ctl sits between the ADC of one pair and that pair's FFE. It removes
the DC offset, subtracts the echo and NEXT estimates, forms the canceller
error, corrects baseline wander, applies the digital fine gain and counts
clipped samples. It also measures signal power for the AGC and drives the PGA
code. There is one instance per pair, and every stage handles the even and the
odd sample of a clock in parallel with the same arithmetic.

In the formulas below, ``>>>`` is an arithmetic right shift (floor), and
``sat_n(v)`` clamps *v* to the range of an *n*-bit two's complement number.
``rnd(v, s)`` is *v* / 2^s rounded half up, that is ``(v + 2^(s-1)) >>> s``
for *s* above zero and *v* for *s* of zero. The AGC loops round because a
floor would bias their power by 2^(s-1).

Ports
-----

=====================  =====  ======================================================
Port                   Dir    Meaning
=====================  =====  ======================================================
``adc_sample``         in     two 10-bit ADC samples, even in the low half
``dac_code``           in     the own pair's two 8-bit DAC codes (loopback source)
``ec_est``             in     echo estimates, 16 bits each, 1/64 ADC LSB
``next_est``           in     summed NEXT estimates, same format
``dec_sym``            in     decisions of the pair's DFE
``eq_err``             in     slicer errors of the pair's DFE, 12 bits each
``agc_mu``             in     AGC averaging and fine-gain step exponent
``blw_mu``             in     baseline-wander step exponent
``agc_clear``          in     clear both power measurements
``agc_meas_echo``      in     measure echo power while high
``agc_meas_far``       in     measure far-end power while high
``agc_set``            in     one-clock pulse: choose and apply a PGA code
``fine_run``           in     let the fine gain adapt
``blw_run``            in     let the baseline-wander integrator adapt
``held_load``          in     load ``held_pga`` and ``held_fine``
``cfg_loopback``       in     replace the ADC samples by the own DAC codes
``cfg_mode_100tx``     in     MLT-3 baseline-wander gain (build T only)
``cfg_err_shift``      in     right shift of the canceller error
``cfg_agc_target``     in     target mean square in ADC LSB squared
``cfg_pga_manual_en``  in     force the PGA code to ``cfg_pga_manual``
``canc_err``           out    two 6-bit canceller errors
``rx_dc``              out    DC-removed ADC samples, 10 bits each
``ffe_x``              out    FFE input samples, 10 bits each
``pga_code``           out    PGA code to the AFE
``fine_gain``          out    current fine gain, unsigned, 1.0 is 1024
``clip_inc``           out    number of clipped samples in this clock (0 to 2)
``agc_settled``        out    high when no PGA step is being applied or settling
``sat_event``          out    one-clock pulse on any internal saturation
=====================  =====  ======================================================

Receive path
------------

Let an ADC sample be on ``adc_sample`` in clock *t*. The path is four clocks
long and ``ffe_x`` carries the result in clock *t + 4*.

======  =================================================================
Clock   Step
======  =================================================================
t       loopback select, input register
t + 1   DC removal and canceller subtraction, residual register
t + 2   canceller error register, baseline-wander subtraction register
t + 3   fine gain, ``ffe_x`` register
======  =================================================================

Input and loopback
~~~~~~~~~~~~~~~~~~

With ``cfg_loopback`` low the input register takes ``adc_sample``. With it high
the register takes each of the pair's own DAC codes from ``dac_code`` in the
same clock, sign-extended to 10 bits and shifted left by one. The loopback
sample range is therefore -256 to +254, which never counts as clipped.

A sample is clipped when the input register holds -512 or +511. ``clip_inc``
gives the number of clipped samples in the input register, so it counts the
sample of clock *t* in clock *t + 1*. Clipping is counted whatever the AGC is
doing, including during and after a PGA step.

DC offset removal
~~~~~~~~~~~~~~~~~

A 23-bit signed register ``dc_acc`` (reset 0) holds the offset estimate with 13
fractional bits. In clock *t + 1*, for both samples *a*,

``x_dc = a - (dc_acc >>> 13)``

which is exact in 11 bits. At the end of the clock

``dc_acc = sat_23(dc_acc + x_dc_even + x_dc_odd)``

The loop runs at all times after reset. Its time constant is 4096 clocks.
``rx_dc`` is ``sat_10(x_dc)`` of the same clock *t + 1* and is not registered.

Canceller subtraction and error
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The residual is formed in clock *t + 1* from the estimates on ``ec_est`` and
``next_est`` in that clock, as the datapath timing requires:

``r = 64 * x_dc - ec_est - next_est``

It is exact in 19 bits, in units of 1/64 ADC LSB, and is registered. In clock
*t + 2*

``canc_err = sat_6(r >>> cfg_err_shift)``

is registered, so the error is on ``canc_err`` in clock *t + 3*, two clocks
after the estimate it belongs to. The error LSB is 2^cfg_err_shift / 64 ADC LSB,
so the default shift of 4 gives 1/4 ADC LSB and a range of -8 to +7.75 ADC LSB.

Baseline wander
~~~~~~~~~~~~~~~

A 24-bit signed integrator ``blw_acc`` (reset 0) holds the baseline estimate in
1/8 ADC LSB with 12 fractional bits. In clock *t + 2* the residual is reduced
to 1/8 ADC LSB, the estimate is taken off, and the result is reduced to half an
ADC LSB:

``b = sat_12(((r >>> 3) - (blw_acc >>> 12)) >>> 2)``

and *b* is registered. In every clock with ``blw_run`` high, using the
decisions on ``dec_sym`` and the errors on ``eq_err`` in that clock,

``blw_acc = sat_24(blw_acc + (((e_even + e_odd) << G) >>> blw_mu))``

where an error counts only if its decision is zero and is taken as zero
otherwise. The error of a zero decision carries the baseline offset alone,
while the other levels add the gain error of the equalizer. *G* is 8, or 10 in
build T with ``cfg_mode_100tx`` high, because MLT-3 carries more
low-frequency energy and needs a faster loop. With ``blw_run`` low the
integrator holds. A change of ``blw_acc`` at the end of clock *c* reaches
``ffe_x`` in clock *c + 3*. The whole loop delay is these three clocks plus the
FFE and DFE latency from ``ffe_x`` to ``eq_err`` given in the equalizer pages.

Fine gain
~~~~~~~~~

In clock *t + 3*, with *g* the 12-bit fine gain,

``ffe_x = sat_10((b * g + 1024) >>> 11)``

so the product is rounded half up to one ADC LSB. With *g* at 1024, ``ffe_x``
is the corrected residual rounded to the ADC LSB.

The fine gain is the top 12 bits of a 20-bit unsigned register ``fine_acc``
(reset 1024 times 256). It adapts at the end of a clock if, in the previous
clock, ``fine_run`` was high, neither measurement ran, the step sequencer was
idle and neither ``agc_set`` nor ``held_load`` was high:

``fine_acc = clamp(fine_acc + rnd(cfg_agc_target - q, agc_mu), 0, 2^20 - 1)``

where *q* is the square of an even ``ffe_x`` sample (see below). The mean square
of the even ``ffe_x`` samples then tracks ``cfg_agc_target``. With ``fine_run``
low the fine gain holds.

Power measurement
-----------------

One squarer serves both the AGC and the fine gain. In each clock a register
takes the even ``rx_dc`` sample if ``agc_meas_echo`` or ``agc_meas_far`` is
high, and otherwise the even ``ffe_x`` sample. In the next clock the square *q*
of that register (19 bits unsigned) updates the measurement that selected it.
The fine gain does not adapt while either measurement runs because they share
the squarer.

The echo and far-end measurements are 25-bit unsigned registers ``p_echo`` and
``p_far`` in ADC LSB squared with 6 fractional bits. A clock in which
``agc_meas_echo`` was high updates

``p_echo = p_echo + rnd(q * 64 - p_echo, agc_mu)``

and ``agc_meas_far`` updates ``p_far`` in the same way. Both share one update
unit, so while both commands are high only ``p_echo`` is updated. This is a
running mean over about 2^agc_mu clocks. It never leaves its range, so it does
not saturate. ``agc_clear`` sets both to zero and has priority over a
measurement. A clipped sample (``clip_inc`` not zero) in a clock with either
measurement high sets a clip flag, which ``agc_clear`` also clears. The step
reads the measurements in the clock after ``agc_set``, so ``agc_set`` may come
in the clock after the last measurement clock but not in the same clock.

The same ``agc_mu`` sets the averaging of the measurements and the step of
the fine gain. A value of 8 to 10 averages over 256 to 1024 clocks, and the
measurement should then run for at least four times as long. Values below 6
leave both the measured power and the fine gain noisy.

PGA step
--------

A pulse on ``agc_set`` starts a step, and ``agc_settled`` falls in the next
clock. The step takes these clocks:

1. Log echo. ``p_echo`` is converted to its log and referred to the present
   code *c*: ``Le = L(p_echo) + 4 * (c - ce)``.
2. Log far. In the same way ``Lf = L(p_far) + 4 * (c - cf)``.
3. Combine. The two powers are added in the log domain.
4. Target. The same log unit converts the target, ``L(64 * cfg_agc_target)``.
5. Code. The code move *d* is chosen and registered.
6. Scale, 12 clocks. The new fine gain is computed bit-serially.
7. Apply. At the end of the last scale clock the PGA code and the fine gain
   change together.
8. Settle, 32 clocks. Then ``agc_settled`` rises.

With ``agc_set`` high in clock *k*, the new PGA code is on ``pga_code`` in clock
*k + 18* and ``agc_settled`` is high again in clock *k + 50*.

Each measurement keeps the PGA code that was applied when it was last updated
(*ce* and *cf*, set to the applied code by ``agc_clear`` and to 16 by reset).
One code is a quarter octave of power, so the factor 4 refers a measurement to
the present code. This lets the slave measure the far end, take a provisional
step, then measure its own echo at the new code and set the PGA for the sum.

The log of a positive integer *x* is in 1/16 octave. Let *e* be the bit position
of the leading one of *x* and *m* = floor(x / 2^(e-4)) - 16 the four bits below
it. Then ``L(x) = 16 * e + T[m]``, with *x* = 0 treated as 1 and

=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
*m*    0    1    2    3    4    5    6    7    8    9    10   11   12   13   14   15
T[m]   1    2    3    5    6    7    8    9    10   11   12   13   13   14   15   16
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

*T[m]* is 16 log2(1 + (2m + 1)/32), rounded. The combined log is

``Ls = max(Le, Lf) + A[min(|Le - Lf| >> 2, 22)]``

with *A[i]* = 16 log2(1 + 2^(-(4i + 2)/16)), rounded:

=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
*i*    0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15  16  17  18  19  20  21  22
A[i]   15  13  12  10  9   8   6   6   5   4   3   3   3   2   2   2   1   1   1   1   1   1   0
=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

Because one PGA code is a quarter octave of power, the move is

``d0 = (L(64 * cfg_agc_target) - Ls + 2) >>> 2``

where the factor 64 accounts for the 6 fractional bits of the measurements.
The new code is ``c1 = clamp(c + d0, 0, 31)``. If the clip flag is set, the
measured power is too low, so ``c1`` is further limited to at most
``max(c - 1, 0)``. The applied move is ``d = c1 - c``.

The fine gain is scaled by 2^(-d/8) so that the gain from the line to
``ffe_x`` stays the same. Let ``k = d >>> 3`` and ``j = d - 8k`` (0 to 7), and
let ``R[j]`` be 2^(11 - j/8) rounded:

======  ====  ====  ====  ====  ====  ====  ====  ====
*j*     0     1     2     3     4     5     6     7
R[j]    2048  1878  1722  1579  1448  1328  1218  1117
======  ====  ====  ====  ====  ====  ====  ====  ====

The serial multiplier forms ``s = floor(g * R[j] / 2048)`` exactly. The new
fine gain is ``s << -k`` saturated to 4095 for *k* below zero, and ``s >>> k``
for *k* of zero or more. ``fine_acc`` then holds the new gain with its 8 low
bits zero. The output scale after a step differs from the scale before it by
the PGA's own tolerance, the rounding of *R* (below 0.03 %) and the truncation
of *s* (one part in *s*).

While ``cfg_pga_manual_en`` is high, ``pga_code`` is ``cfg_pga_manual`` and a
pulse on ``agc_set`` only runs the settle time. The internal code and the fine
gain do not change.

``held_load`` sets the PGA code to ``held_pga`` and the fine gain to
``held_fine`` at the end of its clock and then runs the settle time. It aborts
a step in progress. A new ``agc_set`` during a step restarts it from the first
log clock. After reset the code is 16, the fine gain is 1024 and the settle time
runs once before ``agc_settled`` rises.

Saturation
----------

``sat_event`` is registered and pulses one clock after any of these clamps:
``dc_acc``, ``blw_acc``, the 12-bit *b*, ``ffe_x`` on either sample, the
fine-gain adaptation and the fine-gain scaling. The 6-bit canceller error
saturates often during acquisition by design and does not raise
``sat_event``.

Reset
-----

The core reset clears ``dc_acc``, ``blw_acc``, ``p_echo``, ``p_far``, the clip
flag and the step sequencer, and sets the PGA code to 16 and the fine gain to
1.0. The sample registers of the receive path have no reset, so ``ffe_x``,
``rx_dc``, ``canc_err`` and ``clip_inc`` are undefined for the first four clocks
after reset.

Verification
------------

The unit tests are in ``dv/tests/unit/afe`` and run with assertions on, from
random initial state, on fixed seeds. The bound checker
``dv/checkers/alp_afe_ctl_check.sv`` asserts that ``clip_inc`` never exceeds 2,
that the PGA code moves only when a step applies or held state loads, that the
fine gain holds during a step, and that only ``agc_set`` or ``held_load`` drops
``agc_settled``.

=====================  ==========================================================================
Test                   Pass criterion
=====================  ==========================================================================
afe_datapath_g         ``canc_err``, ``rx_dc``, ``ffe_x``, ``clip_inc``, ``sat_event``, the PGA
                       code and the fine gain equal a reference written from this page in every
                       one of 200,000 clocks of random traffic with loopback, baseline wander
                       and held loads. Impulses show the latencies 3 (ADC to ``canc_err``),
                       2 (estimate to ``canc_err``) and 4 (ADC to ``ffe_x``).
afe_datapath_t         the same in build T, with the MLT-3 gain switched on and off
afe_agc_set            a strong echo clips at code 16, the far end is weaker; the chosen code
                       equals the reference computed from ``rx_dc``, lies within 1.5 codes of
                       the ideal move, and no sample clips in 20,000 clocks afterwards; with
                       ``cfg_pga_manual_en`` high the manual code is output, ``agc_set`` only
                       waits 32 clocks, and the code and fine gain are kept
afe_agc_clip_step      as above with an AFE model that drives full scale for 8 clocks after
                       each code change; every clipped port sample is counted
afe_agc_provisional    the slave order: the far end alone and a provisional step of +12 codes,
                       then the own echo alone and the final step; the final code equals the
                       reference and lies within 1.5 codes of the ideal code for the summed
                       power, and no sample clips in 20,000 clocks afterwards
afe_agc_fine_step      steps of +6 and -9 codes on the same symbol sequence leave the RMS of
                       ``ffe_x`` within 1 % of its value before the steps
afe_agc_fine_track     with ``fine_run`` high, the mean square of ``ffe_x`` settles within 3 %
                       of ``cfg_agc_target``
=====================  ==========================================================================

The tests drive the unit alone. The interaction with the sequencer and the AFE
model of the top-level testbench is not covered here.
