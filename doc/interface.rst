Interface
=========

Dannevirke-DSP has one clock, three streams and one register port. ADC beats
come in with a valid bit, LLR beats leave on an AXI4-Stream master with no
TREADY, and firmware reaches the registers over APB3. Every port is sampled
or driven on the rising edge of ``clk``. P below is the ``SPC`` parameter.

Ports
-----

==================  =========  ===========  =====================================
Port                Direction  Width        Meaning
==================  =========  ===========  =====================================
``clk``             in         1            The only clock, 600 MHz in the product
``rst_n``           in         1            Reset, active low, see Reset
``adc_valid``       in         1            The ADC beat on the four buses is valid
``adc_xi``          in         16P          2P samples of tributary XI
``adc_xq``          in         16P          2P samples of tributary XQ
``adc_yi``          in         16P          2P samples of tributary YI
``adc_yq``          in         16P          2P samples of tributary YQ
``s_apb_psel``      in         1            APB3 select
``s_apb_penable``   in         1            APB3 enable
``s_apb_pwrite``    in         1            APB3 direction, 1 for a write
``s_apb_paddr``     in         12           APB3 byte address
``s_apb_pwdata``    in         32           APB3 write data
``s_apb_prdata``    out        32           APB3 read data
``s_apb_pready``    out        1            APB3 ready
``s_apb_pslverr``   out        1            APB3 error
``m_axis_tvalid``   out        1            The LLR beat is valid
``m_axis_tdata``    out        60P          LLRs, see LLR stream
``m_axis_tuser``    out        2P+1         Frame start and erasures
``irq``             out        1            Interrupt, active high level
==================  =========  ===========  =====================================

ADC stream
----------

An ADC beat is taken on every rising edge at which ``adc_valid`` is high.
There is no ready signal, so a beat presented while the block is in reset is
dropped. Each tributary bus holds 2P samples of 8-bit two's complement, sample
``j`` at bits ``[8j +: 8]``, and sample 0 is the earliest in time. The four
buses of a beat cover the same 2P sampling instants. The codes -128 and +127
count as clipped.

LLR stream
----------

A beat with ``m_axis_tvalid`` high carries P symbols of each polarization.
``m_axis_tvalid`` is low on idle beats and while the block is in reset, and
``m_axis_tdata`` and ``m_axis_tuser`` carry no meaning while it is low. The
stream has no TREADY, so the FEC must take every valid beat.

Symbol ``idx = pol*P + lane`` (pol 0 is X, 1 is Y, lane 0 is the earliest) is
placed at ``m_axis_tdata[idx*30 +: 30]``. Its LLR slot ``s`` (0 to 5) is at
``m_axis_tdata[idx*30 + 5*s +: 5]``. An LLR is 5-bit two's complement in the
range -15 to +15, and a positive value means the bit is 0. Slot ``s`` carries
bit ``s`` of the symbol's Gray label as the overview chapter defines it
(I bits first, most significant first, then Q bits), and the slots past 2m
are zero.

================================  ===================================================
Bit of ``m_axis_tuser``           Meaning
================================  ===================================================
``[0]``                           Frame start: lane 0 of both polarizations holds
                                  superframe symbol 0. Set while the framer is in
                                  sync, erased beats included
``[1+k]``, k = 0 to P-1           Lane ``k`` of polarization X is erased
``[1+P+k]``, k = 0 to P-1         Lane ``k`` of polarization Y is erased
================================  ===================================================

An erased symbol has all six slots zero, and an unerased symbol has no zero
in the slots its modulation uses. Every symbol is erased while the
acquisition sequencer is in any state other than LOCKED.

Reset
-----

The block has one clock domain and one reset. ``rst_n`` can be asserted at any
time for one clock or more. It passes through a two-flop synchronizer
(asynchronous assertion, synchronous release) and every unit registers the
synchronized reset once more before using it. Reset clears all control state
(valid bits, counters, state machines, loop integrators, configuration
registers) to the reset values given in this chapter. It does not clear
pipeline data.

Number the rising edges of ``clk`` after ``rst_n`` falls E1, E2, and so on,
E1 being the first edge after the fall. Number the rising edges that sample
``rst_n`` high again R0, R1, R2, and so on. The synchronizer output falls with
``rst_n`` and rises at R1, and every unit's own copy follows one edge later.

