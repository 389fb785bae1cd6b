Deskew
======

alp_deskew checks the training frames on every pair, measures how far each
pair lags the latest one, and delays every pair so that the four pairs leave it
aligned and paired as the far-end transmitter sent them. It also passes the
frame events and the far-end flags to the sequencer.

Ports
-----

=====================  =====  ===================================================
Port                   Dir    Use
=====================  =====  ===================================================
``dec_sym``            in     two decisions per pair from the slicers
``dec_soft``           in     two soft values per pair
``start``              in     pulse that clears the measurement and starts one
``rx_enable``          in     the sequencer lets data through to the PCS
``cfg_mode_100tx``     in     100BASE-TX receive (build T only)
``cfg_rx_pair``        in     the 100BASE-TX receive pair
``m_pcs_rx_symbol``    out    aligned decisions
``m_pcs_rx_soft``      out    aligned soft values
``m_pcs_rx_valid``     out    ``rx_enable`` and ``done``
``done``               out    offsets are set, held until ``start``
``fail_skew``          out    skew over 8 symbols, held until ``start``
``fail_timeout``       out    no valid frame on some pair in time, held likewise
``offset``             out    per pair lag behind the latest pair, 0 to 8 symbols
``pattern_ok``         out    per pair, the last frame was valid
``marker_seen``        out    pulse, a valid frame ended on some pair
``far_flags_valid``    out    pulse, a valid frame ended on pair A
``far_ready``          out    ready flag of the last valid frame on pair A
``far_short``          out    short-retrain flag of that frame
=====================  =====  ===================================================

Frame checker
-------------

Each pair runs the same checker on its own decisions, symbol by symbol, even
before ``start`` and in link. A marker event is four consecutive decisions +2,
-2, +2, -2. The checker counts the symbols since the last symbol of the last
accepted marker event (its position). A marker event whose last symbol falls
at position 1 or 2 overlaps the previous marker and is ignored, so flags that
happen to continue the marker do not move the frame. Every other marker event
is accepted and sets the position to 0.

An accepted marker event ends a valid frame when both of these hold:

- it comes exactly 256 symbols after the previous accepted marker event,
- the two symbols after that earlier marker were +2 or -2 and the next 250
  were -1, 0 or +1.

``pattern_ok[p]`` is set by a valid frame end and cleared by an accepted marker
event that does not end a valid frame, by the position passing 256, and by
``start``. ``marker_seen`` pulses for one clock when a valid frame ends on any
pair. Random data contains the marker now and then, but a data symbol is three
levels only 3 times in 5, so data passes for a valid frame with a probability
near 10^-55.

These outputs are registered, so ``pattern_ok``, ``marker_seen`` and the far
flags change one clock after the clock in which the last marker symbol is on
``dec_sym``.

On pair A, the two flag symbols of every frame are kept, and when that frame
ends valid ``far_flags_valid`` pulses for one clock while ``far_ready`` and
``far_short`` take the flags (+2 is 1). The two flag outputs hold until the next
valid frame on pair A and reset to 0.

Offset measurement
------------------

``start`` clears ``done``, ``fail_skew``, ``fail_timeout``, the timeout counter
and every ``pattern_ok`` bit, and starts a search. The three results are already
low in the clock in which ``start`` is high, so a sequencer that pulses
``start`` as it enters a waiting state never acts on the previous result. The search ends in the first
clock in which all four ``pattern_ok`` bits are high, or with ``fail_timeout``
after 16 frames (2048 clocks) without that.

In the clock in which the search ends, each pair's position *q_p* counts the
symbols since its last marker. The lag of pair *p* behind pair A is
*l_p = q_A - q_p* modulo 256, taken as a signed 8-bit value, and the latest pair
has the largest lag *l_max*. Then ``offset[p]`` is *l_max - l_p*, the number of
symbols by which pair *p* is delayed, and the skew is *l_max - l_min*. A skew
over 8 raises ``fail_skew``.

Two clocks after the search ends, ``offset`` takes its new value, and one clock
later ``done`` rises. After a skew failure the offsets keep their previous
values. They change at no other time, and they reset to 0.

Output and latency
------------------

Each pair keeps the last eight symbols of decisions and soft values. In clock
*t*, with *x[2t]* and *x[2t + 1]* the even and odd inputs of that clock and
*D* the pair's offset, the output register takes *x[2t - D]* as its even symbol
and *x[2t + 1 - D]* as its odd symbol, and holds them on the outputs in clock
*t + 1*. The latency is therefore 0 to 8 symbols (0 to 4 clocks) plus one
clock. A pair with an odd offset is re-paired across the clock boundary, so
every output clock carries the same two symbol times on all four pairs. Frame
symbol 0 leaves in the same slot on every pair, which is the even slot when the
marker of the latest pair began on an even input symbol and the odd slot
otherwise. While the offsets hold, every input symbol leaves exactly once and in
order. ``m_pcs_rx_valid`` is ``rx_enable`` and ``done``, and it is low while
``rst_n`` is low.

100BASE-TX mode
---------------

In build T with ``cfg_mode_100tx`` set, the decisions and soft values of pair
``cfg_rx_pair`` leave in the pair A slot with one clock of latency and the
other slots are zero. ``m_pcs_rx_valid`` then follows ``rx_enable`` alone. A
``start`` in this mode raises ``done`` four clocks later with every offset 0
and no search. The frame checker keeps running but sees no markers.

Verification
------------

The unit testbench ``dv/tests/unit/deskew/tb_alp_deskew.sv`` sends training
frames and data on the four pairs with its own delay per pair, predicts the
offsets and the common delay from those, and compares every output symbol and
soft value with the transmitted one. The bound checker
``dv/checkers/alp_deskew_check.sv`` keeps its own copy of the inputs and
asserts in every clock with ``done`` that each pair's output is its input at
the delay in force, and that the delays do not move while ``done`` is held.

======================  ============================================================  ===========================
Test                    What it runs                                                  Result
======================  ============================================================  ===========================
deskew_order_max_skew   all 24 arrival orders at a skew of 8 symbols, with ties and   offsets and every symbol
                        both parities                                                 match
deskew_skew_limit       skew of 9 symbols fails, skew of 8 passes                     as specified
deskew_timeout          no markers, one pair without markers, data with markers       ``fail_timeout`` after
                                                                                      2048 clocks, no
                                                                                      ``marker_seen``
deskew_frames_flags     far flags of every frame, a corrupted frame, data with        as specified
                        injected markers
deskew_long_no_loss     about 594,000 clocks of data with ``rx_enable`` toggling and  4,746,264 symbols match
                        a reset in mid-traffic
deskew_mode100          100BASE-TX pass-through in build T                            4,800 symbols match
deskew_formal_fifo      SymbiYosys k-induction (depth 12) of the FIFO property, the   proved
                        offset range and stable offsets, from any decisions
======================  ============================================================  ===========================
