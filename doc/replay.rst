Probe log and replay
====================

The top-level testbench can record, clock by clock, what passes between the
units of both ends. The record is a probe log, and the reference model replays
it end by end from its converter samples, transmit symbols and control values.
The probe points below are the observable internal interfaces of the design.
They are the ports of ``alp_pair_slice``, of the filters inside it and of
``alp_seq``, so every name in the log is a port name of the specification.

You build the testbench with the probe points by ``dv/tb/run.sh probe``. The
build binds one probe module into every pair slice, filter and sequencer
instance and adds the log writer to ``alp_tb_top``. The other build,
``dv/tb/run.sh top``, has no probe points and runs faster.

Probe points
------------

Every value is taken at the rising edge that ends its clock, so a record of
clock *t* holds what the port carried in clock *t*. Clock numbers count the
rising edges of each end's own clock from the start of the simulation, the
same count as the port log of *Verification*.

==========================  ======================  ==============================================
Field                       Port                    Meaning
==========================  ======================  ==============================================
``adc``                     ``alp_pair_slice``      ``adc_sample`` of the pair, even and odd
                            ``adc_sample``
``line``                    ``alp_pair_slice``      line positions 1 (even) and 0 (odd) of the
                            ``tx_lines``            pair's own symbol line, the newest symbols
``ffe_x``                   ``alp_pair_slice``      FFE input
                            ``ffe_x``
``y``                       ``alp_ffe`` ``y``       FFE output
``ec_est``                  ``alp_ec`` ``est``      echo estimate
``next_est``                ``alp_next`` ``est``    NEXT estimate, sum of the three cancellers
``dec_sym``, ``dec_soft``,  ``alp_dfe``             decisions, soft values and slicer error
``eq_err``
``canc_err``                ``alp_ec``              canceller error as the cancellers receive it
                            ``canc_err``
``pga``                     ``alp_pair_slice``      PGA code of the pair
                            ``pga_code``
``fine``                    ``alp_pair_slice``      fine gain of the pair
                            ``fine_gain``
``phase``                   ``afe_phase_code``      phase code of the pair at the top level
``state``, ``gear``,        ``alp_seq``             sequencer state (the window), gear, restart
``reason``, ``link_up``,                            reason, link and transmit mode
``tx_mode``
``core_rst_n``,             ``alp_top``             core reset and receive valid of the end
``rx_valid``
==========================  ======================  ==============================================

The control inputs of every pair slice are recorded whenever one of them
changes: ``grp_phase``, the adapt, clear and hold inputs, the step exponents,
the AGC commands, ``far_silent``, ``five_level``, ``err_shift``, the held values,
the ``cfg_*`` inputs, the coefficient transfer selects, ``ffe_hold``, and last
the cursor preset controls ``preset_load``, ``preset_use_far``, ``cfg_ffe_far``
and the converter control's shift *n* as ``preset_shift``.
The log header names them in the order of the record. A log written before
``ffe_hold`` or the preset controls existed is replayed with them at 0. Logs written while the pair
slice still had the blind controls ``blind`` and ``blind_mu`` carry them after
the transfer selects, and the replay reads past them, as if they were 0.

The ports of ``alp_timing`` and the acquisition and gear settings of
``alp_seq`` are recorded in every clock in a timing record: the role, mode
and receive pair, the four ``ffe_tilt`` values, the gains ``kp``, ``ki``,
``ko`` and ``ka``, ``loop_run``, ``loop_hold``, ``common_mask``,
``offset_run``, ``pair_start``, ``pair_retry``, ``energy_det``, ``held_load``,
``held_phase``, ``held_freq``, ``loop_clear`` and ``cursor_hold``, the outputs
``phase_code``, ``code_walking``, ``loop_freq`` and ``sat_event``, and from
``alp_seq``
``acq_status`` and the inputs ``cfg_acq_*``, ``cfg_gear_ko``,
``cfg_gear_manual``, ``cfg_gear_force``, ``cfg_err_shift_gear``, the four gear
words of ``cfg_gear`` and ``cfg_t_acq``. Its ``seen`` field has bit 0 from the
timing probe and bit 1 from the sequencer probe. A log written before
``cursor_hold`` was recorded is replayed with it at 0.

