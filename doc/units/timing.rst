Timing recovery (alp_timing)
============================

alp_timing drives the four 7-bit phase codes of the AFE from one
Mueller-Muller detector per pair. Each detector also takes the tilt of its
own pair's FFE around the cursor, which anchors the FFE against the loop that
steers that pair. In slave role the code of pair A steers the end's clock
through a common proportional-integral loop over the pairs that have passed
their acquisition check, and codes B to D are offsets from that clock. In
master role the clock runs free and all four codes are offsets. Each offset
code has a first-order offset loop that runs only while the sequencer lets its
pair acquire, and the code is held otherwise.

Code 0 is the reset value, and a higher code samples later by 1/128 symbol per
step. A code moves by at most one step per clock, modulo 128, whatever its
source (common loop, offset loop, retry walk, held load or core reset). Only a
reset of both domains sets it at once.

In the formulas below, ``>>>`` is an arithmetic right shift (floor), and
``sat_n(v)`` clamps *v* to the range of an *n*-bit two's complement number.

Ports
-----

=======================  =====  ======  ==========================================================
Port                     Dir    Bits    Meaning
=======================  =====  ======  ==========================================================
``full_rst_n``           in     1       low in a reset of both domains, which sets every code to 0
``cfg_role_master``      in     1       master role when high, slave role when low
``cfg_mode_100tx``       in     1       100BASE-TX mode: only the receive pair is used
``cfg_rx_pair``          in     2       receive pair in 100BASE-TX mode
``dec_sym``              in     4x2x3   decisions of all pairs
``eq_err``               in     4x2x12  slicer errors of all pairs
``ffe_tilt``             in     4x15    per pair, FFE tap (cursor - 1) minus tap (cursor + 1),
                                        negated while the cursor tap is negative
``kp``, ``ki``           in     4, 4    proportional and integral shifts of the common loop
``ko``                   in     4       gain shift of every offset loop
``ka``                   in     4       anchor gain shift
``loop_run``             in     1       let the common loop run (slave role only)
``loop_hold``            in     1       hold the common loop's frequency and proportional term, phase turns on
``common_mask``          in     4       per pair, the pair may join the common sum
``offset_run``           in     4       per pair, the pair's offset loop runs this clock
``pair_start``           in     4       per pair, one-clock pulse at the start of acquisition
``pair_retry``           in     4       per pair, one-clock pulse: walk the code a quarter symbol on
``cursor_hold``          in     4       per pair, the pair's start holds its FFE cursor
``energy_det``           in     4       per pair, energy detected on the pair
``loop_clear``           in     1       set the common loop's integral term to zero
``held_load``            in     1       load ``held_phase`` and ``held_freq``
``held_phase``           in     4x7     held codes, pair A in the low bits
``held_freq``            in     16      held loop frequency
``phase_code``           out    4x7     phase codes of pairs A to D, pair A in the low bits
``code_walking``         out    4       per pair, a retry walk is in progress
``loop_freq``            out    16      integral term of the common loop (see below)
``sat_event``            out    1       one-clock pulse on saturation of the integral term
=======================  =====  ======  ==========================================================

In 100BASE-TX mode the unit uses only the pair that ``cfg_rx_pair`` names. The
other pairs' bits of ``common_mask``, ``offset_run`` and ``energy_det`` are
ignored there, because pair A carries only the end's own echo.

Detector
--------

Each pair *p* has the same detector. Its errors are first reduced to 8 bits
as ``e >>> 4``. With *a'* and *e'* the odd decision and reduced error of the
previous clock,

``z_even = e_even * a' - e' * a_even``

``z_odd = e_odd * a_even - e_even * a_odd``

``MM_p = z_even + z_odd``

exact in 12 bits. The products are formed by selecting *e* or *2e* and
inverting, with the ones of the inverted terms added in the pair's sum. The
decision codes -4, -3 and +3 count as zero. Because the soft value is
``128 * a + e``, this is the Mueller-Muller detector on the soft values.

