Synthesis and layout
====================

The design is synthesized and timed whole by ``make synth`` and laid out unit
by unit by ``make pnr``. Both use the IHP SG13G2 standard cells of the PDK in
``$PDK_ROOT`` and the one constraint file ``syn/alp.sdc``.

Constraints
-----------

``syn/alp.sdc`` holds one clock, ``clk``, and separate maximum and minimum
delays on every other port. It has no timing exception.

=================================  =========================================
Constraint                         Value
=================================  =========================================
Clock period                       16 ns (62.5 MHz)
Setup uncertainty                  0.3625 ns, which is 0.3 ns for skew and
                                   jitter plus the 62.5 ps by which one
                                   step of phase code A can shorten a slave
                                   clock
Hold uncertainty                   0.3 ns
Input delay, maximum and minimum   4.8 ns and 0.8 ns (30% and 5% of the
                                   period) on every input but ``clk``
Output delay, maximum and minimum  4.8 ns and 0 ns on every output
=================================  =========================================

Synthesis
---------

``make synth`` synthesizes both builds with Yosys (``syn/synth.tcl``) on the
typical library. It keeps the hierarchy so that each unit reports its own
area, and checks the area of each unit against its budget. It then times build
G at the slow corner before placement with OpenSTA (``syn/sta_top.tcl``),
after buffering the high-fanout nets as placement would. Reports go to
``build/synth/``.

Layout
------

Build G has about 311,000 cells, and one pair slice alone about 67,000. Both
are past the 40,000 cells above which a layout may be made at reduced size or
unit by unit. ``make pnr`` lays out unit by unit, at full size and from the
same RTL. Each unit that ``alp_top`` and ``alp_pair_slice`` instantiate is
laid out once with its default parameters, which are those of build G. The six
units that build T changes through their ``BUILD_T`` parameter are laid out a
second time with it set to 1.

==============  ====================================================
Build           Units
==============  ====================================================
G               alp_tx, alp_afe_ctl, alp_ec, alp_next, alp_ffe,
                alp_dfe, alp_timing, alp_deskew, alp_seq, alp_diag,
                alp_coef_ctl, alp_regs
T               alp_tx, alp_afe_ctl, alp_dfe, alp_deskew, alp_seq,
                alp_regs
==============  ====================================================

Each layout runs the stock OpenROAD-flow-scripts (``$FLOW_HOME``, platform
``ihp-sg13g2``) from Verilog to GDS, with the one configuration
``syn/pnr/config.mk`` and with ``syn/alp.sdc``. A unit's ports take the port
delays of the chip. The configuration sets a few values for alp_tx,
alp_deskew and alp_regs alone; the table and the paragraphs below give them
and their reasons.

======================  ==================================================
Setting                 Value
======================  ==================================================
Synthesis               the flow's Yosys script through slang, with
                        ``ALP_SYNTH`` defined, ABC for area, Booth
                        multipliers and the default adders, flattened
Corners                 slow (1.08 V, 125 C) and fast (1.32 V, -40 C)
Core utilization        45% (35% in alp_tx), placement density 0.60
Pins                    on the top and bottom edges only, on Metal2 and
                        Metal4, and in alp_tx at least three tracks apart
Global routing          Metal2 to Metal5, with 50% of Metal2, 30% of
                        Metal3 and 10% of Metal4 and Metal5 held back
                        (``syn/pnr/fastroute.tcl``); in alp_tx the
                        platform's 5% on every layer
Timing repair           after the clock tree, setup to zero slack and hold
                        to a margin of 0.05 ns (0.15 ns in alp_tx,
                        alp_deskew and alp_regs), with no cap on
                        inserted buffers
                        (``syn/pnr/post_cts.tcl``)
Parasitics              OpenRCX with the platform's one rule set, after
                        routing, for both corners
======================  ==================================================

alp_tx brings about 1,500 port bits out of a core of about 12,000 cells. At
45% and with the hold buffers of its delay lines, global routing ended over
the capacity of Metal2 to Metal5 at its two pin edges, so its core is made
larger. At 35% it still did, where the pin placer had gathered the pins next
to the delay lines, so its pins are also kept three tracks apart, which
spreads them along both edges. Global routing then still ended with 93
overflows next to the edges, so alp_tx keeps the platform's derating, under
which it routes.

The pins stay off the left and right edges, because there the power ring
meets every row of the Metal1 rails through via stacks. With pins on those
edges the router left Metal3 spacing faults between the stacks and the pin
wires.

