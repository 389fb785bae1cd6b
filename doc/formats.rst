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
DC estimate ``dc_acc``      29     2^-19 ADC LSB             ``>>> 17`` when subtracted      29 bits
DC-removed sample           13     1/4 ADC LSB               exact                           none needed
EC coefficient state        16     2^(W_s - 20) slicer unit  dithered, sign and magnitude    16 bits
EC coefficient read         W_s+1  1/32 slicer unit          state ``>>> (15 - W_s)``        from the state
NEXT coefficient state      16     2^(W_s - 20) slicer unit  dithered, sign and magnitude    16 bits
NEXT coefficient used       W_s    1/16 slicer unit          state ``>>> (16 - W_s)``        from the state
canceller estimate          16     1/16 slicer unit          EC sum rounded half up, NEXT    16 bits, once
                                                             exact
baseline integrator         24     2^-15 ADC LSB             floor when subtracted           24 bits
baseline-corrected *b*      13     1/4 ADC LSB               ``>>> 3``, then ``>>> 1``       13 bits
fine gain                   8      unsigned, 1.0 is 128      table ratio per PGA step        at most 1.0
FFE input ``ffe_x``         10     ADC LSB                   half up                         10 bits
FFE coefficient             14     2^-11, 2048 is 1.0        dithered floor                  14 bits
FFE sum                     27     2^-11 ADC LSB             exact                           none needed
FFE output *y*              14     1/4 slicer unit           sum ``>>> 9``                   14 bits, once
residual *r*                18     1/16 slicer unit          ``(y <<< 2)`` minus estimates   none needed
DFE input *u*               16     1/4 slicer unit           ``r >>> 2``                     none needed
DFE coefficient             16     1/64 slicer unit          dithered floor                  used bits of the tap
                                                                                             (16, 12, 12, 12)
DFE sum *z_f*               21     1/64 slicer unit          ``16 u`` minus the taps, exact  none needed
slicer input *z*            12     slicer unit               ``z_f >>> 6``                   12 bits, once
soft value                  8      4 slicer units            ``z >>> 2``                     8 bits
slicer error ``eq_err``     12     slicer unit               exact                           none needed
canceller error             6      2^ERR_SHIFT / 4 slicer    quarter-unit slicer error       6 bits
                                   unit                      ``>>> ERR_SHIFT``
PGA code                    5      1/8 octave of gain        AGC step                        0 to 31
phase code                  7      1/128 symbol              none                            wraps modulo 128
==========================  =====  ========================  ==============================  =====================

The dithered floor of a canceller update adds a dither of up to 11 bits from
the 17-bit LFSR of the canceller page before the floor, and that of an FFE or
DFE update adds ``lfsr mod 2^mu`` from the 16-bit LFSR of the equalizer page.
Over one LFSR period both have no bias for any update size, which
``model_selfcheck`` checks for the canceller lanes.

Fixed-point study
-----------------

The study runs the back-to-back link of the reference model (``link.py``, see
*Reference model and channels*) on ``short_5m``, ``long_100m`` and
``long_100m_refl``, once in the fixed-point formats of the table above and once
in the double-precision twin. Both ends have four pairs, the slave samples at a
fixed phase per pair, and the frequency offset is 0 ppm. Training starts at
symbol 0 with the master's W1, and PCS data (uniform PAM-5) follows the
end-of-training frames. The twin and fixed-point figures below come from these
commands, each about 30 minutes on this machine when it is loaded::

   python3 dv/model/link.py --twin
   python3 dv/model/link.py

The rows marked *earlier* were run before the DFE coefficient took its
present format, with 12-bit coefficients at 1/4 slicer unit and the earlier
canceller taper (``--ec-widths 12,9,9,5,5,5,5,5,4,4,4,3 --next-widths
6,5,5,4,4``), and with 14-bit coefficients at 1/16 slicer unit and the taper
of the study (``--set dfe_extra=2 --ec-widths 12,10,10,7,6,6,6,5,5,5,5,5
--next-widths 7,6,6,5,5`` at that time).