The anchor compares the pair's FFE tilt with a reference *R_p* (15 bits)
that the unit takes from ``ffe_tilt`` at the pair's start, or shortly after it
for a pair whose offset loop runs (see below). ``ffe_tilt`` is registered in
alp_ffe, so it gives the taps of the clock before:

``T_p = tilt_p - R_p`` (16 bits)

``A_p = (T_p + 2^(ka - 1)) >>> ka`` for ``ka`` 1 to 15, and ``A_p = T_p`` for
``ka`` 0

``D_p = sat_12(MM_p + A_p)`` in a clock where *a_even* or *a_odd* is nonzero

``D_p = MM_p`` in a clock where both decisions are zero

The anchor is dropped in a clock with two zero decisions, because once the far
end goes silent the Mueller-Muller term vanishes and the anchor alone would
drive the integral term for the two energy windows that energy detect takes to
hold the loop. In ``top_b2b_long_100m_p200`` an anchor kept in those clocks
moved ``loop_freq`` by about 200 LSBs (12 ppm) at the end of the slave's W1. With the training pattern the
anchor then acts in three clocks of four, and with PAM-5 data in 24 of 25.

*A_p* is rounded rather than floored, because a floored anchor biases the lock
by half an anchor LSB, which is about one code at ``ka`` 6. *D_p* is
registered, so the decisions and tilt of clock *n* act on the loops in clock
*n + 1*, and a code changes on ``phase_code`` in clock *n + 2*.

A ``pair_start`` pulse loads *R_p* from ``ffe_tilt``. Each pair also has a
hold-off count *H_p* (11 bits, reset 0), which ``pair_start`` sets to 0 and
which otherwise counts up by one per clock and stops at 1,024. In a clock in
which the pair's offset loop runs (see Offset loops) and *H_p*, after this
clock's update, is below 1,024, *R_p* takes ``ffe_tilt`` of that clock and
*A_p* is zero in the *D_p* formed there. The pair whose code the common loop
steers in gigabit mode (pair A in slave role) has
no offset loop, so its anchor acts from the clock after its ``pair_start``
with the tilt of the cursor preset as *R_p*, and *R_p* then leaks toward the
tilt (see below). An offset pair that starts with
its loop running follows the tilt for 1,024 clocks, the clock of the pulse
included, and then holds *R_p* at the tilt of the last of them. *R_p* also
takes ``ffe_tilt``, with *A_p* zero, in the clock after the pair's offset loop
has dropped a step at its bound (see Offset loops). After a core reset *A_p*
is zero until the pair's first ``pair_start``.

In gigabit mode and slave role, pair A's reference leaks toward its tilt in
every clock in which ``cursor_hold[0]`` is high and ``pair_start[0]`` is low:

``R_A = R_A + ((((2 * T_A) >>> ka) + L) >>> 3)``

*T_A* is formed from *R_A* before this clock's update, and so is the anchor
that *D_A* takes in the same clock. *L* is a 3-bit count (reset 0) that
rises by one in every clock, modulo 8. The step is the anchor term before its
rounding over 8, about *T_A* times 2^-(ka + 2), so the time constant is
2^(ka + 2) clocks, 256 clocks at ``ka`` 6. The count dithers the floor, and
the leak ends where ``(2 * T_A) >>> ka`` is 0, that is with *T_A* from 0 to
2^(ka - 1) - 1, where *A_A* is 0. No other reference leaks, in either role
or mode. The offset loops keep their hold-off and bound rules, and in master
role or in 100BASE-TX mode pair A's reference follows the rules of the other
pairs.

A start's FFE on pair A can settle at a tilt that the trained FFE shows at no
code. Against the preset's tilt, held fixed, the anchor then drives the common
loop, and with it code A, for as long as the start lasts. With the leak the reference follows the start's
FFE slowly while the cursor is held, and it holds at the pair's pass, where
``cursor_hold`` falls.