==================  ===================================================================
Port or state       Behaviour
==================  ===================================================================
``s_apb_pready``    Low from the moment ``rst_n`` falls, combinationally, up to R3.
                    No access takes effect in that time.
``m_axis_tvalid``   Can still be high in the clock after E1, low from E2 on. After
                    the release it stays low until the first beat taken at R3 has
                    passed through the pipeline.
``irq``             Can still be high in the clock after E1, low from E2 on, because
                    INT_STATUS and INT_ENABLE are cleared at E2.
ADC beats           A beat sampled at E1 is dropped inside the FE. Beats sampled from
                    E2 up to R2 are ignored, and the first beat taken is the one
                    sampled at R3.
Unit state          Values sampled at E1 and E2 can be from before the reset (at
                    power-up they are arbitrary). Every unit applies reset at each
                    edge from E2 up to and including R2, so every value sampled from
                    E3 up to R3 is a reset value. The units run normally from R3.
==================  ===================================================================

The first APB access after reset completes normally. An access takes effect
at R3 at the earliest and completes at R4. An access phase that has begun
before R3 (its setup phase as early as the clock that ends at R0) takes effect
at R3 and completes at R4, and one whose setup phase ends at R3 or later runs
as usual. After reset the sequencer is in IDLE and stays there until firmware
writes ACQ_START.

APB3 port
---------

The port is an APB3 slave with 32-bit data and a 12-bit byte address. Every
register is one aligned 32-bit word, and byte lanes are not supported. Every
transfer has exactly one wait state:

=================  ===========  ===================================================
Clock              PREADY       What happens at the rising edge that ends it
=================  ===========  ===================================================
Setup              low          The address is decoded
Access, first      low          The access takes effect (the action edge)
Access, second     high         The transfer completes with PRDATA and PSLVERR
=================  ===========  ===================================================

A write changes its register at the action edge, and a read returns the value
that the register holds in the first access clock, just before the action
edge. Read side effects
(a clear-on-read, the monitor latch of a STATUS read) also happen at the
action edge. PSLVERR and PRDATA are meaningful only while PREADY is high.
PRDATA is zero for a write and for a transfer that ends with PSLVERR.

A transfer ends with PSLVERR in any of these cases, and then the transfer
changes nothing (no register, counter, interrupt or sequencer state, and no
side effect of a read):

* the address is not in the register map, or ``s_apb_paddr[1:0]`` is not zero;
* a write to a read-only register;
* a MODE write whose modulation is reserved (3) or is 64QAM in a build without
  64QAM;
* a CD_CTRL write whose mode is reserved (3);
* a SKEW write with a field outside -8 to +8;
* an ACQ_CTRL write that sets both ACQ_START and ACQ_STOP;
* a SNAP_CTRL write whose source is reserved (3), or any SNAP_CTRL write
  while a capture runs;
* a read of SNAP_DATA while a capture runs;
* any access to a feature that is built out: CD_CTRL, CD_SPAN, CD_EST and
  TIMEOUT_CD_SCAN in a build without the dispersion compensator, and
  SNAP_CTRL, SNAP_ADDR and SNAP_DATA in a build without the snapshot buffer.

Bits that a register does not define are ignored on a write and read as zero.

Register map
------------

Access types are RO (read only), RW (read and write), W1C (write one to
clear), RC (read only, cleared by its read) and WO (write only, reads as zero).

