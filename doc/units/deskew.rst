Deskew
======

alp_deskew checks the training frames on every pair, measures how far each
pair lags the latest one, and delays every pair so that the four pairs leave it
aligned and paired as the far-end transmitter sent them. A pair received
inverted, which is normal on a cable, is found from the sign of its training
frames and leaves negated, so the PCS sees every pair in the far end's sign.
The equalizers, cancellers and timing loop of that pair run on the received
sign and are not changed. It also passes the
frame events and the far-end flags to the sequencer, and tells each pair's
slicer when the far end's data begins.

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
``cfg_loopback``       in     near-end loopback, offsets held at 0
``m_pcs_rx_symbol``    out    aligned decisions
``m_pcs_rx_soft``      out    aligned soft values
``m_pcs_rx_valid``     out    ``rx_enable`` and ``done`` (or the mode bits)
``done``               out    offsets are set, held until ``start``
``fail_skew``          out    skew over 8 symbols, held until ``start``
``fail_timeout``       out    no valid frame on some pair in time, held likewise
``offset``             out    per pair lag behind the latest pair, 0 to 8 symbols
``pattern_ok``         out    per pair, the last frame was valid
``inverted``           out    per pair, the frames arrived negated and the output
                              of the pair is negated, set with ``offset``
``marker_seen``        out    pulse, a valid frame ended on some pair
``far_flags_valid``    out    pulse, a valid frame ended on pair A
``far_ready``          out    ready flag of the last valid frame on pair A
``far_short``          out    short-retrain flag of that frame
``far_eot``            out    pulse with ``far_flags_valid`` when that frame's
                              end-of-training flag is set
``rx_five_level``      out    per pair, two bits (even low) that tell alp_dfe to
                              slice at five levels
=====================  =====  ===================================================

Frame checker
-------------

Each pair runs the same checker on its own decisions, symbol by symbol, even
before ``start`` and in link. A marker event is six consecutive decisions +2,
-2, +2, -2, -2, +2 (a positive marker) or their negation -2, +2, -2, +2, +2,
-2 (a negative marker). The frame layout is the one of the transmitter page:
the marker in symbols 0 to 5, the ready, short-retrain and end-of-training
flags as balanced pairs in symbols 6 to 11, and the PRBS pattern in symbols 12
to 255.

Every frame has the sign of the marker that started it. The checker reads the
flags of a negative frame negated, so -2 +2 is a set flag there, and only a
marker of the frame's own sign confirms it. The levels of the PRBS part and the
balance of the flags do not depend on the sign.

The checker is in one of three states.

- Hunting. It counts nothing and waits for a marker event of either sign,
  which starts an unconfirmed frame of that sign with the marker's last
  symbol at frame position 5.
- Unconfirmed frame. The position counts modulo 256. A marker event of the
  frame's sign whose last symbol falls at position 5, where the previous frame
  predicts it, confirms the new frame. A marker event ending at positions 6 to
  16 overlaps the header and is ignored. Any other marker event, of either
  sign, restarts the unconfirmed frame at that marker with its sign, because
  the PRBS pattern contains either marker now and then (each about once in 17
  frames) and the real marker must win.
- Confirmed frame. Marker events away from position 5 are ignored.

In both tracking states, a position 5 without a marker event of the frame's
sign sends the checker back to hunting, so a lost or moved frame costs one
frame before the search starts again. A marker of the other sign at that
position is taken at once as the hunting checker would take it.

A confirmed frame is valid when each flag is a balanced pair (+2 -2 or -2 +2)
and every symbol from 12 to 255 is -2, 0 or +2. The frame ends with its
symbol 255, so the result is known without the next marker, and that holds
for the end-of-training frame, which data follows. A random data symbol is one
of the three training levels only 3 times in 5, so data passes for a valid
frame with a probability near 10^-54. A frame that the far end cuts short by
silence, or by data in its last few symbols, still ends valid when the symbols
after the cut are training levels. The transmitter switches to data only at a
frame end, so this happens only on a restart of the far end.

``pattern_ok[p]`` is set at the end of a valid frame, cleared at the end of an
invalid confirmed frame, and cleared whenever the checker leaves the confirmed
state and by ``start``. ``marker_seen`` pulses for one clock when a valid frame
ends on any pair. On pair A, ``far_flags_valid`` pulses with it while
``far_ready`` and ``far_short`` take the frame's flags (+2 -2 is 1 in a
positive frame, -2 +2 in a negative one), and
``far_eot`` pulses if the frame's end-of-training flag is set. The two flag
outputs hold until the next valid frame on pair A and reset to 0. Each of
these outputs changes one clock after the clock in which symbol 255 of the
frame is on ``dec_sym``.