In 100BASE-TX mode the receive pair's *R_p* also takes ``ffe_tilt`` in every
clock in which its ``cursor_hold`` bit is high, with *A_p* zero there, in
either role. The anchor then acts from the clock after the pair passes its
acquisition check, with the tilt that its FFE reached in the start as the
reference. MLT-3 data that holds one level for long runs lets the start's FFE
fit the runs' DC with the taps around the cursor, so its tilt moves far from
the preset's. With the preset's tilt as the reference, the anchor ran the
common loop to the limit of its integral term on the baseline-wander stress
pattern (``top_100tx_blw``).

The preset's tilt suits pair A as a start, because without an anchor from its
start the loop frequency runs off while its equalizer converges on the 100 m
cases.
The trained FFE of a short cable has little weight on the tap after the
cursor, so the preset's tilt is far from the tilt it reaches, and with that
reference the anchor walked the offset loops of pairs B to D through their
starts on ``short_5m`` in the reference model's sweep. Taken after the
hold-off, the reference is the tilt that the offset pair's FFE has reached at
the code its loop has found by then.

A positive *D_p* means that the pair samples early, so its code steps up.
When the sampling phase is late, the FFE moves weight to the tap after the
cursor, *T_p* falls, and the anchor steps the code back. One LSB of *A_p* is
2^ka tilt LSBs, so the FFE can drift by up to half of that without an anchor
response. In the unit test's model, where one code of FFE delay is about 29
tilt LSBs, that is about one code at ``ka`` 6 and four codes at ``ka`` 8.

``ffe_tilt`` comes from each pair's alp_ffe, from its coefficient bank: the
tap before the cursor set by the CURSOR field, minus the tap after it, with
taps outside the bank read as zero, and negated while the cursor tap is
negative (*Equalizers*). An FFE and its negative therefore give the same
tilt, and the anchor steps the code the same way on a pair whose FFE starts
from a negative ``cfg_init`` as on an upright pair. Without the negation the
anchor of such a pair would pull the loop along the walk of FFE and phase that
it is there to stop. The FFE clear value puts ``-(cfg_init >>> 1)`` on the tap
after the cursor, so the preset alone has a tilt of about half the cursor's
magnitude, positive in either sign.

*R_p* is taken from the same port, so it follows the same rule. The unit does
not watch the sign. The cursor tap is held at its preset from the pair's clear
until the pair passes its check (*Startup sequencer*), and a retry clears the
FFE to the same preset, so the sign cannot change during a start. A cursor
that changes sign later has passed through zero, which means that the pair's
FFE has collapsed. The tilt then changes sign against a reference that keeps
its value, and *T_p* takes that step until the pair's next ``pair_start``.

Common loop
-----------

The common loop runs in slave role only, in gigabit and 100BASE-TX modes, and
steers code A. It sums the detectors of the pairs in its set *C*:

``C = common_mask & ~offset_run`` (in 100BASE-TX mode, the receive pair alone
within that)

``S = sum of D_p over C`` (14 bits)

A pair whose offset loop runs is therefore never in the sum, whatever
``common_mask`` says. The integral term is a 24-bit signed register *F*
(reset 0), and ``loop_freq`` is its top 16 bits, ``F >>> 8``. The phase
register *P* is 17-bit signed with 16 fractional bits of a code (reset 0). The
proportional term is

``prop = sat_16(S * 2^(16 - kp))``

In a clock with ``loop_run`` high in slave role:

``F = sat_24(F + floor(S * 2^(12 - ki)))``

``P1 = P + prop + loop_freq``