=======  =================  ======  =========================================
Address  Name               Access  Content
=======  =================  ======  =========================================
0x000    BUILD              RO      Build parameters and features
0x004    STATUS             RO      Lock, state, cause and sticky errors
0x008    ACQ_CTRL           WO      Acquisition actions
0x00C    INT_STATUS         W1C     Interrupt events
0x010    INT_ENABLE         RW      Interrupt enables
0x020    MODE               RW      Modulation and pilots (shadowed)
0x024    CD_CTRL            RW      Dispersion setting source (shadowed)
0x028    CD_SPAN            RW      Manual dispersion span (shadowed)
0x02C    SKEW               RW      Tributary skew (shadowed)
0x030    LOS_LEVEL          RW      Loss-of-signal power level (shadowed)
0x034    TONE_THR           RW      Timing-lock tone threshold (shadowed)
0x038    FOE_LEN            RW      Coarse offset accumulation (shadowed)
0x03C    PA_LEN             RW      Pilot phase filter length (shadowed)
0x040    RDE_DWELL          RW      Dwell of EQ_RDE (shadowed)
0x044    DD_DWELL           RW      Lock qualification dwell (shadowed)
0x048    EQ_CTRL            RW      Equalizer tap management (shadowed)
0x04C    DQ_THR             RW      Decision-quality thresholds (shadowed)
0x050    DQ_WIN             RW      Decision-quality collapse window (shadowed)
0x054    CPR_CTRL           RW      Phase search winner-jump flag (shadowed)
0x084    TIMEOUT_SIGNAL     RW      Timeout of SIGNAL (shadowed)
0x088    TIMEOUT_CD_SCAN    RW      Timeout of CD_SCAN (shadowed)
0x08C    TIMEOUT_TIMING     RW      Timeout of TIMING (shadowed)
0x090    TIMEOUT_EQ_CMA     RW      Timeout of EQ_CMA (shadowed)
0x094    TIMEOUT_FO_COARSE  RW      Timeout of FO_COARSE (shadowed)
0x098    TIMEOUT_EQ_RDE     RW      Timeout of EQ_RDE (shadowed)
0x09C    TIMEOUT_FRAME      RW      Timeout of FRAME (shadowed)
0x0A0    TIMEOUT_EQ_DD      RW      Timeout of EQ_DD (shadowed)
0x100    SNR_EST            RO      SNR per polarization (latched set)
0x104    FO_EST             RO      Frequency offset (latched set)
0x108    CD_EST             RO      Dispersion estimate (latched set)
0x10C    DGD_EST            RO      Differential group delay (latched set)
0x110    SLIP_CNT           RC      Cycle slips
0x114    RETRY_CNT          RC      Acquisition retries
0x118    RESEED_CNT         RC      Re-seeds of the equalizer's Y row
0x11C    DQ_CNT             RC      Decision-quality fall-backs
0x120    CLIP_CNT_XI        RC      Clipped samples of XI
0x124    CLIP_CNT_XQ        RC      Clipped samples of XQ
0x128    CLIP_CNT_YI        RC      Clipped samples of YI
0x12C    CLIP_CNT_YQ        RC      Clipped samples of YQ
0x200    SNAP_CTRL          RW      Snapshot source, triggers and status
0x204    SNAP_ADDR          RW      Snapshot read address
0x208    SNAP_DATA          RO      Snapshot entry, advances SNAP_ADDR
=======  =================  ======  =========================================

The timeout of state code ``s`` is at ``0x080 + 4*s``. The three snapshot
registers exist only in a build with the snapshot buffer (``SNAP_EN`` = 1).

BUILD
~~~~~

=======  =========  =====  ====================================================
Bits     Field      Reset  Meaning
=======  =========  =====  ====================================================
[7:0]    SPC        P      Symbols per polarization per clock
[23:8]   NFFT       N      Overlap-save frame length
[24]     CDC        build  1 when the dispersion compensator is built
[25]     QAM64      build  1 when 64QAM is built
[26]     SNAP       build  1 when the snapshot buffer is built
[27]     DGD        1      1 when the DGD monitor is built (every build)
=======  =========  =====  ====================================================

STATUS
~~~~~~

STATUS is read live. Every read of STATUS also latches the monitor set (see
Monitors), so the customer's sequence of polling STATUS and then reading the
monitors reads one consistent set.

=======  ==============  =====  ===============================================
Bits     Field           Reset  Meaning
=======  ==============  =====  ===============================================
[0]      LOCKED          0      The sequencer is in LOCKED
[1]      LOS             0      Loss of signal from the FE
[2]      FE_SETTLED      0      The FE loops have settled
[3]      TIM_LOCK        0      The timing loop reports lock
[4]      EQ_CONV         0      The equalizer reports convergence
[5]      FRM_SYNC        0      The framer is in sync
[6]      TAP_LIMIT       0      The equalizer taps need a shift beyond the
                                window offset range (level)
[11:8]   STATE           0      Sequencer state code
[15:12]  CAUSE           0      Cause of the last fall-back
[16]     ERR_GB_OVF      0      Sticky: gearbox overflow seen
[17]     ERR_CD_FAIL     0      Sticky: dispersion scan failed
[18]     ERR_TIMEOUT     0      Sticky: a state timed out
[19]     ERR_TIM_LOSS    0      Sticky: timing loss seen
[20]     ERR_FRM_LOSS    0      Sticky: frame loss seen
[24]     PA_X            0      The last valid beat of CPR output X was
                                pilot-aided
