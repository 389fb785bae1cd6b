Converter control (alp_afe_ctl)
===============================

alp_afe_ctl sits between the ADC of one pair and that pair's FFE. It removes
the DC offset, corrects baseline wander, applies the digital fine gain and
counts clipped samples. It also measures the signal level for the AGC and
drives the PGA code. The canceller estimates are subtracted later, at the DFE
input, so nothing here depends on them. There is one instance per pair, and
every stage handles the even and the odd sample of a clock in parallel with
the same arithmetic.

In the formulas below, ``>>>`` is an arithmetic right shift (floor), and
``sat_n(v)`` clamps *v* to the range of an *n*-bit two's complement number.
``rnd(v, s)`` is *v* / 2^s rounded half up, that is ``(v + 2^(s-1)) >>> s``
for *s* above zero and *v* for *s* of zero.

Ports
-----

=====================  =====  ======================================================
Port                   Dir    Meaning
=====================  =====  ======================================================
``adc_sample``         in     two 10-bit ADC samples, even in the low half
``dac_code``           in     the own pair's two 8-bit DAC codes (loopback source)
``dec_sym``            in     decisions of the pair's DFE
``eq_err``             in     slicer errors of the pair's DFE, 12 bits each
``agc_mu``             in     averaging exponent of the level measurement
``blw_mu``             in     baseline-wander step exponent
``agc_clear``          in     clear both level logs and the clip limit, restart
                              the fine gain at ``cfg_fine_init``
``agc_meas_echo``      in     measure the echo level while high
``agc_meas_far``       in     measure the far-end level while high
``agc_set``            in     one-clock pulse: choose and apply a PGA code
``blw_run``            in     let the baseline-wander integrator adapt
``ffe_negative``       in     the FFE cursor tap is negative (``cursor_sign``
                              of alp_ffe), so the loop negates its error
``dc_hold``            in     hold the DC estimate
``gain_hold``          in     freeze the PGA code and the fine gain
``held_load``          in     load ``held_pga`` and ``held_fine``
``cfg_loopback``       in     replace the ADC samples by the own DAC codes
``cfg_mode_100tx``     in     MLT-3 baseline-wander gain (build T only)
``cfg_agc_target``     in     target square of the mean magnitude, ADC LSB squared
``cfg_fine_init``      in     fine gain after ``agc_clear`` (1024 is 1.0)
``cfg_pga_manual_en``  in     force the PGA code to ``cfg_pga_manual``
``cfg_ffe_init``       in     NEAR base preset (FFE_INIT.INIT)
``cfg_ffe_far``        in     FAR base preset (FFE_PRESET.FAR)
``cfg_preset_level``   in     far-end log below which FAR is the base
                              (FFE_PRESET.LEVEL)
``cfg_preset_fine``    in     FINE_INIT as written, for r_max
``cfg_preset_scale``   in     scale the presets (master role in gigabit mode)
``preset_write``       in     form the presets again (a preset register write)
``rx_dc``              out    DC-removed ADC samples, 10 bits each
``ffe_x``              out    FFE input samples, 10 bits each
``pga_code``           out    PGA code to the AFE
``fine_gain``          out    current fine gain, unsigned, 1.0 is 1024
``clip_inc``           out    number of clipped samples in this clock (0 to 2)
``agc_settled``        out    high when no PGA step is being applied or settling
``sat_event``          out    one-clock pulse on any internal saturation
``log_far``            out    the far-end log ``log_far``
``level_far``          out    ``log_far`` is 0 or below ``cfg_preset_level``
``preset_near``        out    NEAR preset scaled for this pair
``preset_far``         out    FAR preset scaled for this pair
=====================  =====  ======================================================

Receive path
------------

Let an ADC sample be on ``adc_sample`` in clock *t*. The path is three clocks
long and ``ffe_x`` carries the result in clock *t + 3*.

