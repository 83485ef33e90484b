Tap update engine (dvk_mup)
===========================

The MUP adapts the MEQ taps. It keeps master taps at 24 bits, forms one
gradient per beat from the first S = min(P, 16) lanes of both polarizations,
applies it with leakage, and sends the rounded 12-bit taps to the MEQ after
every update. The error is CMA first, then radius-directed (RDE) for 16QAM and
64QAM, then decision-directed LMS (DD), as the sequencer state directs. CMA
and RDE errors come straight from the MEQ output. The DD error needs the
phase search's decision, which arrives later and by beat number, so the MUP
stores the last 32 beats of MEQ output and input window and pairs each
decision with its own beat.

Every decision beat also feeds two running measures. A scalar gain estimate
adds a term to the RDE and DD errors that holds the output at the
constellation scale, and the decision-quality level ``dq_level`` tells the
sequencer how far the outputs lie from their decisions.

The MUP also keeps the taps centred. When the tap energy drifts more than a
symbol off the centre, it shifts every tap by two positions and moves the MEQ
window offset one symbol the other way. When both outputs have converged to
the same input polarization, it re-seeds the Y row as the orthogonal of the X
row. ``cfg_recentre_en`` and ``cfg_reseed_en`` allow the two. They are the
RECENTRE_EN and RESEED_EN bits of EQ_CTRL (Interface, section Shadowed
configuration), and both are set after reset, because the update engine
needs them to keep the taps centred and to separate two outputs that have
converged to one polarization.

With the RDE and DD errors the tap loop is second order. A velocity register
beside every master tap lets the taps follow a rotating polarization state
without a lag (section Second-order tracking). ``cfg_track_en``, the TRACK_EN bit of
EQ_CTRL, allows it and is set after reset.

Ports
-----

=================  ===  ======================================================
Port               Dir  Meaning
=================  ===  ======================================================
seq_state          in   sequencer state, selects the algorithm
cfg_mod            in   modulation, selects the CMA radius and the RDE rings
s_sym_*            in   MEQ output (``m_sym`` of the MEQ), lanes 0 to S-1 used
s_sym_suspect      in   suspect bit of the MEQ output beat (section Suspect
                        beats)
s_win_*            in   MEQ input window and its offset, see the MEQ chapter
s_dec_valid        in   one decision beat from the CPR
s_dec_beat         in   beat number of the decisions
s_dec_data         in   decision per gradient lane, index ``pol*S + lane``
s_dec_phasor       in   total derotation phasor, same index, 1.0 = 1024
m_tap_valid        out  load strobe for the MEQ, one clock per tap set
m_tap_data         out  60 taps, index ``filter*15 + tap``, 1.0 = 512
m_tap_offset       out  window offset in symbols, -2 to +2
eq_conv            out  convergence flag
cfg_recentre_en    in   allows the tap shift
cfg_reseed_en      in   allows the re-seed
cfg_track_en       in   allows the velocity registers of the DD update
s_scale            in   the CPR's gains (CPR port ``m_scale``), a_X in bits
                        13:0 and a_Y in bits 27:14, 1.0 = 4096
tap_limit          out  level, a shift was due with the offset at its limit
reseed_event       out  one clock per re-seed
dq_valid           out  level, ``dq_level`` holds a full average
dq_level           out  mean squared decision error, 4096 = D², 16 bits
=================  ===  ======================================================

Algorithm
---------

The algorithm of a CMA or RDE update is decoded from ``seq_state`` and
``cfg_mod`` in the clock its beat is on ``s_sym``. A DD update is made for a
decision beat that arrives on ``s_dec`` while the decoded algorithm is DD.

==============================  ======  ============
seq_state                       QPSK    16QAM, 64QAM
==============================  ======  ============
IDLE, SIGNAL, CD_SCAN, TIMING   hold    hold
EQ_CMA, FO_COARSE               CMA     CMA
EQ_RDE, FRAME                   CMA     RDE
EQ_DD, LOCKED                   DD      DD
==============================  ======  ============

In hold there are no updates and no leakage, so the taps keep their value. A
fall-back from LOCKED to FRAME keeps the taps and continues with RDE (CMA for
QPSK), and a fall-back to TIMING holds them. A ``cfg_mod`` value of 3 uses the
QPSK constants.

Entering SIGNAL restarts the MUP. In the clock in which ``seq_state`` first
shows SIGNAL after another state, the MUP does exactly what it does in a clock
of ``acq_restart``, so wherever this chapter names ``acq_restart`` that clock
is meant as well. After ACQ_START both fall in the same clock. After a
fall-back to SIGNAL we restart because the next attempt may run on another
dispersion span (the CDC's alias retry, see the CDC chapter, section Retries).
Taps adapted to the wrong span are a poor start there. CMA still converges
from them, but FRAME can then time out on the right span. Only reset,
``acq_restart`` and the entry to SIGNAL reinitialize the taps.

Master taps
-----------

Each filter f (0 = XX, 1 = XY, 2 = YX, 3 = YY) has 15 complex master taps
M_f(k), real and imaginary parts 24-bit signed, with 1.0 = 2^21. The MEQ tap
is T = rnd_sat(M, 12 bits, 12 bits), that is
min(2047, max(-2048, floor((M + 2048) / 4096))) per part.

Reset, ``acq_restart`` and the entry to SIGNAL set the start taps. Every
part is zero except the real parts of the XX and YY filters. Below P = 32
these are the centre spike, M_0(7) = M_3(7) = 2^22 (a tap of 1024, a gain of
two). From P = 32 on they are the low-pass start M_0(k) = M_3(k) = 4096·L(k)
with

============  ===  ===  ===  ===  ===  ===  ===  ===
k             0    1    2    3    4    5    6    7
L(k)          -1   -3   13   12   -65  -23  309  540
============  ===  ===  ===  ===  ===  ===  ===  ===

and L(14 - k) = L(k). L is a root-raised-cosine of roll-off 0.2 sampled at
T/2 under a 17-point Hann window, scaled so that its taps add up to 1024.
Its gain at the band centre is therefore two, as for the spike, and it falls
to a quarter at 0.6/T and below 0.04 from 0.7/T on (frequencies in symbol
rates).

The low-pass start is needed because of the T/2 spacing. The signal
occupies |f| < 0.6/T, and the band from there to 1/T holds only noise. In
that band the gradient of every algorithm scales with the noise power, so
the taps adapt there slower than in the signal band by about the SNR (25
times for 16QAM at 13.7 dB, 90 times for 64QAM at 19.4 dB), and the leakage
of 2^-16 per update is slower still. The taps keep the response they start
with in that band for a long time, and its noise folds into the symbol-rate
output. The spike passes that band at full gain. With one update per beat,
the taps adapt P/8 times slower per symbol at P than at P = 8, and at P = 64
the noise band stayed open for the whole of a 48-superframe run. This was
most of the equalizer's loss with AWGN alone at P = 64 (Verification,
section Penalty budget).