[25]     PA_Y            0      The same for CPR output Y
=======  ==============  =====  ===============================================

LOCKED alone does not mean that symbols are released. The framer's release
rule decides each slot (framer chapter).

Bits [6:1], [24] and [25] show the unit status inputs one clock late. The sticky errors are
set by the same conditions as the interrupt events of the same name and are
cleared only by ACQ_START and by reset. A sticky error set in the same clock
as an ACQ_START stays set.

====  ==========  ==========
Code  State       Cause
====  ==========  ==========
0     IDLE        NONE
1     SIGNAL      TIMEOUT
2     CD_SCAN     LOS
3     TIMING      TIMING
4     EQ_CMA      OVERFLOW
5     FO_COARSE   FRAME
6     EQ_RDE      CD_FAIL
7     FRAME       STOP
8     EQ_DD       QUALITY
9     LOCKED
====  ==========  ==========

CAUSE is set by every fall-back and by ACQ_STOP (STOP), and ACQ_START sets it
to NONE.

ACQ_CTRL
~~~~~~~~

=======  =========  ===========================================================
Bit      Field      Action when written as 1
=======  =========  ===========================================================
[0]      ACQ_START  Copy the whole shadow set into the active set, pulse the
                    acquisition restart, clear the sticky errors and the
                    cause, and enter SIGNAL
[1]      ACQ_STOP   Enter IDLE and set the cause to STOP
[2]      COMMIT     Copy the shadow set, except MODE, CD_CTRL and PA_LEN, into
                    the active set
[3]      MON_LATCH  Latch the monitor set
=======  =========  ===========================================================

Several bits can be set in one write, and they all act at the same action
edge, except that ACQ_START together with ACQ_STOP gets PSLVERR. ACQ_START
with COMMIT acts as ACQ_START. ACQ_CTRL reads as zero.

INT_STATUS and INT_ENABLE
~~~~~~~~~~~~~~~~~~~~~~~~~

INT_STATUS holds one bit per event. An event sets its bit, and a write of 1
clears it. ``irq`` is the OR of INT_STATUS AND INT_ENABLE, so it is a level
that stays high until firmware clears the bits or disables them. INT_ENABLE is
not shadowed and takes effect at its action edge. Both reset to zero.

=====  ==============  ======================================================
Bit    Event           Set by
=====  ==============  ======================================================
0      LOS             LOS rising
1      LOCK_GAINED     The sequencer entering LOCKED
2      LOCK_LOST       The sequencer leaving LOCKED, for any reason
3      GB_OVF          Every clock with a gearbox overflow
4      CD_FAIL         The dispersion scan's fail flag rising
5      TIMEOUT         A state timeout
6      FRM_LOSS        Every clock with a frame loss
7      SLIP            Every clock with a confirmed cycle slip
8      TIM_LOSS        Every clock with a timing loss
9      DEGEN           The framer's degenerate-polarization flag rising
10     TAP_LIMIT       The MUP's tap-limit flag rising
11     QUALITY         A decision-quality fall-back of the sequencer
=====  ==============  ======================================================

A unit status input that is high at rising edge E sets its bit at edge E+1, so
``irq`` follows one clock later (at E+1 the bit is set, and ``irq`` is high in
the clock after E+1). The sequencer's own events (bits 1, 2, 5 and 11) set their
bits at the edge at which the state changes.

Shadowed configuration
~~~~~~~~~~~~~~~~~~~~~~

Every register from MODE to TIMEOUT_EQ_DD, EQ_CTRL, DQ_THR, DQ_WIN and
CPR_CTRL included, has a shadow
copy and an active copy. A write lands in the shadow, and a read returns the shadow. The units
see only the active copy. COMMIT copies every shadow except MODE, CD_CTRL and
PA_LEN into the active set at its action edge, and ACQ_START copies all of
them, so MODE (PILOTS included), CD_CTRL and PA_LEN take effect only through
ACQ_START. The units see the new
active set from the clock after the action edge. Reset sets both copies to
the reset value.

==================  =======  ==============  ========================================
Register            Bits     Reset           Field
==================  =======  ==============  ========================================
MODE                [1:0]    0               MOD: 0 QPSK, 1 16QAM, 2 64QAM, 3 reserved
MODE                [4]      0               PILOTS: pilot-aided phase recovery on
CD_CTRL             [1:0]    0               CD_MODE: 0 manual, 1 held, 2 scan,
                                             3 reserved
