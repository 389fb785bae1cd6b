Interface and registers
=======================

Alphard-PHY is one module, ``alp_top``, on one clock. It connects to the
analog front end of four pairs, to the PCS on the transmit and receive side,
and to software through a 32-bit APB3 slave. This page gives everything that
is seen at those ports: the signals and their timing, what each reset does,
the register map, the interrupt, and the coefficient snapshot and preload.
The arithmetic inside each unit is given on that unit's own page.

Clock and resets
----------------

Every port is synchronous to the rising edge of ``clk`` (62.5 MHz). Every
input is sampled at the rising edge and every output changes only after a
rising edge. There is no clock-domain crossing.

The two resets are synchronous and active low. A reset takes effect at the
first rising edge at which it is sampled low, and it ends at the first rising
edge at which it is sampled high. A reset of either domain alone needs only
one clock. At power-up you must hold both resets low together, because
nothing in the design relies on initial values. Whenever both are low
together, hold them for at least three clocks, because that reset sets the
phase codes to 0 at once (see `Analog front end`_).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Reset
     - Effect while it is low
   * - ``core_rst_n``
     - The datapath, the sequencer, the adaptive state and the coefficient
       operation control return to idle. The register file keeps its values.
       ``s_pcs_tx_ready``, ``m_pcs_rx_valid`` and ``link_up`` are low, the DAC
       codes are zero and the PGA codes are 16. Each phase code walks forward
       one step per clock to 0 from the first reset edge on, and the walk goes
       on after the reset ends. Every bank valid bit is cleared. APB accesses
       that need the core answer PSLVERR and have no effect. Other registers
       work normally.
   * - ``apb_rst_n``
     - Every register returns to its reset value, ``irq`` is low and
       ``s_apb_pready`` is low. Link enable returns to 0, so a running link
       goes down and the core returns to idle through the sequencer's normal
       path. Every bank valid bit is cleared, so the next training is a full
       one even with CTRL.RETRAIN_HELD set. The core is not reset.
   * - Both together
     - Both effects above, except that every phase code is 0 from the first
       reset edge on.

Either reset stops a running snapshot, preload or diagnostic scan, as
described in `Resets during an operation`_.

Ports
-----

A bus over the four pairs holds pair A in its lowest slice, then B, C and D.
Within a pair, a bus of two symbols or samples holds the even (older) one in
its low half.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 16 48

   * - Port
     - Dir
     - Width
     - Reset value
     - Meaning
   * - ``clk``
     - in
     - 1
     -
     - Clock, 62.5 MHz.
   * - ``core_rst_n``
     - in
     - 1
     -
     - Core reset, synchronous, active low.
   * - ``apb_rst_n``
     - in
     - 1
     -
     - Register file reset, synchronous, active low.
   * - ``afe_adc_sample``
     - in
     - 80
     -
     - Two 10-bit ADC samples per pair, two's complement. -512 and +511 mean
       clipped.
   * - ``afe_dac_code``
     - out
     - 64
     - 0
     - Two 8-bit DAC codes per pair, two's complement.
   * - ``afe_pga_code``
     - out
     - 20
     - 16 per pair
     - PGA gain code per pair, 0 to 31. The gain of code *c* is
       2^((c - 16) / 8).
   * - ``afe_phase_code``
     - out
     - 28
     - 0 per pair
     - Interpolator phase code per pair, 0 to 127, in steps of 1/128 symbol.
   * - ``s_pcs_tx_symbol``
     - in
     - 24
     -
     - Two 3-bit PAM-5 symbols per pair, two's complement -2 to +2.
   * - ``s_pcs_tx_valid``
     - in
     - 1
     -
     - The PCS offers a symbol pair on every pair.
   * - ``s_pcs_tx_ready``
     - out
     - 1
     - 0
     - The transmitter takes PCS symbols.
   * - ``m_pcs_rx_symbol``
     - out
     - 24
     -
     - Two sliced 3-bit symbols per pair, deskewed.
   * - ``m_pcs_rx_soft``
     - out
     - 64
     -
     - Two 8-bit soft values per pair, two's complement, one level step is 32.
   * - ``m_pcs_rx_valid``
     - out
     - 1
     - 0
     - The receive symbols and soft values are valid.
   * - ``link_up``
     - out
     - 1
     - 0
     - The sequencer is in link.
   * - ``s_apb_paddr``
     - in
     - 12
     -
     - APB byte address.
   * - ``s_apb_psel``
     - in
     - 1
     -
     - APB select.
   * - ``s_apb_penable``
     - in
     - 1
     -
     - APB enable, high in the access phase.
   * - ``s_apb_pwrite``
     - in
     - 1
     -
     - APB write.
   * - ``s_apb_pwdata``
     - in
     - 32
     -
     - APB write data.
   * - ``s_apb_prdata``
     - out
     - 32
     - 0
     - APB read data.
   * - ``s_apb_pready``
     - out
     - 1
     - 0
     - APB ready.
   * - ``s_apb_pslverr``
     - out
     - 1
     - 0
     - APB error response.
   * - ``irq``
     - out
     - 1
     - 0
     - Interrupt, active high, level.

The parameter ``BUILD_T`` selects the build. It is 0 for build G and 1 for
build T, which adds the 100BASE-TX receive mode.

Analog front end
~~~~~~~~~~~~~~~~

The AFE delivers two ADC samples per pair in every clock and takes two DAC
codes per pair in every clock. There is no handshake. The PGA and phase codes
are levels that the AFE applies as soon as they change, and they can change in
any clock. Every phase code moves by at most one step per clock and wraps
between 127 and 0. A core reset walks each code forward to 0, one step per
clock from the first reset edge on, so a code reaches 0 within 127 clocks of
that edge, also after a reset of one clock. In slave role a forward step of
code A lengthens one clock by 1/256 of its period and a backward step
shortens one, so a core reset shortens no clock. Only a reset with both resets
low sets every code to 0 at once. Code A can then jump by up to 64 steps,
which changes the clock that starts at the second edge of that reset by up to
a quarter period (4 ns). A reset of three clocks or more holds every control
register at its reset value to the end of that clock, so no clock in which
the design runs changes by more than one step. The latency from
``afe_adc_sample`` to the subtraction point and the alignment of the canceller
estimates are given in *Datapath timing and coefficient transfer*. The shaping
FIR from symbols to DAC codes is given in *Transmitter*.

PCS transmit
~~~~~~~~~~~~

A symbol pair is taken from every pair in a clock in which both
``s_pcs_tx_valid`` and ``s_pcs_tx_ready`` are high. In a clock in which ready
is high and valid is low, the transmitter sends symbol 0 on every pair. The PCS
may change its symbols and its valid in any clock, because nothing is held
for it, and you must not make valid depend on ready in the same clock.

``s_pcs_tx_ready`` is high only while the sequencer sends PCS data and
``core_rst_n`` is high. The sequencer sends PCS data in link, and in
100BASE-TX mode also before it (see CTRL.ROLE_MASTER), while ``link_up`` is
still low. It can fall in any clock, for
example when the link drops. An illegal code (-4, -3 or +3) is sent as 0 and
counted in the ILLEGAL register. In 100BASE-TX mode (build T) only the pair A
symbols are taken, and they are sent on pair A while pairs B to D are silent.