Global routing holds back more of Metal2 and Metal3 than the platform's 5%,
because these layers also carry the pin access of the cells. With the
platform's setting the global router left most wires on Metal2, and the
detailed router of alp_ec, alp_next and alp_ffe was still left with thousands
of Metal2 shorts and spacing faults after several passes.

The flow's own repair after the clock tree caps the inserted buffers at 20%
of the instances, so the hook replaces it. The symbol delay lines of alp_tx
and the alignment histories of alp_deskew are chains of flip-flops, and each
link needs a hold buffer against the 0.3 ns of hold uncertainty at the fast
corner. The repair after global routing keeps the flow's cap. Both repairs
work on estimated parasitics, and no repair follows detailed routing. In
alp_tx the hold slack of those chains fell by about 0.1 ns from the estimate to
the extracted parasitics, and in alp_regs that of its shadow registers by over
0.05 ns, so alp_tx, alp_deskew and alp_regs are repaired to the larger
margin. The margin only tells the repair how far to go, and the checks below
take the slack against zero.

Sign-off checks
---------------

When the flow has written its final database, ``syn/pnr/signoff.tcl`` loads it
in OpenROAD at both corners with the extracted parasitics and
``syn/alp.sdc``, and ``syn/pnr.py`` judges its report. A layout passes only if
every check passes. A check that does not report counts as failed.

===============================  ===============================================
Check                            Passes when
===============================  ===============================================
Flow                             every step of the flow completes
Routing                          every signal net with two or more pins has a
                                 routed wire, and no extracted net misses one
                                 of its pins
Router DRC                       the detailed router's final DRC report
                                 (``5_route_drc.rpt``) exists and is empty
Antennas                         ``check_antennas`` finds no violating net
Power grid                       ``check_power_grid`` finds every shape of
                                 ``VDD`` and of ``VSS`` connected
Constraints                      ``check_setup`` reports no port without a
                                 delay, no unconstrained endpoint, no
                                 register without a clock or with two, and no
                                 loop, and the SDC sets a maximum and a
                                 minimum delay on every input but the clock
                                 and on every output
Setup and hold                   the worst setup and the worst hold slack over
                                 every path group is zero or more at the slow
                                 and at the fast corner
Slew and capacitance             no pin exceeds a limit of the library at
                                 either corner
===============================  ===============================================

Running it
----------

``make pnr`` runs ``syn/pnr.py``, which runs ``PNR_JOBS`` layouts at once (4
by default) and gives each twice its share of the machine's cores as threads,
because many steps of the flow use one thread only. It starts the layouts in
the order of their processor time as last measured, longest first, so that
alp_tx_t, whose detailed routing takes hours, does not start last. It prints each layout's start and result as it goes, writes the
summary table to ``build/pnr/summary.txt`` and fails if any layout missed a
check. The table gives each layout's cells and standard-cell area (fill and
decap cells left out), the worst setup and hold slack at each corner in ns,
the worst setup slack into flip-flops and output ports alone at the slow
corner, and its run time in minutes from the flow's table of step times. It
lists each missed check under the layout's row. A latch input of a
coefficient bank that borrows time has a setup slack of exactly zero, so the
worst setup slack over every endpoint is often 0.000. Each layout has its own folder, ``build/pnr/<unit>_<build>/``, holding
the flow's ``logs/``, ``reports/`` and ``results/`` (the GDS is
``results/ihp-sg13g2/<unit>_<build>/base/6_final.gds``), the flow's output in
``flow.log`` and the sign-off report with the worst paths of both corners in
``signoff.log``.

The flow needs OpenROAD-flow-scripts in ``$FLOW_HOME``. The Makefile and the
script both default to ``/opt/orfs/flow``. To lay out some units only, or to
check finished layouts again, call the script yourself:

====================================================  ==========================================
Command                                               Does
====================================================  ==========================================
``build/venv/bin/python syn/pnr.py --units alp_seq``  lays out alp_seq of both builds
``--builds g``                                        takes build G only
``--jobs N``, ``--cores N``                           layouts at once, threads per layout
``--keep``                                            reuses the work folders, so that the flow
                                                      reruns only the steps that are out of date
                                                      (after a change of the configuration, all
                                                      steps from global routing on) and the
                                                      checks run again, with the flow's output in
                                                      ``flow_check.log``
``--check-only``                                      runs only the checks on the finished layouts
``--build-dir DIR``                                   puts the work folders in ``DIR``
====================================================  ==========================================

Results
-------