======  =================================================================
Clock   Step
======  =================================================================
t       loopback select, input register
t + 1   DC removal and baseline-wander subtraction, base register
t + 2   fine gain, ``ffe_x`` register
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
doing, including during a PGA step and while the gain is held. Clipping in
link never moves the PGA. alp_diag counts ``clip_inc`` per MSE window and
reports a count over its threshold to the sequencer as a cause of link loss.

DC offset removal
~~~~~~~~~~~~~~~~~

A 29-bit signed register ``dc_acc`` (reset 0) holds the offset estimate in
quarter ADC LSB with 17 fractional bits. In clock *t + 1* the estimate is
taken off both samples *a* in quarter LSB:

``x_dc = 4 * a - (dc_acc >>> 17)``

which is exact in 13 bits. At the end of every clock in which ``dc_hold`` is
low and the input register holds a sample taken after reset,

``dc_acc = sat_29(dc_acc + x_dc_even + x_dc_odd)``

and while ``dc_hold`` is high the estimate holds. The time constant is 65,536
clocks. ``rx_dc`` is ``sat_10(x_dc >>> 2)`` of the same clock *t + 1*, floored
to the ADC LSB, and is not registered.

The DC-removed sample keeps its two fraction bits through baseline-wander
correction into the fine gain, and ``ffe_x`` is rounded to the ADC LSB only
after the multiply. An offset between two ADC codes then moves ``ffe_x`` by a
fraction of an LSB instead of toggling it by one LSB. The estimate is held
through canceller training, and any error it holds then stays in the FFE
input. The long time constant keeps the error that the received signal itself
leaves in the estimate at about sigma/512 rms for white samples of rms level
sigma.

Baseline wander
~~~~~~~~~~~~~~~

A 24-bit signed integrator ``blw_acc`` (reset 0) holds the baseline estimate in
1/8 ADC LSB with 12 fractional bits. In clock *t + 1* the estimate is taken off
the DC-removed sample in 1/8 ADC LSB, and the result is reduced to a quarter
ADC LSB:

``b = sat_13(((2 * x_dc) - (blw_acc >>> 12)) >>> 1)``

and *b* is registered. In every clock with ``blw_run`` high, using the
decisions on ``dec_sym`` and the errors on ``eq_err`` in that clock,

``blw_acc = sat_24(blw_acc + ((s * (e_even + e_odd) << G) >>> blw_mu))``

where an error counts only if its decision is zero and is taken as zero
otherwise. The error of a zero decision carries the baseline offset alone,
while the other levels add the gain error of the equalizer. The sign *s* is -1
while ``ffe_negative`` is high in that clock and +1 otherwise. A baseline
offset reaches the slicer through the FFE's gain at DC, so without *s* the loop
would be positive feedback on a pair whose FFE has a negative cursor, as
every pair has when FFE_INIT.INIT is negative. The sign of the cable pair does
not enter. A pair received inverted keeps the positive cursor preset, trains
the same FFE as an upright pair and decides inverted, and a zero decision is
zero in either sign, so *s* stays +1 there and the loop stays negative
feedback. The negated sum needs 14 bits. *G* is 8, or 10 in
build T with ``cfg_mode_100tx`` high, because MLT-3 carries more
low-frequency energy and needs a faster loop. With ``blw_run`` low the
integrator holds. A change of ``blw_acc`` at the end of clock *c* reaches
``ffe_x`` in clock *c + 3*. The whole loop delay is these three clocks plus the
FFE and DFE latency from ``ffe_x`` to ``eq_err`` given in the equalizer pages.

Fine gain
~~~~~~~~~

The fine gain is kept as an 8-bit unsigned value *g* in which 1.0 is 128, and
in clock *t + 2*

``ffe_x = sat_10((b * g + 256) >>> 9)``

so the product is rounded half up to one ADC LSB. With *g* at 128, ``ffe_x``
is the corrected sample rounded half up to the ADC LSB. ``fine_gain`` shows
*8g*, in the 1024-is-1.0 format of the register file.