The coefficient writes are not visible at any unit port, because the lanes
write their banks from internal write registers. The log therefore takes the
coefficients from the snapshot capture bus instead: in every clock in which a
pair slice raises ``cap_valid``, it records ``cap_group`` and the 24 words of
``cap_data``. A test that snapshots a bank at intervals thus logs the full
coefficient set of that bank at those intervals, as consistent as *Datapath
timing and coefficient transfer*, Snapshot, defines. The back-to-back tests
take one snapshot per end every ``+snapshot_every=`` clocks, one bank after
the other, so that a log of a link holds every bank of both ends at
intervals.

Log format
----------

A log is a sequence of records of 32-bit little-endian words, written through
``gzip`` when the file name ends in ``.gz``. Every record starts with a header
word that holds the kind in bits 31:24, the end (0 master, 1 slave, 255 both)
in bits 23:16 and the number of payload words in bits 15:0.

=======  ==========  ================================================================
Kind     Name        Payload words
=======  ==========  ================================================================
1        text        a header line, NUL-padded
2        clock       clock number, the end fields, then the fields of pairs A to D
3        control     clock number, pair, then the control values in header order
4        capture     clock number, pair, ``cap_group``, the 24 capture words
5        apb         clock number, address and data of an APB write at its setup phase
6        words       clock number, tag, and up to 96 words that a test logs
7        preload     clock number, pair, ``op_sel``, ``grp_phase``, the 24 ``pre_data``
                     words, in every clock with ``op_preload`` and a bank selected
8        timing      clock number, then the timing fields in header order, in every
                     clock
=======  ==========  ================================================================

The text records come first. They give the version (``alphard probe log 1``),
the names of the end and pair fields of a clock record and of the timing record
(``timing_fields``), the shared definitions
of the build (``defines``), the control names of every pair (``controls``) and
the bit width of every unit output (``widths``). A clock record has one word
per field, sign-extended for signed ports.

A clock record takes 428 bytes per end before compression. The log of
``replay_frozen`` (26,655 clocks of both ends) compresses to 5.3 MB, about 100
bytes per end and clock, so a back-to-back run of 2^20 symbols (2^19 clocks of
both ends) takes about 100 MB.
``dv/model/replay_probe.py`` reads a log into one array of clock records per
end, with the other records in lists.

The tags of the words record are those of the tests: 0 to 23 for the words
preloaded into a bank, 100 to 123 for a bank read back by snapshot, 200 and
201 for the first and last clock that a test wants checked, and 300 to 323
for a bank read back through COEF_DATA while it adapts. A record of the last
kind carries the first snapshot clock *t0* as its clock and all 96 words.

Frozen filters
--------------

The test ``replay_frozen`` checks the first invariant of the requirements: with
adaptation frozen, every filter output equals the integer convolution of its
logged inputs, which the echo canceller rounds once from 1/32 to 1/16 slicer
unit. Both ends stay idle, so no bank adapts, and every one of the 24
banks of each end is preloaded through the shadow buffer with random words:
full-range, small, or only the extremes -32768 and +32767. Both ends then send
the raw training pattern, the same at the PGA and shaping FIR that clip the
ADC, a fixed full-scale pattern, and training at a low and at the least gain,
for 3,000 clocks each, on ``short_5m``. Every bank is then read back by snapshot.

``dv/model/replay_frozen.py`` computes every output from the log with NumPy,
from the unit pages and *Number formats* alone:

* ``y`` as the saturated direct-form FFE sum over ``ffe_x``, three clocks later,
* ``ec_est`` and ``next_est`` as the saturated sums of the used coefficients
  over the line as it stood two clocks earlier,
* ``dec_sym``, ``dec_soft`` and ``eq_err`` from the subtraction point and one
  step of the serial DFE over the logged past decisions, with the three- or
  five-level slicer that ``five_level`` selects and the feedback off under
  ``far_silent``,
* ``canc_err`` four clocks after the subtraction, with the ``err_shift`` of
  that clock,
* every snapshot word as the preloaded word saturated to the bank's state
  width.