PCS receive
~~~~~~~~~~~

The receive side has no backpressure. In every clock in which
``m_pcs_rx_valid`` is high, the PCS must take the symbols and soft values of
all four pairs, deskewed into one (even, odd) pair per clock. While valid is
low, the symbol and soft outputs carry no meaning. Valid goes high once the
sequencer enables the receive output after deskew, and it falls with link
loss, with link enable cleared and with ``core_rst_n``.

A pair received inverted is normal on a cable. The receiver takes each pair's
sign from the marker of its training frames when the last deskew search of a
training ends, and reports it in PAIR_STATUS.INVERTED. Every retrain decides
it again. The symbols and soft values of an inverted pair leave negated, so the
PCS sees every pair in the far end's sign. A soft value of -128 leaves as +127.
The equalizers, cancellers and timing loop work on the received sign and are
not changed by it. The bit is the sign of the pair's decisions, which is the
sign of the cable pair while FFE_INIT.INIT is positive. With a negative INIT
every pair decides in the other sign and every bit reads the opposite.

``link_up`` is high while the sequencer is in link, which in gigabit mode is
also when ``s_pcs_tx_ready`` is high. It reads as STATUS.LINK_UP, and its
edges set IRQ_STATUS.LINK_UP and IRQ_STATUS.LINK_DOWN.

In 100BASE-TX mode (build T) the symbols and soft values of the receive pair
selected by CTRL.RX_PAIR leave in the pair A slice of the buses, and the other
slices carry no meaning. The symbols take the values -1 to +1, which are the
three-level decisions -2, 0 and +2 of *Equalizers* halved, and the soft values
keep the slicer scale.

APB
~~~

The APB port is an AMBA APB3 slave with zero wait states. The register file
decides every access at the rising edge that ends its setup phase, in which
``psel`` is high and ``penable`` low. At that edge it performs the write or the
side effect of a read, captures the read data and decides the error response.
``s_apb_prdata``, ``s_apb_pready`` and ``s_apb_pslverr`` are registered and
valid in the access phase that follows, which therefore completes in one
clock.

If an access phase arrives without a decided setup phase, which happens when
the setup phase fell in a clock with ``apb_rst_n`` low, the access is decided
in that clock and completes with one wait state. ``s_apb_pready`` is low
from the first rising edge at which ``apb_rst_n`` is sampled low until the
reset ends, so no access completes during the APB reset, and an access phase
in the clock in which ``apb_rst_n`` is first driven low still completes. An
access whose setup phase is in the first clock after the APB reset is decided
normally.

Only aligned 32-bit accesses exist. An address that is not listed in the
register map, including one with ``paddr[1:0]`` not zero, answers PSLVERR.
Every access that answers PSLVERR has no effect at all, and a read that
answers PSLVERR returns 0.

Register access types
---------------------

===========  ==============================================================
Access       Behaviour
===========  ==============================================================
RW           Read and write.
RO           Read only. A write completes without error and is ignored.
W1C          Write 1 to a bit to clear it. Writing 0 has no effect.
W1P          Write 1 to produce a one-clock pulse. Reads return 0.
WC           Any write clears the field, whatever the data.
===========  ==============================================================

Bits that no field occupies read 0 and ignore writes. When a hardware event
sets a W1C bit in the same clock in which your write clears it, the bit stays
set, so no event is lost. When a counter increments in the same clock in which
your write clears it, the counter holds that clock's increment.

Register map
------------

All registers are 32 bits wide at 12-bit byte addresses. The reset values
below are those of ``apb_rst_n``. The C header ``sw/alp_regs.h`` holds the same
addresses, field positions and reset values.

=======  ================  ==============================================
Offset   Register          Contents
=======  ================  ==============================================
0x000    ID                identification
0x004    BUILD             build and map version
0x010    CTRL              link, role, retrain, mode, loopback
0x014    TX_CTRL           pattern, silence, bulk delay, extension
0x018    TX_PATTERN        fixed pattern
0x01C    TX_SHAPE          shaping FIR taps
0x040    T_QUIET           quiet time
0x044    T_W1              window W1
0x048    T_W2              window W2
0x04C    T_W2SUB           W2 gain sub-window
0x050    T_W3              window W3
0x054    T_W4              window W4
0x058    T_READY           ready handshake timeout
0x060    SEQ_THRESH        flag filter, K, MSE windows, marker quiet
0x064    MSE_THRESH        link monitor MSE threshold
0x068    ENERGY_THRESH     energy detect thresholds
0x06C    SNR_REQ           required SNR
0x070    AGC               AGC target, manual PGA
0x074    FFE_INIT          FFE cursor and initial value
0x078    CANC              canceller error shift per gear
0x07C    FINE_INIT         fine gain at the start of W1
0x080    GEAR0 to GEAR3    step exponents of gears 0 to 3 (0x080 to 0x08C)
0x090    GEAR_T0 to T2     gear timers 0 to 2 (0x090 to 0x098)
0x09C    GEAR_CTRL         manual gear
0x0A0    FORCE             sequencer force window
0x0A4    CLIP_THRESH       clip count for link loss
0x0A8    ACQ_CTRL          acquisition check, retries and anchor gain
0x0AC    ACQ_THRESH        acquisition error power threshold
0x0B0    T_ACQ             acquisition budget, master's wait for the slave
0x0B4    GEAR_KO           offset loop gain of gears 0 to 3
0x0B8    FFE_PRESET        far cursor preset and its far-end level
0x0C0    LIVE_PGA          live PGA codes
0x0C4    LIVE_PHASE        live phase codes
0x0C8    LIVE_FINE_AB      live fine gains of pairs A and B
0x0CC    LIVE_FINE_CD      live fine gains of pairs C and D
0x0D0    LIVE_FREQ         live timing loop frequency
0x0D4    LIVE_FAR_AB       far-end logs of pairs A and B
0x0D8    LIVE_FAR_CD       far-end logs of pairs C and D
0x0E0    HELD_PGA          held PGA codes
0x0E4    HELD_PHASE        held phase codes
0x0E8    HELD_FINE_AB      held fine gains of pairs A and B
0x0EC    HELD_FINE_CD      held fine gains of pairs C and D
0x0F0    HELD_FREQ         held timing loop frequency
0x0F4    HELD_VALID        held state valid
0x100    STATUS            sequencer state, gear, reason, link
0x104    PAIR_STATUS       energy detect, pattern, polarity, deskew offsets
0x108    MSE_AB            MSE of pairs A and B
0x10C    MSE_CD            MSE of pairs C and D
0x110    SNR               SNR per pair
0x114    SNR_MARGIN        SNR margin per pair
0x118    ACQ_STATUS        acquisition check per pair
0x120    CLIP_A to CLIP_D  clip counters (0x120 to 0x12C)
0x130    ILLEGAL           illegal PCS symbol counter
0x134    SAT_STATUS        sticky saturation per class
0x140    IRQ_STATUS        interrupt status
0x144    IRQ_ENABLE        interrupt enable
0x180    COEF_CMD          coefficient operation command
0x184    COEF_STATUS       coefficient operation status
0x188    COEF_ADDR         shadow buffer address
0x18C    COEF_DATA         shadow buffer data
0x190    BANK_VALID        bank valid bits
0x1C0    DIAG_CTRL         cable diagnostic control
0x1C4    DIAG_THRESH       cable diagnostic threshold
0x1C8    DIAG_RESULT       cable diagnostic result
=======  ================  ==============================================

