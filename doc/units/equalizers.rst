Equalizers
==========

Every pair has one feed-forward equalizer (alp_ffe) and one decision-feedback
equalizer with its slicer (alp_dfe). The FFE turns the canceller-free samples
into slicer units, and the DFE removes the postcursor tail with past decisions,
slices and returns the error that both filters, timing, baseline wander and the
MSE use. Both filters keep their coefficients in latch banks and adapt a quarter
of their taps per clock through shared update lanes.

Notation
--------

Clock *t* is the clock in which a value is on a port. The packed buses carry the
even symbol in their low half. Symbol *2t* is the even symbol and symbol
*2t + 1* the odd symbol of clock *t*, so for the FFE input
*x[2t]* is ``x[9:0]`` and *x[2t + 1]* is ``x[19:10]`` in clock *t*.

*C_k(t)* is the value of coefficient *k* that the filter reads in clock *t*. A
lane that updates tap *k* in clock *t* makes the new value visible from clock
*t + 1* on. ``sat_N(v)`` clamps *v* to the *N*-bit two's complement range and
``v >>> s`` is an arithmetic right shift, that is floor(*v* / 2^s).

Ports
-----

The port lists are shared by both units except where the table says otherwise.

===================  =====  ===========================================================
Port                 Width  Use
===================  =====  ===========================================================
``x``                2x10   FFE input samples (alp_ffe)
``y``                2x14   FFE output in quarter slicer units, the DFE input
``eq_err``           2x12   slicer error, an output of alp_dfe and an input of alp_ffe
``dec_sym``          2x3    decisions, -2 to +2 (alp_dfe)
``dec_soft``         2x8    soft values (alp_dfe)
``mu``               4      step exponent of the update
``adapt``            1      update the coefficients
``clear``            1      clear the coefficients
``cfg_cursor``       4      FFE tap loaded with ``cfg_init`` by a clear (alp_ffe)
``cfg_init``         14     FFE cursor value after a clear (alp_ffe)
``cfg_mode_100tx``   1      three-level slicer, build T only (alp_dfe)
``grp_phase``        2      update group of this clock
``op_sel``           1      this bank takes part in a snapshot or preload
``op_snapshot``      1      snapshot slot
``op_preload``       1      preload slot
``pre_data``         384    preload words, lane *l* in bits 16 *l* + 15 : 16 *l*
``cap_valid``        1      capture word valid
``cap_group``        2      group of the capture word
``cap_data``         384    capture words, lane *l* in bits 16 *l* + 15 : 16 *l*
``sat_event``        1      an output, slicer input or coefficient saturated
===================  =====  ===========================================================

Feed-forward equalizer
----------------------

The FFE has 12 taps with 14-bit coefficients over 10-bit samples. The output is
exactly the direct-form convolution, shifted right by 9 and saturated once to
14 bits:

.. math::

   y[n] = \mathrm{sat}_{14}\Big(\big(\textstyle\sum_{k=0}^{11} C_k\, x[n-k]\big) \ggg 9\Big)

The output is in quarter slicer units (``ALP_FFE_Y_FRAC`` is 2), so a
coefficient of 2048 passes the sample through with unit gain in slicer units
and *y* is then four times *x*. The coefficient range is -4 to just under +4.
The AGC target and ``cfg_init`` set the scale together. With the cursor at 2048
the levels in ``x`` sit at 0, +-128 and +-256 slicer units, and with the cursor
at 4096 at half those values. The output range of +-2048 slicer units leaves
room for the echo and NEXT that reach the FFE uncancelled. The sum needs at
most 27 bits, because 12 x 512 x 8192 is below 2^26.

Structure
~~~~~~~~~

The filter is the 2-parallel fast FIR. With *h0[i] = C_2i*, *h1[i] = C_2i+1*,
*xe(t) = x[2t]* and *xo(t) = x[2t + 1]*, three 6-tap subfilters run every clock:

================  =================================  ===================
Subfilter         Sum                                Multipliers
================  =================================  ===================
A (even)          sum of h0[i] xe(t-i)               six of 10 x 14 bits
B (odd)           sum of h1[i] xo(t-i)               six of 10 x 14 bits
C (summed)        sum of (h0[i]+h1[i])(xe+xo)(t-i)   six of 11 x 15 bits
================  =================================  ===================

The even output is A(t) + B(t-1) and the odd output is C(t) - A(t) - B(t).
All sums are exact. C and the difference C - A are kept modulo 2^27, which
loses nothing because the odd output itself always fits 27 bits.

Each subfilter is one module, alp_ffe_tree. It recodes every sample into
radix-4 Booth digits (five for a 10-bit sample, six for the 11-bit summed
sample) and forms one row per digit, 0, c or 2c of the tap's coefficient,
inverted for a negative digit. The rows carry their sign bit inverted instead
of a sign extension, and one constant per subfilter takes the offset back. The
rows, the ones that complete the negations and the constant of all six taps
are added in one expression, so synthesis builds one compressor tree with one
carry-propagate adder per subfilter and no multiplier of its own.

