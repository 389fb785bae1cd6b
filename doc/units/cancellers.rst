Echo and NEXT cancellers
========================

Each pair slice holds one echo canceller (``alp_ec``, 96 taps over the pair's
own transmit line) and one NEXT unit (``alp_next``, three 40-tap cancellers over
the other three pairs' lines). Both compute two estimates per clock, even and
odd, in units of 1/8 ADC LSB, and adapt by delayed LMS with partial update.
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

The coefficient state LSB is 1/64 ADC LSB in both units. The filter uses the
top bits of the state, truncated, so the used LSB is 1/8 ADC LSB, the same as
the estimate LSB, and a product needs no shift.

=======================  ================  ================  ======================
Quantity                 ``alp_ec``        ``alp_next``      Note
=======================  ================  ================  ======================
state width              16                13                two's complement
state range              -32768..32767     -4096..4095       saturating
used value *u*           state >>> 3       state >>> 3       13 and 10 bits, floor
symbol                   -2..+2            -2..+2            3-bit code on the line
estimate                 16 bits           16 bits           one saturation point
error *e*                6 bits            6 bits            from ``canc_err``
=======================  ================  ================  ======================

A NEXT state is 13 bits wide. This is the 16-bit state of the formats table
with its range limited to what the ten used bits reach, so the three top bits
are never stored. A snapshot sign-extends it to 16 bits and a preload word is
saturated to the 13-bit range.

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
chunks of 24 rows in ``alp_ec``, two chunks of 20 rows per NEXT canceller) by
balanced trees and registered together with the count. In the second clock the
chunks are added, the count is added as the one correction term of each output,
and the result is saturated and registered on ``est``.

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

      A = \mathrm{sat}_S\Big(\Big\lfloor \frac{C_k \cdot 2^{10} + E \cdot a + D}{2^{10}} \Big\rfloor\Big)

   where *C_k* is the state read from the bank in clock *n* and sat_S clamps
   to the state range of the unit.

The update is therefore *e · a · 2^(mu - 10)* state LSBs, rounded down after
adding a dither that is uniform over one state LSB. Over the LFSR period each
lane's dither takes every 10-bit value 128 times, except 0, which it takes 127
times. The rounding therefore has no bias beyond that missing value for any
update size, and an update below one LSB moves the state by one LSB with the
right probability. With ``mu`` = 10, one unit of *e · a* moves the state by one
LSB (1/64 ADC LSB). ``mu`` = 0 gives 1/1024 of that and ``mu`` = 15 gives 32
LSBs. An ``alp_ec`` used LSB is 8 state LSBs.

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
4. nothing: the group gate stays closed and the bank keeps its values.

The group gate of group *g* opens in the clock after the slot, and the bank is
transparent in its high phase. When ``canc_off`` is high, or ``rst_n`` is low,
in the slot clock, no group gate opens, so neither preload nor clear nor
adaptation writes the bank. In ``alp_next``,
``clear[c]`` and ``op_sel[c]`` act on canceller *c* alone, and ``adapt`` acts
on all three.

Snapshot
--------

In a clock *t* with ``op_sel`` and ``op_snapshot`` high, the unit registers
the states its lanes read in that clock. In clock *t + 1* it drives
``cap_valid`` high, ``cap_group`` with the ``grp_phase`` of clock *t*, and
``cap_data`` with the state of tap *4l + g* in lane *l*, sign-extended to 16
bits. ``alp_next`` sends the words of the canceller whose ``op_sel`` bit is
high on lanes 0 to 9 and zero on the others. At most one bit of its ``op_sel``
may be high. An unselected unit drives zero on all three outputs.

Group *g* is read once in the four clocks of a snapshot, and its last write was
issued at least four clocks before the read. A snapshot taken while the
cancellers adapt therefore holds every update issued in a slot before the first
snapshot clock and none issued in or after it. An update in flight at that clock
is wholly in or wholly out by this rule. Adaptation continues during the
snapshot.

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
snapshot clock to ``cap_data``                                 1
``canc_off`` to ``est`` zero                                   1
=============================================================  ======

Verification
------------

The unit tests are in ``dv/tests/unit/canc``. One testbench serves both units
(``alp_next`` with ``CANC_NEXT`` defined) and holds its own reference, written
from this page: the integer convolution for the estimates and the update,
dither and slot rules for the states. It checks ``est`` and ``sat_event`` in
every clock and ``cap_valid``, ``cap_group`` and ``cap_data`` in every snapshot
clock. The bound checkers in ``dv/checkers/alp_canc_core_check.sv`` and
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
                       states adapt, each compared with the reference state at
                       the first snapshot clock
