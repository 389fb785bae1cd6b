Timing recovery (alp_timing)
============================

alp_timing drives the four 7-bit phase codes of the AFE. In master mode it runs
a one-time phase search per pair and then holds the codes. In slave mode the
code of pair A steers the end's clock through a Mueller-Muller loop, and codes
B to D are static offsets found by the same search. Code 0 is the reset value,
and a higher code samples later by 1/128 symbol per step.

In the formulas below, ``>>>`` is an arithmetic right shift (floor), and
``sat_n(v)`` clamps *v* to the range of an *n*-bit two's complement number.

Ports
-----

====================  =====  =====================================================
Port                  Dir    Meaning
====================  =====  =====================================================
``cfg_role_master``   in     master mode when high, slave mode when low
``cfg_mode_100tx``    in     100BASE-TX: the loop runs as in slave mode
``cfg_t_dwell``       in     clocks of energy accumulation per code (0 acts as 1)
``ffe_x``             in     FFE inputs of all pairs (search energy)
``dec_sym``           in     decisions of all pairs
``eq_err``            in     slicer errors of all pairs
``kp``, ``ki``        in     proportional and integral shifts of the loop
``search_start``      in     one-clock pulse: start the phase search
``loop_run``          in     let the slave loop run
``loop_hold``         in     hold the loop frequency, ignore the detector
``det_mask``          in     per pair, include the pair's detector in the loop
``energy_det``        in     per pair, energy detected on the pair
``held_load``         in     load ``held_phase`` and ``held_freq``
``search_done``       out    the searched codes are in place
``phase_code``        out    phase codes of pairs A to D, pair A in the low bits
``loop_freq``         out    integral term of the loop (see below)
``sat_event``         out    one-clock pulse on saturation
====================  =====  =====================================================

Phase search
------------

A pulse on ``search_start`` clears ``search_done`` and starts the search. In
master mode it covers all four pairs, and in slave mode pairs B to D while the
loop keeps steering pair A. Pair A takes part only while the unit stays in
master mode outside 100BASE-TX. The searched pairs move together, each with its own
energy accumulator and best-energy register. For each code from 0 to 127 the
unit puts the code on the searched pairs, waits 32 clocks for the AFE and the
receive path to settle, and then accumulates the energy of every searched pair
over ``cfg_t_dwell`` clocks:

``E = sat_20(E + ((|x_even| + |x_odd|) >> 2))``

where *x* are the pair's ``ffe_x`` samples and ``|x|`` is the one's complement
magnitude (*x* for positive *x*, *-x - 1* for negative *x*). The two low bits
of each clock's sum are dropped because the dwell averages over many clocks.
In the clock after the last dwell clock, each pair compares *E* with its best
energy so far and keeps *E* and the code if *E* is strictly greater, so the
lowest code wins a tie. The best energy starts at zero, so a pair with no energy at all ends on
code 0. A search takes 128 * (33 + ``cfg_t_dwell``) clocks.

After code 127 the searched pairs take their best codes and ``search_done``
rises in the same clock. The codes then stay fixed until the next
``search_start`` or ``held_load``. A ``search_start`` during a search restarts
it. Keep the product of ``cfg_t_dwell`` and half the mean magnitude below 2^20,
because a saturated energy raises ``sat_event`` and makes codes tie. At full
scale this allows a dwell of 4096 clocks.

Slave loop
----------

Detector
~~~~~~~~

The detector uses the decisions *a* and errors *e* of the pairs that it
includes. Each error is first reduced to 8 bits as ``e >>> 4``. For each
included pair, with *a'* and *e'* the odd decision and reduced error of the
previous clock,

``z_even = e_even * a' - e' * a_even``

``z_odd = e_odd * a_even - e_even * a_odd``

and the detector output *D* is the sum of both terms over the included pairs,
exact in 14 bits. The products are formed by selecting *e* or *2e* and
inverting, with the ones of the inverted terms added in the pair's sum. The
decision codes -4, -3 and +3 count as zero. Because the soft value is
``128 * a + e``, this is the Mueller-Muller detector on the soft values. *D* is
registered, so the decisions of clock *n* act on the loop in clock *n + 1*.

The sequencer chooses the included pairs through ``det_mask``: pair A alone
until the other pairs have their codes (and in the equalizer acquisition,
until each of them has passed its check), then every pair, and the receive
pair alone in 100BASE-TX mode.

Loop filter
~~~~~~~~~~~

The integral term is a 24-bit signed register *F* (reset 0), and ``loop_freq``
is its top 16 bits, ``F >>> 8``. The phase register *P* is 17-bit signed with 16
fractional bits of a code (reset 0). The proportional term is

``prop = sat_16(D * 2^(16 - kp))``

In a clock with ``loop_run`` high in slave mode or 100BASE-TX mode:

``F = sat_24(F + floor(D * 2^(12 - ki)))``

``P1 = P + prop + loop_freq``

using *F* from before the update. The loop holds when ``loop_hold`` is high or
when any pair of ``det_mask`` has ``energy_det`` low, because a silent far end
gives the detector nothing to track. While it holds, *F* keeps its value and
*P1* = *P* + ``loop_freq``. If *P1* is 65536 or more, the code of pair A steps
up by one modulo 128 and *P* = *P1* - 65536. If *P1* is -65536 or less, the
code steps down by one and *P* = *P1* + 65536. Otherwise *P* = *P1*. Both
``prop`` and ``loop_freq`` are 16-bit values, so the increment is at most one
code in size. *P* therefore stays within one code without a separate clamp, and
the code moves at most one step per clock. A step from 127 is to 0, and a step down
from 0 is to 127. With ``loop_run`` low, *F*, *P* and the code hold. In master
mode outside 100BASE-TX the loop does not run.

The decisions of clock *n* therefore change the phase code on ``phase_code`` in
clock *n + 2*.

The unit registers ``kp`` and ``ki`` before use, because they arrive late
through the sequencer's gear selection, so a gain change acts on the loop one
clock after it is on the inputs.

A positive *D* means that the sampling instant is early, so the code steps up.
The unit tests lock with ``kp`` 5 and ``ki`` 1 on pair A alone and with ``kp``
7 and ``ki`` 3 on all four pairs, which keep about the same loop bandwidth.

Units of loop_freq
~~~~~~~~~~~~~~~~~~

One LSB of ``loop_freq`` moves the phase by 2^-16 code per clock. With 128 codes
per symbol and two symbols per clock, that is a frequency offset of 2^-24,
about 0.0596 ppm. The full range of plus or minus 32767 covers about 1953 ppm,
and 300 ppm is about 5033. A constant offset of 200 ppm steps the code about
once every 20 clocks.

Held state
----------

``held_load`` sets the four codes to ``held_phase``, *F* to ``held_freq``
times 256 and *P* to zero, stops any search and sets ``search_done``.

Saturation and reset
--------------------

``sat_event`` is registered and pulses one clock after *F* or the search
energy saturates. The proportional term saturates often during acquisition by
design and raises no event. The core reset sets every code, *F* and *P* to
zero, stops the search and clears ``search_done``.

Verification
------------

The unit tests are in ``dv/tests/unit/timing`` and run with assertions on, from
random initial state, on fixed seeds. The bound checker
``dv/checkers/alp_timing_check.sv`` asserts that code A moves at most one step
per clock modulo 128 outside ``held_load`` in slave or 100BASE-TX mode, that
*P* never reaches minus one code, and that only ``search_start`` clears
``search_done``.

=====================  ==========================================================================
Test                   Pass criterion
=====================  ==========================================================================
timing_search          master search of all pairs and slave search of pairs B to D on a
                       pulse-shaped amplitude profile per pair: every code equals the maximum
                       of the energies recomputed from the driven samples and lies within 2 of
                       the profile peak, ``search_done`` rises after exactly
                       128 * (33 + ``cfg_t_dwell``) + 1 clocks, and ``held_load`` loads the codes
timing_slave_p200      a clock offset of +200 ppm: pair A locks within 4 codes, the search finds
                       the skews of pairs B to D within 2 codes, the loop on all pairs stays
                       within 3 codes, ``loop_freq`` is within 10 % of 3355, and with
                       ``loop_hold`` the code keeps tracking within 6 codes; the code wraps 127
                       to 0 at least five times and never moves more than one step per clock
timing_slave_m200      the same at -200 ppm, with wraps from 0 to 127
timing_slave_100tx     100BASE-TX mode at 200 ppm with receive pair B: the loop locks pair B
                       within 4 codes through code A while pair A carries a false phase of 0.3
                       symbol that the detector must ignore
timing_slave_energy    as timing_slave_p200, then the energy of pair C drops while it is
                       included: ``loop_freq`` keeps its value exactly and the code keeps
                       tracking within 6 codes; with the energy of every included pair back,
                       the loop tracks within 6 codes again
timing_slave_energy    the same in 100BASE-TX mode at -200 ppm with pair B's energy dropping,
_100tx                 then pair A's, which is outside ``det_mask`` and must not hold the loop
timing_formal_step     SymbiYosys proves by k-induction (depth 8, unbounded) that code A moves
                       at most one step per clock modulo 128 outside ``held_load``, for every
                       input sequence in slave and 100BASE-TX mode
=====================  ==========================================================================

The timing model of the slave tests is a raised-cosine pulse with a roll-off of
0.3, a receive latency of 11 clocks from the code to the decisions, and slicer
noise of 3 units.