At P = 8 the spike is kept. There the noise band closes within the
acquisition (the 16QAM output with AWGN alone is the same from either
start), while the low-pass start made the 64QAM gain loop less stable. In
the equalizer test (``make test TEST=eq``, DGD and a rotating state at
26 dB) 64QAM settled 1.3 dB lower from it (21.4 dB against 22.7 dB). In a
24-superframe run of the reference model with AWGN alone at P = 8, outside
the test suite, its 64QAM gain fell below 0.5 for the first half of the run.
P = 16 has not been measured with either start.

CMA and RDE error
-----------------

For each gradient lane n < S and polarization p, with y the MEQ output:

1. s = yI² + yQ².
2. R is the CMA radius of the modulation, or for RDE the ring whose index is
   the number of thresholds t with s >= t.
3. r = sat14((R + 32 - s) >>> 6), saturated to -8192..8191. For RDE the
   error takes r' = sat14((R + (C >>> 2) + W_R - s - (s >>> 2) + 32) >>> 6)
   instead, with C the CMA radius, which adds a quarter of the CMA term and
   the gain term W_R (section Gain estimate) to the ring term. The
   dispersion of the convergence flag keeps r.
4. e = rnd_sat(y·r, 8 bits, 12 bits) per part (y·r' for RDE).

=========  ======  ============================================================
Mod        CMA R   RDE rings (thresholds), in D² units with D the grid step
=========  ======  ============================================================
QPSK       32768   none
16QAM      42887   2, 10, 18 (6, 14)
64QAM      45472   2, 10, 18, 26, 34, 50, 58, 74, 98 (6, 14, 22, 30, 42, 54,
                   66, 86)
=========  ======  ============================================================

The ring radii are R = ring·D² (3249 for 16QAM, 784 for 64QAM), and the
thresholds t = floor((R_i + R_i+1) / 2) lie halfway between neighbouring
rings. The CMA radius is round(E|a|^4 / E|a|^2) at the constellation scale.

The ring term alone does not hold the output at the constellation scale. Its
mean pull on a common gain g, E[(R - s)·s], is small and changes sign several
times, because every ring decision moves with g. For 16QAM it has a second
stable point near g = 0.4, and once noise and ISI take g below about 0.75 the
updates carry it there. For 64QAM it is slightly negative for every g from
0.3 to 1.0 at the SNR the receiver targets, so the gain drifts down. The CMA
term pulls towards the scale from every g below it, and a quarter of it
leaves a single stable point, but only between g = 0.85 and 0.97 for both
modulations from the target SNR down to 6 dB below it. A 64QAM output 10 %
low puts half of its decisions on the wrong level, and DD-LMS then pulls it
further down. The gain term W_R moves the stable point towards g = 1, and
because it is zero for QPSK, CMA for QPSK is unchanged.

DD error
--------

For each gradient lane n and polarization p, with d the decision, c the
phasor and y the stored MEQ output of the same beat:

.. math::

    u_I = (d_I c_I + d_Q c_Q + 512) \gg 10, \qquad
    u_Q = (d_Q c_I - d_I c_Q + 512) \gg 10

and, per part with arithmetic shifts,

.. math::

    e = \mathrm{sat}_{12}\left(u - y + ((y\, W_D + 2048) \gg 12)\right)

with W_D the DD gain term (section Gain estimate). Without it this is
d·conj(c)/1024 - y rounded half up, whose stable gain is the MMSE gain
Es/(Es + σ²) at best, and lower where decisions are wrong.

Pairing by beat number
~~~~~~~~~~~~~~~~~~~~~~

Every valid ``s_sym`` beat (with its ``s_win`` beat, which the MEQ sends in
the same clock) is written at the end of its clock into entry
``beat mod 32`` of the beat store, with its beat number and lanes 0 to S-1 of
the output. A decision beat looks up entry ``s_dec_beat mod 32`` in the clock
it arrives. It is used only if that entry is valid and holds exactly that
beat number. The entry of beat b is overwritten at the end of the clock in
which beat b+32 arrives, so with one beat per clock the decision may come up
to 32 clocks after the MEQ output of its beat. Otherwise it is dropped and
counted in an internal saturating 16-bit counter (``dec_drop_reg``, not on a
port). Reset and ``acq_restart``
invalidate every entry.

The windows of the store sit in a one-read, one-write RAM
(``dvk_ram_1r1w``), 1843 bits per entry with the beat's window offset and
58,976 bits in all at S=16. The outputs sit in a second RAM of the same kind,
640 bits per entry and 20,480 bits at S=16. Both are written with the address
of the beat's clock. The window RAM is read with the address of clock q (or
c+3 for CMA and RDE), and the output RAM with the address of every decision
beat that arrives while the decoded algorithm is not hold, so the gain
estimate and ``dq_level`` see decisions while the window RAM serves the CMA
and RDE reads.

Both RAMs register their ports once at the input, with one copy of the
address and enables for every six macros, because a single net to all 41 (or
14) macros is too slow at 600 MHz. A word is therefore written at the end of
the clock after its beat, and the word read with the address of clock q is
registered at the end of q+1. The window path uses that word directly, and
the DD error takes the output word in the clock of the error register (see
the pipeline below), so the clocks of the update are those of a RAM without
input registers. Both ports are delayed alike, so a read of the entry that is
being written in the same clock still returns the old entry, and a decision
32 clocks after its beat is still served. Beat numbers, valid and suspect
bits (15 bits per entry) stay in flops beside the RAM, because a decision is
matched against them in the clock it arrives.

Gradient and update
-------------------

Gradient lane n of output polarization p uses window elements 2n to 2n+14 of
both input polarizations. For filter f = 2p + q and tap k:

.. math::

    G_f(k) = \sum_{n=0}^{S-1} e_p(n)\, \overline{w_q(2n + k)}

computed exactly in 28 bits (real part eI wI + eQ wQ, imaginary part
eQ wI - eI wQ). Every update then sets, per part,

.. math::

    M \leftarrow \mathrm{sat}_{24}\left(M + (G \gg \sigma) - (M \gg 16)\right)

with arithmetic shifts. The shift is σ = μ + log2(S) - 9, so the step per
beat does not depend on S:

=========  ===  =============  =============  =============
Algorithm  μ    σ at S=16      σ at S=8       σ at S=4
=========  ===  =============  =============  =============
CMA        9    4              3              2
RDE        9    4              3              2
DD         8    3              2              1
=========  ===  =============  =============  =============

In normalized units (input RMS 64 and output RMS 128 per dimension both taken
as 1, so a normalized gain of 1.0 is a tap of 1024) this is a step of 2^-μ on
the mean
gradient, and a leakage of 2^-16 per update. The steps are small because the
DD loop is about 30 beats long, and a delayed LMS loop becomes unstable when
step, eigenvalue and delay approach one.