Schedule
~~~~~~~~

These are the model's defaults (``Schedule`` in ``link.py``). Timers are in
clocks of two symbols.

=====================================  ============================  ==========================================
Setting                                Value                         Note
=====================================  ============================  ==========================================
W1 (master)                            65,536 clocks (2^17 symbols)  the slave follows on energy loss
AGC sub-window                         2,048 clocks (2^12 symbols)   far end in four steps of 512 clocks with a
                                                                     PGA move after each, slave echo in one
slave W2 canceller training            131,072 clocks                after the sub-window
W3                                     131,072 clocks                the slave's W3 is longer by the guard
W4                                     65,536 clocks
guard, energy-detect latency           1,024 and 512 clocks
ready frames before the end of         4 frames
training
gear timers 0, 1, 2                    8,192, 16,384, 16,384 clocks  gear 3 is tracking
start gear                             0 in the first training of    W4 and the slave's W3 start at gear 2
                                       each class
EC and NEXT ``mu`` per gear            13, 11, 9, 5                  steps 2^-9, 2^-9, 2^-9, 2^-12
``ERR_SHIFT`` per gear                 6, 4, 2, 1
FFE ``mu`` per gear                    1, 2, 4, 7
DFE ``mu`` per gear                    4, 4, 6, 8
FFE clear                              tap 2 = 4608, tap 3 = -2304   see below
``FINE_INIT``                          870                           r_max of 1.18
AGC target                             14,000 ADC LSB^2              118 ADC LSB rms
bulk delay                             14
DC loop                                17 and 2 fraction bits        estimate and DC-removed sample, the formats
                                                                     of *Converter control*
=====================================  ============================  ==========================================

The effective canceller step, in slicer units of tap move per slicer unit of
error and unit symbol, is 2^(mu - ERR_SHIFT - 16). A step of 2^-9 is close to
the fastest acquisition of 216 taps with partial update, and 2^-8 already
diverges in the twin. The FFE and DFE steps are large in gear 0 because the
100 m-class channel gives the joint FFE and DFE problem a large eigenvalue
spread. With the earlier steps (FFE 4, 6, 8, 10) the slave's equalizers stayed
near 20 dB, 24 dB below the least-squares solution on the same data.

The last ``ERR_SHIFT`` of 1 puts the 6-bit error range at +-16 slicer units.
In the fixed-point run the error saturated in fewer than 0.3 % of the gear-3
updates on ``short_5m`` and ``long_100m``, and in 25 % on ``long_100m_refl``,
where the uncancelled echo beyond the span stays in the error.

Slicer SNR
~~~~~~~~~~

The slicer SNR is the PAM-5 power (2 x 128^2) over the mean square of
``eq_err`` from 2,048 symbols after the five-level switch to the end of the
run, at least 2^16 symbols per pair. Errors count wrong decisions of all eight
pairs over the same symbols.

==================  =====================  ==============================  ==============================  ========
Channel             Model                  Master A to D (dB)              Slave A to D (dB)               Errors
==================  =====================  ==============================  ==============================  ========
``short_5m``        twin                   49.5 49.0 48.9 48.6             49.1 48.9 49.7 50.1             0
\                   fixed point            46.1 44.4 44.9 44.1             43.3 44.2 43.2 43.8             0
\                   earlier, 12-bit DFE    33.6 34.6 35.2 34.5             34.7 34.2 34.4 33.5             0
\                   earlier, 14-bit DFE    41.5 41.7 41.4 42.5             39.9 39.5 40.0 40.0             0
``long_100m``       twin                   40.2 38.4 41.1 40.3             39.4 38.6 41.0 13.4             50,612
\                   fixed point            39.1 37.5 39.2 39.0             37.7 37.1 38.5 37.9             0
\                   earlier, 12-bit DFE    31.3 31.9 31.6 33.0             31.6 30.7 32.0 31.8             0
\                   earlier, 14-bit DFE    36.6 36.2 37.0 37.7             36.4 35.3 36.6 35.4             0
``long_100m_refl``  twin                   26.8 26.6 27.4 26.8             26.6 26.6 27.1 27.1             0
\                   fixed point            26.5 26.4 27.2 26.7             26.4 26.4 27.1 26.0             0
\                   earlier, 12-bit DFE    22.9 24.0 24.6 24.4             24.4 24.6 24.6 22.1             0
\                   earlier, 14-bit DFE    26.2 26.2 26.8 26.4             26.0 26.0 26.6 38.2             54,157
==================  =====================  ==============================  ==============================  ========