The gain never exceeds 1.0 and in operation lies between 1/r_max and 1.0. One
bit of range covers r_max up to 2 (the default of ``cfg_fine_init`` is r_max of
1.5), and seven bits below 1.0 give a step of 1/128, which is 1.2 % of the
smallest default gain. This multiplier of 13 by 8 bits replaces the 13 by 12
bits of a full-range gain. A larger r_max works with a coarser relative step
(3 % at r_max of 4).

A 12-bit gain *v* from ``cfg_fine_init`` or ``held_fine`` is loaded as
``g = min(v >>> 3, 128)``, so a value above 1024 loads 1.0.

``agc_clear`` loads ``cfg_fine_init`` unless ``gain_hold`` or ``held_load`` is
high. The top level connects 1.0 here for the master and the FINE_INIT
register for the slave. A PGA step scales the gain by the inverse of the step,
so the FFE input keeps its scale (see PGA step), only when the last measurement
captured before it was an own-echo measurement, or after a held-state load.
Steps on the far end alone leave the gain as it is. These are the slave's
provisional steps in W1 and the master's steps in W2, and they come before any
filter of the attempt is trained, so the FFE input must follow the PGA there.
The slave's step in W2, after its echo measurement, is the one step that is
compensated in a normal attempt.

Level measurement
-----------------

The AGC measures the mean magnitude of the even base sample in half an ADC
LSB, ``h = b >>> 1``. One register
``mean`` (17 bits, reset 0) serves both the echo and the far-end measurement,
because the two never run at the same time. A clock *k* with ``agc_meas_echo``
or ``agc_meas_far`` high covers the sample that was in the input register in
clock *k*, and its update lands at the end of clock *k + 1*:

``mean = m0 + rnd(32 * |h| - m0, agc_mu)``

where *m0* is 0 in the first clock of a measurement and ``mean`` otherwise, and
``|h|`` is taken as the ones' complement of a negative *h*, which is half an
LSB of *h* short. With the floor of *h*, ``mean`` is therefore 64 times the
mean magnitude in ADC LSB, less about a quarter LSB. It never leaves its
range. A value of ``agc_mu`` of 8 to 10
averages over 256 to 1024 clocks, and a measurement should run at least four
times as long.

In build T with ``cfg_mode_100tx`` high, ``mean`` keeps the largest magnitude
of the measurement instead of the average, and ``agc_mu`` is not used:

``mean = max(m0, 8 * |h|)``

so ``mean`` is 64 times a quarter of the peak magnitude in ADC LSB, and the
PGA step below sets a quarter of the peak to the target. A mean magnitude is
fooled by MLT-3 data that holds one level for long runs. Such data sits at the
channel's full DC gain for most of its samples, and on ``tx100_100m`` its mean
magnitude is about three times that of random frames with nearly the same
peak. The mean-magnitude measurement set PGA code 10 on the baseline-wander
stress pattern against 22 on random frames, which left the start's cursor
preset far too small. The peak measurement sets code 22 on the stress pattern
(``top_100tx_blw``) and 24 on random frames (``top_100tx_p100``).

Two clocks after the last measurement clock the result is converted to its log
and kept, referred to the line, in ``log_echo`` or ``log_far`` (10 bits each,
reset 0, cleared by ``agc_clear``):

``log = 2 * L(mean) + 4 * (31 - c)``

with *c* the PGA code at that time. The log is in 1/16 octave of power, so one
PGA code (1/8 octave of amplitude) is four units. Because each log carries its
own code, the slave can measure the far end, take a provisional step, then
measure its own echo at the new code and set the PGA for the sum.
``agc_meas_echo`` wins if both are high. When one measurement follows the
other with no clock between them, the first is captured and the second starts
from zero in the same way.

The log of a positive integer *x* is in 1/16 octave. Let *e* be the bit position
of the leading one of *x* and *m* = floor(x / 2^(e-4)) - 16 the four bits below
it. Then ``L(x) = 16 * e + T[m]``, with *x* = 0 treated as 1 and