The table below is the summary of one plain ``make pnr`` on this revision,
run in a clean clone on 8 cores with its defaults (four layouts at once, four
threads each). Every layout ran from nothing, and all eighteen met every
check. The call took 4 hours 5 minutes of wall-clock time and exited with 0;
``make synth`` ran beside it for its first 27 minutes. Slacks are in ns, areas
are standard-cell areas without fill and decap cells, and the minutes are the
flow's own, summed over the steps of each layout.

.. list-table::
   :header-rows: 1

   * - Layout
     - Cells
     - Area (um^2)
     - Setup slow, every endpoint / flops and outputs
     - Hold slow
     - Setup fast
     - Hold fast
     - Minutes
     - Result
   * - alp_next_g
     - 33,448
     - 412,154
     - 0.000 / +0.932
     - +0.145
     - 0.000
     - +0.046
     - 103
     - met
   * - alp_ec_g
     - 28,436
     - 344,536
     - 0.000 / +1.080
     - +0.260
     - 0.000
     - +0.020
     - 95
     - met
   * - alp_ffe_g
     - 19,514
     - 212,047
     - 0.000 / +1.348
     - +0.245
     - 0.000
     - +0.016
     - 59
     - met
   * - alp_dfe_g
     - 10,530
     - 116,514
     - 0.000 / +3.888
     - +0.113
     - 0.000
     - +0.047
     - 41
     - met
   * - alp_regs_g
     - 18,656
     - 263,687
     - 0.000 / +0.112
     - +0.287
     - 0.000
     - +0.067
     - 70
     - met
   * - alp_diag_g
     - 10,644
     - 127,090
     - +3.129 / +3.129
     - +0.172
     - +4.823
     - +0.019
     - 26
     - met
   * - alp_tx_g
     - 14,387
     - 224,888
     - +2.464 / +2.464
     - +0.330
     - +4.558
     - +0.032
     - 64
     - met
   * - alp_timing_g
     - 8,211
     - 95,334
     - +1.420 / +1.420
     - +0.149
     - +6.941
     - +0.037
     - 19
     - met
   * - alp_seq_g
     - 8,356
     - 91,417
     - +1.229 / +1.229
     - +0.298
     - +4.190
     - +0.040
     - 27
     - met
   * - alp_afe_ctl_g
     - 5,633
     - 62,626
     - +3.098 / +3.098
     - +0.346
     - +5.542
     - +0.040
     - 12
     - met
   * - alp_deskew_g
     - 5,871
     - 82,849
     - +5.208 / +5.208
     - +0.219
     - +5.702
     - +0.070
     - 13
     - met
   * - alp_coef_ctl_g
     - 662
     - 7,913
     - +5.608 / +5.608
     - +0.400
     - +5.857
     - +0.048
     - 3
     - met
   * - alp_dfe_t
     - 10,537
     - 116,751
     - 0.000 / +4.142
     - +0.107
     - 0.000
     - +0.011
     - 29
     - met
   * - alp_regs_t
     - 18,735
     - 264,490
     - 0.000 / +0.098
     - +0.255
     - 0.000
     - +0.106
     - 58
     - met
   * - alp_tx_t
     - 14,367
     - 224,537
     - +2.584 / +2.584
     - +0.279
     - +4.588
     - +0.040
     - 155
     - met
   * - alp_seq_t
     - 8,445
     - 92,052
     - +1.650 / +1.650
     - +0.292
     - +4.281
     - +0.042
     - 22
     - met
   * - alp_afe_ctl_t
     - 5,820
     - 64,408
     - +3.719 / +3.719
     - +0.317
     - +5.529
     - +0.031
     - 15
     - met
   * - alp_deskew_t
     - 6,069
     - 83,956
     - +4.634 / +4.634
     - +0.212
     - +5.648
     - +0.073
     - 12
     - met

alp_tx_t takes the longest: its detailed router runs 26 passes in all, with
two rounds of antenna repair between them.
To fit alp_next into one clock in layout, its three cancellers are added after
their own sum registers, which costs 0.011 mm^2 over the four pairs.

Limits of the unit-by-unit layout
---------------------------------

Every unit is held to the chip's port delays at every port, and the two sides
of a unit boundary do not add up to one clock. A driving unit may deliver an
output as late as 10.84 ns into the clock, while the unit that receives it
counts on 4.8 ns. A path that crosses units is timed whole only by
``make synth``, at the slow corner and before placement. Hold across a unit
boundary is checked nowhere in full, because each receiving unit counts on the
minimum input delay of 0.8 ns, and a driving unit promises only the 0 ns of
the minimum output delay. The glue logic of ``alp_pair_slice`` and
``alp_top`` (the preset selection and the capture and saturation buses, about
0.03 mm^2 in all) is not laid out on its own. The known issues list all three.