``canc_ec_track``      8192 updates of 2^-9 state LSB per tap, with positive
                       and negative errors, against a double-precision sum
``canc_ec_echo``       closed loop over a synthetic echo path with the far end
                       silent, 2^18 symbols
``canc_next_frozen``   as ``canc_ec_frozen`` for the three NEXT cancellers
``canc_next_adapt``    as ``canc_ec_adapt`` for the three NEXT cancellers
``canc_next_track``    as ``canc_ec_track`` for the three NEXT cancellers
=====================  ==========================================================

The echo test shapes a 100 m-class echo in the testbench (a hybrid leakage
peak, an exponential cable tail, a connector reflection near tap 46 and a small
ripple). The echo is rounded to a 10-bit ADC sample, the estimate is
subtracted, and the residual goes back on ``canc_err`` through the 6-bit error
rule two clocks after its estimate. The gears run ``mu`` 8 with an error shift
of 3 for the first 2^15 symbols, then ``mu`` 5 and ``mu`` 3 for 49,152 symbols
each, then ``mu`` 1 to the end, all with no shift. The cancellation is measured
over the last 2^14 symbols of the 2^18, as the ratio of the echo power to the
power of the residual at the subtraction point, and the test fails below 45 dB.

The tracking test drives a constant error of +1 or -1 with ``mu`` 1, so each
update is 2^-9 state LSB. It fails if the mean deviation of the states from
the double-precision sums exceeds four standard deviations of the mean of
independent dithered roundings.

Results
-------

=========================  ==============================================
Run                        Result
=========================  ==============================================
echo cancellation, seed 4  45.07 dB after 2^18 symbols (target 45 dB)
echo cancellation, seeds   45.0 to 46.4 dB, seed 9 just below 45.00 dB
1 to 10
tracking, error +1         mean deviation -0.88 LSB of a 16 LSB move
                           (limit 1.63)
tracking, error -1         mean deviation +0.06 LSB of a -16 LSB move
                           (limit 1.63)
=========================  ==============================================

The echo margin is thin. The residual is about 0.4 ADC LSB^2, of which the
ADC rounding gives 0.08 and the truncated used coefficients (1/8 ADC LSB)
about 0.17 for 96 taps of three-level symbols. A finer used LSB from the
fixed-point study is the lever that widens it.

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

The areas below are from that run, in um^2 for one unit.

==========================================  ==========  ==========
Part                                        ``alp_ec``  ``alp_next``
==========================================  ==========  ==========
product rows and first adder stage          222,665     227,264
update lanes                                82,480      92,862
coefficient bank and group gates            47,523      48,553
capture, second stage, estimate, step       35,579      29,840
total                                       388,246     398,520
bottom-up budget (rows, latches, lanes)     302,880     326,760
==========================================  ==========  ==========

The budget counts 72 um^2 per product-row bit, 29 per latch, 2,700 per lane
and 16-bit NEXT states, and it has no capture register. The synthesis gives
80 um^2 per row bit in ``alp_ec`` (82 in ``alp_next``, flops of the first stage
excluded), 30.8 per latch with its gate, 49.0 per flop, and 3,437 and 3,095
per lane. Four pairs of cancellers come to 3.15 mm^2 against 2.51 mm^2 for the
same items in the architecture's budget, a miss of about 0.64 mm^2.

These levers close part of the miss:

* Tap-tapered range, two bits fewer on the later half of every canceller:
  about 0.14 mm^2 at the calibrated row cost.
* Narrower used widths from the fixed-point study: 0.061 mm^2 per EC bit and
  0.079 per NEXT bit for four pairs.
* Capturing the write registers instead of the read values, which removes the
  capture registers (0.11 mm^2 for four pairs). A snapshot would then hold the
  states after the updates issued in its own four slots, which changes the
  snapshot rule of the datapath page.
* A step range of ``mu`` 0 to 11 narrows the lane term by four bits, about
  0.03 mm^2.

With two bits less in each used width, taken from the range, these levers add
up to about 0.56 mm^2, and the cancellers would still be about 0.08 mm^2 over
their share of the budget. The echo margin above leaves no room to coarsen the
used LSB.

The worst flop endpoint at the slow corner has 5.2 ns of slack in ``alp_ec``
(the ``op_preload`` fan-out into the lanes) and 5.8 ns in ``alp_next``. Latch
endpoints borrow at most 0.3 ns.