The fixed-point model links on all three channels with no symbol error. The
twin links on ``short_5m`` and ``long_100m_refl``. In the twin on
``long_100m`` and in the earlier 14-bit run on ``long_100m_refl``, the slave's
pair D collapsed during its decision-directed start in W1: its decisions went
to 0 and its equalizer gain toward 0, so ``eq_err`` is small (the SNR column
shows 13.4 and 38.2 dB) while every nonzero symbol is wrong. The three-level alphabet sends 0 half the
time, so the all-zero output is an attractor of decision-directed adaptation.
In the real link, deskew would find no marker on that pair and restart
training, which the model does not do. A run with the earlier DFE coefficient
timing (slicing with the coefficients of the input clock) linked all three
cases with every pair between 38.1 and 41.2 dB on ``long_100m``, and 24
further W1 starts of the slave on the two 100 m-class cases with other noise
did not collapse. Without the second FFE init tap, the slave's start stayed
near 8 dB on most pairs of ``long_100m``.

With the 12-bit DFE coefficient at 1/4 slicer unit the fixed-point model lost
8 dB against the twin on ``long_100m`` and 15 dB on ``short_5m``. That LSB was
the largest loss: under dithered updates every tap wanders by about 1.4 LSB
rms whatever the step, which alone limits the SNR to about 39 dB. The
quantity study below found that the DFE coefficient in double precision
recovers 6.3 of the 7.8 dB on ``long_100m`` and four more bits (16 bits at
1/64 slicer unit, same range) 5.9 dB, while two more bits (the earlier 14-bit
rows) left the pairs of ``long_100m`` 2.3 to 4.3 dB below the twin. The
specified format is therefore the 16-bit coefficient at 1/64 slicer unit, with
the taper of *DFE taper* below.

With the present canceller taper and the 12-bit DFE coefficient, the model
gave 33.2 31.8 33.3 32.9 dB on the master's pairs and 31.4 31.7 32.1 32.8 dB on
the slave's pairs of ``long_100m`` (``python3 dv/model/link.py long_100m`` on
the commit before the format change, 918 s), against the ``fixed point`` rows
above, so the specified format gains 5.1 to 6.4 dB per pair and 5.8 dB on
average there. The echo figures of that run moved by at most 0.7 dB.

In the present formats the fixed-point model comes within 0.9 to 2.5 dB of the
twin on the seven pairs of ``long_100m`` whose start did not collapse in the
twin, and within 3.4 to 6.5 dB on ``short_5m``, so it still misses the target
of 1 dB. The causes that remain, largest first:

* The slave's fine gain below 1 re-quantizes the 10-bit FFE input, which adds
  about 1 slicer unit squared of noise behind the FFE gain of the 100 m-class
  channel. The master, whose fine gain is 1, has no such loss. In the quantity
  study a 12-bit FFE input added 1.3 to 1.9 dB on the slave's pairs once the
  DFE coefficient noise was gone.
* The floor of *z* to the slicer unit adds 1/12 plus a bias of 1/2 slicer unit
  to ``eq_err``, which limits the measured SNR to about 50 dB and costs about
  0.5 dB at the twin's 41 dB.
* The FFE coefficient, the canceller and its error and the ADC path each cost
  0.2 to 0.6 dB (*Precision per quantity*). These formats belong to other
  units and were not changed here.

Precision per quantity
~~~~~~~~~~~~~~~~~~~~~~

To find which formats cost the slicer SNR, you can take single quantities of
the format table to double precision inside the fixed-point model and run the
link on ``long_100m`` again. The ``Schedule`` fields below select them, and
every field at 0 or empty gives the specified formats bit for bit (a full
fixed-point link run gives the same results with and without the fields).

