Equalizers
==========

Every pair has one feed-forward equalizer (alp_ffe) and one decision-feedback
equalizer with its slicer (alp_dfe). The FFE scales the samples, echo and
NEXT included, into quarter slicer units. The DFE subtracts the echo and NEXT
estimates, removes the postcursor tail with past decisions, slices and returns
the error that both filters, the cancellers, timing, baseline wander and the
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
``ec_est``           2x16   echo estimate in 1/16 slicer unit (alp_dfe)
``next_est``         2x16   sum of the NEXT estimates in 1/16 slicer unit (alp_dfe)
``eq_err``           2x12   slicer error, an output of alp_dfe and an input of alp_ffe
``hold_cursor``      1      keep FFE tap ``cfg_cursor`` while adapting (alp_ffe)
``canc_err``         2x6    canceller error (alp_dfe)
``dec_sym``          2x3    decisions, -2 to +2 (alp_dfe)
``dec_soft``         2x8    soft values (alp_dfe)
``mu``               4      step exponent of the update
``adapt``            1      update the coefficients
``clear``            1      clear the coefficients
``cfg_cursor``       4      FFE tap loaded with ``cfg_init`` by a clear (alp_ffe)
``cfg_init``         14     FFE cursor value after a clear (alp_ffe)
``far_silent``       1      far end silent: decisions 0, no feedback (alp_dfe)
``five_level``       2      five-level slicer for the even (bit 0) and odd symbol (alp_dfe)
``err_shift``        4      right shift of the canceller error (alp_dfe)
``cfg_mode_100tx``   1      three-level slicer for both symbols, build T only (alp_dfe)
``grp_phase``        2      update group of this clock
``op_sel``           1      this bank takes part in a snapshot or preload
``op_snapshot``      1      snapshot slot
``op_preload``       1      preload slot
``pre_data``         384    preload words, lane *l* in bits 16 *l* + 15 : 16 *l*
``cap_valid``        1      capture word valid
``cap_group``        2      group of the capture word
``cap_data``         384    capture words, lane *l* in bits 16 *l* + 15 : 16 *l*
``cursor_sign``      1      the FFE tap ``cfg_cursor`` is negative (alp_ffe)
``ffe_tilt``         15     FFE tap ``cfg_cursor`` - 1 minus tap ``cfg_cursor`` + 1,
                            negated on a negative cursor, registered (alp_ffe)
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
The AGC target and ``cfg_init`` set the scale together. In the pair slice
``cfg_init`` is FFE_INIT.INIT, except while the sequencer's acquisition
clears the FFE, when it is the pair's own cursor preset (*Converter
control*, Cursor preset). With the cursor at 2048
the levels in ``x`` sit at 0, +-128 and +-256 slicer units, and with the cursor
at 4096 at half those values. The output range of +-2048 slicer units leaves
room for the echo and NEXT that reach the FFE uncancelled. The sum needs at
most 27 bits, because 12 x 512 x 8192 is below 2^26.

``cursor_sign`` is the sign bit of *C_c(t)*, with *c* the value of
``cfg_cursor`` in clock *t*, and is 0 when ``cfg_cursor`` is 12 or more. It is
not registered. The baseline-wander loop of *Converter control* takes the
sign of the FFE's gain at DC from it, because the cursor is the largest tap.
``ffe_tilt`` in clock *t + 1* is *C_(c-1)(t) - C_(c+1)(t)* in coefficient
LSBs when ``cursor_sign`` is 0 in clock *t*, and *C_(c+1)(t) - C_(c-1)(t)*
when it is 1, exact in 15 bits, with a tap outside the bank read as zero. It
feeds the anchor of *Timing recovery*. The sign of the cursor is taken out
because an FFE and its negative need the same anchor, and a negative cursor
(a negative ``cfg_init``) would otherwise turn the anchor against the loop.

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

The DFE holds the canceller subtraction point, 16 feedback taps *b_0* to *b_15*
and the slicer. Tap *k* multiplies the decision *k + 1* symbols back. The
coefficients have 16 bits with an LSB of 1/64 slicer unit (``ALP_DFE_C_FRAC``
is 4 bits below the quarter unit of *u*), so taps 0 to 3 reach +-512 slicer
units. Taps 4 to 15 keep the same LSB with fewer used bits, and each group of
four taps saturates at its own range:

==========  =========  ==============================
Taps        Used bits  Range (slicer units)
==========  =========  ==============================
0 to 3      16         -512 to 511.98
4 to 7      12         -32 to 31.98
8 to 11     12         -32 to 31.98
12 to 15    12         -32 to 31.98
==========  =========  ==============================

The widths are ``ALP_DFE_SEG_WIDTHS`` in ``alp_dfe_taper.vh``. They hold every
value that the fixed-point model reached on the gigabit channels (*Number
formats*, DFE taper). For symbol *n* the DFE forms

.. math::

   r[n] &= 4\,y[n] - \mathrm{ec}[n] - \mathrm{next}[n]

   u[n] &= r[n] \ggg 2

   z_f[n] &= 16\,u[n] - \textstyle\sum_{k=0}^{15} b_k\, d[n-1-k]

   z_q[n] &= z_f[n] \ggg 4

   z[n] &= \mathrm{sat}_{12}\big(z_q[n] \ggg 2\big)

The residual *r* is in 1/16 slicer unit (18 bits), *u* and *z_q* are in quarter
slicer units (16 and 17 bits), *z_f* is in 1/64 slicer unit (21 bits), and *z*
is the slicer input in slicer units. *r*, *u* and *z_f* are exact, and the
saturation of *z* is the only one before the slicer. *z_f* fits 21 bits because
16 *u* is at most 2^19 and the tap sum at most 2 (4 x 2^15 + 12 x 2^11) =
311,296 in magnitude, with every tap at the end of its range.

Slicer
~~~~~~

The slicer has two alphabets, and a slicer input exactly on a threshold takes
the upper level.

=============  ==================  ==========================================
Alphabet       Levels of *d*       Thresholds on *z*
=============  ==================  ==========================================
five levels    -2, -1, 0, +1, +2   -192, -64, +64, +192
three levels   -2, 0, +2           -128, +128
=============  ==================  ==========================================

Symbol *n* is sliced at five levels when its bit of ``five_level`` is high in
the clock in which its *y* is on the input, and, in build T, ``cfg_mode_100tx``
is low. Otherwise it is sliced at three levels. Every threshold is a multiple of
64 within the 12-bit range, so the decision depends only on *z_f* >>> 12 and the
saturation of *z* never changes it.

While ``far_silent`` is high in the clock in which the symbol's *y* is on the
input, the decision is 0 and no tap contributes, so *z_q* equals *u* and both
errors carry the residual at the subtraction point. The decisions forced to 0
enter the history like any other.

========================  ====================================================
Output                    Value for symbol *n*
========================  ====================================================
``dec_sym``               *d[n]*
``dec_soft``              sat_8(*z[n]* >>> 2)
``eq_err``                *z[n]* - 128 *d[n]*, which always fits 12 bits
``canc_err``              sat_6((*z_q[n]* - 512 *d[n]*) >>> ``err_shift``)
========================  ====================================================

Pipeline and unrolled first tap
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DFE works on the two symbols of a clock together in three stages. For
``y``, ``ec_est`` and ``next_est`` on the inputs in clock *t* (symbols *2t*
and *2t + 1*):

1. In clock *t*, *u* is formed and registered.
2. In clock *t + 1*, one compressor tree per symbol adds *u* and the taps whose
   decisions came out in clock *t - 1* or before, and the partial sum is
   registered.
3. In clock *t + 2*, the taps whose decisions came out in clock *t + 1* are
   added, and for each symbol five candidates are formed, one for each value
   *v* of the previous decision, by subtracting *v b_0*. Every candidate is
   sliced. The even symbol's candidate is selected by the odd decision of the
   previous clock, and the odd symbol's by the even decision just selected. The
   decisions and the selected *z_q* are registered. This stage closes the
   decision feedback in one clock.

Each term reads its coefficient in the clock in which it is added.

========  ===============================  ===============================
Symbol    Coefficients of clock *t + 1*    Coefficients of clock *t + 2*
========  ===============================  ===============================
*2t*      *b_2* to *b_15*                  *b_0*, *b_1*
*2t + 1*  *b_3* to *b_15*                  *b_0*, *b_1*, *b_2*
========  ===============================  ===============================

``dec_sym``, ``dec_soft`` and ``eq_err`` of these symbols are on the ports in
clock *t + 3* (``ALP_DFE_LAT``), and ``canc_err`` in clock *t + 4*
(``ALP_CANC_ERR_LAT``) with the ``err_shift`` that was on the input in clock *t
+ 3*. With the coefficients frozen, the outputs are those of the serial
recursion above, as long as the decision history holds legal symbols, which it
does from the ninth clock after the DFE starts.

