Transmitter
===========

alp_tx chooses two symbols per pair in every clock, shapes them into DAC codes
with a 4-tap FIR and keeps the four transmit symbol lines that the cancellers
read. A symbol comes from the PCS, from the training pattern, from the fixed
pattern, or is zero when the pair is silent. Every symbol is 3-bit two's
complement in the range -2 to +2.

Ports
-----

=====================  =====  ==================================================
Port                   Dir    Use
=====================  =====  ==================================================
``s_pcs_tx_symbol``    in     two symbols per pair, pair A lowest, even symbol low
``s_pcs_tx_valid``     in     the PCS offers a symbol pair on every pair
``s_pcs_tx_ready``     out    high exactly when ``rst_n`` is high and ``tx_mode`` is data
``tx_mode``            in     silent, training or data (``ALP_TXM_*``)
``tx_ready_flag``      in     value of the receiver-ready flag in training frames
``tx_short_flag``      in     value of the short-retrain flag in training frames
``tx_eot_flag``        in     value of the end-of-training flag in training frames
``seq_silence``        in     per pair silence from the sequencer
``cfg_role_master``    in     selects the master or the slave PRBS
``cfg_pattern_sel``    in     0 normal, 1 fixed pattern, 2 raw training, 3 as 0
``cfg_fixed_pattern``  in     eight symbols, symbol *i* in bits ``3i+2:3i``
``cfg_silence``        in     per pair silence from software
``cfg_shape_taps``     in     four signed 8-bit taps, tap *i* in bits ``8i+7:8i``
``cfg_bulk_delay``     in     bulk delay *b* of the lines, 0 to 15 symbols
``cfg_diag_ext_en``    in     feeds one line through the 48-symbol extension
``cfg_diag_ext_pair``  in     the pair whose line is extended
``diag_copy``          in     the other lines carry the extended pair's own symbols
``cfg_mode_100tx``     in     100BASE-TX transmit (build T only)
``dac_code``           out    two 8-bit DAC codes per pair
``tx_lines``           out    four lines of ``ALP_LINE_SYMS`` symbols
``illegal_inc``        out    illegal PCS codes taken in this clock, 0 to 8
=====================  =====  ==================================================

Symbol selection
----------------

Pair *p* takes its two symbols in clock *t* by the first rule that applies:

1. zero, while ``rst_n`` is low, while ``cfg_silence[p]`` is set, or in build T
   with ``cfg_mode_100tx`` set for pairs B to D,
2. the fixed pattern, when ``cfg_pattern_sel`` is 1,
3. the training pattern with all flags clear, when ``cfg_pattern_sel`` is 2,
4. zero, when ``tx_mode`` is silent or the unused value 3, or when
   ``seq_silence[p]`` is set,
5. the training pattern with the flags from ``tx_ready_flag``,
   ``tx_short_flag`` and ``tx_eot_flag``, when ``tx_mode`` is training,
6. the PCS symbols, when ``tx_mode`` is data and ``s_pcs_tx_valid`` is high,
7. zero.

Rules 2 and 3 ignore the sequencer, so you can send a test pattern on a pair
while the sequencer is idle. The PCS handshake still follows ``tx_mode`` in
those modes, and a symbol pair taken then is dropped.

A PCS code of -4, -3 or +3 is illegal. It is sent as 0, and ``illegal_inc``
counts it in the clock in which the symbols are taken (``s_pcs_tx_valid`` and
``s_pcs_tx_ready`` both high). In 100BASE-TX mode only pair A is taken, its
codes -2 and +2 are illegal as well, and the codes of pairs B to D are neither
sent nor counted. An illegal code in the fixed pattern is sent as 0 and not
counted.

The fixed pattern steps through symbols 0 to 7 of ``cfg_fixed_pattern``, two
per clock, and every pair sends the same symbols. Its index is shared by the
pairs. It starts at symbol 0 in the first clock in which ``cfg_pattern_sel`` is
1, advances in every clock in which ``cfg_pattern_sel`` stays 1, whatever the
silence of the pairs, and restarts when ``cfg_pattern_sel`` leaves 1. A pair
released from silence joins the running pattern.

Training frame
--------------

Every pair sends frames of 256 symbols (128 clocks), aligned across the pairs.
Frame symbol 0 is the even symbol of frame clock 0. The marker and the three
flags are balanced symbol pairs of the outer levels, and the rest of the frame
is the three-level PRBS pattern.

============  ====================================================
Symbols       Value
============  ====================================================
0 to 5        marker +2, -2, +2, -2, -2, +2
6, 7          receiver-ready flag
8, 9          short-retrain flag
10, 11        end-of-training flag
12 to 255     PRBS pattern, -2, 0 or +2
============  ====================================================