It compares every symbol of the check window and prints the first mismatch of
every unit with its clock, sequencer state, end, pair, expected and seen value
and the inputs that produced it. The sequencer is idle in this test, so
``far_silent`` stays low and the forced-zero decisions are checked only by the
replay of an adapting run.

Replay through the model
------------------------

``dv/model/replay_top.py`` replays a probe log through the unit classes of the
reference model, one batch row per pair, each end on its own clocks. Each
unit takes its inputs from the log (``ffe_x`` and ``eq_err`` for the FFE,
``y`` and both estimates for the DFE, ``canc_err`` for the cancellers), so the
first mismatch names the unit that differs. With ``ffe_hold`` set the FFE
keeps its cursor tap. The self-test sets it on some pairs for part of its run,
and it also replays a log with the earlier blind controls held at 0. With ``--chained`` the units feed
each other as in the design, and only the ADC samples, the symbol lines, the
fine gain and the controls come from the log. The lines are rebuilt from the
logged line heads, including those of the clocks in reset, because the lines
run through reset. Baseline-wander correction takes the decisions and slicer
errors on the DFE ports, from the log or, chained, from the model.

You run it on a log as follows::

   python3 dv/model/replay_top.py build/replay/b2b_long_100m.bin.gz

The model starts at the end of the first core reset of each end. It compares
from the end of the first clear of all six banks of every pair (or from the
test's check mark of a frozen run) plus 64 clocks. In 100BASE-TX mode the
canceller banks are gated and never cleared, so there the clear of the FFE and
DFE banks starts the comparison, and from then on it
compares in every clock:

* the eight unit outputs ``ffe_x``, ``y``, ``ec_est``, ``next_est``,
  ``dec_sym``, ``dec_soft``, ``eq_err`` and ``canc_err``, both symbols of
  every pair (``canc_err`` from two clocks later),
* ``grp_phase`` against the group counter, which starts at 0 in the first
  clock after a core reset,
* the line heads, which must hold symbols from -2 to +2,
* every capture record against the model's bank, with its ``cap_group``, and
  a capture record for every clock with ``op_snapshot`` and a bank selected.

A capture follows *Datapath timing and coefficient transfer*, Snapshot. For a
snapshot clock *t* the words in clock *t + 1* are, for the echo and NEXT
cancellers, the lane write registers, so they hold the update of slot *t*
itself, and for the FFE and DFE the words that the lanes read in clock *t*,
before its update. A snapshot taken while the banks adapt therefore compares
word by word.

A bank that the test read back through COEF_DATA (tags 300 to 323) is
compared after the last clock, because the test logs it only once it has read
every word. Its record must start a snapshot of that bank, that is
``op_snapshot`` with the bank's ``op_sel`` in four consecutive compared clocks
from *t0*. All 96 words must equal the model's bank as that snapshot holds
it, which is for a canceller the bank after the update of slot *t0* + 3 and
for the FFE and DFE the bank before slot *t0*, with 0 beyond the filter's
taps. In each unit group, the model's updates in slots *t0* to *t0* + 3 of
at least one canceller snapshot read back must also have moved a tap, or the
words could not tell a snapshot that held the adaptation from one that did
not. A single snapshot in a later gear can see no tap move (one of six NEXT
snapshots in gear 1 of a seed-83 run of ``tb_echo_snapshot``). With ``--readbacks N`` (``replay_top.py``
and ``replay_run.py``) every replayed end must compare at least *N* such banks.

The preload records load the model's banks in the same clocks as the
design's, with the FFE and DFE words saturated to their width. A slot that
clears or preloads one NEXT canceller holds the other two of that pair, and a
clear of the FFE loads ``cfg_ffe_init`` into the cursor tap and
-(``cfg_ffe_init`` >>> 1) into the tap after it. In a clock with
``preset_load`` set the replay forms the pair's preset from the logged base
choice and shift by the rule of *Interface*, Cursor preset, and loads it in
place of ``cfg_ffe_init``, so a preset that the design formed wrongly shows as a
mismatch of the FFE output. In a clock in reset no bank
is written, and a later core reset loads only what the unit pages reset: the
group counter, the dither registers, the DC estimate and the baseline-wander
integrator. The banks, lines,
pipelines and decision history keep their values, and the outputs are
compared again 16 clocks after the reset ends.

The header must name every probe point. A log whose ``seen`` bits lack a
unit, whose widths differ from the specification (a width of 0 counts as not
reported), that is cut off, or that has nothing to compare at a replayed end
stops the replay with ``FAIL: replay cannot run``, and so does a log without
timing records or with a timing record missing, unless you give
``--no-timing``. The other fields of the clock record are not compared,
because the model has no AGC or sequencer (``pga``, ``fine``, ``state``,
``reason``, ``link_up``, ``tx_mode`` and ``rx_valid``). ``state`` and ``gear``
only select what the checks below expect.

Timing, acquisition and gears
-----------------------------

The replay runs ``alp_timing`` of *Timing recovery* on its logged inputs
(``dv/model/replay_timing.py``): the per-pair Mueller-Muller detectors with
their anchors and anchor hold-offs, the common loop with its held turn, the
running average that a hold starts from and its clear on a retry of the steered pair, the offset loops with their bound, the retry walks and
the held load, from the first core reset of the end. A later reset is replayed
as a core reset alone, whose codes walk forward to 0, because the probe log
does not record ``apb_rst_n``. The detectors take the model's
decisions and slicer errors from the first compared clock on, and the logged
ones before. In every clock it compares ``phase_code``, ``code_walking``,
``loop_freq`` and ``sat_event`` with the design's, and the four codes with
``afe_phase_code`` at the top. The fractional registers are not ports, so
they are compared through the code steps and ``loop_freq`` that they cause.
From the first compared clock on, each ``ffe_tilt`` must equal the model's
FFE taps of the clock before, as *Equalizers* gives it.

The detector of a clock with ``pair_start`` uses the anchor reference from
before that start. The new reference acts from the next clock's detector on.

After the last clock the replay checks the acquisition and the gears of
*Startup sequencer* against the log:

* Every ``tim_pair_start`` begins a training of ``cfg_acq_dd_windows`` check
  windows of 2^``cfg_acq_log2`` clocks. The model computes the check of the last window from its
  decisions and slicer errors (error power with the even symbol in the first
  clock, and the zero count) and compares the verdict with the design's,
  which is PASSED rising in ``acq_status``, or ``tim_pair_retry`` or FAILED.
  It prints every check with its error power, zero count and the clock of the
  design's verdict, and the delay from the window end to that clock.
* In every clock in which a class adapts (``ec_adapt``, ``next_adapt``,
  ``ffe_adapt``, ``dfe_adapt``, ``blw_run``, and the timing loops with
  ``loop_run`` or ``offset_run``), its step exponent must equal the field of
  the gear word of the logged gear. The first clock of a new gear is not
  compared, and neither is a manual gear.
* A stay in gear 1 or 2 that began with a gear step or a window entry and
  ends in a step to the next gear must last as its timer, ``GEAR_T1`` or
  ``GEAR_T2`` as the APB writes of the log left it, allows: between 16(*n* -
  1) + 1 and 16 *n* clocks for *n* timer units. Gear 0 is not timed, because
  its restart after the AGC steps and its wait in the acquisition are not in
  the log.

The replay stops each end at its first mismatch and prints it as a case:

=============  ===========================================================
Line           Content
=============  ===========================================================
mismatch at    clock, window (the sequencer state) and gear
end            master or slave, and the pair
unit           the unit output, ``grp_phase``, ``capture``, the snapshot
               of one bank, a timing output (``timing phase_code``, for
               example), ``afe_phase_code``, ``ffe_tilt``, ``acquisition
               check``, a gear exponent or a gear time, and the field (even
               or odd symbol, or the tap)
stimulus       ADC samples, line heads, ``ffe_x``, ``y`` and both estimates
               of the last four clocks
expected       the model's value
seen           the logged value
=============  ===========================================================

These options change the run:

==================  ===========================================================
Option              Effect
==================  ===========================================================
``--chained``       the units feed each other
``--end E``         replay only end *E* (repeatable); every end of the log
                    must have something to compare otherwise
``--skip UNIT``     leave one unit output out (repeatable)
``--every-unit``    go on past a mismatch and print the first mismatch of every
                    unit and bank
``--clocks N``      compare at most *N* clocks per end
``--jobs N``        processes (2 by default); with more processes than
                    ends, each end runs as five unit groups, see below
``--group G``       replay only unit group *G* (``ec``, ``next``, ``dfe``,
                    ``front`` or ``timing``, repeatable)
``--no-timing``     replay a log without timing records, with the timing
                    unit, the FFE tilt, the acquisition and the gears left out
``--follow``        read a log that the testbench still writes, every unit
                    group in a process of its own, see below
``--readbacks N``   fail unless every replayed end compares at least *N* banks
                    read back through COEF_DATA
==================  ===========================================================

Because every unit takes its inputs from the log, the units need not run in
one process. With more jobs than ends the replay runs every end as five
processes, one per unit group: the echo cancellers, the NEXT cancellers, the
DFE, the converter control with the FFE, and the timing unit with the
acquisition and gear checks. The timing group then takes the decisions and
slicer errors from the log, which the DFE group compares with the model's in
the same clocks. The first mismatch of an end is the earliest that any of its
groups reports. ``--chained`` and a single job keep every unit in one process,
and ``--group G`` (repeatable) replays only the groups named. A process that
ends without its result (killed for memory, for example) stops the replay
with ``FAIL: replay cannot run``.

On the first 10,000 clocks of the slave in the log of
``replay_b2b_long_100m``, one process per end takes 1.16 ms of processor time
per clock. The echo and NEXT cancellers take 0.27 and 0.29 ms, the DFE 0.45 ms,
the converter control with the FFE 0.44 ms and the timing group 0.17 ms. The
whole log (450,435 clocks per end) replays in 595 s with ten processes at a
load of 13 to 15, the DFE group taking 179 s of processor time. Each
group process builds its own arrays from the log, up to about 2.3 GB resident
for the 557,408 clocks of the 200 ppm run, so ten processes can exhaust a
24 GB machine that runs other jobs. Give fewer jobs there.

With ``--follow`` every unit group of every end runs in a process of its own
that reads the log while the testbench writes it. Each process takes the
records of its own end as they arrive and replays a clock once the records of
the clocks after it have arrived too (64 clocks), so it never sees a clock
whose controls or captures are still to come. It takes 16,384 new clocks at a
time and waits when it has caught up with the testbench. The acquisition and
gear checks of the timing group run once the log is complete, which the gzip
trailer marks. A log that stops growing for 600 s before it is complete stops
the replay with ``FAIL: replay cannot run``. The checks are the same as on a
complete log, and give the same counts. Only the groups that have a process
from the start keep up, so give ``--jobs`` 10 for both ends (5 for one).

Each of these processes holds the values of its own end only, but all ten
together hold more than the processes that share one parsed log. In
``replay_b2b_long_100m`` (450,435 clocks per end) the ten processes reached
11.5 GB together (proportional set size), 1.46 GB in the largest, a timing
group, which keeps per-clock lists for speed. Give fewer jobs on a machine
that cannot spare that much; the groups without a process then start when a
process is free, and read the log from its start.

The same run, alone on a machine that other work kept at a load average of 17
to 40, took 3,256 s and 1,908 s of processor time. The simulation wrote its
log in 3,001 s, and the replay ended 255 s after it, when the DFE groups had
replayed the last clocks they had taken. The unit groups took 1,340 s of
processor time in all: the echo cancellers 131 and 130 s (master and slave),
the NEXT cancellers 142 and 140 s, the DFE 185 and 183 s, the converter
control with the FFE 163 and 163 s and the timing group 50 and 53 s. That
run took 65,536 clocks at a time. The present 16,384 leave at most a quarter
as many clocks to replay after the simulation ends, which was not timed on a
whole run. Every count it printed equals that of the replay of the
same log after the simulation, and the log itself was the same to the byte.

``dv/model/replay_run.py`` runs a top-level test with its probe log and
replays the log with ``--follow`` while the test runs, so the replay ends
shortly after the simulation. It deletes the log of an earlier run first, and
it fails when the testbench does not build, the simulator crashes or reports
an assertion, the run ends without the test's verdict, or the log is missing.
A test whose own checks fail (a back-to-back run that does not link, for
example) is still a valid check of bit-exactness, so its verdict is printed
and the replay decides the result::

   python3 dv/model/replay_run.py build/replay/b2b_long_100m.bin.gz -- \
       +test=top_b2b_long_100m +channel=dv/tests/cases/long_100m ...

With ``--testbench probe_t`` it runs the probe build of build T instead, which
the 100BASE-TX tests need.

Results
-------

The table gives the replays of the runs of ``replay_b2b_long_100m`` and
``replay_echo_target``, unit by unit. The back-to-back run (seed 9, the slave
at each pair's best phase) goes through every window of both ends, links at
798,468 symbols and carries PCS data both ways for 34,000 clocks, with a bank
snapshot every 4,096 clocks. ``make test`` runs it, and ``make test-long``
runs the same replay of the ``short_5m`` link (seed 8). ``long_100m_refl``
does not link yet, so no link run of it has been replayed. The echo run trains the
master's cancellers in a forced W3. An earlier back-to-back run (seed 15, no
link in 557,310 clocks, slave at a fixed phase of 0.66 symbol) also matched
on both ends.

The back-to-back run takes a snapshot every 4,096 clocks from the link
enable to its end, one bank after the other, so echo and NEXT banks are also
captured while they adapt (the master's W3 alone spans 32 snapshot times),
and each captured group is compared with the model's bank at its snapshot
clock. That run starts the snapshots but does
not read them through COEF_DATA. ``replay_corner_snapshot`` adds the APB
path: its test checks every word read through COEF_DATA against the capture
bus, and the replay checks the capture bus against the model.
``replay_echo_snapshot`` compares the words read through COEF_DATA with the
model's bank itself.

==============================  ==============  ====================  ====================
Run                             Clocks per end  Compared per end      Result
==============================  ==============  ====================  ====================
``replay_b2b_long_100m``,       450,435         28.8 million output   every value matches
seed 9, snapshot every 4096                     values, 436 captured
clocks                                          bank groups, timing
                                                outputs in 450,430
                                                clocks, 4
                                                acquisition checks
``replay_b2b_short_5m``,        450,365         28.8 million output   every value matches
seed 8, snapshot every 4096                     values, 436 captured
clocks                                          bank groups
``replay_b2b_long_100m_p200``,  557,408         35.7 million output   every value matches
seed 18, +200 ppm, snapshot                     values, 540 captured
every 4096 clocks                               bank groups, timing
                                                outputs in every
                                                clock, 22
                                                acquisition checks
``tb_echo_target``, seed 7,     140,550         9.0 million output    every value matches
master only                                     values, 16 captured
                                                bank groups
``replay_corner_agc_clip``,     47,351          3.0 million output    every value matches
seed 81, ADC clipping in the                    values
slave's AGC steps
``replay_corner_snapshot``,     48,836          3.1 million output    every value matches
seed 83, master only                            values, 64 captured
                                                bank groups
``replay_echo_snapshot``,       14,668          0.93 million output   every value matches
seed 85, master only                            values, 48 captured
                                                bank groups, 12
                                                banks read back
==============================  ==============  ====================  ====================

The log of ``replay_b2b_long_100m_p200`` (+200 ppm, slave free-running from the
phase of seed 18, no link in 557,408 clocks) matches the model in every clock
of both ends: 35.7 million unit output values and 540 captured bank groups per
end, and the timing unit's outputs and the AFE phase codes in all 557,403
clocks of the master and 557,548 of the slave, through 120 forward and 188
backward wraps of the slave's code A, five retry walks, a restart and 18,713
clocks of ``sat_event``. All 22 acquisition checks agree with the model: the
slave's pair A fails six times on error power (73,136 to 92,006 against
26,624), with five retries and one FAILED, and passes once in each attempt,
and the master's pairs pass at their first start in both attempts. The
exponents and 15 gear times match too.

``replay_b2b_negative_cursor`` starts every FFE at a negative cursor, so the
baseline-wander loop runs with ``ffe_negative`` high. The slave's decisions come
out inverted, no frame is found, and the slave restarts on its W1 timeout,
which fails the test's own checks, but its W1 runs the loop for 63,549 clocks
per pair. Every one of the 12.8 million unit output values of each end over
the 200,000 clocks matches the model (6 minutes).

Before the model had baseline-wander correction, its ``ffe_x`` differed from
the RTL from the slave's W1 on (clock 18,922 of the back-to-back run, 30
clocks after ``blw_run`` rose, pair C: model [-170, -192], RTL [-170, -193]).
In every clock of both ends the RTL's ``ffe_x`` also equals the receive path
of *Converter control*, baseline wander included, computed from the logged
ADC samples, decisions, slicer errors, fine gain and controls.

