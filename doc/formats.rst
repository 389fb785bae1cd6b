Number formats
==============

Every quantity that passes between units, and every coefficient and
accumulator, has one fixed-point format. All values are two's complement unless
the table says unsigned. A right shift ``>>>`` is arithmetic and rounds toward
minus infinity (floor). Where a format saturates, it clamps to its own range
and never wraps. The phase code is the one quantity that wraps, modulo 128.

Format table
------------

The table gives the formats as the unit pages specify them. Slicer units put
one PAM-5 level step at 128. The cancellers work in FFE output units, because
their estimates are subtracted from the FFE output at the DFE input. *W_s* is
the used width of the canceller segment that holds the tap, from the taper
table of *Echo and NEXT cancellers*, Number formats.

==========================  =====  ========================  ==============================  =====================
Quantity                    Width  LSB                       Rounding                        Saturation
==========================  =====  ========================  ==============================  =====================
ADC sample                  10     ADC LSB                   converter                       -512 and +511 mean clipped
DAC code                    8      DAC LSB                   FIR sum ``>>> 1``               8 bits
PAM-5 symbol                3      one level                 none                            illegal codes sent as 0
DC estimate ``dc_acc``      23     2^-13 ADC LSB             floor when subtracted           23 bits
DC-removed sample           11     ADC LSB                   exact                           none needed
EC coefficient state        16     2^(W_s - 20) slicer unit  dithered, sign and magnitude    16 bits
EC coefficient used         W_s    1/16 slicer unit          state ``>>> (16 - W_s)``        from the state
NEXT coefficient state      16     2^(W_s - 20) slicer unit  dithered, sign and magnitude    16 bits
NEXT coefficient used       W_s    1/16 slicer unit          state ``>>> (16 - W_s)``        from the state
canceller estimate          16     1/16 slicer unit          exact sum                       16 bits, once
baseline integrator         24     2^-15 ADC LSB             floor when subtracted           24 bits
baseline-corrected *b*      12     1/2 ADC LSB               ``>>> 3``, then ``>>> 2``       12 bits
fine gain                   12     unsigned, 1.0 is 1024     top of the 20-bit ``fine_acc``  clamped
FFE input ``ffe_x``         10     ADC LSB                   half up                         10 bits
FFE coefficient             14     2^-11, 2048 is 1.0        dithered floor                  14 bits
FFE sum                     27     2^-11 ADC LSB             exact                           none needed
FFE output *y*              14     1/4 slicer unit           sum ``>>> 9``                   14 bits, once
residual *r*                18     1/16 slicer unit          ``(y <<< 2)`` minus estimates   none needed
DFE input *u*               16     1/4 slicer unit           ``r >>> 2``                     none needed
DFE coefficient             12     1/4 slicer unit           dithered floor                  12 bits
slicer input *z*            12     slicer unit               ``>>> 2``                       12 bits, once
soft value                  8      4 slicer units            ``z >>> 2``                     8 bits
slicer error ``eq_err``     12     slicer unit               exact                           none needed
canceller error             6      2^ERR_SHIFT / 4 slicer    quarter-unit slicer error       6 bits
                                   unit                      ``>>> ERR_SHIFT``
PGA code                    5      1/8 octave of gain        AGC step                        0 to 31
phase code                  7      1/128 symbol              none                            wraps modulo 128
==========================  =====  ========================  ==============================  =====================

The dithered floor of a canceller update adds a 10-bit dither from the 17-bit
LFSR of the canceller page before the floor, and that of an FFE or DFE update
adds ``lfsr mod 2^mu`` from the 16-bit LFSR of the equalizer page. Over one
LFSR period both have no bias for any update size, which
``model_selfcheck`` checks for the canceller lanes.

Fixed-point study
-----------------

The study runs one receive pair of the reference model on ``long_100m`` in the
fixed-point format and in the double-precision twin, with the same tap counts,
partial update, delays and gear schedule. The cancellers train for 2^18
symbols with the far end silent, on random three-level symbols with the
statistics of the training pattern on all four pairs. The gears follow the
default gear timers (4,096, 16,384 and 65,536 clocks for gears 0 to 2). The
AFE latency is that of the testbench, so the first echo reaches tap 4 with a
bulk delay of 0.

The echo figure is the power of the noise-free echo and NEXT at the ADC input,
after the PGA, divided by the power of that signal minus both estimates, over
the last 2^14 clocks. ADC noise and quantization are in the adaptation but not
in the figure. PGA code 28 is the manual code of the testbench's echo test, one
code below what the AGC chooses on this channel with its default target of
16384. Code 17 shows how the figures fall at a gain 3.4 times lower.