Update pipeline
---------------

A CMA or RDE beat on ``s_sym`` at clock c and a DD decision on ``s_dec`` at
clock q reach the common error register at the end of clock E = c + 5 or
E = q + 2:

============  ==============================================================
End of clock  Result
============  ==============================================================
c             squares of y, store write address
c+1           s, store write
c+2           R
c+3           r, window address to the store
c+4           y·r, window read from the store
c+5           e (= E)
q             the four phasor products, store lookup, read addresses, W_D
q+1           u, W_D - 4096, y and window read from the stores
q+2           e (= E)
E+1           gradient products, 12x11 bits
E+2           carry-save levels 1 to 5 of the 2S terms (all four at S=4)
E+3           remaining levels and the carry-propagate add, G
E+4           master taps M and, in DD, velocities V
E+5           T and ``m_tap_valid``
============  ==============================================================

The DD error in clock q+2 is one multiply-add per part,
(4096·u + 2048 + y·(W_D - 4096)) >> 12, saturated to 12 bits. It equals the
DD error above exactly, because 4096·u has no bits below the shift.

The new taps are on ``m_tap_*`` in clock E+6, and the MEQ multiplies the first
beat with them in clock E+7. The store has one read port. If a DD lookup and
a CMA/RDE window read fall in the same clock (only around an algorithm
change), the DD decision is served and the CMA/RDE beat is discarded.

Second-order tracking
---------------------

With the update above, the DD loop is first order with a gain of μ·λ per
beat, where λ is an eigenvalue of the correlation matrix of the window in
the normalized units. At P = 64 a polarization state that rotates by 1e-5
rad per symbol turns by 6.4e-4 rad per beat, and with λ near 4 the loop
follows it 0.041 rad behind, which leaves interference 28 dB below the
signal. That is too much for 64QAM, and a larger step does not help because
the loop delay of about 29 beats makes it unstable near μ·λ = 0.055. The RDE
loop, with half the step, lags twice as far. We therefore give every part of
every master tap a velocity V beside it, which the RDE and DD updates use.
The loop becomes type 2, so a tap that moves at a
constant rate is followed with no lag, and one that turns at w rad per beat
is left behind by about (w / w_n)², with w_n the loop's natural frequency
per beat.

V is 24 bits signed and saturates. It carries 8 fraction bits below the LSB
of M, so V = 256 moves M by one LSB per update. An RDE or DD update that
reaches the master taps in a clock whose decoded algorithm is its own, with
``cfg_track_en`` high, sets per part, with arithmetic shifts and σ of the
update's algorithm,

.. math::

    V \leftarrow \mathrm{sat}_{24}\left(V + ((G + 2^{s_V - 1}) \gg s_V)
    - (V \gg l_V)\right)

.. math::

    M \leftarrow \mathrm{sat}_{24}\left(M + (G \gg \sigma)
    + ((V + 128) \gg 8) - (M \gg 16)\right)

where the M update takes V as it was before this update, so the two
registers are written side by side at the end of E+4 and the loop latency
does not change. Both shifts of V round, because at small P the steps of V
are a few units and a floor shift would bias them. The shift s_V and the
leak l_V depend on P so that w_n and the leak per symbol are the same at
every P:

=====  ===  ========  ========  =========  =====
P      S    σ of DD   s_V, DD   s_V, RDE   l_V
=====  ===  ========  ========  =========  =====
64     16   3         3         4          14
32     16   3         5         6          15
16     16   3         7         8          16
8      8    2         8         9          17
4      4    1         9         10         18
=====  ===  ========  ========  =========  =====

That is s_V = σ + 2·log2(64/P) and l_V = 14 + log2(64/P). In the normalized
units the integral gain of DD is λ·2^-16 per beat² at P = 64 and 64 times
smaller per beat at P = 8, where beats are 8 times shorter. The fraction bits keep V
alive at small P: at P = 8 a gradient part of a few thousand still moves V by
several units per update.

In every clock in which the decoded algorithm is neither RDE nor DD (hold or
CMA) or ``cfg_track_en`` is low, every V is cleared at the end of the clock
and an update applied in that clock is the first-order update above. CMA
therefore stays first order, QPSK included, and with ``cfg_track_en`` low
the MUP is exactly the first-order one. A change between RDE and DD keeps
V, because the velocity of the taps does not depend on the error. An update
still in the pipeline from the other algorithm is first order and leaves V
as it is. Reset, ``acq_restart`` and the entry to SIGNAL clear V with the
master taps, and a dropped update changes neither M nor V.

The gains were sized on λ measured in the model. ``make test
TEST=model_track_sweep`` takes the correlation matrix of the 30-element
window (15 T/2 samples of both input polarizations, input RMS 64 per
dimension as 1) from the MEQ input of its fixed-state run in LOCKED at
P = 64. The signal-band eigenvalues lie between 3.00 and 4.03 there, and the
rest below 0.12. With λ = 4 a linear model of the loop gives

===================================  ===========================================
Figure at P = 64, λ = 4              Value
===================================  ===========================================
proportional gain μ·λ                0.0156 per beat
natural frequency w_n                7.8e-3 rad per beat, 12.2 times the
                                     rotation per beat at 1e-5 rad per symbol
                                     (10.6 times at λ = 3.0)
damping                              1.0
crossover times loop delay           0.47 rad at 29 beats, 0.49 at 30
                                     (λ = 4.03)
phase margin                         48 to 50 degrees
lag at 1e-5 rad per symbol           43.6 dB below the tap (27.8 dB first order)
leak corner of V                     2^-14 per beat, 10 times below the rotation
===================================  ===========================================

The rules are w_n of at least 8 times the rotation per beat at 1e-5 rad per
symbol, a crossover times the loop delay of at most 0.5 rad, and l_V of 13 or
more at P = 64, so that the leak does not make the loop first order again
over the rotation's period. The sweep checks the first two on the measured
eigenvalues.

``model_track_sweep`` runs the budget's DGD row (the example channel
without the phase noise, the offset and the clock offset, 1 dB above the SNR
of the BER target, 48 superframes) for 64QAM at P = 64 with the state fixed
and rotating at 1e-5 and 2e-5 rad per symbol. The requirement is an
equalizer output within 0.3 dB of the fixed state at 1e-5 and no exit from
LOCKED at 2e-5, both measured against the transmitted symbols from the
first LOCKED on:

=====================  =========  ===========  ==============
Rotation (rad/symbol)  LOCKED at  LOCKED left  MEQ output
=====================  =========  ===========  ==============
0                      1,196      0 times      18.55 dB
1e-5                   1,196      0 times      18.43 dB
2e-5                   1,196      0 times      18.18 dB
=====================  =========  ===========  ==============