Statistics for the tests
------------------------

The log writer also counts, per end and pair, the squared slicer error, the
clipped ADC samples from W3 to the link and the FFE inputs at full scale in
the link, and notes the clock of every sequencer state entry. The
back-to-back tests read these to report the link-up time and the slicer SNR
of every pair, 10 log10(32768 / MSE) with 32768 the mean square of the PAM-5
levels, and to check the converter levels. They need the probe build but no
log file.

Tests
-----

``dv/tests/replay.tests`` holds the short replay tests, ``dv/tests/model.tests``
the chained self-test and ``dv/tests/long.list`` the long ones. Run the long
ones with a time-out above the run time, for example
``python3 dv/scripts/run_tests.py --long replay_ --timeout 6000``.

==========================  ========================================================
Test                        What it runs
==========================  ========================================================
``replay_selftest``         directed inputs of the replay's timing unit for the
                            held loop with ``loop_run`` low, the hold's start at
                            the running average of ``loop_freq``, the loop clear
                            on a retry of pair A, the anchor hold-off, the anchor
                            drop with two zero decisions, the anchor's rest
                            after a core reset and the bound of an offset loop
                            with the reference it takes, then a model log of both ends, with a reset of one end in
                            mid-run, baseline wander running, preloads, and
                            snapshots taken while the banks adapt and each read
                            back, replays clean
                            unit by unit, with timing records written by the
                            replay's timing unit. Fifteen copies with
                            one fault each (a unit output one LSB off, a wrong
                            ``grp_phase``, an illegal line symbol, a canceller
                            capture of the value read instead of the write
                            register, an FFE capture of the value written, a
                            phase code of either end, an FFE tilt, a word
                            read back one LSB off, a canceller read back as it
                            stood before its snapshot slots, a read-back
                            logged one clock late)
                            report that clock, end, pair and unit, and a cut-off
                            log and a log without a probe point stop the replay
