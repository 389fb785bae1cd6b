Echo and NEXT cancellers
========================

Each pair slice holds one echo canceller (``alp_ec``, 96 taps over the pair's
own transmit line) and one NEXT unit (``alp_next``, three 40-tap cancellers over
the other three pairs' lines). Both compute two estimates per clock, even and
odd, in FFE output units of 1/16 slicer unit, and adapt by delayed LMS with
partial update on the canceller error of alp_dfe. They are built from the same
parts:

===================  ==========================================================
Module               Contents
===================  ==========================================================
``alp_canc_core``    one canceller: coefficient bank, update lanes, tapered product
                     rows and their trees
``alp_canc_lane``    one update lane: group read, update, saturation and the write
                     register
``alp_canc_select``  the slot decode of four lanes
``alp_canc_step``    the error register, the step scaling, the dither LFSR and the
                     rounding compares, shared by every lane of the unit
``alp_sum_tree``     balanced word-level adder tree with a width per term
``alp_coef_bank``    latch bank with one clock gate per update group, shared with
                     the FFE, the DFE and the shadow buffer
===================  ==========================================================

Ports
-----

Both units have the same ports except where noted. The even value of a packed
pair is in the low half.

================  =====  ===========================================================
Port              Width  Meaning
================  =====  ===========================================================
``clk``           1      62.5 MHz clock
``rst_n``         1      synchronous reset, active low
``tx_line``       336    own transmit line, 112 symbols (``alp_ec``)
``tx_lines``      1008   the other three lines in ascending pair order (``alp_next``)
``canc_err``      12     two 6-bit errors from alp_dfe, even in the low half
``mu``            4      step exponent
``adapt``         1      adapt in every slot
``canc_off``      1      estimate zero and no bank write (100BASE-TX mode)
``clear``         1 / 3  write zero in every slot (per canceller in ``alp_next``)
``grp_next``      2      update group of the next clock, registered in the unit as ``grp_phase``
``op_sel``        1 / 3  this bank (per canceller in ``alp_next``) is the target
``op_snapshot``   1      snapshot clock
``op_preload``    1      preload clock
``pre_data``      384    preload words, lane *l* in bits ``[16l+15:16l]``
``cap_valid``     1      capture valid, zero when not selected
``cap_group``     2      group of the captured words, zero when not selected
``cap_data``      384    captured words, zero when not selected
``est``           32     two saturated 16-bit estimates
``sat_event``     1      a coefficient or an estimate saturated
================  =====  ===========================================================

Number formats
--------------

The estimate and the used coefficients are in FFE output units, so an
estimate LSB is 1/16 slicer unit (``ALP_CANC_FRAC``). Every tap keeps a 16-bit
state, but the filter reads only the top bits of it, and how many depends on
the tap. The taps fall into segments of ``ALP_CANC_SEG_TAPS`` (8) taps, and
segment *s* has a used width *W_s* from the taper table in
``rtl/alp_canc_taper.vh``. The state of a tap in segment *s* is its used value
with 16 - *W_s* bits below it, so the state saturates at exactly the range of
the used value and needs no clamp of its own in the filter. The echo filter
also reads the first state bit below the used LSB (``ALP_EC_FINE``), so it
sums in 1/32 slicer unit and rounds the sum back to 1/16 slicer unit. The
NEXT filter reads the used value alone.

==================  ===================================  ======================
Segment (taps)      ``alp_ec`` *W_s*, range              ``alp_next`` *W_s*,
                                                         range
==================  ===================================  ======================
0 (0 to 7)          13, +-256 slicer units               7, +-4
1 to 2 (8 to 23)    10, +-32                             6, +-2
3 (24 to 31)        7, +-4                               5, +-1
4 (32 to 39)        6, +-2                               5, +-1
5 to 6 (40 to 55)   6, +-2
7 to 11 (56 to 95)  5, +-1
==================  ===================================  ======================

=======================  ==================================================
Quantity                 Format
=======================  ==================================================
state *C_k*              16 bits, LSB 2^(W_s - 20) slicer unit, saturating
used value *u_k*         *C_k* ``>>>`` (16 - *W_s*), *W_s* bits
read value *r_k*         *C_k* ``>>>`` (16 - *W_s* - *F*), *W_s* + *F* bits,
                         with *F* = 1 in ``alp_ec`` and 0 in ``alp_next``
symbol *a*               -2..+2, 3-bit code on the line
estimate                 16 bits, 1/16 slicer unit, one saturation point
error *e*                6 bits from ``canc_err``
=======================  ==================================================

A snapshot or preload word is the state as the bank stores it, so its LSB
depends on the segment of its tap. A preload word is taken as it is.

The widths cover two cases. In the back-to-back link, the fixed-point study of
*Number formats* takes the largest used value of each segment in the
double-precision twin over the three gigabit channels, and segments 1 and 2
need 10 bits for the connector of ``long_100m_refl``. In the echo target run
(``tb_echo_target``: PGA code 28, fine gain 1, the FFE at its clear value of
2.25 and -1.125) the echo through the cleared FFE reaches 2,540 in segment 0
(159 slicer units per symbol unit), which needs 13 bits. The largest exact
coefficients of that run, in 1/16 slicer unit, are 50, 43, 37, 23, 17, 20, 13,
9, 11, 7 and 0.7 in the other segments of ``alp_ec`` and 43, 23, 24, 15.6 and
15.8 in the segments of ``alp_next``, so only one NEXT tap (15.6, segment 3)
passes its range, by 0.6 LSB. ``dv/tests/unit/canc/taper_envelope.py`` gives
the envelope of the channel responses for a unit FFE cursor, which the table
no longer follows.

The line codes ``001``, ``010``, ``111`` and ``110`` are +1, +2, -1 and -2. A
code is decoded from its bits alone (bit 0 magnitude 1, bit 1 without bit 0
magnitude 2, bit 2 negative). alp_tx never sends the codes ``011``, ``100``
and ``101``, which therefore read as +1, 0 and -1 in the estimate and in the
update.

Estimate
--------

Let *L_t[i]* be the symbol at line position *i* in clock *t* and *r_k(t)* the
read value of tap *k* as the bank holds it at the end of clock *t*. The bank
holds, at the end of clock *t*, every write issued by the lanes in clock *t - 1*
or earlier. The echo estimate on ``est`` in clock *t* is

.. math::

   \mathrm{est}_{even}(t) = \mathrm{sat}_{16}\Big(\Big\lfloor \frac{1 + \sum_{k=0}^{95} r_k(t-2)\, L_{t-2}[k+1]}{2} \Big\rfloor\Big),
   \qquad
   \mathrm{est}_{odd}(t) = \mathrm{sat}_{16}\Big(\Big\lfloor \frac{1 + \sum_{k=0}^{95} r_k(t-2)\, L_{t-2}[k]}{2} \Big\rfloor\Big)

where sat16 clamps to -32768..32767, so the sum in 1/32 slicer unit is rounded
to nearest, half up. The NEXT estimate is the plain sum of the used values
over the three cancellers, each with 40 taps over its own line, added before
the one saturation. When ``canc_off`` is high in clock *t - 1*, ``est`` is zero in
clock *t*.

The hardware computes the sum without any intermediate rounding or clamping,
so the formula above is bit-exact. Each product is a row of *W_s* + *F* + 1
bits holding 0, *r* or 2\ *r*. For a negative symbol the row is inverted and
the missing +1 is counted, together with the rounding +1 in ``alp_ec``. The counts of positions 1 to 95 (1 to 39 in a NEXT
canceller) are shared by both outputs, and the even output adds position 96
while the odd output adds position 0. In the first clock the rows are summed
by trees whose adders are only as wide as their rows need (three chunks of 32
taps in ``alp_ec``, one chunk of 40 taps per NEXT canceller), the chunks and
the counts are added, and the sum is registered without its fine bit. In the
second clock ``alp_next`` adds the registered sums of its three cancellers.
The sum is then saturated and registered on ``est``. The three are added after
the register because the line inputs, the rows and the trees fill the first
clock of ``alp_next`` in layout.

Adaptation
----------

Each clock one group of taps updates. In a clock *n* with ``grp_phase`` equal
to *g*, lane *l* serves tap *k = 4l + g* of segment *s*. The lane computes
these values.

1. The error *e*: ``canc_err`` is registered, so the lanes in clock *n* use the
   value that was on ``canc_err`` in clock *n - 1*. Even groups (*g* = 0, 2)
   take the even half, odd groups the odd half.
2. The scaled error *E = e · 2^mu*, formed once per unit with the ``mu`` of
   clock *n*. It is zero unless ``adapt`` is high and the slot holds no
   preload, clear or ``canc_off`` (in ``alp_next``, of any of the three
   cancellers).
3. The aligned symbol *a*: *L_n[k + 15]* for an even group and *L_n[k + 14]*
   for an odd group. That symbol was at position *k + 1* (even) or *k* (odd)
   of the line from which the estimate behind *e* was computed, seven clocks
   earlier: two clocks to ``est``, four (``ALP_CANC_ERR_LAT``) to ``canc_err``
   and one in the error register. The farthest position a lane reads is 109,
   inside the 112-symbol line.
4. The magnitude *M = E · |a|* and the fraction width *F_s = W_s* - 2 of the
   segment.
5. The dither *D*, bits *F_s* - 1 to 0 of the dither register in clock *n*,
   the same for every lane of the unit.
6. The adapted value

   .. math::

      A = \mathrm{sat}_{16}\Big(C_k + \mathrm{sign}(a)\Big(\Big\lfloor \frac{M}{2^{F_s}} \Big\rfloor
          + \big[\, M \bmod 2^{F_s} > D \,\big]\Big)\Big)

   where *C_k* is the state read from the bank in clock *n* and the bracket is 1
   when the condition holds and 0 otherwise.

The update is therefore *e · a · 2^(mu - 14)* used LSBs, the same for every
segment, rounded to a state LSB of the segment by a dither that is uniform over
one state LSB. Its mean is exact for any update size, so an update below one
state LSB moves the state by one LSB with the right probability. Over the LFSR
period every *F_s*-bit value of *D* occurs 2^(17 - *F_s*) times, except 0,
which occurs once less. The lanes of one clock share *D*, so their roundings
are correlated, but each is unbiased on its own and the error that a tap
carries into later estimates meets symbols that are independent of it.

The unit forms, once per segment, the whole parts of *E* and 2\ *E* and the
two compares with *D*, and each lane only selects them by its symbol. Whole
parts beyond twice the state range are clamped there, which changes no result
because such an update saturates every state.

For an effective step of 2^g slicer units of tap move per slicer unit of
residual and unit symbol, with the canceller error shift *ERR_SHIFT* of alp_dfe,
set ``mu`` to *g* + ERR_SHIFT + 16. The register defaults, exponents 13, 11, 9
and 5 with error shifts 6, 4, 2 and 1, give the steps 2^-9, 2^-9, 2^-9 and
2^-12.

The dither register is a 17-bit Fibonacci LFSR with the polynomial
*x^17 + x^14 + 1*. One step shifts the register left by one bit and enters
bit 16 XOR bit 13 at bit 0. The register loads 1 in every clock in which
``rst_n`` is low and advances four steps in every other clock, whatever the
unit is doing. In the first clock after reset it holds 1.

Slots
-----

In each clock the lanes load their write registers with one of these values,
highest priority first:

1. the preload word of lane *l* (bits ``[16l+15:16l]`` of ``pre_data``), when
   ``op_sel`` and ``op_preload`` are high,
2. zero, when ``clear`` is high,
3. the adapted value *A*, when ``adapt`` is high,
4. the value read, when none of these is high. The group gate stays closed
   and the bank keeps its values.

The group gate of group *g* opens in the clock after the slot, and the bank is
transparent in its high phase. When ``canc_off`` is high in the slot clock, no
group gate opens, so neither preload nor clear nor adaptation writes the bank,
and the lanes load the value read. A lane loads the value read by adding a zero
step. When ``rst_n`` is low in the slot clock, no group gate opens either, and
the lanes load their write registers as listed above. In ``alp_next``,
``clear[c]`` and ``op_sel[c]`` act on canceller *c* alone, and ``adapt`` acts
on all three. A
preload or clear slot of one NEXT canceller writes the value read back into
the other two, because the unit zeroes its shared step for that slot.

Snapshot
--------

For a clock *t* with ``op_sel`` and ``op_snapshot`` high, the unit presents
its lane write registers in clock *t + 1*. It drives ``cap_valid`` high,
``cap_group`` with the ``grp_phase`` *g* of clock *t*, and ``cap_data`` with
the value that lane *l* loaded for tap *4l + g* at the end of clock *t*.
``alp_next`` sends the words of the canceller whose
``op_sel`` bit was high on lanes 0 to 9 and zero on the others. At most one bit
of its ``op_sel`` may be high. An unselected unit drives zero on all three
outputs. Only ``cap_group`` and the selection are registered for the snapshot.

Each write register holds the state of its group including the slot of clock
*t*. A snapshot in clocks *t0* to *t0 + 3* therefore holds every update issued
before clock *t0 + 4* and none issued in or after it, with each update wholly in
or wholly out. Adaptation continues during the snapshot.

Reset
-----

``rst_n`` is synchronous and active low. While it is low no group gate opens,
so a preload, clear or adapt slot in a reset clock writes nothing, and
``cap_valid``, ``cap_group``, ``cap_data`` and ``sat_event`` are low in the next
clock. The dither register loads 1. The banks, the write registers, the error
register, the pipeline and ``est`` are not reset and keep running, so ``est``
is meaningful only once the banks have been cleared or preloaded after power-up.

Saturation events
-----------------

``sat_event`` is high in clock *t + 1* when, in clock *t*, a lane wrote a
clamped adapted value into the bank, or the estimate registered at the end of clock *t* was clamped.
Estimates are not counted while ``canc_off`` is high.

A clamped estimate counts only when every update group of the unit (of all
three cancellers in ``alp_next``) has had a clear or preload slot after the
last clock with ``rst_n`` low and no later than clock *t - 4*. A clear or
preload slot counts here under ``canc_off`` too. This keeps banks that were
never written after power-up from raising the event.

Latency
-------

=============================================================  ======
Path                                                           Clocks
=============================================================  ======
line to ``est`` (``ALP_CANC_LAT``)                             2
``est`` to its error on ``canc_err`` (``ALP_CANC_ERR_LAT``)    4
``canc_err`` to the lanes that use it                          1
slot to the bank holding the new value                         1
slot to the first estimate that uses the new value             3
snapshot clock to ``cap_data``, its own slot included          1
``canc_off`` to ``est`` zero                                   1
=============================================================  ======

Verification
------------

The unit tests are in ``dv/tests/unit/canc``. One testbench serves both units
(``alp_next`` with ``CANC_NEXT`` defined) and holds its own reference, written
from this page: the integer convolution for the estimates and the update,
dither and slot rules for the states. It reads the taper table, the latencies
and the step shift from the shared headers and nothing else from the design.
It checks ``est`` and ``sat_event`` in every clock and ``cap_valid``,
``cap_group`` and ``cap_data`` in every snapshot clock. A whole snapshot is
compared with the reference state four clocks after its first clock. The bound
checkers in ``dv/checkers/alp_canc_lane_check.sv``,
``dv/checkers/alp_canc_core_check.sv`` and
``dv/checkers/alp_canc_unit_check.sv`` assert that every lane moves its state
in the direction of its update and by at most one LSB more than its whole
part (so no state wraps), that no group gate opens under ``canc_off``, that an
unselected unit drives zero on the capture bus, that at most one NEXT
canceller is selected, and that the estimate is zero after ``canc_off``.
``formal_snapshot`` proves, for one echo and three NEXT cancellers at reduced
size together with alp_coef_ctl and the shadow buffer, that a completed
snapshot holds the bank as the filter used it in clock *t0* + 4 (*Verification*,
Formal proofs).

=====================  ==========================================================
Test                   What it runs
=====================  ==========================================================
``canc_ec_frozen``     preloads random, full-scale and extreme states (-32768,
                       32767), then random, extreme and unused symbol codes
                       with adaptation off; clear, and clear under ``canc_off``
``canc_ec_adapt``      random errors, steps from 0 to 15, adapt on and off,
                       clears, preloads, ``canc_off``, resets of one to four
                       clocks in mid-traffic and snapshots taken while the
                       states adapt, each compared with the reference state
                       four clocks after the first snapshot clock
``canc_ec_track``      4096 updates per tap with ``mu`` 0 and 4 and errors of +1
                       and -1, so that every segment moves by a fraction of its
                       state LSB per update, against double-precision sums
``canc_ec_echo``       closed loop over a synthetic echo path with the far end
                       silent, 2^18 symbols
``canc_next_frozen``   as ``canc_ec_frozen`` for the three NEXT cancellers
``canc_next_adapt``    as ``canc_ec_adapt`` for the three NEXT cancellers
``canc_next_track``    as ``canc_ec_track`` for the three NEXT cancellers
=====================  ==========================================================

The echo test shapes a 100 m-class echo at the subtraction point, in slicer
units per symbol unit and inside the taper ranges: a hybrid term of 34 at tap
0 and smaller terms up to tap 5, a connector reflection of up to 7.9 at taps 15
to 19 and a cable tail from 0.4 with a small ripple. The echo is rounded to the
quarter slicer unit of the FFE output, the estimate is subtracted, and the
residual goes back on ``canc_err`` through the error rule of alp_dfe with the
decisions forced to zero, four clocks after its estimate. The first gear runs
an effective step of 2^-8 with an error shift of 5 (``mu`` 13) for 2^15
symbols. Steps of 2^-8 and 2^-10 with an error shift of 2 (``mu`` 10 and 8)
follow for 49,152 symbols each, then 2^-12 with an error shift of 0 (``mu`` 4)
to the end. The cancellation is measured over the last 2^14 symbols of the
2^18, as the ratio of the echo power to the power of the residual at the
subtraction point, and the test fails below 45 dB.

The tracking test drives a constant error of +1 or -1 with all symbols +1, so
each update of a tap in segment *s* is 2^(mu - F_s) state LSB. Because the
lanes of one clock share the dither, the taps with the same fraction width
deviate together, so the test compares the mean deviation of each such set of
taps with four standard deviations of one tap's dithered roundings. It also
fails if the rms deviation over all taps exceeds twice its expected value.

Results
-------

The figures below are from ``python3 dv/scripts/run_tests.py canc_ec canc_next``
and from the echo test run directly with the seeds named
(``bash dv/tests/unit/canc/run.sh ec echo SEED``).

=================================  ==============================================
Run                                Result
=================================  ==============================================
``canc_`` tests, registered seeds  7 passed
``canc_ec_echo``, seed 4           49.07 dB after 2^18 symbols (target 45 dB),
                                   44.58 dB without the fine bit
echo test, seeds 1 and 2           48.57 and 49.44 dB, 44.17 and 44.58 dB
                                   without the fine bit
``alp_ec`` tracking, taps 0 to 7,  mean deviation +5.75 LSB of a 32 LSB move
``mu`` 4, error +1                 (limit 23.04)
``alp_ec`` tracking, taps 0 to 7,  mean deviation +0.25 LSB of a -32 LSB move
``mu`` 4, error -1                 (limit 23.04)
``alp_ec`` tracking, 3 fraction    mean deviations +0.74 and -3.81 LSB of
bits, ``mu`` 0, error +1 and -1    +-512 LSB moves (limit 85.16)
``alp_next`` tracking, taps 0 to   mean deviations +4.32 and +1.98 LSB of
7, ``mu`` 0, error +1 and -1       +-128 LSB moves (limit 45.04)
=================================  ==============================================

Without the fine bit the echo test is limited by the used-coefficient LSB of
1/16 slicer unit. At the end of a run the used coefficients are off the echo
path by about 0.067 slicer units^2 per unit symbol power, which with the
test's symbol power and the quarter-unit FFE output accounts for the whole
residual. Each state settles where its used value toggles between two
neighbouring levels, which costs about 1/6 LSB^2 per tap, twice what a fixed
rounding to the nearest level would. The fine bit does not change the states
or their updates, but it halves the step between the levels that the filter
sees, and the sum is rounded once at its register, so that cost falls to about
a quarter and the test gains about 4.5 dB.

Area and timing
---------------

``make synth-units`` runs ``syn/synth.tcl`` on ``alp_ec`` and ``alp_next``
alone. The script reads the file list with ``read_slang -D ALP_SYNTH``, keeps
the hierarchy, maps flops and latches with ``dfflibmap`` and the logic with
``abc`` against the IHP SG13G2 typical library, and prints ``stat -liberty``
for every module. For one unit you can run::

   ALP_TOP=alp_ec ALP_FLIST=rtl/alp_build_g.f \
   ALP_LIBERTY=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib \
   ALP_NETLIST=build/canc/alp_ec_net.v yosys -c syn/synth.tcl

With ``ALP_SYNTH`` defined, the coefficient bank instantiates
``sg13g2_dlhrq_1``, the reset latch of the library with its reset tied off
(27.2 um^2 against 30.8 um^2 for ``sg13g2_dlhq_1``), and simulation uses the
behavioural latch. ``syn/sta_unit.tcl`` times the written netlist in OpenSTA
with the slow library (1.08 V, 125 C), a 16 ns clock, 1.5 ns input delay and
no wire load.

The areas below are in um^2 for one unit. The columns marked before are the
units without the taper, with a 14-bit NEXT state, the flop pipeline register
inside the rows and the plain latch. The registers of the first pipeline stage
are counted with the rows before and with the unit now.

=========================================  ==========  ==========  ============  ============
Part                                       ``alp_ec``  ``alp_ec``  ``alp_next``  ``alp_next``
                                           before      now         before        now
=========================================  ==========  ==========  ============  ============
product rows and trees                     183,127     135,647     190,280       150,185
update lanes                               83,941      68,300      98,251        86,326
coefficient bank and group gates           47,523      41,949      52,255        52,690
step, selects, registers, sum, capture     16,881      12,573      21,421        13,070
total                                      331,472     258,469     362,206       302,271
one lane                                   3,487       2,751 to    3,275         2,878
                                           (3,614)     2,878
=========================================  ==========  ==========  ============  ============

The table predates the fine bit of the echo filter. With it the same script
gives 272,959 um^2 for ``alp_ec``, 14,490 um^2 more, nearly all in the rows and
trees, which are one bit wider. For the four instances of each, ``alp_ec``
then comes to 1.092 mm^2 against a budget of 1.05 mm^2 and ``alp_next`` to
1.209 mm^2 against 1.10 mm^2, so the two together are 2.301 mm^2 against 2.15
mm^2. With the earlier taper (EC 12,
9, 9, 5, 5, 5, 5, 5, 4, 4, 4, 3 and NEXT 6, 5, 5, 4, 4) the same script gave
243,264 and 282,250 um^2, so the present widths add 15,205 um^2 per echo
canceller and 20,021 um^2 per NEXT unit, 0.141 mm^2 over the four pair
slices, nearly all of it in the rows and trees. The rows and trees are
smaller than before by the taper and by decoding symbols from their bits. A
lane is smaller because its rounding is a shared compare, its update is only
the whole part of the step, clamped at twice the state range, and the preload
and clear enter through the group read. A lane whose segment has 10 or 13
used bits needs fewer whole bits and is smaller than the others.

With the present taper the worst flop endpoint at the slow corner has 2.82 ns
of slack in ``alp_ec`` and 2.25 ns in ``alp_next`` (2.67 and 2.32 ns with the
earlier taper). It is the path into ``sat_event`` from ``rst_n`` in ``alp_ec``
and from ``canc_off`` in ``alp_next``, through a slot select, a lane's adder
and the saturation flags. One slot select serves four lanes, because a single
one drives every read select of the unit and misses the clock.
