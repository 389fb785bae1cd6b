Known issues
============

This page lists every failing test, missed or unmeasured target, unbuilt
feature and known weakness of the current design. Each line gives the reason.
A failing test stays in the suite and is also listed in
``dv/tests/known_failures.txt``, so that ``make test`` reports it without
failing.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``tb_echo_target``
     - On the revised receiver the master's cancellers reach 35.3 to 36.6 dB
       on the 100 m-class channel after 2^18 symbols in forced W3, taken at
       the subtraction point with the noise floor removed. The target is 45
       dB. A replay of the same run through the model's canceller, FFE and
       DFE units matches every logged output, so the shortfall lies in the
       specified formats, gears and window rather than in the RTL.
   * - ``replay_frozen_model``
     - The model's alp_afe_ctl keeps fraction bits in the DC-removed sample,
       while *Converter control* and the RTL subtract ``dc_acc >>> 13`` from
       the integer sample, so ``ffe_x`` differs by one LSB once the DC
       estimate is negative. Every other unit output and every captured bank
       of the run matches the model.
   * - ``top_b2b_*`` (long list, not in CI)
     - No back-to-back run reaches link. On ``long_100m`` with a fixed slave
       phase, the slave's FFE collapses in W1: from clock 18,748 it adapts on
       the three-level slicer, and by clock 60,000 every decision of every
       pair is 0 and the FFE output is about 7 slicer units rms, so no frame
       is decoded. When the master goes silent for W2 the slave restarts on
       its W1 timeout, and the master's W2 then times out. Each run takes 10
       to 40 minutes, so the long list is outside ``make test``.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Status
     - Figure and reason
   * - Build G area at most 3.5 mm^2
     - missed
     - ``make synth`` gives 4.64 mm^2 for build G, 1.14 mm^2 over. By unit,
       the four echo cancellers take 1.31 mm^2 and the four NEXT units 1.45,
       about 0.26 mm^2 over their bottom-up budget after the formats of the
       fixed-point study and the write-register snapshot. The FFEs take 0.77
       mm^2 against 0.53, the DFEs 0.29 against 0.19 and the four
       alp_afe_ctl 0.29 against 0.07. The architecture's rule applies: with
       every lever the estimate stays above 3.4 mm^2, so the architecture must
       be revisited (narrower FFE multipliers or fewer FFE taps, a cheaper
       fine gain, tap-tapered canceller range, a shared AGC measurement).
   * - Echo cancellation of 45 dB after 2^18 symbols
     - met in the model and in the unit test, not yet at the top level
     - The model reaches 45.6 dB on the 100 m-class channel at PGA code 28
       with the implemented formats (``model_echo_target``), 0.6 dB above the
       target. ``canc_ec_echo`` reaches 52.0 dB on its synthetic echo. The
       top-level measurement is ``tb_echo_target``.
   * - Slicer SNR within 1 dB of the double-precision model at 200 ppm
     - not measured
     - In the model, the equalizers do not converge on the 100 m-class
       channel within W4 with the default gears, in fixed point or in the
       twin (doc/formats.rst, Slicer SNR).
   * - Link-up within 2^20 symbols
     - not measured
     - No back-to-back link-up has been shown at the top level.

Not built yet
-------------

* ``make coverage``, ``make pnr``, ``make gls`` and ``make xreset`` stop
  with a message that they are not built. ``make formal`` runs the three
  proofs that exist (DFE equivalence, deskew FIFO, timing code step), which
  also run in ``make test``. Bounded sequencer progress and snapshot
  consistency are not proved yet.
* The reduced top for ``make pnr`` and the OpenROAD configuration.
* Cable fault location: the second pass with the 48-symbol extension is left
  to software, and no test locates a fault on the open and short channels.
* The 100BASE-TX receive mode of build T has unit tests only, and no channel
  case.
* The replay of a top-level run through the model feeds every unit from the
  logged values of its inputs and takes the fine gain from the log, because
  the model has no AGC, fine-gain steps or baseline wander yet.

Weaknesses
----------

* IRQ_STATUS reads 0x40 (saturation) right after power-up, because the
  datapath registers without reset saturate before the pipelines are flushed.
  The interface page gives 0.

* The AGC measures the power of the three-level training pattern, which
  carries about a quarter of the power of PAM-5 data. With the default target
  the PGA is set so high on the 100 m-class channel that PAM-5 data would
  clip the ADC.
* With the far end transmitting, the 6-bit canceller error is at its limit in
  most clocks, so a tracking-gear update is a fixed-size step driven by the
  far-end signal. One gear-3 step cannot serve both the echo target and the
  30 dB noise rule of the architecture.
* Training on a three-level pattern with a five-level slicer lets
  decision-directed adaptation settle on false solutions.
* The echo target margin of the implemented formats is 0.6 dB in the model,
  below the 1 dB the study aims at.
* Energy detect reads the slicer input, so a link misses a silent far end
  when the residual echo, NEXT and noise alone have a mean magnitude of
  ``cfg_ed_lo`` or more (12 slicer units by default, an MSE of about 230 for a
  Gaussian residual), which is still below the default MSE limit. The silent
  level behind the thresholds takes the trained FFE as a flat gain, and the
  residual at the slicer input of a top-level link has not been measured.
* Snapshot and preload words of echo-canceller taps 0 to 7 are in units 16
  times coarser than those of the other taps.
* One alp_dfe with its subtraction point synthesizes to 0.082 mm^2, so the
  four take 0.33 mm^2 against their budget of 0.20 mm^2 (``syn/synth.tcl``
  with ``ALP_TOP=alp_dfe``, typical library). The two compressor trees of the
  taps summed a clock early take about 0.029 mm^2, the feedback stage with its
  ten candidates about 0.010 mm^2, the subtraction 0.0035 mm^2, the 295
  flip-flops 0.014 mm^2 and the bank 0.005 mm^2. Each product is already one
  select and one inversion inside a single tree per symbol, so the trees cost
  about one full adder per row bit. Closing the gap needs fewer row bits, for
  example taps 4 to 15 fed to the filter from fewer bits of their state like
  the canceller taper, or fewer taps, which the specification would have to
  decide.
