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

Ports
-----

=================  ===  ======================================================
Port               Dir  Meaning
=================  ===  ======================================================
seq_state          in   sequencer state, selects the algorithm
cfg_mod            in   modulation, selects the CMA radius and the RDE rings
s_sym_*            in   MEQ output (``m_sym`` of the MEQ), lanes 0 to S-1 used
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
32 clocks after its beat is still served. Beat numbers and valid bits
(14 bits per entry) stay in flops beside the RAM, because a decision is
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
E+4           master taps M
E+5           T and ``m_tap_valid``
============  ==============================================================

The DD error in clock q+2 is one multiply-add per part,
(4096·u + 2048 + y·(W_D - 4096)) >> 12, saturated to 12 bits. It equals the
DD error above exactly, because 4096·u has no bits below the shift.

The new taps are on ``m_tap_*`` in clock E+6, and the MEQ multiplies the first
beat with them in clock E+7. The store has one read port. If a DD lookup and
a CMA/RDE window read fall in the same clock (only around an algorithm
change), the DD decision is served and the CMA/RDE beat is discarded.

Gain estimate
-------------

Each decision beat that finds its entry while the decoded algorithm is not
hold gives, per gradient lane n and polarization p, u as in the DD error and
e0 = sat12(u - y) per part, the DD error without its gain term. Its two sums
over the 2S lanes are

.. math::

    G = \sum (u_I e0_I + u_Q e0_Q), \qquad P = \sum (e0_I^2 + e0_Q^2)

G is the sum of \|u\|² - Re(u conj(y)). With correct decisions and
y = g·a + noise, its mean per lane is (1 - g)·Es, positive while the output
is too small, zero at the constellation scale and negative above it
(Es = 32490 for 16QAM and 32928 for 64QAM in the units of s).

A 22-bit register A keeps a smoothed G. Every beat of 16QAM or 64QAM sets

.. math::

    A \leftarrow \mathrm{sat}_{22}\left(A + (G \gg (\log_2 S + 1 + w))
    - (A \gg 4)\right)

with w = 1 for 64QAM and w = 2 for 16QAM, so A settles at 8 times the mean
of G per lane (4 times for 16QAM) with a time constant of 16 beats. For QPSK
A stays zero. The two gain terms are

.. math::

    W_R = \mathrm{sat}_{18}(A \gg 1), \qquad W_D = \mathrm{sat}_{12}(A \gg 5)

W_R is added to the RDE radius error, in units of s, and W_D scales the
output in the DD error, so y·W_D/4096 is y·A/2^17. A beat on ``s_sym`` in
clock c uses A as it is in clock c, and a decision in clock q uses A as it is
in clock q. Referred to the normalized error, both terms add k·(G/Es)·y with
k = 4 for RDE and 2 for DD for 64QAM, and 2 and 1 for 16QAM. These are the
strongest settings whose gain loops do not ring. With twice the 64QAM
strength a 64QAM output at 26 dB settles 8 dB below its bound in the
equalizer test, and with the 64QAM strength 16QAM loses 5 dB of output SNR
on the example channel. The strength is also the limit of what the term can
hold: on the example channel at the SNR of the BER target without the
margin, a 64QAM output still collapses in DD (section Measured figures).

For example, a 64QAM output 5 % low with correct decisions gives G = 1646
per lane, A = 13,168, W_R = 6584 and W_D = 411. A lane at y = 196 + 196j
then has r' raised by about 103 and its DD error raised by 20 per part.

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

Both measures come from the clock of the decision beat q: e0 at the end of
q+2, the four products per lane at q+3, G and P after the carry-save trees at
q+6, A at q+7, m at q+7, m·K at q+8, v at q+9 and L at the end of q+10. The
new ``dq_level`` is on the port in q+11. The DD error path keeps its timing,
so the DD loop latency is unchanged.

A decision-directed error cannot grow without bound, because each part of
e0 is at most D from its decision unless the output leaves the constellation.
An output of random phase or of the wrong scale gives about 0.67 D² (2731),
and an output at the right scale with Gaussian noise gives the noise power
until decision errors take over. The defaults of DQ_ENTER and DQ_COLLAPSE
follow from the figures below.

Measured figures
~~~~~~~~~~~~~~~~

The runs below are the reference model on the example channel of the
requirements (span 48, DGD of two symbols, 2 GHz, 500 ppm, 1 % clipping,
seed 11, 72 superframes at P=8, N=128 and a manual span of 48 symbols), with
the SNR set by ``--snr-at-ber 2e-2`` and the margin in the first column.
Gain is the mean of Re(y conj(a))/\|a\|² of the CPR output against the
transmitted symbols over windows of 8192 clocks, SNR the output SNR after
that gain, and ``dq_level`` the 10th to 90th percentile of the port in the
named states, sampled every 64 clocks while ``dq_valid`` is high.