using *F* from before the update. The loop holds when ``loop_hold`` is high or
when any pair of *C* has ``energy_det`` low, because a silent far end gives the
detector nothing to track. While it holds, *F* keeps its value and *P1* =
*P* + ``loop_freq``. ``loop_hold`` has this effect in slave role whether
``loop_run`` is high or not, so the clock keeps the far end's frequency through
the slave's W2, in which the master is silent and trains its equalizers on the
slave's signal. A hold that ``loop_hold`` starts begins at the mean frequency
rather than at the last value of *F* (see Held frequency below). If *P1* is 65536 or more, code A steps up by one modulo
128 and *P* = *P1* - 65536. If *P1* is -65536 or less, code A steps down and
*P* = *P1* + 65536. Otherwise *P* = *P1*. The increment is at most one code in
size, so *P* stays within one code without a separate clamp. With
``loop_run`` and ``loop_hold`` low, *F*, *P* and the loop's steps hold. In master role *F* holds,
and *P* serves the offset loop of code A (see below).

The unit registers ``kp``, ``ki`` and ``ko`` before use, because they arrive
late through the sequencer's gear selection, so a gain change acts one clock
after it is on the inputs.

One LSB of ``loop_freq`` moves the phase by 2^-16 code per clock. With 128
codes per symbol and two symbols per clock, that is a frequency offset of
2^-24, about 0.0596 ppm. The full range of plus or minus 32767 covers about
1953 ppm, and 300 ppm is about 5033. A constant offset of 200 ppm steps the
code about once every 20 clocks.

Held frequency
~~~~~~~~~~~~~~

The unit keeps a running average *M* of ``loop_freq`` (28-bit signed, 12
fractional bits, reset 0). In every clock in which *F* adapts,

``M = M + ((loop_freq * 2^12 - M) >>> 12)``

using ``loop_freq`` from before this clock's update, so *M* follows the mean
of about the last 4,096 adapting clocks. In a clock in which ``loop_hold`` is
high in slave role and was low in the clock before, *F* takes ``M >>> 4``
instead of its update, and ``loop_freq`` then reads ``M >>> 12``. A
``held_load`` or a loop clear in the same clock takes precedence.
The integral term of a running loop wanders around the offset, and a hold at
its last value turns that error into a phase drift over the whole hold. A
hold that energy detect starts keeps *F* as it is, and *M* holds while *F*
holds. ``held_load`` sets *M* to ``held_freq`` times 2^12, and the loop clear
of Start and retry sets it to zero.

Offset loops
------------

Codes B to D have an offset loop in both roles, and code A has one in master
role only. The loop of pair *p* runs in a clock with ``offset_run[p]`` high.
For codes B to D, the fraction *O_p* is 13-bit signed with 12 fractional bits
of a code (reset 0):

``inc_p = sat_13(floor(D_p * 2^(12 - ko)))``

``O1 = O_p + inc_p``

If *O1* is 4096 or more, the code steps up by one modulo 128 and *O_p* = *O1* -
4096. If *O1* is -4096 or less, the code steps down and *O_p* = *O1* + 4096.
Otherwise *O_p* = *O1*. *O_p* therefore stays within one code. The gain is
2^-ko code per detector unit, the same scale as the common loop's
proportional term at ``kp`` = ``ko``. The increment is exact for ``ko`` up to
12. At 13 to 15 it is floored, which biases the loop downward by up to half
an LSB of *O_p* per clock, so do not use those values.

Every offset loop counts its own steps since the pair's last ``pair_start``
in a walk count *W_p* (8-bit signed, reset 0), up by one for each step up and
down by one for each step down that the loop takes, and not for walk steps.
A loop step up is dropped in a clock in which *W_p* is 112, and a step down in
a clock in which it is -112, and the fraction loses the dropped step as it
loses any other. A start therefore never moves its code by a whole symbol,
which would move the pair's decisions by a symbol against the other pairs,
and it can still reach a lock that lies up to 112 codes from where it began.
The detector has a null half a symbol from each lock, and a loop that has
been carried past it goes on toward the lock a symbol further, so a bound of
half a symbol held such loops short of their lock. In the clock after a
dropped step the pair's anchor reference takes ``ffe_tilt`` again (see
Detector). The reference that
the hold-off leaves is taken while the FFE still converges, and it can be a
tilt that the trained FFE shows at no code. The tilt repeats with every
symbol of phase, so the anchor would otherwise drive the loop at up to one
step per clock against the bound and hand its error on to the common loop
when the pair joins it.