``model_replay_selftest``   the same with ``--chained``
``replay_frozen``           the frozen filter check above
``replay_frozen_model``     the same run replayed through the model's units
``replay_b2b_long_100m``    a back-to-back run on ``long_100m`` with a snapshot
                            every 4096 clocks, replayed through the model's units
                            by ``replay_run.py`` (long list)
``replay_echo_target``      the run of ``tb_echo_target`` replayed at the master
                            (long list)
``replay_b2b_negative_``    200,000 clocks of the back-to-back run on ``long_100m``
``cursor``                  with ``FFE_INIT`` at a cursor of -4608
                            (``+ffe_init=00022e00``), replayed by ``replay_run.py``
                            (long list)
``replay_100tx_m100``       the run of ``top_100tx_m100`` (build T as 100BASE-TX
                            slave at -100 ppm), replayed at that end by
                            ``replay_run.py`` (long list)
``replay_corner_agc_clip``  the run of ``top_corner_agc_clip``, in which the
                            slave's ADC clips while its AGC steps in W1,
                            replayed at both ends by ``replay_run.py``
``replay_corner_snapshot``  the run of ``tb_corner_snapshot``, 16 snapshots of
                            echo and NEXT cancellers that adapt in a forced W3,
                            replayed at the master by ``replay_run.py``
``replay_echo_snapshot``    the run of ``tb_echo_snapshot``, replayed at the
                            master by ``replay_run.py`` with the 12 banks that
                            it reads back compared with the model
``replay_b2b_long_100m_``   the run of ``top_b2b_long_100m_p200`` (+200 ppm,
``p200``                    slave free-running from the phase of seed 18) with a
                            snapshot every 4096 clocks, replayed by
                            ``replay_run.py`` (long list)
==========================  ========================================================