=========  ======  ==========  ========  ===========  ===========  =========
Mod        Margin  RDE gain    LOCKED    LOCKED SNR   dq FRAME     dq LOCKED
                               gain
=========  ======  ==========  ========  ===========  ===========  =========
16QAM      3 dB    0.89-0.94   0.97-0.98 14.1 dB      1639-1954    1378-1552
16QAM      0 dB    0.90        0.93-0.95 11.0 dB      2158-2323    2008-2145
64QAM      3 dB    0.89-0.93   0.95-0.98 15.5 dB      2395-2532    2137-2413
64QAM      0 dB    0.90-0.91   0.51-0.90 5.6 dB       2475-2835    2440-2600
64QAM      -6 dB   0.85        0.45-0.77 3.2 dB       2599-2882    2434-2587
=========  ======  ==========  ========  ===========  ===========  =========

Before the gain term, 64QAM at 3 dB margin fell from 0.91 in FRAME to 0.35
within 6,000 clocks of LOCKED, and 16QAM locked at 0.96. Now 64QAM stays in
LOCKED for the whole run. For 64QAM the output SNR at 3 dB margin is about 6 dB below
the channel's, so 64QAM there already runs where G is biased, which is why
its gain stays 2 to 5 % low. At the SNR of the BER target 64QAM still
collapses in LOCKED, and 16QAM 6 dB below the target does not lock at all.
The requirement of 1 % is therefore not met on this channel.

A collapsed 64QAM output keeps ``dq_level`` between 2434 and 2792 (0.59 to
0.68 D²), about where a locked one sits, because a constellation shrunk by a
third still lies close to the grid. ``dq_level`` therefore separates a
locked receiver from a Gaussian or far mixed output (about 2.4 D² for 64QAM
and 1.2 D² for 16QAM), from the wrong phase or scale (0.67 D² and more) and
from the 16QAM collapse after the first entry to EQ_DD (up to 2679), but
not a 64QAM output that has lost a third of its scale. The defaults are

============  =====  ======  ==================================================
Field         Value  D²      Reason
============  =====  ======  ==================================================
DQ_ENTER      3072   0.75    above every FRAME figure in the table, 64QAM at
                             the SNR of the BER target and 6 dB below it
                             included (largest 2882), so that the gate never
                             stops an acquisition that the accuracy and
                             robustness targets need
DQ_COLLAPSE   3584   0.875   above every locked figure with 0.2 D² to spare,
                             below a Gaussian or far mixed output (1.2 D² for
                             16QAM, 2.4 D² for 64QAM)
============  =====  ======  ==================================================

With these values the fall-back catches an output that has lost its
equalization, but not an output of the wrong phase or scale (0.67 D²), nor
the 64QAM collapse above, which stays near 0.65 D². Tighter values (0.65 and
0.70 D²) would catch the wrong phase, but at the SNR of the BER target the
64QAM FRAME figures reach 2882 and FRAME would time out. The gate is
therefore a guard against a lost equalizer, and a collapse of the scale
needs a measure of its own.

Loop latency
------------

The loop latency is counted from the clock a beat enters the MEQ multipliers
to the first clock in which the MEQ multiplies with taps that include its
gradient. The MEQ contributes 6 clocks (multiplier to ``m_sym``). With D the
clocks from ``m_sym`` of the MEQ to the decision beat on ``s_dec``:

* CMA and RDE: 6 + 12 = 18 clocks at every P.
* DD: 6 + D + 9 = 15 + D clocks.

D is the FOE's 3 clocks, plus the CPR's decision latency from the chapter
Carrier phase recovery (section Pipeline and latency), plus one clock for
each of the k later beats that the phase search's window for lane S-1 waits
for, k = floor((S + 15) / P), when there is one beat per clock:

=====  ===  ===  =============  ===  =========================
P      S    k    CPR decision   D    DD loop, no idle beats
=====  ===  ===  =============  ===  =========================
64     16   0    11             14   29
32     16   0    11             14   29
16     16   1    10             14   29
8      8    2    10             15   30
4      4    4    9              16   31
=====  ===  ===  =============  ===  =========================

At P=64 the DD loop is 28 clocks against a budget of 32. Each idle beat in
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
CMA        3580    5030    5500
RDE        none    1440    600
DD         830     370     185
=========  ======  ======  ======

The CMA and RDE thresholds are 16 x 1.1 times the mean dispersion of the ideal
constellation with white Gaussian noise at the SNR the receiver targets, which
is 3 dB above the SNR where the pre-FEC BER is 2e-2 (9.3, 15.7 and 21.4 dB).
For QPSK, for example, that mean is 203, so the threshold is 3580. An output
in which the polarizations are fully mixed looks Gaussian and has a mean CMA
dispersion of about 377, 433 and 455 for the three modulations. The DD
thresholds are 24 times the mean part magnitude of a converged output (16 for
the filter, 1.5 as margin) at the same SNR.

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