Code A's offset loop in master role reuses the common loop, which has nothing
else to do there, to save a fraction register and a scaler. It runs in *P*
with ``D_A`` as the only term of the sum and ``ko`` in place of ``kp``:

``P1 = P + sat_16(D_A * 2^(16 - ko))``

and code A steps from *P* as in the common loop, within the same bound as the
other offset codes. ``loop_freq``,
``loop_hold`` and ``energy_det`` do not enter it. The gain is the same as for
codes B to D, but the increment saturates at half a code instead of one code,
so with large detector values code A moves at most one step every two clocks.

Start and retry
---------------

Each pair keeps a start code *S_p* (reset 0). A ``pair_start`` pulse sets
*S_p* to the pair's present code, clears the pair's offset fraction (*O_p*,
or *P* for code A in master role), loads the anchor reference and starts its
hold-off (*Detector*) and ends any retry walk of the pair. The sequencer raises it once
the FFE holds its preset.

A ``pair_retry`` pulse sets *S_p* to *S_p* + 32 modulo 128 and starts a walk.
In every following clock in which the code differs from *S_p*, the code steps
up by one, and ``code_walking[p]`` is high. The walk ends in the clock in which
the code equals *S_p*, so a walk from the start code takes 32 clocks and
``code_walking`` falls with the code on its new start. Start the pair again
only when ``code_walking`` is low. For pair A in slave role the walk moves the
steered clock. A loop step that falls in a walk clock is dropped, and the
loop's fraction still loses it. A ``pair_retry`` in the same clock as a
``pair_start`` of the same pair is ignored, and a second retry during a walk
moves the target a further 32 codes.

In slave role a ``pair_retry`` pulse of pair A (of the receive pair in
100BASE-TX mode) also sets *F*, *M* and *P* to zero at the end of that clock,
whatever the loop's update in that clock, while a step of code A that the
update gave in that clock is still taken. A failed start of pair A can leave
*F* far from the offset, and a retry from there failed again in the reference
model's sweep, so every start of pair A begins from zero frequency. A retry
of pairs B to D leaves *F* and *P* alone, and so does any retry in master
role.

``loop_clear`` sets *F*, *M* and *P* to zero in the same way in every clock in
which it is high, in either role. The sequencer holds it high through the
quiet state of every attempt that is not held, so the first start of pair A
in a new cleared attempt also begins from zero frequency, whatever the last
attempt left. A held attempt keeps *F*, and a ``held_load`` in a clock of
``loop_clear`` takes precedence.

The code of each pair takes, in order of priority: a walk step, a loop step
up, a loop step down.

Held state
----------

``held_load`` sets the four start codes to ``held_phase``, *F* to
``held_freq`` times 256, *M* to ``held_freq`` times 2^12, and *P* and every *O_p* to zero, and starts a walk of
every code to its start code, one step forward per clock, as a retry walk
does. The codes therefore reach the held codes within 127 clocks, which the
sequencer's quiet state covers, and no code jumps at the AFE. The anchor
references keep their values.

Saturation and reset
--------------------

``sat_event`` is registered and pulses one clock after *F* saturates while the
loop adapts. The clamps of *D_p*, of the proportional term and of the offset
increments are part of the loop's definition and raise no event. The core
reset sets every start code, fraction, walk count, anchor reference, hold-off
count, the leak count *L*, *F* and *M* to zero, clears the record of a dropped step and starts a walk of every code to its start code 0, one step
forward per clock as a held load walks, in every clock of the reset and on
after it until the code is 0. ``code_walking`` is high after the reset until
then. In slave role a jump of code A to 0 would shorten the steered clock by
up to a quarter period, and that clock can fall after the reset, while the
register file and the rest of the core run. With ``full_rst_n`` low every
code is 0 at once, which is how the power-up reset leaves the codes known. The
gain registers and the detector pipeline are not reset.