These figures were measured with the rule of section Suspect beats. Before
it the run gave 18.53, 18.42 and 18.19 dB.

V acts in RDE because of this sweep. With V in DD alone, the first-order
RDE stage lagged the rotation so far that FRAME ended at 14 to 15 dB
against 18 dB with a fixed state. The first DD entry at 1e-5 then sank to
12 dB before V caught up, the quality gate fell back to EQ_RDE, and the
output from the first LOCKED on was 16.89 dB. At 2e-5 LOCKED was never
reached.

The penalty budget's DGD rows (``make test TEST=accuracy_budget
BUDGET_ARGS='--rows fixed,dgd'``, P = 64, N = 256, 1 dB above the SNR of the
BER target, after the scale normalization) give, with TRACK_EN set and with
it clear (``--eq-ctrl 3``), the MEQ output SNR, the SNR after the CPR and the
required-SNR penalty in dB, floating-point model in parentheses:

==========================  ==================  ==================  ==================  ==================
Row                         16QAM, V            16QAM, no V         64QAM, V            64QAM, no V
==========================  ==================  ==================  ==================  ==================
DGD, fixed state            13.39, 13.26, 0.63  13.44, 13.31, 0.59  18.53, 18.38, 1.98  18.62, 18.47, 1.84
                            (13.40, 13.28,      (13.44, 13.31,      (18.55, 18.41,      (18.63, 18.49,
                            0.55)               0.51)               1.24)               1.09)
DGD, rotating state         13.35, 13.22, 0.68  12.94, 12.79, 1.11  18.42, 18.27, 1.55  12.35, 6.13,
                            (13.36, 13.22,      (12.93, 12.79,      (18.44, 18.30,      collapsed
                            0.60)               1.01)               1.34)               (12.15, 6.57)
==========================  ==================  ==================  ==================  ==================

Without V the rotating state costs 64QAM 6.3 dB of equalizer output against
the fixed state and collapses it (bit error rate 0.50, LOCKED left once),
and costs 16QAM 0.5 dB. With V it costs 0.11 dB (64QAM) and 0.04 dB
(16QAM), and V itself costs 0.05 to 0.09 dB with a fixed state, from the
noise that the integral path adds. The 64QAM penalties of the fixed-state
row differ by up to 0.7 dB between the models because the bit-exact model
erased 1.5 % of its payload in both runs of that row, against 0.2 % for the
floating-point model and in every other run.

At small P the loop is overdamped, because σ is the same per beat at every
P while the integral gain falls by 4 per halving of P. Its slow mode relaxes
in 2^(8 + 2·log2(64/P)) beats, 256 at P = 64 but 16,384 at P = 8, so a
velocity that V learned in RDE stays far into DD at P = 8. This costs little.
The budget's DGD rows at P = 8 and N = 128 (24 superframes) give 16QAM the
same output with V and without it (12.79 and 12.78 dB with a fixed state,
12.65 and 12.64 dB rotating). The equalizer test's 64QAM case (``eq``, DGD
and a rotating state at 26 dB, P = 8) also ends at the same output with V,
with V in DD only and without V, in closed-loop runs of the reference model
on its input outside the suite, so V is not what holds that case below its
limit. Clearing V at the change from RDE to DD does not help, because at
P = 64 the velocity carried over is what holds the first DD beats: with that
rule ``model_track_sweep`` gave 18.00 dB at 1e-5 and a collapse at 2e-5.

A recentering shift moves V exactly as it moves M, with zeros into the
vacated positions. The re-seed sets V of the Y row from the X row by the
same reversal as the taps (section Singular rows and re-seed), ones'
complement negation included. A shift or re-seed in a clock in which V is
cleared leaves it cleared.

In the RTL the stages of the update are sub-modules of ``dvk_mup``:
``dvk_mup_dd`` forms the DD errors, ``dvk_mup_quality`` the gain estimate and
the decision quality, ``dvk_mup_update`` the error register, the gradients
and the master taps, and ``dvk_mup_conv`` the convergence flag. Each master
tap and its velocity are written by ``dvk_mup_tap_step`` in clock E+4, where
the new M is one sum of M, G >>> σ, V >>> 8 and the ones' complement of
M >>> 16 with the carry-ins 1 and bit 7 of V, so the velocity adds no clock
to the loop.

Gain estimate
-------------

Each decision beat that finds its entry while the decoded algorithm is not
hold gives, per gradient lane n and polarization p, u as in the DD error and
e0 = sat12(u - y) per part, the DD error without its gain term, and the same
error at the slicer's scale,

.. math::

    e_s = \mathrm{sat}_{12}\left(u - ((y\, a_p + 2048) \gg 12)\right)

with a_p the half of ``s_scale`` for polarization p in the clock of the
decision beat. The two sums over the 2S lanes are

.. math::

    G = \sum (u_I e0_I + u_Q e0_Q), \qquad P = \sum (e_{s,I}^2 + e_{s,Q}^2)

The gain sum stays at the MEQ's scale, because it must pull the taps' own
gain to the constellation's scale. The quality measure P compares the output
as the slicer sees it after the CPR's gain (CPR chapter, Scale
normalization), because the output may sit a few percent low in RDE while
the decisions are already right. At the MEQ's scale an RDE output at a gain
of 0.9 with correct decisions would measure about 3,600 and never pass
DQ_ENTER.

G is the sum of \|u\|² - Re(u conj(y)). With correct decisions and
y = g·a + noise, its mean per lane is (1 - g)·Es, positive while the output
is too small, zero at the constellation scale and negative above it
(Es = 32490 for 16QAM and 32928 for 64QAM in the units of s).

A 22-bit register A keeps a smoothed G. Every beat of 16QAM or 64QAM sets

.. math::

    A \leftarrow \mathrm{sat}_{22}\left(A + (G \gg (\log_2 S + 1 + w))
    - (A \gg 4)\right)

with w = 2 for 64QAM and w = 3 for 16QAM, so A settles at 4 times the mean
of G per lane (2 times for 16QAM) with a time constant of 16 beats. For QPSK
A stays zero. The two gain terms are

.. math::

    W_R = \mathrm{sat}_{18}(A \gg 1), \qquad W_D = \mathrm{sat}_{12}(A \gg 5)

W_R is added to the RDE radius error, in units of s, and W_D scales the
output in the DD error, so y·W_D/4096 is y·A/2^17. A beat on ``s_sym`` in
clock c uses A as it is in clock c, and a decision in clock q uses A as it is
in clock q. Referred to the normalized error, both terms add k·(G/Es)·y with
k = 2 for RDE and 1 for DD for 64QAM, and 1 and 0.5 for 16QAM.

