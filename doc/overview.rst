Design overview
===============

Dannevirke-DSP is the receive DSP of a dual-polarization coherent receiver for
38.4 GBd DP-QPSK, DP-16QAM and DP-64QAM. It is a straight pipeline of eleven
units on one clock. Each clock it can take one beat of four ADC tributaries
(2P samples each) and hand one beat of LLRs to the FEC (P symbols per
polarization, six 5-bit LLR slots each). P is the ``SPC`` parameter: 64 in the
product, 8 for most tests and 4 for formal proofs.

.. code-block:: text

    ADC ─► fe ─► cdc ─► rsm ─► meq ─► foe ─► cpr ─► frm ─► dmp ─► AXI4-Stream
                  │bins  ▲      ▲│     ▲ │     │▲      │
                  ▼      │      │└─►mup┼─┼─────┘│      │
                 ted ────┘ NCO  └─taps─┘ │      │      │
                  └─tone metric─► cdc    └fine──┘ frame timebase, ±Rs/4
    APB3 ◄──► ctl: registers, sequencer, monitors, interrupts ──► irq

No stream has backpressure. A missing beat is marked by its valid bit, and
idle beats are created only by the ADC (valid low) and by the resampler's
gearbox.

Parameters
----------

=========  ====================  ===========================================
Parameter  Values                Effect
=========  ====================  ===========================================
SPC        4, 8, 16, 32, 64      Symbols per polarization per clock (P)
NFFT       power of two, >= 4P   Overlap-save frame N, span up to (N-2P)/2
CDC_EN     1, 0                  0 keeps only the forward FFT and a delay
QAM64_EN   1, 0                  0 removes 64QAM and halves the phase search
SNAP_EN    1, 0                  0 removes the snapshot buffer
=========  ====================  ===========================================

The product build is P=64 with N=256. Tests with the example channel's
dispersion of 48 symbols run at P=8 with N=128, and fast tests at P=8 with
N=32.

Clock and reset
---------------

There is one clock, ``clk``. The external ``rst_n`` is synchronized by a
two-flop wrapper (asynchronous assertion, synchronous release) and every unit
registers the synchronized reset once more before use. Inside the units reset
is synchronous. Control state is reset: valid bits, counters, state machines,
loop integrators, NCOs, tap registers and configuration. Pipeline data is not
reset and has no meaning while its valid bit is low.

A unit that reads history from earlier beats (overlap-save frame, skew window,
Farrow window, equalizer window, phase-search window, previous symbol) keeps a
history-valid bit per window, cleared by reset. Each unit chapter says whether
the unit holds its output invalid or treats the missing history as zero until
the history has filled. Either way no value that was never written reaches a
loop integrator.

A pulse on ``acq_restart`` (one clock, from the APB write of ACQ_START)
reinitializes every loop. It clears loop integrators and history-valid bits
exactly as reset does, but leaves configuration alone.

Latency convention
------------------

Every unit chapter gives its latency in clocks. A latency of L means that a
valid input beat presented at clock t produces its output beat at clock t+L,
where the input is sampled at the rising edge that ends clock t. The chapters
also give, for each feedback value, the first beat that uses it, counted the
same way. The reference model steps clock by clock at beat granularity and
uses these figures, so a loop only matches bit for bit when every figure is
right.

Streams
-------

Every stream has a valid bit. Buses are flat vectors. Complex words pack the
real part in the low half and the imaginary part in the high half, each in
two's complement: word ``{Q, I}``. Lane 0 is the earliest in time.

==============  ===========  ===================================================
Stream          From → to    Content of a valid beat
==============  ===========  ===================================================
samples         fe → cdc,    2 x 2P complex samples of 10 bits, index
                cdc → rsm    ``pol*2P + lane``, suspect bit
bins            cdc → ted    2 x N complex bins of 12 bits, index ``pol*N + k``,
                             natural bin order (DC at k=0), bank id, offset
timing          ted → rsm    NCO phase and step for the resampler
tone metric     ted → cdc    unsigned clock-tone magnitude, bank id of its bins
pairs           rsm → meq    2 x 2P samples at two per symbol, on-time sample
                             in even lanes, suspect bit
symbols         meq → foe,   2 x P complex symbols of 10 bits, index
                foe → cpr,   ``pol*P + lane``, beat number, suspect bit
                cpr → frm
windows         meq → mup    the equalizer input samples used by the gradient
                             lanes, with the beat number
taps            mup → meq    4 x 15 complex taps of 12 bits, window offset
phasors         foe → cpr    derotation phasor of each gradient lane
decisions       cpr → mup    decision and total derotation phasor per gradient
                             lane and polarization, beat number
residual phase  cpr → foe    phase trend per beat for the fine loop
timebase        frm → cpr    per polarization: frame offset, swap, conjugation,
                             in-sync
correction      frm → foe    a ±Rs/4 step of the frequency word
noise measure   dmp → cpr    ``sig_pow`` and ``noise_var`` per FRM output, for
                             the target of the CPR's input gain
gains           cpr → mup    a_X and a_Y of the CPR's input multiply, 1.0 = 4096
frame           frm → dmp    2 x P aligned symbols, erasure and known-symbol
                             flags, the known symbol's quadrant, frame start
LLRs            dmp → port   AXI4-Stream, see the interface chapter
==============  ===========  ===================================================

Polarization index 0 is X and 1 is Y. Polarization X of a bus always comes
first (low bits).

Beat number
~~~~~~~~~~~

