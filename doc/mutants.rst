Mutants
=======

A mutant is a deliberate test bug: one line of a unit's RTL changed by one
operator, so that you can see whether the unit's own test notices. Thirty
mutants are kept in ``dv/mutants/mutants.tsv``. ``dv/mutants/run.py`` applies
each one to a copy of the repository under ``build/mutants/<id>/`` and runs its
test there. No mutant is ever applied to ``rtl/``, and no switch in the product
selects one.

Table
-----

The table is tab-separated, one mutant a row, after a few comment lines.

==========  =====================================================================
Column      Contents
==========  =====================================================================
``id``      mutant name, ``m01`` onwards
``unit``    module of the file, or the unit that owns a helper file
``file``    RTL file, relative to the repository root
``line``    line number at the draw
``class``   ``control`` or ``datapath``
``old``     the whole line as drawn, which must match exactly
``new``     the whole line with the fault
``test``    the registered test that is expected to catch the fault
``status``  ``active``, ``pending``, ``equivalent: reason`` or ``waived: reason``
==========  =====================================================================

An ``active`` row runs in CI. A ``pending`` row belongs to a unit whose share
has not joined CI yet. An ``equivalent`` row is proved equal to the original
design by eqy on every run instead of being tested. A ``waived`` row may
survive, and at most two rows may be waived.