The strength is set by the loop through the decisions, which closes about
36 clocks after a beat. At twice the strength above the loop rings at P = 8
with a period of about 170 beats, and on a clean 64QAM channel the output
scale then swings by 10 to 20 % in FRAME and in LOCKED. A low swing puts
outer points on inner decisions, the DD error pulls the output towards them,
and the CPR's gain, which follows only once per block, overshoots when the
output comes back. So the output can fall far below the scale with nothing
changing outside. At the strength above A stays within a tenth of its
former swing on that channel. In the equalizer test (``make test
TEST=eq``) the 64QAM convergence case (DGD and a rotating state at 26 dB)
ends at 23.11 and 23.13 dB against its least-squares bound of 24.22 dB, and
the scale case (64QAM at 34 dB) holds the output gain between 0.9963 and
1.0019 over the second half of DD. The term is still needed at P = 64, where
64QAM at the SNR of the BER target holds a gain of 1.0000 with it
(``make test TEST=model_scale``), and a copy of the model without it left
LOCKED once at a gain of 1.0127.

For example, a 64QAM output 5 % low with correct decisions gives G = 1646
per lane, A = 6584, W_R = 3292 and W_D = 205. A lane at y = 196 + 196j then
has r' raised by about 51 and its DD error raised by 10 per part.

The other figures of this chapter that depend on the term (sections
Second-order tracking and Decision quality, and the P = 8 figures and the
left column of the table in Suspect beats) were measured at twice the
present strength and have not been repeated.

The term cannot reach g = 1 exactly. In RDE it balances the ring term, in DD
the MMSE bias, and where decisions are wrong G itself is biased low: its zero
lies near g = 0.985 for 64QAM 6 dB below the target SNR, and near 0.97 for
16QAM there. The measured gains are in the table of section Measured figures.

The estimate and ``dq_level`` restart at reset, at ``acq_restart``, at the
entry to SIGNAL, in every clock in which the decoded algorithm is hold, and
in every clock in which it differs from the clock before. A restart clears A,
the average and its count at the end of that clock and drops every beat in
their pipelines, including the beat of that clock. So RDE starts with
W_R = 0, and a change from RDE to DD starts the DD term from zero.

Decision quality
----------------

From P of the same beat, m = min(65535, P >> (log2(S) + 1)) is the mean error
power per lane and v = min(65535, (m·K) >> 10) is that power in units of
D²/4096, with K = round(2^22/D²): 256 for QPSK, 1291 for 16QAM and 5350 for
64QAM (D = 128, 57 and 28, the grid step of the modulation of the beat's clock
q). A 22-bit average L is set to 64·v by the first beat after a restart and
then follows

.. math::

    L \leftarrow L + v - (L \gg 6)

so it settles at 64 times the mean of v with a time constant of 64 beats.
``dq_level`` is L >> 6, which never exceeds 65535, and ``dq_valid`` is high
once 64 beats have entered L since the restart. It runs for QPSK as well.

Both measures come from the clock of the decision beat q, and a_p is
registered with the decision in q. The gain sum takes e0 at the end of q+2,
its products u·e0 at q+3, G after the carry-save tree at q+6 and A at q+7.
The quality path registers y·a_p + 2048 at the end of q+2, e_s at q+3, its
squares at q+4, P after the carry-save tree at q+7, m at q+8, m·K at q+9, v
at q+10 and L at the end of q+11. The new ``dq_level`` is on the port in
q+12. The DD error path keeps its timing, so the DD loop latency is
unchanged.

A decision-directed error cannot grow without bound, because each part of
e_s is at most D from its decision unless the output leaves the
constellation. An output of random phase gives about 0.67 D² (2731), and an
output with Gaussian noise gives the noise power until decision errors take
over. Because the CPR's gain brings any output to the constellation's power,
a Gaussian output (a lost equalizer, or polarizations fully mixed) measures
what a Gaussian at that power measures against the grid: 0.81 D² (3314) for
QPSK, 1.28 D² (5259) for 16QAM and 2.65 D² (10836) for 64QAM. The defaults
of DQ_ENTER and DQ_COLLAPSE follow from the figures below.

Measured figures
~~~~~~~~~~~~~~~~

``make test TEST=model_dq_figures`` runs the reference model on the whole
example channel of the requirements (span 48, DGD of two symbols with the
state rotating at 1e-5 rad per symbol, 2 GHz, 200 kHz, 500 ppm, 1 %
clipping, seed 11) for 48 superframes at P = 64 and N = 256, with
MODE.PILOTS set, the FRM checks on, the span set by hand and the SNR set by
``--snr-at-ber 2e-2`` and the margin in the second column. Gain is the mean
magnitude of the least-squares gain of the MEQ output on the transmitted
grid per 64 symbols, with the carrier taken out, in the named state. SNR is
the MEQ and the CPR output's SNR from the first LOCKED on, and ``dq_level``
the 10th to 90th percentile of the port in the named state, sampled every
64 clocks while ``dq_valid`` is high. The runs below had DQ_ENTER at 4096 and
DQ_COLLAPSE at 4608 (``--dq-thr 4096 4608``):

=====  ======  =========  ========  ============  ===========  ===========
Mod    Margin  FRAME      LOCKED    LOCKED SNR,   dq FRAME     dq LOCKED
               gain       gain      MEQ and CPR
=====  ======  =========  ========  ============  ===========  ===========
16QAM  3 dB    0.972      0.989     15.15, 7.91   1690-1757    1196-1477
16QAM  0 dB    0.948      0.977     12.29, 12.11  2213-2230    2032-2120
64QAM  3 dB    0.958      0.999     19.78, 19.35  2570-3274    1630-1853
64QAM  0 dB    0.966      0.992     16.87, 16.56  2797-2927    2559-4024
64QAM  -6 dB   0.963      0.979     11.47, 6.29   3622-6497    3617-6314
=====  ======  =========  ========  ============  ===========  ===========

Every run reached LOCKED, and only 64QAM 6 dB below the SNR of the BER
target left it again (once). The 16QAM run at 3 dB margin kept its MEQ
output but lost 7 dB after the CPR without leaving LOCKED, which has not
been traced. With the defaults below (3072 and 3584), 64QAM did not reach
LOCKED 6 dB below the target's SNR, where its FRAME figures reach 3641, and
at 3 dB margin it fell back from LOCKED once (LOCKED figures up to 4006).

The equalizer's gain now lies within 5 % of the scale in FRAME and within
2.3 % in LOCKED. A quality measure at the MEQ's scale would have added about
(1 - g)² of the signal power in FRAME, which is why it compares at the
slicer's scale.

The defaults are

============  =====  ======  ==================================================
Field         Value  D²      Reason
============  =====  ======  ==================================================
DQ_ENTER      3072   0.75    set from the measure at the MEQ's scale at P = 8
DQ_COLLAPSE   3584   0.875   set from the measure at the MEQ's scale at P = 8
============  =====  ======  ==================================================

