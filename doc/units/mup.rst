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

Tap-centroid recentering and the re-seed of a singular second row are not
built. ``m_tap_offset`` is always zero.

Ports
-----

=================  ===  ======================================================
Port               Dir  Meaning
=================  ===  ======================================================
seq_state          in   sequencer state, selects the algorithm
cfg_mod            in   modulation, selects the CMA radius and the RDE rings
s_sym_*            in   MEQ output (``m_sym`` of the MEQ), lanes 0 to S-1 used
s_win_*            in   MEQ input window, see the MEQ chapter
s_dec_valid        in   one decision beat from the CPR
s_dec_beat         in   beat number of the decisions
s_dec_data         in   decision per gradient lane, index ``pol*S + lane``
s_dec_phasor       in   total derotation phasor, same index, 1.0 = 1024
m_tap_valid        out  load strobe for the MEQ, one clock per tap set
m_tap_data         out  60 taps, index ``filter*15 + tap``, 1.0 = 512
m_tap_offset       out  window offset, always 0
eq_conv            out  convergence flag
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
QPSK). Falling back to SIGNAL or TIMING holds them. Only reset and
``acq_restart`` reinitialize the taps. A ``cfg_mod`` value of 3 uses the QPSK
constants.

Master taps
-----------

Each filter f (0 = XX, 1 = XY, 2 = YX, 3 = YY) has 15 complex master taps
M_f(k), real and imaginary parts 24-bit signed, with 1.0 = 2^21. The MEQ tap
is T = rnd_sat(M, 12 bits, 12 bits), that is
min(2047, max(-2048, floor((M + 2048) / 4096))) per part.

Reset and ``acq_restart`` set the centre spike: M_0(7) = M_3(7) = 2^22 (a tap
of 1024, a gain of two), every other part zero.

CMA and RDE error
-----------------

For each gradient lane n < S and polarization p, with y the MEQ output:

1. s = yI² + yQ².
2. R is the CMA radius of the modulation, or for RDE the ring whose index is
   the number of thresholds t with s >= t.
3. r = sat14((R + 32 - s) >>> 6), saturated to -8192..8191.
4. e = rnd_sat(y·r, 8 bits, 12 bits) per part.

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

DD error
--------

For each gradient lane n and polarization p, with d the decision, c the
phasor and y the stored MEQ output of the same beat:

.. math::

    u_I = (d_I c_I + d_Q c_Q + 512) \gg 10, \qquad
    u_Q = (d_Q c_I - d_I c_Q + 512) \gg 10

and e = sat12(u - y) per part, with an arithmetic shift. This is
d·conj(c)/1024 - y rounded half up.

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

The store is register-based (2494 bits per entry at S=16), because it is
written and read in the same clock.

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
c             squares of y, store write
c+1           s
c+2           R
c+3           r, window read from the store
c+4           y·r
c+5           e (= E)
q             the four phasor products, store lookup, y and window read
q+1           u
q+2           e (= E)
E+1           gradient products, 12x11 bits
E+2           carry-save levels 1 to 5 of the 2S terms (all four at S=4)
E+3           remaining levels and the carry-propagate add, G
E+4           master taps M
E+5           T and ``m_tap_valid``
============  ==============================================================

The new taps are on ``m_tap_*`` in clock E+6, and the MEQ multiplies the first
beat with them in clock E+7. The store has one read port. If a DD lookup and
a CMA/RDE window read fall in the same clock (only around an algorithm
change), the DD decision is served and the CMA/RDE beat is discarded.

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
64     16   0    10             13   28
32     16   0    10             13   28
16     16   1    9              13   28
8      8    2    9              14   29
4      4    4    8              15   30
=====  ===  ===  =============  ===  =========================

At P=64 the DD loop is 28 clocks against a budget of 32. Each idle beat in
flight between the MEQ and the CPR output adds its clock.

Tap output
----------

``m_tap_valid`` is asserted for one clock after every update, in clock E+6. It
is also asserted in the first clock after reset and in the clock after
``acq_restart``, carrying the centre spike. Reset and ``acq_restart`` clear
every pipeline valid bit, so no update from an earlier beat is applied after
either, and beats or decisions arriving in the ``acq_restart`` clock are
ignored.

Convergence flag
----------------

``eq_conv`` tells the sequencer that the current algorithm has settled. Every
update gives a magnitude sum a over 4S terms. For a DD update the terms are
the ones' complement magnitudes (v XOR sign, which is \|v\| - 1 for negative
v) of its 4S error parts. For a CMA or RDE update we use the dispersion of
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