Identification
~~~~~~~~~~~~~~

========  =======  ============  ======  ============  ==============================
Register  Bits     Field         Access  Reset         Meaning
========  =======  ============  ======  ============  ==============================
ID        31:0     ID            RO      0x414C5048    ASCII "ALPH"
BUILD     0        BUILD_T       RO      build         1 in build T
BUILD     11:8     MAP_VERSION   RO      4             register map version
========  =======  ============  ======  ============  ==============================

Control and transmit
~~~~~~~~~~~~~~~~~~~~

=========== ======= ============== ====== ========== ==========================================
Register    Bits    Field          Access Reset      Meaning
=========== ======= ============== ====== ========== ==========================================
CTRL        0       LINK_EN        RW     0          start and keep the link
CTRL        1       ROLE_MASTER    RW     0          1 master, 0 slave
CTRL        2       RETRAIN_HELD   RW     0          retrain from held state, 0 clears banks
CTRL        3       USE_LOADED     RW     0          start from software-loaded state
CTRL        4       RESTART        W1P    0          restart training from the quiet time
CTRL        5       MODE_100TX     RW     0          100BASE-TX receive, RO 0 in build G
CTRL        7:6     RX_PAIR        RW     1          100BASE-TX receive pair (1 is pair B)
CTRL        8       LOOPBACK       RW     0          near-end digital loopback
TX_CTRL     1:0     PATTERN_SEL    RW     0          0 sequencer, 1 fixed, 2 training
TX_CTRL     7:4     SILENCE        RW     0          silence pair p with bit 4 + p
TX_CTRL     11:8    BULK_DELAY     RW     14         bulk delay, 0 to 15 symbols
TX_CTRL     12      DIAG_EXT_EN    RW     0          feed one line through the extension (outside the cable diagnostic)
TX_CTRL     17:16   DIAG_EXT_PAIR  RW     0          pair of the diagnostic extension
TX_PATTERN  23:0    FIXED          RW     0          8 symbols of 3 bits, symbol 0 in 2:0
TX_SHAPE    31:0    TAPS           RW     0x00001848 four signed 8-bit taps, tap i in 8i+7:8i
=========== ======= ============== ====== ========== ==========================================

CTRL.ROLE_MASTER applies in 100BASE-TX mode as well. Slave role (0) is for a
standard 100BASE-TX transmitter as the far end, and loop-times the
transmitter on the receive pair. Master role (1) is for another build T in
slave role as the far end, and runs the clock free with the receive pair's
phase code found once at the start and then held.

Two build T ends in 100BASE-TX mode, one in each role, link with each other
once both have CTRL.LINK_EN set. Before its link a master sends PCS data from
the end of its quiet time, and a slave sends it from the moment its receive
pair passes its acquisition check, so
``s_pcs_tx_ready`` rises before ``link_up`` at both ends. Each end enters the
link at the end of its own W1, the slave first. Your PCS should send idle
whenever ``s_pcs_tx_ready`` is high, as a 100BASE-TX PCS does.

You should change CTRL.ROLE_MASTER, CTRL.MODE_100TX and CTRL.RX_PAIR only
while CTRL.LINK_EN is clear, so that a whole attempt uses the new values. A
change while the link is enabled takes effect in the first clock that holds
the new value, with two exceptions. A bank clear of the quiet state keeps the
banks with which it began until it reports them, and the quiet state ends
only once every bank that the attempt needs under the new mode is cleared
(*Startup sequencer*, Coefficient clearing). The equalizer acquisition, which is the
run step of the slave's W1 and of the master's W2, keeps the role, mode and
receive pair with which that step began until the sequencer leaves it, so its
lead pair, its pairs in use and the order of their starts never change within
the step (*Startup sequencer*, Equalizer acquisition). A new role or mode that
moves the acquisition to another window ends it at once, except that a pair's
clear in its first three clocks still runs to its fourth clock.

A change of CTRL.ROLE_MASTER, CTRL.MODE_100TX or CTRL.RX_PAIR ends the held
state, also when it is written together with CTRL.LINK_EN, so the next
training is a full one even with CTRL.RETRAIN_HELD set. Held coefficients and
codes are valid only in the role, mode and receive pair in which they were
trained (*Startup sequencer*, Retrain and held state). State that you load
with CTRL.USE_LOADED is not checked in this way, so you must restore it only
in the role, mode and receive pair in which you saved it.

In 100BASE-TX mode you should write TX_SHAPE to 0x0000007F (*h* = 127, 0,
0, 0), so that each MLT-3 level leaves as DAC code 63 or -64 with no tail,
which is the 1 V of a standard transmitter. The reset value is the
1000BASE-T shape, which sends a level as code 36 followed by a tail of 12.
A build T slave facing a build T master that sends this shape fails its
acquisition check in nearly every attempt on ``tx100_100m``, and the two ends
do not link within 262,144 clocks (``top_100tx_b2b`` with
``+tx_shape=00001848``), while with 0x0000007F both ends link.

*Transmitter* gives the pattern generator, the shaping FIR with its
shift, and the line positions with the bulk delay. PATTERN_SEL 3 acts as 0.

CTRL.LOOPBACK feeds every pair's own DAC codes to its receive path in place of
the ADC samples (see *Converter control*). It is meant for a link forced with
FORCE (window 5), in which the PCS symbols return on the receive output with a
fixed latency of 13 clocks from their transfer when FFE_INIT brings the looped
level to the slicer scale and the cursor is at FFE tap 2. In a gigabit
loopback link the deskew offsets are held at 0, the receive output is valid
from the link entry without a deskew search, and the slicers use five levels
from the clock after the link entry. In 100BASE-TX mode the receive pair passes
as in any 100BASE-TX link, on the three-level slicer. Training with LOOPBACK set
is not supported, because the far end's training frames never arrive.

Sequencer timers and thresholds
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every timer counts units of 16 clocks (32 symbols). The
default lengths follow the architecture's window budget and are the same at
both ends, so two ends at their defaults agree.