The figures above call for DQ_ENTER = 4096 (1.0 D²), above every FRAME
figure of a run at the SNR of the BER target and 3 dB above it (largest
3274) with 0.2 D² to spare, and DQ_COLLAPSE = 4608 (1.125 D²), above every
figure of a held lock (largest 4024) and below a Gaussian 16QAM or 64QAM
output. No pair serves 64QAM 6 dB below the SNR of the BER target, whose
figures of 0.9 to 1.6 D² lie where a Gaussian 16QAM output lies. A Gaussian
QPSK output passes either pair. The gate is therefore a guard against a
lost equalizer for 16QAM and 64QAM. P = 8 has not been measured with the
measure at the slicer's scale.

Suspect beats
-------------

A beat whose suspect bit is set takes no part in the adaptation. The bit
arrives with the MEQ output on ``s_sym_suspect`` and covers a dropout or a
clipping burst and the FE's hold of 96 beats after it (FE chapter, section
Power meter, LOS and suspect bit), so the output of such a beat tells us
nothing about the taps.

* A CMA or RDE beat with the bit set makes no update.
* The beat store keeps the bit beside the beat number. A decision beat whose
  entry holds a suspect beat makes no DD update and gives the gain estimate
  and ``dq_level`` no sample. It still takes the store's read port, and it is
  not counted as dropped.

Nothing else changes. A suspect beat adds no update and no sample, and it
clears nothing. Results already in flight still act inside a stretch as the
rest of this chapter gives them: a centroid result of the last clean update
can still start a shift or a re-seed, and a restart or a change of state
clears what it always clears. Without those, the master taps, the velocities
V, the gain estimate A, the quality average L, F and its count keep their
values over the stretch, with no leakage. V is not cleared, so after the
stretch the taps move on with the velocity they had. With a rotating state they fall behind by the rotation
over the stretch, for example 0.068 rad for a 10-beat dropout and its hold
at P = 64 and 1e-5 rad per symbol, and the loop takes that lag up as any
other.

Without this rule the updates of the suspect beats moved the taps' gain far
from the scale, and V carried the recovery past it. At P = 64 a 10-beat
dropout under the LOS debounce left the MEQ output near zero and then, while
the FE's AGC settled from the gain it had raised during the dropout, at up
to 1.7 times its power for about 30 beats. The DD updates of those beats took
the gain of the XX taps to 0.73, and V took it to 1.07 about 300 beats
later. The CPR's input gain, which leaves suspect beats out, followed the
output one 256-beat block late. On the same channel with the rule the taps
do not move over the stretch (``make test TEST=model_scale_dropout``). The
left column was measured with the gain term at twice its present strength
and with full steps of the CPR's gain in LOCKED, the right one on the
present design:

===============================  ===============  ================
64QAM, P = 64, after a dropout   Updates on all   Suspect beats
                                 beats            left out
===============================  ===============  ================
CPR output gain, fixed (float)   1.0174 (1.0158)  0.9994 (1.0005)
Hard decisions after (before)    8.65e-2          2.57e-2
                                 (2.66e-2)        (2.51e-2)
LOCKED left                      once             never
===============================  ===============  ================

The gain over such a stretch also depends on how the CPR's gain moves in
LOCKED (CPR chapter, Update in LOCKED). With full steps and the gain term at
its present strength the same run gave 1.0058. We ran the test's channel on
seven more seeds with a copy of the model outside the suite, before the
timing loop's slow gear started from its mean, and the output
gain over the 32,768 symbols before the dropout and after the FE's hold lay
in these ranges:

==========================  ================  ================
64QAM, seeds 11 to 18       Full steps        Half steps
==========================  ================  ================
Before the dropout          0.9947 to 1.0107  0.9962 to 1.0035
After the hold              0.9960 to 1.0058  0.99496 to 1.0035
==========================  ================  ================

The lowest figure with half steps (seed 13) lies just outside the 0.5 % of
the test. What is left is the equalizer's own gain wander: with the CPR's
gain held at 4,140 the same seeds gave 0.9971 to 1.0046.

At P = 8 the clipping burst of ``dr4`` (12 dB over 80 symbols) drove the
MEQ input to the ADC's rails for 10 beats, and its DD updates took the XX
taps' gain to 0.64 within the burst. The output came back over about 1,000
beats and overshot by 10 to 19 %, while the CPR's gain of 1.095 came from a block
of 2,048 beats in which the output had been low, so the slicer saw the
output about 20 % high until the next block and the LLRs there were
confidently wrong.

Loop latency
------------

The loop latency is counted from the clock a beat enters the MEQ multipliers
to the first clock in which the MEQ multiplies with taps that include its
gradient. The MEQ contributes 6 clocks (multiplier to ``m_sym``). With D the
clocks from ``m_sym`` of the MEQ to the decision beat on ``s_dec``:

* CMA and RDE: 6 + 12 = 18 clocks at every P.
* DD: 6 + D + 9 = 15 + D clocks.

D is the FOE's 2 clocks, plus the CPR's decision latency from the chapter
Carrier phase recovery (section Pipeline and latency), plus one clock for
each of the k later beats that the phase search's window for lane S-1 waits
for, k = floor((S + 15) / P), when there is one beat per clock:

=====  ===  ===  =============  ===  =========================
P      S    k    CPR decision   D    DD loop, no idle beats
=====  ===  ===  =============  ===  =========================
64     16   0    12             14   29
32     16   0    12             14   29
16     16   1    11             14   29
8      8    2    11             15   30
4      4    4    10             16   31
=====  ===  ===  =============  ===  =========================

At P=64 the DD loop is 29 clocks against a budget of 32 (``eq_latency``). Each idle beat in
flight between the MEQ and the CPR output adds its clock.

Tap output
----------

``m_tap_valid`` is asserted for one clock after every update, in clock E+6,
and two clocks after a shift or re-seed (see below). It is also asserted in
the first clock after reset and in the clock after ``acq_restart``, carrying
the start taps and offset zero. ``m_tap_offset`` changes only in a clock
with ``m_tap_valid``. Reset and ``acq_restart`` clear
every pipeline valid bit, so no update from an earlier beat is applied after
either, and beats or decisions arriving in the ``acq_restart`` clock are
ignored.

After a restart in clock t the start taps in t+1 are the only strobe up to
t+9. The earliest update after it is that of a decision in t+2 on the beat of
t+1, which strobes in t+10. A further restart inside that stretch is allowed
and strobes its own start taps in the clock after it. This happens when a
timeout falls back to SIGNAL and the firmware writes ACQ_START a few clocks
later: the entry to SIGNAL restarts the MUP in clock t, ``acq_restart`` does
it again in t+5, and the start taps go out in t+1 and t+6.

Convergence flag
----------------