Area and timing
---------------

The unit alone synthesizes to 68,981 um^2, of which 18,714 um^2 are
flip-flops (``ALP_TOP=alp_timing`` with ``syn/synth.tcl`` on a list of
``alp_afe_clamp.v``, ``alp_timing_product.v`` and ``alp_timing.v``, the
typical library). The held-frequency average takes 4,875 um^2 of that, by the
same command on the revision before it (64,106 um^2). Before the anchor hold-off and the loop clear the unit took
59,614 um^2, and at the slow corner before placement (OpenSTA with
``syn/sta_unit.tcl`` on that netlist, inputs 1.5 ns after the clock) its worst
path took 13.2 ns, 2.5 ns of slack. It runs from ``cfg_rx_pair`` through the
common sum, the proportional term and the phase register. The path from
``ffe_tilt`` to the detector register took 9.7 ns after the input. At the top
level it follows the FFE's tap selection and subtraction, so check it there.
The unit's timing was not measured again. In the full build G
(``make synth``) alp_timing took 64,100 um^2 before the average, and its worst path, from a
configuration register through the sequencer's offset-loop control into the
detector register, had 0.556 ns of slack at the slow corner. That path needs
the anchored detector sum to be selected after its adders, because the
hold-off's enable comes from the sequencer late in the clock. ``make synth``
was not run with the average, and neither command was run with
``loop_clear``. The sign rule of ``ffe_tilt`` selects the taps by the
cursor's sign bit ahead of the tilt register. It takes alp_ffe alone
(``ALP_TOP=alp_ffe`` with ``syn/synth.tcl`` on ``rtl/alp_build_g.f``, the
typical library) from 170,312 to 171,381 um^2. At the slow corner (OpenSTA
on that netlist with the clock and input delay of ``syn/sta_unit.tcl``) the
worst path into the tilt register, from ``cfg_cursor``, arrives at 8.97 ns
instead of 6.40 ns, with 6.83 ns of slack, and the unit's worst path, in the
summed subfilter, keeps its 2.05 ns. Neither command was run with the bound of
the offset loops, which adds an 8-bit walk count, a flip-flop and two compares
per code and
a path from the detector register through an offset increment into the
anchor's enable.

Verification
------------

The unit tests are in ``dv/tests/unit/timing`` and run with assertions on, from
random initial state, on fixed seeds. The bound checker
``dv/checkers/alp_timing_check.sv`` asserts in every role and mode that every
code moves at most one step per clock modulo 128, through a core reset as
well, outside ``full_rst_n``, that
*P* and every *O_p* stay within one code, and that no pair is in the common
sum while its ``offset_run`` is high. Every test also counts code moves of
more than one step, and fails on any, or on ``sat_event``.

The testbench's timing model gives each pair a phase in symbols. It is the
end's clock phase, which moves 1/128 symbol with each step of code A in slave
role and drifts against the far end by the test's offset, plus the pair's own
code where that code is an offset, less the pair's cable skew, less the delay
that the pair's FFE model absorbs. The receiver outputs are formed from a
raised-cosine pulse with a roll-off of 0.3 over five symbols, slicer noise of 3
units and a latency of 11 clocks from the code to the decisions. Each pair's
FFE model reports a tilt of ``1024 - 3770 d``, where *d* is the delay in
symbols that the FFE absorbs. *d* is zero except in timing_anchor, where it
follows the phase error with a step of 1/256 per clock and drifts, and in
timing_anchor_unreachable, where it follows the phase error in the same way
without a drift and the term ``3770 d`` is clamped to plus or minus 160.