============= ======= =============== ====== ========== ======================================
Register      Bits    Field           Access Reset      Meaning
============= ======= =============== ====== ========== ======================================
T_QUIET       15:0    QUIET           RW     0x0400     quiet time, 2^15 symbols
T_W1          15:0    W1              RW     0x1000     W1, 2^17 symbols
T_W2          15:0    W2              RW     0x2000     W2 after the sub-window, 2^18 symbols
T_W2SUB       15:0    W2SUB           RW     0x0080     W2 gain sub-window, 2^12 symbols
T_W3          15:0    W3              RW     0x2000     W3, 2^18 symbols
T_W4          15:0    W4              RW     0x1000     W4, 2^17 symbols
T_READY       15:0    READY           RW     0x0400     ready handshake timeout, 2^15 symbols
SEQ_THRESH    3:0     FLAG_FILTER     RW     2          valid frames to accept a far flag
SEQ_THRESH    7:4     READY_K         RW     4          marker periods of own ready flag
SEQ_THRESH    11:8    MSE_WINDOWS     RW     2          MSE windows over threshold for loss
SEQ_THRESH    15:12   MARKER_QUIET    RW     4          marker periods before the link check
SEQ_THRESH    18:16   SHORT_SHIFT     RW     2          right shift of the short retrain timers
MSE_THRESH    15:0    MSE_THRESH      RW     0x2000     link monitor MSE threshold, 1/8 slicer unit squared
ENERGY_THRESH 15:0    ED_LO           RW     0x000C     energy detect release threshold
ENERGY_THRESH 31:16   ED_HI           RW     0x0010     energy detect assert threshold
SNR_REQ       7:0     SNR_REQ         RW     0x50       required SNR, quarter dB (20 dB)
AGC           15:0    TARGET          RW     0x2000     AGC target, square of the mean magnitude, ADC LSB^2
AGC           20:16   PGA_MANUAL      RW     16         manual PGA code
AGC           24      PGA_MANUAL_EN   RW     0          use the manual PGA code
FFE_INIT      13:0    INIT            RW     0x1200     FFE cursor tap after a clear (2.25)
FFE_INIT      19:16   CURSOR          RW     2          FFE cursor tap
FFE_PRESET    13:0    FAR             RW     0x1933     cursor preset for a weak far end (3.15)
FFE_PRESET    25:16   LEVEL           RW     461        far-end log below which FAR is the base
CANC          4n+3:4n ERR_SHIFTn      RW     see below  canceller error shift in gear n
FINE_INIT     11:0    FINE_INIT       RW     0x366      fine gain at the start of W1, 1024/r_max
============= ======= =============== ====== ========== ======================================

*Startup sequencer* defines how each timer and threshold is used, including
where the short retrain timers apply. T_QUIET must be at least 0x40, and
T_READY at least 0x0020 while a cable diagnostic runs, so that every pass ends
within it. ENERGY_THRESH.ED_LO must not exceed ED_HI. MSE_THRESH
is a mean square error in 1/8 slicer unit squared, the unit of MSE_AB and
MSE_CD, so the default of 0x2000 (1024 slicer units squared) is an SNR of
15 dB. ENERGY_THRESH compares the windowed mean magnitude of the
slicer input, after the echo and NEXT subtraction, in slicer units, and SNR_REQ
is in quarter dB, as *Link diagnostics* defines. A far end seen through a
cleared FFE gives at least 27 slicer units on the channel cases, through a
trained FFE about 130, and a silent far end in link leaves the residual echo,
NEXT and noise, so the defaults of 16 and 12 lie between with margin.
AGC.TARGET is the square of the mean magnitude of the ADC samples that
*Converter control* aims at, and the default of 0x2000 leaves PAM-5 data
1.2 dB below ADC clipping on the 100 m-class channel. In 100BASE-TX mode it
is the square of a quarter of the largest magnitude instead, so the default
puts the measured peak at 362 LSB. While
AGC.PGA_MANUAL_EN is set, every pair's PGA code is AGC.PGA_MANUAL from the
clock after the write, in idle and in training alike. The one exception is a
running cable diagnostic, which uses its own code (see `Cable diagnostics`_). FFE_INIT uses the FFE
coefficient format of *Equalizers*, in which 2048 is unity, so the default is
2.25. A clear loads INIT into tap CURSOR and -(INIT >>> 1) into tap CURSOR + 1,
which is left out when CURSOR is the last tap. A clear of the equalizer
acquisition loads the pair's own preset instead.

FFE_PRESET.FAR uses the same format. Both INIT and FAR are cursor presets
that must already carry the factor r_max of FINE_INIT. The slave starts W1 at
a fine gain of 1/r_max, so the far end reaches its FFE r_max times below the
AGC target, and the preset makes up for it. You therefore write each preset
as the cursor that a far end at the AGC target needs, times r_max, and
FINE_INIT as 1024 / r_max. The product is formed by software once. How the
acquisition chooses and scales the preset is given in `Cursor preset`_.

CANC.ERR_SHIFTn is the right shift that quantizes the slicer error of gear *n*
to the 6-bit canceller error, as *Number formats* gives it. FINE_INIT is the
fine gain (1024 is 1.0) with which *Converter control* starts the slave's W1
(the master always starts at 1.0). It is 1024
divided by r_max, the largest ratio of summed echo and far-end amplitude to
far-end amplitude that the PGA must absorb. The default of 0x366 is r_max of
1.18. The CANC reset value 0x1246 gives the shifts 6, 4, 2 and 1 for gears 0
to 3.

Cursor preset
~~~~~~~~~~~~~

The trained cursor depends on the channel, so each pair forms its own cursor
preset *P* for every FFE clear of the equalizer acquisition: the slave's W1,
the master's W2, and a cleared retry inside a held retrain. The clear loads
*P* into tap CURSOR and -(*P* >>> 1) into tap CURSOR + 1. Every other clear
(cable diagnostic, forced windows, 100BASE-TX, a clear outside the
acquisition) loads FFE_INIT.INIT.

*P* starts from one of two base presets, NEAR (FFE_INIT.INIT) and FAR
(FFE_PRESET.FAR). At the pair's first start of an attempt the base is FAR
when the pair's far-end log (LIVE_FAR) is below FFE_PRESET.LEVEL, or is 0
because it was cleared at the start of the attempt and not measured since.
Otherwise it is NEAR. A long cable gives a weak far end and a low log, so it
starts from the larger preset. Every retry of a pair takes the other base
from the one that its last start used, so a pair alternates NEAR and FAR
across its retries. A retry of the slave's pair A clears all four pairs and
alternates pair A, and pairs B to D then start again from the level rule. A
held start loads no preset but notes the level rule's base, so the first
cleared retry of a held pair takes the other one. With NEAR equal to FAR the
choice has no effect.

The slave loads *P* equal to the base *B*. The master sets its PGA for the sum
of its echo and the far end, so the far end reaches its FFE below the AGC
target by the ratio that its AGC measured, and the master scales *B* down by
the part of that ratio that falls short of r_max. A far end at the r_max
limit therefore gets exactly *B*. With *Lf* the pair's far-end log and *Ls*
the summed log of its last PGA step, both in 1/16 octave of power, and with
*L* the log of *Converter control*, Level measurement:

``Lr = max(0, 2 * (161 - L(FINE_INIT)))``

``q = max(0, Lr - (Ls - Lf))``, and ``n = (q + 2) >> 2`` PGA codes