``eq_conv`` tells the sequencer that the current algorithm has settled. Every
update gives a magnitude sum a over 4S terms. For a DD update the terms are
the ones' complement magnitudes (v XOR sign, which is \|v\| - 1 for negative
v) of the 4S parts of e0, its error without the gain term (section Gain
estimate), so that the noise of the gain term does not hold the flag low. For a CMA or RDE update we use the dispersion of
each lane instead, the ones' complement magnitude of r from step 3 of the
error, saturated to 2047, and count it twice so that a again has 4S terms.
The dispersion is the distance of s from the CMA radius (or from the nearest
ring for RDE) in units of 64.

A smoothed metric F is kept in 15 bits. Every update sets

.. math::

    F \leftarrow F + (a \gg (\log_2 S + 2)) - (F \gg 4)

except the first update after a clear, and any update whose algorithm differs
from the previous update's, which load F = a >> (log2(S) - 2) and start the
count from zero. Either way F settles at 16 times the mean term. Loading F
rather than starting it from zero keeps an unconverged run from passing while
F is still rising. A count of updates is incremented up to 64 while F, after
the same update, is below the threshold in the table, and is cleared
otherwise. ``eq_conv`` is asserted while the count is 64, so the flag needs 64
updates in a row below the threshold.

=========  ======  ======  ======
Algorithm  QPSK    16QAM   64QAM
=========  ======  ======  ======
CMA        3580    5350    5750
RDE        none    1440    600
DD         830     370     185
=========  ======  ======  ======

Only the sequencer's EQ_CMA reads the flag, so the CMA thresholds are the
ones that matter. They must let an output converge at 1 dB below the SNR
where AWGN theory gives a pre-FEC bit error rate of 2e-2 (6.25, 12.71 and
18.4 dB Es/N0 for the three modulations), and must never pass an output
whose polarizations stay mixed. We measured F on the MEQ and MUP of the
reference model in closed loop, with 0.7 symbols of DGD and a rotating
polarization state for the converged outputs. For the mixed ones each input
polarization carries two independent streams of equal power, which no
equalizer setting can separate, so every output stays a mix of two streams.
The table gives the mean of F over the settled updates at P = 8 and P = 64
(``make test TEST=model_conv`` and ``TEST=model_conv_qpsk``, with
``SPC=64`` for the second figure). Its standard deviation is 99 to 174 at
P = 8 and 78 to 123 at P = 64.

===============================  ===========  ===========  ===========
CMA output, mean F (P=8 / P=64)  QPSK         16QAM        64QAM
===============================  ===========  ===========  ===========
Converged, target's SNR          3562 / 3593  4815 / 4836  5219 / 5220
Converged, 1 dB below            3800 / 3864  4917 / 4906  5213 / 5233
Mixed, target's SNR              4702 / 4540  6176 / 6095  6513 / 6485
Mixed, 10 dB above the target    4129 / 4004  6044 / 6018  6512 / 6474
Gaussian, target's SNR           5211 / 5195  6840 / 6810  7207 / 7197
===============================  ===========  ===========  ===========

The 16QAM and 64QAM thresholds lie between the converged output at 1 dB
below the target and the mixed output at 10 dB above it, which has the
smallest F of the mixed cases. They sit above every value F of the
converged output took once settled, 3.2 to 3.6 standard deviations above
its mean at P = 8 (4.6 to 5.0 at P = 64), and 4.6 to 5.0 standard
deviations below the mean of the mixed output (6.5 at P = 64). We keep the
larger margin on the mixed side, because a converged output needs only one
run of 64 updates below the threshold, while a mixed one must not get a
single such run within the timeout.

The QPSK threshold is still 16 x 1.1 times the mean dispersion of QPSK at
9.3 dB, 3 dB above the target's SNR. A higher one cannot be used, because
a mixed QPSK output is not Gaussian. The CMA loop sets the gain of whatever
it sees, and without noise a sum of two QPSK streams at that gain has a
mean dispersion of 0.47 to 0.5 times the radius, depending on the phase
between the streams. So a mixed output at high SNR has about the F of a
converged one at 1 dB below the target, and a threshold that passes one
passes the other. At the target's SNR a converged output stays near 3580,
so the flag rises only on a lucky stretch, and at 1 dB below it never rises
(see known issues). A Gaussian output, by contrast, settles at half the
radius in power and a mean dispersion of 0.635 times the radius (325 for
QPSK).

The RDE dispersion of a mixed output is no larger than a converged one's
(16QAM 1534 to 1571 against 1537 to 1630, 64QAM 526 to 541 against 584 to
625 in ``model_conv``), so no RDE threshold separates them. With the values
above, a converged 16QAM output at the target's SNR never raises the flag
in RDE, and a mixed 64QAM output raises it for most of its updates. The
RDE and DD thresholds keep their first rule, 16 x 1.1 times the mean
dispersion (RDE) and 24 times the mean part magnitude (DD) of a converged
output at 3 dB above the target's SNR, because nothing reads the flag in
those states.

F and the count are cleared at the end of every clock in which ``seq_state``
or the decoded algorithm differs from its value in the clock before, and by
reset and ``acq_restart``. An update that reaches F or the count in such a
clock is dropped. So when the state changes at the edge that starts clock t,
the MUP clears the flag at the end of t and ``eq_conv`` is low from clock t+1,
inside the three clocks the sequencer allows. A fall-back to SIGNAL or TIMING
therefore never leaves the flag set for a later EQ_CMA. Updates still in the
pipeline when the state changes restart F, and the first update of a new
algorithm restarts it again.

The magnitudes of an update are registered at the end of E+1, a at E+3, F at
E+4 and the count at E+5, so ``eq_conv`` follows in clock E+6. With one beat
per clock a CMA run can raise the flag 74 clocks after its first beat at the
earliest.

Tap centroid
------------

The MUP measures where the tap energy sits in every tap set it sends. For
filter f and tap k, with a and b the real and imaginary parts of the 12-bit
tap T each shifted right by 4 (arithmetic), the energy is e_f(k) = a² + b².
The X row (filters 0 and 1) and the Y row (filters 2 and 3) have
E_p(k) = e_2p(k) + e_2p+1(k) and the moments

.. math::

    M0_p = \sum_{k=0}^{14} E_p(k), \qquad M1_p = \sum_{k=0}^{14} (k - 7)\, E_p(k)

so the centroid of row p lies M1_p / M0_p taps (T/2) from the centre tap. The
pair has M0 = M0_X + M0_Y and M1 = M1_X + M1_Y. Nothing is divided: each test
below compares M1 with a multiple of M0.

The measures of the tap set on ``m_tap_data`` in clock t (with
``m_tap_valid``) are evaluated in clock V = t + 11, together with the
singularity measure of the same set. A result counts only if no shift or
re-seed has changed the master taps since its set was rounded, so the first
result after a shift made at the end of clock X is the one of the set on
``m_tap`` in X + 2. Every set with ``m_tap_valid`` is measured, including the
initial set, the sets of dropped updates and those of a shift or re-seed.

