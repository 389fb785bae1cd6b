Verification
============

The top-level testbench connects two ``alp_top`` instances, a master and a
slave, back to back through a channel model. Each end has its own AFE model,
PCS source, PCS checker and APB bus-functional model, and bound checkers watch
the APB and PCS ports of both ends. The testbench is module-based
SystemVerilog for Verilator, written from this specification without reading
the RTL. Expected values come from the interface and unit pages, from the
channel files, or from an independent computation in the test.

Testbench
---------

========================================  ===============================================================
File                                      Contents
========================================  ===============================================================
``dv/tb/alp_tb_top.sv``                   both ends, the channel, the models, the watchdog, plusargs
``dv/tb/alp_tb_tasks.svh``                register access, resets, power-up and result tasks
``dv/tb/alp_afe_model.sv``                AFE model of one end: clock, steering, PGA, ADC, DAC
``dv/tb/alp_channel_dpi.c``               channel convolution and noise, called through DPI-C
``dv/tb/alp_channel_pkg.sv``              DPI imports and the time grid
``dv/tb/alp_pcs_source.sv``               PCS symbol source with source-side stalls and illegal codes,
                                          or the MLT-3 line of a 100BASE-TX PCS
``dv/tb/alp_fx_line_pkg.sv``              100BASE-TX line coder: 4B5B idle and frames, scrambler, MLT-3
``dv/tb/alp_pcs_checker.sv``              compares one end's received symbols with the other end's line
``dv/tb/alp_fx_source.sv``                standard 100BASE-TX transmitter on its own clock
``dv/tb/alp_fx_compare.sv``               compares three-level symbols after a correlation search
``dv/tb/alp_apb_bfm.sv``                  APB tasks: write, read, read with expected data and PSLVERR,
                                          two writes of one address with a set gap