=========================  ==================================  ====================================================
Quantity                   Setting                             Double precision
=========================  ==================================  ====================================================
ADC path, fine gain        ``exact_units=afe``                 DC estimate, DC-removed and corrected samples,
                                                               baseline integrator, fine gain and its product.
                                                               ``ffe_x`` is rounded half up to the ADC LSB as
                                                               specified
FFE input                  ``ffe_x_frac=10``                   ``ffe_x`` with 10 fraction bits, same range
FFE coefficient            ``ffe_c_extra=12``                  LSB 2^-23, same range
canceller                  ``exact_units=canceller``           EC and NEXT states and used values, without taper,
                                                               rounding or saturation. The estimate is floored to
                                                               1/16 slicer unit
canceller error            ``cerr_extra=6``                    6 more fraction bits, unsaturated
DFE coefficient            ``dfe_extra=8``                     LSB 2^-14 slicer unit, same range
=========================  ==================================  ====================================================

The DC estimate and the baseline integrator are the loop states of the ADC
path, so the first row includes them. The FFE, DFE and canceller coefficient
states are the coefficients of their rows. The soft value drives no loop in
the model (the slicer error comes from *z*), so it cannot move the SNR and was
not run. The FFE output, the residual, the DFE input, the slicer input and the
canceller estimate have no switch and stay in their formats in every row.

The runs use windows half as long as the schedule's (W1 and W4 32,768 clocks,
W2 and W3 65,536 clocks) with the gear timers of the schedule. With them the
fixed-point model reaches 30.9 to 32.9 dB and the twin 38.2 to 41.1 dB, ranges
within 0.3 dB of the full-length ones above, so the shortening keeps the
comparison. The first nine rows come from one command, which takes 7 minutes
with two processes, and 15 minutes when the machine is loaded::

   python3 dv/model/study.py --quantities

The other rows are single runs of the link with the same windows::

   python3 dv/model/link.py long_100m --set t_w1=32768 t_w2=65536 t_w3=65536 t_w4=32768 SETTING

In the table below, the gap is the largest shortfall against the twin over
the eight pairs, and the gain is the mean gain over the eight pairs against
the fixed-point row, both in dB. These runs were made with the earlier 12-bit
DFE coefficient at 1/4 slicer unit, where ``dfe_extra`` counted bits below
that LSB (12 for double precision and 4 for the 16-bit rows).

=========================================  ===================  ===================  =====  =========
Double precision or format                 Master A to D (dB)   Slave A to D (dB)    Gap    Gain
=========================================  ===================  ===================  =====  =========
none (fixed point)                         32.2 30.9 32.9 32.8  31.4 31.7 31.9 32.3  8.7    0
every quantity (twin)                      40.1 38.2 41.1 40.6  39.4 38.8 40.6 39.9  0      7.8
ADC path, fine gain                        33.0 30.8 32.5 33.2  32.6 32.1 32.0 31.4  8.6    0.2
FFE input                                  32.5 32.8 32.6 32.8  32.7 32.1 33.7 32.0  8.5    0.6
FFE coefficient                            32.5 32.9 33.3 33.6  31.8 32.2 31.6 32.1  9.0    0.5
canceller                                  32.9 31.5 33.8 33.2  32.4 32.6 32.4 31.5  8.4    0.5
canceller error                            32.8 31.3 33.6 32.3  31.7 32.2 32.4 31.8  8.4    0.3
DFE coefficient                            39.2 37.9 39.6 39.9  37.4 37.0 38.9 36.9  2.9    6.3
all six rows above                         39.9 38.3 40.3 40.8  39.5 38.4 40.6 38.7  1.2    7.6
DFE 16 bits                                38.9 37.4 38.8 39.5  36.9 36.4 38.5 36.9  3.0    5.9
DFE 16, FFE input 12 bits                  39.1 37.7 39.4 39.5  38.2 37.6 39.5 38.8  1.7    6.7
plus FFE coefficient 16, error 8 bits      39.2 37.6 39.7 40.0  38.5 37.7 39.8 38.2  1.6    6.8
four bits more in each of these four       39.2 37.6 39.6 40.0  38.6 37.9 40.0 13.6  1.5    7.0
specified, 16-bit DFE with taper           39.1 37.5 39.2 39.6  37.0 36.5 38.6 36.7  3.2    6.0
=========================================  ===================  ===================  =====  =========