Recentering
-----------

The pair centroid is compared with two bands. Beyond one symbol (two taps) a
shift is due, and within half a symbol the shift logic is released.

===========================  =================================================
Result in clock V            Action at the end of V
===========================  =================================================
M1 > 2·M0, down not blocked  offset below +2: shift down, offset + 1, block
                             up; offset at +2: set ``tap_limit``
M1 < -2·M0, up not blocked   offset above -2: shift up, offset - 1, block
                             down; offset at -2: set ``tap_limit``
-M0 <= M1 <= M0              release both directions, clear ``tap_limit``
===========================  =================================================

A counting result within half a symbol releases both directions in every
algorithm, hold included. Reset, ``acq_restart`` and a low
``cfg_recentre_en`` release both directions and clear ``tap_limit``, and
reset and ``acq_restart`` also set the offset to zero. A centroid far off the centre is brought back by several shifts in the
same direction, one per fresh result.

A shift down sets M_f(k) to M_f(k+2) for k = 0 to 12 and M_f(13), M_f(14) to
zero, in all four filters. A shift up sets M_f(k) to M_f(k-2) for k = 2 to 14
and M_f(0), M_f(1) to zero. No shift is made, and ``tap_limit`` is not set,
while the decoded algorithm is hold, while ``cfg_recentre_en`` is low, or
while a re-seed runs or starts in the same clock.

The outputs keep their values across a shift. For example, with the energy
around tap 9 at offset 0, a shift down puts it around tap 7 at offset +1, and
the window then starts two elements later, so tap 7 reads the sample that
tap 9 read before. Only the part of the output that came from taps 0 and 1
is lost. The band between one and two taps and the blocked direction are the
hysteresis: a shift moves the centroid by two taps, and it cannot shift back
before the centroid has settled within half a symbol. Updates move the taps
only a little, so a centroid that drifts from one side to the other passes
through the release band on the way. The block therefore acts only when the
centroid jumps, as it can at a re-seed, and ``make test TEST=eq_hysteresis``
gives the recentering such jumps directly.

The shifted taps and the new offset go out together with ``m_tap_valid`` in
clock X + 2, so they change between two beats. Any update that reaches the
master taps in clock X is dropped.

An update whose beat was filtered at another offset than the one the master
taps now have is dropped as well, because its gradient belongs to taps two
positions away. The MEQ sends the offset of each beat with its window
(``s_win_offset``), the store keeps it with the beat, and the comparison is
made in the clock the update reaches the master taps (E+4). A DD decision is
still paired with the output and window of its own beat, so the pairing by
beat number is not affected. A shift therefore costs the updates of the beats
in flight, at most one loop latency. Dropped updates still enter the
convergence metric, and ``m_tap_valid`` is still asserted for them.

Singular rows and re-seed
-------------------------

When both rows converge to the same input polarization, the 2x2 matrix of
the filters at the band centre becomes singular. With H_f the sum of the 15
taps T_f(k) and h_f = H_f shifted right by 4 per part (arithmetic):

.. math::

    D = h_0 h_3 - h_1 h_2, \qquad N_X = |h_0|^2 + |h_1|^2, \qquad
    N_Y = |h_2|^2 + |h_3|^2

D' is D shifted right by 2 (arithmetic) and saturated to 16 bits per part,
and N'_p is N_p shifted right by 2 and limited to 65535. A tap set is singular when

.. math::

    D'^2_I + D'^2_Q < (N'_X N'_Y) \gg 4

that is when the rows are less than about 14 degrees from parallel. The
start taps sum to 1024 per row, as a single centre tap of 1024 would, and
give D' = 1024 and N' = 1024, far from the threshold.

A counter counts the results in a row that are singular while the decoded
algorithm is CMA or RDE. A counting result that is not singular clears it,
and so does every clock in which the decoded algorithm is neither CMA nor
RDE, ``cfg_reseed_en`` is low or a re-seed runs, as well as reset and
``acq_restart``. A result that does not count leaves it as it is. When a
singular result in clock V brings it to 256, the re-seed starts and the
counter is cleared. Results that arrive while the re-seed runs are ignored.
Once started, the re-seed runs to its load even if the algorithm or
``cfg_reseed_en`` changes in the meantime. Only reset and ``acq_restart``
cancel it.

The re-seed reverses the Y row about the centroid of the X row, so that both
outputs keep the same delay. For a pair of moments M0 and M1, with
A = 4·abs(M1) + M0,

.. math::

    q = \min\left(14, \left\lfloor \frac{A}{2\, M0} \right\rfloor\right)

is twice the centroid's distance from the centre, rounded, and the point
P(M0, M1) is 14 - q for a negative M1, 14 + q otherwise, and 14 when M0 is
zero. We take P twice from the result that started the re-seed: R_X from the
X row's moments M0_X and M1_X, and R_C from the moments of filter 1 alone
(the X output's filter on the Y input), formed like M0_X and M1_X from e_1(k).
Each is found by a restoring division with four quotient bits, one per clock
in V+1 to V+4. The reversal point R is R_C limited to R_X - 1 to R_X + 1.

Filter 1 is used because its start taps are zero. When the re-seed
starts, the X row is usually still leaving its start taps, and their residue
around tap 7 of filter 0 pulls R_X towards 14. For example, with 6 dB of PDL at 45
degrees and the signal 0.7 symbols late (``make test TEST=eq_reseed_delay``),
the X row's centroid is -0.19 taps at the re-seed and about -0.5 taps once
it has settled, so R_X is 14 where 13 is needed, and a Y row reversed about
14 settles one symbol away from the X output. Filter 1 already sits where the
row is heading and gives 13. The limit keeps the point near the whole row
when the two filters of the row lie apart, as they do under DGD.

At the end of clock L = V + 5, for k = 0 to 14 and j = R - k:

.. math::

    M_2(k) = -\overline{M_1(j)}, \qquad M_3(k) = \overline{M_0(j)}

with M_1(j) and M_0(j) as they are in clock L, and zero where j is outside 0
to 14. The negation is the ones' complement of the 24-bit part (-x - 1),
which needs no carry chain and never overflows. The X row is not changed.
Any update that reaches the master taps in clock L is dropped.

The re-seeded set goes out with ``m_tap_valid`` in clock L + 2, and
``reseed_event`` is high in clock L + 1. The blind stage then restarts: the
convergence metric F and its count are cleared at the end of L as for a state
change, so ``eq_conv`` is low from L + 1 and the current algorithm has to
settle again. With the rows orthogonal, D is close to N_X at the band centre,
so the new set is not singular. Updates of beats filtered before the re-seed
still reach the new Y row for one loop latency, and are applied.
