# Alphard-PHY

Alphard-PHY is the digital receive DSP of a four-pair 1000BASE-T PHY, with a
100BASE-TX receive mode in build T. It runs on one 62.5 MHz clock, handles two
PAM-5 symbols per pair per clock, and is written in Verilog-2005 for IHP
SG13G2 with least standard-cell area as the design goal.

```
            PCS tx symbols (4 x 2 x 3b)                      PCS rx symbols + soft (4 x 2 x (3b + 8b))
                  |                                                        ^
              +---v----+  DAC codes (4 x 2 x 8b)                     +-----+------+
              | alp_tx |---------------------------> AFE            | alp_deskew |
              +---+----+                                             +-----^------+
                  | symbol lines (4 pairs)                                 |
   pair slice +---v----------------------------------------------------------------+
   (x4)       | ADC (2 x 10b) -> alp_afe_ctl -> alp_ffe --(-)--> alp_dfe, slicer   |
              |   DC, baseline, fine gain              ^             |             |
              |              alp_ec (96 taps) + alp_next (3 x 40 taps)             |
              |   slicer error to every filter and loop <------------+             |
              +--------------------------------------------------------------------+
                PGA, phase codes <- alp_timing      alp_seq    alp_diag    alp_regs (APB)
```

## Features

- Four 96-tap echo cancellers and twelve 40-tap NEXT cancellers that subtract
  after the FFE and adapt on the slicer error, with delayed-LMS partial
  update, 16-bit coefficient state in latch banks, tap-tapered rows and
  dithered rounding.
- Four 12-tap 2-parallel FFEs built as fast FIRs with one compressor tree per
  subfilter, four 16-tap DFEs with the first tap unrolled and 16-bit
  coefficients at 1/64 slicer unit, three-level training and five-level data
  slicers, and 8-bit soft values.
- Timing recovery with a Mueller-Muller detector per pair, each anchored
  against its own FFE's taps around the cursor, with the anchor of an offset
  loop held off over its first 1,024 clocks while its reference follows the
  FFE. In the slave a common
  proportional-integral loop over the pairs that passed steers code A, and
  the offset codes (B to D in the slave, all four in the master) are found by
  first-order offset loops during each pair's start and then held. An offset
  loop takes at most 112 steps either way in a start. No code
  moves more than one step per clock. Through W2 the slave's clock turns at
  the mean loop frequency of about its last 4,096 clocks of tracking.
- The acquisition of *Slave acquisition* in every attempt: each pair starts
  decision-directed from the held cursor preset with its loop closed, passes a
  check of error power and zero-decision share, or is retried a quarter symbol
  further on; a master whose start fails waits out the slave's W2, and a held
  retrain keeps its codes and runs only the check. The cursor preset follows
  the channel: each pair takes the near or the far preset from its far-end
  level (FFE_PRESET), alternates the two on its retries, and in the master is
  scaled by the far-end to summed ratio that its AGC measured, so the register
  reset values link on the short and the 100 m cables.
- The timing anchor takes the FFE tilt with the cursor's sign, and the common
  loop's integral term is cleared at every cleared attempt.
- AGC with a PGA set once for summed echo and far-end power and a fine gain
  of at most 1, DC offset removal, and baseline-wander correction whose sign
  follows the FFE cursor, so it stays negative feedback in either cursor
  sign. A pair received inverted keeps the positive cursor preset and decides
  inverted, and deskew finds its sign from its training markers, negates its
  output and reports it in PAIR_STATUS.INVERTED.
- Zero-mean training frame with balanced marker and flags (ready, short
  retrain, end of training), deskew of up to 8 symbols, startup sequencer for
  master and slave with gears, retrain and held state.
- Cable fault location in two passes over 144 line positions, the second
  through the 48-symbol extension of the transmit line with the pair's NEXT
  cancellers taking its hybrid echo, with the peak search in one scale across
  the tapered canceller segments and its own PGA code.
- Per-pair MSE in 1/8 slicer unit squared over 2^16-symbol windows, SNR and
  SNR margin in quarter dB.
- In 100BASE-TX the AGC measures the peak, the zero-share check has no lower
  bound and the anchor follows the FFE until the receive pair passes, so build
  T acquires on the baseline-wander stress pattern.
- APB register file with interrupts, coefficient snapshot and preload through
  a shadow buffer, and a C register header in `sw/alp_regs.h`.
- Builds G and T from one RTL (`rtl/alp_build_g.f`, `rtl/alp_build_t.f`).

## Using it

You need the tools of the rtl-flow machine image (Verilator 5, slang, Yosys
with read_slang, SymbiYosys with Yices and Bitwuzla, eqy, OpenROAD, the IHP
SG13G2 kit in `$PDK_ROOT`, OpenROAD-flow-scripts in `$FLOW_HOME` for
`make pnr`) and Python 3 with its venv module (Debian package
`python3-venv`).

The system Python refuses pip installs, so `make venv` creates a Python
environment in `build/venv` with the packages of `dv/requirements.txt`. Every
make target that runs Python depends on it, and make and the test runner put
`build/venv/bin` first on the path, so the `python3` of every test command is
that interpreter. Run `make venv` once before you call
`dv/scripts/run_tests.py` yourself. The runner stops with a message when the
environment is missing.