Only the top bits of the outputs go on to the last stage. The even output is
registered after the shift. For the odd output, the bits of C - A above the
fraction are registered together with one borrow bit, which says whether the
9 fraction bits of C - A are smaller than those of B. All 26 bits of B are
registered, because B is also the delayed term of the next even output.

Latency
~~~~~~~

The samples on ``x`` in clock *t* are at tap 0 of the outputs on ``y`` in clock
*t + 3* (``ALP_FFE_LAT``). The products are formed in clock *t + 1*, one clock
after the sample lines take the input, so the coefficients seen by an output
are those of that clock, except that subfilter B of the even output was formed
one clock earlier:

.. math::

   y[2t] &= \mathrm{sat}_{14}\Big(\big(\textstyle\sum_{i=0}^{5} C_{2i}(t+1)\, x[2t-2i]
            + \sum_{i=0}^{5} C_{2i+1}(t)\, x[2t-2i-1]\big) \ggg 9\Big)

   y[2t+1] &= \mathrm{sat}_{14}\Big(\big(\textstyle\sum_{k=0}^{11} C_k(t+1)\, x[2t+1-k]\big) \ggg 9\Big)

Here the *y* values are those on the port in clock *t + 3*. With the
coefficients frozen both lines reduce to the direct form above.

Decision-feedback equalizer
---------------------------

The DFE has 16 taps *b_0* to *b_15* with 12-bit coefficients. Tap *k*
multiplies the decision *k + 1* symbols back. The coefficient has two fraction
bits, so one unit of *b* is a quarter of a slicer unit. The slicer input of
symbol *n* is

.. math::

   z[n] = \mathrm{sat}_{12}\Big(\big(4\,y[n] - \textstyle\sum_{k=0}^{15} b_k\, d[n-1-k]\big) \ggg 2\Big)

which is the only saturation and the only rounding in the DFE. The internal sum
needs 18 bits (4 x 2048 + 16 x 2048 x 2 is below 2^17). With two fraction bits,
one tap can cancel up to four level steps per unit of decision with a resolution
of 1/512 of a level step. That covers the first postcursor of a 100 m-class
channel after the FFE with margin, so ``ALP_DFE_C_W`` stays at 12.

Slicer
~~~~~~

The decision is

.. math::

   d[n] = \mathrm{clamp}\big((z[n] + 64) \ggg 7,\ -L,\ L\big)

with *L* = 2 (levels 0, +-128 and +-256, thresholds at +-64 and +-192). A slicer
input exactly on a threshold takes the upper level, so 64 gives +1 and -64
gives 0. In build T with ``cfg_mode_100tx`` high, *L* is 1 (levels 0 and +-128).

========================  ====================================================
Output                    Value for symbol *n*
========================  ====================================================
``dec_sym``               *d[n]*
``dec_soft``              sat_8(*z[n]* >>> 2)
``eq_err``                *z[n]* - 128 *d[n]*, which always fits 12 bits
========================  ====================================================

Unrolled first tap and latency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each symbol of a clock the DFE forms five candidate slicer inputs, one for
each value of *d[n - 1]*, and slices all of them. The even symbol's candidate is
selected by the odd decision of the previous clock and the odd symbol's by the
even decision just made. Taps 1 to 15 read decisions of earlier clocks only. The
result is the serial recursion above exactly, as long as the decision history
holds legal symbols, which it does from the ninth clock after the DFE starts.

The value on ``y`` in clock *t* produces ``dec_sym``, ``dec_soft`` and
``eq_err`` in clock *t + 1*. The decision feedback loop closes in that one
clock, and every candidate of clock *t* uses the coefficients *b_k(t)*. From
``x`` to ``dec_sym`` the two units take 4 clocks.

Coefficient updates
-------------------

Both banks are split into four groups by tap index modulo 4. In a clock with
``grp_phase`` equal to *g*, lane *l* handles tap 4 *l* + *g* (three lanes in the
FFE, four in the DFE) and loads one of these, highest priority first:

1. the preload word of lane *l*, saturated to the coefficient width, when
   ``op_sel`` and ``op_preload`` are high,
2. the clear value, when ``clear`` is high: ``cfg_init`` for the FFE tap equal
   to ``cfg_cursor`` and zero for every other FFE tap and every DFE tap,
3. the adapted value, when ``adapt`` is high,
4. nothing, and the group keeps its value.

Adaptation
~~~~~~~~~~

Each update uses one error sample. Groups 0 and 2 use the even half of
``eq_err`` and groups 1 and 3 the odd half, both as they are on the port in the
clock of the update (clock *T*). The error is scaled once per clock for all
lanes of the unit:

.. math::

   q(T) = (e + r(T)) \ggg \mu, \qquad r(T) = \mathrm{lfsr}(T) \bmod 2^{\mu}

The dither *r* makes every update unbiased below one coefficient LSB. The
16-bit LFSR of each unit shifts left every clock, taking in bit 15 xor 13 xor 12
xor 10 (polynomial x^16 + x^14 + x^13 + x^11 + 1). During reset it is loaded
with its seed, which it holds in the first clock after reset, and it advances
at the end of every clock after that.