``dv/checkers/alp_apb_check.sv``          APB protocol rules of both sides, bound to ``alp_top``
``dv/checkers/alp_pcs_check.sv``          PCS and reset rules at the ports, bound to ``alp_top``
``dv/checkers/alp_phase_step_check.sv``   at most one phase code step per clock, on each end's port
``dv/tests/top/*.svh``                    the top-level tests, included by the testbench
``dv/tests/top/alp_afe_model_test.sv``    the AFE model contract test
``dv/tests/top/alp_pcs_source_test.sv``   the check of the PCS source's MLT-3 line
``dv/tb/run.sh``                          builds a testbench once into ``build/tb/`` and runs it
========================================  ===============================================================

``dv/tb/run.sh afe`` builds the AFE model test, ``dv/tb/run.sh pcs`` the
PCS source test, and ``dv/tb/run.sh probe``
the top-level testbench with the probe points, which every top-level test of
``make test`` uses (``dv/tb/run.sh top`` builds it without them).
``dv/tb/run.sh probe_t`` builds the same testbench on build T, with both ends
as ``alp_top`` with ``BUILD_T`` set.
``--build-only`` builds and stops. ``TB_JOBS`` sets the compile jobs and
``TB_THREADS`` builds a multithreaded testbench in a folder of its own. The script rebuilds only when a source or a flag changed,
so every test of a CI run shares one binary. A run passes only when the
simulator exits normally, no assertion or simulator error was printed, and the
last lines hold a PASS line. Every run starts from random initial state
(``--x-initial unique``, ``+verilator+rand+reset+2``) on a fixed seed.
Assertions are enabled from the third clock of the power-up reset on, because
nothing is defined before the first reset edge.

``alp_phase_step_check`` watches ``afe_phase_code`` of both ends in every
top-level test. Every code of both ends may move by at most one step per
clock, modulo 128, so a wrap is one step, and a core reset is no exception.
The only exception is the clock in which both resets are low or were low in
the clock before, because that reset returns the codes to 0 at once. A held
load, a code search, a retry offset, a restart or a core reset must therefore
walk a code to its new value.

The top-level testbench takes these plusargs.

====================  ===============================================  ==============================
Plusarg               Meaning                                          Default
====================  ===============================================  ==============================
``+test=``            test to run                                      ``tb_regs``
``+seed=``            seed of ``$urandom`` and of the channel noise    1
``+channel=``         channel folder                                   ``dv/tests/cases/long_100m``
``+ppb_master=``      master clock offset, parts per billion           0
``+ppb_slave=``       slave clock offset, parts per billion            0
``+max_cycles=``      watchdog, master clocks                          200000
``+log=``             file for the per-clock port log                  none
``+pga=``             manual PGA code of the echo test                 28
``+train_clocks=``    training time of the echo test                   131072
``+energy_thresh=``   ENERGY_THRESH of both ends in the link tests     register default
``+pair_delay=``      extra delay of each pair's through path, both    0,0,0,0
                      directions, in whole symbols (pairs A to D)
``+fx_ppb=``          clock offset of the 100BASE-TX far end, parts    0
                      per billion
``+fx_stress``        baseline-wander data pattern at that far end     random frames
``+line_gain=``       slave's line gain ahead of its PGA in the AGC    3.0
                      clipping tests
``+line_gain_part=``  AGC measurement part (from 0) in whose middle    none (gain from the start)
                      that gain is applied
====================  ===============================================  ==============================

The tests of ``top_robust`` take these as well.

=======================  ===============================================  ==============================
Plusarg                  Meaning                                          Default
=======================  ===============================================  ==============================
``+slave_start_grid=``   free-running slave's pair A phase from its best  none (start at the edge)
                         phase, in grid steps (64 is half a symbol)
``+slave_phase_clock=``  slave clock at which that phase holds            16384
``+pair_delay_grid=``    through path delays in grid steps (A to D)       0,0,0,0
``+force_fail=``         ``slave_a``, ``slave_c``, ``slave_c_every`` or   none
                         ``master_b`` (see below)
``+ready_last=``         end held unready until the other is ready        none
                         (0 master, 1 slave)
``+reset_end=``          end reset for four clocks in link                none
``+retrain=``            ``cleared``, ``held`` or ``preloaded`` retrain   none
                         after a cut in link
``+cut_symbols=``        length of that cut                               8192
``+cable_change=``       case folder swapped in during the cut            none
``+expect_wrap=``        slave code A wraps ``forward`` or ``backward``   none
``+twin_snr_file=``      the twin's SNR case file to compare with         none
``+default_acq``         leave the acquisition registers and gears at     off
                         their defaults
``+walk_bound=``         largest walk of an offset code in one start,     none (walks reported only)
                         in codes
``+first_attempt``       require the link in the first W1 of both ends    off
=======================  ===============================================  ==============================

Every run prints, for each code of both ends, its steps counted without the
wrap, its starts, the largest walk of one start (the distance of the code from
its start code while the pair's offset loop runs) and its steps outside an
offset loop or a walk. With ``+walk_bound`` each offset code (B to D of the
slave, A to D of the master) must have started, must never walk further than
the bound in a start, and must take no step outside its loop and its walks.
The link start takes ``+ffe_preset=`` for FFE_PRESET as it takes ``+ffe_init=``.

The environment variable ``TB_BUILD_DIR`` moves the build folder, so that a
second binary can be built while runs of the first continue.

Tests whose name starts with ``tb_`` need one end only and stop the slave's
clock, which cuts their run time by more than half. The slave then sends nothing.

AFE model
~~~~~~~~~

Each end's AFE model generates that end's clock. The nominal period is 16 ns,
shortened by the end's frequency offset with a remainder carried from clock to
clock, so the mean frequency is exact to 1 fs per clock. Time is kept in
femtoseconds and every converter instant is rounded to the channel grid of
1/128 symbol (62.5 ps).

======================  ========================================================================
Item                    Behaviour
======================  ========================================================================
DAC                     The codes on ``afe_dac_code`` in clock *n* are converted at the rising
                        edge that ends clock *n* (even code) and half a period later (odd code).
Master sampling         Pair *p* samples at the rising edge plus code_p/128 symbol, and half a
                        period later for the odd sample.
Slave steering          A pair A code sampled at a rising edge that differs from the previous
                        one by +1 (including 127 to 0) lengthens the clock that starts at that
                        edge by 1/256 of its period. A step of -1 (including 0 to 127) shortens
                        it. Larger differences count as that many steps, taken modulo 128, so
                        the largest change is 64 steps, a quarter period. The design makes a
                        larger difference than one step only in a reset of both domains.
Slave sampling          Pair A samples at the steered edge. Pairs B to D sample code_p/128
                        symbol after it.
PGA                     The code sampled at a rising edge applies to that clock's samples. The
                        gain of code *c* is 2^((c - 16) / 8) and the noise is scaled with it.
Line gain               A test can set a gain ahead of the PGA (``line_gain``, 1.0 by default),
                        which scales everything that the ADC receives, echo, far end and noise.
ADC                     Rounds to the nearest integer (halves upward) and clips to -512 and
                        +511.
Latency                 The samples of the instants of clock *n* are on ``afe_adc_sample`` in
                        clock *n* + 2.
======================  ========================================================================

The slave's first rising edge comes 5.3 ns after the master's. With
``+fixed_slave_phase`` the slave ignores its phase codes: its clock is not
steered and every pair samples at the edge. With ``+slave_phase=best`` as well,
pair *p* samples at the phase with the largest symbol-spaced energy of its
through path, counted from the master's DAC instants, which is the geometry of
the reference model's back-to-back link. The back-to-back link tests run this
way, because the slave's decision-directed start in W1 collapses on pairs
whose sampling phase lies far from that phase (see the known-issues page).

With ``+slave_start_grid=G`` and no fixed phase, the slave starts so that its
pair A samples G grid steps after that pair's best phase at slave clock
``+slave_phase_clock`` (about the master's first W1 entry), the phase walk of
``+ppb_slave`` up to that clock included. At 0 ppm the phase then holds until
the loop moves it, and G = 64 is the point half a symbol from lock.

A test can force the ADC samples of any pair of either end to zero on
``afe_adc_sample`` (``adc_mute`` of the AFE model). The forced failures of the
acquisition use this, because the registers have no per-pair check control. A
pair that sees only zeros decides zero on every symbol, so its zero share lies
outside the check band and it fails its check.

The test ``tb_afe_contract`` checks every row of this table against the
architecture's contract (Timing and the AFE clock). It drives a time probe
instead of a channel, so that each ADC code reveals its sampling instant, and
it checks every sample, every clock length and every DAC instant of 6,000
clocks per end.

Channel
~~~~~~~

The channel module reads a case folder in the format of the model page
(Channel cases) and sums, for every ADC instant, the through path from the
far end's DAC of the same pair, the echo path from the own DAC of the same
pair, and the NEXT paths from the own DAC of the other pairs. Each DAC symbol
is placed at its own instant on the grid, so a frequency offset and every
steering step of the slave appear in the far end's signal. White Gaussian
noise with the case's ``noise_rms_q16`` is added per sample from a generator
seeded by ``+seed`` and the end and pair, and is scaled by the PGA with the
signal.

Three hooks change the cable during a run. ``alp_channel_cut`` removes every
path across the cable (the through path of every pair, both directions) from
a grid instant until it is restored, and a symbol sent while the cable is cut
never arrives, so the far-end signal returns cleanly after the restore. Echo,
NEXT and noise stay, because they arise at the own end.
``alp_channel_switch`` loads every path and the noise level of another case
folder while the symbols on the line and the noise streams carry on, as a
cable change does. ``alp_channel_delay_grid`` delays one pair's through path
in grid steps, so a skew can be a fraction of a symbol.

PCS source and checker
~~~~~~~~~~~~~~~~~~~~~~

The source offers uniform PAM-5 symbols on every pair and drops valid in a
set fraction of clocks, decided after each edge and never from ready. The
checker at the far end records the line as the interface page defines it. A
clock with ready and valid sends the symbols, with illegal codes sent as 0,
and a clock with ready and without valid sends 0 on every pair. The checker
finds the alignment once from 64 received symbol periods, then compares
every symbol period that the far end delivers with ``m_pcs_rx_valid`` and
counts symbol errors. It searches again after valid falls.

100BASE-TX far end
~~~~~~~~~~~~~~~~~~

In the 100BASE-TX receive tests a standard transmitter model takes the place
of the slave end. It runs on its own free-running clock of 16 ns less its
offset (``+fx_ppb``), with the remainder carried as in the AFE model, and puts
two symbols per clock on pair A of the slave end's channel line, which the
crossover case ``tx100_100m`` carries to pair B of the end under test. The
slave end's own clock is stopped, and the end under test runs as the
testbench's master instance with its AFE model in slave mode, so pair A's
code steers its clock.

The model builds the line as ANSI X3.263 (TP-PMD) and the 100BASE-X PCS
define it:

* idle code groups (/I/) between frames, at least 24 of them,
* frames of /J/K/, six preamble bytes 0x55, the SFD 0xD5, 64 to 1518 data
  bytes and /T/R/, each byte sent as two 4B5B code groups, low nibble first,
  and each code group sent in the bit order in which the code table writes it,
* the stream cipher of the polynomial x^11 + x^9 + 1 over every bit,
* MLT-3, which steps through the levels 0, +1, 0, -1 on every scrambled one.

Each level drives the channel as a DAC code of plus or minus 64, which is
1 V in the channel generator's scale. The frames carry random bytes and no
frame check sequence, because the receiver under test works at the symbol
level. With ``+fx_stress`` every frame has 1518 bytes and 24 idle code groups
between frames, and each data nibble is chosen, from the scrambler state, to
hold the line at one non-zero level for the longest time over the next two
code groups. The level alternates from frame to frame. With
``+fx_stress_after_link`` the test switches the far end to this pattern at
the first frame after the link entry instead. In ``top_100tx_blw_link`` the
pattern gives runs of up to 57 symbols at one level and a running sum of the
levels of up to 8,679. Random frames in ``top_100tx_p100`` give runs of up to
15 symbols and a running sum of up to 348.

The line coding sits in ``alp_fx_line_pkg``, which the PCS source uses too.
When a test sets its ``mlt3`` knob, the PCS source sends the same kind of line
(random frames) on the pair A symbols, even symbol first, with its own
generator and scrambler seed per end. It never drops valid, and it keeps an
offer until the core takes it, so the symbols that the transmitter puts on
the line form one unbroken MLT-3 stream. ``top_100tx_b2b`` uses this mode at
both ends. The test ``tb_pcs_source_mlt3`` checks the mode on its own, with
ready low in random bursts for about a quarter of 200,000 clocks. It decodes
the taken symbols with its own tables: every MLT-3 step, the key stream
recovered from the opening idle, and every code group in order (at least 24
idle groups, /J/K/, the preamble and SFD, an even number of data nibbles from
128 to 3,036, /T/R/). It also checks that an offer does not change before it
is taken, that valid never falls, that the other pairs carry 0, and that the
share of zero levels lies between 0.4 and 0.6.

``alp_fx_compare`` records the transmitted levels and compares them with the
decisions of the receive pair, which leave on the pair A slice of
``m_pcs_rx_symbol``. It does not take the alignment from the design. Once the
test arms it, it collects 512 received symbols and searches every lag in the
last 8,192 transmitted symbols for the largest correlation. At a normalized
correlation of at least 0.9 it takes that lag and sign and compares every
later symbol. Otherwise it drops 256 symbols and searches again. The same
module compares the two directions of a build T link, with the pair A
symbols that each end's PCS source transfers as the sent stream.

Port log
~~~~~~~~

With ``+log=FILE`` the testbench writes one line per end and clock, and one
line per APB write at its setup phase.

::

   c END CLOCK CORE_RST_N APB_RST_N ADC DAC PGA PHASE TX_SYMBOL TX_VALID TX_READY RX_SYMBOL RX_VALID
   w END CLOCK ADDRESS DATA

The buses are in hexadecimal as they appear on the ports, and END is 0 for
the master. The probe log of *Probe log and replay* adds the internal
interfaces that a model replay needs.

Test plan
---------

Each test is registered in ``dv/tests/tb.tests``, prints its progress and ends
with a PASS or FAIL line. Run times were measured on this machine with the
binary already built. The first top-level test of a run also builds the
binary, which took 4 minutes on a quiet machine and 11 under load.

.. list-table::
   :header-rows: 1
   :widths: 22 48 18 12

   * - Test
     - Checks
     - Covers
     - Time
   * - ``tb_afe_contract``
     - Clock lengths at a frequency offset, slave steering with forward and
       backward wraps, static offsets of pairs B to D, master per-pair
       offsets, PGA gains with clipping, DAC instants and ADC latency.
     - review finding 3
     - 1 s
   * - ``tb_pcs_source_mlt3``
     - The PCS source's MLT-3 mode, decoded from the taken symbols (100BASE-TX
       far end).
     - architecture (100BASE-TX receive)
     - 1 s
   * - ``tb_regs``
     - Reset value of every register, RW bits by writing ones and zeros, RO
       registers ignore writes, W1P fields read 0, PSLVERR with read data 0
       and no effect on unmapped and misaligned addresses, the coefficient
       window with address wrap and its PSLVERR cases, preload and snapshot of
       one filter of each class read back, BANK_VALID, IRQ_STATUS W1C,
       IRQ_ENABLE and ``irq``, a preload refused outside idle, core-side
       accesses during a core reset, defaults after an APB reset.
     - interface page, review finding 9
     - 2 s
   * - ``tb_reset_core_traffic``
     - Core reset alone during APB writes and PCS transfers in forced link:
       registers kept, ready low through the quiet time, link back, an access
       and an offered transfer in the first clock after the reset, an access
       whose setup phase meets the last reset clock.
     - requirements (resets), interface page
     - 1 s
   * - ``tb_reset_apb_traffic``
     - The same with the APB reset alone: registers at their defaults, the
       link goes down through the sequencer, one wait state for an access
       whose setup phase fell in the reset.
     - requirements (resets), interface page
     - 1 s
   * - ``tb_reset_during_snapshot``
     - Core reset and APB reset each alone in the clock after a snapshot
       command: BUSY in the first access after an APB reset, then DONE, ERROR
       and ABORTED, the interrupt status, BANK_VALID cleared, ``irq`` as
       enabled, and a later snapshot that completes normally.
     - review finding 9
     - 1 s
   * - ``tb_reset_during_preload``
     - The same for a preload, and the bank valid bit set by the next
       preload.
     - review finding 9
     - 1 s
   * - ``top_reset_slave_code``
     - A held load walks the slave's codes to 64, 20, 100 and 90, code A half
       a symbol from 0, and the sequencer is stopped. A core reset of one
       clock, and later one of four clocks in the middle of a held-load walk:
       every code reaches 0 within 127 clocks of the reset, LIVE_PHASE reads
       0, and the slave's step checker counts no step over one.
     - interface page (Clock and resets, Analog front end)
     - 1 s
   * - ``tb_echo_target``
     - Master forced into W3 on ``long_100m`` with the far end absent, a
       single-tap shape (TX_SHAPE 0x40), PGA code 28 fixed, 2^18 symbols of
       training on the probe build. The residual at the subtraction point is
       taken from the probe log against the echo through the FFE, with the
       known noise floor of the channel and the ADC removed. Requires 45 dB
       on every pair.
     - requirements (targets), review finding 2
     - 1 min
   * - ``tb_diag_open_10m`` to ``tb_diag_short_100m``,
       ``tb_diag_open_100m_pair_c``, ``tb_diag_no_fault``,
       ``tb_diag_short_100m_master``, ``tb_diag_no_fault_master``
     - The master of the testbench runs the cable diagnostic on pair A of an
       open and a short at 10, 36, 50, 75 and 100 m, on pair C of the open at
       100 m, and on pair A of ``long_100m``, in the slave role of CTRL and,
       for the short at 100 m and ``long_100m``, in the master role, with every
       diagnostic register at its default and 2^17 symbols of training per
       pass. The expected position is the FFE cursor plus the pulse peak and
       the round trip that the channel generator writes to the case's meta
       file. Each run prints the located tap, its distance from that position,
       the sign and the amplitude, and requires 2 symbols or less, the right
       sign, the PGA code of DIAG_CTRL while it trains, and no fault on
       ``long_100m``.
     - requirements (fault location), review finding 13
     - 1 min
   * - ``tb_loopback``, ``tb_loopback_t``
     - Near-end digital loopback (CTRL.LOOPBACK) in forced link, on build G
       and on build T in gigabit mode. PCS symbols from the source with 10 %
       stalls must return on the receive output of all four pairs, symbol
       for symbol, 13 clocks after the transfer: two clocks to the DAC
       codes, three of converter control, three of FFE, one for the FFE
       cursor at tap 2, three of DFE and slicer and one of deskew. The test
       also finds the latency that matches best. After 16,384 clocks of
       settling it compares 2^16 symbols per pair and requires no error.
     - requirements (alp_tx loopback), interface page
     - 3 s
   * - ``tb_loopback_100tx``
     - The same on build T in 100BASE-TX mode with CTRL.RX_PAIR on pair A
       and PCS symbols of -1 to +1, compared on the pair A slice. Pairs B to
       D must send no DAC code.
     - interface page (100BASE-TX mode)
     - 16 s
   * - ``tb_tx_patterns``, ``tb_tx_patterns_t``
     - Fixed pattern (TX_CTRL.PATTERN_SEL 1, TX_PATTERN) with the default
       taps, with illegal codes, saturating taps and a silenced pair, and
       with random taps, then raw training (PATTERN_SEL 2) in both roles,
       with the sequencer idle. Every DAC code of every pair from the first
       code to the stop equals the shaping FIR of the transmitter page
       applied to the pattern, which the test computes from the pattern's
       definition (both PRBS recurrences from the all-ones seed, the
       per-pair phases, the frame header with the flags clear). The first
       code must come within 8 clocks of the register write and the last
       within 6 clocks of the stop, with the FIR tail cut. ILLEGAL stays 0.
     - requirements (pattern generators), transmitter page
     - 2 s
   * - ``top_diag_mse_energy``
     - The master held in the quiet state (FORCE window 0) with a manual PGA
       code of 8 and held phase codes at the peak of each through path of
       ``short_5m``, while the slave is silent and then sends raw training.
       For one MSE window in each condition the test records ``eq_err`` of
       every pair through the probe points, sums its squares over the same
       2^15 clocks (searching the window alignment within 24 clocks), and
       requires MSE_AB and MSE_CD below 65535 and within 0.25 dB of its own
       mean square error where that is 1.07 slicer units squared or more (equal
       to its rounded sum below), SNR equal to the table of *Link
       diagnostics* for the register MSE and within 0.25 dB of its
       measurement where the mean square error is 1.57 slicer units squared or
       more, and SNR_MARGIN equal to SNR minus SNR_REQ, saturated, also at
       once after a change of SNR_REQ. Energy detect must read 0 with the far end silent and 0xF
       with it on, and set and release each pair within two energy windows
       plus three clocks (and the polling time) of the first and last clock
       at which the soft value of that pair shows the far end. The window
       level is computed from the soft values. PATTERN_OK must read 0xF
       while the far end sends raw training and 0 after it stops.
     - requirements (diagnostics), diagnostics page
     - 1 to 3 min
   * - ``top_irq_sources``, ``top_irq_sources_t``
     - Every interrupt source raised at the top level with IRQ_ENABLE clear:
       COEF_DONE by a snapshot, COEF_ERROR by a preload outside idle,
       LINK_UP by a forced link, RESTART by CTRL.RESTART in it (with
       STATUS.REASON software), LINK_DOWN by clearing CTRL.LINK_EN, DIAG_DONE
       by a cable diagnostic with a short T_W3 (on build T also by a scan
       refused after a switch to 100BASE-TX mode), CLIP by the far end's raw
       training at PGA code 31, and SATURATION by loopback through an FFE
       preloaded at its largest taps and kept by a start from loaded state.
       The PGA code 31 is set by AGC.PGA_MANUAL in idle after the diagnostic.
       Every pair must show the diagnostic's code 0 before the write and 31
       at the AFE port in the clock after it.
       Each bit is then masked by IRQ_ENABLE, kept by a write of 0, and
       cleared by a write of 1, with ``irq`` checked in the clock after each
       change.
     - interface page (interrupts)
     - 5 s
   * - ``top_deskew_skew8``
     - Back-to-back link on ``short_5m`` with the through paths of pairs A to
       D delayed by 5, 0, 7 and 2 symbols, which the slave receives with a
       skew of 8 symbols in the order B, D, A, C. The test computes each
       end's offsets from the channel files and the sampling instants, and
       checks PAIR_STATUS against them at both ends, then sends PCS data
       both ways with 10 % stalls for at least 2^16 symbols with no symbol
       error, so no symbol is lost, repeated or paired with the wrong pair.
     - requirements (maximum skew with pairs out of order)
     - 4 to 12 min
   * - ``top_deskew_skew9``
     - The same with pair C delayed by 8 symbols, a skew of 9 at the slave.
       The first restart of either end must come from the ready state with
       STATUS.REASON skew (7) and IRQ_STATUS.RESTART set, and there must be
       no link.
     - deskew page, sequencer page (restarts)
     - 3.5 to 4.5 min
   * - ``top_b2b_short_5m``, ``top_b2b_long_100m``, ``top_b2b_long_100m_refl``
     - Master and slave at 0 ppm with every register at its default and a
       fixed slave phase reach link within 2^20 symbols, then PCS data both
       ways with 10 % source stalls for at least 2^16 symbols with zero
       symbol errors. Each prints its link-up time and the slicer SNR of
       every pair.
     - requirements (back-to-back link-up and the link-up target)
     - 6 to 14 min
   * - ``top_b2b_long_100m_inv``, ``top_b2b_long_100m_inv_p200``
     - Long list. As ``top_b2b_long_100m`` and ``top_b2b_long_100m_p200`` on
       ``long_100m_inv``, whose pair C is received inverted both ways. Like
       every back-to-back link test, they read PAIR_STATUS.INVERTED of both
       ends once the link is up and compare it with the pairs that
       ``inverted_pairs`` of the case's ``meta.txt`` names (0x4 here, 0 on
       the other cases), every bit flipped when ``+ffe_init`` gives a
       negative cursor. The PCS data then checks that the decisions of pair
       C leave negated.
     - interface page (PCS receive), deskew page (offset measurement),
       converter control page (baseline wander)
     - 14 to 17 min
   * - ``top_b2b_master_last``, ``top_b2b_slave_last``
     - One end is held unready by an MSE threshold of 0 until the other waits
       in the ready state, then released. Both ends reach link and pass data.
     - review finding 1
     - 6 to 14 min
   * - ``top_b2b_short_reset``
     - A four-clock core reset of the slave in link. The master leaves the
       link, both retrain and pass data again.
     - review finding 10
     - 6 to 14 min
   * - ``top_100tx_p100``, ``top_100tx_m100``
     - Build T in 100BASE-TX mode as slave (CTRL 0x061, receive pair B)
       against the standard transmitter model at +100 and -100 ppm on
       ``tx100_100m``, from a seeded start phase. The link must come within
       262,144 clocks. After 8,192 more clocks the decisions are compared
       with the transmitted MLT-3 levels by ``alp_fx_compare`` until 2^16
       symbols are compared, with zero symbol errors, receive valid never
       falling and the decisions not inverted. LIVE_FREQ must then lie
       within 10 ppm of the offset that the core's clock must follow.
     - review findings 25 and 30, architecture (100BASE-TX receive)
     - 1 to 2 min
   * - ``top_100tx_blw_link``
     - The same at +100 ppm with the far end switched to the
       baseline-wander pattern at the first frame after the link entry. The
       compare starts 16,384 clocks after the switch, and the far end must
       have sent a run of at least 32 symbols at one level.
     - architecture (baseline wander retuned for MLT-3)
     - 1 to 2 min
   * - ``top_100tx_blw``
     - Long list. The same with the baseline-wander pattern from the far
       end's first frame, so the receiver acquires on it.
     - architecture (baseline wander retuned for MLT-3)
     - 3 to 5 min
   * - ``top_100tx_b2b``
     - Long list. Two build T ends in 100BASE-TX mode on ``tx100_100m``,
       the master with CTRL.ROLE_MASTER set and the slave at +100 ppm, each
       with its PCS source in MLT-3 mode and TX_SHAPE at 0x0000007F
       (``+tx_shape=`` sets another value at both ends). Both must link
       within 262,144 clocks and pass 2^16 symbols each way with zero symbol
       errors, and the slave's LIVE_FREQ must lie within 10 ppm of the
       100 ppm between the ends. With ``+fx_trace`` the test prints each
       end's state, ACQ_STATUS, PGA, phase codes, loop frequency, and the
       receive pair's error and zero share every 4,096 clocks.
     - review finding 30
     - 5 to 10 min
   * - ``tb_phase_step_check``
     - A second phase step checker, driven by the test, counts no violation
       for single steps and wraps both ways, exactly one for each jump of two
       codes or more, the jump to 0 across a core reset edge included, and
       none for the jump to 0 across a reset edge of both domains. The
       master's own checker counts none.
     - architecture (Timing and the AFE clock), review finding 12
     - 1 s
   * - ``tb_checker_core_reset_one``, ``tb_checker_power_up_one``,
       ``tb_checker_reset_in_clear``
     - Resets of one clock with every bound checker on: the core reset
       100 clocks after power-up, both resets together from random initial
       state, and the core reset five clocks after the setup phase of the
       CTRL write that starts a master with T_QUIET 0x40, inside the quiet
       state's bank clear. The sequencer must be idle after the first two and
       reach W1 after the third.
     - interface page (Clock and resets)
     - 1 to 5 s
   * - ``tb_checker_force_release``, ``tb_checker_restart_in_quiet``,
       ``tb_checker_timer_lowered``
     - The window bound of the sequencer checker, with T_QUIET 0x40. A master
       held in a forced W1 (T_W1 0x40) for 3,000 clocks and released by
       FORCE 0x10 must restart into the quiet state with reason 11 and then
       end W1 on its timer. CTRL.RESTART 600 clocks into a slave's quiet state
       must give reason 11 and a quiet state of 1,008 to 1,026 clocks from the
       restart. T_W1 lowered from 0x200 to 0x40 3,000 clocks into a master's
       W1 must end W1 within 16 clocks of the write.
     - sequencer page (Force mode, Restarts, Control inputs)
     - 6 to 20 s
   * - ``tb_checker_diag_manual``, ``tb_checker_manual_in_w3``
     - The manual PGA code with the gain-hold checker bound. With
       AGC.PGA_MANUAL_EN and code 20, a cable diagnostic with DIAG_CTRL.PGA 26
       (T_W3 0x40, GEAR_T0 to GEAR_T2 8) must show code 26 and then 20 on
       every pair from the first idle clock on. In a forced master W3 with the
       gain held, every pair must show code 20, 23, the held code and 20 again
       from the clock after each AGC write that sets, changes, clears and sets
       the manual code.
     - interface page (Sequencer timers, Cable diagnostics)
     - 8 to 11 s
   * - ``top_checker_fx_leave``
     - Build T as slave in a 100BASE-TX link with the standard transmitter
       (T_QUIET 0x40, T_W1 0x400, TX_SHAPE 0x7F), left four times: by APB
       resets of 1, 2 and 3 clocks and by a CTRL write of 0x40 that clears
       LINK_EN and MODE_100TX together. Each must end in idle with receive
       valid low, with the deskew checker bound.
     - interface page (PCS receive)
     - 50 to 55 s
   * - ``top_checker_loopback_inv``
     - Long list. The link of ``top_b2b_long_100m_inv``, then CTRL.LOOPBACK
       set at the master. PAIR_STATUS must read no inverted pair and offsets
       of 0 after 2,048 clocks, with the deskew checker bound.
     - deskew page (Offset measurement, Loopback)
     - 6 min of CPU time, 19 to 21 min on a loaded machine
   * - ``top_channel_hooks``
     - With the slave sending its training pattern, the master's mean ADC
       magnitude falls to the noise when the cable is cut and returns within
       20 % when it is restored, a pair forced to zero delivers only zeros
       while the others do not, a swap to ``short_5m`` changes every pair's
       level and a swap back restores it, and a delay of 448 grid steps moves
       pair B's peak by exactly that and its best phase by half a symbol.
     - the testbench hooks
     - 10 s
   * - ``top_corner_agc_clip``, ``top_corner_agc_clip_loud``,
       ``top_corner_agc_clip_step``
     - Back-to-back start on ``long_100m`` at 0 ppm with a fixed slave phase
       and the slave's line gain ahead of its PGA at 3 (``+line_gain=3.0``)
       or 4, so that the ADC clips at the PGA reset code of 16 while the
       slave's AGC measures the far end in W1 and takes its first step. The
       third test starts at a line gain of 1 and steps it to 3 in the middle
       of the second measurement part (``+line_gain_part=1``). Samples taken with the old code while a step
       runs (the 21 clocks before the move on ``afe_pga_code``, seen at the
       port two clocks later) must include clipped ones, or the case was not
       run. Every PGA move must come within the four measurement parts of
       T_W2SUB / 4 and their steps (53 clocks each, plus 32 clocks in which
       the sequencer reads ``agc_settled``) after the W1 entry, and the mean
       ADC magnitude over the next 8,192 clocks must lie within 1.5 PGA codes
       of the square root of AGC.TARGET on every pair. Each CLIP counter
       must equal the testbench's count of port samples at -512 or +511 and
       read 0 after a write, and IRQ_STATUS.CLIP must be set, with ``irq``
       (CLIP enabled) high within 8 clocks of the first clipped sample and
       low two clocks after the write of 1 that clears it. In the 20,000
       clocks that follow, no sample may clip, no code move and no counter
       count, and ``irq`` must stay low. The bound checkers run throughout.
     - requirements (ADC clipping during an AGC step), converter control
       page (PGA step, clipping), interface page (counters, interrupts)
     - 1.5 to 5 min
   * - ``tb_corner_snapshot``
     - The master in forced W3 with the far end absent, as in
       ``tb_echo_target``. At 1,024, 5,120, 10,240, 20,480, 26,624, 36,864,
       43,008 and 47,104 clocks after the W3 entry, two in each gear, the
       test takes two snapshots through COEF_CMD and reads each back through
       COEF_DATA, the echo canceller of pair A or D (filters 0 and 3) and a
       NEXT canceller of pair B or A (filters 9 and 4) in turn. It records
       the capture bus from the probe points and requires the four groups in
       four consecutive clocks, every tap read through COEF_DATA equal to
       lane *l* of group *g* for tap 4\ *l* + *g*, and a bank that changed
       between two snapshots of the same filter, so the banks adapt under
       every snapshot. It logs the words with the snapshot clock.
       ``replay_corner_snapshot`` replays the run through the model, which
       compares every captured group with its own bank at the snapshot clock.
     - requirements (a coefficient snapshot taken mid-update), datapath
       page (Snapshot)
     - 1 to 2 min
   * - ``tb_echo_snapshot``
     - The master in forced W3 with the far end absent, as in
       ``tb_echo_target``. At 1,024, 4,096 and 12,288 clocks after the W3
       entry, in gears 0 and 1, the test snapshots the echo canceller of
       pair B (filter 1) and its NEXT canceller of pair C's line (filter 8)
       through COEF_CMD, each twice in turn, waits for COEF_STATUS.DONE and
       reads all 96 words through COEF_DATA. Every snapshot must end with
       DONE and without ERROR or ABORTED, set IRQ_STATUS.COEF_DONE and not
       COEF_ERROR, and leave BANK_VALID as it was. From the probe points,
       ``op_snapshot`` with that bank's ``op_sel`` must be high in exactly
       four consecutive clocks *t0* to *t0* + 3, with the bank's adapt input
       high in each, and the four captured groups must carry the
       ``grp_phase`` of their slot. Every tap read back must equal its lane
       on the capture bus, and NEXT words 40 to 95 must read 0. The echo
       estimate of clock *t0* + 6, the first computed from the bank with
       slot *t0* + 3 written, must equal its sum over the words read back
       and the logged line, as *Echo and NEXT cancellers* gives it. The
       second snapshot of a bank at one time must differ from the first. The
       test prints *t0* and logs the words with it.
       ``replay_echo_snapshot`` replays the run through the model and
       compares every word read back with the model's bank after slot
       *t0* + 3. For each of the two banks, the model's updates in slots
       *t0* to *t0* + 3 of at least one snapshot must have moved a tap, so
       that a snapshot that held the updates would not match.
     - requirements (a coefficient snapshot taken mid-update), interface
       page (Snapshot), datapath page (Snapshot)
     - 17 s, and 41 s with the replay
   * - ``top_corner_link_mse``
     - The stimulus of ``top_b2b_long_100m``. After the link, with PCS data
       both ways, the test records ``eq_err`` and ``dec_soft`` of both ends
       from the probe points and compares MSE_AB, MSE_CD, SNR and SNR_MARGIN
       of each end for the first whole MSE window with its own sum, as
       ``top_diag_mse_energy`` does. Then the slave's transmitter is silenced
       by TX_CTRL.SILENCE, with the master's ED_LO at 0 so that the master
       keeps the link, and the largest window level of the master's soft
       values over 8 energy windows, which is the silent residual of echo,
       NEXT and noise, must lie below the default ED_LO of 12. The same is
       measured at the slave with the master silent. The slave's ED_LO is
       then restored, its energy detect must release every pair within two
       energy windows plus three clocks and the polling time, and the slave
       must leave the link with STATUS.REASON energy (1).
     - requirements (diagnostics), diagnostics page (MSE, energy detect,
       thresholds), interface page (ENERGY_THRESH)
     - 9 min of CPU time, 12 to 31 min on a loaded machine (long list)
   * - ``top_snr_long_100m_p200``
     - The stimulus of ``top_b2b_long_100m_p200`` (slave at +200 ppm from the
       phase of seed 18). After link, every pair's slicer SNR at both ends
       over at least 2^16 symbols must be at most 1 dB below the twin's figure
       for the same case in ``dv/tests/cases/long_100m/twin_snr_p200.txt``,
       which ``python3 dv/model/twin_case.py --case long_100m --ppm 200``
       writes. A missing case file fails the test.
     - requirements (SNR target), review finding 15
     - 7 to 12 min
   * - ``top_retrain_held_p200`` (long list)
     - Link at +200 ppm, then CTRL.RETRAIN_HELD at both ends and the cable cut
       for 8,192 symbols. Both ends leave the link and must link again
       within 2^20 symbols of the master's first training symbol after the
       cut, in the held attempt with W3 and W4 on the short retrain timers,
       with no move of an offset code (slave codes B to D, master codes
       A to D) from each end's W1 entry to its link, then pass data.
     - requirements (retrain with stale coefficients), review findings 11
       and 29
     - 15 to 25 min
   * - ``tb_acq_link_off_in_clear``
     - The slave forced into W1 (FORCE = 0x11) with T_QUIET and T_W2SUB at
       0x40 and the manual PGA code 7. At 100, 500 and 900 clocks after
       ACQ_STATUS.ACTIVE first reads nonzero, which must be pair A alone, and
       with ``coef_clear`` of ``alp_seq`` on exactly pair A's FFE and DFE
       banks, CTRL is written to 0. The sequencer must enter idle from W1
       within 8 clocks and stay there for 256 clocks, with STATUS and
       ACQ_STATUS reading 0 and the reason unchanged. In every idle clock of
       this test and of the three below, ``coef_clear``, every
       adaptation enable, the pair starts, retries and offset loops,
       ``preset_load`` and ``tim_loop_run`` must be low, ``tx_mode`` silent
       and ``acq_status`` 0. These tests read the ports of ``alp_seq`` that
       *Startup sequencer* gives, in every clock.
     - startup sequencer page (Restarts, Equalizer acquisition)
     - 8 s of CPU time
   * - ``tb_acq_held_restart_in_clear``
     - The master forced into W2 (FORCE = 0x21) with HELD_VALID set. At 100,
       450 and 800 clocks after ACTIVE reads 0xF, with BANK_VALID 0xFFFFFF
       and ``coef_clear`` on exactly the FFE and DFE banks, CTRL is written to
       LINK_EN, ROLE_MASTER, USE_LOADED and RESTART. From the first clock of
       the held attempt's quiet state to 512 clocks after its pairs start,
       ``coef_clear`` must stay 0 and no offset loop may run,
       ``tim_loop_clear`` must stay low in the quiet state, ``held_load``
       must pulse once and every pair must start in one clock. BANK_VALID
       must still read 0xFFFFFF. CTRL = ROLE_MASTER then ends the attempt in
       idle.
     - startup sequencer page (Coefficient clearing, Retrain and held
       state)
     - 12 s of CPU time
   * - ``tb_acq_role_change``, ``tb_acq_role_change_t``
     - The master forced into W2 in build G and in build T. At 0, 150, 300,
       450, 600 and 600 clocks after ACTIVE reads 0xF, with every FFE and DFE
       bank in its clear, ``apb_rst_n`` is held low for 2 clocks, or CTRL is
       written to 0 or to LINK_EN, in turn. In the two clocks in which the
       new value is taken, every pair must still be in the master's clear
       with its cursor held, or the acquisition must have ended with no pair
       control left. After the APB reset or CTRL = 0 the sequencer must reach
       idle as in ``tb_acq_link_off_in_clear``. CTRL = LINK_EN moves the
       acquisition to the slave's window, so no clear, adaptation,
       ``ffe_hold``, start, retry or offset loop may appear in the 2,200
       clocks of W2 that follow, which pass the next check window's end, and
       CTRL = 0 then ends the attempt in idle.
     - interface page (CTRL), startup sequencer page (Equalizer
       acquisition), requirements (resets)
     - 17 s of CPU time
   * - ``top_acq_rx_pair_off_t``, ``top_acq_rx_pair_mode_t``,
       ``top_acq_rx_pair_other_t``
     - Build T. The far end runs as a gigabit master forced into W1, so
       training arrives on every pair of ``long_100m``, and the end under
       test starts in 100BASE-TX mode in slave role on receive pair B, C or
       D. Its first pair start must be that pair alone in W1. 1,200, 2,700 or
       4,200 clocks after it, while the pair trains, CTRL is written to 0, to
       LINK_EN with the same RX_PAIR, or to LINK_EN and MODE_100TX with
       RX_PAIR 1. From the start until W1 is left, up to 3,000 clocks after
       the change and before the pair's check, no other pair may start,
       retry, adapt, hold its cursor or be cleared, no offset loop or
       canceller may run, no training pattern may be sent, and while the pair
       adapts after its start, ``tim_loop_run`` must be high with the common
       mask on that pair alone. CTRL = 0 then ends the attempt in idle.
     - interface page (CTRL), startup sequencer page (100BASE-TX mode,
       Equalizer acquisition)
     - 5 to 8 s of CPU time each
   * - ``tb_seq_diag_refused_100tx``
     - Build T, the master end alone. With CTRL = 0x60 (100BASE-TX mode,
       LINK_EN clear) and IRQ_ENABLE = DIAG_DONE, DIAG_CTRL = 0x801 is
       written with its setup phase in clock S, and IRQ_STATUS is read in
       S + 3, the first clock in which the APB model can start an access.
       That read must show DIAG_DONE, and ``irq`` must rise in S + 2 to S + 4
       and stay high until the bit is cleared, then fall in the clock after
       the write of 1. Up to S + 61 the sequencer stays idle and the DAC codes
       zero, and afterwards STATUS and COEF_STATUS read 0 and DIAG_RESULT is
       unchanged. The request is made twice. This test and the two below read
       the state port of ``alp_seq`` through its probe in every clock and
       place their APB accesses in given clocks.
     - interface page (Cable diagnostics, Interrupts)
     - 1 s
   * - ``tb_seq_link_off_in_clear``
     - T_QUIET 0x40, CTRL = LINK_EN | ROLE_MASTER with its setup phase in
       clock S and CTRL = ROLE_MASTER in S + 4, three clocks into the bank
       clear. The quiet state must be entered in S + 2 and last exactly
       9 clocks, with idle from then to S + 40 and the DAC codes zero.
       STATUS read in S + 11 must give idle, and BANK_VALID 0xFFFFFF. The
       same writes are repeated with a preload of FFE A in S + 11, whose
       COEF_STATUS, read in the sixth clock after its access phase, must give
       DONE without ERROR, and a snapshot must read the preloaded words back.
     - interface page (Preload), startup sequencer page (Coefficient
       clearing)
     - 1 s
   * - ``tb_seq_diag_apb_reset``
     - T_W3 0x40 and DIAG_CTRL = 0x801, then ``apb_rst_n`` low for 2 clocks
       300 to 900 clocks later (seeded), once STATUS shows the diagnostic,
       COEF_STATUS.BUSY is low and pair A sends training. The sequencer must
       be idle within 8 clocks of the reset's first clock and stay idle with
       the DAC codes zero for the next 2,000 clocks. STATUS, COEF_STATUS and
       BANK_VALID must then read 0 and CTRL its reset value, and a new
       diagnostic (T_W3 0x20) must be accepted and end with DIAG_DONE.
     - requirements (resets), interface page (Clock and resets, Cable
       diagnostics)
     - 1 s
   * - ``tb_seq_restart_in_quiet_clear``
     - The master end alone with T_QUIET 0x40 and HELD_VALID set. Once
       CTRL = LINK_EN | ROLE_MASTER has led to W1 with BANK_VALID 0xFFFFFF,
       CTRL = LINK_EN | ROLE_MASTER | RESTART is written with its setup
       phase in clock S, so the quiet state and a clear of every bank begin
       in S + 2, and CTRL = LINK_EN | ROLE_MASTER | USE_LOADED | RESTART
       follows with its setup phase in S + 2 + *j* (back to back for
       *j* = 0), for *j* from 0 to 4 in turn. ``coef_clear`` of every bank
       must stay high from S + 2 for at least 8 clocks and fall at most 8
       clocks after the second quiet entry, ``bank_cleared`` must be high in
       the clock in which it falls, and BANK_VALID must then read 0xFFFFFF.
       CTRL = ROLE_MASTER ends each attempt in idle. The test reads the ports
       of ``alp_seq`` in every clock, and the sequencer checker watches
       every clear.
     - startup sequencer page (Coefficient clearing, Restarts), interface
       page (CTRL)
     - 5 s of CPU time
   * - ``tb_seq_restart_in_loaded_quiet``
     - The master end alone with T_QUIET 0x40. Every bank is preloaded with
       nonzero words, BANK_VALID must read 0xFFFFFF and the first time
       filter 15 must read them back. HELD_VALID is then set and CTRL =
       LINK_EN | ROLE_MASTER | USE_LOADED starts a loaded attempt, whose
       quiet state must clear no bank. 100, 300 or 500 clocks after its
       quiet entry, CTRL = LINK_EN | ROLE_MASTER | RESTART starts a full
       training. Between that write and W1 every bank must be cleared for at
       least 8 clocks and reported with ``bank_cleared``, BANK_VALID must
       read 0xFFFFFF, and snapshots of all 24 filters, taken in W1 from 50
       clocks after its entry, must read their clear value in every tap
       word: zero, except FFE_INIT.INIT in the FFE's cursor tap and
       -(INIT >>> 1) in the tap after it.
     - startup sequencer page (Coefficient clearing, Retrain and held
       state), interface page (Preload, Snapshot)
     - 13 s of CPU time
   * - ``tb_seq_mode_set_in_quiet_clear``
     - Build T, the master end alone with T_QUIET 0x40 and BANK_VALID 0 after
       power-up. CTRL = 0x43 (LINK_EN, ROLE_MASTER, RX_PAIR 1) is written with
       its setup phase in clock S, so the quiet state and a clear of every
       bank begin in S + 2, and CTRL = 0x63 (MODE_100TX added) follows with
       its setup phase in S + 2 + *j*, for *j* from 0 to 4, with both resets
       held low together for 4 clocks between the cases. ``coef_clear`` of
       every bank, the canceller banks included, must stay high for exactly
       8 clocks from S + 2, ``bank_cleared`` must be high once, in the clock
       in which the clear falls, and BANK_VALID must then read 0xFFFFFF.
       This test and those of the next two rows read the ports of
       ``alp_seq`` in every clock, and the sequencer checker watches every
       clear.
     - startup sequencer page (Coefficient clearing), interface page (CTRL,
       Bank valid bits)
     - 1 s
   * - ``tb_seq_mode_cleared_in_quiet_clear``
     - Build T, the master end alone with T_QUIET 0x40. Every bank is
       preloaded with the nonzero words of ``tb_seq_restart_in_loaded_quiet``
       and BANK_VALID must read 0xFFFFFF. CTRL = 0x63 is written with its
       setup phase in clock S, so the quiet state clears the eight equalizer
       banks from S + 2, and CTRL = 0x43 follows in S + 6, S + 7 or S + 8, so
       the attempt becomes a gigabit full training in the last three to one
       clocks of that clear. Between the first write and W1 every bank must
       be cleared, no clear may be shorter than 8 clocks, every clear must
       end with ``bank_cleared`` and BANK_VALID must read 0xFFFFFF. A
       snapshot of filter 2, taken 50 clocks into the master's W1, must read
       zero in all 96 words. Both resets are held low together between the
       cases.
     - startup sequencer page (Coefficient clearing), interface page (CTRL,
       Bank valid bits, Snapshot)
     - 6 s of CPU time
   * - ``tb_seq_apb_reset_in_loaded_quiet``,
       ``tb_seq_apb_reset_in_loaded_quiet_t``
     - Build G and build T, the master end alone with T_QUIET 0x40. Every
       bank is preloaded as above, HELD_VALID is set, and CTRL = 0x0B
       (LINK_EN, ROLE_MASTER, USE_LOADED) is written with its setup phase in
       clock S, so a loaded attempt whose quiet state clears no bank begins
       in S + 2. ``apb_rst_n`` is then low for one clock, sampled low at the
       edge that ends S + 7 or S + 8. From S to S + 300 no
       ``coef_clear`` or ``bank_cleared`` may be high, the sequencer must be
       idle from S + 11 at the latest, CTRL must read its reset value and
       BANK_VALID 0. Both resets are held low together between the cases.
     - interface page (Clock and resets, Bank valid bits), startup sequencer
       page (Coefficient clearing)
     - 2 s each
   * - ``top_seq_held_after_100tx``
     - Build T at both ends. The ends link in 100BASE-TX mode on
       ``rc_tx100`` with CTRL.RETRAIN_HELD set (CTRL 0x067 at the master and
       0x065 at the slave), T_QUIET 0x40, T_W1 0x200, T_W2SUB 0x40, ACQ_CTRL
       0x00563380, TX_SHAPE 0x7F, FINE_INIT 0x400, FFE_INIT 0x20712 and
       MSE_THRESH 0xFFFF, with both PCS sources sending MLT-3. 2,000 clocks
       after the link, CTRL is written to ROLE_MASTER at the master and to 0
       at the slave. Both ends must reach idle, and BANK_VALID must read
       0xFF0000 at both. The cable then changes to ``rc_gigabit``, both ends
       take the timers, gears, ACQ_CTRL, MSE_THRESH, FFE_INIT and FFE_PRESET
       of the held retrain case (T_W1, T_W2 and T_W3 0x200, T_W4 0x100,
       T_READY 0x1000, T_ACQ 0x01000180, GEAR_T0 to T2 0x40, FFE_INIT
       0x2107C, FFE_PRESET 0x01CD107C) with TX_SHAPE and FINE_INIT at their
       reset values, and 1,024 clocks later CTRL is written to LINK_EN and
       RETRAIN_HELD, with ROLE_MASTER at the master. Every master attempt
       from then on must be a full training: the timing loop cleared in
       every clock of the quiet state, an echo measurement in W1, four PGA
       steps on every pair before W3, and W3 and W4 of the full T_W3 and
       T_W4. The first attempt must link within 131,072 clocks, and in the
       12,000 clocks after the link each end must compare at least 12,000
       symbol periods with no symbol error. The slave samples at the fixed
       best phase (``+fixed_slave_phase +slave_phase=best``). With
       ``+retrain=cleared`` the gigabit enable leaves RETRAIN_HELD clear, for
       comparison.
     - startup sequencer page (Retrain and held state, Coefficient
       clearing), requirements (links without data errors)
     - 1 to 2 min

Long runs
---------

The tests of ``dv/tests/long.list`` run past the CI aim of ten minutes for the
whole suite, so ``make test`` does not read that list. ``make test-long`` runs
them all, and ``make test-long TESTS=name`` runs one. Two ends simulate at about 2,500 clocks per second
of CPU time on this machine and one end at about 6,500. A back-to-back run
with its budget of 2^19 clocks plus the quiet time therefore takes about four
minutes of CPU time, and 6 to 14 minutes on a machine loaded by other builds.

Acquisition robustness
~~~~~~~~~~~~~~~~~~~~~~

The ``top_robust`` runs of the long list start the slave free-running at a
frequency offset with the acquisition registers of ``top_b2b_long_100m_p200``.
Each counts link-up from the master's first training symbol, across every
restart, and fails above 2^20 symbols. A run with a forced failure also
requires both ends to restart in step: one slave W1 entry per master W1 entry,
each at most 8,192 clocks after the master's. Every run prints each W1 entry
of either end with its restart reason, and at its end the number of phase
code steps larger than one per clock that the step checker of each end saw,
which must be zero on every code of both ends. After link, each run passes
PCS data both ways and requires at least 2^16 symbols compared each way
with no symbol error.

A run with ``+ready_last`` also requires that neither end enters the link
before the held end is released, so that the order was exercised. A held or
preloaded retrain without a cable change must link in its held attempt on the
short retrain timers: W3 of each end at most T_W3 shifted right by
SEQ_THRESH.SHORT_SHIFT (in units of 16 clocks) plus two guards, and W4 at
most the shifted T_W4 plus one guard. After a cable change, both ends must
link within their second W1 entry.

==============================================  ==========================================================
Runs                                            What they force and check
==============================================  ==========================================================
``top_robust_master_last_p200``                 one end held unready by MSE_THRESH 0 until the other waits
                                                in the ready state (review finding 1), master or slave last
``top_robust_slave_last_p200``                  the same with the slave last
``top_robust_reset_master_p200``                a four-clock core reset of one end in link, then link again
                                                within 2^20 symbols (review finding 10)
``top_robust_reset_slave_p200``                 the same for the slave
``top_robust_echo_rmax_p200``                   ``long_100m_rmax``, no clipping after W2 (finding 27)
``top_robust_any_phase_p200``                   slave pair A half a symbol from its best phase
``top_robust_wrap_p200``                        slave code A wraps 127 to 0 at +200 ppm, step checker on
``top_robust_wrap_m200``                        slave code A wraps 0 to 127 at -200 ppm
``top_robust_skew_3p5_p200``                    through paths delayed 0, 3.5, 1.5 and 0.5 symbols
                                                (review finding 20)
``top_robust_fail_slave_a_p200``                slave pair A at zero from its W1 entry to its first retry
``top_robust_fail_slave_c_p200``                slave pair C at zero from W1 until a retry after pair A
                                                passed (review findings 19 and 21)
``top_robust_fail_slave_c_every_p200``          slave pair C at zero for its whole W1, so every retry
                                                fails and the slave restarts
``top_robust_fail_master_b_p200``               master pair B at zero for its whole W2 start (finding 28)
``top_robust_retrain_cleared_p200``             cut of 8,192 symbols in link, then a cleared retrain
``top_robust_retrain_preloaded_p200``           the same with every bank snapshot and the live registers
                                                written back as held state in idle, then a preloaded
                                                retrain
``top_robust_cable_change_held_p200``           held retrain after the cable changes from ``long_100m`` to
                                                ``short_5m`` during a cut, which must link on its second
                                                attempt at most (finding 29)
``top_robust_retrain_held_fixed_phase``         the held retrain of ``top_retrain_held_p200`` at 0 ppm with
                                                the fixed best slave phase and default registers, the
                                                geometry in which the fixed-phase link tests run
``top_robust_frac_delay_p200``                  ``rc_frac_delay``, whose pairs are 40.626, 40.974, 40.098
                                                and 40.090 symbols long, default registers with both cursor
                                                presets at 3950: no offset code walks more than 112 codes
                                                (seven eighths of a symbol) in a start, and both ends link
                                                in their first attempt
``top_robust_frac_delay_p0``                    the same at 0 ppm
``top_robust_frac_delay_m200``                  the same at -200 ppm
==============================================  ==========================================================

Slave code A after lock
~~~~~~~~~~~~~~~~~~~~~~~

The ``top_anchor`` runs of the long list check that the slave's clock, once
locked, stays with the master's. Both ends keep every register at its reset
value except FFE_INIT, FFE_PRESET (``+ffe_init=``, ``+ffe_preset=``) and
MSE_THRESH (``+mse_thresh=``, written to both ends before the link start),
and the slave runs free from ``+slave_start_grid``. Each run requires the link
within 2^20 symbols of the master's first training symbol (its first W1
entry), then passes PCS data both ways with no symbol error over at least
2^16 symbols each way, and requires both ends still in link at the end.

The run counts the slave's code A on ``afe_phase_code`` without the wrap and
fails on any step larger than one per clock. The slave is locked from the
clock in which its ACQ_STATUS.PASSED bit of pair A rises, the last such clock
after its last W1 entry. From the lock to the end of the run, code A must stay
within 128 steps (one symbol) of its value at the lock once the steady drift
of the frequency offset is taken out. That drift is (ppb_slave - ppb_master)
x 256 / 10^9 steps per clock, upward when the slave's clock is fast, so it is
0 at 0 ppm and about one symbol in 2,500 clocks at 200 ppm. The run prints
code A at every W1 entry and at every 32,768 clocks, each attempt's minimum
and maximum, and at its end the values at the last W1 entry, at the lock,
the minimum and maximum after the lock and the end value, counted in steps
from the slave's reset.

==============================================  ==========================================================
Runs                                            Case and offset
==============================================  ==========================================================
``top_anchor_frac_delay_p0``                    ``rc_frac_delay``, 0 ppm, FFE_INIT 0x20F6E, FFE_PRESET
                                                0x01CD0F6E, MSE_THRESH 0xFFFF
``top_anchor_frac_delay_p200``                  the same at +200 ppm
``top_anchor_frac_delay_m200``                  the same at -200 ppm
``top_anchor_frac_delay_shorter_p0``            ``rc_frac_delay_shorter``, every pair 0.25 symbol shorter
                                                than on ``rc_frac_delay``, at 0 ppm
==============================================  ==========================================================

Robustness sweep
~~~~~~~~~~~~~~~~

The sweep ``robust_<case>_<offset>_g<phase>`` covers the five gigabit cases,
offsets of 0, 10, 50 and 200 ppm of both signs, and slave phases of 0, 32,
64 and 96 grid steps from lock, with a seed of its own per run and the
cursor preset FFE_INIT 0x21933 of the CI link tests. You write its 140 lines
into ``dv/tests/long.list`` and their time limits into
``dv/tests/timeouts.txt`` with ``python3 dv/scripts/gen_sweep.py``. It keeps
the reasons that ``dv/tests/known_failures.txt`` gives for the sweep runs,
and with ``--known-reason TEXT`` it lists every run there with that reason
instead.

After ``make test-long``, ``python3 dv/scripts/gen_sweep.py --report
build/logs-long`` gives for every case and offset the runs that linked within
2^20 symbols, the logs without an end (a run stopped at its time limit) and
the runs with no log, and it names every run that did not link. The report
fails unless every run linked. With ``--update-known`` it also takes the runs
whose test passed out of ``dv/tests/known_failures.txt``.

The sweep was run on the RTL of revision a681ce1 with the probe testbench
built once, at most three runs at a time, each started alone with ``python3
dv/scripts/run_tests.py --long --jobs 1 --log-dir build/logs-sweep NAME``. The
200 ppm runs came first, in the order ``long_100m``, ``short_5m``,
``long_100m_refl``, ``long_100m_rmax``. 27 of the 140 runs ran. Every run at
0, 10 and 50 ppm and the 200 ppm runs of ``long_100m_inv`` did not run, so the
sweep has not shown the requirement on those. Of the other 200 ppm runs,
``robust_long_100m_rmax_m200_g64``, ``robust_long_100m_rmax_p200_g32``,
``robust_long_100m_rmax_m200_g32``, ``robust_long_100m_rmax_p200_g96`` and
``robust_long_100m_rmax_m200_g96`` did not run either. The table gives the
runs that linked within 2^20 symbols out of those that ran, as ``python3
dv/scripts/gen_sweep.py --report build/logs-sweep`` counts them.

======================  ==================  ==================  ==================  ==================  ==================
Case                    +200 ppm            -200 ppm            +50, -50 ppm        +10, -10 ppm        0 ppm
======================  ==================  ==================  ==================  ==================  ==================
``long_100m``           4 of 4              4 of 4              not run             not run             not run
``short_5m``            0 of 4              0 of 4              not run             not run             not run
``long_100m_refl``      4 of 4              4 of 4              not run             not run             not run
``long_100m_rmax``      2 of 2, 2 not run   1 of 1, 3 not run   not run             not run             not run
``long_100m_inv``       not run             not run             not run             not run             not run
======================  ==================  ==================  ==================  ==================  ==================

======================================  =================  ==========  ===============
Run                                     Link-up (symbols)  W1 entries  Lowest SNR (dB)
======================================  =================  ==========  ===============
``robust_long_100m_p200_g0``            798,436            1 / 1       34.4 (master)
``robust_long_100m_m200_g0``            798,434            1 / 1       34.3 (master)
``robust_long_100m_p200_g64``           798,436            1 / 1       30.0 (master)
``robust_long_100m_m200_g64``           798,434            1 / 1       28.2 (master)
``robust_long_100m_p200_g32``           798,434            1 / 1       33.6 (master)
``robust_long_100m_m200_g32``           798,436            1 / 1       27.0 (master)
``robust_long_100m_p200_g96``           970,468            2 / 3       28.8 (master)
``robust_long_100m_m200_g96``           798,434            1 / 1       35.3 (master)
``robust_short_5m_p200_g0``             no link            4 / 5       -
``robust_short_5m_m200_g0``             no link            5 / 9       -
``robust_short_5m_p200_g64``            no link            7 / 13      -
``robust_short_5m_m200_g64``            no link            5 / 9       -
``robust_short_5m_p200_g32``            no link            7 / 13      -
``robust_short_5m_m200_g32``            no link            4 / 5       -
``robust_short_5m_p200_g96``            no link            5 / 5       -
``robust_short_5m_m200_g96``            no link            5 / 8       -
``robust_long_100m_refl_p200_g0``       798,436            1 / 1       26.6 (slave)
``robust_long_100m_refl_m200_g0``       798,434            1 / 1       26.2 (master)
``robust_long_100m_refl_p200_g64``      798,434            1 / 1       24.5 (slave)
``robust_long_100m_refl_m200_g64``      798,436            1 / 1       23.8 (master)
``robust_long_100m_refl_p200_g32``      798,436            1 / 1       26.3 (slave)
``robust_long_100m_refl_m200_g32``      798,436            1 / 1       23.5 (master)
``robust_long_100m_refl_p200_g96``      798,436            1 / 1       25.5 (master)
``robust_long_100m_refl_m200_g96``      798,434            1 / 1       25.7 (slave)
``robust_long_100m_rmax_p200_g0``       798,436            1 / 1       25.5 (master)
``robust_long_100m_rmax_m200_g0``       798,434            1 / 1       27.1 (master)
``robust_long_100m_rmax_p200_g64``      798,436            1 / 1       25.5 (master)
======================================  =================  ==========  ===============

The W1 entries are those of the master and of the slave within the link wait
of 557,056 clocks, and the SNR is the lowest slicer SNR of the eight pairs in
link. Every linked run passed its data check with no symbol error in either
direction over about 69,000 symbols, and every one linked at 0.76 of the
target (798,434 or 798,436 symbols) except ``robust_long_100m_p200_g96``.
There the slave's pair A had not passed after two retries at clock 33,290 and
the slave restarted on its acquisition (reason 14), the master restarted on
its W2 timeout (reason 3), and the link came up in the second master attempt
at 0.93 of the target. On ``long_100m`` the lowest slicer SNR of every run is
at the master (27.0 to 35.3 dB), while every slave pair reads 35.5 dB or more.
The master's loss against the twin that *Known issues* gives for
``top_snr_long_100m_p200`` is therefore there at -200 ppm as well. *Known
issues* lists the runs that did not link, grouped by cause.

The 200 ppm runs of ``long_100m`` and ``long_100m_inv`` were then run on the
present revision, with the slave's held frequency started from its running
average and the sequencer's in-step restart rules, eight at a time with
``python3 dv/scripts/run_tests.py --long --jobs 8 --log-dir build/logs-final``
(565 to 580 s each at a load average of 8). All 16 link in the first attempt
of both ends, 798,434 or 798,436 symbols after the master's first training
symbol, with no symbol error in either direction, including
``robust_long_100m_p200_g96``, which needed a second attempt on a681ce1. The
lowest master slicer SNR of the ``long_100m`` runs is 29.6 to 36.2 dB. The
other runs of the table have run on a681ce1 only.

Coverage
--------

``make coverage`` measures Verilator line and branch coverage of the RTL and
counts the cover properties of the bound checkers. It copies ``rtl/``, ``dv/``
and ``sw/`` into ``build/coverage/`` once per group of tests that share a
build folder, puts a ``verilator`` in front of the path that adds
``--coverage-line --coverage-user`` to every build, and runs every registered
test that simulates the RTL, two groups at a time. ``replay_b2b_long_100m`` is
left out, because it repeats the simulation of ``top_b2b_long_100m`` with
snapshots and adds 25 minutes of replay. A failing test still adds what it
reached. The points of every test, testbench and instance are merged by file,
line and column, so a point counts as reached if any instance reached it in
any test. The target fails below 90% of line or branch points, on a cover
point never reached, and on a passing test that wrote no coverage data.

Verilator places a line point on each procedural block and case item and a
branch point on each ``if``, ``else`` and ``?:`` arm. Continuous assignments
carry no line point, so a file of assignments and instances only
(``alp_pair_slice``, ``alp_seq``, ``alp_afe_mean``, ``alp_canc_select``) has no
figure. No point is excluded. ``build/coverage/report.txt`` gives the figure
of every file and lists the points never reached.

=========================  ===============  =================  ===================
Figure                     Aim              Measured           Command
=========================  ===============  =================  ===================
RTL line points reached    at least 90%     532 of 576, 92.4%  ``make coverage``
RTL branch points reached  at least 90%     857 of 882, 97.2%  ``make coverage``
Cover points reached       every one        8 of 8             ``make coverage``
=========================  ===============  =================  ===================

Of the 44 line points missed, 35 lie in functions that compute widths and
offsets for parameters at elaboration (``alp_canc_core``, ``alp_canc_step``,
``alp_ec``, ``alp_next``, ``alp_sum_tree``, ``alp_ffe_tree``), which never run
in simulation. The other nine are case items of the log tables of
``alp_afe_agc`` (seven) and ``alp_diag_log`` (two) that no test reaches. The
tests took 1,242 s, two groups at a time at a load of about 15, so
``make coverage`` is not part of ``.ci/run``.

Cover points
------------

The bound checkers carry these cover properties. ``make coverage`` gives the
count of each.

==========================  ====================================================  =======
Checker                     Cover point                                           Count
==========================  ====================================================  =======
``alp_apb_check``           an access completing with PSLVERR                     443
``alp_apb_check``           an access phase with a wait state                     8
``alp_apb_check``           a setup phase in the first clock after the APB reset  4
``alp_gain_hold_check``     the gain hold set while the AGC is cleared            4
``alp_pcs_check``           a PCS transfer                                        63,872
``alp_pcs_check``           ready high without valid (symbol 0 sent)              6,933
``alp_pcs_check``           ready falling while the core is not in reset          2
``alp_pcs_check``           receive valid rising                                  2
``alp_phase_step_check``    a phase code wrapping 127 to 0                        not measured
``alp_phase_step_check``    a phase code wrapping 0 to 127                        not measured
==========================  ====================================================  =======

The counts above were taken before ``alp_phase_step_check`` was added, and
``make coverage`` has not run since. ``tb_phase_step_check`` drives both of its
wraps through the self-test instance, which shares the lines of the checker.

``tb_afe_contract`` counts its own cases and fails when one is missing:
forward wraps 127 to 0, backward wraps 0 to 127, steered clocks and clipped
samples.

Formal proofs
-------------

``make formal`` runs every ``dv/formal/*/run.sh``. Each script runs SymbiYosys
and fails unless it reports a pass, so a missing tool, an elaboration error, a
time-out or an undecided proof fails as well. The proofs also run in
``make test``. They read the RTL itself at a reduced size: a harness sets the
sizes in the shared header before any RTL file is read (``read_slang
--single-unit``, so that the header's include guard keeps them), and the RTL
modules take them from there as they take the full sizes.

========================  ===================================================  ============================  ==========
Proof                     Property                                             Size and method               Time
========================  ===================================================  ============================  ==========
``eq_dfe_formal``         unrolled DFE equals the serial DFE                   see *Equalizers*              not rerun
``deskew_formal_fifo``    deskew FIFO loses, duplicates and reorders nothing   see *Deskew*                  not rerun
``timing_formal_step``    every phase code moves at most one step per clock    4-induction, unbounded        3 s
``formal_snapshot``       snapshot consistency of the canceller banks          8-induction, unbounded        72 to 291 s
``formal_seq_progress``   bounded progress of the startup sequencer            PDR, unbounded, two engines   299 to 549 s
========================  ===================================================  ============================  ==========

The times are the range of wall-clock times over runs of ``bash
dv/formal/<name>/run.sh`` and of ``python3 dv/scripts/run_tests.py``, on this
machine while other builds ran. The first three proofs were not rerun for this
table, and their unit pages give their depths.

The sequencer proof runs two PDR engines of ABC side by side, and the first
result decides. SymbiYosys calls ABC's ``pdr`` with ``-l``, which shares the
search between the three properties by wall-clock budgets, so the search
itself, and not only its share of the processor, changed with the machine's
load. That proof took 114 to 368 s alone and ran past its 20-minute limit in
one loaded CI run. The first engine gives ``-l`` a second time, which turns the
budgets off, so it makes the same search on every machine. The second keeps
the budgets, in case a change of the design makes the first one slow. The
model that SymbiYosys writes is the same in every work folder (the AIGER files
of the runs below are identical), so the path does not change the search
either.

The runs below were made with ``bash dv/formal/seq/run.sh`` in copies of the
repository at different paths under ``/tmp``, one after another, while the
other jobs on the machine kept the load average at 22 to 37 on its 8 cores.
The processor time is that of the script as ``time`` counts it, which leaves
out the second engine, because SymbiYosys stops that engine without waiting
for it. A seventh run through ``python3 dv/scripts/run_tests.py
formal_seq_progress``, whose count takes in every process, took 299 s at a
load of 21 to 26 and 180 s of processor time with both engines.

=====  =====================  ====================  ==============  ============
Run    Work folder path       Load average          Wall-clock      Processor
                              (start to end)        time            time
=====  =====================  ====================  ==============  ============
1      23 characters          28 to 36              549 s           108 s
2      25 characters          27 to 37              412 s           108 s
3      51 characters          37 to 36              470 s           116 s
4      19 characters          36 to 35              420 s           119 s
5      27 characters          35 to 22              418 s           119 s
6      22 characters          22 to 22              338 s           105 s
=====  =====================  ====================  ==============  ============

The first engine decided every run, with an invariant at frame 52, and the
processor time stayed between 105 and 119 s, so the wall-clock time follows the
load alone. With a core for each engine the run would take about 100 s, which
was not measured, because the machine was never that lightly loaded during
this work.
Note that PDR's search depends on the exact model. With the acquisition
settings held at free values after reset instead of tied, the proof did not
end within the 20 minutes at a load of 20 to 28, where each engine had about
270 s of processor time, while a model of that harness from a slightly
different yosys script, two AND gates smaller, took 69 s in the first engine
alone. A change of the sequencer can therefore move the processor time either
way, and the script keeps its limit of 20 minutes.

With ``tim_loop_clear`` added to the sequencer the proof model is the same
AIGER file as before, because the harness leaves that output open. Two runs
through ``run_tests.py formal_seq_progress`` both passed in the first engine:
1,191.5 s of wall-clock time at a load of 16 to 24, with two other sequencer
proofs running on the machine (726 s of processor time with both engines,
365 s by SymbiYosys's count), and 327.1 s at a load of 8 to 10 (597 s, 300 s
by SymbiYosys's count). The first run came within 9 s of the limit, so on a
loaded machine this proof can fail on its time alone.

The snapshot proof runs k-induction in Yices, which has no time budgets, so
its processor time does not change with the load: 132.6 s in a run at a load
of 36 to 40, where it took 291 s of wall-clock time. Its spread of wall-clock
times comes from the load alone, and it keeps its single engine.

Snapshot consistency
~~~~~~~~~~~~~~~~~~~~

``dv/formal/snapshot`` connects alp_coef_ctl, alp_regs_shadow and the echo and
NEXT cancellers of pair A (alp_ec, alp_next with their alp_canc_core,
alp_canc_lane, alp_canc_step and alp_coef_bank) as alp_top connects them, with
capture buses combined by OR. The echo canceller has 32 taps, each NEXT
canceller 24, the states are 14 bits wide and the shadow buffer holds 40 words
in 10 lanes. Every input is free in every clock: line symbols, errors, step
exponents, adapt, clear per canceller, ``canc_off``, both resets, software
commands on any filter, diagnostic requests, 100BASE-TX gating, ``seq_idle``
and shadow writes. Commands and shadow writes are passed only while
alp_coef_ctl is free, as alp_regs does. The proof starts in both resets with
every bank, lane register and shadow word unknown.

The bank is read through the synthesis branch of alp_coef_bank and
alp_clock_gate, with clock-level models of the two library cells in
``dv/formal/snapshot/alp_formal_cells.v``: the gate is open for the whole clock
after its enable, and the latch follows its data while the gate is open. This
is what every flop sees at a clock edge, because a group takes its write
registers in the high phase of that clock.

The checker ``dv/checkers/alp_snapshot_check.sv`` holds the property. It finds
the clock *t0* + 4 after the four snapshot clocks of a filter, takes the
vector that the filter uses in that clock, and requires that the shadow buffer
holds exactly that vector, with zero words beyond the filter's taps, in the
next clock when the operation ends without error. An update issued in a slot
before *t0* + 4 is therefore wholly in the snapshot, including the one that the
bank takes in clock *t0* + 4, and an update issued in or after *t0* + 4 is
wholly out, as *Datapath timing and coefficient transfer*, Snapshot, states.
The proof does not cover the FFE and DFE banks, which are captured in one
clock.

Sequencer progress
~~~~~~~~~~~~~~~~~~

``dv/formal/seq`` proves three properties of alp_seq (alp_seq_fsm,
alp_seq_timer, alp_seq_acq, alp_seq_link and alp_seq_out) from reset. The
timer unit is 2 clocks instead of 16 and the guard 1 unit instead of 64. Every
timer register, ``cfg_t_acq`` and ``cfg_t_w2wait`` included, holds a value
from 0 to 2 units, and the quiet time one from 0 to 7 units, so that a quiet
state cut short to the bank clear shows. The role, the mode, the receive pair
and the timers keep the values they have after reset. The acquisition check
settings (``cfg_acq_log2``, ``cfg_acq_zero_band``, ``cfg_acq_retries``,
``cfg_acq_dd_windows``, ``cfg_acq_check``), the offset loop gains, the
diagnostic's PGA code and line extension and the manual PGA code are tied to
their register reset values. Every other input, the slicer decisions and
errors and ``scan_done`` among them, is free in every clock, and no input is
left undriven. The properties are written over the window entries and the
timer table of *Startup sequencer*, Timers, not over the steps inside a
window, so that they hold whatever a window does between its entry and its
timeout.

Note what the proof leaves out. With these timers the slave's W1 lasts at most
6 clocks and the master's W2 at most 14, while a pair's first acquisition
check comes five check windows of 1,024 clocks after its start, so no check
decides in the proof. The acquisition ends W1 only through ``cfg_t_acq``, and
the retries and the restart after the last retry are covered by the
simulation checker alone, in the sequencer unit tests and the top-level tests.

* Every waiting window ends within its timer bound. A window is entered when
  the window state machine raises ``window_enter``. The waiting windows are
  quiet, listen, W1 to W4, ready, the diagnostic, and the link until its
  training-frame check arms (gigabit mode). The bound of a window is its limit
  from the timer table times the timer unit: ``cfg_t_quiet``, ``cfg_t_w1``, W1
  with the guard for the slave, ``cfg_t_w2sub`` plus ``cfg_t_w2`` plus three
  guards (master) or one (slave), ``cfg_t_w3`` with the guard for the slave,
  ``cfg_t_w4``, ``cfg_t_ready``, and ``cfg_t_w3`` plus ``cfg_t_ready`` plus the
  line refill wait of each pass (7 units, 1 unit in the proof) plus one clock
  for the diagnostic. The bound of the quiet state and of the diagnostic
  is at least 9 clocks, the length of the bank clear, and the bound of the
  quiet state is 9 clocks longer, for a further clear (*Startup sequencer*,
  Coefficient clearing). A window that FORCE holds is exempt.
* W1 is entered only from a quiet state that lasted at least its quiet time,
  16(*n* - 1) + 1 clocks for *n* units at full size, or from the listening
  state that followed one.
* After every restart, and after the link enable, W1 is reached within the
  bound of the quiet state plus one clock, counted from the restart or from
  the last clock in which a used pair had no energy, while the link stays
  enabled, FORCE stays off and the role, mode and quiet time stay put. A
  gigabit slave must first have seen no energy on any used pair in its quiet
  or listening state, because it waits for the start of the master's next W1.
  The master and the 100BASE-TX mode need no such silence.

The checker ``dv/checkers/alp_seq_progress_check.sv`` holds these properties.
In simulation the bound of a window is the largest one that its timer
registers gave while it lasted, because the window ends by the limit in force
when its count reaches it. The diagnostic adds the largest ``cfg_t_w3`` and the
largest ``cfg_t_ready`` of its window, because its two steps end separately,
and the restart rule takes the quiet time that it holds.

Both checkers state each property twice from the same terms: as concurrent
SVA (a same-clock implication, no sequence operators) for Verilator, and,
with ``ALP_FORMAL`` defined, as an immediate assertion of one expression for
the proof. In simulation alp_seq_progress_check is bound to every alp_seq and
runs in the sequencer unit tests and every top-level test, and
alp_snapshot_check is bound to alp_top and checks every echo and NEXT canceller
in the register tests and every top-level test.

Planted faults
~~~~~~~~~~~~~~

``dv/formal/fault.sh`` copies the RTL, the checkers and one proof into
``build/formal/``, replaces one line of the copy and runs the proof. It passes
only when SymbiYosys reports a failed assertion with a trace. The product
carries no switch for these faults.

===========================  ======================  ===============================================  ============================
Test                         File                    Change                                           Result
===========================  ======================  ===============================================  ============================
``formal_snapshot_fault``    ``alp_canc_core.v``     the bank no longer takes adapted updates, so a   fails at step 7, 38 s
                                                     snapshot holds updates the filter never used
``formal_seq_fault_timer``   ``alp_seq_timer.v``     a window expires one timer unit late (``>``      window bound fails at step
                                                     for ``>=``)                                      14, 29 s
``formal_seq_fault_quiet``   ``alp_seq_timer.v``     the quiet limit is 0, so the quiet state ends    W1 after quiet fails at
                                                     with the bank clear                              step 12, 19 s
===========================  ======================  ===============================================  ============================

The late-timer fault also stops the simulation checker: ``seq_link`` run on a
copy with that fault fails as the slave's quiet state waits 2,049 clocks
against its bound of 2,048, and with alp_seq_progress_check left out of the
build, alp_seq_check stops the same run when the master's W1 passes its
window bound. In the same way, ``regs_snapshot_preload`` run on a
copy in which alp_ec registers its capture group one slot ahead
(``grp_phase + 2'd1``) fails in alp_snapshot_check. The simulation that
``replay_b2b_long_100m`` replays (``top_b2b_long_100m``, seed 9, a snapshot of
one bank per end every 4,096 clocks through training and link) links and
passes with both checkers bound. Its model replay, rerun with the timing
records, matches in every clock.

Results
-------

The last runs of the tests, on the revised receiver. The failing tests of the
CI list are in ``dv/tests/known_failures.txt`` and on the known-issues page.

=================================  =========  ==================================================
Test                               Result     Figure or reason
=================================  =========  ==================================================
``tb_afe_contract``                pass
``tb_regs``                        pass
``tb_reset_*`` (four tests)        pass       with the gain-hold assertion bound
``replay_selftest``                pass
``replay_frozen``                  pass       every frozen filter output equals the integer
                                              convolution on full-scale inputs
``replay_frozen_model``            pass       every unit output and captured bank matches
``tb_echo_target``                 fail       46.7, 43.6, 55.2 and 52.6 dB on pairs A to D
                                              (target 45 dB)
``replay_echo_target``             pass       the master's run matches the model
``replay_b2b_long_100m``           pass       both ends of the linking run match the model,
                                              timing unit, acquisition checks and gears
                                              included
``tb_tx_patterns``,                pass       every DAC code of three fixed patterns and
``tb_tx_patterns_t``                          three raw training runs matches the FIR
``tb_loopback``,                   pass       valid one clock after the forced link entry,
``tb_loopback_t``                             best latency 13 clocks, 262,152 symbols
                                              compared after settling without error
``tb_loopback_100tx``              pass       latency 13 clocks, 65,538 symbols compared
                                              after settling without error
``top_corner_agc_clip``            pass       line gain 3: PGA 16 to 7, 7, 7 and 6, last move
                                              2,210 clocks after the W1 entry (bound 2,388),
                                              settled level -0.37 to +0.53 dB from the
                                              target, 2 samples clipped in a step, CLIP
                                              counts equal the port's, ``irq`` 3 clocks
                                              after the first clipped sample
``top_corner_agc_clip_loud``       pass       line gain 4: 110 to 156 samples clipped per
                                              pair in W1, 9 in a step, codes 3 to 4,
                                              settled level -0.13 to +0.77 dB
``top_corner_agc_clip_step``       pass       gain stepped in part 1: 91 to 102 samples
                                              clipped per pair, 17 in the second step,
                                              codes 6 to 7, settled level -0.36 to
                                              +0.54 dB
``replay_corner_agc_clip``         pass       3.0 million unit output values per end match
                                              the model through the clipping
``tb_corner_snapshot``             pass       16 snapshots in gears 0 to 3, every tap read
                                              through COEF_DATA equals the capture bus, 94
                                              to 96 of 96 echo taps and 39 or 40 of 40 NEXT
                                              taps changed between snapshots
``replay_corner_snapshot``         pass       all 64 captured groups equal the model's banks
                                              at the snapshot clock
``tb_echo_snapshot``               pass       12 snapshots of filters 1 and 8 in gears 0
                                              and 1, every word read back equals the
                                              capture bus, the echo estimate at *t0* + 6
                                              equals the sum over the words read back, 85
                                              to 94 of 96 echo taps and 37 to 40 of 40
                                              NEXT taps changed between two snapshots
``replay_echo_snapshot``           pass       all 12 banks read back equal the model's bank
                                              at their snapshot clock, and the snapshots'
                                              own slots moved 12 to 54 echo taps and 6 to
                                              23 NEXT taps
``top_corner_link_mse``            pass       MSE 4.75 to 9.38 slicer units squared in link,
                                              -0.040 to +0.021 dB off the recorded 4.77 to
                                              9.36, SNR 35.50 to 38.50 dB, -0.07 to +0.18 dB
                                              off; silent residual 1.61 to 2.02 slicer units
                                              rms, energy level 0, below ED_LO
``top_diag_mse_energy``            pass       register MSE equals the rounded recorded sum
                                              exactly, 4,118.25 to 4,190.125 with the far
                                              end training (SNR 9.00 dB against 8.93 to
                                              9.01 dB) and 0 with it silent, energy set 129
                                              and released 402 to 404 clocks after the
                                              signal
``top_irq_sources``,               pass       every source raised, masked and cleared as
``top_irq_sources_t``                         specified, manual PGA code 31 in the clock
                                              after its write in idle, 12,006 and 12,004
                                              clipped samples
``top_deskew_skew8``               pass       offsets 3 8 0 6 (slave) and 2 7 0 5
                                              (master) as computed, link at 798,468
                                              symbols, no symbol error over 69,000
                                              symbols each way
``top_deskew_skew9``               pass       the slave restarts from the ready state
                                              with reason 7 at clock 414,485
``top_b2b_long_100m``              pass       link at 798,468 symbols, no symbol error
``top_b2b_long_100m_p200``         pass       +200 ppm, free-running slave: link at 798,436
                                              symbols, no symbol error
``top_b2b_short_5m``               pass       link at 798,468 symbols, no symbol error
``top_b2b_long_100m_refl``         fail       the slave restarts at the end of its W3
``top_b2b_master_last``,           fail       the slave restarts at the end of its W3, so
``top_b2b_slave_last``                        the handshake order is not reached
``top_b2b_short_reset``            fail       seed 13: one slave pair does not acquire in W1,
                                              and the slave restarts at the end of its W3
``top_b2b_short_reset_master``     fail       seed 14: after the reset of the master, two
                                              master pairs collapse in its W2 start, and both
                                              ends restart from the ready state on lost energy
``top_b2b_echo_rmax``              fail       master pair C collapses in its W2 start, and
                                              both ends restart from the ready state on lost
                                              energy
``top_b2b_long_100m_any_phase``    fail       three slave pairs collapse in W1 at a sampling
                                              phase far from the best one
``top_b2b_long_100m_inv``          pass       register reset values with the
                                              channel-following preset: link at 798,468
                                              symbols, INVERTED 0x4 at both ends, no symbol
                                              error
``top_b2b_long_100m_inv_p200``     pass       pair C received inverted, +200 ppm: link at
                                              798,436 symbols, PAIR_STATUS.INVERTED 0x4 at
                                              both ends, no symbol error
``top_b2b_negative_cursor``        fail       every FFE starts at a negative cursor of the
                                              reset magnitude (2.25), and the slave's pair A
                                              fails its check in every attempt, as on
                                              ``long_100m`` with the reset value
``top_b2b_negative_scaled``        pass       negative cursor of INIT -3.15: link at
                                              798,468 symbols, every check passing at the
                                              first start, PAIR_STATUS.INVERTED 0xf at
                                              both ends, no symbol error
``replay_b2b_negative_cursor``     pass       the first 200,000 clocks of
                                              ``top_b2b_negative_cursor`` match the model,
                                              the negated tilt in 199,914 and 199,912
                                              clocks and the timing unit through the
                                              slave's nine failed checks and its restarts
``tb_pcs_source_mlt3``             pass       290,320 symbols and 32 whole frames decoded,
                                              zero share 0.500
``top_100tx_p100``                 pass       PGA code 24, 65,584 symbols without error,
                                              SNR 39.3 dB, loop at -99.66 ppm
``top_100tx_m100``                 pass       65,584 symbols without error, SNR 38.2 dB,
                                              loop at +99.18 ppm
``top_100tx_blw_link``             pass       runs of 57 symbols at one level, 65,584
                                              symbols without error, SNR 35.6 dB, loop at
                                              -99.90 ppm
``top_100tx_blw``                  pass       the pattern from the start: PGA code 22, the
                                              check passes in the first attempt, link at
                                              the end of the first W1, 65,584 symbols
                                              without error, SNR 20.1 dB, loop at -99.42
                                              ppm
``top_100tx_b2b``                  pass       link at clock 97,848, 65,568 and 65,570
                                              symbols without error, slave loop at +101.03
                                              ppm; the printed SNR (20.4 dB at the master,
                                              19.7 dB at the slave) covers the whole run,
                                              acquisition included, because the test clears
                                              the statistics only at its start
``replay_100tx_m100``              pass       7,862,320 pair slice output values of the
                                              ``top_100tx_m100`` run match the model (not
                                              rerun on the present 100BASE-TX start)
``tb_checker_*`` (eight tests)     pass       no checker report; the quiet state lasts 1,022
                                              clocks after CTRL.RESTART, W1 ends in the clock
                                              after T_W1 is lowered, and the released W1
                                              runs 1,023 clocks
``top_checker_fx_leave``           pass       four links at clock 17,414 of their attempt,
                                              each left to idle without a checker report
``top_checker_loopback_inv``       pass       INVERTED 0x4 at both ends in link, then
                                              PAIR_STATUS 0x0000000f at the master in loopback
=================================  =========  ==================================================

The failures are described on the known-issues page.
