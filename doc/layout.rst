Synthesis and layout
====================

The design is synthesized and timed whole, and laid out unit by unit. Both
use the IHP SG13G2 standard cells of the PDK in ``$PDK_ROOT`` and the one
constraint file ``syn/alp.sdc``.

Constraints
-----------

``syn/alp.sdc`` holds one clock, ``clk``, at 16 ns. Every port but the clock
has separate maximum and minimum delays.

=================================  =====================================
Constraint                         Value
=================================  =====================================
Clock period                       16 ns (62.5 MHz)
Setup uncertainty                  0.3625 ns: 0.3 ns for skew and jitter
                                   plus the 62.5 ps by which a forward
                                   step of phase code A shortens a slave
                                   clock
Hold uncertainty                   0.3 ns
Input delay, maximum and minimum   4.8 ns and 0.8 ns (30% and 5% of the
                                   period) on every input but ``clk``
Output delay, maximum and minimum  4.8 ns and 0 ns on every output
=================================  =====================================

There is no timing exception.

Synthesis
---------

``make synth`` synthesizes both builds with Yosys (``syn/synth.tcl``) on the
typical library, keeps the hierarchy so that each unit reports its own area,
and checks the area per unit against the budget of the architecture. It then
times build G at the slow corner before placement with OpenSTA
(``syn/sta_top.tcl``). High-fanout nets are buffered first, as placement
would buffer them. Reports go to ``build/synth/``.

Layout
------

Build G has about 311,000 cells, and one pair slice alone about 67,000, which
is past the 40,000 cells at which the requirements allow a reduced layout. So
``make pnr`` lays out the design unit by unit, at full size, from the same RTL.
Every unit of the architecture's unit table is laid out once, with its default
parameters (pair A where a unit has a pair parameter). The six units that
build T changes through their ``BUILD_T`` parameter are laid out a second
time with it set.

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
``ihp-sg13g2``) from Verilog to GDS, from the one configuration
``syn/pnr/config.mk`` and from ``syn/alp.sdc``. The unit's ports take the
port delays of the chip, so each unit is held to the same budget at every
port.

======================  ==================================================
Setting                 Value
======================  ==================================================
Synthesis               Yosys through slang with ``ALP_SYNTH`` defined, as
                        in ``make synth``: ABC for area, Booth multipliers
                        and the default adders
Corners                 slow (1.08 V, 125 C) and fast (1.32 V, -40 C)
Core utilization        45%, placement density 0.60
Pins                    on the top and bottom edges only, on Metal2 and
                        Metal4, because the ring's via stacks to the rails
                        on the left and right edges left spacing faults with
                        pin wires on Metal3
Hold repair             after the clock tree, to a margin of 0.05 ns, with no
                        cap on the buffers inserted (``syn/pnr/post_cts.tcl``)
Parasitics              OpenRCX with the platform's rules, after routing
======================  ==================================================

Hold repair runs in a hook of the flow because the flow caps the buffers of one
repair at 20% of the instances. The symbol delay lines of alp_tx and the
alignment histories of alp_deskew are chains of flip-flops, and each link of a
chain needs a hold buffer against the hold uncertainty of 0.3 ns at the fast
corner. The margin only tells the repair how far to go. The checks below take
the slack against zero.

Sign-off checks
---------------

When the flow has written its final database, ``syn/pnr/signoff.tcl`` loads it
in OpenROAD at both corners with the extracted parasitics and the project's
SDC, and ``syn/pnr.py`` reads its report. A layout passes only if every check
passes. A check that does not report fails.

===============================  ===============================================
Check                            Passes when
===============================  ===============================================
Flow                             every step of the flow completes
Routing                          every signal net with two or more pins has a
                                 routed wire
Router DRC                       the detailed router's DRC report exists and
                                 is empty
Antennas                         ``check_antennas`` finds no violating net
Constraints                      ``check_setup`` reports no port without a
                                 delay, no unconstrained endpoint, no
                                 unclocked register and no loop, and the SDC
                                 sets a maximum and a minimum delay on every
                                 input but the clock and on every output
Setup and hold                   the worst setup and hold slack is zero or more
                                 at the slow and at the fast corner
Slew and capacitance             no pin exceeds a limit of the library at
                                 either corner
===============================  ===============================================

Running it
----------

``make pnr`` runs ``syn/pnr.py``, which runs ``PNR_JOBS`` layouts at once
(4 by default) and shares the machine's cores among them, largest unit first.
It prints each layout's start and result as it goes, writes a summary table to
``build/pnr/summary.txt`` and fails if any layout misses a check. Each layout
has its own folder, ``build/pnr/<unit>_<build>/``, with the flow's logs,
reports and results and the sign-off log ``signoff.log``. The flow needs
OpenROAD-flow-scripts in ``$FLOW_HOME`` (``/opt/orfs/flow`` by default).

To lay out some units only, call the script yourself, for example
``build/venv/bin/python syn/pnr.py --units alp_seq alp_tx --builds g``.

Limits of the unit-by-unit layout
---------------------------------

A path that crosses units is timed in each unit against the port delays of
the SDC, and is timed whole only by ``make synth``, before placement. The
glue logic of ``alp_pair_slice`` and ``alp_top`` (the preset selection, the
capture and saturation buses, about 0.03 mm^2 in all) is not laid out on its
own. The known issues list both.