=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
*m*    0    1    2    3    4    5    6    7    8    9    10   11   12   13   14   15
T[m]   1    2    3    5    6    7    8    9    10   11   12   13   13   14   15   16
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

*T[m]* is 16 log2(1 + (2m + 1)/32), rounded.

A clipped sample (``clip_inc`` not zero) in a clock with either measurement
high lowers a clip limit to one code below the present code, or 0. The limit
is 31 after reset and ``agc_clear``.

PGA step
--------

A pulse on ``agc_set`` starts a step and ``agc_settled`` falls in the next
clock. The step reads the logs, so ``agc_set`` may come in the clock after the
last measurement clock but not in the same clock. Measurement clocks between
``agc_set`` and the apply clock are ignored. The step takes these clocks:

1. Wait, one clock, while the last log is captured.
2. Sum. The two powers are added in the log domain.
3. Code. The new code and the move *d* are chosen.
4. Scale, 12 clocks. The gain is multiplied by the ratio of the move, one
   ratio bit per clock.
5. Octave, 4 clocks. The gain is doubled or halved for each whole octave.
6. Apply. The PGA code and the fine gain change together.
7. Settle, 32 clocks. Then ``agc_settled`` rises.

With ``agc_set`` high in clock *k*, the new PGA code and fine gain are on
``pga_code`` and ``fine_gain`` in clock *k + 21*, and ``agc_settled`` is high
again in clock *k + 53*.

The summed log is

``Ls = max(Le, Lf) + A[min(|Le - Lf| >> 2, 22)]``

with *A[i]* = 16 log2(1 + 2^(-(4i + 2)/16)), rounded:

=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==
*i*    0   1   2   3   4   5   6   7   8   9   10  11  12  13  14  15  16  17  18  19  20  21  22
A[i]   15  13  12  10  9   8   6   6   5   4   3   3   3   2   2   2   1   1   1   1   1   1   0
=====  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==  ==

A cleared log counts as a level far below any measured one, so a step after
only one measurement uses that measurement alone. Because ``mean`` squared is
4096 times the square of the mean magnitude, the new code is

``c1 = clamp(31 + ((L(cfg_agc_target) + 194 - Ls) >>> 2), 0, limit)``

and the move is ``d = c1 - c``. The AGC therefore sets the square of the
summed mean magnitude of echo and far end, taken as a sum of powers, to
``cfg_agc_target``, within the rounding of the logs and half a code.

The fine gain is scaled by 2^(-d/8). Let ``k = d >>> 3`` and ``j = d - 8k`` (0
to 7), and let ``R[j]`` be 2^(11 - j/8), rounded:

======  ====  ====  ====  ====  ====  ====  ====  ====
*j*     0     1     2     3     4     5     6     7
R[j]    2048  1878  1722  1579  1448  1328  1218  1117
======  ====  ====  ====  ====  ====  ====  ====  ====

The scale clocks form ``s = floor(g * R[j] / 1024)``, which is twice the
scaled gain. For *k* below zero, *s* is doubled -k times, each time limited to
256. For *k* above zero, *s* is halved (floor) *k* times. The new gain is
``(s + 1) >> 1``. A doubling that is clamped at the limit pulses ``sat_event``,
because the FFE input then loses its scale. A step down of the PGA by one code
thus multiplies the gain by 2^(1/8), and the output scale after a step differs
from the scale before it by the PGA's own tolerance, the rounding of *R*
(below 0.03 %) and the rounding of *g* (at most 1/(2g)).

Holding and loading
-------------------

While ``gain_hold`` is high the AGC's own PGA code and fine gain do not move.
The manual code below still applies at the port.
``agc_set`` is ignored, a step that has not reached its apply clock is
abandoned and goes to the settle time, and ``agc_clear`` clears the logs and
the clip limit but keeps the fine gain. Measurements and clip counting go on.
``held_load`` is the one exception: it sets the PGA code to ``held_pga`` and
the fine gain to ``held_fine`` at the end of its clock whatever
``gain_hold`` is, aborts a step in progress and runs the settle time. After a
load, every step scales the fine gain.