The formats below are named by the estimate LSB (F, 2^-F ADC LSB), the
coefficient state LSB (S, 2^-S ADC LSB), and the used widths of the EC taps
from tap 8 on and of the NEXT taps. The proposed formats keep every state at 16
bits for EC and give taps 0 to 7 of the echo canceller a state LSB 16 times
coarser, so that the hybrid echo fits. The effective step of a gear is the tap
move in ADC LSB per ADC LSB of residual and unit symbol, 2^-6, 2^-7, 2^-9 and
2^-11 for gears 0 to 3 unless the name gives another gear-3 exponent.

The figures were produced by ``python3 dv/model/study.py`` (264 s on this
machine).

=============================  ===========  ===========  ===========  ===========
Format                         Fixed, 17    Double, 17   Fixed, 28    Double, 28
=============================  ===========  ===========  ===========  ===========
starting (F3 S6 EC13 N10)     27.1 dB      45.1 dB      34.4 dB      46.1 dB
F5 S11 EC10 N8                 41.4 dB      45.1 dB      45.0 dB      46.1 dB
F6 S12 EC10 N8                 43.5 dB      45.1 dB      45.6 dB      46.1 dB
F6 S12 EC10 N7                 43.5 dB      45.1 dB      45.6 dB      46.1 dB
F6 S12 EC9 N8                  43.5 dB      45.1 dB      18.3 dB      46.1 dB
F6 S13 EC9 N7                  43.5 dB      45.1 dB      45.7 dB      46.1 dB
F6 S12 EC10 N8, gear 3 2^-10   42.1 dB      43.7 dB      44.8 dB      45.2 dB
F6 S12 EC10 N8, gear 3 2^-12   43.2 dB      45.5 dB      45.7 dB      46.3 dB
=============================  ===========  ===========  ===========  ===========

The starting format misses the echo target by 18 dB at PGA code 17 and by 11
dB at code 28, whatever the step. The cause is the dithered rounding itself.
Once the updates are below one state LSB, each update moves a tap by a whole
LSB with a probability equal to its size, so every tap performs a random walk
whose variance does not shrink with the step. With a state LSB of 1/64 ADC LSB
over 216 taps this noise alone is about 1 ADC LSB rms at the subtraction
point. A finer state and a finer estimate LSB remove it: format F5 S11 gains 14
dB at code 17 over the starting format, and F6 S12 another 2 dB.

Nine used EC bits are too few at code 28, because the tail taps saturate. The
NEXT taps stay below one ADC LSB, so seven used bits at 1/64 ADC LSB are
enough, and eight keep 1 dB of range margin.

Proposed canceller formats
--------------------------

The study proposes format F6 S12 EC10 N8. It reaches 45.6 dB at PGA code 28,
0.5 dB below the twin. That is 0.6 dB of margin over the echo target, not the
1 dB the study aims at, and the twin itself has only 1.1 dB. More margin needs
a longer canceller window or gear schedule than the default timers give, which
the specification must decide. The RTL implements this format, with the head
taps and the register defaults of the canceller page.

=========================  ==================  ======================================
Quantity                   Starting            Proposed and implemented
=========================  ==================  ======================================
canceller estimate         16 bits, 1/8 LSB    16 bits, 1/64 ADC LSB
EC state                   16 bits, 1/64 LSB   16 bits, 1/4096 ADC LSB from tap 8 on,
                                               1/256 ADC LSB for taps 0 to 7
EC used                    13 bits             10 bits (state ``>>> 6``) from tap 8 on,
                                               14 bits (state ``>>> 2``) for taps 0 to 7
NEXT state                 13 bits, 1/64 LSB   14 bits, 1/4096 ADC LSB
NEXT used                  10 bits             8 bits (state ``>>> 6``)
residual *r*               18 bits             19 bits, 1/64 ADC LSB
canceller error shift      3 to 4              4 (error LSB 1/4 ADC LSB)
=========================  ==================  ======================================

The proposed format narrows the used EC width by 3 bits on 88 of 96 taps and
the used NEXT width by 2 bits. At the architecture's 0.055 mm^2 per EC bit and
0.069 mm^2 per NEXT bit that saves about 0.15 mm^2 and 0.14 mm^2. The NEXT
state grows by one bit, about 0.014 mm^2 of latches. A coarser state on taps 0
to 7 needs its lane to round at 14 bits instead of 10, which is one shift in
the lane of each of those taps.

Step exponents per gear
-----------------------

The step exponent ``mu`` of a canceller scales the error by 2^mu, as on the
canceller page. For an effective step 2^g it is *g* + 10 + ERR_SHIFT + the state
bits below the used LSB.