CD_CTRL             [15:8]   0               SCAN_RANGE: half-width of the scan
                                             around CD_SPAN, whole symbols, 0 for
                                             the build's limit (N-2P)/2
CD_SPAN             [11:0]   0               Manual span, signed, 1/8 symbol
SKEW                [4:0]    0               XI skew, signed samples, -8 to +8
SKEW                [12:8]   0               XQ skew
SKEW                [20:16]  0               YI skew
SKEW                [28:24]  0               YQ skew
LOS_LEVEL           [15:0]   64              LOS power level, FE power meter units
TONE_THR            [15:0]   N/2 or N        Timing-lock threshold on the tone metric
FOE_LEN             [3:0]    13 - log2 P,    Coarse offset accumulation, log2 beats,
                             at most 10      values above 10 act as 10
PA_LEN              [3:0]    8               Pilot phase filter length, in pilots
RDE_DWELL           [19:0]   256 x 64/P      EQ_RDE dwell, clocks
DD_DWELL            [19:0]   256 x 64/P      EQ_DD qualification dwell, clocks
EQ_CTRL             [0]      1               RECENTRE_EN: the MUP may shift the taps
EQ_CTRL             [1]      1               RESEED_EN: the MUP may re-seed the Y row
EQ_CTRL             [2]      1               TRACK_EN: the MUP may use its
                                             second-order tap tracking in EQ_DD
                                             and LOCKED
DQ_THR              [15:0]   3072            DQ_ENTER: highest decision-quality
                                             measure that lets FRAME and EQ_DD
                                             advance, 4,096 per D^2 (0.75 D^2)
DQ_THR              [31:16]  3584            DQ_COLLAPSE: measure above which
                                             EQ_DD and LOCKED count towards a
                                             fall-back (0.875 D^2)
DQ_WIN              [19:0]   256 x 64/P      Clocks above DQ_COLLAPSE before a
                                             decision-quality fall-back
CPR_CTRL            [0]      1               WJ_EN: the phase search flags winner
                                             jumps
CPR_CTRL            [12:8]   6 or 3          WJ_THR: winner jump that raises the
                                             flag, in test phases (3 without
                                             64QAM, the same angle)
TIMEOUT_SIGNAL      [19:0]   256 x 64/P      Timeout, clocks
TIMEOUT_CD_SCAN     [19:0]   6000 x 64/P     Timeout, clocks
TIMEOUT_TIMING      [19:0]   1024 x 64/P     Timeout, clocks
TIMEOUT_EQ_CMA      [19:0]   4096 x 64/P     Timeout, clocks
TIMEOUT_FO_COARSE   [19:0]   see below       Timeout, clocks
TIMEOUT_EQ_RDE      [19:0]   1024 x 64/P     Timeout, clocks
TIMEOUT_FRAME       [19:0]   768 x 64/P      Timeout, clocks
TIMEOUT_EQ_DD       [19:0]   1024 x 64/P     Timeout, clocks
==================  =======  ==============  ========================================

The acquisition budget is counted in symbols, so the reset values of the
dwells and timeouts scale with 64/P (at P=8, TIMEOUT_FRAME resets to 6,144).
FOE_LEN follows the same rule, so the coarse offset estimate averages
2^FOE_LEN x P = 8,192 symbols at every P from 8 to 64 (FOE_LEN 7 at P=64, 10
at P=8), and at P=4 the limit of 10 leaves it 4,096 symbols. The estimate
counts beats, up to 1,024 of them, so TIMEOUT_FO_COARSE resets to the larger
of 512 x 64/P and 2,048 (2,048 at P=64, 4,096 at P=8). TONE_THR resets to
about a quarter of the tone metric of a clean signal at the build's N, which
is N/2 when log2 N is even and N when it is odd (32 at N=32, 128 at N=128 and
N=256).
The 20-bit field is the hardware upper bound of every timeout and dwell,
1,048,575 clocks. The dwell and timeout rules are given in the control
chapter.

Monitors
~~~~~~~~

SNR_EST, FO_EST, CD_EST and DGD_EST form the latched monitor set. A STATUS
read or a MON_LATCH write copies all four live values into the set at one
action edge, and reads of the four registers return the set until the next
latch. They
read zero until the first latch after reset.

