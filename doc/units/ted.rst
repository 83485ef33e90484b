Timing detector (dvk_ted)
=========================

The TED recovers the symbol clock from the compensated bins of the CDC. A
Godard detector correlates the band-edge bins of both polarizations with the
bins N/2 away, which at two samples per symbol carry the clock tone. The four
polarization products form a 2x2 matrix, and its determinant gives a timing
phase and a tone strength that do not depend on the polarization state or on
the differential group delay. A PI loop filter and an NCO turn the phase into
the timing words that drive the resampler.

Ports
-----

==================  ===  ==================================================
Port                Dir  Meaning
==================  ===  ==================================================
seq_state           in   sequencer state, the loop runs from TIMING on
cfg_tone_thr        in   lock threshold for the tone metric
gb_overflow         in   gearbox overflow of the resampler, one-clock pulse
s_bin_*             in   2 x N bins, bank id and spectral offset
m_tim_valid         out  one timing word per valid bins beat
m_tim_mu            out  position of the beat's first output, u1.15 samples
m_tim_step          out  step minus one, signed, 2^-21 sample per sample
m_tone_*            out  tone metric of every valid bins beat, its bank id
tim_lock            out  level, the tone has been above threshold
tim_loss            out  one-clock pulse, the tone was lost while locked
==================  ===  ==================================================

Why a determinant
-----------------

Adding only the X and Y products of bins N/2 apart gives a tone proportional
to 2cos(πD/T) for a differential group delay D, which vanishes at D = T/2.
Any polarization rotation and DGD multiply the 2x2 matrix of products by
matrices whose determinants have unit magnitude, and the two DGD phases
cancel in the determinant. The determinant therefore keeps the magnitude of
the tone squared, and its phase is twice the mean timing phase of the two
polarizations. We take half of that phase and use the square root of its
magnitude as the tone metric.

Bin set
-------

The band edge at +Rs/2 lies at bin N/4. The spectral offset ``s_bin_offset``
(signed, Fs/65,536 per LSB) moves it by

.. math::

    h = \mathrm{clamp}\left(\left\lfloor (ofs + 2^{15-n}) / 2^{16-n} \right\rfloor, -N/8, N/8\right)

bins, where n = log2 N, which is round(ofs·N/65,536) with halves rounded up.
For d = -W to W, with W = max(2, N/32), the detector uses the bin pairs

.. math::

    a_d = (N/4 + h + d) \bmod N, \qquad b_d = (a_d + N/2) \bmod N

At N=32 that is 5 pairs, at N=128 nine and at N=256 seventeen.

Detector
--------

With X_p(k) the bin k of polarization p (12-bit parts), the matrix entries are

.. math::

    J_{pq} = \sum_{d=-W}^{W} X_p(a_d) \, \overline{X_q(b_d)}

computed exactly (products of 24 bits, sums of 24 + ceil(log2(2W+1)) bits).
The four entries are then brought to a common scale. For each of their eight
parts v, let u be v with its bits inverted when v is negative, and let m be
the index of the highest set bit of the OR of all eight u (m = -1 when all are
zero). The exponent is E = m - 12 when m >= 13, else 0, and every part
becomes v >>> E, which lies in [-2^13, 2^13).

The determinant of the scaled matrix is computed exactly as
det = J_XX·J_YY - J_XY·J_YX, within 30 bits per part. A 12-iteration CORDIC
in vectoring mode gives its angle z (16 bits, 2^16 per turn) and a magnitude
r (32 bits):

#. If det.re < 0 the vector is negated and z starts at 2^15, else at 0.
#. For i = 0 to 11, using the x and y of the previous step: if y >= 0 then
   x += y >>> i, y -= x >>> i, z += A_i, else x -= y >>> i, y += x >>> i,
   z -= A_i.
#. r is the final x, about 1.6468 times the magnitude.

A_i = round(atan(2^-i)·65,536/(2π)) is the table ``dvk_ted_atan``. The tone
metric is min(65,535, (isqrt(r)·2^E) >> 8), where isqrt is the integer square
root rounded down. It saturates only near full-scale bins.

Moving sum at N=16
~~~~~~~~~~~~~~~~~~

