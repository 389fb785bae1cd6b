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
   * - ``model_echo_target``
     - On ``long_100m`` the master's cancellers reach 40.6, 42.4, 42.4 and
       43.7 dB in fixed point and 42.5, 43.4, 51.9 and 50.3 dB in the twin
       after the 2^18-symbol W3, against the 45 dB target. The twin misses
       on two pairs as well, so the schedule and the spans (the echo through
       the trained FFE reaches past 96 taps, NEXT past 40) limit it, not only
       the formats.
   * - ``model_replay_selftest``
     - ``replay.py`` still drives the earlier unit interfaces (subtraction
       and canceller error in alp_afe_ctl), which the revised model replaced
       with the pair-slice interfaces of *Reference model and channels*.
   * - ``model_link_twin`` (long list, not in CI)
     - On ``long_100m`` the slave's pair D collapses during its
       decision-directed start in W1: its decisions go to 0 and its equalizer
       gain toward 0, so every nonzero symbol is wrong while ``eq_err`` stays
       small. The other cases and pairs link. The fixed-point run with the
       proposed formats shows the same on one pair of ``long_100m_refl``. The
       model has no restart, which deskew's marker timeout would trigger.
   * - ``top_b2b_*`` (long list, not in CI)
     - No back-to-back run reaches link. On ``long_100m`` with a fixed slave
       phase, the slave's FFE collapses in W1: from clock 18,748 it adapts on
       the three-level slicer, and by clock 60,000 every decision of every
       pair is 0 and the FFE output is about 7 slicer units rms, so no frame
       is decoded. When the master goes silent for W2 the slave restarts on
       its W1 timeout, and the master's W2 then times out. Each run takes 10
       to 40 minutes, so the long list is outside ``make test``.
   * - ``mutants_eq``
     - eqy does not prove the equivalent rows m42 and m43 of *Mutants*, both
       of which widen a sign extension that the assignment cuts back. Yosys
       ``read_verilog`` stops on an internal assertion while reading
       ``alp_dfe.v`` (m42). For m43 the ``sat`` strategy proves the changed
       partition at once but does not finish the unchanged slicer partition
       ``s_even`` of ``alp_dfe_core`` within the time limit, so the entry also
       runs past its CI share.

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
     - missed in the model
     - In the back-to-back model on the 100 m-class channel the cancellers
       reach 37.8 to 46.6 dB in fixed point and 38.4 to 54.0 dB in the twin
       at the end of each end's canceller window (doc/formats.rst,
       Fixed-point study). ``canc_ec_echo`` reaches 52.0 dB on its synthetic
       echo. The top-level measurement is ``tb_echo_target``.
   * - Slicer SNR within 1 dB of the double-precision model at 200 ppm
     - missed in the model at 0 ppm
     - On the 100 m-class channel the fixed-point model in the specified
       formats reaches 30.7 to 33.0 dB and the twin 38.5 to 41.1 dB. Most of
       the loss comes from the DFE coefficient LSB of 1/4 slicer unit and from
       the slave's fine gain re-quantizing the FFE input (doc/formats.rst,
       Slicer SNR). The timing loop and the 200 ppm offset are not modelled.
   * - Link-up within 2^20 symbols
     - met in the model at 0 ppm, not measured at the top level
     - Both ends of the fixed-point model switch to five levels between
       symbols 796,956 and 797,279 on the three gigabit channels, with the
       default timers and a fixed slave phase.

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
  logged values of its inputs and takes the fine gain from the log. The
  model's link driver has an AGC and the fine-gain steps, but no baseline
  wander, timing loop or sequencer handshake.

Weaknesses
----------

* IRQ_STATUS reads 0x40 (saturation) right after power-up, because the
  datapath registers without reset saturate before the pipelines are flushed.
  The interface page gives 0.

* Energy detect reads the slicer input, so a link misses a silent far end
  when the residual echo, NEXT and noise alone have a mean magnitude of
  ``cfg_ed_lo`` or more (12 slicer units by default, an MSE of about 230 for a
  Gaussian residual), which is still below the default MSE limit. The silent
  level behind the thresholds takes the trained FFE as a flat gain, and the
  residual at the slicer input of a top-level link has not been measured.
* The slave's decision-directed start in W1 needs the FFE clear to load a
  second tap (the model loads -init / 2 after the cursor). With the single
  cursor tap of the specification the slave stays near 8 dB on the 100
  m-class channel. Even with it, 3 of 84 slave pair starts run collapsed to an
  all-zero output (the three-level alphabet sends 0 half the time), which
  only a restart clears.
* The DC loop of *Converter control* (13 fraction bits, integer subtraction)
  leaves the held DC estimate about 2 ADC LSB off in the canceller windows and
  toggles the FFE input by one LSB. The model's link uses 17 fraction bits and
  a DC-removed sample in quarter LSB instead.
* The bulk delay that aligns the echo through FFE tap 0 with canceller tap 0
  is 14 in the model with the testbench AFE latency, not the default of 10.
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