``P = (B * R[n mod 8]) >>> (11 + (n >> 3))``

where 161 is L(1024), *R* is the step ratio table of the PGA step, and the
shift is arithmetic, so *P* is the floor of the product for either sign of
*B*. *P* never exceeds *B* in magnitude, so the FFE coefficient range holds
it. *n* is fixed at every PGA step of the master (it is 0 after a step of the
slave and after a core reset) and keeps its value through a held retrain,
which takes no step. The pair forms *P* from NEAR and FAR in 12 + (*n* >> 3)
clocks after each PGA step, which ends well before the step settles, and
after each write of FFE_INIT or FFE_PRESET and each APB reset. A write of
FINE_INIT takes effect at the next PGA step. Write these registers while
CTRL.LINK_EN is clear, because a clear during those clocks can load a partly
formed preset.

ACQ_STATUS.PRESET shows for each pair the base of its last start, so you can
check the level rule and the alternation from the registers.

=========== ======= ============= ====== ====== ==============================================
Register    Bits    Field         Access Reset  Meaning
=========== ======= ============= ====== ====== ==============================================
LIVE_FAR_AB 9:0     FAR_A         RO     0      far-end log of pair A, 1/16 octave of power
                                                referred to the line
LIVE_FAR_AB 25:16   FAR_B         RO     0      far-end log of pair B
LIVE_FAR_CD 9:0     FAR_C         RO     0      far-end log of pair C
LIVE_FAR_CD 25:16   FAR_D         RO     0      far-end log of pair D
=========== ======= ============= ====== ====== ==============================================

The LIVE_FAR fields are the ``log_far`` values of *Converter control*, Level
measurement, which the quiet entry of every attempt that is not held clears
to 0. The reset value of LEVEL, 461, is the midpoint between the largest log
measured on ``long_100m`` and the smallest on ``short_5m``, 11 units (about
2 dB of power) from each:

============== ======================= ======================= ======================================
Channel        Master, pairs A to D    Slave, pairs A to D     Run
============== ======================= ======================= ======================================
``long_100m``  446 444 444 442         450 448 448 448         ``replay_b2b_long_100m`` (0 ppm)
``long_100m``  442 444 442 442         450 444 446 448         ``top_b2b_reset_values_long_100m_p200``
``short_5m``   486 486 486 484         484 476 482 478         ``top_b2b_reset_values_short_5m_p200``
``short_5m``   478 472 478 480         482 482 486 482         ``top_robust`` on ``short_5m``, seed
                                                               320, +200 ppm, 170,000 clocks
============== ======================= ======================= ======================================

The logs of ``long_100m_refl``, ``long_100m_rmax`` and ``long_100m_inv`` were
not measured.

Gears and force
~~~~~~~~~~~~~~~

Each gear word holds eight 4-bit step exponents. Each class uses its exponent
as its unit page defines. For the echo and NEXT cancellers a larger exponent
is a larger step, and for the other classes it is a smaller step or gain. Gear
0 is acquisition and gear 3 is tracking, which is also the gear of the link.

=========== ======= ============ ====== ============ ========================================
Register    Bits    Field        Access Reset        Meaning
=========== ======= ============ ====== ============ ========================================
GEARn       3:0     EC           RW     see below    echo canceller
GEARn       7:4     NEXT         RW     see below    NEXT cancellers
GEARn       11:8    FFE          RW     see below    FFE
GEARn       15:12   DFE          RW     see below    DFE
GEARn       19:16   AGC          RW     see below    AGC loop
GEARn       23:20   BLW          RW     see below    baseline wander
GEARn       27:24   KP           RW     see below    timing loop proportional gain
GEARn       31:28   KI           RW     see below    timing loop integral gain
GEAR_Tn     15:0    TIME         RW     see below    time in gear n, timer units
GEAR_CTRL   0       MANUAL       RW     0            use GEAR_CTRL.GEAR instead of the timers
GEAR_CTRL   5:4     GEAR         RW     0            manual gear
FORCE       0       FORCE_EN     RW     0            hold the sequencer in one window
FORCE       6:4     WINDOW       RW     0            1 to 4 for W1 to W4, 5 for link
CLIP_THRESH 15:0    CLIP_THRESH  RW     0x0010       clips of one pair in an MSE window that lose the link
=========== ======= ============ ====== ============ ========================================

========  ============  ========  ==========
Gear n    GEARn reset   GEAR_Tn   reset
========  ============  ========  ==========
0         0x156741DD    GEAR_T0   0x0200
1         0x267942BB    GEAR_T1   0x0400
2         0x378A6499    GEAR_T2   0x0400
3         0x58AA8755
========  ============  ========  ==========

The defaults are the schedule with which the reference model's
double-precision twin links on the three gigabit channel cases (*Number
formats*, Schedule). The canceller exponents 13, 11, 9 and 5 with the
error shifts 6, 4, 2 and 1 give effective steps of 2^-9, 2^-9, 2^-9 and
2^-12, the FFE exponents are 1, 2, 4 and 7 and the DFE exponents 4, 4, 6 and
8. The AGC field of gear 0 (7) is the averaging exponent of the PGA
measurement steps. The baseline and timing fields are starting values. The
sequencer starts W4 and the slave's W3 in gear 2. No back-to-back link of the
RTL has been shown with these defaults yet. FORCE holds the sequencer in the chosen window with
that window's settings and no timeouts, for bring-up and tests. CLIP_THRESH
counts clipped ADC samples of each pair over one MSE window of *Link
diagnostics*. A count above it in link is a cause of link loss.

Equalizer acquisition
~~~~~~~~~~~~~~~~~~~~~

These registers set the acquisition check, the retries and the gains of the
timing loops during the start of *Startup sequencer*, Equalizer acquisition.
The acquisition always runs, in the slave's W1 and the master's W2.

=========== ======= ============= ====== ====== ==============================================
Register    Bits    Field         Access Reset  Meaning
=========== ======= ============= ====== ====== ==============================================
ACQ_CTRL    7:4     WINDOW        RW     10     check window of 2^WINDOW clocks (4 to 15,
                                                smaller values read as 4)
ACQ_CTRL    11:8    ZERO_BAND     RW     3      zero-decision band, +-2^-ZERO_BAND of the
                                                window's symbols around one half, upper
                                                bound only in 100BASE-TX mode
ACQ_CTRL    15:12   RETRIES       RW     3      retries in one attempt before a restart
ACQ_CTRL    19:16   KA            RW     6      anchor gain shift of every pair's detector
ACQ_CTRL    23:20   DD_WINDOWS    RW     5      windows from a pair's start to its check
ACQ_THRESH  9:0     CHECK         RW     26     error power below which a pair passes
T_ACQ       15:0    T_ACQ         RW     0x0E00 slave's W1 acquisition budget, timer units
                                                from its W1 entry
T_ACQ       31:16   T_W2WAIT      RW     0x0100 master's wait for the slave's W2
                                                transmission, timer units