The four rows before the last set ``dfe_extra=4``, then ``ffe_x_frac=2`` in
addition, then also ``ffe_c_extra=2 cerr_extra=2``, and then 4 in each of
these four fields. The last row is the fixed-point row of the study in the
present format (``python3 dv/model/study.py --quantities "fixed point"``, 371
s), against the twin and fixed-point rows of the earlier runs. It lies within
0.4 dB of the 16-bit row on every pair.

Every run links with zero errors except the last, in which the slave's pair
D collapsed during its decision-directed start in W1 (46,036 errors), as the
twin did in the full-length run above. Its gap and gain leave that pair out.

To see the spread between runs, the twin and the row with all six
quantities in double precision were run again with ``--seed 2``. The twin
gave 40.8 38.4 41.3 40.5 and 39.4 39.1 40.4 dB on the master's pairs and the
slave's pairs A to C, within 0.7 dB of its seed-1 figures, and the other run
gave 40.5 38.4 40.6 40.7 and 39.6 38.7 40.2 dB, at most 0.7 dB below the
twin. In both runs the slave's pair D collapsed in W1 (54,411 and 48,874
errors).

The DFE coefficient is the one format that matters alone. In double precision
it recovers 6.3 of the 7.8 dB, and with four more bits (16 bits, LSB 1/64
slicer unit, same range) 5.9 dB. Each other quantity recovers 0.2 to 0.6 dB
on average, which is about the spread between pairs of one run, and no
single one brings any pair within 1 dB. Because the noise powers add, a small
source only shows once the DFE coefficient noise is gone: with the DFE in 16
bits, a 12-bit FFE input adds 0.8 dB on average and 1.3 to 1.9 dB on the
slave's pairs.

No format set that was run puts every pair within 1 dB of the twin. With all
six quantities in double precision the worst pair (slave D) is 1.2 dB below
the twin with seed 1, and master C is 0.8 dB below with seed 1 and 0.7 dB with
seed 2, so that set is at the target within the spread between runs. The formats that have no switch
account for part of that. The floor of *z* to the slicer unit adds about 1/3
slicer unit squared to ``eq_err`` (the 50 dB limit in *Slicer SNR*), which at
the twin's 41 dB costs about 0.5 dB by itself. The closest practical set, a
16-bit DFE coefficient and a 12-bit FFE input, leaves the worst pair 1.7 dB
below the twin.

The area of these formats is estimated from the synthesized units of the
README by scaling each unit with the width that grows. The estimate is an
upper bound, because only part of each unit grows, and no unit was
synthesized in the new formats.

===========================  ======================  ===========================  =================
Format                       Change                  Unit figure (four pairs)     Estimate
===========================  ======================  ===========================  =================
DFE coefficient              12 to 16 bits           alp_dfe 0.328 mm^2           at most 0.11 mm^2,
                                                                                  measured 0.020 mm^2
FFE input ``ffe_x``          10 to 12 bits           alp_ffe 0.658 mm^2           at most 0.13 mm^2
FFE coefficient              14 to 16 bits           alp_ffe 0.658 mm^2           at most 0.09 mm^2
canceller error              6 to 8 bits             alp_ec 1.034, alp_next       not estimated
                                                     1.209 mm^2
===========================  ======================  ===========================  =================