========  =======  ===================================================================
Register  Bits     Content
========  =======  ===================================================================
SNR_EST   [15:0]   SNR of polarization X in dB, signed, 1/256 dB per LSB
SNR_EST   [31:16]  SNR of polarization Y, same format
FO_EST    [31:0]   Carrier frequency offset, signed, Rs/2^20 per LSB (36.62 kHz at
                   38.4 GBd), sign-extended from 20 bits
CD_EST    [31:0]   Dispersion span of the active bank, signed, 1/8 symbol per LSB,
                   after the clamp to ±1,023, sign-extended from 12 bits
DGD_EST   [15:0]   Differential group delay seen in the equalizer taps with the
                   framer's alignment, unsigned, 1/256 symbol per LSB (0 to 7 symbols)
========  =======  ===================================================================

The SNR is Es/N0 of the active modulation, computed once per superframe from
the demapper's signal power and noise variance of the known symbols, with
their amplitude fitted, as the control chapter describes bit for bit. It
reads -32,768 (0x8000) when the signal power is no larger than the noise
variance. It holds a measure from the first STATUS read that sees LOCKED,
with DD_DWELL at its reset value, and the control chapter gives the accuracy
measured on channels. CD_EST is the span
that the CDC built its active bank from, after it clamps the span to ±1,023
(about ±128 symbols), so a CD_SPAN beyond that range reads back from CD_EST as
±1,023.

The counters are 32 bits wide and are cleared by their own read (RC). A read
returns the count and restarts it from zero, and an event counted in the
clock of the read's action edge is kept in the new count, so no event is lost
or counted twice. SLIP_CNT, RETRY_CNT, RESEED_CNT and DQ_CNT saturate at
2^32 - 1. The clip
counters are kept by the FE, and the FE chapter says what they do at their
limit. Writing a counter gets PSLVERR.

===========  ==================================================================
Counter      Counts
===========  ==================================================================
SLIP_CNT     Confirmed cycle slips of both output polarizations (a clock in
             which the framer flags both counts two)
RETRY_CNT    State timeouts of the sequencer
RESEED_CNT   Re-seeds of the equalizer's Y row (every clock with the MUP's
             re-seed flag)
DQ_CNT       Decision-quality fall-backs of the sequencer (EQ_DD or LOCKED to
             EQ_RDE with cause QUALITY)
CLIP_CNT_x   Clipped ADC samples of tributary x, counted by the FE
===========  ==================================================================

The control chapter gives how each monitor is computed, with its resolution
and accuracy.

Snapshot buffer
~~~~~~~~~~~~~~~

A build with ``SNAP_EN`` = 1 holds a buffer of 4,096 entries per polarization.
A capture fills it from one tap point at line rate, and firmware then reads it
one entry per SNAP_DATA read. An entry is one complex word, a sample at the FE
tap (so 4,096 samples cover 2,048 symbol periods) and a symbol at the MEQ and
CPR taps. Only valid beats are captured, so the entries of one capture are
consecutive in the stream, idle beats left out.

=======  ==========  ======  =====  ==============================================
Bits     Field       Access  Reset  Meaning
=======  ==========  ======  =====  ==============================================
[1:0]    SRC         RW      0      Tap point: 0 FE output samples, 1 MEQ output
                                    symbols, 2 CPR output symbols, 3 reserved
[4]      TRIG_LOCK   RW      0      Trigger on the sequencer leaving LOCKED
[5]      TRIG_LOS    RW      0      Trigger on LOS rising
[8]      START       WO      0      Start a capture now
[16]     ARMED       RO      0      A trigger is armed and waits for its event
[17]     BUSY        RO      0      A capture runs
[18]     DONE        RO      0      The buffer holds a complete capture
=======  ==========  ======  =====  ==============================================

A SNAP_CTRL write with START set starts a capture at its action edge. A write
with START clear and TRIG_LOCK or TRIG_LOS set arms the trigger, and the
first selected event after the action edge starts a capture at the edge at
which the event sets its INT_STATUS bit (LOCK_LOST or LOS). A capture start
clears ARMED and DONE and sets BUSY, and a write with all three action bits
clear disarms the trigger. The triggers fire once per arming.