After ``start`` or a reset, a pair takes its first marker as unconfirmed, so
it reports its first valid frame at the end of the next frame, about 500
symbols after that first marker.

Five-level slicing
------------------

``rx_five_level`` bit 2p applies to the even and bit 2p + 1 to the odd symbol
of pair *p* whose FFE output is on the DFE input in the same clock. alp_deskew
raises a pair's bits from the first symbol after an end-of-training frame on
that pair, and they stay set until ``start`` or the core reset clears them.

A decision reaches ``dec_sym`` ``ALP_DFE_LAT`` (3) clocks after its FFE output
was on the DFE input, and there is no register between alp_dfe and alp_deskew,
so the bits are set six symbols ahead of the frame end as the checker sees it.
When the checker has taken frame position *q* as the odd symbol of clock *t*,
the DFE input of clock *t + 1* holds frame positions *q + 7* and *q + 8*. The
pair is armed while it checks a confirmed frame whose end-of-training flag was
set and whose symbols have all been legal so far. An armed pair sets its odd
bit for clock *t + 1* once *q* reaches 248 and its even bit once *q* reaches
249. A frame whose symbol 255 falls in an even slot at the DFE input therefore
sets the odd bit one clock ahead of the even bit. The last seven symbols of
the end-of-training frame are not checked before the bits rise.

Every pair finds its own frame end, so the bits rise on each pair at its own
skew, before the FIFO aligns the pairs. Note that ``start`` clears the bits,
so a ``start`` after the far end's end-of-training frame returns every slicer
to three levels until the next training.
Offset measurement
------------------

``start`` clears ``done``, ``fail_skew``, ``fail_timeout``, the timeout counter
and every ``pattern_ok`` bit, and starts a search. The three results are already
low in the clock in which ``start`` is high, so a sequencer that pulses
``start`` as it enters a waiting state never acts on the previous result. The search ends in the first
clock in which all four ``pattern_ok`` bits are high, or with ``fail_timeout``
after 16 frames (2048 clocks) without that.

In the clock in which the search ends, each pair's position *q_p* is the frame
position of its last checked symbol. The lag of pair *p* behind pair A is
*l_p = q_A - q_p* modulo 256, taken as a signed 8-bit value, and the latest pair
has the largest lag *l_max*. Then ``offset[p]`` is *l_max - l_p*, the number of
symbols by which pair *p* is delayed, and the skew is *l_max - l_min*. A skew
over 8 raises ``fail_skew``.

Two clocks after the search ends, ``offset`` takes its new value, and one clock
later ``done`` rises. After a skew failure the offsets keep their previous
values. They change at no other time, and they reset to 0.

The sign of each pair is decided with its offset. In the clock in which the
search ends, every pair tracks a confirmed frame, and ``inverted[p]`` is set
two clocks later, together with ``offset``, when that frame of pair *p* is
negative. The bits then hold until the next ``start``, the core reset or
``cfg_loopback``, each of which clears them in its clock. A skew failure
leaves them cleared. Every training and every retrain begins its searches with
``start``, so a pair whose sign changes between trainings is decided afresh. The bits read as
PAIR_STATUS.INVERTED.

A bit gives the sign of the pair's decisions, not of the cable alone. With
the positive cursor preset of FFE_INIT the FFE of a crossed pair trains as on
an upright one, so the bit is the sign of the cable pair. A negative preset
makes every pair decide in the other sign and flips every bit.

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

A pair whose ``inverted`` bit is set in clock *t* leaves negated from the
output register of that clock. Its decisions are negated in two's complement,
which is exact for the -2 to +2 that the slicer delivers, and its soft values
are negated with -128 saturating to +127. The bit does not move while ``done``
is high, so the sign, like the offset, is fixed for the whole link.

100BASE-TX mode
---------------

In build T with ``cfg_mode_100tx`` set, the decisions and soft values of pair
``cfg_rx_pair`` leave in the pair A slot with one clock of latency and the
other slots are zero. Each decision is shifted right by one bit, so the
three-level decisions -2, 0 and +2 leave as -1, 0 and +1, the symbol values of
100BASE-TX. The soft values are passed unchanged, and no sign is applied,
because MLT-3 is decoded from its transitions. A search in this mode leaves
every ``inverted`` bit at 0. ``m_pcs_rx_valid`` then follows ``rx_enable`` alone. A
``start`` in this mode raises ``done`` four clocks later with every offset 0
and no search. The frame checker keeps running but sees no markers.

