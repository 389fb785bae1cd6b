Datapath timing and coefficient transfer
========================================

Every pair carries two symbols per clock, and every stage of the receive path
handles them as a pair (even, odd) in one clock. A packed bus of two samples
holds the even sample in its low half. A bus over the four pairs holds pair A in
its lowest slice, then B, C and D.

This page fixes the timing relations between units that the reference model and
the tests rely on. Each unit's own page gives its internal arithmetic.

Transmit symbol lines
---------------------

alp_tx keeps one symbol line per pair of ``ALP_LINE_SYMS`` (112) symbols.
Position 0 holds the newest symbol, which is the odd symbol of the newest clock,
and position *i* holds the symbol *i* symbols older. In a clock *t*, let
*s[n]* be the odd symbol whose tap-0 term of the shaping FIR is on
``afe_dac_code`` in that clock. With a bulk delay *b*, line position *i* then
holds *s[n - b - i]*.

The bulk delay is applied once, at the head of the lines, so it is the same for
every canceller. In cable diagnostic mode the line of the selected pair is fed
through the 48-symbol extension, which adds 48 symbols to every position of that
line.

Receive pipeline
----------------

Each pair slice runs the receive path in a fixed order, and every stage hands
the next one a pair of samples per clock.

=====================================  ========  ==========================================
Stage                                  Clocks    Output
=====================================  ========  ==========================================
alp_afe_ctl: input register, DC        3         ``ffe_x``, 10 bits, ADC LSB
removal, baseline wander, fine gain
alp_ffe                                3         ``y``, 14 bits, quarter slicer unit
alp_dfe: subtraction, DFE, slicer      3         ``dec_sym``, ``dec_soft``, ``eq_err``
alp_dfe: canceller error               4         ``canc_err``, 6 bits
=====================================  ========  ==========================================

The clocks of the last two rows are counted from the clock in which ``y`` and
the canceller estimates are on the inputs of alp_dfe. The slicer error
``eq_err`` goes to the FFE, the DFE, baseline-wander correction, timing
recovery and diagnostics, and ``canc_err`` goes to the echo and NEXT
cancellers of the same pair.

Canceller estimate alignment
----------------------------

A canceller computes its two outputs from the line as it stood ``ALP_CANC_LAT``
(2) clocks earlier. In clock *t*, with line contents *L* taken in clock
*t - 2*, the echo estimate is

.. math::

   \mathrm{est}_{even}(t) = \sum_{k=0}^{95} c_k L[k + 1], \qquad
   \mathrm{est}_{odd}(t) = \sum_{k=0}^{95} c_k L[k]

where *c_k* is the coefficient used by the filter for tap *k*. The NEXT
cancellers do the same over the other pairs' lines with 40 taps each. The
estimates and the used coefficients are in FFE output units of 1/16 slicer
unit (``ALP_CANC_FRAC`` is 4), and each estimate is a 16-bit saturated two's
complement value.

alp_dfe subtracts the estimates that are on its ``ec_est`` and ``next_est``
inputs in clock *t* from the FFE output that is on its ``y`` input in the same
clock. The FFE output of clock *t* comes from the ADC samples of clock
*t - 6*, so the echo arrives at the subtraction point six clocks (12 symbols)
later than at the FFE input. With the testbench's converter latency and a bulk
delay of 0, the hybrid echo through the FFE's newest tap reaches canceller tap
14. The register default of 14 moves it to tap 0.

The canceller error for the estimate that was on the DFE input in clock *t*
reaches the canceller's ``canc_err`` input in clock *t + 4*
(``ALP_CANC_ERR_LAT``). The update pairs it with the line symbol that was
used for that estimate's tap, so a canceller keeps its line positions for six
clocks beyond the estimate.

Update slots
------------