GEAR_KO     4n+3:4n KOn           RW     see    offset loop gain shift in gear n
                                                below
ACQ_STATUS  3:0     PASSED        RO     0      pair p passed its check (bit p)
ACQ_STATUS  7:4     ACTIVE        RO     0      pair p is in its start, cleared, walking to
                                                its next code or training (bit 4+p)
ACQ_STATUS  11:8    RETRIES       RO     0      retries used in this attempt
ACQ_STATUS  12      DONE          RO     0      every pair in use passed
ACQ_STATUS  13      FAILED        RO     0      the retries ran out
ACQ_STATUS  19:16   PRESET        RO     0      pair p's last start took FAR as its base
                                                (bit 16+p), NEAR when 0
=========== ======= ============= ====== ====== ==============================================

The error power is the mean square of the three-level slicer error in
(1/16 slicer unit)^2, with each error magnitude clamped at 31/16, so CHECK
26 is a mean square error of about 0.1 level steps squared. KA is the ``ka``
shift and KOn the ``ko`` shift of *Timing recovery*. The offset loops run only
while their pairs acquire, and the gear counter stays in gear 0 until every
pair has passed, so KO0 is the gain that acquires. The GEAR_KO reset value
0x9876 gives 6, 7, 8 and 9 for gears 0 to 3. The KA and KO defaults are
starting values, not yet tuned against the reference model's twin.

T_ACQ must end the slave's acquisition a margin before the master's W1 ends,
and T_W2WAIT must exceed the slave's energy-detect delay. *Startup sequencer*,
Equalizer acquisition gives the rules that tie these timers to T_W1 and
T_QUIET. The ACQ_STATUS fields read 0 outside the acquisition steps, except
PRESET, which keeps the base of each pair's last start until its next start
or a core reset.

Held state
~~~~~~~~~~

Coefficients are only valid under the gain and phase at which they were
trained. You save a trained state by reading the live registers below and
snapshotting every bank, and you restore it by writing the held registers,
preloading every bank, setting HELD_VALID and starting the link with
CTRL.USE_LOADED. The sequencer loads the held values into the core at the
start of such a training. Writing a held register never changes a live value
directly.

============= ======= ============ ====== ============ ======================================
Register      Bits    Field        Access Reset        Meaning
============= ======= ============ ====== ============ ======================================
LIVE_PGA      8p+4:8p PGA_p        RO     16           PGA code of pair p
LIVE_PHASE    8p+6:8p PHASE_p      RO     0            phase code of pair p
LIVE_FINE_AB  11:0    FINE_A       RO     0x400        fine gain of pair A
LIVE_FINE_AB  27:16   FINE_B       RO     0x400        fine gain of pair B
LIVE_FINE_CD  11:0    FINE_C       RO     0x400        fine gain of pair C
LIVE_FINE_CD  27:16   FINE_D       RO     0x400        fine gain of pair D
LIVE_FREQ     15:0    FREQ         RO     0            timing loop frequency register
HELD_PGA      8p+4:8p PGA_p        RW     16           held PGA code of pair p
HELD_PHASE    8p+6:8p PHASE_p      RW     0            held phase code of pair p
HELD_FINE_AB  11:0    FINE_A       RW     0x400        held fine gain of pair A (1.0)
HELD_FINE_AB  27:16   FINE_B       RW     0x400        held fine gain of pair B
HELD_FINE_CD  11:0    FINE_C       RW     0x400        held fine gain of pair C
HELD_FINE_CD  27:16   FINE_D       RW     0x400        held fine gain of pair D
HELD_FREQ     15:0    FREQ         RW     0            held timing loop frequency
HELD_VALID    0       VALID        RW     0            the held registers hold a saved state
============= ======= ============ ====== ============ ======================================

The live registers read the core's values in the clock in which the read is
decided. While ``core_rst_n`` is low they read the core's reset values,
except LIVE_PHASE, which reads the phase codes on their walk to 0.
The fine gain is unsigned with 1.0 at 1024. The units of the loop frequency are
those of *Timing recovery*.

Status and counters
~~~~~~~~~~~~~~~~~~~

============= ======== ============= ====== ====== ========================================
Register      Bits     Field         Access Reset  Meaning
============= ======== ============= ====== ====== ========================================
STATUS        4:0      STATE         RO     0      sequencer state
STATUS        9:8      GEAR          RO     0      current gear
STATUS        15:12    REASON        RO     0      reason of the last restart
STATUS        16       LINK_UP       RO     0      the link is up
STATUS        17       DIAG_BUSY     RO     0      the sequencer is in cable diagnostic mode
PAIR_STATUS   3:0      ENERGY        RO     0      energy detected on pair p (bit p)
PAIR_STATUS   7:4      PATTERN_OK    RO     0      training pattern good on pair p (bit 4+p)
PAIR_STATUS   11:8     INVERTED      RO     0      pair p received inverted (bit 8+p)
PAIR_STATUS   4p+19:   OFFSET_p      RO     0      deskew offset of pair p, symbols
              4p+16
MSE_AB        15:0     MSE_A         RO     0      MSE of pair A, 1/8 slicer unit squared
MSE_AB        31:16    MSE_B         RO     0      MSE of pair B, 1/8 slicer unit squared
MSE_CD        15:0     MSE_C         RO     0      MSE of pair C, 1/8 slicer unit squared
MSE_CD        31:16    MSE_D         RO     0      MSE of pair D, 1/8 slicer unit squared
SNR           8p+7:8p  SNR_p         RO     0      SNR of pair p, quarter dB
SNR_MARGIN    8p+7:8p  MARGIN_p      RO     0      SNR margin of pair p, quarter dB
CLIP_A..D     15:0     COUNT         WC     0      clipped ADC samples of the pair
ILLEGAL       15:0     COUNT         WC     0      illegal PCS symbols taken
SAT_STATUS    5:0      SAT           W1C    0      saturation seen per class
============= ======== ============= ====== ====== ========================================

The state codes and the gear sequence are those of *Startup sequencer*,
Status, and the restart reasons are those of *Startup sequencer*, Restarts,
with these codes in STATUS.REASON:

====  ===================================================
Code  Reason
====  ===================================================
0     none since the reset
1     energy lost
2     W1 timeout
3     W2 timeout
6     ready timeout
7     skew over the deskew range
8     deskew marker timeout
9     MSE over its threshold in link
10    training frame received in link
11    software (CTRL.RESTART, or a change of FORCE.FORCE_EN)
12    marker stuck
13    ADC clipping in link
14    acquisition check failed
====  ===================================================

Codes 4, 5 and 15 are not used. The counters saturate at 0xFFFF. A clip counter adds the
number of clipped samples of its pair in each clock (0 to 2), and ILLEGAL adds
the number of illegal codes taken in each clock (0 to 8). The saturation
classes are bit 0 echo canceller, 1 NEXT, 2 FFE, 3 DFE, 4 AFE control and
5 timing recovery. MSE_AB, MSE_CD, SNR and SNR_MARGIN hold the last MSE window
as *Link diagnostics* defines it. An MSE field of 65535 (8191.875 slicer units
squared) also stands for every larger mean square error.