=====  ======  ====================================================================
Unit   Seed    New coefficient of tap *k*
=====  ======  ====================================================================
FFE    0xACE1  sat_14(*C_k* - *s* *q*), *s* = -1 if *x[m - k]* < 0, otherwise +1
DFE    0x1D0F  sat_12(*b_k* + *d[m - 1 - k]* *q*)
=====  ======  ====================================================================

The signs follow from the slicer input, which grows with the FFE output and
falls with the DFE sum. The error on ``eq_err`` in clock *T* belongs to the DFE
input of clock *T - 1*. For the DFE, the symbol *m* in the table is *2T - 2*
for the even groups and *2T - 1* for the odd groups. The FFE pairs the error
with its input of clock *T - 6*, six clocks being ``ALP_FFE_LAT`` plus
``ALP_DFE_LAT``. Counted in samples on ``x``, *m* is *2T - 12* for the even
groups and *2T - 11* for the odd groups. The sample *x[m - k]* that met tap *k*
is then always an even sample, *x* of clock *T - 6 -* floor(*k* / 2). No
product in the update is a true multiplier. The FFE update is a conditional
negation of *q*, and the DFE update a select of 0, *q* or 2 *q* and a
conditional negation.

Snapshot and preload
~~~~~~~~~~~~~~~~~~~~

In a clock where ``op_sel`` and ``op_snapshot`` are high, the values that the
lanes read in that clock appear one clock later on ``cap_data`` (lane *l* in
bits 16 *l* + 15 : 16 *l*, sign-extended), with ``cap_valid`` high and
``cap_group`` equal to the group read. The lanes beyond the last (lane 3 and up
in the FFE, lane 4 and up in the DFE) are zero. A unit that is not capturing
drives zero on all three outputs. A preload word of lane *l* goes into tap
4 *l* + *g*, saturated from 16 bits to 14 bits in the FFE and to 12 bits in the
DFE.

Pipeline and storage
--------------------

Only ``sat_event``, ``cap_valid`` and the dither registers are reset. The
sample lines, pipeline registers, decision history and coefficients have no
reset, so the sequencer must clear both banks before it uses the filters. No
group is written while ``rst_n`` is low, so a clear, preload or update in reset
has no effect.

==================================  ========  ======================================
Storage                             Bits      Contents
==================================  ========  ======================================
FFE sample lines                    120       six clocks of even and odd samples
FFE sign history                    5         signs of five older even samples
FFE subfilter registers             63        A + B of the previous clock and C - A
                                              (top 18 bits each), the odd borrow,
                                              B (26 bits)
FFE output register                 28        ``y``
DFE decision history                51        the last 17 decisions
DFE slicer input register           24        selected slicer inputs
Write registers, FFE and DFE        42, 48    one per lane
Capture registers, FFE and DFE      45, 51    words, group and valid
Dither registers, FFE and DFE       16, 16    one LFSR per unit
Coefficient latches, FFE and DFE    168, 192  the banks
==================================  ========  ======================================

Saturation events
-----------------

``sat_event`` is high for one clock when the FFE output, a selected slicer
input or an adapted coefficient saturated. An output saturation shows in the
clock in which the saturated value is on the port, a coefficient saturation in
the clock after its update. A saturated preload word does not count.

Verification
------------

A bound checker, alp_dfe_serial_check, runs a serial 16-tap DFE beside every
alp_dfe, from the same input and coefficients, and asserts equal decisions,
soft values and errors every clock once the decision history is legal. It also
asserts that the capture bus is zero while idle and that the dither register
never reaches zero. Its source file carries the bind statement, so every test
that compiles it checks every alp_dfe instance. The same equivalence is proved
with SymbiYosys at four taps and reduced widths. The proof assumes equal and
legal decision histories in the first state, and asserts that both histories
stay equal and legal and that decisions and slicer inputs agree in every state.
Soft values and errors are functions of the slicer input and the decision, so
they agree as well.

===================  ============================================================
Test                 What it checks
===================  ============================================================
``eq_ffe_frozen``    FFE output and ``sat_event`` against the direct-form
                     convolution every clock, with random, full-scale and -512
                     samples and random, -8192 and 8191 coefficients
``eq_dfe_serial``    DFE of both builds against the bound serial checker over
                     full-range inputs and coefficients, five and three levels,
                     frozen and adapting
``eq_lanes``         clear, preload saturation, slot priority and snapshots of
                     both banks against a reference of the update rules above,
                     while both filters adapt with random steps, then a reset
                     in mid-traffic and a snapshot from the first clock after
``eq_adapt``         FFE and DFE in a loop on a synthetic channel (precursor
                     0.05, postcursors 0.25, 0.10 and 0.04, noise of about one
                     sample LSB) converge from a cleared start: the MSE of
                     ``eq_err`` falls below 100, which is 22 dB below the level
                     step squared, with no symbol error in the last 16384
                     symbols
``eq_dfe_formal``    unrolled and serial DFE equivalence with four taps, 4-bit
                     coefficients and a 6-bit input, unbounded proof by
                     1-induction
===================  ============================================================