Every coefficient bank is split into four update groups by tap index modulo 4.
alp_coef_ctl keeps one free-running group counter, ``grp_phase``, which counts
0, 1, 2, 3 and repeats from the end of core reset. It sends the group of the
next clock (``grp_next``, 0 during core reset), and every canceller core, every
alp_ec and alp_next and every pair slice registers its own copy, so that no
single register drives the lanes and banks of all filters. In a clock where
``grp_phase`` is *g*, the lanes of every filter read group *g* (lane *l* serves
tap *4l + g*), compute the new values and load their write registers at the end
of the clock. The bank takes the write registers in the high phase of the next
clock, three clocks before group *g* is read again. The group gate enable for
group *g* is therefore raised in the clock in which the lanes compute.

In a slot, a lane loads one of these values, highest priority first:

1. the preload word, when the filter's ``op_sel`` and ``op_preload`` are high,
2. zero, when the filter's ``clear`` is high (the FFE loads ``cfg_init`` into
   its cursor tap ``cfg_cursor``, -(``cfg_init`` >>> 1) into the tap after the
   cursor if there is one, and zero elsewhere),
3. the adapted value, when ``adapt`` is high,
4. nothing: the group is not written.

The sequencer holds ``clear`` for at least four clocks, so every group is cleared
once.

Snapshot
--------

A snapshot of one filter runs for four consecutive clocks *t0* to *t0 + 3*, in
which alp_coef_ctl holds that filter's ``op_sel`` and ``op_snapshot`` high. For
each of these clocks *t0 + i* the filter presents, in clock *t0 + i + 1*, the
words of the group *g* that its lanes served in clock *t0 + i*, with
``cap_valid`` high and ``cap_group`` equal to *g*. Lane *l* drives bits
``[16l + 15 : 16l]`` with tap *4l + g*, sign-extended to 16 bits. A filter that is
not selected drives zero on all three outputs, so the buses of all filters are
combined by OR. ``cap_valid`` is therefore high in clocks *t0 + 1* to *t0 + 4*.

Which words a filter presents depends on its class, and the snapshot is
consistent at one clock in both cases, whatever the filter was doing. A
snapshot does not stop adaptation.

==================  ==========================================  =====================================
Filters             Words presented for clock *t0 + i*          Updates the snapshot holds
==================  ==========================================  =====================================
FFE and DFE         the values the lanes read from the bank     every update issued in a slot before
                    in clock *t0 + i*                           *t0*, none at or after *t0*
echo and NEXT       the lane write registers loaded at the end  every update issued in a slot before
cancellers          of clock *t0 + i*                           *t0 + 4*, none at or after *t0 + 4*
==================  ==========================================  =====================================

An FFE or DFE group is read exactly once in the four clocks, and its last write
was issued at least four clocks before its read.

A canceller lane loads its write register in every slot, with the preload word,
zero or the adapted value by the slot priority, and otherwise with the value it
read, unchanged. While the bank is held (``canc_off`` or reset) the lane also
loads the value it read. The write register of group *g* then holds the state
of that group including the update issued in its own slot *t0 + i*. The slots
*t0* to *t0 + 3* are the last slot of every group before *t0 + 4*, so the
snapshot needs no capture register of its own.

Preload
-------

A preload of one filter runs for four consecutive clocks in which alp_coef_ctl
holds that filter's ``op_sel`` and ``op_preload`` high. In each of these clocks
the shadow buffer presents on ``pre_data`` the words of group ``grp_phase``
(lane *l* carries word *4l + g*) and the filter loads them in place of its
update. The filter's own updates are suspended in those four clocks only. The
FFE and DFE saturate each 16-bit word to their coefficient width.

``pre_data`` comes straight from a register in the shadow buffer, which reads
the group of the next slot one clock ahead, so the lanes see no multiplexer
on it. Outside the four preload clocks it carries no meaning.

Filter index
------------

Software, the valid bits and ``op_sel`` use one index for all 24 banks.

======  ==============================================
Index   Bank
======  ==============================================
0-3     echo canceller of pair A to D
4-15    NEXT canceller 4 + 3p + k of pair p, where k counts the other pairs in ascending order
16-19   FFE of pair A to D
20-23   DFE of pair A to D
======  ==============================================