A set flag is sent as +2, -2 and a clear flag as -2, +2. Each flag is taken
from its input in the clock in which it is sent, so ``tx_ready_flag`` is
sampled in frame clock 3, ``tx_short_flag`` in frame clock 4 and
``tx_eot_flag`` in frame clock 5. Raw training (rule 3) sends every flag clear.

The training clock count *t* is shared by the pairs. It runs in every clock in
which ``cfg_pattern_sel`` is 2, or ``cfg_pattern_sel`` is 0 or 3 and
``tx_mode`` is training, whatever the silence of the pairs. It is 0 in the
first clock of such a run, advances by one in every following clock of it and
returns to 0 in any other clock, so every training burst starts with frame
symbol 0 and the PRBS seed, and a pair released from silence joins the running
frame. The frame clock
is *t* modulo 128. A frame is sent whole only if training lasts through its
frame clock 127. The sequencer must therefore change ``tx_mode`` from training
to data in the clock after frame clock 127 of the frame that carries the
end-of-training flag, because the far end's deskew expects the first data
symbol right after that frame.

Frame mean
----------

The header (symbols 0 to 11) sums to zero in every frame on every pair,
whatever the flags. The PRBS part has no fixed mean. Each of its symbols is
twice the difference of two bits of a maximal-length sequence, so its
expectation is zero, and over spans of a frame or more its sum behaves like
that of independent symbols of variance 2. The unit test ``tx_frame_mean``
measures, over about 2^17 symbols per pair and role, a PRBS sum per frame
between -88 and +82 (standard deviation 21 to 23, against 22 for independent
symbols) and a mean over the whole run between -0.0075 and +0.0047 per symbol,
within two standard deviations of independent symbols.

A fixed mean on the lines would bias the cancellers. The DC loop of
alp_afe_ctl would remove its echo ahead of the subtraction while the
cancellers' lines kept it, and every EC and NEXT tap would drift to a common
bias. The frame has no such fixed component. The DC loop averages over several
thousand symbols, and over 8192 symbols the PRBS mean is a random value with
zero expectation and a standard deviation of 0.016 that changes sign from one
span to the next, so it does not accumulate in the taps. The sequencer also
holds the DC estimate while the cancellers acquire.

PRBS pattern
------------

One binary sequence *a[k]* serves all four pairs of an end. The seed is
*a[0]* to *a[19]* all ones, and later bits follow the recurrence of the role.

=======  ==========================================================  ===================
Role     Recurrence                                                  Polynomial
=======  ==========================================================  ===================
master   a[k] = a[k-20] xor a[k-17]                                  x^20 + x^3 + 1
slave    a[k] = a[k-20] xor a[k-19] xor a[k-16] xor a[k-14]          x^20 + x^6 + x^4 + x + 1
=======  ==========================================================  ===================

Both are primitive, so the period is 2^20 - 1 bits. If ``cfg_role_master``
changes during a training burst, the PRBS symbols of the rest of that burst are
undefined. The header is not affected. Pair *p* reads the sequence
at the phase *d_p = p * 2^18* bits (2^17 symbols), four bits per clock. In
training clock *t* its even and odd PRBS symbols are

.. math::

   e_p(t) = 2\,(a[4t + d_p] - a[4t + d_p + 1]), \qquad
   o_p(t) = 2\,(a[4t + d_p + 2] - a[4t + d_p + 3])

with the bits taken as the integers 0 and 1. The mapping gives 0 with
probability 1/2 and each of -2 and +2 with 1/4, so the PRBS symbols have the
peak and the power (2) of PAM-5 data, and a whole frame has 0.2 dB more power
because of the header. The PRBS advances in every training clock, including
the clocks of the marker and the flags, whose PRBS symbols are not sent.

The generator holds *a[4t]* to *a[4t + 19]*. Pair A reads its bits directly.
Pairs B to D form each bit as the parity of the state under a constant mask,
which the script ``dv/tests/unit/tx/gen_prbs_masks.py`` writes into the
generated table ``rtl/alp_tx_prbs_masks.vh``.

The pairs of one end are 2^17 symbols apart, far more than the 2^10 symbols
that the canceller spans need, so within a training window of up to 2^17
symbols no two pairs share any part of the sequence. The correlation between
pairs and between the roles is measured by the unit test described under
Verification.

Shaping FIR
-----------

With the taps *h_0* to *h_3* from ``cfg_shape_taps`` and *s[n]* the symbol
sequence of a pair, the DAC code of symbol *n* is

.. math::

   \mathrm{dac}[n] = \mathrm{sat}_8\left(\left(\sum_{i=0}^{3} h_i\, s[n-i]\right) \gg 1\right)