Interrupts
----------

IRQ_STATUS collects events, IRQ_ENABLE masks them, and ``irq`` is high in the
clock after any bit is set in both. A status bit is set by its event whether or
not it is enabled, and it stays set until you write 1 to it. ``irq`` falls in
the clock after the last enabled status bit is cleared or disabled.

====  ===========  ======  ======  ==============================================
Bit   Field        Access  Reset   Set by
====  ===========  ======  ======  ==============================================
0     LINK_UP      W1C     0       the sequencer enters link
1     LINK_DOWN    W1C     0       the sequencer leaves link
2     RESTART      W1C     0       the sequencer restarts training (STATUS.REASON)
3     COEF_DONE    W1C     0       a coefficient operation ends, with or without error
4     COEF_ERROR   W1C     0       a coefficient operation ends with an error
5     DIAG_DONE    W1C     0       a cable diagnostic ends its scan or is refused
6     SATURATION   W1C     0       any saturation event (see SAT_STATUS)
7     CLIP         W1C     0       any clipped ADC sample
====  ===========  ======  ======  ==============================================

IRQ_ENABLE has the same bits, RW, reset 0.

Coefficient window
------------------

The shadow buffer holds 96 words of 16 bits, the size of the largest filter.
A snapshot copies one filter's coefficients into it and a preload copies it
into one filter. You read and write it one word at a time through COEF_ADDR
and COEF_DATA. Word *k* is tap *k* of the filter. A canceller word is the
16-bit state as the bank stores it, so its LSB is that of the tap's taper
segment in *Echo and NEXT cancellers*. The filter index is that of
*Datapath timing and coefficient transfer*, Filter index. Filters 0 to 3 are
the echo cancellers of pairs A to D, 4 to 15 the NEXT cancellers (4 + 3p + k),
16 to 19 the FFEs and 20 to 23 the DFEs.

============ ======= ========== ====== ====== =============================================
Register     Bits    Field      Access Reset  Meaning
============ ======= ========== ====== ====== =============================================
COEF_CMD     4:0     FILTER     RW     0      filter index, 0 to 23
COEF_CMD     9:8     OP         RW     0      1 snapshot, 2 preload
COEF_CMD     31      START      W1P    0      start the operation written
COEF_STATUS  0       BUSY       RO     0      an operation or a diagnostic scan runs
COEF_STATUS  1       DONE       RO     0      the last operation has ended
COEF_STATUS  2       ERROR      RO     0      the last operation ended with an error
COEF_STATUS  3       ABORTED    RO     0      the last operation was stopped by a reset
COEF_ADDR    6:0     ADDR       RW     0      shadow word address, 0 to 95
COEF_DATA    15:0    DATA       RW     0      shadow word at COEF_ADDR
BANK_VALID   23:0    VALID      RO     0      bank valid bit per filter index
============ ======= ========== ====== ====== =============================================

COEF_DATA reads and writes the word at COEF_ADDR, and each access that
completes without error then increments COEF_ADDR, from 95 back to 0. A
write whose ADDR field is above 95 answers PSLVERR. Bits 31:7 are ignored.
The shadow buffer is not reset, so its contents are undefined until you write it or take a
snapshot. COEF_DATA bits 31:16 read 0.

Snapshot
~~~~~~~~

You write COEF_CMD with FILTER, OP = 1 and START = 1. The filter keeps
adapting. The snapshot holds every coefficient update issued before its first
transfer clock and none issued later, as *Datapath timing and coefficient
transfer*, Snapshot, defines, so a snapshot taken in the middle of an update
is consistent. The snapshot
writes all 96 words. Words beyond the filter's tap count (40 for NEXT, 12 for
the FFE, 16 for the DFE) read 0. A filter state narrower than 16 bits reads
sign-extended. A snapshot changes no bank valid bit. A status read whose setup
phase is in the seventh clock after the command's access phase, or later,
finds DONE set.

Preload
~~~~~~~

You fill the shadow buffer through COEF_DATA and write COEF_CMD with FILTER,
OP = 2 and START = 1. The words of the filter's taps replace its coefficients
over four consecutive clocks, and the filter's own updates are suspended in
those clocks only. The echo and NEXT canceller states are 16 bits
and take each word as it is. The FFE saturates each word to 14 bits and the
DFE to the used width of each tap (16 bits for taps 0 to 3, 12 bits for taps 4
to 15), as *Equalizers* gives. A completed preload sets the bank's valid bit. A status read whose setup
phase is in the sixth clock after the command's access phase, or later, finds
DONE set.

A preload is only accepted while the sequencer is idle, that is with
CTRL.LINK_EN clear and the sequencer back in its idle state. A sequencer that
is clearing its banks when you clear LINK_EN finishes the clear first and
reaches idle at most 9 clocks after that clear began. A
CTRL.RESTART in the quiet state enters it anew, because it can start a new
clear (*Startup sequencer*, Coefficient clearing). A clear of the
equalizer acquisition runs to its fourth clock first, so the sequencer reaches
idle at most 4 clocks after such a clear began. Otherwise the
command completes with an error and changes nothing. If the sequencer leaves
idle while a preload runs, for example because you set CTRL.LINK_EN, the
preload stops at once, ends with an error and clears the bank's valid bit.
The sequencer then clears that bank before its filter is used.

Completion and errors
~~~~~~~~~~~~~~~~~~~~~

A command that is accepted sets BUSY and clears DONE, ERROR and ABORTED. When
the operation ends, BUSY falls in the same clock in which DONE is set, and
ERROR and ABORTED are set with it where they apply. IRQ_STATUS.COEF_DONE is set
at every end and IRQ_STATUS.COEF_ERROR at every end with an error. Poll BUSY
or wait for the interrupt before you use the window again. A cable
diagnostic's own snapshot and scan change DONE, ERROR and ABORTED only when a
reset aborts them.

The following accesses answer PSLVERR and have no effect:

* a write to COEF_CMD, or any access to COEF_ADDR or COEF_DATA, while
  ``core_rst_n`` is low,
* the same accesses while COEF_STATUS.BUSY is set, because an operation or a
  diagnostic scan uses the shadow buffer,
* a write to COEF_CMD with START = 1 and OP = 0 or 3, or FILTER above 23,
* a write to DIAG_CTRL with START = 1 while ``core_rst_n`` is low, while
  BUSY is set or while STATUS.DIAG_BUSY is set.

An accepted command ends with an error, without ABORTED, and without any
change to the filter or the shadow buffer, when it is a preload while the
sequencer is not idle, or when the filter's clock is gated. The cancellers
(filters 0 to 15) are gated while CTRL.MODE_100TX is set. If the mode is set
while an operation on a canceller runs, the operation stops at once and ends
with an error. A preload stopped this way clears the bank's valid bit.

Bank valid bits
~~~~~~~~~~~~~~~