While ``cfg_pga_manual_en`` is high, ``pga_code`` is ``cfg_pga_manual`` in
the same clock and a pulse on ``agc_set`` only runs the settle time. The
internal code and the fine gain do not change. At the top level alp_seq drives
both ports. It passes AGC.PGA_MANUAL_EN and AGC.PGA_MANUAL through, except
that a cable diagnostic forces its own code while it runs and keeps it in
idle afterwards unless AGC.PGA_MANUAL_EN is set (*Startup sequencer*, Cable
diagnostic). A new ``agc_set`` during a step restarts it from the wait
clock. After reset the code is 16, the fine gain is 1.0 and the settle time
runs once before ``agc_settled`` rises.

Cursor preset
-------------

The unit forms the two cursor presets that the pair's FFE loads in an
acquisition clear (*Interface*, Cursor preset), because it holds the logs.
The pair slice selects between ``preset_near`` and ``preset_far`` with the
base bit of alp_seq and passes the result to the FFE as ``cfg_init`` while
the sequencer's acquisition clears the FFE. ``level_far`` is the level rule
of that section and is not registered.

In the sum clock of every PGA step that goes on to its code clock (no
``agc_set``, ``held_load`` or ``gain_hold`` in that clock) the shift *n* is
taken:

``Lr = max(0, 2 * (161 - L(cfg_preset_fine)))``, ``q = max(0, Lr - min(Ls - log_far, 511))``

``n = (q + 2) >> 2`` when ``cfg_preset_scale`` is high, else 0

The log unit is shared with the level measurement. It takes
``cfg_preset_fine`` in the sum clock, in which no log is captured. *n*
resets to 0 and is not cleared by ``agc_clear``.

A serial unit then forms both presets at once from ``cfg_ffe_init`` and
``cfg_ffe_far``. It starts in the clock after a PGA step's sum clock, after
``preset_write`` and after reset, and sets both outputs to 0. In the next 12
clocks it adds the base to the output for each bit *i* (0 to 11) of
R[n mod 8] that is set and halves the sum (floor) after every bit but the
last. It then halves the output (floor) once per octave, n >> 3 times. Each
output then holds ``(B * R[n mod 8]) >>> (11 + (n >> 3))`` exactly, 12 +
(n >> 3) clocks after the start, which is long before the step settles. A
new start restarts the unit from 0. The outputs are 14 bits, and no step can
leave that range because every partial result lies between 0 and the base.

AGC target and clipping
-----------------------

The training signal is set at the ADC for a summed mean magnitude of
sqrt(``cfg_agc_target``), and PAM-5 data must not clip at that gain. The
script ``dv/tests/unit/afe/agc_clip_margin.py`` computes the ADC peak of PAM-5
data on the channel cases. For every pair and 8 sampling phases it measures
the mean magnitudes of the own echo and NEXT and of the far-end signal for the
three-level training pattern (zero at probability 1/2) through the
transmitter's default shaping taps, sets the gain for their sum one PGA code
above the ideal code (the worst rounding), and takes the largest magnitude of
the sum of all paths for 2^17 random PAM-5 symbols per pair. The result on
``short_5m`` and ``long_100m`` is:

==================  ==========  =================  ======================
``cfg_agc_target``  Mean level  Largest data peak  Headroom to full scale
==================  ==========  =================  ======================
16384 (0x4000)      128 LSB     627 LSB            -1.8 dB, clips
8192 (0x2000)       90.5 LSB    444 LSB            1.2 dB, no clipping
==================  ==========  =================  ======================

Run it with ``python3 dv/tests/unit/afe/agc_clip_margin.py --target N``. The
least headroom is on ``long_100m``, where the far-end signal has the largest
peak-to-mean ratio. A target of 8192 or less must be used. The register
default is 8192 (0x2000).