| Command | What it does |
| --- | --- |
| `make venv` | the Python environment in `build/venv`, made again when `dv/requirements.txt` changes |
| `make lint` | Verilator -Wall and slang on both builds, and docutils on every page of doc/ |
| `make elab` | Yosys elaboration of both builds: no latch outside the coefficient banks, no loop, no undriven or multiply driven net |
| `make test` | every registered unit and top-level test; this is the test command of CI |
| `make test-long` | the back-to-back link runs and their replays, past the CI time aim |
| `make synth` | Yosys synthesis of both builds with area per unit against the budget, then slow-corner timing of build G with both resets timed in one clock |
| `make synth-units` | synthesis of alp_ec, alp_next and alp_ffe alone |
| `make pnr` | layout of every unit of both builds, unit by unit at full size, with OpenROAD-flow-scripts from one configuration and the chip's SDC, then the sign-off checks of each layout (*Synthesis and layout* in the guide) |
| `make formal` | SymbiYosys proofs of the DFE equivalence, the deskew FIFO, the timing code step, coefficient snapshot consistency and bounded sequencer progress |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv` against its test |
| `make coverage` | line and branch coverage of the RTL and the checkers' cover points over the unit and top-level tests, about 21 minutes |

`.ci/run` installs the Debian packages that it uses and finds missing
(`python3-venv` among them), runs `make venv`, and then `make lint`,
`make elab` and `make test`. It needs nothing in `$HOME` and passes with an
empty one.

## Measured results

Each figure names the command that measured it. Area is Yosys with ABC on the
IHP SG13G2 typical library, before placement.

The Run column says where each figure comes from. The rows marked *rerun*
were measured in this round: the `make test` rows by `.ci/run` on a clean
clone of this revision, the `make synth` rows on this revision, and the model
rows on the revision that brought the change they describe (the DFE format,
the acquisition with offset loops). The rows marked *this change* were measured
on the revision that brought the change they describe, with the command lines
of their tests alone and not by `.ci/run`. The rows marked *earlier, not rerun* give
the last recorded run of the same command on an earlier revision. They were
not rerun, because the run is a long one (coverage, the long list) and did
not fit beside this round's work.

| Figure | Target | Measured | Command | Run |
| --- | --- | --- | --- | --- |
| Build G standard-cell area | at most 3.5 mm^2 | 4.160 mm^2 with the three NEXT cancellers of a pair added after their own sum registers (4.148 before that, 4.147 before the fixed banks of a quiet-state clear and the registered canc_off, 4.145 before the leak of slave pair A's anchor reference, 4.144 before the end of the held state at a change of role, mode or receive pair and the quiet-state clear kept through a restart, 4.140 before the offset-loop bound, the reset walk of the phase codes and the acquisition's run gate and role latch, 4.098 before the channel-following preset, the MSE fraction bits, the signed FFE tilt, the loop clear and the held-frequency average, 3.989 before the 16-bit DFE coefficients, the anchor and offset loops of alp_timing and the FFE tilt output); missed | `make synth` | rerun |
| Four alp_ec / four alp_next (budget 1.05 / 1.10) | | 1.092 / 1.222 mm^2 (alp_next 1.211 before its sum registers) | `make synth` | rerun |
| Four alp_ffe / alp_dfe / alp_afe_ctl (budget 0.60 / 0.20 / 0.08) | | 0.681 / 0.349 / 0.205 mm^2 (alp_afe_ctl 0.177 before the two presets and their scaling) | `make synth` | rerun |
| Control and register units (budget 0.42) | | 0.611 mm^2, of which alp_timing 0.075 and alp_seq 0.067 | `make synth` | rerun |
| Build T standard-cell area | | 4.160 mm^2 | `make synth` | rerun |
| Worst setup slack of build G at 16 ns, slow corner, before placement, flop data pins, 0.3625 ns setup uncertainty | no negative slack | +0.144 ns, met (+0.203 ns before the quiet-state clear mend, +0.534 ns before the leak of slave pair A's anchor reference). Worst per unit: alp_timing 0.144, alp_afe_ctl 1.220, alp_ffe 1.353, alp_ec 2.585, alp_next 2.676, alp_regs 2.902, alp_diag 3.708, alp_seq 4.175, alp_dfe 4.284, alp_tx 4.558, alp_coef_ctl 8.755, alp_deskew 9.155 ns, reset paths included (core +4.035/+1.038 ns, APB +4.505/+0.865 ns setup/hold). The worst path runs from a configuration register through the sequencer's state machine and acquisition run (`acq_run`), the common loop's detector sum and loop arithmetic of alp_timing into a flop of alp_timing. With the acquisition's own run gate on the offset enables and the common mask in that path it had -0.109 ns, so alp_seq takes both before that gate and selects them with `acq_run` alone | `make synth` (build G and its timing only, report in `build/synth/sta_top_g.log`) | rerun |
| Reset paths of build G in one clock, same conditions and 0.3 ns hold uncertainty, from `core_rst_n` and `apb_rst_n` to the flop data pins, the output ports and every endpoint | no negative setup or hold slack | met. The worst setup slack of `core_rst_n` is +4.029 ns to a flop and +5.180 ns to an output port (`m_pcs_rx_valid`), and that of `apb_rst_n` +4.505 ns to a flop. No path leads from `apb_rst_n` through logic alone to an output port. The worst hold slack is +1.027 ns to a flop and +1.129 ns to an output port for `core_rst_n` and +0.865 ns for `apb_rst_n`. Latches and clock gates add no worse reset path. With the reset in the step and the lane select of the cancellers, `core_rst_n` had -0.509 ns into the saturation flag of alp_next, so both now take `canc_off` alone | `make synth` (report in `build/synth/sta_top_g.log`, read by `syn/slack_report.py`) | rerun |
| Layout of every unit at the slow and fast corners: every net routed, no router DRC violation, no negative setup or hold slack | all met | 18 of 18 layouts met every check in one plain `make pnr` from a clean clone, 4 h 5 min on 8 cores; the table is in *Synthesis and layout* | `make pnr` | this revision |
| Echo cancellation after 2^18 symbols, far end silent, top level on the 100 m-class channel | at least 45 dB | 46.7, 43.6, 55.2 and 52.6 dB on pairs A to D, missed on pair B | `make test` (`tb_echo_target`) | rerun |
| The same in the model, in the back-to-back schedule, fixed point and twin | at least 45 dB | 40.5 to 46.6 dB and 42.5 to 51.9 dB, missed | `make test-long` (`model_echo_target`) | earlier, not rerun |
| Slicer SNR of the fixed-point model against the twin, 100 m-class channel, 0 ppm, with the 16-bit DFE coefficients, the specified mean-magnitude AGC and the channel-following preset | within 1 dB | fixed point 37.2 to 40.4 dB and twin 39.2 to 41.9 dB on `long_100m` (the twin's slave pair D no longer collapses); the study of the quantities puts fixed point at most 2.6 dB below the twin, missed | `make test-long` (`model_link_fixed`, `model_link_twin`, `model_study_quantities`) | this change |
| Link-up of the fixed-point model on the three gigabit channels, 0 ppm | at most 2^20 symbols | 796,956 to 797,279 symbols | `make test-long` (`model_link_fixed`) | earlier, not rerun |
| Fixed-point model link with pair C received inverted (`long_100m_inv`), with the FFE started at a positive and at a negative cursor | | links with no symbol error, largest baseline estimate 2.23 and 0.95 ADC LSB | `make test-long` (`model_link_inverted`, `model_link_inverted_cursor`) | earlier, not rerun |
| Slave W1 acquisition with a detector per pair and offset loops, timed link, +200 and -200 ppm, eight initial phases on each of `short_5m`, `long_100m`, `long_100m_refl` and `long_100m_rmax`, with the specified AGC, the channel-following preset from the register defaults, the model's proposed loop gains and the leak of slave pair A's anchor reference | every attempt passes | twin 28 of 32 (+200) and 32 of 32 (-200); fixed point 26 of 32 and 32 of 32 (28 and 32 before the leak); missed at +200 ppm, also against the 28 of 32 given before the leak, see the known issues | `make test-long` (`model_acquire_sweep_twin_p200`, `_m200`, `model_acquire_sweep_fixed_p200`, `_m200`; 251, 253, 202 and 212 s, four side by side), `make test` (`model_acquire_sweep_fixed_p200_floor`, at least 28 of 32 at +200 ppm, a known failure) | this revision's timing unit |
| Whole links of the timed twin with the default timers, gears and registers, +200 and -200 ppm, eight slave phases each, `short_5m` and `long_100m` | every run links within 2^20 symbols, slave drift over its W2 at most 1/16 symbol | `short_5m` 13 of 16 (8 of 8 at -200 ppm, 5 of 8 at +200 ppm: pair A fails all three starts from two phases, and one run links but drifts 0.094 symbol over W2); `long_100m` 12 of 16 (8 of 8 at -200 ppm, 4 of 8 at +200 ppm: slave pair C fails from two phases, master pair B decides wrong after passing its check from one, master pair D fails all four starts from one). Every run that linked did so at 797,184 symbols with no symbol error; missed. `long_100m_refl` was not run | `make test-long` (`model_link_timed_twin_short_5m`, `_long_100m`; 3,008 and 4,045 s) | this change |
| Back-to-back link-up of the RTL on `long_100m`, 0 ppm, slave at each pair's best phase, acquisition with offset loops, FFE_INIT 3.15 | at most 2^20 symbols | 798,468 symbols, 0 symbol errors over 69,022 and 69,024 symbols; slicer SNR 39.4 37.3 39.1 40.8 / 37.3 36.9 38.3 38.0 dB with the master's preset scaled by its AGC ratio | `make test` (`top_b2b_long_100m`) | rerun |
| Back-to-back link-up of the RTL on `long_100m`, +200 ppm, slave free-running from a seeded phase, counted across restarts | at most 2^20 symbols | 798,436 symbols in the first attempt, 0 symbol errors over 69,022 and 69,024 symbols; slicer SNR 38.2 38.5 36.6 39.8 / 37.9 36.2 37.8 38.0 dB with the walk bound of the offset loops (this change, the test's command alone, 489 s); 38.2 38.2 36.6 39.8 / 37.9 36.2 37.8 38.0 dB before it (rerun), 34.2 36.7 36.9 37.5 / 37.9 36.1 37.7 37.9 dB before the master's preset was scaled by its AGC ratio | `make test` (`top_b2b_long_100m_p200`) | this change |
| Back-to-back link-up of the RTL on `long_100m_inv` (pair C received inverted both ways), +200 ppm from the phase of seed 18 with FFE_INIT 3.15, and 0 ppm at the best phase from the register reset values, with PAIR_STATUS.INVERTED of both ends | link, zero symbol errors, INVERTED 0x4 | +200 ppm: 798,436 symbols in the first attempt, 0 symbol errors over 69,022 and 69,024 symbols, INVERTED 0x4 at both ends, slicer SNR 37.6 37.9 39.3 38.9 / 37.4 36.1 38.1 37.7 dB; 0 ppm from the reset values: 798,468 symbols, 0 symbol errors, INVERTED 0x4, slicer SNR 39.0 36.9 39.3 38.8 / 37.0 37.2 37.6 38.2 dB; met | `make test-long` (`top_b2b_long_100m_inv_p200`, `top_b2b_long_100m_inv`, 533 and 393 s) | this revision |
| Back-to-back link-up of the RTL on `long_100m` with every FFE started at a negative cursor of -3.15 and of the reset magnitude (FFE_INIT -2.25), 0 ppm, slave at each pair's best phase, with the FFE tilt negated while the cursor is negative | link, zero symbol errors | -3.15: link at 798,468 symbols, 0 symbol errors over about 69,000 symbols each way, INVERTED 0xf at both ends, slicer SNR 35.6 37.7 36.6 37.3 / 37.6 37.3 37.8 37.7 dB, met. -2.25: no link, because the slave's pair A fails its check in every attempt at that magnitude, missed | `make test-long` (`top_b2b_negative_scaled`, `top_b2b_negative_cursor`) | this change |
| 100BASE-TX receive of build T as slave against the standard transmitter model on `tx100_100m`, +100 and -100 ppm, with runs of one MLT-3 level after the link and from the far end's first frame, and build T facing build T (master and slave at +100 ppm) | zero symbol errors over 2^16 symbols | 0 errors in 65,584 symbols at +100 and -100 ppm (loop at -99.66 and +99.18 ppm, SNR 39.3 and 38.2 dB), with the stress pattern after the link (-99.90 ppm, 35.6 dB) and with the stress pattern from the far end's first frame (link at clock 81,935, -99.42 ppm, SNR 20.1 dB); build T facing build T links at clock 97,848 with 0 errors in 65,568 and 65,570 symbols and the slave loop at +101.03 ppm; met | `make test` (`top_100tx_p100`, `top_100tx_m100`, `top_100tx_blw_link`), `make test-long` (`top_100tx_b2b`, `top_100tx_blw`) | this change |
| Acquisition robustness of the RTL at 200 ppm with the slave free-running: code A wrapping 127 to 0 at +200 ppm and 0 to 127 at -200 ppm, the master and the slave ready last, the echo at r_max (`long_100m_rmax`), slave pair A half a symbol from its best phase, and through paths delayed by 0, 3.5, 1.5 and 0.5 symbols | link within 2^20 symbols counted across restarts, no symbol error over 2^16 symbols each way, at most one phase code step per clock | all seven link in their first attempt, at 798,436 symbols (821,216 and 821,220 symbols with one end held unready for 2,048 clocks after the other was ready), with 0 symbol errors over 69,022 to 69,480 symbols each way, 158 to 163 wraps of code A in the expected direction and no code step over one per clock on any code of either end. Slicer SNR in link 30.1 to 39.1 dB on `long_100m` and 24.8 to 27.7 dB on `long_100m_rmax` | `make test-long` (`top_robust_wrap_p200`, `_wrap_m200`, `_master_last_p200`, `_slave_last_p200`, `_echo_rmax_p200`, `_any_phase_p200`, `_skew_3p5_p200`) | RTL of a681ce1, before the held-frequency average and the in-step restart rules of this revision, not rerun |
| Offset loops on `rc_frac_delay` (pairs 40.626, 40.974, 40.098 and 40.090 symbols long behind a raised-cosine pulse), default registers with both cursor presets at 3950, slave free-running from its best phase, +200, 0 and -200 ppm | no offset code walks more than 112 codes (7/8 symbol) in a start; link in the first attempt | all three link in the first attempt at 798,468 symbols with 0 symbol errors each way and no offset walk over 112 codes; met | `make test-long` (`top_robust_frac_delay_p200` 922 s, `_p0` 548 s, `_m200` 544 s) | this revision's timing unit |
| Slave code A on `rc_frac_delay` from the register reset values (FFE_INIT 0x20F6E, FFE_PRESET 0x01CD0F6E, MSE_THRESH 0xFFFF), 0, +200 and -200 ppm, and at 0 ppm with every pair 0.25 symbol shorter (`rc_frac_delay_shorter`), code A counted without the wrap | link within 2^20 symbols, code A within a symbol of its lock after the offset's drift is taken out | all four link in the first attempt at 798,434 symbols with 0 symbol errors each way. Code A from its lock: 0 ppm -34 to +10 steps (pair A passed its first check at clock 25,607, 78 steps from the W1 entry), +200 ppm -1.6 to +7.8, -200 ppm -30.3 to +13.4, shorter cable -29 to +11; met | `make test-long` (`top_anchor_frac_delay_p0`, `_p200`, `_m200`, `_shorter_p0`; 949, 548, 544 and 544 s) | this revision's timing unit |
| Gigabit attempt with CTRL.RETRAIN_HELD after a 100BASE-TX link with it, build T at both ends, `rc_tx100` then `rc_gigabit` | a full training, link with no symbol error | full training (the loop cleared in every quiet clock, echo measured, four PGA steps per pair, W3 8,190 and W4 4,096 clocks), link 34,858 clocks after the enable in the first attempt, 0 symbol errors in 95,992 and 97,284 symbols, master slicer SNR 30.7 to 32.4 dB, met | `make test` (`top_seq_held_after_100tx`) | this change |
| A four-clock core reset of the slave, and in another run of the master, in link at +200 ppm, then link again | the other end leaves the link, both restart in step and link within 2^20 symbols of the master's first training symbol, no symbol error over 2^16 symbols each way | slave reset, with the step checker counting the reset edge: the slave's codes were 105, 113, 123 and 73 at the reset and walked to 0, the master left the link 528 clocks after the reset and entered W1 260 clocks before the slave, link at 798,466 symbols in one attempt, 0 symbol errors over 69,022 and 69,024 symbols, master slicer SNR after the retrain 38.2, 37.6, 36.5 and 38.6 dB against 36.7 to 39.5 dB in the first link, no code step over one per clock (1,226 s). The same run on the RTL before the walk failed at the reset, where the slave's codes jumped to 0 (code A from 105). Master reset, the same way: the master's codes were 49, 10, 57 and 125 at the reset and walked to 0, the slave left the link 528 clocks after the reset and entered W1 514 clocks after the master, link at 798,468 symbols in one attempt, 0 symbol errors over 69,022 and 69,024 symbols, no code step over one per clock (1,011 s) | `make test-long` (`top_robust_reset_slave_p200`, `top_robust_reset_master_p200`) | this revision, both runs |
| Held retrain at +200 ppm after the cable is cut for 8,192 symbols in link | link within 2^20 symbols on the short retrain timers, no offset code move, no symbol error over 2^16 symbols each way | link in the held attempt at 503,554 symbols, W3 32,766 and 33,792 clocks and W4 16,384 clocks at master and slave, no offset code move, 0 symbol errors over 69,024 and 69,603 symbols, master slicer SNR 38.1 37.3 36.5 36.0 dB (37.8 35.9 37.5 36.8 dB in the first link), met | `make test-long` (`top_retrain_held_p200`, 2,153 s with its probe log) | this revision's sequencer, before the channel-following preset |
| Forced retry of the slave's pair A at +200 ppm (a check threshold of 0 for its first check), and a held retrain at 0 ppm with the slave at its best phase, both from the register reset values | link within 2^20 symbols, no symbol error over 2^16 symbols each way | retry: ACQ_STATUS 0x0110 after the forced failure at clock 25,824, link at 798,468 symbols, 0 symbol errors over 69,022 and 69,112 symbols. Held retrain: first link at 798,466 symbols, held attempt at 503,554 symbols, 0 symbol errors over 69,024 and 69,036 symbols, master slicer SNR 39.0 37.0 39.5 39.2 dB after it; met | `make test-long` (`top_b2b_long_100m_p200_retry`, `top_robust_retrain_held_fixed_phase`, 538 and 658 s) | this revision |
| Cleared and preloaded retrains at +200 ppm after the same cut | link within 2^20 symbols (the preloaded one on the short timers), no symbol error over 2^16 symbols each way, no checker error | cleared: link at 798,468 symbols in one attempt, 0 symbol errors over 69,022 and 69,654 symbols, master slicer SNR 26.4 to 34.2 dB (RTL of a681ce1). Preloaded, with a bank clear that has begun finishing before the sequencer goes to idle: link at 503,170 symbols on the short timers with no offset code move, 0 symbol errors over 69,024 symbols each way, master SNR 34.1 35.8 35.2 34.3 dB and slave 37.2 35.8 38.2 37.5 dB, no checker error, met | `make test-long` (`top_robust_retrain_cleared_p200`, `top_robust_retrain_preloaded_p200`) | preloaded: this revision's sequencer, before the channel-following preset |
| Forced failures at +200 ppm: slave pair A, slave pair C once and in every retry, master pair B, each pair's ADC samples zeroed on the port | both ends restart in step and link within 2^20 symbols of the master's first training symbol, no symbol error over 2^16 symbols each way | slave pair A with the loop cleared at every cleared attempt: link at 970,466 symbols, the integral term at 0 for pair A's first start of the second attempt (32,745 before the quiet state), 0 symbol errors, met; slave pair C and pair C in every retry: both ends in their second W1 242 clocks apart, link at 970,468 symbols, 0 symbol errors, met (before the held-frequency average); master pair B: the master restarts with ALP_RSN_ACQ at clock 217,115 and both ends enter their second W1 at 434,144 symbols, but a failed W2 start and the next attempt need about 1.18 of 2^20 symbols with the default timers, missed | `make test-long` (`top_robust_fail_slave_a_p200`, `_fail_slave_c_p200`, `_fail_slave_c_every_p200`, `_fail_master_b_p200`) | slave pair A and master pair B: this revision's sequencer, before the channel-following preset |
| Robustness sweep of the RTL of a681ce1, command lines that wrote FFE_INIT 0x21933, slave free-running from 0, 32, 64 and 96 grid steps after its best phase, link-up counted across restarts | every run links within 2^20 symbols | `long_100m` 4 of 4 at +200 and 4 of 4 at -200 ppm (798,434 to 970,468 symbols, 0 symbol errors); `short_5m` 0 of 4 at +200 and 0 of 4 at -200 ppm; `long_100m_refl` 4 of 4 at +200 and 4 of 4 at -200 ppm; `long_100m_rmax` 2 of 2 at +200 and 1 of 1 at -200 ppm; missed on `short_5m` | `make test-long` (`robust_*` of that revision, counted by `gen_sweep.py --report`) | RTL of a681ce1 |
| The same command lines (FFE_INIT 0x21933) at 0, 10 and 50 ppm of both signs on the RTL of the revision before the channel-following preset (ec810c0, and 4 runs on the same RTL with the MSE change), and at 200 ppm on `long_100m` and `long_100m_inv` | every run links within 2^20 symbols | 34 of 34 at 0, 10 and 50 ppm link in the first attempt of both ends at 798,434 to 798,436 symbols with 0 symbol errors: `long_100m` 4 of 4 at 0 ppm and 8 at 10 and 50 ppm, `long_100m_refl` 4 of 4 at 0 ppm and 5 at 10 and 50 ppm, `long_100m_rmax` 4 of 4 at 0 ppm and 4 at 10 and 50 ppm, `long_100m_inv` 1 at 0 ppm and 4 at 10 and 50 ppm; at 200 ppm `long_100m` and `long_100m_inv` 16 of 16 in the first attempt. 90 of the 140 runs were not made on that RTL | `make test-long` (the `robust_*` lines of that revision, six at a time at load 12 to 24, 765 to 845 s each) | RTL of ec810c0 |
| The sweep from the register reset values with the channel-following preset (the present `robust_*` lines), `short_5m` at +200 and -200 ppm from the four start phases | every run links within 2^20 symbols | 7 of 8 link in the first attempt of both ends, 797,954 to 798,724 symbols, 0 symbol errors; in `robust_short_5m_p200_g0` the slave passes W1 in every attempt but the master's W2 start fails on all four pairs in two attempts, no link, missed. Master slicer SNR 24.0 to 42.0 dB in the runs that link. Of the other present lines `robust_long_100m_refl_p200_g64`, `robust_long_100m_rmax_p200_g32`, `robust_long_100m_m200_g0` and `robust_long_100m_inv_m200_g32` ran on this revision and link in the first attempt at 798,466 to 798,468 symbols with 0 symbol errors (slicer SNR 26.6 to 27.5, 25.2 to 28.2, 35.8 to 39.1 and 34.5 to 39.2 dB), and `robust_short_5m_p0_g0` links at 798,722 symbols but with 11 symbol errors from master to slave, because slave pair C passed its check on a retry with the far preset and reads 19.0 dB, missed; the other 127 were not run | `make test-long` (`robust_short_5m_p200_*`, `_m200_*`, 440 to 590 s each) | this change |
| Back-to-back link-up from the register reset values (no FFE_INIT write) with the channel-following preset, +200 and -200 ppm, slave free-running from a seeded phase | at most 2^20 symbols, zero symbol errors | `long_100m` 798,466 and 798,468 symbols, master slicer SNR 36.9 to 39.2 and 37.9 to 39.3 dB, slave 36.6 to 37.9 and 36.3 to 38.7 dB; `short_5m` 798,722 and 797,954 symbols, master 39.9 to 41.1 and 33.0 to 36.7 dB, slave 32.1 to 40.1 and 34.9 to 39.6 dB; all in the first attempt with 0 symbol errors, met | `make test-long` (`top_b2b_reset_values_long_100m_p200`, `_m200`, `top_b2b_reset_values_short_5m_p200`, `_m200`) | this change |
| Back-to-back link-up on `long_100m_refl` at 0 ppm with the slave at each pair's best phase (the earlier start without a per-pair check) | at most 2^20 symbols | no link: the slave restarts at the end of its W3, missed. The 200 ppm and 0 ppm sweep runs of this channel link (rows above) | `make test-long` (`top_b2b_long_100m_refl`) | earlier, not rerun |
| RTL line and branch coverage over the unit and top-level tests | at least 90% | 92.4% of line points and 97.2% of branch points, every cover point reached | `make coverage` | earlier, not rerun |
| Bit-exact replay of the `long_100m` link run through the reference model, both ends, every clock | every logged value | every unit output value (7.2 million per end in the front group and 14.4 million in the DFE group alone) and 64 captured bank groups per group match, and so do the timing unit's outputs, the FFE tilt in 450,496 clocks, the acquisition decisions and the cursor presets with the master's scaling in all 450,582 clocks per end; rerun on the revision with the walk bound of the offset loops, the reset walk of the phase codes and the sequencer changes, where it passes | `make test` (`replay_b2b_long_100m`) | this revision, before the last change of the acquisition outputs to alp_seq |
| The same for the `long_100m` run at +200 ppm with the slave free-running from the phase of seed 18, which does not link | every logged value | 35.7 million unit output values and 540 captured bank groups per end match, and so do the timing unit's outputs and the AFE phase codes in all 557,403 and 557,548 clocks of master and slave, through 22 acquisition checks that agree with the model (the slave's pair A fails six times on error power, 73,136 to 92,006 against 26,624, with five retries and one restart, and passes in both attempts), 4.6 and 6.2 million gear exponents and 15 gear times | `make test-long` (`replay_b2b_long_100m_p200`), replayed with `replay_top.py --jobs 10` on the log of its run | rerun |
| The same for the `short_5m` link run | every logged value | 28.8 million values and 436 bank groups per end match | `make test-long` (`replay_b2b_short_5m`) | earlier, not rerun |
| First link-up attempts with seeds 8 to 16 on the three channels and the r_max case | every attempt links | 3 of 9 link; four stop when the slave restarts at the end of its W3 (traced once to a slave pair that did not acquire in W1), and the runs that reached the ready state (seeds 14 to 16) had one or two pairs that never acquired in the master's W2 or the slave's W1 start, found there by the deskew marker timeout and, since the ready state checks far energy, by the loss of energy | `make test-long` (`top_b2b_*`) | earlier, not rerun |
| Cable fault location, open and short at 10, 36, 50, 75 and 100 m on pair A, an open at 100 m on pair C, and the short at 100 m as master | within 2 symbols of the channel model's fault, right sign | 0.30 to 1.05 symbols late, every sign right. `long_100m` without a fault reads none in both roles (largest 3 at position 11 as slave and 4 at position 50 as master, threshold 12), met | `make test` (`tb_diag_*`) | this change |
| Deskew at the top level, pairs delayed 5, 0, 7 and 2 symbols, 8 symbols of skew at the slave (out of order) | absorbed, link with no symbol error | offsets 3 8 0 6 at the slave and 2 7 0 5 at the master as computed, link at 798,468 symbols, 0 errors over 69,024 and 69,391 symbols | `make test` (`top_deskew_skew8`) | rerun |
| Skew of 9 symbols | training restarts with its status reason | the slave restarts from the ready state with reason 7 (skew) at clock 414,485, no link | `make test` (`top_deskew_skew9`) | rerun |
| MSE window, SNR and margin against the testbench's own sum of `eq_err` squares, energy detect on a silent and an active far end | within a quarter dB | MSE equal to the rounded sum (4,118.25 to 4,190.125 with the far end training, 0 with it silent), SNR 9.00 dB against 8.93 to 9.01 dB and margin as specified, energy set 129 and released 402 to 404 clocks after the signal. Compared with the receiver held in the quiet state | `make test` (`top_diag_mse_energy`) | rerun |
| MSE window, SNR and margin in a link against the testbench's own sum of `eq_err` squares over the same window, `long_100m`, both ends, with the MSE in 1/8 slicer unit squared | within a quarter dB | MSE 4.75 to 9.375 against the testbench's 4.77 to 9.36 slicer units squared (-0.040 to +0.021 dB), SNR 35.50 to 38.50 dB (-0.07 to +0.18 dB), margin as specified, met | `make test-long` (`top_corner_link_mse`, 442 s) | this change |
| Silent residual at the slicer input in a link, far end's transmitter silenced, against the energy detector's release threshold (ED_LO 12) | below ED_LO | energy window level 0 on every pair of both ends, 1.61 to 2.02 slicer units rms at the subtraction point, at least 15.5 dB below ED_LO; the slave then releases energy detect 156 clocks after ED_LO is restored and leaves the link with reason energy | `make test-long` (`top_corner_link_mse`) | this change |
| ADC clipping during the slave's AGC steps in W1, line gain 3 or 4 ahead of the PGA from the start, or 3 from the middle of the second measurement part | final code within 1.5 codes of the target within the four parts and their steps, every clip counted, CLIP interrupt | PGA codes from 16 to 3 to 7, last move 2,210 clocks after the W1 entry (bound 2,388), settled level -0.37 to +0.77 dB from the target, 2, 9 and 17 samples clipped inside a step (gain 3, 4 and the stepped gain), CLIP counters equal to the port's count, `irq` 3 clocks after the first clipped sample, no clip or move in the next 20,000 clocks | `make test` (`top_corner_agc_clip`, `top_corner_agc_clip_loud`, `top_corner_agc_clip_step`) | rerun |
| Bit-exact replay of the clipping run and of snapshots of adapting cancellers read through COEF_DATA | every logged value | 3.0 million values per end through the clipping, and 3.1 million values and 64 captured groups of 16 snapshots in gears 0 to 3 match; every word read through COEF_DATA equals the capture bus | `make test` (`replay_corner_agc_clip`, `tb_corner_snapshot`, `replay_corner_snapshot`) | rerun |
| Snapshots of an echo and a NEXT canceller taken while they adapt in forced W3 on `long_100m`, read back through COEF_DATA, against the model's bank at the snapshot clock | every tap | 12 snapshots of filters 1 and 8 in gears 0 and 1, every word read back equals the model's bank at its snapshot clock and the capture bus; 85 to 94 of 96 echo taps and 37 to 40 of 40 NEXT taps changed between two snapshots, and the snapshots' own slots moved 12 to 54 echo and 6 to 23 NEXT taps, met | `make test` (`tb_echo_snapshot`, `replay_echo_snapshot`) | rerun |
| Fixed and training patterns on the DAC codes through the shaping FIR, both builds | every code | every code of three fixed patterns and three raw training runs (8,216 codes each) matches, met | `make test` (`tb_tx_patterns`, `tb_tx_patterns_t`) | rerun |
| Near-end digital loopback, both builds and 100BASE-TX mode | every symbol back | valid one clock after the forced link entry, latency 13 clocks as specified, 0 symbol errors after settling over 262,152 symbols in gigabit mode on both builds and 65,538 symbols in 100BASE-TX mode, met | `make test` (`tb_loopback`, `tb_loopback_t`, `tb_loopback_100tx`) | rerun |
| Every interrupt source raised, masked and cleared, both builds | as specified | as specified on both builds, with no bound checker firing. CLIP comes from a manual PGA code of 31 set in idle after the cable diagnostic, in force in the clock after its write (12,006 and 12,004 clipped samples), met | `make test` (`top_irq_sources`, `top_irq_sources_t`) | rerun |
| Formal proofs: DFE equivalence, deskew FIFO, timing code step, snapshot consistency (8-induction), sequencer progress (PDR) | proved | all five proved, and the snapshot and sequencer proofs fail on their planted faults. The sequencer proof and its planted faults were rerun with the present harness, which drives every input, in 299 to 549 s at load averages of 21 to 37 (see the test times) | the five scripts of `make formal` through the runner (`formal_snapshot`, `formal_seq_progress`, `timing_formal_step`, `eq_dfe_formal`, `deskew_formal_fifo`), and `formal_*_fault` | rerun |
| Slicer SNR of the RTL in link, master / slave pairs A to D, against the twin | within 1 dB of the twin | `long_100m` at +200 ppm, slave free-running from the phase of seed 18: 38.1 38.4 36.6 39.8 / 37.8 36.2 37.7 38.0 dB against the twin's 38.1 39.5 40.0 38.4 / 33.2 37.7 38.1 39.8 dB, so master pairs B and C and slave pairs B and D are 1.1 to 3.4 dB below, missed (with the walk bound of the offset loops, 38.1 before it on master pair B; 34.2 36.8 37.0 37.6 / 37.8 36.2 37.8 37.9 dB before the master's preset was scaled by its AGC ratio). At 0 ppm (`top_b2b_long_100m`, slave at the best phase): 39.4 37.3 39.1 40.8 / 37.3 36.9 38.3 38.0 dB against 40.1 38.5 41.1 40.0 / 39.5 38.8 40.9 28.4 dB, 1.2 to 2.6 dB below on five pairs, missed (35.5 37.5 37.0 37.9 on the master before). The twin's figures are of its own runs with the single preset of its earlier revision (`dv/tests/cases/long_100m/twin_snr_p200.txt`), not rerun with the preset rule | `make test` (`top_snr_long_100m_p200`, `top_b2b_long_100m`) | rerun |

The known-issues page (`doc/known_issues.rst`) lists every failing test, the
missed targets with their best figures and the levers that remain.

## Test times

`make test` runs 240 registered tests and reports the failures listed in
`dv/tests/known_failures.txt` without counting them. The runner builds the
top-level testbench with its probe points once and then runs every top-level
test on it in parallel. Tests that write the same build folder run one after
another in listed order, and the others run in parallel. The folders that each
test script writes are declared in `BUILD_FOLDERS` of `dv/scripts/run_tests.py`,
and `--groups` prints the groups without running them. A test whose command
names a script with no declaration, or sets a variable, fails without
running, and `--groups` names it and exits with an error. Every test runs under
`dv/scripts/process_tree.py`, which kills each process that the test started,
including those in sessions of their own, at the test's time limit and when
the test ends. The limit is 1,500 s unless `dv/tests/timeouts.txt` gives
another, and a top-level build has 3,600 s (`--build-timeout`), because it
takes over 20 minutes on a loaded machine. `make test-long` runs the long list
in the same way.

### Scheduling

The runner keeps as many cores busy as `--jobs` says, by default the number of
cores of the machine. Each job counts the cores it uses: a top-level build its
compile jobs (`TB_JOBS`, 2 by default), a mutant group its own mutant jobs (2
unless its line gives `--jobs`), the bit-exact replay 4, because the model's
ten unit groups follow the simulation's log while it is written and together
take about three times its processor time per clock, the sequencer and
snapshot proofs 2, because each runs two solver processes side by side, and
every other test 1. The declarations are in
`CORES` of `dv/scripts/run_tests.py`.

The job with the longest chain of work behind it starts first. A group counts
the sum of its tests, and a top-level build counts its own time plus the
longest group that waits for it, so the two probe builds start at once and
`replay_b2b_long_100m` starts as soon as the build of build G is done. When the
first job in that order does not fit the free cores, a later job starts only
if it fits beside the cores kept for the first one or ends before they are
free. The times come from `times.txt` of the last run in the same log folder
and otherwise from `dv/tests/durations.txt`, which
`run_tests.py --save-durations` writes from a run. A test with no recorded
time counts 60 s. Only the order depends on these figures.

Each run writes the wall-clock time, the CPU time of the whole process tree
and the start of every build and test to `times.txt` in its log folder, so
you can read the schedule back and compare runs on a loaded machine by CPU
time.

### Compile cache

Where `ccache` is installed, the runner and the mutant runner send every
Verilator C++ compile through it (Verilator's `OBJCACHE`), with the cache in
`build/ccache`. `.ci/run` installs it with the other distribution packages,
and a run without it is only slower. A mutant is a one-line change in a copy
of the repository, so its copy recompiles only the generated files that the
change touched. The mutant runner therefore starts one mutant per testbench
first and the other mutants of that testbench after it. A build error or a
time-out of a mutant is never counted as a kill.

### The probe build

The top-level build compiles the design at -O1 and the test sequence, a single
coroutine of over 100,000 lines, at -O0. Every file at -O2 takes more than
twice as long to compile and simulates no faster.
`TB_THREADS=2` builds a two-thread testbench in a folder of its own. On a
lightly loaded machine it runs a back-to-back test about 1.5 times as fast,
and on a loaded one it is slower than one thread, so `make test` uses one
thread.

Most of the build is Verilator itself, in one thread. Verilating the build G
probe testbench took 552 s of CPU time, and the RTL alone (`alp_top`) took
20 s. Nearly all of the difference is spent in Verilator's gate and delayed
stages on the testbench, whose test tasks are inlined into the one test
sequence. Verilator's -O3 makes no difference (545 s of CPU time without it).
`-fno-gate` lowers verilation to 327 s of CPU time, but it also leaves the
design's logic unoptimized, and its simulation speed was not measured, so the
build keeps the gate stage. Verilator refuses to keep these tasks out of line,
because they reach into the module's variables.

### Measured times

The times below were taken on the 8-core machine while other builds and
simulations ran on it, so an idle machine is faster. Wall-clock times
move with the load, so compare CPU times where both are given.

| What | Time | Command | Run |
| --- | --- | --- | --- |
| `.ci/run` on a clean clone of this revision before the document change that gives this row, under `env -i` with the tools' folders on PATH and an empty HOME, nothing else running | 2,158 s in all, past the half-hour aim. `make test` ran 240 tests in 2,144 s: 237 passed, 0 failed and 3 known failures (`top_snr_long_100m_p200`, `tb_echo_target`, `model_acquire_sweep_fixed_p200_floor`), with 13,915 s of user CPU time for the whole run; `mutants_afe_timing` passed in 48.5 s. Lint and elab passed | `.ci/run` | this revision |
| `.ci/run` on a clean clone of an earlier revision of this round, under `env -i` with the tools' folders on PATH and an empty HOME, nothing else running | 3,204 s in all, over the half-hour aim. `make test` ran 240 tests in 3,175 s: 236 passed, 3 known failures (`top_snr_long_100m_p200`, `tb_echo_target`, `model_acquire_sweep_fixed_p200_floor`) and `formal_seq_progress` failed at its former limit of 1,200 s (685 s on the revision before). The last change gives that proof 2,400 s; run alone afterwards on the same clone with nothing else running, it passed in 370 s. `replay_b2b_long_100m` took 746 s and `top_b2b_long_100m_p200` 590 s. Lint and elab passed | `.ci/run` | an earlier revision of this round |
| `.ci/run` on a clean clone of the previous revision before the change of the acquisition outputs to alp_seq and its last document changes, under `env -i` with the tools' folders on PATH and an empty HOME, with a synthesis, a sequencer test run and, for its last 8 minutes, a second `.ci/run` beside it (load average 7 to 12) | 2,141 s in all, past the half-hour aim. `make test` ran 223 tests in 2,129 s: 220 passed and 3 known failures, with 11,679 s of user CPU time for the whole run. `replay_b2b_long_100m` took 696 s, `top_b2b_long_100m_p200` 545 s and `top_snr_long_100m_p200` 558 s | `.ci/run` | the previous revision |
| `.ci/run` on a clean clone of an earlier round's revision before its last document changes, under `env -i PATH=/usr/local/bin:/usr/bin:/bin` and an empty HOME, with two back-to-back simulations beside it for part of the run (load average about 8) | 1,591 s in all, within the half-hour aim. `make test` ran 196 tests: 193 passed and 3 known failures, with 9,434 s of CPU time. The chain was the build G probe build (454 s) and `replay_b2b_long_100m` (642 s, started at 480 s, its replay following the simulation's log); `top_b2b_long_100m_p200` took 477 s and `formal_seq_progress` 156 s (286 s of CPU time with both engines). `make lint` and `make elab` ran beside it and passed | `.ci/run` | previous round |
| `.ci/run` on a clean clone of the previous revision before its last document changes, under `env -i PATH=/usr/local/bin:/usr/bin:/bin` and an empty HOME, nothing else running (load average about 8) | 1,711 s in all, within the half-hour aim. `make test` took 1,696 s for 189 tests: 185 passed and 4 known failures, with 11,345 s of CPU time. The chain was the build G probe build (576 s) and `replay_b2b_long_100m` (583 s, started at 613 s, its replay following the simulation's log); `top_b2b_long_100m_p200` took 558 s and `formal_seq_progress` 213 s (409 s of CPU time with both engines). `make lint` and `make elab` ran beside it and passed | `.ci/run` | the previous revision |
| `.ci/run` on a clean clone of an earlier revision of this round, under `env -i PATH=/usr/local/bin:/usr/bin:/bin` and an empty HOME, with a synthesis run beside it (load average 6 to 9) | 1,854 s in all, past the half-hour aim by 54 s. `make test` took 1,839 s for 185 tests: 180 passed, 4 known failures, and `model_cases_regenerate` failed on the twin's new SNR file in the case folder, which the last revision leaves out of that comparison (that test then passed alone in 5 s). The chain was the build G probe build (828 s) and `replay_b2b_long_100m` (1,011 s); `top_b2b_long_100m_p200` took 606 s | `.ci/run` | this revision but one |
| `.ci/run` of an earlier revision on a clean clone under `env -i PATH=/usr/local/bin:/usr/bin:/bin` and an empty HOME, load average 19 to 54 (27 on average) | 3,559 s in all, past the half-hour aim. `make test` took 3,525 s for 177 tests (171 passed, 6 known failures) and 11,809 s of CPU time, of which 1,950 s in the two probe builds and 1,587 s in the mutant groups. `make lint` and `make elab` ran beside it and passed | `.ci/run` | an earlier revision of this round |
| the longest chain of that run | probe build of build G 1,640 s (1,021 s of it in Verilator, 968 s of CPU time), then `replay_b2b_long_100m` 1,877 s (1,406 s of CPU time), started 7 s after the build. `make test` ended with the replay | `.ci/run` (`times.txt`) | an earlier revision of this round |
| the long top-level tests of that run | `top_b2b_long_100m_p200` 1,189 s (751 s of CPU time), `top_snr_long_100m_p200` 976 s (759 s), `top_b2b_long_100m` 749 s (468 s), `top_deskew_skew8` and `_skew9` 642 and 608 s (438 and 409 s), each `tb_diag_*` 161 to 197 s (103 to 121 s), each `top_100tx_*` 159 to 165 s (98 to 103 s) | `.ci/run` (`times.txt`) | an earlier revision of this round |
| `make test` with the runner of the previous revision, which started the six mutant groups at four mutants each beside the two probe builds and counted one core per job, load average 15 to 39 | both probe builds reached the build time limit of 1,500 s (832 and 826 s of CPU time), so 37 top-level tests failed without running. The mutant groups took 1,874 s of CPU time | `make test` | an earlier revision of this round |
| `.ci/run` of the previous revision with a synthesis run beside it | 2,395 s in all, `make test` 2,297 s | `.ci/run` | earlier, not rerun |
| the mutant `m40` of the canceller testbench, after `m37` and `m38` | 21 s of CPU time with the compile cache (13 of 16 compiles from the cache), 92 s without | `python3 dv/mutants/run.py --ids m40 --jobs 1` with and without `OBJCACHE=ccache` | an earlier revision of this round |
| verilation of the build G probe testbench, default options, with -O3, with -O3 and `-fno-gate`, and of the RTL alone | 545, 552, 327 and 20 s of CPU time (1,177, 1,332, 842 and 22 s of wall time at load 12 to 31) | the Verilator command of `dv/tb/run.sh probe` with `--stats` | an earlier revision of this round |
| probe testbench build with 2 compile jobs (load 5 to 8) | 366 s | `bash dv/tb/run.sh probe --build-only` | earlier, not rerun |
| `replay_b2b_long_100m` with the replay following the simulation's log in ten processes, alone on the machine at load average 17 to 40 | 3,256 s and 1,908 s of processor time. The simulation wrote its log in 3,001 s and the replay ended 255 s after it. The unit groups took 1,340 s of processor time, the slowest the DFE groups with 185 and 183 s, and the ten processes held 11.5 GB together at most (proportional set size). The log and every count equal those of the clean-clone run below, which replayed the same log after the simulation | `make test` (`replay_b2b_long_100m`) | this revision, taking 65,536 clocks at a time (now 16,384, not timed on a whole run) |
| where the time of `replay_b2b_long_100m` went in the clean-clone run of this revision but one, with the replay after the simulation on four processes | 1,011 s and 1,685 s of processor time. `top_b2b_long_100m`, the same simulation without the log and the snapshots, took 458 s beside it, which leaves about 550 s for the replay, whose ten unit groups take 50 to 185 s of processor time each (run above) | `.ci/run` (`times.txt` and the test's log) | this revision but one |
| `formal_seq_progress`, six runs of its script in copies of the repository at paths of 19 to 51 characters, one after another, load average 22 to 37 | every run proved by the engine without ABC's time budgets, with the invariant at frame 52, in 338 to 549 s and 105 to 119 s of processor time (the second engine, which SymbiYosys stops without waiting for it, not counted). The AIGER models of all six are identical | `bash dv/formal/seq/run.sh` | this revision |
| the same proof through the runner, load average 21 to 26 | 299 s, 180 s of processor time with both engines | `make test` (`formal_seq_progress`) | this revision |
| the planted faults of the sequencer proof | found at steps 14 and 12, in 29 and 19 s | `make test` (`formal_seq_fault_timer`, `formal_seq_fault_quiet`) | this revision |
| `make synth`, both builds and the timing of build G, with a top-level testbench build beside it at load average 19 to 27 | 1,129 s (924 s on the revision before, at load average 1 to 15) | `make synth` | earlier, not rerun |
| plain `make synth` in a clean clone of this revision, with `make pnr` beside it | 1,642 s, exit 0, the same areas and the same worst setup slack (+0.144 ns) as above | `make synth` | this revision |
| plain `make pnr` in a clean clone of this revision, 18 layouts, four at once with four threads each, `make synth` beside it for its first 27 minutes | 4 h 5 min (14,678 s) of wall-clock time and 31.5 h of processor time, exit 0; the longest layout, alp_tx_t, 155 min | `make pnr` | this revision |
| `formal_snapshot` at load average 36 to 40 | 291 s, 132.6 s of processor time | `bash dv/formal/snapshot/run.sh` | this revision |
| `make test-long` | not timed as a whole yet | `make test-long` | not run |
| the `top_robust` runs that link once, 450,415 clocks each (461,692 with an end held unready), two at a time | `top_robust_wrap_p200` 948 s (628 s of CPU time), `_wrap_m200` 945 s (627 s), `_master_last_p200` 1,037 s (621 s), `_slave_last_p200` 1,070 s (639 s), `_echo_rmax_p200` 1,269 s (705 s), `_any_phase_p200` 1,245 s (695 s), `_skew_3p5_p200` 1,385 s (725 s), at load 18 to 30 | their lines of `dv/tests/long.list` | this change |
| the `top_robust` runs with a second link after a reset or a retrain, 900,710 and 901,221 clocks after a reset | `top_robust_reset_slave_p200` 2,341 s (1,354 s of CPU time), `top_robust_reset_master_p200` 1,848 s (1,229 s), `top_retrain_held_p200` 1,506 s (1,042 s, 753,836 clocks), `top_robust_retrain_cleared_p200` 1,588 s (1,206 s, 901,318 clocks), `top_robust_retrain_preloaded_p200` 1,185 s (982 s, 768,258 clocks) at load 26 to 30 | their lines of `dv/tests/long.list` | this change |
| `top_b2b_short_5m`, the same length as `top_b2b_long_100m` | 533 s at load 10 | its line of `dv/tests/long.list` | earlier, not rerun |
| the replay of `replay_b2b_long_100m`, each end split into five unit groups in processes of their own | 595 s at load 13 to 15 with ten processes, the slowest (the DFE group) 179 s of processor time, against 1.16 ms of processor time per clock for one process per end before the split (0.45 ms for the slowest group now, about 2.6 times less) | `python3 dv/model/replay_top.py LOG --jobs 10` | this revision's replay, on the log of the previous design |
| `replay_b2b_long_100m_p200`, the +200 ppm run with snapshots, 557,408 clocks, and its replay | simulation 4,472 s at load 20 to 30; replay 618 s at load 13 to 15 with ten processes, the slowest 222 s of processor time | its line of `dv/tests/long.list` | on the previous design, which did not link at +200 ppm |
| a back-to-back run without link, 557,147 clocks | 404 to 739 s | the other `top_b2b_*` lines of `dv/tests/long.list` | earlier, not rerun |
| a run of the robustness sweep, 450,415 clocks when it links in its first attempt and 557,246 without a link | 585 to 1,608 s of simulation at load averages of about 15 to 39, three sweep runs at a time | its line of `dv/tests/long.list` | this change |
| model runs of the long list | about 13 minutes | `make test-long` | earlier, not rerun |
| each W1 sweep of the timed twin, 32 link instances to the end of the slave's W1 | 571 and 657 s at load 20 (fixed point 1,397 and 1,405 s at load 30) | its line of `dv/tests/long.list` | earlier, not rerun |

In the clean-clone run of this revision but one, `make test` ended with its
longest chain, the build G probe build and `replay_b2b_long_100m`, and its
jobs took 12,594 s of processor time, 85% of what 8 cores give in its 1,839 s.
The replay now follows the simulation's log, so that chain is the build, the
simulation and the last part of the replay (see `replay_b2b_long_100m` above),
and the processor time of all jobs becomes the tighter bound, about 1,575 s on
8 cores. The whole `.ci/run` of this revision then took 1,711 s (first row).

## Documents

The specification and user guide are in `doc/`, starting at
`doc/index.rst`.