The first entry is taken from the first valid beat of the tap point that
the unit samples after the start edge, and the capture ends when 4,096
entries per polarization are written: 2,048/P beats at the FE tap and
4,096/P beats at the MEQ and CPR taps. BUSY falls and DONE rises three clocks
after the edge that takes the last beat. While BUSY is high, SNAP_DATA reads
and every SNAP_CTRL write get PSLVERR.

SNAP_ADDR holds the entry that the next SNAP_DATA read returns: bits [11:0]
are the entry, 0 the earliest, and bit [12] is the polarization (0 X, 1 Y).
Every SNAP_DATA read advances SNAP_ADDR by one, modulo 8,192, so 8,192 reads
from 0 return all of X and then all of Y. A SNAP_ADDR write may come at any
time and takes effect at its action edge.

=======  ==============================================================
Bits     SNAP_DATA
=======  ==============================================================
[15:0]   Real part (I), sign-extended from 10 bits
[31:16]  Imaginary part (Q), sign-extended from 10 bits
=======  ==============================================================

Reset clears SNAP_CTRL and SNAP_ADDR and ends a capture, but not the buffer
itself, whose content has no meaning until DONE is set. A reset in the
middle of a capture leaves DONE clear.

When requests meet
------------------

APB carries one transfer at a time, so two register accesses never meet. The
outcome wherever an access meets the hardware in the same clock:

====================================================  ==================================
Case                                                  Outcome
====================================================  ==================================
INT_STATUS write of 1 at the action edge at which     The event wins, the bit stays set
the same bit is set by an event (QUALITY included)
Counter read at the action edge at which the          The read returns the count before
counter is incremented (DQ_CNT at a                   the increment, and the new count
decision-quality fall-back included)                  starts at one
A write to a shadowed register after COMMIT or        It lands in the shadow only and
ACQ_START                                             waits for the next COMMIT or
                                                      ACQ_START
ACQ_START or ACQ_STOP at the edge at which the        The write wins. The sequencer's
sequencer would change state by itself                own transition, retry or DQ_CNT
                                                      count and TIMEOUT or QUALITY
                                                      event are dropped, but a
                                                      LOCK_LOST event from leaving
                                                      LOCKED is set
Decision-quality fall-back at the edge of a LOS,      The loss wins with its own state
gearbox overflow, timing loss or frame loss           and cause. DQ_CNT and QUALITY
                                                      are left as they are
Decision-quality fall-back at the edge at which       The fall-back wins: EQ_RDE with
EQ_DD would advance to LOCKED or time out             cause QUALITY, no LOCKED, no
                                                      retry and no TIMEOUT event
STATUS read at the edge at which the state changes    STATE and LOCKED show the state
                                                      before the edge
Monitor latch at the edge at which a new SNR, offset  The set gets the value from before
or dispersion value arrives                           the edge
Sticky error set at the action edge of ACQ_START      The error stays set
SNAP_DATA read during a capture                       PSLVERR, SNAP_ADDR stays
SNAP_CTRL write during a capture                      PSLVERR, nothing changes
START and a trigger event at the same edge            One capture, from that edge
Trigger event at the action edge of the SNAP_CTRL     The event is not taken, and the
write that arms it                                    trigger is armed from the next
                                                      clock
SNAP_DATA read at the edge at which an event starts   The read returns the entry from
a capture                                             before the capture and advances
                                                      SNAP_ADDR
MODE value that the build lacks                       PSLVERR, nothing changes
Any access to a built-out feature                     PSLVERR, nothing changes
====================================================  ==================================

Firmware
--------

``sw/dvk_regs.h`` gives every register address and field value, with the
customer's names and with ``DVK_``-prefixed names, and declares the two
accessors that the platform provides. The customer's bring-up sequence
compiles against it as written:

.. code-block:: c

    dvk_wr(MODE, MOD_64QAM | PILOTS_ON);
    dvk_wr(CD_CTRL, CD_SCAN);
    dvk_wr(ACQ_CTRL, ACQ_START);
    while (!(dvk_rd(STATUS) & LOCKED)) ;
    dvk_rd(SNR_EST); dvk_rd(FO_EST); dvk_rd(CD_EST); dvk_rd(SLIP_CNT);

In a build without 64QAM the MODE write gets PSLVERR and the earlier MODE
stays in force. In a build without the dispersion compensator the CD_CTRL
write and the CD_EST read get PSLVERR, and acquisition runs without a scan.