In 100BASE-TX mode the target is the square of a quarter of the peak, so a
target of 8192 (0x2000) puts the measured peak at 362 LSB. MLT-3 data that
holds one level for long runs peaks higher than the random frames on which the
PGA may have been set. On ``tx100_100m`` random frames set code 24, and the
baseline-wander stress pattern that follows them peaks at 469 LSB, 0.75 dB
below full scale (``top_100tx_blw_link``).

Saturation
----------

``sat_event`` is registered and pulses one clock after any of these clamps:
``dc_acc`` (not while ``dc_hold`` is high), ``blw_acc`` (while ``blw_run`` is
high), the 13-bit *b*, ``ffe_x`` on either sample, and a fine-gain doubling
that reaches 1.0. The clamps of *b* and ``ffe_x`` count only for samples that
were taken after reset, which reset valid flags beside the input and base
registers mark, so ``sat_event`` stays low after power-up whatever the
pipeline registers hold.

Reset
-----

The core reset clears ``dc_acc``, ``blw_acc``, ``mean``, both logs, the clip
limit, the valid flags and the step sequencer, and sets the PGA code to 16 and
the fine gain to 1.0. The sample registers of the receive path have no reset,
so ``rx_dc`` and ``clip_inc`` are undefined until the input register holds a
sample taken after reset, and ``ffe_x`` until the third clock after reset.

Area
----

The unit alone, synthesized on the IHP SG13G2 typical library with
``syn/synth.tcl`` (Yosys with ABC, before placement), measures:

=========================================  ===============  ================
Version                                    One instance     Four instances
=========================================  ===============  ================
with the canceller subtraction and the     0.0721 mm^2      0.288 mm^2
fine-gain tracking loop
with the 13-bit DC estimate and integer    0.0419 mm^2      0.168 mm^2
DC subtraction
before ``ffe_negative``                    0.0436 mm^2      0.174 mm^2
this page                                  0.0439 mm^2      0.176 mm^2
budget                                     0.020 mm^2       0.080 mm^2
=========================================  ===============  ================

The command is ``ALP_TOP=alp_afe_ctl ALP_FLIST=rtl/alp_build_g.f
ALP_LIBERTY=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
yosys -q -c syn/synth.tcl``, read with ``syn/area_report.py``. Of one instance,
196 flip-flops take 9,600 um^2 and the level measurement, logs and step logic
(``alp_afe_agc``) 11,300 um^2. The two fine-gain multipliers, the DC and
baseline-wander loops and the sample subtractions take the rest.

The peak measurement of 100BASE-TX mode is generated in build T alone, so the
build G netlist has none of it. Synthesized with the command above, the unit
measures 44,120 um^2 with this page's logic against 43,895 um^2 before it. The
difference lies entirely in ``alp_afe_agc`` and was not traced. Build T was
not synthesized.

At the slow corner before placement (OpenSTA with ``syn/sta_unit.tcl`` on the
netlist of the command above), the longest path into ``ffe_x`` takes 9.2 ns
and the DC loop 9.9 ns of the 16 ns clock. The longest path of the unit runs
from ``dec_sym`` through the baseline-wander integrator and its clamp into the
``sat_event`` register. It took 10.9 ns before ``ffe_negative`` put a 14-bit
negation on it, and takes 11.7 ns (4.1 ns of slack) with it.

Verification
------------

The unit tests are in ``dv/tests/unit/afe`` and run with assertions on, from
random initial state, on fixed seeds. The bound checker
``dv/checkers/alp_afe_ctl_check.sv`` asserts that ``clip_inc`` never exceeds 2,
that the PGA code moves only when a step applies or held state loads, that the
fine gain moves only then or on ``agc_clear``, that nothing but ``held_load``
moves either while ``gain_hold`` is high, that the fine gain never exceeds 1.0,
that only ``agc_set``, ``held_load`` or a reset drops ``agc_settled``, that
``dc_acc`` holds while ``dc_hold`` is high, and that ``sat_event`` is known
after reset.

