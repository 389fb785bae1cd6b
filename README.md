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
   (x4)       | ADC (2 x 10b) -> alp_afe_ctl -(-)-> baseline, fine gain -> alp_ffe -> alp_dfe
              |                               ^                                    |
              |              alp_ec (96 taps) + alp_next (3 x 40 taps)             |
              +--------------------------------------------------------------------+
                PGA, phase codes <- alp_timing      alp_seq    alp_diag    alp_regs (APB)
```

## Features

- Four 96-tap echo cancellers and twelve 40-tap NEXT cancellers with
  delayed-LMS partial update, 16-bit coefficient state in latch banks and
  dithered rounding.
- Four 12-tap 2-parallel FFEs built as fast FIRs, four 16-tap DFEs with the
  first tap unrolled, five-level slicers and 8-bit soft values.
- Master phase search and slave Mueller-Muller timing loop, AGC with a PGA set
  once for summed echo and far-end power, DC and baseline-wander correction.
- Training pattern with per-role PRBS, deskew of up to 8 symbols, startup
  sequencer for master and slave with gears, retrain and held state.
- APB register file with interrupts, coefficient snapshot and preload through
  a shadow buffer, and a C register header in `sw/alp_regs.h`.
- Builds G and T from one RTL (`rtl/alp_build_g.f`, `rtl/alp_build_t.f`).

## Using it

You need the tools of the rtl-flow machine image (Verilator 5, slang, Yosys
with read_slang, SymbiYosys with Yices, the IHP SG13G2 kit in `$PDK_ROOT`) and
Python 3 with the packages in `dv/requirements.txt`.

| Command | What it does |
| --- | --- |
| `make lint` | Verilator -Wall and slang on both builds |
| `make elab` | Yosys elaboration of both builds: no latch outside the coefficient banks, no loop, no undriven or multiply driven net |
| `make test` | every registered unit and top-level test; this is the test command of CI |
| `make synth` | Yosys synthesis of both builds on IHP SG13G2, area per unit |
| `make synth-units` | synthesis of alp_ec and alp_next alone |
| `make formal` | SymbiYosys proofs of the DFE equivalence, the deskew FIFO and the timing code step |
| `make mutants` | every mutant of `dv/mutants/mutants.tsv` against its test |

`.ci/run` installs the Python packages and runs `make lint`, `make elab` and
`make test`.

## Measured results

Each figure names the command that measured it. Area is Yosys with ABC on the
IHP SG13G2 typical library, before placement.

| Figure | Target | Measured | Command |
| --- | --- | --- | --- |
| Build G standard-cell area | at most 3.5 mm^2 | 4.64 mm^2, missed | `make synth` |
| Build T standard-cell area | | 4.64 mm^2 | `make synth` |
| Four alp_ec / four alp_next | | 1.31 / 1.45 mm^2 | `make synth` |
| Four alp_ffe / four alp_dfe / four alp_afe_ctl | | 0.77 / 0.29 / 0.29 mm^2 | `make synth` |
| Echo cancellation after 2^18 symbols, far end silent, model on the 100 m-class channel | at least 45 dB | 45.6 dB | `make test` (`model_echo_target`) |
| The same, echo canceller unit testbench on its synthetic echo | at least 45 dB | 52.0 dB | `make test` (`canc_ec_echo`) |
| The same, top-level testbench on the 100 m-class channel | at least 45 dB | 29.4 dB, missed | `make test` (`tb_echo_target`) |
| Slicer SNR within 1 dB of the double-precision model | | not measured | |
| Link-up time | at most 2^20 symbols | not measured | |

`make test` runs 107 registered tests in about 14 minutes on an 8-core
machine, 106 of which pass. The one known failure is `tb_echo_target`.

The area target is missed by 1.14 mm^2. `doc/known_issues.rst` gives the
figures per unit and the levers that remain.

## Documents

The specification and user guide are in `doc/`, starting at
`doc/index.rst`. Open items are listed in `doc/known_issues.rst`.