The canceller error reaches only the update lanes of alp_ec and alp_next, for
which the README gives no figure of their own. The DFE coefficient was then
synthesized alone (``ALP_TOP=alp_dfe`` with ``syn/synth.tcl``): alp_dfe grows
from 82,208 um^2 with 12-bit coefficients to 87,237 um^2 with 16-bit
coefficients and taps 4 to 15 at 12 bits, and would reach 97,755 um^2 with 16
bits on every tap, so the taper pays for two thirds of the growth. The 16-bit DFE coefficient
and the 12-bit FFE input add up to about 0.24 mm^2 at most, on top of a build
G area that already misses its budget.

Echo cancellation
~~~~~~~~~~~~~~~~~

The echo figure is taken at the end of each end's canceller window (the
master's W3 and the slave's W2, 2^18 symbols with the far end silent) over the
last 2^14 symbols. It is the power of the noise-free echo and NEXT at the DFE
input through the held FFE, divided by the power of the residual without the
noise that passed the FFE.

==================  =====================  ==============================  ==============================
Channel             Model                  Master A to D (dB)              Slave A to D (dB)
==================  =====================  ==============================  ==============================
``short_5m``        twin                   45.9 46.6 45.3 42.8             45.4 49.4 42.5 48.9
\                   fixed point            39.7 37.4 38.4 37.1             36.2 37.5 38.2 38.9
\                   earlier, 12-bit DFE    35.8 38.6 39.6 34.7             39.5 39.1 34.4 37.6
\                   earlier, 14-bit DFE    36.3 38.2 39.6 37.1             39.4 38.5 34.0 37.9
``long_100m``       twin                   42.6 43.4 51.4 49.9             46.4 40.2 53.9 35.9
\                   fixed point            41.3 42.7 45.7 47.2             43.3 39.4 47.5 39.9
\                   earlier, 12-bit DFE    40.9 42.0 40.1 43.4             41.9 39.4 46.6 37.8
\                   earlier, 14-bit DFE    40.9 42.0 45.0 47.5             42.1 39.3 46.3 38.8
``long_100m_refl``  twin                   23.0 26.0 23.6 26.3             26.0 23.8 26.8 22.3
\                   fixed point            23.0 26.0 23.7 26.3             26.0 23.9 27.1 21.4
\                   earlier, 12-bit DFE    20.1 24.3 22.3 25.9             25.1 23.8 26.2 18.1
\                   earlier, 14-bit DFE    23.1 26.0 23.6 26.3             26.1 23.9 27.0 28.7
==================  =====================  ==============================  ==============================

The echo target of 45 dB is missed on some pairs of ``long_100m`` even by the
twin. On ``long_100m_refl`` the echo beyond the 96-tap span limits every pair
to about 26 dB, as the channel page expects. The ``fixed point`` and twin rows
come from the two commands at the top of this study. The earlier 12-bit rows
use the earlier taper of the canceller page (EC 12, 9, 9, 5, 5, 5, 5, 5, 4, 4, 4, 3
and NEXT 6, 5, 5, 4, 4). With it, nearly every segment from tap 24 on and
every NEXT segment reached its range during training and in link. With the
present taper, ``python3 dv/model/check_echo.py`` (the master's W3 on
``long_100m`` after shortened W1 and W2) gives 40.5, 42.4, 45.0 and 46.6 dB
in fixed point, against 40.6, 42.4, 42.4 and 43.7 dB with the earlier taper,
and the twin gives 42.5, 43.4, 51.9 and 50.3 dB.

Formats that move
~~~~~~~~~~~~~~~~~

The peaks are the largest magnitudes over the whole run of the twin, which
neither rounds nor saturates, on the three channels.

==========================  =====================  ==================  ==============================
Quantity                    Largest value          Format              Result
==========================  =====================  ==================  ==============================
FFE output *y*              3,584 quarter units    14 bits, 1/4 unit   confirmed, 7 dB of headroom
canceller estimate          16,004 (EC), 15,713    16 bits, 1/16 unit  confirmed, 0.2 dB of headroom
                            (NEXT) in 1/16 unit                        in the twin, which is reached
                                                                       only in acquisition
residual *r*                22,760 in 1/16 unit    18 bits             confirmed
slicer error ``eq_err``     1,422 slicer units     12 bits             confirmed
canceller error shift       see the schedule       6, 4, 2, 1          proposed
DFE coefficient             see DFE taper          16 bits, 1/64 unit  specified (was 12 bits, 1/4
                                                                       unit)