=====  ==============  ================================  ================================
Gear   Effective step  EC and NEXT ``mu``, starting     EC and NEXT ``mu``, proposed
=====  ==============  ================================  ================================
0      2^-6            10                                14
1      2^-7            9                                 13
2      2^-9            7                                 11
3      2^-11           5                                 9
=====  ==============  ================================  ================================

The starting format uses ERR_SHIFT 3 and the proposed one ERR_SHIFT 4. A gear
0 of 2^-5 is at the stability limit of delayed LMS over 216 taps. The twin
diverged with it in one run of the SNR flow, while the 6-bit error saturation
keeps the fixed-point model stable, so the study uses 2^-6.

Other schedules for the proposed format were run with
``python3 dv/model/study.py --gears`` (263 s). The gears are given by the
exponents *g* of their effective steps, and the first row is from the table
above.

=======================  ===========  ===========  ===========  ===========
Gears 0 to 3             Fixed, 17    Double, 17   Fixed, 28    Double, 28
=======================  ===========  ===========  ===========  ===========
-6, -7, -9, -11          43.5 dB      45.1 dB      45.6 dB      46.1 dB
-5, -6, -8, -11          43.4 dB      45.0 dB      45.6 dB      46.0 dB
-6, -8, -10, -12         43.2 dB      45.7 dB      45.7 dB      46.4 dB
-5, -7, -9, -12          43.5 dB      45.5 dB      45.7 dB      46.3 dB
-6, -7, -8, -10          42.2 dB      43.7 dB      44.8 dB      45.2 dB
-6, -7, -9, -13          42.9 dB      44.8 dB      45.1 dB      46.0 dB
=======================  ===========  ===========  ===========  ===========

The other schedules gain at most 0.1 dB at code 28, and a larger last step
loses 0.8 dB, so the table above keeps 2^-6, 2^-7, 2^-9 and 2^-11.

Slicer SNR
----------

The SNR part of the study is not finished, and no SNR loss of the formats
against the twin can be given yet. Run it with
``python3 dv/model/study.py --snr --pga 22``. It trains the cancellers as
above, then the FFE and DFE for 2^18 symbols while both ends send three-level
training symbols and the cancellers stay in gear 3, and then runs 2^16 symbols
of PAM-5 data in gear 3. It reports the slicer SNR over the last 2^14 clocks,
relative to the PAM-5 signal power. PGA code 22 keeps the data below ADC
clipping. Because the fine-gain loop is not modelled yet, the fine gain puts
one level step of the far-end cursor at 64 on ``ffe_x``, and the FFE cursor is
cleared to 4096.

The command gave these figures (375 s), none of them a converged link.

=================================  ===========  ===========
Canceller format, equalizer gears  Fixed, 22    Double, 22
=================================  ===========  ===========
starting, default                 7.2 dB       6.9 dB
starting, A                       11.2 dB      11.1 dB
starting, B                       8.8 dB       8.2 dB
F6 S12 EC10 N8, default            7.8 dB       6.9 dB
F6 S12 EC10 N8, A                  11.6 dB      11.1 dB
F6 S12 EC10 N8, B                  8.8 dB       8.2 dB
=================================  ===========  ===========

Schedule A uses FFE steps 4, 5, 6 and 8 and DFE steps 5, 6, 7 and 9, and
schedule B FFE steps 4, 5, 7 and 10 and DFE steps 5, 6, 8 and 11 (exponents
of the equalizer page, larger is smaller). The runs show three effects that
block a meaningful comparison.

* The equalizers adapt decision-directed with the five-level slicer while the
  far end sends three levels. Such a signal has false solutions with no slicer
  error, for example an output equal to the sum of two successive symbols,
  which is again a PAM-5 level. In these runs the error falls to 15 to 25 dB
  below the PAM-5 power over the last 2^14 clocks of training symbols and
  rises to the figures above when PAM-5 data starts.
* With the far end present, the far-end signal at the subtraction point is
  about eight times the range of the 6-bit canceller error at ERR_SHIFT 4, so
  a canceller update in gear 3 becomes a fixed-size step driven by the far-end
  signal. One gear-3 step cannot serve both phases. The echo target with the
  far end silent needs about 2^-11, while the usual LMS misadjustment estimate
  puts the step that keeps the far-end gradient noise 30 dB below the far-end
  signal near 2^-18 for 216 taps.
* The default equalizer gears (7, 9, 11 and 13 for FFE and DFE) adapt too
  slowly to open the eye of ``long_100m`` within W4.