Every bank has a valid bit in BANK_VALID. A bit is set when the sequencer has
cleared the bank through its update lanes and when a preload of the bank
completes. All bits are cleared by either reset. A bank clear that runs
during an APB reset sets the bits of the banks with which it began and no
others. The sequencer clears a bank
whose bit is low before its filter is used, whatever CTRL.RETRAIN_HELD says.

Resets during an operation
~~~~~~~~~~~~~~~~~~~~~~~~~~

Either reset alone stops a running snapshot, preload or diagnostic scan, and
also a command whose access phase falls in the first clock of the reset. The
operation ends as aborted: DONE, ERROR and ABORTED are set and so are
IRQ_STATUS.COEF_DONE and IRQ_STATUS.COEF_ERROR.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Outcome
   * - ``core_rst_n`` alone
     - The status bits are set two clocks after the first clock in which
       ``core_rst_n`` is low, and ``irq`` follows if enabled. Every bank valid
       bit is cleared, so a bank that a preload had partly written is
       invalid. After a snapshot the shadow buffer holds a mix of old and new
       words.
   * - ``apb_rst_n`` alone
     - The registers return to their defaults during the reset. The status
       bits are set two clocks after ``apb_rst_n`` returns high, and BUSY
       reads 1 until then. A scan that the diagnostics unit has started
       reads the shadow buffer to its end, because the core is not reset,
       and BUSY stays set until the scan ends. IRQ_ENABLE is 0 after the
       reset, so ``irq`` stays low until you enable the interrupt. Every bank
       valid bit is cleared.
   * - both together
     - The operation is dropped and no status remains, as after power-up.

An access in the first clock after either reset is decided normally. After a
core reset, COEF_STATUS.BUSY may still read 1 for two clocks while the abort
completes, so a command in that time answers PSLVERR.

Cable diagnostics
-----------------

============ ======= ============ ====== ====== ==========================================
Register     Bits    Field        Access Reset  Meaning
============ ======= ============ ====== ====== ==========================================
DIAG_CTRL    0       START        W1P    0      start the cable diagnostic
DIAG_CTRL    5:4     PAIR         RW     0      pair to measure
DIAG_CTRL    14:8    START_TAP    RW     8      first line position of the scan
DIAG_CTRL    20:16   PGA          RW     0      PGA code of the measurement
DIAG_THRESH  15:0    THRESH       RW     0x000C fault threshold, 1/16 slicer unit
DIAG_RESULT  0       FOUND        RO     0      a fault is above the threshold
DIAG_RESULT  1       SHORT        RO     0      1 short, 0 open
DIAG_RESULT  15:8    TAP          RO     0      line position of the largest used value
DIAG_RESULT  31:16   AMPLITUDE    RO     0      its magnitude, 1/16 slicer unit
============ ======= ============ ====== ====== ==========================================

START asks the sequencer for its cable diagnostic mode on DIAG_CTRL.PAIR.
*Startup sequencer*, Cable diagnostic, gives the measurement in two passes,
the second with the 48-symbol extension of the pair's line and with the
pair's NEXT cancellers trained on its unextended symbols, which take out the
hybrid echo. The diagnostic
starts with an AGC clear, so the fine gain starts at FINE_INIT, or at 1.0 with
CTRL.ROLE_MASTER set. From its start the sequencer sets the PGA code of every
pair to DIAG_CTRL.PGA as it was then, whatever AGC.PGA_MANUAL_EN holds. After
the return to idle it keeps that code until the next training attempt begins,
unless AGC.PGA_MANUAL_EN is set, in which case AGC.PGA_MANUAL is in force at
once. It drives the
extension itself while the diagnostic runs, whatever TX_CTRL.DIAG_EXT_EN and
TX_CTRL.DIAG_EXT_PAIR hold. After each
pass the coefficient operation control takes a snapshot of that pair's echo
canceller into the shadow buffer and then lets the diagnostics unit scan it,
one word per clock. COEF_STATUS.BUSY is set from the sequencer's request to
the end of the scan, so the window answers PSLVERR and no command is accepted
in that time. When the scan of the second pass ends, IRQ_STATUS.DIAG_DONE is
set and DIAG_RESULT holds the result of both passes, as *Link diagnostics*,
Fault location, defines it: TAP counts line positions from 0 to 143 with the
extension included, and AMPLITUDE and THRESH compare used coefficient values
in 1/16 slicer unit. If a scan does not end within 255 clocks, the operation
ends anyway, and DIAG_RESULT keeps its previous value. In 100BASE-TX mode the
echo cancellers are gated, so the request is refused at once with DIAG_DONE
and no scan. A software command written in the same clock as the sequencer's
request goes first. A reset during a scan aborts it as described above and
ends the diagnostic. After an APB reset the diagnostics unit still reads the
shadow buffer to the end of its pass, but the sequencer returns to idle.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Snapshot against preload
     - Only one operation runs at a time. The second command answers PSLVERR
       and has no effect.
   * - Snapshot across a retrain or a bank clear
     - The snapshot completes. It holds the coefficients as they stood at its
       first transfer clock, including every clear or update issued before.
   * - Preload while the sequencer is not idle
     - Ends with an error and writes nothing.
   * - Link enable set during a preload
     - The preload stops with an error and the bank is cleared before use,
       see `Preload`_.
   * - Command during core reset
     - PSLVERR, no effect. Registers that do not need the core work normally.
   * - Command while busy
     - PSLVERR, no effect, whether the busy operation is yours or a
       diagnostic scan.
   * - Operation on a gated filter
     - Ends with an error and writes nothing.
   * - Software write to a value the core also drives
     - Live values are never written by software. The held registers are
       loaded into the core only at the start of a training with
       CTRL.USE_LOADED and HELD_VALID. AGC.PGA_MANUAL_EN overrides the AGC and
       GEAR_CTRL.MANUAL overrides the gear timers from the next clock.
   * - W1C write against a new event
     - The event wins and the bit stays set.
   * - Counter clear against an increment
     - The counter holds that clock's increment.
   * - DIAG_CTRL.PGA or AGC.PGA_MANUAL written during or after a cable
       diagnostic
     - While the diagnostic runs, the PGA code stays at the diagnostic's code,
       taken at its start. In idle after it, the code is AGC.PGA_MANUAL from
       the clock after the write while AGC.PGA_MANUAL_EN is set, and the
       diagnostic's code otherwise, until the next training attempt begins. A
       new diagnostic takes the new DIAG_CTRL.PGA at its start.
   * - TX_CTRL.DIAG_EXT_EN or DIAG_EXT_PAIR written during a cable diagnostic
     - Takes effect when the diagnostic returns to idle.
   * - Command and diagnostic request in one clock
     - Your command runs first and the diagnostic snapshot and scan follow
       when it ends.
   * - Restart
     - CTRL.RESTART is a one-clock pulse to the sequencer, which acts on its
       rising edge as *Startup sequencer*, Restarts, gives. It has no effect
       while ``core_rst_n`` is low. A restart during a bank clear of the
       quiet state never cuts that clear, and the next attempt still gets the
       clear that its type requires (*Startup sequencer*, Coefficient
       clearing).

.. include:: formats.rst