DC loop                     held estimate off by   17 fraction bits,   specified (was 13 bits,
                            about 2 ADC LSB        DC-removed sample   integer subtraction)
                                                   in 1/4 ADC LSB
==========================  =====================  ==================  ==============================

The estimate peaks of the twin (EC and NEXT near 16,000) come from the first
clocks of canceller acquisition, and the fixed-point estimate never exceeded
8,492.

Tap taper
~~~~~~~~~

The used width of a segment is the number of bits that the largest used
value of that segment needs, in the twin, over the three channels, at the end
of each canceller window and every 4,096 clocks in link. Values are in 1/16
slicer unit.

================  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
EC segment        0     1     2     3     4     5     6     7     8     9     10    11
================  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
largest value     1596  401   350   44    20    19    16    14    13    10    9     8
width, study      12    10    10    7     6     6     6     5     5     5     5     5
echo target run   2540  50    43    37    23    17    20    13    9     11    7     0.7
width, unit page  13    10    10    7     6     6     6     5     5     5     5     5
================  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

================  ====  ====  ====  ====  ====
NEXT segment      0     1     2     3     4
================  ====  ====  ====  ====  ====
largest value     35    16    24    14    11
width, study      7     6     6     5     5
echo target run   43    23    24    15.6  15.8
width, unit page  7     6     6     5     5
================  ====  ====  ====  ====  ====

Segment 2 of the echo canceller needs 10 bits only for the 12 m connector of
``long_100m_refl``, and 8 bits on the other two channels. The tail segments
hold mostly the tracking noise of the taps, which is below 1 slicer unit.
The fixed-point link with this taper and the 14-bit DFE coefficient gave the
``earlier, 14-bit DFE`` rows.
Against the taper of the canceller page, its echo figures on ``long_100m``
are the same within 1 dB on most pairs and up to 4.9 dB better on master
pairs C and D. Because the model misses the echo target on some pairs with
either taper, the study cannot show the 1 dB margin that the table was meant
to keep, and the widths above are the least that hold every converged value.
The canceller page takes these widths, with 13 bits in segment 0 of the echo
canceller for the echo target run below, where the echo through the cleared
FFE reaches 2,540. The ``echo target run`` rows give the largest exact tap of
each segment in that run, from the symbol responses through the cleared FFE
(``check_echo.py --forced`` prints them). One NEXT tap of pair B (tap 31,
15.6) passes the range of its segment by 0.6 LSB there.

DFE taper
~~~~~~~~~

The largest DFE coefficient magnitudes over the whole run of the two commands
at the top of this study are given below in slicer units, per group of four
taps, together with the used width of the format. The fixed-point run had
16 bits on every tap (``dfe_extra=4`` on the 12-bit format, the same LSB and
range). The twin column leaves out the slave's pair D of ``long_100m``, whose
start collapsed and whose taps then wandered up to 87 slicer units.

==========  =============  ======  ==================  =======================
Taps        Fixed point    Twin    Twin, end of run    Used bits (range)
==========  =============  ======  ==================  =======================
0 to 3      57.8           57.3    55.2                16 (+-512 slicer units)
4 to 7      17.8           43.0    19.1                12 (+-32)
8 to 11     20.3           23.2    18.0                12 (+-32)
12 to 15    21.6           44.9    2.9                 12 (+-32)
==========  =============  ======  ==================  =======================

Taps 4 to 15 take 12 bits. That holds every value of the fixed-point run, so
the run with 16 bits on every tap and the run in the specified format give
the same figures bit for bit, and every converged value of the twin with at
least 1.7 times margin. Only the twin's slave pair D of ``long_100m_refl``
passed 32 slicer units on taps 4 and 12, during its start in W1. Taps 0 to 3
keep the full 16 bits because tap 0 holds 55 slicer units in link. A taper of
taps 12 to 15 to 11 bits would still hold every converged value, but the
fixed-point run reached 21.6 there during training and was not run with that
width.