At N=16 a bin is 0.4·Rs wide, so the roll-off band at each band edge
(±0.1·Rs) covers little more than one of the five bins of the set. The
matrix of one beat is then the outer product of almost a single pair of
polarization vectors, close to rank one, and its determinant is mostly
noise. On clean QPSK at -812 MHz the single-beat angle has a circular mean
resultant of 0.03 (0.61 at P=8, N=32), and the loop drifts to a false step.
Beats with different data give different vectors, so a sum of matrices over
several beats has full rank.

At N=16 the detector therefore keeps the matrices of the last 16 valid beats
and their sum S (8 parts of J_W + 4 bits). A beat presented while
``seq_state`` is TIMING or a later state goes through the determinant,
CORDIC and metric with S in place of its own J, and its metric is
min(65,535, (isqrt(r)·2^E) >> 12), so that a steady tone gives the same
metric as from one beat. A beat presented before TIMING uses its own J as
at every other N, so the CDC's dispersion scan sees the metric of each beat
alone. The matrices of every valid beat enter the sum in every state. Reset
and ``acq_restart`` empty the sum, and the beat of the restart clock enters
it first, so the sum holds fewer than 16 beats until 16 valid beats have
entered since then. When TIMING follows a restart within a few clocks, as in
the sequencer's shortest walk, its first errors and metrics come from a
partial sum (about 0.34 of the steady metric with 6 beats). At N of 32 or
more there is no sum.

A steady ADC offset turns the determinant's phase by 2P·ppm·10^-6 turns per
beat, so 16 beats at +1,000 ppm and P=4 span 0.13 turn, which costs about
3 % of the summed tone. The sum also adds 7.5 beats of mean delay to the
loop. On the same QPSK channel the model locks 6,273 clocks after LOS
clears on seeds 1 to 6 and keeps LOCKED over 66 superframes
(``p4_clean_seeds``), where before it left LOCKED or never reached it.

The step still moves in LOCKED at this size. With 16QAM at 28 dB and the
ADC +119 ppm fast, the means of 600 timing words in LOCKED lie from 154.2 to
420.1 against the channel's 249.6 (``p4_step``), in bursts about every 2,100
clocks, the time in which the ADC drifts a symbol against the FFT frames.
On the ``ted`` test's stimulus at P=4 (seed 1, +500 ppm) the mean of the
last 600 words is 1,192.1 against 1,048.6.

Tone metric level
~~~~~~~~~~~~~~~~~

The metric of a clean QPSK signal at the CDC's bin scale and the level set by
the FE is given below. The figures were taken from single beats of the test's
signal generator (2,400 beats per size, no frequency offset, no DGD). The
metric does not depend on P.

=====  ===========  ===================
N      Mean metric  1 % of beats below
=====  ===========  ===================
32     130          30
128    520          270
256    540          350
=====  ===========  ===================

From N=64 on, the bin set spans a fixed fraction of the roll-off band, so the
number of bins that carry the tone, and with it the metric, grows as N. The
CDC scales its bins by 2^-floor(log2(N)/2), which takes away a factor of two
at every even log2 N. The metric is therefore about 4N when log2 N is odd and
about 2N when it is even, and the product size N=256 gives about the same
metric as N=128. At N=32 the bin set is the minimum of five pairs, which
covers the whole roll-off band and also gives about 4N.

A threshold for lock must lie below the low tail of the table rather than
near the mean, because 64 consecutive metrics must exceed it. The ``ted``
test uses a quarter of the median of its first 200 beats, the same fraction
of a clean metric as the reset value of TONE_THR.

The timing error of the beat, in 2^-16 sample, is

.. math::

    e = (-z - 2 \cdot (\mu \bmod 2^{15})) \bmod 2^{16}

read as a signed 16-bit number, where mu is the word the NCO sent for the
same beat. The timing phase is only known modulo one sample (half a symbol),
and the modulo takes the branch nearest the NCO, so the measured phase stays
continuous as the NCO moves. The loop can therefore settle with the on-time
sample half a symbol away from the symbol centre, or with a fixed fractional
offset from it. The equalizer's T/2-spaced taps absorb both.

Loop filter and NCO
-------------------