From the MEQ output on, every beat carries a beat number, the count of valid
MEQ output beats modulo 8192/P. The first valid MEQ output beat after reset or
after ``acq_restart`` is beat 0. A unit that pairs a beat with a result coming
back from downstream (the MUP with the decisions of the CPR, the FRM with its
own timebase) pairs them by beat number, never by counting clocks, because the
phase search's look-ahead makes its latency depend on the idle beats in
flight.

Gradient lanes
~~~~~~~~~~~~~~

The equalizer update averages its gradient over the first S lanes of each
beat, S = min(P, 16). The windows, phasors and decisions streams carry these S
lanes only, with index ``pol*S + lane`` where a bus has both polarizations.

Phasors
~~~~~~~

A phasor is a complex word of two 12-bit signed parts in which 1.0 is 1024.
Derotation multiplies a symbol by the phasor. The decisions stream carries the
total derotation phasor, the product of the FOE's and the CPR's phasors for
that symbol, so that the decision is the nearest constellation point to the
MEQ output times that phasor. The phasor leaves out the CPR's unwrapped
quadrant, which the decision path does not use. The MUP rotates its decision-directed error back into
the MEQ output domain with the conjugate of the same phasor.

Signal levels
-------------

The ADC runs at or above twice the symbol rate, from 0 to +1,000 ppm fast. The
resampler then yields at most 2P samples a beat on average, so the gearbox
only idles. An ADC slower than that overflows the gearbox.

The FE's AGC drives every tributary to a mean power of 64² (an RMS of 64 LSB
of its 10-bit output), which leaves 18 dB of headroom for peaks. The CDC and
the resampler have unit gain, so the equalizer input has the same level. The
equalizer converges to the constellation scale below, which needs a gain of
about two.

Constellation scale
-------------------

The MEQ drives its outputs to one fixed scale, which the MUP, CPR, FRM and DMP
share. Each modulation is a square QAM whose points lie on a grid of step 2D,
at the levels L·D with L odd. D is chosen so that the mean power per dimension
is close to 128² for every modulation.

==========  ====  =============  ====================
Modulation  D     Levels L       Corner amplitude A
==========  ====  =============  ====================
QPSK        128   ±1             128
16QAM       57    ±1, ±3         171
64QAM       28    ±1 ... ±7      196
==========  ====  =============  ====================

Symbols are 10-bit signed, so the largest corner leaves 8 dB of headroom.
Hard decisions slice at the even multiples of D and saturate at the outer
levels.

Gray mapping and bit order
--------------------------

Each dimension carries m bits (m = 1, 2, 3 for QPSK, 16QAM, 64QAM). For a
level index i from 0 (most negative) to 2^m - 1, the level is
L = 2i - (2^m - 1) and its label is the Gray code i XOR (i >> 1), most
significant bit first. A symbol's label is the I label followed by the Q
label. LLR slot s of a symbol carries label bit s, so slots 0 to m-1 belong to
I (most significant first), slots m to 2m-1 belong to Q, and the slots from 2m
to 5 are zero. A positive LLR means bit 0.

For example, the 16QAM symbol (+57, -171) has I index 2 (label 11) and Q
index 0 (label 00), so its label is 1100.

Superframe
----------

A superframe is 8,192 symbols per polarization. Symbols 0 to 63 are the
training word, a different sequence for X and Y. Every symbol whose index is a
multiple of 32 from 64 to 8,160 is a pilot, 254 per polarization. The other
7,874 symbols are payload. Training and pilot symbols are corner points
(±A, ±A) of the active modulation.

The sequences come from a 9-bit linear feedback shift register. From state s,
each step outputs o = s[8] XOR s[4] and moves to s = {s[7:0], o}. A sequence
of n symbols takes 2n output bits, and symbol j uses bit 2j for I and bit 2j+1
for Q, with bit 0 giving -A and bit 1 giving +A, which is the Gray map above
with m = 1.

========================  ======  =======
Sequence                  Seed    Symbols
========================  ======  =======
X training word           0x00E   64
Y training word           0x05C   64
X pilots, in order        0x1FF   254
Y pilots, in order        0x0AA   254
========================  ======  =======

The two training words were chosen so that, over their 63 differential
quadrant steps, no wrong hypothesis (the other word, or either word
conjugated) and no shift of up to 19 symbols matches more than 26 steps.

Channel conventions
-------------------

The transmit pulse is root-raised-cosine with roll-off β = 0.2, so the
occupied band is (1+β)Rs. The dispersion span S is the spread of group delay
across the occupied band, in symbols. The channel applies

.. math::

    H(f) = \exp\left(j \pi S \frac{(f/R_s)^2}{1+\beta}\right)

whose group delay changes by S symbols between the band edges at
±(1+β)Rs/2. A positive ``--cd`` of the channel model is a positive S, and the
register CD_SPAN holds S in units of 1/8 symbol.

Frequency offsets are given in hertz at 38.4 GBd. The spectral offset on the
bins stream is a signed fraction of the sample rate Fs = 2Rs, in units of
Fs/65,536, so ±Rs/8 is ±4,096.

Suspect bit
-----------

The FE marks a beat as suspect when it sees a sudden power drop or a clipping
burst, and also marks the beat before it, because a drop late in a beat may
only show in the next. It holds the bit for the settling time of its loops
after the power returns. The bit travels in-band with the data. Each unit that
reads a window of earlier or later beats ORs the bit over that window: the CDC
over its overlap-save frame, the gearbox over the input beats that fed an
output beat, the MEQ over its window and the CPR over its 33-symbol window.
The FRM erases every symbol of a suspect beat. Each unit chapter gives its
window in beats.