A row leaves the table only if its mutant does not build or its line is gone.
A comment line (``# m05 left the table: ...``) then records the row, and its id
is never given out again. Later draws only add rows.

Drawing
-------

``dv/mutants/draw.py`` draws the lines once with ``shuf``. Its random source is
a byte stream hashed from a draw label, so the same label and the same RTL give
the same rows. The script refuses to overwrite the table. A later draw is run
with ``--add``, a new label and ``--share GROUP:CONTROL:DATAPATH`` for each
group that has lost rows. ``--rev`` draws from the RTL of a commit instead of
the work tree, which you should use while others are editing. Every later draw
writes a comment line into the table with its command and the commit it drew
from, so you can repeat it on a checkout of that commit.

The candidate lines are the logic lines of every unit file. Comments,
declarations, blank lines, generated tables, table entries, generate-block
headers and lines with a trailing comment are skipped. So are the shared
primitives (``alp_clock_gate``, ``alp_coef_bank``) and the
wiring files ``alp_top.v`` and ``alp_pair_slice.v``. A line counts as control
if it is a branch condition, assigns a one-bit signal, or names a state,
counter, timer, enable or handshake. Every other line counts as datapath.

Each line's fault is drawn from the operators that apply to it.

===============  ================================================================
Operator         Change
===============  ================================================================
``add_sub``      swap the first binary ``+`` and ``-``
``and_or``       swap ``&&`` and ``||``, or ``&`` and ``|``
``invert_cond``  negate an ``if`` condition, or drop a ``!``
``eq_ne``        swap ``==`` and ``!=``
``relational``   swap ``<`` and ``<=``, or ``>`` and ``>=``
``constant``     change a sized constant by one
``shift``        shift one bit further
``ternary``      swap the two branches of ``?:``
``stuck``        hold an enable or handshake signal at zero
===============  ================================================================

The share of each unit group is fixed in the script and gives 15 control and
15 datapath lines.

=======================================================================  =======  ========
Unit group                                                               Control  Datapath
=======================================================================  =======  ========
transmitter (``alp_tx``)                                                 2        2
deskew (``alp_deskew*``)                                                 2        2
sequencer (``alp_seq*``)                                                 3        1
diagnostics (``alp_diag*``)                                              1        3
cancellers (``alp_ec``, ``alp_next``, ``alp_canc_*``, ``alp_sum_tree``)  1        3
equalizers (``alp_ffe*``, ``alp_dfe*``)                                  1        3
converter control and timing (``alp_afe_*``, ``alp_timing*``)            2        1
registers (``alp_regs*``, ``alp_coef_ctl``)                              3        0
=======================================================================  =======  ========

The script fills the test column with the main test of each file. The column
is then set by hand to the unit test that exercises the line, before the row's
first run. A row that survived its first test names the test that was added
for it.

Running
-------

Run the mutants of some units, four at a time:

.. code-block:: sh

   python3 dv/mutants/run.py --units alp_tx,alp_deskew
   python3 dv/mutants/run.py --units 'alp_ffe*,alp_dfe*' --baseline

``--ids`` selects rows by id, and without ``--units`` or ``--ids`` every row
that is not pending runs. ``--baseline`` first runs each test once without a
mutant, because a kill means nothing if the test fails anyway. ``--jobs`` sets
the number of mutants run at once, and ``--work`` moves the copies and logs
out of ``build/mutants/``.

The copy holds ``rtl/``, ``dv/`` and ``sw/`` of the work tree. The test runs in
the copy with every ``*_BUILD_DIR`` variable and ``ALP_REGS_FLIST`` removed
from its environment, so that it builds inside the copy and never in a folder
that another run shares. The runner checks the old text before it changes the
line. If the line has moved, the nearest line with the same text is used, and
if none is left, or two are equally near, the line is gone.

==============  ========================================================  ============
Outcome         Meaning                                                   Run passes
==============  ========================================================  ============
killed          the test failed by its own check or its cycle watchdog    yes
equivalent      eqy proved the mutated module equal to the original       yes
survived        the test passed, allowed only for a waived row            if waived
not proved      eqy did not prove an ``equivalent`` row                   no
build error     the mutant or the test bench did not build                no
line gone       the old text is no longer in the file                     no
time-out        no result within the wall-clock limit (``--timeout``)     no
==============  ========================================================  ============

A build error, a line gone or a time-out is never counted as a kill. At the
limit the runner kills every process of the test or proof, including those
that a tool started in a session of its own (``dv/scripts/process_tree.py``).
The log of each mutant is ``build/mutants/<id>.log``. Two runs that select the same
mutant wait for each other, because they share its copy.

For an ``equivalent`` row, eqy reads the mutated file and the files of the
modules below it, with the original file in the gold design, and proves every
partition of the file's module. It tries the ``sat`` strategy first, with a
solver limit of 10 s, and hands a partition that ``sat`` does not finish to
SymbiYosys with ABC's ``pdr`` engine. The sources are read with
``read_slang``, because ``read_verilog`` stops on an internal assertion in
``alp_dfe.v``. Both designs are flattened (``prep -flatten``) and cleaned with
``opt_clean -purge``, because the partition step of eqy crashes on the
unflattened deskew. ``alp_clock_gate`` and ``alp_coef_bank`` are black boxes
(``--blackboxed-module``), because yosys cannot take the two-edge process of
the clock gate model and both designs hold the same instances. The proof uses
the module's default parameters.

``sat`` alone never finishes the unchanged slicer trees ``s_even`` and
``s_odd`` of ``alp_dfe_core`` (m43), because it solves a miter of two copies of
a wide adder tree. ABC hashes the two copies into one structure first and
proves each tree in about a second. ``pdr`` alone is slower than ``sat`` on
modules with a thousand small partitions, such as ``alp_canc_core`` (m39). The
flow reports a planted difference in the low bits of ``r_odd`` in m43 as not
equivalent.

Continuous integration
----------------------

Each unit group joins CI in ``dv/tests/mutants.tests`` once its own tests pass.
The test runner starts the entries in parallel with each other and with the
other tests, and each entry runs four mutants at a time. The times below were
measured on a shared machine with a load of 9 to 22, two mutants at a time
(``--jobs 2``), so CI at four at a time on free cores should need well under
half of them.

==========================  ====================================  ==============================================
Entry                       Rows run                              Time
==========================  ====================================  ==============================================
``mutants_tx_deskew``       m01 to m04, m06 to m08, m32           15 min 30 s, with ``--baseline``
``mutants_canc``            m37 to m40                            5 min 50 s
``mutants_seq_diag``        m13 to m15, m33 to m36, m47           2 min 49 s
``mutants_eq``              m21, m41, m43, m51                    2 min 26 s, one at a time (``--jobs 1``)
``mutants_afe_timing``      m25 to m27                            2 min 17 s
``mutants_regs``            m44 to m46                            2 min 35 s
``seq_slave_mse_recover``   added sequencer test, with its build  38 s
==========================  ====================================  ==============================================

The proofs of the equivalent rows took these times one at a time
(``python3 dv/mutants/run.py --ids m07,m39,m41,m42,m43 --jobs 1``) at a load of
about 20, before m42 left the table. m43 took 33 s on the DFE with 16-bit
coefficients.

======  ==============  =====
Mutant  Module          Time
======  ==============  =====
m07     alp_deskew      51 s
m39     alp_canc_core   364 s
m41     alp_ffe_tree    108 s
m42     alp_dfe         98 s
m43     alp_dfe_core    35 s
======  ==============  =====

Results
-------

The table below gives the last run of every row. The rows of the transmitter,
deskew and cancellers ran after their tests passed without a mutant
(``--baseline``). The others ran without that check, and their kills were read
in the logs. Several RTL files were still being edited during the runs, and
every row ran on the work tree as it stood then. After the last run, every
row's old text was still in its file.

======  =============  ========  ======================  ==============================
Mutant  Unit           Class     Test                    Outcome
======  =============  ========  ======================  ==============================
m01     alp_tx         control   tx_frame_flags          killed
m02     alp_tx         control   tx_frame_flags          killed
m03     alp_tx         datapath  tx_handshake_illegal    killed
m04     alp_tx         datapath  tx_frame_flags          killed
m06     alp_deskew     control   deskew_timeout          killed
m07     alp_deskew     datapath  deskew_skew_limit       proved equivalent
m08     alp_deskew     datapath  deskew_order_max_skew   killed
m13     alp_diag       control   diag_unit_scan          killed
m14     alp_diag       datapath  diag_unit_energy        killed
m15     alp_diag       datapath  diag_unit_scan          killed
m21     alp_dfe        control   eq_lanes                killed
m27     alp_afe_agc    datapath  afe_agc_set             killed
m32     alp_deskew     control   deskew_frames_flags     killed
m33     alp_seq        control   seq_link                killed
m34     alp_seq        control   seq_link                killed
m35     alp_seq        control   seq_link                killed
m36     alp_seq        datapath  seq_slave_mse_recover   killed
m37     alp_canc_lane  control   canc_ec_adapt           killed
m38     alp_sum_tree   datapath  canc_ec_frozen          killed
m39     alp_canc_core  datapath  canc_ec_adapt           proved equivalent
m40     alp_canc_lane  datapath  canc_ec_adapt           killed
m41     alp_ffe_tree   datapath  eq_ffe_frozen           proved equivalent
m43     alp_dfe_core   datapath  eq_dfe_serial           proved equivalent
m44     alp_coef_ctl   control   regs_snapshot_preload   killed
m45     alp_regs       control   regs_snapshot_preload   killed
m46     alp_coef_ctl   control   regs_snapshot_preload   killed
m47     alp_diag       datapath  diag_unit_energy        killed
m48     alp_timing     control   timing_slave_p200       killed
m49     alp_afe_agc    control   afe_agc_set             killed
m51     alp_dfe        datapath  eq_dfe_serial           killed
======  =============  ========  ======================  ==============================

Of the 30 rows, 15 are control and 15 datapath. 26 are killed and four are
proved equivalent. ``m48`` and ``m49`` ran after their tests passed without a
mutant (``python3 dv/mutants/run.py --ids m48,m49 --jobs 2 --baseline``). The
rows of the equalizers (m21, m41, m43 and m51) ran on the DFE with 16-bit
coefficients.

* ``m36`` sets the count of bad MSE windows to one instead of zero after a
  good window, so the link drops one window early. It survived ``seq_link``.
  ``seq_slave_mse_recover`` in ``dv/mutants/tests/`` gives the slave in link a
  bad, a good and a bad window with two windows needed, and expects the link
  to hold.
* ``m10`` and ``m11`` of the first draw were killed by two sequencer tests
  added in ``dv/mutants/tests/``, ``seq_slave_force_loaded`` and
  ``seq_slave_no_frame``. Both rows left the table with the sequencer split,
  and the tests stay in CI.
* ``m07`` takes the minimum of two lags with ``<=`` instead of ``<``, which
  gives the same value when the lags are equal.
* ``m39`` gives the count tree of inverted rows two more terms. The
  connection is narrower than the port, so both new terms are zero.
* ``m41`` and ``m43`` widen a sign extension that the assignment cuts back,
  so the extra high bits never reach the target. eqy proves both, and the
  slicer trees next to ``m43`` need the ``pdr`` engine. On the DFE with
  16-bit coefficients, ``python3 dv/mutants/run.py --ids m43 --jobs 1`` proved
  m43 in 33 s.
* ``m51`` declares the slicer input clamp four bits wider than the slicer
  input it takes, so a negative input is read as a large positive one. The
  serial checker in ``eq_dfe_serial`` fails on the first negative slicer
  error.

Rows that left the table
------------------------

=====================  ====================================  =====================================
Rows                   File                                  Replaced by
=====================  ====================================  =====================================
m09 to m12             ``alp_seq.v``, split into four files  m33 to m36 (draw3)
m17                    ``alp_next.v``                        m31 (draw2)
m05                    ``alp_deskew.v``                      m32 (draw3)
m18 to m20, m31        canceller files                       m37 to m40 (draw3)
m22 to m24             ``alp_ffe.v``, ``alp_dfe_core.v``     m41 to m43 (draw3)
m28 to m30             ``alp_regs.v``, split into three      m44 to m46 (draw3)
m16                    ``alp_diag.v``                        m47 (draw4)
m25, m26               ``alp_timing.v``, phase search gone   m48, m49 (draw5)
m42                    ``alp_dfe.v``                         m50 (draw6)
m50                    ``alp_dfe.v``, does not build         m51 (draw7)
=====================  ====================================  =====================================

Every one of them but m50 left because its line is gone. The line of m42 went
when the DFE step took the four fraction bits of the 16-bit coefficient. m50
made the bound of the DFE sum negative, so its width and a replication count
below it went negative, and the test bench did not build. The later draws were
run as follows, and the table records each command with its commit.

.. code-block:: sh

   python3 dv/mutants/draw.py --add --label draw2 --share canc:1:0
   python3 dv/mutants/draw.py --add --label draw3 --rev c37d173 --share deskew:1:0 \
       --share seq:3:1 --share canc:1:3 --share eq:0:3 --share regs:3:0
   # HEAD was d19c07f
   python3 dv/mutants/draw.py --add --label draw4 --rev HEAD --share diag:0:1
   # HEAD was 7a09ff6
   python3 dv/mutants/draw.py --add --label draw5 --rev HEAD --share afetim:2:0
   # HEAD was 46a0686, then cea3cba
   python3 dv/mutants/draw.py --add --label draw6 --rev HEAD --share eq:0:1
   python3 dv/mutants/draw.py --add --label draw7 --rev HEAD --share eq:0:1