Echo target run
~~~~~~~~~~~~~~~

``tb_echo_target`` trains the master's cancellers in a forced W3 on
``long_100m`` with the far end absent: PGA code 28, a shaping FIR of one tap
(64), phase codes 0, fine gain 1, the FFE held at its clear value (2.25 at
tap 2 and -1.125 at tap 3), the register defaults for gears, steps and error
shifts, and 2^18 symbols from cleared banks. ``python3 dv/model/check_echo.py
--forced`` runs the same conditions in the model, in fixed point and in the
twin, about 3 minutes. Its figure is the power of the noise-free echo and NEXT
through the held FFE over the power of the residual without the noise that
passed the FFE, over the last 2^14 symbols. The span limit is that figure with
exact taps over the 96 echo taps and the 40 taps of each NEXT canceller, from
the symbol responses of every path. The bulk delay rows add ``--set
bulk_delay=15``, which moves every canceller one line position later. The
NEXT rows start only the NEXT taps one or three line positions later
(``--next-offset``).

==============================================  ==============================
Run                                             Pairs A to D (dB)
==============================================  ==============================
fixed point, earlier taper                      16.1 16.2 16.0 16.1
fixed point, present taper                      46.6 43.6 53.3 51.6
fixed point, present taper and fine bit         46.8 43.7 55.0 52.3
``tb_echo_target``, present taper and fine bit  46.7 43.6 55.2 52.6
twin                                            47.2 44.0 61.2 54.6
span limit                                      47.5 44.7 none 55.7
fixed point, bulk delay 15                      48.4 44.6 53.8 51.5
twin, bulk delay 15                             49.4 45.1 60.7 55.3
span limit, bulk delay 15                       50.0 46.0 none 56.5
fixed point, NEXT one position later            48.2 44.7 53.6 52.1
twin, NEXT one position later                   49.3 45.1 60.9 55.4
span limit, NEXT one position later             50.0 46.0 none 56.5
fixed point, NEXT three positions later         48.4 45.3 53.5 52.8
twin, NEXT three positions later                49.7 45.8 60.6 57.6
span limit, NEXT three positions later          50.7 46.7 none 61.0
==============================================  ==============================

The fine bit is the state bit below the used LSB that the echo filter also
reads (*Echo and NEXT cancellers*, Number formats). The rows with a bulk
delay of 15 or later NEXT taps were run without it.

With the earlier taper the echo through the cleared FFE, 2,540 in 1/16
slicer unit at the hybrid tap, passes the 12-bit range of segment 0, and
the figure stays near 16 dB. With the present taper no segment reaches its
range, and the fixed-point figures come within 0.6 dB of the twin on pairs A
and B. The loss on pairs C and D is the used-coefficient LSB. Each used value
toggles between two neighbouring levels, which costs about 1/6 LSB^2 per tap,
and over 216 taps at a symbol power of 2 that is about 54 dB below the echo.
The twin comes within 0.7 dB of the span limit on pairs A and B and reaches
61.2 dB on pair C, whose spans hold every tap, so the gears and steps are not
what limits the figure. Pair B misses the target even in the twin, because
its NEXT responses reach past tap 40. In this run the responses start at tap
3, so taps 0 to 2 of every canceller hold nothing. A trained FFE can put
signal on taps 1 and 2 through its two taps ahead of the cursor, and a phase
code of 14 or more moves every response one tap earlier, so a later start of
the NEXT taps has to be checked in the back-to-back link.

Differences between fixed point and twin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both models take the same ADC samples, symbols, schedule and AGC moves. The
fixed-point model differs in these points only: the DC estimate and the fine
gain product are rounded and saturated, the FFE, DFE and canceller states
round with their dithers and saturate, the FFE output, the DFE input and the
slicer input are floored and saturated, the canceller error is quantized to 6
bits, and the used canceller values are truncated to their segment widths and
saturate there. The twin keeps the fine gain ratio of a PGA move exact, while
the fixed-point model uses the step table of alp_afe_ctl.
