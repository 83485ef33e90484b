Resampler (dvk_rsm)
===================

The resampler turns the dispersion-compensated samples, taken on the ADC's own
clock, into exactly two samples per symbol. A cubic Farrow interpolator
computes 2P+1 candidate output samples per input beat at the positions given
by the timing word from the TED, and between 2P-1 and 2P+1 of them are valid.
The gearbox collects the valid samples and emits them 2P at a time, with the
on-time sample of every symbol in an even lane. Gain is one.

Ports
-----

==================  ===  ==================================================
Port                Dir  Meaning
==================  ===  ==================================================
s_smp_*             in   samples from the CDC, see the design overview
s_tim_valid         in   one timing word, pushed into the timing FIFO
s_tim_mu            in   position of the beat's first output, u1.15 samples
s_tim_step          in   step minus one, signed, 2^-21 sample per sample
m_pair_*            out  two samples per symbol, on-time sample in even lanes
gb_overflow         out  one-clock pulse, one symbol pair was dropped
==================  ===  ==================================================

Timing word
-----------

The TED sends one timing word for every valid bins beat, and the CDC sends
exactly one bins beat for every valid sample beat, in the same order. The
resampler pairs the k-th timing word with the k-th valid sample beat through
a FIFO of 64 words, so it does not depend on how far the bins lead the
samples. A sample beat pops the FIFO three clocks after it is presented, and a
word is readable the clock after it is presented. A word may therefore reach
the resampler from 61 clocks before its sample beat to two clocks after it,
which with the TED's two clocks covers a bins lead of 0 to 63 clocks. The CDC
chapter gives its lead as 4·log2(N) + 1 clocks (29 at N=128, 33 at N=256),
so every N up to 2^15 fits. A word
that arrives while the FIFO is full and no word leaves in that clock is
discarded. A sample beat that finds the FIFO empty is interpolated with the
word mu = 0, step = 0. Both are errors of the integration, and the bound
checker asserts that neither happens. The FIFO is emptied by reset only, because
``acq_restart`` does not flush the beats in flight between the TED and the
resampler.

For a word (mu, s) the candidate outputs j = 0 to 2P of the beat lie at

.. math::

    q_j = \mu + \lfloor j s / 64 \rfloor, \qquad p_j = j \cdot 2^{15} + q_j

in units of 2^-15 sample, where ``floor`` is an arithmetic shift right by 6
and p_j counts from lane 0 of the beat. Candidate j is valid when
p_j < 2P·2^15. The step is clamped by the TED to
\|s\| <= STEP_MAX = min(32767, floor(2^21 / (2P+2))), so the valid candidates
are always lanes 0 to K-1 with K = 2P-1, 2P or 2P+1, and q_j lies in
(-2^15, 2·2^15). The TED's NCO moves mu to q_K - (2P-K)·2^15 for the next
beat, which always lies in [0, 2^15 + STEP_MAX/64], so q_j stays below 2^16.

Each word also toggles a parity bit when K is odd. The parity before a beat
says whether its first valid output is an on-time sample (parity 0) or not.
The TED and the resampler compute K from the same word with the same rule, so
their parities agree. The parity is cleared by reset only.

Interpolation
-------------

The resampler keeps the last six samples of the previous valid beat, so the
window of a beat is w[0..2P+5], the six held samples followed by the 2P new
ones. Candidate j uses the four samples w[n_j-1 .. n_j+2] with
n_j = j + 2 + floor(q_j / 2^15), so each lane chooses between two adjacent
windows (n_j in {j+1, j+2} for a negative step and {j+2, j+3} otherwise), and
the fractional position is f = q_j mod 2^15. The output therefore sits four
samples later than p_j counts, a fixed delay that the timing loop absorbs.

The first beat to pop a word after reset, and after ``acq_restart`` (a beat
popping in the clock of ``acq_restart`` counts as after it), only fills the
six-sample history and produces no output. Its word is still popped and still
toggles the parity.

Every component (XI, XQ, YI, YQ) is interpolated alone with the same f by a
cubic Lagrange Farrow structure in Horner form. With x_-1, x_0, x_1, x_2 the
four window samples, all integers:

===========  ===================================================  ========
Quantity     Definition                                           Width
===========  ===================================================  ========
d3           -x_-1 + 3x_0 - 3x_1 + x_2                            14
d2           3x_-1 - 6x_0 + 3x_1                                  14
d1           -2x_-1 - 3x_0 + 6x_1 - x_2                           14
t2           d2 + ((d3 · f) >>> 15)                               15
t1           d1 + ((t2 · f) >>> 15)                               16
t0           (t1 · f) >>> 15                                      16
y            sat10(round((t0 · 10923 + x_0 · 2^16) / 2^16))        10
===========  ===================================================  ========

Here >>> is an arithmetic shift right (floor), round is round half up as in
``dvk_rnd_sat`` and 10923 is 2^16/6 rounded. At f = 0 the output is x_0
exactly. Saturation can only act on overshoot between full-scale samples.

Gearbox
-------

The gearbox (``dvk_rsm_gearbox``) holds up to CAP = 4P samples, which is 2P
for one output beat plus a margin of 2P. In every clock the valid samples of
the arriving beat are appended behind the held ones, and if at least 2P
samples are then present the oldest 2P leave as one output beat, oldest in
lane 0. The output beat and its valid bit are registered. When fewer than 2P are present the
output valid is low.

The first sample kept after reset or ``acq_restart`` must be on-time. While
the gearbox is not aligned, a beat with parity 1 loses its first sample, and
the first beat with a valid sample sets the aligned state. From then on the
parity of the stream follows from the count, so even lanes always carry
on-time samples.

If more than CAP samples would remain after the output, the newest two samples
of the arriving beat (one symbol) are dropped and ``gb_overflow`` pulses in
the same clock as the output register is loaded. The arrival can exceed the
output by at most one sample per clock, so one pair is always enough. Apart
from the alignment sample and these pairs no sample is ever lost or
duplicated.

Each held sample carries the suspect bit of its beat ORed with that of the
previous valid beat, because the Farrow window reaches six samples back. An
output beat's ``m_pair_suspect`` is the OR of the bits of its 2P samples, so
it covers every input beat that fed it.

The occupancy update and the append shift form a loop of one clock, which is
the unit's longest path at P=64.

At +1,000 ppm the ADC delivers one sample more than needed every 1/(2P·0.001)
beats (about eight beats at P=64), so a beat of 2P-1 samples arrives about
every eight beats at P=64 and every 62 beats at P=8. The gearbox then idles
for one clock once every 2P such beats, about once per thousand clocks.

An overflow means that the timing word is wrong, not that the gearbox is too
small. The held count grows by K with every arriving beat and falls by 2P
with every output, so it follows the NCO's phase against the ADC's. With the
step right, the count after an output stays about 2P or below whatever the
ADC's rate in the range, and the margin of 2P is there for the loop's phase
error and its transients.
A step that stays Δs below the right one adds 2P·Δs/2^21 samples per beat and
fills the margin in about 2^21/Δs beats. For example, a step of -1,350 when
the ADC is +500 ppm fast (right step +1,048) makes one sample too many every
55 beats at P=8, and the first overflow comes about 870 beats after the
count leaves 2P. No capacity can absorb such a step, so the overflow is
passed on and the timing loop has to correct the step.

Only reset and ``acq_restart`` empty the gearbox, so it is still nearly full
when the sequencer falls back to TIMING on an overflow. Once the step is
right again at +500 ppm, the excess drains by one sample every
1/(2P·0.0005) beats, which is 2,000 beats for the whole margin at any P.
Until then a small negative phase step can overflow again.

Latency and reset
-----------------

A valid sample beat presented at clock t has its samples at the gearbox input
in clock t+18, so an output beat completed by that beat is presented at t+19.
Samples that wait in the gearbox leave with a later beat. ``gb_overflow``
is presented in the same clock as the output it accompanies.

Reset clears the timing FIFO, the parity, the history-valid bit, every
pipeline valid bit and the gearbox (occupancy zero, not aligned). It also
clears the suspect bit kept from the previous valid beat, so the first beat
after reset is marked suspect only when its own samples are.
``acq_restart`` clears the history-valid bit and empties the gearbox but
leaves the FIFO and the parity. Samples that reach the gearbox in the clock of
``acq_restart`` are discarded, and later beats already in the pipeline still
reach the gearbox.

Verification
------------

The gearbox has its own testbench (``gearbox``) with sequence-numbered samples
at P=8 and P=4, a bound checker, and a SymbiYosys proof at P=4 with reduced
sample width. The Farrow datapath, the position rule, the timing FIFO and the
gearbox inside the unit are checked bit for bit by the ``farrow`` test against
the reference model, driven with the stimulus the RTL got.
