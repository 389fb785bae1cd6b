Echo and NEXT cancellers
========================

Each pair slice holds one echo canceller (``alp_ec``, 96 taps over the pair's
own transmit line) and one NEXT unit (``alp_next``, three 40-tap cancellers over
the other three pairs' lines). Both compute two estimates per clock, even and
odd, in units of 1/64 ADC LSB, and adapt by delayed LMS with partial update.
They are built from the same parts:

===================  ==========================================================
Module               Contents
===================  ==========================================================
``alp_canc_core``    one canceller: coefficient bank, update lanes, product rows
                     and the first adder stage
``alp_canc_lane``    one update lane: group read, gradient, dithered rounding,
                     saturation, slot priority and the write register
``alp_canc_step``    the error register, the step scaling and the dither LFSR,
                     shared by every lane of the unit
``alp_sum_tree``     balanced word-level adder tree, also usable by other filters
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
``canc_err``      12     two 6-bit errors, even in the low half
``mu``            4      step exponent
``adapt``         1      adapt in every slot
``canc_off``      1      estimate zero and no bank write (100BASE-TX mode)
``clear``         1 / 3  write zero in every slot (per canceller in ``alp_next``)
``grp_phase``     2      update group of this clock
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

The coefficient state LSB is 1/4096 ADC LSB in both units, except in taps 0
to 7 of ``alp_ec``, the head taps, whose state LSB is 1/256 ADC LSB so that the
hybrid echo fits in 16 bits. The filter uses the top bits of the state,
truncated, so the used LSB is 1/64 ADC LSB in every tap, the same as the
estimate LSB, and a product needs no shift.

=======================  ==================  ================  ========================
Quantity                 ``alp_ec``          ``alp_next``      Note
=======================  ==================  ================  ========================
state width              16                  14                two's complement
state range              -32768..32767       -8192..8191       saturating
state LSB, ADC LSB       1/4096, head 1/256  1/4096
used value *u*           state >>> 6,        state >>> 6       10 bits, head 14 bits,
                         head state >>> 2                      8 bits, floor
used range, ADC LSB      +-8, head +-128     +-2
symbol                   -2..+2              -2..+2            3-bit code on the line
estimate                 16 bits             16 bits           one saturation point
error *e*                6 bits              6 bits            from ``canc_err``
=======================  ==================  ================  ========================

A NEXT state is 14 bits wide, the eight used bits and six below them, so its
range is what the used bits reach. A snapshot sign-extends it to 16 bits and a
preload word is saturated to the 14-bit range. The ``alp_ec`` head taps are
``ALP_EC_HEAD_TAPS`` (8) with ``ALP_EC_HEAD_USE_W`` (14) used bits, and the
other taps use ``ALP_EC_USE_W`` (10) bits. A snapshot or a preload word carries
the state as it is stored, so software reads a head tap in units 16 times
larger than the other taps.

The line codes ``001``, ``010``, ``111`` and ``110`` are +1, +2, -1 and -2.
The codes ``011``, ``100`` and ``101`` never come from alp_tx. The cancellers
treat them as 0 in the estimate and in the update.

Estimate
--------

Let *L_t[i]* be the symbol at line position *i* in clock *t* and *u_k(t)* the
used value of tap *k* as the bank holds it at the end of clock *t*. The bank
holds, at the end of clock *t*, every write issued by the lanes in clock *t - 1*
or earlier. The echo estimate on ``est`` in clock *t* is

.. math::

   \mathrm{est}_{even}(t) = \mathrm{sat}_{16}\Big(\sum_{k=0}^{95} u_k(t-2)\, L_{t-2}[k+1]\Big),
   \qquad
   \mathrm{est}_{odd}(t) = \mathrm{sat}_{16}\Big(\sum_{k=0}^{95} u_k(t-2)\, L_{t-2}[k]\Big)

where sat16 clamps to -32768..32767. The NEXT estimate is the same sum over the
three cancellers, each with 40 taps over its own line, added before the one
saturation. When ``canc_off`` is high in clock *t - 1*, ``est`` is zero in
clock *t*.

The hardware computes the sum without any intermediate rounding or clamping,
so the formula above is bit-exact. For reference, the structure is as follows.
Each product is a row of *w + 1* bits (*w* the used width) holding 0, *u* or
2\ *u* after a sign extension or a left shift. For a negative symbol the row is
inverted, and the missing +1 is counted. The counts of positions 1 to 95 (1 to 39
in a NEXT canceller) are shared by both outputs, and the even output adds position 96 while the odd
output adds position 0. In the first clock the rows are summed in chunks (four
chunks of 22 rows over taps 8 to 95 in ``alp_ec``, two chunks of 20 rows per
NEXT canceller) by balanced trees and registered together with the count. The
eight 15-bit rows of the ``alp_ec`` head taps have a tree and a register of
their own. In the second clock the chunks are added, the head sum and the count
are added as one correction term of each output, and the result is saturated
and registered on ``est``.

Adaptation
----------

Each clock one group of taps updates. In a clock *n* with ``grp_phase`` equal
to *g*, lane *l* serves tap *k = 4l + g*. Tap *k* belongs to canceller *c* in
``alp_next``, and the lane's global index is *m = l* in ``alp_ec`` and
*m = 10c + l* in ``alp_next``. The lane computes these values.

1. The error *e*: ``canc_err`` is registered, so the lanes in clock *n* use the
   value that was on ``canc_err`` in clock *n - 1*. Even groups (*g* = 0, 2)
   take the even half, odd groups the odd half.
2. The scaled error *E = e · 2^mu*, formed once per unit with the ``mu`` of
   clock *n* and shared by all lanes.
3. The aligned symbol *a*: *L_n[k + 11]* for an even group and *L_n[k + 10]*
   for an odd group. This is the symbol that was at position *k + 1* (even) or
   *k* (odd) in the line from which the estimate behind *e* was computed, five
   clocks earlier.
4. The dither *D*, a 10-bit unsigned value whose bit *j* is bit
   *(7m + j) mod 17* of the dither register in clock *n*.
5. The adapted value

   .. math::

      A = \mathrm{sat}_S\Big(\Big\lfloor \frac{C_k \cdot 2^{F} + E \cdot a + D \cdot 2^{F - 10}}{2^{F}} \Big\rfloor\Big)

   where *C_k* is the state read from the bank in clock *n*, sat_S clamps
   to the state range of the unit, and *F* is 10, or 14 in lanes 0 and 1 of
   ``alp_ec``, which serve the head taps.

The update is therefore *e · a · 2^(mu - F)* state LSBs, rounded down after
adding a dither that is uniform over one state LSB. A head tap's state LSB is
16 times coarser and its lane rounds 4 bits further down, so one step moves
every tap by the same amount in ADC LSB. The 4 bits below the dither of a head
lane are zero, which leaves a bias below 1/1024 of a head state LSB per
update. Over the LFSR period each
lane's dither takes every 10-bit value 128 times, except 0, which it takes 127
times. The rounding therefore has no bias beyond that missing value for any
update size, and an update below one LSB moves the state by one LSB with the
right probability. With ``mu`` = 10, one unit of *e · a* moves the state by one
LSB (1/4096 ADC LSB). ``mu`` = 0 gives 1/1024 of that and ``mu`` = 15 gives 32
LSBs. A used LSB is 64 state LSBs, or 4 in a head tap.

For a step of 2^g ADC LSB of tap move per ADC LSB of residual and unit symbol,
with the canceller error shift *s* of alp_afe_ctl, set ``mu`` to *g + 16 + s*.
With the error shift at 4, the gears of 2^-5, 2^-6, 2^-8 and 2^-11 take ``mu``
15, 14, 12 and 9.

The dither register is a 17-bit Fibonacci LFSR with the polynomial
*x^17 + x^14 + 1*. One step shifts the register left by one bit and enters
bit 16 XOR bit 13 at bit 0. The register loads 1 in every clock in which
``rst_n`` is low and advances four steps in every other clock, whatever the
unit is doing. In the first clock after reset it holds 1.

Slots
-----

In each clock the lanes load their write registers with one of these values,
highest priority first:

1. the preload word of lane *l* (bits ``[16l+15:16l]`` of ``pre_data``),
   saturated to the state range, when ``op_sel`` and ``op_preload`` are high,
2. zero, when ``clear`` is high,
3. the adapted value *A*, when ``adapt`` is high,
4. the value read, when none of these is high. The group gate stays closed
   and the bank keeps its values.

The group gate of group *g* opens in the clock after the slot, and the bank is
transparent in its high phase. When ``canc_off`` is high, or ``rst_n`` is low,
in the slot clock, no group gate opens, so neither preload nor clear nor
adaptation writes the bank, and the lanes load the value read. A lane loads the
value read by adding a zero step, because ``alp_canc_step`` forces the error to
zero whenever the slot does not adapt. In ``alp_next``,
``clear[c]`` and ``op_sel[c]`` act on canceller *c* alone, and ``adapt`` acts
on all three.

Snapshot
--------

For a clock *t* with ``op_sel`` and ``op_snapshot`` high, the unit presents
its lane write registers in clock *t + 1*. It drives ``cap_valid`` high,
``cap_group`` with the ``grp_phase`` *g* of clock *t*, and ``cap_data`` with
the value that lane *l* loaded for tap *4l + g* at the end of clock *t*,
sign-extended to 16 bits. ``alp_next`` sends the words of the canceller whose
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
clamped value into the bank (an adapted value or a preload word outside the
state range), or the estimate registered at the end of clock *t* was clamped.
Estimates are not counted while ``canc_off`` is high.

Latency
-------

=============================================================  ======
Path                                                           Clocks
=============================================================  ======
line to ``est`` (``ALP_CANC_LAT``)                             2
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
dither and slot rules for the states. It checks ``est`` and ``sat_event`` in
every clock and ``cap_valid``, ``cap_group`` and ``cap_data`` in every snapshot
clock. A whole snapshot is compared with the reference state four clocks after
its first clock. The bound checkers in ``dv/checkers/alp_canc_core_check.sv`` and
``dv/checkers/alp_canc_unit_check.sv`` assert that no adapted state moves by
more than 2048 LSBs in one update (so none wraps), that no group gate opens
under ``canc_off``, that an unselected unit drives zero on the capture bus, that
at most one NEXT canceller is selected, and that the estimate is zero after
``canc_off``.

=====================  ==========================================================
Test                   What it runs
=====================  ==========================================================
``canc_ec_frozen``     preloads random, full-scale and extreme states (-32768,
                       32767), then random, extreme and illegal symbols with
                       adaptation off; clear, and clear under ``canc_off``
``canc_ec_adapt``      random errors, steps from 0 to 15, adapt on and off,
                       clears, preloads, ``canc_off``, resets of one to four
                       clocks in mid-traffic and snapshots taken while the
                       states adapt, each compared with the reference state
                       four clocks after the first snapshot clock
``canc_ec_track``      8192 updates of 2^-9 state LSB per tap (2^-13 in the head
                       taps), with positive and negative errors, against a
                       double-precision sum
``canc_ec_echo``       closed loop over a synthetic echo path with the far end
                       silent, 2^18 symbols
``canc_next_frozen``   as ``canc_ec_frozen`` for the three NEXT cancellers
``canc_next_adapt``    as ``canc_ec_adapt`` for the three NEXT cancellers
``canc_next_track``    as ``canc_ec_track`` for the three NEXT cancellers
=====================  ==========================================================

The echo test shapes a 100 m-class echo in the testbench (a hybrid leakage
peak of 124 ADC LSB per symbol unit at tap 0, inside the head taps' range, an
exponential cable tail, a connector reflection near tap 46 and a small
ripple). The echo is rounded to a 10-bit ADC sample, the estimate is
subtracted, and the residual goes back on ``canc_err`` through the 6-bit error
rule two clocks after its estimate. The first gear runs an effective step of
2^-8 with an error shift of 6 (``mu`` 14) for 2^15 symbols. Steps of 2^-8 and
2^-10 with an error shift of 3 (``mu`` 11 and 9) follow for 49,152 symbols each,
then 2^-12 (``mu`` 7) to the end. The cancellation is measured
over the last 2^14 symbols of the 2^18, as the ratio of the echo power to the
power of the residual at the subtraction point, and the test fails below 45 dB.

The tracking test drives a constant error of +1 or -1 with ``mu`` 1, so each
update is 2^-9 state LSB, or 2^-13 in a head tap. It fails if the mean deviation of the states from
the double-precision sums exceeds four standard deviations of the mean of
independent dithered roundings.

Results
-------

The figures below are from ``python3 dv/scripts/run_tests.py canc_`` and from
the echo test run directly with seeds 1 to 10.

=========================  ==============================================
Run                        Result
=========================  ==============================================
echo cancellation, seed 4  52.00 dB after 2^18 symbols (target 45 dB)
echo cancellation, seeds   51.9 to 52.1 dB
1 to 10
``alp_ec`` tracking,       mean deviation -0.93 LSB of a 16 LSB move
error +1                   (limit 1.63)
``alp_ec`` tracking,       mean deviation -0.53 LSB of a -16 LSB move
error -1                   (limit 1.63)
``alp_next`` tracking,     mean deviation -0.81 LSB of a 16 LSB move
error +1                   (limit 1.46)
``alp_next`` tracking,     mean deviation +0.07 LSB of a -16 LSB move
error -1                   (limit 1.46)
=========================  ==============================================

The residual of the echo test is 0.090 ADC LSB^2, and the rounding of the ADC
sample alone gives about 0.083, so the used coefficients at 1/64 ADC LSB no
longer limit the figure. The same test and channel on the previous formats
(1/8 ADC LSB used, 1/64 ADC LSB state) gave 45.22 dB.

Without the dither, a truncating update would leave the positive case 16 LSBs
short and move the negative case by 8192 LSBs instead of 16.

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

``syn/sta_unit.tcl`` times the written netlist in OpenSTA with the slow library
(1.08 V, 125 C), a 16 ns clock, 1.5 ns input delay and no wire load.

The areas below are from ``make synth-units``, in um^2 for one unit.

==============================================  ==========  ============
Part                                            ``alp_ec``  ``alp_next``
==============================================  ==========  ============
product rows and first adder stage              183,127     190,280
update lanes                                    83,941      98,251
coefficient bank and group gates                47,523      52,255
second stage, estimate, step, snapshot select   16,881      21,421
total                                           331,472     362,206
with 1/8 ADC LSB used values and capture flops  388,246     398,520
bottom-up budget (rows, latches, lanes)         302,880     326,760
==============================================  ==========  ============

The narrower used widths saved about 38,600 um^2 in ``alp_ec`` and 28,000 in
``alp_next``, although the NEXT state grew by one bit. Presenting the write
registers instead of capture flops saved about 18,000 and 8,000 more. Four pairs
of cancellers now come to 2.78 mm^2 against 2.52 mm^2 for the same items in the
architecture's budget, a miss of about 0.26 mm^2 (0.64 mm^2 before).

Tap-tapered range, with fewer used bits on the later taps of every canceller,
is the lever that remains. Its saving on the narrower rows has not been
estimated. The step range is no longer a lever, because gear 0 uses ``mu`` 15.

The worst flop endpoint at the slow corner has 2.8 ns of slack in ``alp_ec``
and 3.1 ns in ``alp_next``. In both it is the path from ``canc_off`` through
the step gate and a lane's adder into the saturation flag. The bank latches of
``alp_ec`` borrow 0.28 ns from the write registers.