The loop filter runs on every valid error while ``seq_state`` is TIMING or a
later state, with L = log2(2P). Besides the phase error e it uses the wrapped
difference d = (e - e') mod 2^16, read as a signed 16-bit number, where e' is
the previous valid error that the loop filter took (0 for the first error
after the loop starts), and the gear shift g of the error, which is 0 in
TIMING and 2 from EQ_DD on (see Gear shift below, which also gives the
slow gear's limit on d and the value of i that its first error starts from):

=========  ================================================================  ======
Register   Update                                                            Width
=========  ================================================================  ======
i          clamp(i + ((e·2^13) >>> (L+13+g)) + ((d·2^13) >>> (16+g)),        32
           ±STEP_MAX·2^8)
s          clamp((i >>> 8) + ((e·2^5) >>> (L+5+g)), ±STEP_MAX)               16
=========  ================================================================  ======

The three error terms (integral, difference and proportional) are formed
and registered one clock after e, i updates in the next clock, and s one
clock after i, from the new i and the proportional term of the same beat.
In TIMING (g = 0), per beat, the proportional path corrects 1/32 of the phase
error and the integral path adds 1/8,192 of it to the phase advance. The
difference term adds P/32,768 of the beat-to-beat change of the error to the
phase advance (1/4,096 at P=8 and 1/512 at P=64), so it works as a frequency
detector. A step error therefore decays with a time constant of 2^15 symbols
at every P, which is 4,096 beats at P=8 and 512 beats at P=64.

We need the frequency term because the error reaches the NCO about V+26
beats after its bins, and with the beats back to back that delay sits inside
the loop. A phase-only loop fast enough to follow the ramp of an ADC 500 ppm
fast (2P·ppm samples per beat) then has almost no phase margin left. It can
settle on a false frequency at which it slips a sample every few dozen
beats, because the delayed and wrapped error then averages to zero. Without
the difference term, and with an integral gain of 1/2,048, the loop settles
that way at N=32 with the DGD of T/2, where the beat noise is highest, on
three of the five seeds of the ``ted`` test. The wrapped difference d does not
see such slips, so the integrator keeps moving towards the true frequency,
and the lower integral gain gives the delayed loop back its margin. The
damping of the phase loop alone is about 1.4.

STEP_MAX is defined in the resampler chapter. Outside TIMING and later
states, and in the clock of ``acq_restart``, the loop is cleared: i is set
to 2^8 times the start step of the attempt (see Start steps below), s to the
start step, e' to 0, the mean m and its count n as given under Gear shift,
and the NCO holds mu = 0. A fall-back from a later state to TIMING leaves i, s, e'
and mu as they are, because the loop is usually still close to the right
phase.

A gearbox overflow is the exception. When ``gb_overflow`` is high in clock k
while the loop runs, the loop is cleared in the same way at the edge that
ends clock k, with the start step of the current attempt, so the timing word
of bins presented in clock k+1 carries that step. The
errors of clocks k-2 to k (the clock of e in the latency table), which have
not reached s yet, are dropped. The first error the loop takes after the
clear is one of clock k+1 or later, with e' = 0. The NCO keeps mu, and the
words of bins up to clock k keep the old step. We clear the loop because an
overflow proves the step wrong. At the right step the gearbox never fills
for an ADC 0 to +1,000 ppm fast, whereas the loop can settle on a false step
(about -2,000 instead of +1,048 at +500 ppm) where its phase and difference
terms cancel, and keeping it would make the sequencer's return to TIMING end
in the same overflow again.

Noise can move the error by more than half a sample from one beat to the
next, and then d wraps and adds a step of the wrong sign to i. On the example
channel at N=128 (QPSK, DGD of two symbols, 1 % clipping) such wraps are
frequent, and with a difference gain of 1/1,024 they hold i at two to three
times the right step at +500 ppm, so the resampler delivers far too many
symbols. With 1/4,096 the loop holds the right step there and also pulls in
at +1,000 ppm.

Only the difference gain grows with P. The proportional and integral gains
per beat are fixed by the delay of V+26 beats, but the ramp of an ADC
clock offset grows as 2P·ppm samples per beat, while the timeouts of the
control unit chapter shrink as 64/P clocks. At P=64 the ramp of +500 ppm is
0.064 sample per beat, four times the 0.5/32 sample that the proportional
path can correct per beat at most, so the phase path slips all the time and
only the difference term can pull the step in. When its gain was 1/4,096 at
every P, that took longer than the 4,096 clocks of EQ_CMA, and the model
stayed in EQ_CMA on the example channel. With a gain that keeps the
time constant at 2^15 symbols, the mean step over 64 words of the model at
P=64, N=256 stays within 5 % of the channel's from 1,512 to 1,650 words
after TIMING begins at +500 ppm, and from 1,728 to 1,899 words at +1,000 ppm
(``model_ppm_p64``), and every run of that test reaches LOCKED within 2^19
symbols.
The noise that the difference term passes to the step is larger at P=64 by
the same factor, and its effect in LOCKED is given under Gear shift.

Start steps
~~~~~~~~~~~

At P=8 the loop pulls in only about ±500 ppm from where it starts. At
+1,000 ppm the ramp of 0.016 sample per beat is more than the proportional
path corrects (0.5/32 per beat), the phase slips, and FRAME times out
before the difference term has moved the step. Starting every clear at
+500 ppm, the middle of the ADC's range, fixes +1,000 ppm but moves the
same limit to 0 ppm. We tried that on a copy of the model, run by hand on
the vectors of ``llr_first_scale`` (QPSK at 9.25 dB and 0 ppm, seeds 1 to
6, without its restarts). It locked 4,223 clocks after LOS cleared on one
seed, after 13,439 and 15,487 clocks on two and not at all on three,
against 4,222 clocks on every seed from a start of 0.

Each acquisition attempt therefore starts the loop from a start step of its
own. An attempt ends in the clock in which ``seq_state`` falls below TIMING
while the loop ran in the clock before, which is the sequencer's return to
SIGNAL after a timeout or a LOS. A fall-back to TIMING does not end an
attempt. Reset and ``acq_restart`` set the start step to 0 and point at the
first of the fixed steps below, and ``acq_restart`` wins over an attempt end
in the same clock.

At an attempt end the next start step is given by the first of these rules
that holds:

#. The loop took fewer than 2^A errors since its last clear (n < 2^A):
   the same start step again.
#. The loop held the phase (h < 14,336·2^A): its mean step
   floor(m / 2^(A+8)), clamped to 0 to 2,097.
#. Otherwise: the next fixed step, taken in this order and then from the top
   again.

Only rule 3, reset and ``acq_restart`` move the pointer into the fixed
steps, so after an attempt that handed on its mean step a failing attempt
takes the fixed step after the last one taken (after reset, 2,097).

=====  ===========  ==========
Order  Fixed step   ADC offset
=====  ===========  ==========
1      0            0 ppm
2      2,097        +1,000 ppm
3      1,049        +500 ppm
=====  ===========  ==========

Here m and n are the mean of i and its count (see Gear shift), and h is the
mean of |e| over the same errors, with the same rate r and the same point in
the update:

=========  ================================================================  ======
Register   Update                                                            Width
=========  ================================================================  ======
h          h + ((|e|·2^A - h) >>> r)                                         16+A
=========  ================================================================  ======

|e| of -2^15 is 2^15, and every clear sets h to 0. At an attempt end m, n
and h first take the errors that the loop filter had taken but not yet
applied, and the rules then read them. For example, when ``seq_state``
falls to SIGNAL in clock c, the taken errors of clocks c-3 and c-2 (the
clock of e in the latency table) enter the three means before the next
start step is formed, and the error of clock c-1 is dropped. An error spread evenly
over the turn has a mean |e| of 2^14 = 16,384, so the limit of 14,336 is 7/8
of that. The clear in the clock that ends an attempt already uses the new
start step. A gearbox overflow clears the loop to the start step of the
attempt in which it happens, and since it also sets n to 0, an attempt that
ends soon after an overflow starts the next one from the same step. The NCO
holds mu = 0 while the loop is cleared, and the words of those beats carry
the start step.

A LOS, or a timeout in a later state, says nothing against the clock the
loop has followed, so a loop that held the phase hands its step on, and a LOS
in LOCKED relocks from the step that locked. A loop that ran less than
2^12 symbols has not tested its start step, so that step is tried again.
Only a loop that ran longer without holding the phase moves on to a fixed
step. A loop that keeps failing that way reaches every fixed step within
three attempts, and a loop that sat on a false step is caught in the same
way. For example, on the case of ``model_ted_los`` below, a second attempt
started from 2,097 ended its EQ_CMA timeout on a mean step of 3,930 (the
channel's is 83) with h/2^A at 15,898, so rule 3 applied.

The mean of the wrapped difference d over the same errors would give the
frequency error the loop still has, but at N=32 the error of a single beat is
mostly pattern noise, and d wraps on about one beat in six even on clean QPSK
at 22 dB. On the first attempt of the ``ppm1000_reset`` channel, which slips
2,047 LSB of step below the ADC, the mean of d was worth 1,989 LSB, close to
the truth. On the QPSK case of ``model_ted_los`` at 9.25 dB, whose loop had
followed the ADC to within 110 LSB, the wraps on noise left it at 1,584 LSB,
and with differences beyond an eighth of a turn left out it gave only 361
LSB on ``ppm1000_reset``. The spread of the error separates the two kinds
of loop instead. At every attempt end of the vectors of ``model_ted_los`` and
of the channels of ``ppm1000_reset`` and ``pdl45`` (3 dB, EQ_CTRL cleared),
run by hand on a copy of the model that printed h, loops that held the phase
ended at a mean |e| (h/2^A) of 8,838 to 11,242 (16QAM), 10,349 to 11,763 (16QAM
with PDL) and 12,640 to 13,513 (QPSK at 9.25 dB), and loops that slipped or
sat on a false step at 15,665 to 17,581.

``model_ted_los`` runs the model on a 300-beat loss of light during the
first attempt (QPSK at 9.25 dB or 16QAM at 15.71 dB with the impairments of
the example channel) and requires LOCKED within 2^19 symbols of the light's
return. Its results are given under Verification. At N of 32 or more a
channel that locks on its first attempt runs exactly as it did with a single
start step of 0. The channel of ``ppm1000_reset`` ends its first attempt
without holding the phase (mean |e| of 16,677, run by hand) and locks on the
second from +1,000 ppm as before (``ppm1000_reset_seeds``). With EQ_CTRL
cleared, ``pdl45`` at 3 dB never finds the frame. In the model its later attempts start from the mean steps 271,
276 and 206 of the attempts before (the channel's step is 210), and each
reaches FRAME again.

For every valid bins beat the NCO sends the word (mu, s) and moves mu to the
value of the rule in the resampler chapter. In one clock it forms the three
candidates mu + floor(K·s/64) + (K-2P)·2^15 for K = 2P-1, 2P, 2P+1 from
products computed one clock ahead, and takes the first that is not negative.
The word carries the step of the clock before, the same step from which the
products were formed. The word of a beat leaves two clocks after its bins are
presented, in every state, so that every bins beat has its word.

Gear shift
~~~~~~~~~~

The loop filter has two gears, and the state decides which one an error
goes through. An error e of a clock in which ``seq_state`` is TIMING to FRAME
is filtered in the fast gear (g = 0) with the gains given above. An error of a
clock in EQ_DD or LOCKED is filtered in the slow gear (g = 2), in which the
three shifts L+13, 16 and L+5 of the table grow by 2 to L+15, 18 and L+7.
Every gain is then a quarter of the fast one, so the proportional path
corrects 1/128 of the phase error per beat and the integral and difference
paths add 1/32,768 of the error and P/131,072 of its change to the phase
advance (1/16,384 at P=8). The gear is read in the clock of e (the clock of e in the latency
table), the same clock that decides whether the filter takes e.

At a switch from the fast gear to the slow one, i starts from its own mean
instead of its last value. The loop filter keeps a running mean m of i over
its last 2^A errors, with A = 13 - L, which is 2^12 symbols at every P (512
errors at P=8, 64 at P=64). With n the number of errors since the last
clear (held at 2^A), every error updates

=========  ================================================================  ======
Register   Update                                                            Width
=========  ================================================================  ======
m          m + ((i·2^A - m) >>> r), r = min(floor(log2(n+1)), A)              32+A
n          min(n + 1, 2^A)                                                    A+1
=========  ================================================================  ======

from i before its own update, so m follows i quickly while n is small and
is an exponential average over about the last 2^A errors after that. Errors
that a gearbox overflow drops update neither m nor n. The first error of the
slow gear after an error of the fast one adds its terms to m/2^A (read
before m's update) in place of i. Every clear that sets i to 2^8 times the
start step also sets m to 2^A times that i and n to 0, so a mean read right
after a clear gives the start step.

In the slow gear a difference d beyond ±2^13 (an eighth of a turn) is
taken as 0. The fast gear keeps every d. s, e' and mu carry on in both
directions, and a switch back to the fast gear keeps i as it is. For
example, when ``seq_state`` shows FRAME in clock c-1 and EQ_DD in clock c,
the error of clock c-1 is the last one in the fast gear, the error of clock
c starts from m, and the first step formed in the slow gear reaches the word
of bins presented in clock c+3. A fall-back from EQ_DD or LOCKED to TIMING
switches back to the fast gear from the error of its first TIMING clock and
keeps i, s, e' and mu, as any fall-back does, and the next EQ_DD starts from
m again. A gearbox overflow clears i, s, e', m and n as described above in
either gear and leaves the gear to ``seq_state``. After an overflow in EQ_DD
or LOCKED the sequencer returns to TIMING within a few clocks (fall-back rule
3 of the control unit chapter), and the errors taken from the cleared loop
before that go through the slow gear.

We need the mean and the guard at the edge of the dispersion range, where
the tone is weak. At N=32 with a span of 8 symbols (the case of
``llr_span_sag``) the detector's error is close to uniform on noise, so in
the fast gear i wanders by a few hundred LSB of step even at 0 ppm, and the
wrapped difference d, which wraps on about a fifth of the beats there,
random-walks it further in either gear. The slow gear's phase path holds a
step error of at most 2^(13-L) LSB (512 at P=8, 64 at P=64), and much less
on a weak tone, so a step frozen at the switch, or walked off in LOCKED,
lets the NCO slip, and the equalizer output sags as it
follows a drifting sample phase. The mean of the last 2^12 symbols takes out
the wander, and the guard stops the walk in the slow gear. Once the loop
has pulled in, the error moves by far less than the guard from beat to
beat, but a step error beyond the slow gear's hold is pulled in slowly,
because the guard also drops the differences that such an error makes. A
mean lags a pull-in that is still ending when the sequencer reaches EQ_DD,
and an entry before the pull-in slips the NCO whether the slow gear starts
from m or from i (``model_ted_entry``). The mean covers only 2^12 symbols
to keep that lag small. Over 2^14 symbols it left the step about 200 LSB
low on ``ppm1000``'s channel, whose loop pulls in from 0 during EQ_RDE and
FRAME, and LOCKED was then lost. The fast gear keeps the full difference,
because the pull-in itself relies on it: with the guard in the fast gear
from EQ_CMA on, ``ppm1000`` no longer pulled in.

We shift gears because the fast gains leave too much timing jitter once the
equalizer depends on a steady sample phase. On the example channel they let
the loop jitter about 0.1 sample RMS in LOCKED and drift to a false
frequency there, so the sample phase walks by tens of samples and the
equalizer output collapses. A quarter of the gains narrows the loop, so far
less of the beat noise reaches the step and the integrator. With the slow
gear, QPSK in ``model_lock_long`` stays in LOCKED to the end and its LLR bit
error rate falls from 8.6e-2 to 3.7e-3.

``model_ted_jitter`` measures the sample phase of the words in LOCKED
against the channel's own ADC clock, on the example channel at +500 ppm
(seed 1, 80 superframes, MODE.PILOTS). The mean of each LOCKED stretch is
removed, because the loop settles at any fixed offset. The error that the
equalizer cannot follow lies between the whole error and its part above
4,096 symbols, so the SNR penalty is given for both, on a raised-cosine
signal (roll-off 0.2) at the BER target's SNR. It is computed from the
error, not measured at the equalizer output.

========  ==========  =========  ============  =========  ===============
P, N      Modulation  RMS error  Above 4,096   Walk       Penalty (dB)
                      (sample)   (symbol RMS)  (sample)   whole / above
========  ==========  =========  ============  =========  ===============
64, 256   16QAM       0.025      0.0006        0.12       0.042 / 0.000
64, 256   64QAM       0.022      0.0005        0.10       0.118 / 0.000
8, 128    16QAM       0.047      0.0113        0.21       0.147 / 0.035
8, 128    64QAM       0.044      0.0110        0.23       0.457 / 0.122
========  ==========  =========  ============  =========  ===============

The walk is the peak-to-peak of the error's mean over 4,096 symbols. At P=8
the loop's bandwidth in symbols is eight times that at P=64, so more of the
beat noise falls above 4,096 symbols there. Every run stays in LOCKED
from its first entry to its end.

The shift waits for EQ_DD because ``tim_lock`` rests on the tone alone, so
the sequencer leaves TIMING 64 metrics after the tone appears, whether or not
the loop has pulled in. With the shift at EQ_CMA the slow gear would do most
of the pull-in, and in the ``ted`` test the mean step of the last 600 words
then ends at 161 to 1,146 for 1,049 (+500 ppm), more than 10 % off on 14 of
its 20 runs (seeds 1 to 5). By EQ_DD the loop has spent EQ_CMA, FO_COARSE,
EQ_RDE and FRAME in the fast gear.

Lock
----

The lock detector runs while the loop runs, on every tone metric. Unlocked,
it counts consecutive metrics above ``cfg_tone_thr`` and asserts ``tim_lock``
on the 64th. Locked, it counts consecutive metrics at or below the threshold,
and on the 64th it clears ``tim_lock`` and pulses ``tim_loss``.

Reset, ``acq_restart``, a state before TIMING and a change of ``seq_state``
into TIMING clear the lock and the count without a pulse. The last case
covers the sequencer's fall-back from EQ_CMA or a later state after a gearbox
overflow or a timing loss. Without it the sequencer would pass TIMING again
on the old lock, so we make the lock be earned again over 64 fresh metrics.

For example, when ``seq_state`` shows EQ_CMA in clock c-1 and TIMING in clock
c, the lock and the count are cleared at the edge that ends clock c, so
``tim_lock`` is low from clock c+1, one clock after the TED sees the new
state and within the three clocks that the control unit chapter allows. A
metric that arrives in clock c is not counted and gives no ``tim_loss``. The
first metric that can count arrives in clock c+1, so ``tim_lock`` is high
again at clock c+65 at the earliest. Only the lock and the count are cleared.
The loop filter, the NCO and the detector pipeline carry on.

Latency
-------

For bins presented at clock t, with V = ceil(log2(2W+1)) adder levels (3 at
N=16 and N=32, 4 at N=128, 5 at N=256), and M = 2 clocks for the moving sum
at N=16 and 0 at other N:

====================================  ==============
Output                                Clock
====================================  ==============
m_tim word of the beat                t+2
error e of the beat                   t+V+M+23
first timing word using that error    bins at t+V+M+26
tone metric and bank id               t+V+M+40
tim_lock, tim_loss                    t+V+M+41
====================================  ==============

The tone metric is produced in every state. ``acq_restart`` clears the valid
bits of the detector pipeline, so beats in flight give no error and no metric,
but it does not touch the input register, so their timing words are still
sent.

Verification
------------

The ``ted`` test feeds bins from a NumPy FFT of a synthetic RRC QPSK signal at
two samples per symbol, checks every timing word, tone metric and lock
output bit for bit against a clock-stepped model written from this chapter
(with spectral offsets up to ±12,000, past the clamp, before the loop starts),
and checks that the loop locks on a timing offset
with the ADC +500 ppm fast, and with a DGD of T/2 at a 45-degree
polarization state, where the plain X+Y sum vanishes.

From TIMING on, the test's state follows ``tim_lock`` two clocks late, as
the sequencer would. The first lock leads to 200 clocks of EQ_CMA and a
fall-back to TIMING, the second to a walk of 40 clocks each through EQ_CMA,
FO_COARSE, FRAME, EQ_DD and LOCKED and another fall-back, and the third to
EQ_CMA, in which 10 clocks of SIGNAL end the attempt after 2^A beats plus
200, before EQ_CMA to the end. The restart keeps the state in its own clock
and then passes through SIGNAL, and a walk that it cuts short is repeated.
The walk takes the loop into the slow gear at EQ_DD and back at the
fall-back. The stimulus begins with two stretches of noise bins in TIMING,
each 2^A + 200 beats long and each ended by 10 clocks of SIGNAL, and then
SIGNAL replaces TIMING twice more for 10 clocks (70 and 150 clocks into the
signal), as after a timeout. The model must then start the loop from 2,097
and 1,049 after the noise, from 1,049 again after the short runs, and after
the last run from a mean step that is no fixed step and lies between 0 and
1.05 times the channel's step. At N=32 the last start was 715 and 815 (DGD
0 and T/2, seed 1), and at N=128 the attempt that ends in the first SIGNAL
of the third lock also starts from its mean step (1,093 and 1,094).

There is no resampler, so the stimulus pulses ``gb_overflow`` itself, three
times: in CD_SCAN, where it must change nothing, 60 clocks into the first
TIMING, and two clocks before the walk falls back from LOCKED, so that this
fall-back is the sequencer's answer to an overflow in the slow gear.

Apart from the comparison with the model, the testbench checks from this
chapter alone that ``tim_lock`` is low in the clock after each fall-back taken
while locked, that it comes back only after at least 64 tone metrics, and
that the word of every beat presented while the loop is cleared carries
mu = 0 and one step for the whole stretch, within 0 to 2,097, and that the
word of bins presented in the clock after an overflow while the loop runs
carries the step of the stretch before the attempt. It counts the attempts
itself and requires two of them to end. The model requires two
such fall-backs, each followed by a new lock. The checker ``dvk_ted_sva``
holds the same drop of the lock and the count on every change into TIMING,
and in the clock after an overflow while the loop runs, s within 0 to 2,097
and i at 2^8 times s. The model's own check (``model_ted``)
compares the first step of a loop started in TIMING and one started in EQ_DD
with the table above.

The threshold was 0.4 times the median before. At N=32 with the DGD of T/2
the single-beat metric then fell below it so often that a new lock took up
to 572 metrics, and on seeds 8 and 9 the lock after the last fall-back did
not come before the stimulus ended, although the step had pulled in
(1,043.5 and 1,054.8 for 1,048.6). With a quarter of the median the
reference model meets the test's lock criteria at N=32 with the DGD of T/2
for seeds 1 to 5, 8 and 9.

``model_ted_los`` runs the whole model with the ADC beat in every clock, a
300-beat loss of light during the first attempt and MODE, RDE_DWELL,
DD_DWELL and CD_SPAN as in the QPSK case of the Start steps. LOCKED follows
the light's return by the number of symbols below, against 2^19.

=======  ==========  =========  ==========  ===============
P, N     Modulation  ADC (ppm)  Light gone  Symbols to lock
                                (ADC beat)
=======  ==========  =========  ==========  ===============
8, 32    QPSK        +39.8      1,200       32,048
8, 32    QPSK        +39.8      1,911       34,552
8, 32    QPSK        +39.8      2,400       30,640
8, 32    QPSK        +39.8      3,600       29,232
8, 32    QPSK        +500       1,200       40,256
8, 32    QPSK        +500       1,911       100,136
8, 32    QPSK        +500       2,400       104,424
8, 32    QPSK        +500       3,600       29,256
8, 32    QPSK        +1,000     1,911       34,592
8, 32    QPSK        0          2,000       33,824
8, 32    16QAM       +39.8      2,000       33,840
8, 32    16QAM       +100       1,500       29,648
8, 32    16QAM       +500       3,000       34,048
64, 256  QPSK        +500       1,200       167,616
64, 256  QPSK        +39.8      1,600       60,032
=======  ==========  =========  ==========  ===============

In the two slow cases at +500 ppm the attempt after the loss of light times
out in FRAME and the one after it locks. At P=64 the light goes in LOCKED in
the last case, which then relocks from the step that locked.

``TED_SPC`` (8 by default) sets the test's P. With ``TED_SPC=64
TED_SIZES=256`` it runs the loop at the product size, where the model pulls
in from a step of 0 within the stimulus. With ``TED_SPC=4 TED_SIZES=16`` it
runs the moving sum. There the stimulus of 5,024 beats stops before the
design runs, because the test's own premise fails on the model: at seed 1
without DGD the mean step of the last 600 words is 1,192.1 for 1,048.6
(limit 10 %), the swing described under Moving sum at N=16. Run by hand on
the same stimulus, the testbench passes and the design equals the model in
all 8,599 clocks. The case with the DGD of T/2 was not run on this
stimulus. It fails the premise that the plain X+Y sum vanishes, which it
does not at N=16 (ratio 1.76 against the limit of 0.5 before).
