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
Later draws only add rows.

Drawing
-------

``dv/mutants/draw.py`` draws the lines once with ``shuf``. Its random source is
a byte stream hashed from a draw label, so the same label and the same RTL give
the same table. The script refuses to overwrite the table. To add a later draw,
run it with ``--add --label draw2``.

The candidate lines are the logic lines of every unit file. Comments,
declarations, blank lines, generated tables, table entries, generate-block
headers and lines with a trailing comment are skipped. So are the shared
primitives (``alp_clock_gate``, ``alp_coef_bank``, ``alp_sat_add``) and the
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
deskew (``alp_deskew``)                                                  2        2
sequencer (``alp_seq``, ``alp_seq_out``)                                 3        1
diagnostics (``alp_diag``)                                               1        3
cancellers (``alp_ec``, ``alp_next``, ``alp_canc_*``, ``alp_sum_tree``)  1        3
equalizers (``alp_ffe*``, ``alp_dfe*``)                                  1        3
converter control and timing (``alp_afe_*``, ``alp_timing*``)            2        1
registers (``alp_regs*``, ``alp_coef_ctl``)                              3        0
=======================================================================  =======  ========

The script fills the test column with the main test of each file. The column
was then set by hand to the unit test that exercises the line, before the
row's first run. A row that survived its first test names the test that was
added for it.

Running
-------

Run the mutants of some units, four at a time:

.. code-block:: sh

   python3 dv/mutants/run.py --units alp_tx,alp_deskew
   python3 dv/mutants/run.py --units 'alp_ffe*,alp_dfe*' --baseline

``--ids`` selects rows by id, and without ``--units`` or ``--ids`` every row
that is not pending runs. ``--baseline`` first runs each test once without a
mutant, because a kill means nothing if the test fails anyway. The copy holds
``rtl/``, ``dv/`` and ``sw/``. The runner checks the old text before it
changes the line. If the line has moved, the nearest line with the same text
is used, and if none is left, or two are equally near, the line is gone.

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

A build error, a line gone or a time-out is never counted as a kill. The log
of each mutant is ``build/mutants/<id>.log``. Two runs that select the same
mutant wait for each other, because they share its copy.

For an ``equivalent`` row, eqy reads the mutated file and the files of the
modules below it, with the original file in the gold design, and proves the
file's module with the ``sat`` strategy in one merged partition. The proof
uses the module's default parameters.

Continuous integration
----------------------

Each unit group joins CI in ``dv/tests/mutants.tests`` once its own tests pass.
The register rows (``alp_regs``, ``alp_regs_shadow``, ``alp_coef_ctl``) stay
pending until the register units land. The run times below were measured one
entry after the other, four mutants at a time.

==========================  ===============================================  ========
Entry                       Rows                                             Time (s)
==========================  ===============================================  ========
``mutants_tx_deskew``       m01 to m08                                       85
``mutants_seq_diag``        m09 to m16                                       50
``mutants_eq``              m21 to m24                                       35
``mutants_afe_timing``      m25 to m27                                       38
``mutants_canc``            m18 to m20, m31                                  53
``seq_slave_no_frame``      added sequencer test, with its build             17
``seq_slave_force_loaded``  added sequencer test                             0.1
==========================  ===============================================  ========

Results
-------

The table below gives the last run of every row, each test having first
passed without its mutant (``--baseline``). The rows of the register units
were run on the register file of the work tree, which was still changing.

======  =============  ========  ======================  =================
Mutant  Unit           Class     Test                    Outcome
======  =============  ========  ======================  =================
m01     alp_tx         control   tx_frame_flags          killed
m02     alp_tx         control   tx_frame_flags          killed
m03     alp_tx         datapath  tx_handshake_illegal    killed
m04     alp_tx         datapath  tx_frame_flags          killed
m05     alp_deskew     control   deskew_frames_flags     killed
m06     alp_deskew     control   deskew_timeout          killed
m07     alp_deskew     datapath  deskew_skew_limit       proved equivalent
m08     alp_deskew     datapath  deskew_order_max_skew   killed
m09     alp_seq        control   seq_link                killed
m10     alp_seq        control   seq_slave_force_loaded  killed
m11     alp_seq        control   seq_slave_no_frame      killed
m12     alp_seq        datapath  seq_timeout_w2          killed
m13     alp_diag       control   diag_unit_scan          killed
m14     alp_diag       datapath  diag_unit_energy        killed
m15     alp_diag       datapath  diag_unit_scan          killed
m16     alp_diag       datapath  diag_unit_energy        killed
m18     alp_sum_tree   datapath  canc_ec_frozen          killed
m19     alp_canc_core  datapath  canc_ec_frozen          killed
m20     alp_canc_lane  datapath  canc_ec_adapt           proved equivalent
m21     alp_dfe        control   eq_lanes                killed
m22     alp_ffe        datapath  eq_ffe_frozen           killed
m23     alp_dfe_core   datapath  eq_dfe_serial           killed
m24     alp_dfe_core   datapath  eq_dfe_serial           killed
m25     alp_timing     control   timing_search           killed
m26     alp_timing     control   timing_search           survived, waived
m27     alp_afe_agc    datapath  afe_agc_set             killed
m28     alp_regs       control   regs_header_g           killed
m29     alp_regs       control   regs_header_g           killed
m30     alp_regs       control   regs_apb_reset          killed
m31     alp_canc_lane  control   canc_ec_adapt           killed
======  =============  ========  ======================  =================

Of the 30 rows, 27 are killed, two are proved equivalent and one is waived.

* ``m10`` and ``m11`` survived ``seq_force`` and ``seq_ready_master_last``.
  Two sequencer tests were added for them in ``dv/mutants/tests/``.
  ``seq_slave_force_loaded`` forces a slave with preloaded coefficients into
  W1 and expects a deskew start there. ``seq_slave_no_frame`` lets the slave
  hear markers but never a valid frame and expects a W1 timeout without W2.
* ``m07`` takes the minimum of two lags with ``<=`` instead of ``<``, which
  gives the same value when the lags are equal.
* ``m20`` widens a sign extension that the assignment cuts back to the width
  of ``base``. The proof holds at the default parameters.
* ``m26`` changes the reset value of ``search_count_reg`` in ``alp_timing``.
  The value is never read, because ``search_start`` loads zero before the
  search leaves its idle state. eqy with the ``sat`` strategy leaves the
  partition of ``search_count_reg`` unproved, because it matches the two
  registers by name and their reset values differ, so the row is waived.
* ``m17`` left the table because its line in ``alp_next.v`` was removed. A
  later draw (``--add --label draw2 --share canc:1:0``) added ``m31`` in its
  place.