Loopback
--------

With ``cfg_loopback`` set, the decisions come from the own transmitter and no
training frame arrives, so no search can end. The ``inverted`` bits are
cleared and the offsets are held at 0,
which gives the one clock of latency of an offset of 0 on every pair, and
``m_pcs_rx_valid`` follows ``rx_enable`` alone. Outside 100BASE-TX mode the
first clock of ``rx_enable`` with ``cfg_loopback`` set raises every
``rx_five_level`` bit from the next clock on, and the bits stay set until
``start`` or the core reset clears them, as after an end-of-training frame.
``done`` keeps its meaning and rises only after a search.

Verification
------------

The unit testbench ``dv/tests/unit/deskew/tb_alp_deskew.sv`` sends training
frames and data on the four pairs with its own delay per pair, predicts the
offsets and the common delay from those, and compares every output symbol and
soft value with the transmitted one. It checks the far flags of every frame
against the flags it sent, and the five-level bits of every clock against the
first data symbol, the pair's delay and ``ALP_DFE_LAT``. It can negate any
pair's decisions on their way in, as an inverted cable pair does, and then
expects the transmitted decisions and the negated soft values at the output. The chain testbench
``dv/tests/unit/deskew/tb_txdsk_chain.sv`` feeds the symbols of alp_tx into
alp_deskew through a delay per pair and checks the same bits against the clock
in which the transmitter switches to data. The bound checker
``dv/checkers/alp_deskew_check.sv`` keeps its own copy of the inputs and
asserts in every clock with ``done`` outside 100BASE-TX mode that each pair's
output is its input at the delay in force, negated as its ``inverted`` bit
says, except in the first clock after the mode is cleared, whose output was
still loaded in 100BASE-TX mode. It asserts that the delays and the bits do
not move while ``done`` is held outside loopback, that ``start``, the core
reset and ``cfg_loopback`` clear the bits, and that the core reset and
``cfg_loopback`` hold the delays at 0. It
also asserts that ``far_eot`` comes only with ``far_flags_valid``, that the
five-level bits clear after a reset or ``start``, fall at no other time, and
that an even bit is never set without its odd bit.

At the top level, the back-to-back link tests read PAIR_STATUS.INVERTED of
both ends once the link is up and compare it with the crossed pairs of the
channel case. On ``long_100m_inv`` pair C is crossed
(``top_b2b_long_100m_inv``, ``top_b2b_long_100m_inv_p200``), and on the other
cases none is.

======================  ============================================================  ===========================
Test                    What it runs                                                  Result
======================  ============================================================  ===========================
deskew_order_max_skew   all 24 arrival orders at a skew of 8 symbols, with ties and   offsets and every symbol
                        both parities                                                 match
deskew_skew_limit       skew of 9 symbols fails, skew of 8 passes                     as specified
deskew_timeout          no markers, one pair without markers, data with markers       ``fail_timeout`` after
                                                                                      2048 clocks, no
                                                                                      ``marker_seen``
deskew_frames_flags     far flags of every frame with random ready, short and         as specified
                        end-of-training flags, a corrupted frame, data with
                        injected markers
deskew_long_no_loss     about 598,000 clocks of data with ``rx_enable`` toggling and  4,781,352 symbols match
                        a reset in mid-traffic
deskew_five_level       every skew from 0 to 8 symbols, three random arrival orders   every bit of every clock
                        each, end-of-training frame then data, bits dropped by        matches, 108 rises
                        ``start`` or reset
deskew_tx_chain         alp_tx into alp_deskew through per-pair delays, 18 link       far flags, 18 ``far_eot``
                        starts in both roles at skews 0 to 8, end-of-training frame   pulses, every five-level
                        then PCS data                                                 bit matches
deskew_mode100          100BASE-TX pass-through in build T                            4,800 symbols match
deskew_polarity         24 trainings with pairs received inverted: none, each pair    signs, offsets, far flags,
                        alone, all, A and C, then random signs, so that pairs change  451,048 symbols, 96
                        sign between trainings, each with the end-of-training frame,  five-level rises and 686
                        data and a restart by ``start`` or reset                      soft values of -128 match
deskew_formal_fifo      SymbiYosys k-induction (depth 12) of the FIFO property with   proved
                        each pair in its sign, the offset range, stable offsets and
                        signs, and of the five-level bits and the signs clearing on
                        restart with no even bit before its odd bit, from any
                        decisions
======================  ============================================================  ===========================