A product of a coefficient and a decision is a select of 0, *b* or 2 *b*,
inverted for a positive decision. A row is one bit wider than the used bits of
its tap and carries its sign bit inverted instead of a sign extension, one
constant per tree takes the offsets back, and the ones that complete the
inversions enter the same tree. The even symbol's selection
is known at the start of the clock, so its slicer input is formed again from the
base and the selected first-tap row, and its five candidates only produce the
bits of *z_f* from 2^12 up that the slicer needs. The odd symbol's selection comes late,
so its slicer input is the selected candidate.

Coefficient updates
-------------------

Both banks are split into four groups by tap index modulo 4. In a clock with
``grp_phase`` equal to *g*, lane *l* handles tap 4 *l* + *g* (three lanes in the
FFE, four in the DFE) and loads one of these, highest priority first:

1. the preload word of lane *l*, saturated to the used width of the tap, when
   ``op_sel`` and ``op_preload`` are high,
2. the clear value, when ``clear`` is high: ``cfg_init`` for the FFE tap equal
   to ``cfg_cursor``, -(``cfg_init`` >>> 1) for FFE tap ``cfg_cursor`` + 1 and
   zero for every other FFE tap and every DFE tap,
3. the adapted value, when ``adapt`` is high, except that FFE tap
   ``cfg_cursor`` keeps its value while ``hold_cursor`` is high,
4. nothing, and the group keeps its value.

A held cursor tap raises no saturation event.

The tap after the cursor is loaded because, in the reference model, an FFE
cleared to its cursor alone lets the slave's decision-directed start on the
100 m-class channel lock one symbol late. With a cursor of 4608 (2.25) the tap
after it takes -2304. When ``cfg_cursor`` is 11, the last tap, a clear loads
the cursor only. The negation cannot overflow, because ``cfg_init`` >>> 1 lies
between -4096 and 4095.

Adaptation
~~~~~~~~~~

Each update uses one error sample *e* of ``eq_err``. Groups 0 and 2 use the
even half and groups 1 and 3 the odd half, both as they are in the clock of
the update (clock *T*). The error is scaled once per clock for all lanes of the
unit, in coefficient LSBs, so the DFE shifts it left by its 4 fraction bits
first (*F* is 0 in the FFE and 4 in the DFE):

.. math::

   q(T) = (2^F e + r(T)) \ggg \mu, \qquad r(T) = \mathrm{lfsr}(T) \bmod 2^{\mu}

The dither *r* makes every update unbiased below one coefficient LSB. The
16-bit LFSR of each unit shifts left every clock, taking in bit 15 xor 13 xor 12
xor 10 (polynomial x^16 + x^14 + x^13 + x^11 + 1). During reset it is loaded
with its seed, which it holds in the first clock after reset, and it advances
at the end of every clock after that.

=====  ======  ====================================================================
Unit   Seed    New coefficient of tap *k*
=====  ======  ====================================================================
FFE    0xACE1  sat_14(*C_k* - *s* *q*), *s* = -1 if *x[m - k]* < 0, otherwise +1
DFE    0x1D0F  sat_W(*b_k* + *d[m - 1 - k]* *q*), W the used bits of tap *k*
=====  ======  ====================================================================

The signs follow from the slicer input, which grows with the FFE output and
falls with the DFE sum. The error on ``eq_err`` in clock *T* belongs to the DFE
input of clock *T - 3*. For the DFE, the symbol *m* in the table is *2T - 6*
for the even groups and *2T - 5* for the odd groups, and the decision
*d[m - 1 - k]* is the one that was on ``dec_sym`` in clock *T -* floor((*k* +
2 - *g* mod 2) / 2). The FFE pairs the error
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
4 *l* + *g*, saturated from 16 bits to 14 bits in the FFE and to the used width
of the tap in the DFE.

Pipeline and storage
--------------------