The sum is exact (12 bits), the shift is arithmetic (floor) by one bit and the
result saturates to -128 to +127. The DAC code of a symbol that was sent as
zero because its pair was silent (rule 1 or 4) is forced to 0, so a silent pair
drives exactly 0 at once and the FIR tail of its last symbols is cut. The
recommended reset value of the taps register is ``0x00001848``
(*h* = 72, 24, 0, 0), the 0.75 and 0.25 shape. A run of +2 then gives code 96,
inside the DAC range with 2.4 dB to spare.

The symbols chosen in clock *t* are registered at the end of *t*, and their DAC
codes are on ``dac_code`` in clock *t + 2*. The DAC codes are zero from the
first clock edge in reset.

Symbol lines
------------

Each pair has a line of ``ALP_LINE_SYMS`` (112) symbols with the timing of the
datapath page. In a clock in which the odd symbol *s[n]* has its tap-0 term on
``dac_code``, line position *i* holds *s[n - b - i]*. The bulk delay is taken
from a 17-symbol history of each pair by a 16-way select of the two head
symbols, and the rest of the line shifts by two symbols per clock. A change of
``cfg_bulk_delay`` takes effect at the head at once, so the line holds a mix of
both delays for the next 56 clocks.

The BULK_DELAY register resets to 14. The subtraction point of the datapath
page is six clocks after the ADC port, and that value brings the hybrid echo
to canceller tap 0.

When ``cfg_diag_ext_en`` is set, the head symbols of pair
``cfg_diag_ext_pair`` pass through one shared 24-clock delay before entering
the line, so position *i* of that line holds *s[n - b - 48 - i]*. The extension
is fed from the selected pair whether or not it is enabled. After you enable it,
the whole line holds extended symbols 56 clocks later. After you move it to
another pair, allow 24 more clocks for the extension to refill. The lines, the
history and the extension have no reset. During the cable diagnostic the
sequencer drives both inputs itself (see *Startup sequencer*).

While ``diag_copy`` is high, every line other than the extended one takes the
head symbols of pair ``cfg_diag_ext_pair`` instead of its own, so position *i*
of those lines holds that pair's *s[n - b - i]* without the extension. The
sequencer raises it in the second pass of the cable diagnostic, where the
other pairs are silent, so that the diagnosed pair's NEXT cancellers can
cancel its hybrid echo. The change reaches the whole line after 56 clocks,
as a change of the bulk delay does. The input is meant for the diagnostic
alone, and while it is high the NEXT cancellers of every pair read the
extended pair's symbols.

100BASE-TX mode
---------------

In build T, ``cfg_mode_100tx`` silences pairs B to D and limits pair A to the
three levels -1, 0 and +1 of the PCS. The frame and the PRBS are unchanged if
you select a pattern in this mode. In build G the input is ignored.

The shaping FIR applies in this mode too. The taps *h* = 127, 0, 0, 0 send
plain MLT-3 at DAC codes 63 and -64, and the interface page recommends them
for this mode.

Verification
------------

The unit tests drive the transmitter from a module testbench, write every
clock's inputs and outputs to a file, and compare each clock against a Python
model written from this page (``dv/tests/unit/tx/check_tx.py``). The bound
checker ``dv/checkers/alp_tx_check.sv`` asserts the handshake, the illegal-code
count, the zero DAC codes in reset and of silent pairs, the symbol range, and
that every header clock sends a balanced pair of outer levels.

=====================  ===========================================================  =========================
Test                   What it runs                                                 Result
=====================  ===========================================================  =========================
tx_frame_flags         training in both roles, random flags, silence, raw           every clock matches
                       training, fixed pattern, restarts
tx_handshake_illegal   random ``tx_mode``, valid, illegal codes, silence and        every clock matches
                       resets under traffic
tx_fir                 random and extreme taps with saturation                      every clock matches
tx_lines_bulk          random bulk delays, extension and diagnostic copy, with the  every clock matches
                       line positions checked from the ports against the datapath
                       page
tx_mode100             100BASE-TX in build T                                        every clock matches
tx_frame_mean          about 2^17 symbols of training per role with the three       header sum 0 in all 1027
                       flags changing at random; marker, PRBS and flags decoded     frames, 12,324 flags
                       from the lines, header and PRBS sums per frame               decode, PRBS mean within
                                                                                    two standard deviations
tx_pattern_corr        2^17 symbols of raw training per role, pattern against the   largest value 0.0096,
                       sequence above, normalized cross-correlation of the PRBS     bound 0.02
                       symbols of all eight patterns at every offset up to 96
=====================  ===========================================================  =========================

The bound of 0.02 is about seven times the standard deviation
(1/sqrt(2^17)) of the correlation of independent random sequences of that
length. With the marker and flags kept in, the patterns of two pairs whose
frames line up correlate at 0.095 at offset 0, which is why the measurement
leaves them out.