==============================  ========================================================================
Test                            Pass criterion
==============================  ========================================================================
timing_slave_p200               +200 ppm, ``kp`` 5, ``ki`` 1: pair A alone locks within 4 codes over
                                40,000 clocks while code A wraps from 127 to 0 at least five times.
                                Then the offset loops of pairs B to D (``ko`` 6, their bits of
                                ``common_mask`` set) bring the phase error of each pair, with skews of
                                24, 100 and 40 codes, within 4 codes while pair A stays locked. With every pair in the
                                sum at ``kp`` 7, ``ki`` 3, every pair stays within 3 codes, codes B to
                                D do not move, and ``loop_freq`` is within 10 % of 3355. With
                                ``loop_hold`` the code keeps tracking within 6 codes, and again
                                with ``loop_run`` low as well, with ``loop_freq`` unchanged
timing_slave_m200               the same at -200 ppm, with wraps from 0 to 127
timing_master                   master role with ``loop_run`` and every mask bit high: the four
                                offset loops bring the phase errors of pairs A to D within 4 codes, then
                                every code holds exactly for 10,000 clocks and ``loop_freq`` stays 0
timing_retry                    ``held_load`` walks the codes to the held codes; a retry of pair B walks it from 110
                                through 127 and 0 to 14 one step per clock with ``code_walking`` high
                                for exactly those 32 clocks, and a second retry ends at 46; a retry of
                                pair A in slave role walks the steered code to its start plus 32 while
                                the loop runs at +200 ppm; in master role a retry of pair D walks it
                                32 codes and its offset loop then acquires within 4 codes
timing_anchor                   +200 ppm, ``ka`` 6, pair A's FFE model drifting by one code every 500
                                clocks: over 100,000 clocks after the lock, the FFE delay stays within
                                3 codes in the second half and pair A stays locked. Without the anchor
                                the same drift moves the FFE by about 280 codes
timing_slave_100tx              100BASE-TX slave at +200 ppm with receive pair B, every bit of
                                ``common_mask`` set and the offset loops of pairs A, C and D asked to
                                run: the loop locks pair B within 4 codes through code A, and within
                                3 codes once those requests drop, while pair A, at another phase, is
                                ignored and codes B to D never move
timing_master_100tx             100BASE-TX master with receive pair B and every ``offset_run`` bit
                                high: only code B moves, its offset loop brings pair B's phase error
                                within 4 codes, and every code then holds exactly for 10,000 clocks
timing_slave_energy             as timing_slave_p200, then the energy of pair C drops while it is in
                                the sum: ``loop_freq`` keeps its value exactly and pair A keeps
                                tracking within 6 codes; with pair C out of ``common_mask`` the loop
                                adapts again and tracks within 4 codes
timing_slave_energy_100tx       100BASE-TX slave at -200 ppm: the loss of the receive pair's energy
                                holds ``loop_freq`` exactly, and the loss of pair A's energy does not
timing_reset                    +200 ppm: a core reset of three clocks while pair A is locked, the
                                offset loops of pairs B to D run and pair C walks a retry sets
                                ``loop_freq`` to zero, and every code walks forward one step per clock
                                to 0 with ``code_walking`` high while it is not there, within 124
                                clocks of the reset's end; a start and retry of pair B from the first
                                clock after a one-clock reset walk 32 steps, and pair A then locks
                                again within 4 codes
timing_anchor_holdoff           master role, pair D with zero slicer errors so that its anchor alone
                                drives its offset loop: a tilt step of +640 in its first 1,024
                                clocks from ``pair_start`` leaves code D still, a step of -640 after
                                them moves it down 20 to 40 codes in 200 clocks, and it holds for
                                300 clocks with both decisions zero. After a core reset, with the
                                offset loop running and no ``pair_start``, a tilt step after 1,200
                                clocks leaves code D still for 300 clocks, and so does the next
                                200 clocks from a ``pair_start``