=====================  ==========================================================================
Test                   Pass criterion
=====================  ==========================================================================
afe_datapath_g         ``rx_dc``, ``ffe_x``, ``clip_inc``, ``sat_event``, the PGA code and the
                       fine gain equal a reference written from this page in every one of
                       200,000 clocks of random traffic with loopback, baseline wander of both
                       signs of ``ffe_negative``, DC hold, gain hold, clears and held loads; an
                       impulse shows the latency of 3 clocks
                       from ``adc_sample`` to ``ffe_x``; after a step of the DC offset to 37.5
                       LSB under zero-mean noise, ``dc_acc`` lies within 0.5 LSB plus 2 % of the
                       step of an exponential with a time constant of 65,536 clocks at clock
                       65,536, the subtracted estimate is within a quarter LSB of 37.5 LSB at
                       clock 524,288, and the outputs still equal the reference in every clock
afe_datapath_t         the same in build T, with the MLT-3 gain switched on and off
afe_agc_set            a strong echo clips at code 16, the far end is weaker, and the two are
                       measured back to back; the chosen code and
                       the fine gain equal the reference, the code lies within 1.5 codes of the
                       ideal code for the true summed level, the first step after the clear keeps
                       ``cfg_fine_init``, no sample clips in 20,000 clocks afterwards, and
                       ``sat_event`` stays low after a one-clock reset from saturating power-up
                       values; with ``cfg_pga_manual_en`` high the manual code is output,
                       ``agc_set`` only waits 32 clocks, and the code and fine gain are kept
afe_agc_clip_step      as ``afe_agc_set`` with an AFE model that drives full scale for 8 clocks
                       after each code change; every clipped port sample is counted
afe_agc_clip_in_step   the ADC clips from ``agc_set`` until after the apply clock: the code and
                       fine gain equal the reference from the levels measured before, every
                       clipped sample is counted and the clip limit stays at 31; three clipped
                       samples inside a later measurement keep the next code below the code at
                       which they clipped
afe_agc_peak_100tx     build T with ``cfg_mode_100tx`` high: a far-end measurement and a step
                       give the code and fine gain of a reference that keeps the largest
                       magnitude, the code lies within 1.5 codes of the one that puts a
                       quarter of the true peak at the target, and no sample clips in 20,000
                       clocks afterwards
afe_agc_provisional    the slave order: the far end alone and a provisional step, then the own
                       echo alone and the final step; the final code and fine gain equal the
                       reference, the code lies within 1.5 codes of the ideal code for the summed
                       level, and no sample clips in 20,000 clocks afterwards
afe_agc_fine_step      a step after a far-end measurement keeps ``cfg_fine_init``; steps after
                       own-echo measurements of +4 and -4 codes leave the RMS of ``ffe_x``
                       within 1 % of its value before them; a large step down stops the fine
                       gain at 1.0 with a ``sat_event`` pulse
afe_blw_polarity       the loop closed through a one-tap FFE of gain +3 and -3 slicer units per
                       LSB, six clocks of FFE and DFE latency and a quarter of nonzero decisions
                       (whose errors it must ignore) removes a 20 LSB offset at the ADC: the
                       mean ``ffe_x`` over the last 10,000 of 40,000 clocks is within 0.5 LSB
                       of zero and the estimate within 0.5 LSB of 20, with ``ffe_negative``
                       following the sign of the gain; with the gain at -3 and
                       ``ffe_negative`` low the estimate runs to its limit, which shows that
                       the test sees the sign
afe_agc_fine_track     with ``gain_hold`` high, measurements, clipping, ``agc_clear`` and five
                       ``agc_set`` pulses leave the code and the fine gain unchanged and
                       ``agc_settled`` high; a step running when the hold rises is abandoned;
                       ``held_load`` still loads
=====================  ==========================================================================

The tests drive the unit alone. The interaction with the sequencer and the AFE
model of the top-level testbench is not covered here.