Only ``sat_event``, ``cap_valid``, the dither registers and the DFE's loaded
flags are reset. The sample lines, pipeline registers, decision history and
coefficients have no reset, so the sequencer must clear both banks before it uses the filters. No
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
DFE subtraction register            32        *u* of both symbols
DFE partial sum register            42        stage 2 sums of both symbols
DFE level and silence flags         6         stages 1 and 2
DFE decision history                51        the last 17 decisions
DFE slicer input register           34        selected *z_q* of both symbols
DFE canceller error register        12        ``canc_err``
DFE loaded flags                    6         groups written, and its delay
Write registers, FFE and DFE        42, 52    one per lane, at its used width
Capture registers, FFE and DFE      45, 55    words, group and valid
Dither registers, FFE and DFE       16, 16    one LFSR per unit
Coefficient latches, FFE and DFE    168, 208  the banks, one per DFE lane
==================================  ========  ======================================

Saturation events
-----------------

``sat_event`` is high for one clock when the FFE output, a slicer input *z* or
an adapted coefficient saturated. An FFE output saturation shows in the clock
in which the saturated value is on the port, a slicer input saturation one
clock after the symbol's outputs are on the ports, and a coefficient saturation
in the clock after its update. A saturated preload word does not count, and
neither do the soft value and canceller error clamps.

The DFE counts a saturation only once a clear or a preload has written each of
its four groups since reset, and a slicer input only if its partial sum was
formed after that. The datapath registers and the bank hold no defined value
after power-up, so without this the saturation status could be set before the
sequencer has cleared the filter.

Verification
------------

A bound checker, alp_dfe_serial_check, runs a serial 16-tap DFE beside every
alp_dfe, from the same ports (``y``, both estimates, ``far_silent``,
``five_level``, ``cfg_mode_100tx``) and coefficients, with the coefficient
clocks of the table above. It asserts equal decisions, soft values and slicer
errors every clock once the decision history is legal, and equal canceller
errors one clock later. It also asserts that the capture bus is zero while idle
and that the dither register never reaches zero. Its source file carries the
bind statement, so every test that compiles it checks every alp_dfe instance.

A second bound checker, alp_ffe_hold_check, asserts that the cursor tap keeps
its value once ``hold_cursor`` has been high for three clocks without a clear
or preload.

The same equivalence, from the subtraction point on, is proved with SymbiYosys
on alp_dfe_core at four taps, 4-bit coefficients with 3 used bits on tap 3, 2
coefficient bits below the quarter unit, a 5-bit FFE output, 6-bit estimates
and a level step of 4 slicer units, with both alphabets and the silent mode per
clock. The serial side starts from the unrolled history and
runs on its own once the pipeline is full. From then on the proof asserts that
both histories stay equal and legal and that the exact slicer inputs agree.
Soft values and both errors are functions of the slicer input and the decision,
so they agree as well.

===================  ============================================================
Test                 What it checks
===================  ============================================================
``eq_ffe_frozen``    FFE output and ``sat_event`` against the direct-form
                     convolution every clock, with random, full-scale and -512
                     samples and random, -8192 and 8191 coefficients
``eq_dfe_serial``    no saturation event before the first preload with full-scale
                     inputs and random bank contents, then the
                     DFE of both builds against the bound serial checker over
                     full-range inputs, estimates and coefficients, five and
                     three levels and the level bits changing per clock, the
                     100BASE-TX mode, the far end silent in runs, random error
                     shifts, frozen and adapting
``eq_lanes``         FFE clears with odd and extreme ``cfg_init`` and the
                     cursor on and past the last tap, then clear, preload
                     saturation, slot priority and snapshots of both banks
                     against a reference of the update rules above, while
                     both filters adapt with random steps, then a reset
                     in mid-traffic and a snapshot from the first clock after,
                     with random estimates, level bits and silent runs on the
                     DFE
``eq_adapt``         FFE and DFE in a loop on a synthetic channel (precursor
                     0.05, postcursors 0.25, 0.10 and 0.04, noise of about one
                     sample LSB) converge from a cleared start: the MSE of
                     ``eq_err`` falls below 100, which is 22 dB below the level
                     step squared, with no symbol error in the last 16384
                     symbols
``eq_hold``          on the training alphabet, the FFE starts decision-directed
                     from a cursor preset at the level gain with the cursor
                     held while the DFE adapts too, and then both track with
                     the cursor free: the held tap never changes while tap 4
                     does, the cursor moves once it is free, and the final
                     16384 symbols carry no symbol error with a share of zero
                     decisions of 0.45 to 0.55
``eq_dfe_formal``    unrolled and serial DFE equivalence with its subtraction
                     point at reduced size, unbounded proof by 4-induction
===================  ============================================================