timing_offset_bound             master role, pair D with zero slicer errors so that its anchor alone
                                drives its offset loop: a tilt step of -3000 after the hold-off
                                moves code D exactly 112 codes below its start code in 600 clocks,
                                it then holds for 300 clocks, and a step of +640 from there moves
                                it up 20 to 40 codes in 200 clocks. After a new start a step of
                                +3360 moves it exactly 112 codes above that start in 600 clocks
timing_anchor_leak              slave role at 0 ppm, ``ki`` 15, with zero slicer errors on pairs A and
                                B, so that pair A's anchor alone drives the common loop: with pair A's
                                cursor held, a tilt step of -160 after its start moves code A down 8
                                to 20 codes in 3,000 clocks, and code A then keeps within one code
                                for 1,000 clocks. With the cursor released, a further step of -160
                                moves it down 8 to 16 codes in 200 clocks. Pair B's offset loop with
                                its cursor held, and then code A's in master role, each move their
                                code down 10 to 20 codes in the 500 clocks from 1,000 clocks after a
                                step of -160 that follows the hold-off
timing_anchor_follow_100tx      100BASE-TX master with receive pair B and zero slicer errors, so that
                                its anchor alone drives its offset loop: a tilt step of +640 after
                                the 1,024-clock hold-off, with ``cursor_hold`` of pair B still high,
                                leaves code B still, and a step of -640 once it falls moves code B
                                down 20 to 40 codes in 200 clocks. With ``cfg_mode_100tx`` low, a
                                held cursor on pair D leaves its anchor on after the hold-off, and
                                a step of -640 moves code D down 20 to 40 codes in 200 clocks
timing_loop_clear               +200 ppm slave: after the lock a retry of pair B, and a retry of pair
                                A in the clock of its ``pair_start``, leave ``loop_freq`` within
                                10 % of 3355, a retry of pair A alone sets it to 0 in the next
                                clock, and pair A then locks again within 4 codes with ``loop_freq``
                                within 10 % of 3355. Then ``loop_clear`` sets ``loop_freq`` to 0 in
                                the next clock with the loop running, ``loop_freq`` and code A keep
                                their values over 200 clocks of ``loop_clear`` with ``loop_run``
                                low, pair A locks again within 4 codes with ``loop_freq`` within
                                10 % of 3355, and a ``held_load`` in a clock of ``loop_clear``
                                loads ``held_freq``
timing_hold_average             +200 ppm slave, ``kp`` 5, ``ki`` 1: after the lock, ``loop_hold``
                                sets ``loop_freq`` in the next clock to the floor of *M*, which the
                                testbench computes from the same formula, and pair A keeps tracking
                                within 4 codes for 20,000 held clocks with ``loop_freq`` unchanged. A
                                second hold after 20,000 running clocks starts at the new *M*
timing_anchor_unreachable       0 ppm slave, ``kp`` 5, ``ki`` 1, ``ka`` 6, pair A started with
                                ``cursor_hold`` high throughout: pair A locks within 4 codes on the
                                preset's tilt in 512 clocks. The model's tilt then falls by 480 over
                                256 clocks and moves at most 160 with the absorbed delay, so no
                                phase gives back the tilt of the start. Over the 57,344 clocks of
                                the start (the T_ACQ default), code A, counted without the wrap,
                                stays less than 128 codes (one symbol) from its code at the lock
timing_ffe_tilt                 alp_ffe cleared at cursors 0, 5, 10 and 11 with a preset of +3000
                                and of -3000, and read at every value of the 4-bit cursor:
                                ``ffe_tilt`` equals tap (cursor - 1) minus tap (cursor + 1),
                                negated where the cursor tap is negative, with taps outside the
                                bank as zero, and ``cursor_sign`` is the sign of the cursor tap
timing_formal_step              SymbiYosys proves by k-induction at depth 4 (unbounded) that every
                                code moves at most one step per clock modulo 128 outside
                                ``held_load`` and ``full_rst_n``, core resets included, for every
                                input sequence in both roles and modes
==============================  ========================================================================
