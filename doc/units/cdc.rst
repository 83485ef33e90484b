Dispersion compensator (dvk_cdc)
================================

The CDC removes chromatic dispersion by overlap-save filtering in the
frequency domain. Every valid beat brings 2P new samples per polarization.
Together with the last N-2P samples already seen they form an N-point frame,
which goes through a fully parallel FFT, a multiply by one bank of N complex
coefficients, and an IFFT. The last 2P outputs of the IFFT are the
compensated samples of the beat. The bins after the bank multiply also go to
the TED, and a spectral offset tracker reads the FFT output to centre both
the bank and the TED's bin set on the signal band.

Throughout, N is ``NFFT``, L = log2(N), H = N/(2P) - 1 is the number of
earlier beats in a frame and D = (N-2P)/2 is the centring delay in samples.
At P=8 and N=128, L=7, H=7 and D=56.

Ports
-----

=================  ===  =======================================================
Port               Dir  Meaning
=================  ===  =======================================================
s_smp_*            in   samples from the FE, see the design overview
seq_state          in   sequencer state, the offset tracker runs outside IDLE
cfg_cd_mode        in   DVK_CD_MANUAL, DVK_CD_HELD or DVK_CD_SCAN
cfg_cd_span        in   requested span S, signed, 1/8 symbol per LSB
cfg_cd_range       in   half-width of the blind scan, whole symbols, 0 for the limit
s_tone_*           in   clock-tone metric and the bank id of its bins
m_smp_*            out  compensated samples, same packing and level as s_smp
m_bin_valid        out  one bins beat for every valid sample beat
m_bin_data         out  2 x N bins after the bank multiply, 12-bit, natural order
m_bin_bank         out  id (0 or 1) of the bank that multiplied these bins
m_bin_offset       out  spectral offset estimate, Fs/65,536 per LSB, signed
cd_est             out  span of the active bank after the clamp, 1/8 symbol per LSB
cd_done            out  the active bank was built from the requested span
cd_fail            out  the blind scan found no peak
=================  ===  =======================================================

Frame and history
-----------------

The frame of polarization p for a valid beat is x[0..N-1], oldest first, where
x[N-2P+j] is lane j of the new beat and x[0..N-2P-1] are the last N-2P samples
of earlier valid beats. The history advances on valid beats only.

The output is held invalid until the history has filled. A history counter is
cleared by reset and by ``acq_restart`` and counts valid beats up to H. A
valid beat that arrives while the counter is below H fills the history and
produces no output. A beat presented in the same clock as ``acq_restart`` is
neither counted nor output, and the restart also clears the suspect history.
In the default build a beat that arrives before the first bank is complete
(see Banks) fills the history but produces no output. Beats already in the pipeline
when ``acq_restart`` arrives still leave the unit.

The suspect bit of an output beat is the OR of the suspect bits of the H+1
beats in its frame (the beat itself and the H valid beats before it), so the
window is N/(2P) beats: 8 at P=8 and N=128, and 2 at P=8 and N=32 and at the
product size.

FFT and IFFT
------------

Both transforms are the same module (``dvk_cdc_fft``): a radix-2
decimation-in-frequency pipeline of L stages of N/2 butterfly slices
(``dvk_cdc_bfly``), with natural-order input and the bit-reversed output
rewired to natural order. N may be at most 256. Data words are 15-bit signed
I and Q. The FFT input is the 10-bit sample shifted left by 3. Stage s (s = 0 .. L-1) pairs a = x[i] with
b = x[i+h], h = N/2^(s+1), for the i whose bit log2(h) is 0, and computes

.. math::

    A = \mathrm{rs}(a + b,\ \sigma_s), \qquad
    B = \mathrm{rs}((a - b) \cdot W,\ 14 + \sigma_s)

where W = round(16384 exp(-j 2 pi m / N)) with m = (i mod h)·2^s (the
conjugate in the IFFT), rs(v, n) is round half up by n bits then saturation
to 15 bits (``dvk_rnd_sat``), applied to I and Q separately, and σ_s is 1 for
odd s and 0 for even s. The complex product is formed as
re = ar·wr - ai·wi and im = ar·wi + ai·wr, exactly, in 31 bits. The twiddle
table holds round(16384 cos(2 pi i/256)) and round(-16384 sin(2 pi i/256))
for i = 0 .. 127, and a size N reads entry m·256/N. Python's ``round`` gives
the exact table, which has no ties.

Each stage takes four clocks: the sum and difference, the four products, the
two product sums, and the rounding. The upper output A takes the same four
clocks through plain registers. A transform therefore has a latency of 4L
clocks and scales by 2^-floor(L/2) apart from rounding. The two scalings
together give the gain 2^(L - 2 floor(L/2)), which is 1 for even L and 2 for
odd L, and the output stage removes it.

Banks
-----

A bank holds N coefficients c[k] = cr + j ci, 16-bit signed each with 16384
as 1.0. The bank multiply forms the exact product Y = X·c in 31 bits per
part, and from it the IFFT input rs(Y, 14) and the bin output, rounded half up
by 17 bits and saturated to 12 bits. A bin therefore equals the DFT of the
frame in input LSBs, scaled by 2^-floor(L/2), times c[k]. The TED's bin set
must allow for this scale.

There are two banks and one serves both polarizations. The generator writes
only the inactive bank, four bins per clock in bin order. When the last group
of a build is written the active bank changes at the end of that clock, and a
copy of the active bank is registered every clock in front of the multiply.
A beat whose FFT output appears at clock c is multiplied by the bank that was
active during clock c-1, and ``m_bin_bank`` carries that bank's id. The first
bank after reset becomes active N/4 + 15 clocks after the first clock in which
the unit's registered copy of ``rst_n`` is high. Reset makes bank 0 the active
one, so the first build is written into bank 1 and the first bins carry id 1.
The ids then alternate with every completed build.
``acq_restart`` leaves the active bank in use and starts a new build.

Coefficient generator
---------------------

The generator runs builds back to back, each N/4 + 15 clocks long, counted by
a build clock b from 0. At b = 0 it latches the requested span s and the
offset estimate o. The span is clamped to ±1023 (about ±128 symbols). The
scale A = (s·27307 + 512) >>> 10 (about s·2^9/19.2) is ready at b = 3. At
b = 4 + g the group g = 0 .. N/4-1 enters a per-bin pipeline of eleven
registers, and its four coefficients are written at the end of clock
b = 15 + g. The bank therefore completes at the end of b = N/4 + 14.

For bin k (signed bin κ = k for k < N/2 and k - N otherwise) the pipeline
computes, in order:

=====  =========================================================  ========
Step   Operation                                                  Width
=====  =========================================================  ========
1      d = (κ·2^(16-L) - o) mod 2^16, signed, e = -k·D mod N      16
2      a = \|d\|                                                  17
3      (m1, m2) = (a, a) if a <= 19661, else (19661, 2a - 19661)  16
4      q = m1·m2, unsigned                                        30
5      q' = (q + 2^14) >> 15                                      15
6      P = A·q'                                                   31
7      θ = (e·2^(24-L) - P) mod 2^24                              24
8      n = ((θ >> 11) + 1) >> 1, modulo 4096                      12
9      quadrant u = n >> 10, r = n mod 1024, r' = 1024 - r        11
10     t = T[r], t' = T[r']                                       15
11     c by quadrant, see below                                   16
=====  =========================================================  ========

Here d is the frequency of the bin relative to the offset estimate in units of
Fs/65,536, and the square is formed by a multiplier rather than a
squared-index table because the offset makes the index fractional. The value
19661 is the band edge (1+β)/2·Rs in those units, and q is d^2
inside the band and its tangent at the edge outside it, so the group delay is
flat beyond the band. θ is the coefficient's phase in turns times 2^24. The
quarter-wave cosine table is T[i] = round(16384 cos(2 pi i / 4096)) for
i = 0 .. 1024. The coefficient is (t, t') for u = 0, (-t', t) for u = 1,
(-t, -t') for u = 2 and (t', -t) for u = 3, written as (cr, ci), so c is
exp(j 2 pi θ/2^24) and e carries the centring delay with its minus sign.

As an example, take bin k = 1 at N = 128, P = 8 (D = 56) with S = 0. Then
e = -56 mod 128 = 72, θ = 72·2^17, n = 2304, u = 2 and r = 256, and the
coefficient is (-T[256], -T[768]) = (-15137, -6270), which is
16384 exp(-j 2 pi 56/128) rounded. With S = 0 the bank is a pure delay, so
a sample at x[i] of the frame leaves the IFFT at x'[(i+D) mod N].

The result is close to

.. math::

    c[k] = \exp\left(-j 2 \pi \frac{k D}{N}\right)
           \exp\left(-j \pi S \frac{(f_k - f_o)^2/R_s^2}{1+\beta}\right)

inside the band, with S the span in symbols, f_k the bin frequency and f_o
the offset estimate. The first factor is the centring delay (at N = 4P simply
(-j)^k) and puts the compensated response in the middle of the overlap. The
second is the inverse of the channel's dispersion centred on the offset. With
this delay a span up to (N-2P)/2 symbols fits the overlap at any offset.

Span request and modes
----------------------

The generator builds from a span request register. In DVK_CD_MANUAL the
register follows ``cfg_cd_span`` one clock later. In DVK_CD_HELD it keeps its
value, so the last loaded span stays. In DVK_CD_SCAN it follows
``cfg_cd_span`` like manual mode until a blind scan starts, and from then on
the scan owns it (see Blind scan). Reset clears it to 0. The first build
after reset latches the request in the first clock after reset, before the
register has taken ``cfg_cd_span``, so the first bank is always built for a
span of 0.

``cd_est`` is the span that the active bank was built from, after the clamp
to ±1023, and 0 until the first bank is active. A request of 1,500 therefore
reads back as 1,023. In manual and held mode ``cd_done`` is high while a bank
is active and ``cd_est`` equals the span request register clamped the same
way, and ``cd_fail`` is low.

Blind scan
----------

In DVK_CD_SCAN the CDC finds the span by itself. It gives every trial span
one bank, scores the trial by the TED's tone metric of the bins that this
bank multiplied, and sweeps a coarse grid and then a fine grid around the
best coarse trial. The best trial is loaded and stays loaded.

The clock tone lives in the band-edge bins. A residual span ΔS turns the
phase of X(a)·conj(X(a+N/2)) by about 2πΔS·δ/((1+β)Rs) across the bins, where
δ is the distance from the band edge, and the roll-off band is β·Rs wide. The
products then stop adding up once ΔS reaches about (1+β)/β = 6 symbols, so
the metric's peak is about 12 symbols wide at its base. We use a coarse step
of 8 symbols, which leaves the true span within 4 symbols of a coarse trial,
and a fine step of 1 symbol.

The scan promises a span at which the receiver locks, not the channel's own
span. Near the top of the peak the metric changes little from one fine trial
to the next, so the beat noise of the tone decides between neighbouring
trials. A winner a few symbols from the channel's span leaves a residual
that the equalizer's 15 T/2-spaced taps take up. How close the winner lies
has been measured only on the example channel's 48 symbols (``model_scan``,
see Duration): +46 to +49 symbols on every seed at N=256, and +45 to +50
symbols at N=128 whenever the true peak wins. At N=32, where the trials see
the fewest bins, no test measures the distance. The 2-symbol window of the
``cdc_scan`` test (see Verification) is the expectation of its own cases,
not a bound of the scan.

Aliases
~~~~~~~

The metric sees the bank only through the phase difference between the two
bins of each pair. Bins a and a+N/2 lie Rs apart, so for a bank of span S this
difference grows by 4πS/((1+β)N) from one pair to the next, and a bank of span
S + (1+β)N/2 symbols turns every pair by a whole number of turns more. The
metric is therefore periodic in the span with a period of (1+β)N/2 symbols,
apart from rounding: 153.6 symbols at N=256, 76.8 at N=128 and 19.2 at N=32.
Every peak has aliases of the same height one period away, and the scan can
only tell the true span from its alias when the range is narrower than a
period.

At the product size the whole range (128 symbols wide) is narrower than the
period, and so is the whole range at N=32 (16 symbols wide). At P=8 and N=128
the whole range is 112 symbols wide, so a span beyond ±20.8 symbols has an
alias inside it. The example channel's +48 symbols has its alias at
-28.8 symbols. The two peaks differ by noise only, and the scan picks either
of them. The equalizer then tells them apart, because it converges only on
the true span, and the next entry to CD_SCAN tries the alias (see Retries).
Firmware that has an estimate of the span can avoid the wrong pick by
centring the range on it with ``cfg_cd_span`` and setting ``cfg_cd_range`` to
38 symbols or less at that size.

Range and trials
~~~~~~~~~~~~~~~~

All spans are in 1/8 symbol. Let G = 4(N-2P), the span limit (N-2P)/2 in
those units (448 at P=8 and N=128, 512 at the product size). The half-width
is R = 8·``cfg_cd_range``, or G when ``cfg_cd_range`` is 0, and the centre
C is ``cfg_cd_span``. The scan covers

.. math::

    lo = \mathrm{clamp}(C - R, -G, G), \qquad hi = \mathrm{clamp}(C + R, -G, G)

The coarse trials are lo, lo + 64, lo + 128 and so on, up to the last one not
above hi, so there are Nc = floor((hi - lo)/64) + 1 of them (15 at P=8,
N=128 and 17 at the product size, for the whole range). With b the best
coarse trial, the Nf = 8 fine trials are b - 32, b - 24, b - 16, b - 8,
b + 8, b + 16, b + 24 and b + 32 in this order, each clamped to [lo, hi]. Trials
are numbered from 0 in the order they are built, coarse first.

Start and builds
~~~~~~~~~~~~~~~~

A scan starts in the clock in which the CDC sees ``seq_state`` at CD_SCAN
after a clock in which it did not, with ``cfg_cd_mode`` at DVK_CD_SCAN. At the
edge that ends that clock the scan clears its results, its trial count and
the tags of both banks, and loads its request register with
``cfg_cd_span``, or with the retry span when a retry applies (see Retries),
in which case nothing of the following happens. At the next edge it forms C - R and C + R, and at the edge
after that it clamps them and loads the first coarse trial, lo, into the
request. From the scan's start on the generator reads the scan's request
directly, so a build that starts in the clock after that edge already takes
trial 0.

The generator keeps running builds back to back, B = N/4 + 15 clocks each.
Each trial gets K consecutive builds, with

.. math::

    M = 3072 / P, \qquad K = \lceil 3M / (2B) \rceil

where M is the number of readings that score a trial (48 at P=64, 384 at
P=8). So a trial's banks are active for at least M clocks even when a third
of the ADC clocks are idle (K = 1 at the product size, 13 at P=8 and N=128,
26 at P=8 and N=32). In the clock with build clock b = 0 the build latches the
request. If the request holds a trial, the build is tagged with that trial's
number, and after the K-th such build the request moves on to the next trial
of the grid at the same edge. After the last coarse trial's K-th build the
request keeps that trial and the builds are untagged, until every coarse
trial has been scored. A reading presented in clock r enters its trial's
score at the edge that ends clock r+3, and a trial counts as scored from
that edge on. Call x the first clock after the last coarse trial's K-th build
in which every coarse trial is scored. The scan forms b - 32 at the end of
clock x+1 and loads it, clamped, into the request at the end of clock x+2.
The fine grid ends the same way. With y the first clock after the last fine
trial's K-th build in which every trial is scored, the scan decides at the
end of clock y+1.
A bank carries the tag of the build that wrote it.

Readings
~~~~~~~~

The TED sends one tone reading for every valid bins beat, in order, tagged
with the bank id of the bins. The scan numbers the valid bins beats it sends
on ``m_bin_*`` and the readings it receives on ``s_tone_*``, each modulo
4096. Reset clears both counts. In the clock of ``acq_restart`` the reading
count takes the value of the bins count, and a reading presented in that
clock is not counted, because the TED drops exactly the beats in its
pipeline at the restart. The reading numbered j is then always the metric of
the bins beat numbered j.

Trial k starts with the first valid bins beat whose bank carries tag k, and
its number becomes start_k. The score of trial k is the sum of the metrics of
the M readings numbered start_k to start_k + M - 1 (16 + log2(M) bits,
rounded up). The scan keeps start_k, the trial's span and the bank id of its
first bins beat until the trial is scored, for up to four trials at once.
Readings outside every window are ignored. Because the numbering is exact,
the bank id is needed only as a check, and the scan fails when any of these
holds:

* the first reading of a window carries another bank id than the trial's
  first bins beat,
* a bins beat of another trial, or of an untagged bank, follows fewer than M
  beats of the current trial, so the trial was short,
* the tag of a new trial is not one more than the tag before, so a trial got
  no valid beat at all,
* a fifth trial would have to be kept.

For example, at P=8 and N=128 (B = 47, M = 384, K = 13) trial 3's banks are
active for 611 clocks, so with an idle ADC clock in five they multiply about
489 valid beats. If its first beat leaves as bins number 2,000, the readings
numbered 2,000 to 2,383 form its score, whatever trials 2 and 4 are doing at
the time.

Decision
~~~~~~~~

A trial's score replaces the best so far only when it is larger, so a tie
keeps the earlier trial. The scan also keeps the smallest coarse score. When
the last fine trial has been scored, the scan decides:

* it fails when a trial was short or missing, or when the best coarse score
  is not larger than the smallest coarse score plus that score shifted right
  by 3, that is when the peak stands less than 1/8 above the floor,
* otherwise the best trial of both grids wins and the request register takes
  it.

After a win ``cd_done`` follows the rule of manual mode, so it rises when the
winner's bank is active, and ``cd_est`` then reads the winner. After a
failure ``cd_fail`` is high until the next scan starts, ``acq_restart`` or
reset, and the sequencer falls back to SIGNAL with cause CD_FAIL. While a
scan runs both flags are low. The request keeps the winner, or after a
failure its last trial, in every state until the next scan starts or
``acq_restart``. A scan abandoned because ``seq_state`` left CD_SCAN makes no
decision and leaves the request as it is. In scan mode ``cd_done`` is
therefore low at every time except after a win or a retry, also before the
first scan after reset or ``acq_restart``.

Retries
~~~~~~~

A later entry to CD_SCAN does not always sweep again. The scan keeps one
retry span, and an entry that finds the retry armed loads that span into
the request instead of ``cfg_cd_span`` and goes straight to the state of a
win, without a sweep. ``cd_done`` then rises as soon as a bank built from that
span is active, at most about 2B clocks later, and the sequencer goes on to
TIMING. Every entry disarms the retry, so each one is used once, and reset
and ``acq_restart`` disarm it, so every ACQ_START begins with a sweep. There
are two kinds.

The alias retry follows a win. Let A = (24N + 2)/5 in integer division, the
alias period of 4(1+β)N in 1/8 symbol rounded to the nearest (614 at N=128,
1,229 at N=256, 154 at N=32). At the decision the scan forms the winner
minus A if that is not below lo, and the winner plus A otherwise, and arms
the retry if that span lies within [lo, hi]. At N=32, at the product size
and whenever ``cfg_cd_range`` keeps the range narrower than a period, it never
does. The alias retry applies only when the CDC has seen ``seq_state`` at
EQ_CMA since the win, so a fall-back from TIMING sweeps again.

The reuse retry loads again a span on which the equalizer converged. It is
armed, replacing an alias retry, in every clock in which the scan holds a win
or a retry and the CDC sees ``seq_state`` in FO_COARSE to LOCKED, and its span
is the request of that clock. A span that was itself loaded by a reuse
retry is armed again only by LOCKED, so a span on which the later states keep
failing (for example a FRAME timeout) is swept again at the second return. A
reuse retry applies at the next entry whatever brought the sequencer back,
including a loss of signal. If the channel changed during the loss, that
costs one timeout of EQ_CMA before the sweep.

Like the rest of the scan, the retry is armed, replaced or disarmed at the
edge that ends the clock in which the CDC sees the condition, and an entry
uses the retry as it stood in its own clock.

For example, on the vector of ``acq`` the first sweep picks -29 symbols, the
alias of the channel's +48. EQ_CMA times out, the next entry loads
-29 + 76.75 = +47.75 symbols, and the equalizer converges on it.

Duration
~~~~~~~~

The scan takes (Nc + Nf)·K·B clocks of builds, up to B before the first
tagged build, the time to score the last trial of each grid (at most the
TED's V + 40 clocks and the window of M readings after the trial's last
build), and up to 2B for the winner's bank. With the whole range that is
about 2,400 clocks (154,000 symbols) at the product size, with Nc = 17, K = 1
and B = 79, and about 14,100 clocks (113,000 symbols) at P=8 and N=128, where
each trial sees eight times fewer symbols per clock.

The acquisition budget of 2^19 symbols (8,192 clocks at P=64) gives the scan
3,000 clocks, which is 192,000 symbols or 24,000 clocks at P=8. The example's
48-symbol span needs the whole range. ``make test TEST=model_scan`` runs the
reference model on the customer's example channel with CD_CTRL at
DVK_CD_SCAN for 20 seeds, at offsets of -4.8, -2.4, 0, +2.4 and +4.8 GHz in
turn, and measures the time from entering CD_SCAN to leaving it.

=================  ===============  ==========================================
Size               Time (clocks)    Span found
=================  ===============  ==========================================
P=64, N=256        2,421            +46 to +49 symbols, every seed
P=8, N=128         14,046 to        +46 to +50 symbols for 11 seeds, +45 for
                   14,137           2, and the alias (-28 to -33) for 7
=================  ===============  ==========================================

The scan is within its share at both sizes, and at the product size it finds
the span on every seed. At P=8 and N=128 a scan that picks the alias costs
the acquisition one timeout of EQ_CMA (32,770 clocks, 262,160 symbols) and
the alias retry, but no second sweep.

``make test TEST=model_acq_scan`` runs the whole reference model on the same
20 seeds with vectors of 2^19 + 16,384 symbols, and measures the time from
LOS clearing to LOCKED. At P=8 and N=128, 16 seeds lock within the budget of
2^19 symbols: 11 seeds whose sweep found the span in 172,296 to 188,688
symbols, and 5 seeds whose sweep picked the alias in 442,760 to 459,160
symbols after the alias retry. On the other 4 (seeds 1, 6, 9 and 11) the
sweep picked the alias, the equalizer converged on the alias retry, but
FRAME timed out, and again after the reuse retry, so the test fails. The
equalizer enters EQ_CMA there with the taps left by 32,770 clocks of CMA on
the alias.

Offset tracker
--------------

The tracker is a band-edge detector. It compares the bin magnitude in a window
on the upper band edge (near o + Fs/4) with that on the lower band edge
(near o - Fs/4) and moves its estimate o (16-bit signed, Fs/65,536 per LSB,
modulo 2^16) until the two balance. Because the FE's AGC fixes the signal level, a
plain shift sets the loop gain and no divide is needed. The tracker reads the
FFT output of both polarizations. For each of the 2N bins it forms, in seven
registers:

#. d = (κ·2^(16-L) - o) mod 2^16, and \|I\|, \|Q\|
#. m = (\|I\| + \|Q\|) >> 1, a = \|d\| and the flag d < 0
#. u = a - 17408
#. t = 4096 - \|u\|
#. w = 0 if t < 0, otherwise -t if d < 0 and t if not
#. the product m·w
#. the term (m·w + 256) >>> 9

The terms of a beat are summed exactly by a pipelined tree of L+1 levels into
e. The window is a triangle of half-width 4096 (Fs/16) centred at 17,408,
1,024 above the nominal band edge (16,384), which lies half-way through the
roll-off of the β = 0.2 spectrum. The window therefore spans 13,312 to
21,504 and starts just outside the flat part of the band, which ends at
13,107. Bins of the flat part add noise to e but no slope, and with the
window centred on the nominal edge a block's estimate scattered by about 31
LSB rms at the product size instead of 13. The term is rounded because a
floor would lose half an LSB on each of the about 2^(L-1) bins inside the
windows, which pulls the estimate down by about 1.5 LSB at the product size.

The estimate is kept in a register of 16 + F bits with F = 7 fraction bits,
and o is its integer part. Reset and ``acq_restart`` load it with 2^(F-1),
that is o = 0 plus half an LSB, so the integer part is the rounded estimate.
The tracker adds e over blocks of 32 valid beats (beats that produce output).
At the end of block j (j = 0, 1, ...) the register moves by the block sum
shifted right arithmetically by K_j - F bits and saturated to 13 + F bits
(±4,096 LSB of o), where

=================  ========
Blocks             K_j
=================  ========
0 to 7             L + 4
8 to 15            L + 5
16 to 31           L + 6
32 to 63           L + 7
64 to 127          L + 8
128 and later      L + 9
=================  ========

Each block sum starts from 2^(K_j-F-1) of its own block, which makes the
shift round half up. The first gear pulls the estimate in from a large
offset, and from block 8 on the shift grows by one each time the block count
doubles, so the loop averages over a length that grows with the time it has
run. While ``seq_state`` is DVK_ST_IDLE the block sum, block count and gear
stay at their reset values and the estimate holds.

The fraction bits matter at the product size. With the 16-bit register of an
earlier version, a block moved o by zero whenever the shifted sum was below
half an LSB, which at K = L+9 left a dead zone of about ±50 LSB around the
balance point. A loop started 4,096 LSB away then stopped 65 to 78 LSB short
of it after 610 beats and crept on by single LSBs only.

At the product size the detector gives e = -46 per LSB of o per beat near the
balance point, so a block moves o by 0.36·2^(L+4-K_j) of its error, 0.36 in
the first gear and 0.011 in the last. A block's own estimate scatters by
about 13 LSB rms on a random 16QAM signal, which sets the estimate's noise
once the loop has pulled in (see Limits).

The FFT output of the beat entering at clock t appears at t+4L+1, where it is
weighted with the o of that clock, and a block ended by that beat changes o
from clock t+5L+12. ``m_bin_offset`` is o itself. A new o reaches the bank
through the next build that starts after it.

Output and latency
------------------

Output lane j of polarization p is the IFFT output x'[N-2P+j] rounded half up
by 3 + (L mod 2) bits and saturated to 10 bits. With the centring delay, lane j
of the output beat for input beat b is the compensated sample at stream index
b·2P + j - D, so the samples are delayed by D beyond the latency in clocks.

=================  ==================  ===============
Output             Latency (clocks)    P=8, N=128
=================  ==================  ===============
m_bin_*            4L + 4              32
m_smp_*            8L + 5              61
=================  ==================  ===============

The bins of a beat leave exactly 4L + 1 clocks before its samples. With
``CDC_EN`` = 0 the unit keeps the frame, the FFT and the tracker. The bins
are the FFT output rounded half up by 3 bits and saturated to 12 bits, after
two more registers, ``m_bin_bank`` is 0, and the samples are x[D .. D+2P-1]
of the frame, delayed to the same latency, so both outputs have the latencies
above and the samples the same delay D. ``cd_est``, ``cd_done`` and
``cd_fail`` are 0 and there is no scan.

Limits
------

Overlap-save with a centred response has its own floor at the span limit.
The chirp's response is not strictly confined to (N-2P)/2 symbols, so a
floating-point overlap-save with exact coefficients already leaves an error
of about -19.5 dB against the ideal compensation at 56 symbols (N=128) and
-20.5 dB at 8 symbols (N=32). At 48 symbols and N=128 the same model reaches
about -35 dB. The floor is lowest with the response centred. In the same
model a delay of D±2 samples in place of D is 0.7 to 0.9 dB worse at 56
symbols (N=128) and 3.6 to 3.7 dB worse at 8 symbols (N=32). The
fixed-point unit loses 0.1 dB or less against that model at the span limit
in the cases below.

The floor depends on the block size as well as on N. At the span limit the
output lane j of a block needs the frame samples j to N-2P+j, so only the
first and the last lane use the whole overlap, and lane j has min(j, 2P-1-j)
samples to spare for the tails of the response. At the product size a block
has 128 lanes, and the same floating-point model reaches -28.7 dB at the
64-symbol limit. At P=8 and N=128 a block has only 16 lanes, and the model
reaches -19.4 dB at 56 symbols, -22.6 dB at 55 and -26.8 dB at 54
(``make test TEST=cdc_os_floor``, no offset). The span limit follows the same
rule at both sizes, but at P=8 and N=128 the -20 dB pass limit of ``cdc_os``
at 56 symbols asks more than the overlap-save itself can give.

The rest comes mostly from the offset estimate rather than from rounding.
An estimate error of Δ shifts the group delay by S·2Δ/(65,536·1.2) symbols,
and the tests measure against a reference with exact timing. At 64 symbols
that is 0.0016 symbols per LSB, and an error of 4 LSB costs about 0.5 dB
against the floor of -28.7 dB. At P=8 and N=128 a block of 32 beats holds
only 512 new samples, so a block's estimate scatters by about 40 to 60 LSB
rms, and the estimate at the end of a 3,200-clock run lies within a few LSB
of the offset. At 48 symbols, where the floor is -35 dB at N=128 and -44.8
dB at the product size, an estimate error of one to a few LSB already costs
one to three decibels. At the product size rounding the model's output to the 10-bit
output word alone lifts its floor at 48 symbols to -42.7 dB, so there the
output word, and not the algorithm, sets the floor.

Without the compensator the sample delay line is built from registers,
8L+4 stages of 4P words, which is large at the product size.

At N=32 the tone metric of a single beat is noisy (see the timing detector
chapter) and the bin set covers few bins, so the blind scan's margin of 1/8
leaves less room there than at N=128. The whole range at N=32 also holds only
three coarse trials, 8 symbols apart, within one 19.2-symbol period of the
metric (see Aliases). For a span beyond about ±3 symbols even the farthest
of the three lies within about 7 symbols of the peak or of its alias, inside
the peak's skirt, so the smallest coarse score is no floor and the scan can
fail. With +6 symbols, for example, the trials at -8, 0 and +8 symbols lie
5.2, 6 and 2 symbols from a peak, and the best coarse score is only 8 % above
the smallest (``cdc_scan_span6``).

Verification
------------

``cdc_fft`` runs the FFT and IFFT at N=32 and N=128 on 256 frames each
(Gaussian samples at four levels, impulses, a tone and full-scale frames)
against a bit-exact NumPy model of the butterflies written from this chapter,
and checks the frames that do not saturate against the NumPy FFT scaled by
2^-floor(L/2), with a worst-case bound on the rounding error.

``cdc_os`` runs the whole unit at P=8 with N=128 and with N=32 on a dispersed
2-sps 16QAM signal (RRC, β = 0.2, one idle clock in five, one suspect beat)
at the span limit, for both signs of dispersion and at 0, +Rs/8 and -Rs/8
offset, and compares the output of the last quarter of the run with the
transmitted signal with its offset, delayed by D. It also checks the
latencies, the pairing of bins and sample beats, the history fill, the
suspect window, ``cd_est`` and ``cd_done``, the final offset estimate and
the clock from which the estimate stays within its tolerance, which must
come before the last quarter. It computes the floating-point overlap-save
error on the same beats, with the output rounded to the 10-bit output word
for the loss limit. The random record is at least as long as the run, so
the tracker never sees the same spectrum twice. At N=32 it also requests
+2047 and -2048, beyond the clamp, and expects ``cd_est`` to read +1023 and
-1023 with ``cd_done`` high. These two cases check everything except the
error, because such spans do not fit the frame.

``cdc_os_p64`` runs the same cases at the product size, P=64 and N=256, for
8,192 clocks, which is the acquisition budget of 2^19 symbols. Its limits
are tighter: a loss of 0.5 dB against the floating-point model and an
estimate that stays within 8 LSB of the offset from before the last quarter
on. The record of 65,536 samples that the earlier version used repeated
five times in a run at P=64, and the tracker then settled on the balance
point of that one record, which for the -64-symbol case lay at -17 LSB and
cost 4.9 dB.

``cdc_bank`` drives the bank with tagged builds, aborted builds, gaps and
resets and checks every clock that the registered bank copy holds one whole
build, the latest complete one, with the bound checker ``dvk_cdc_sva``
attached. ``formal-cdc_bank`` proves with SymbiYosys (bounded model check,
depth 32, yices) at N=16, four lanes and 4-bit coefficients that no
registered bank copy ever mixes two builds, for any write sequence that
flags the first group of each build.

``cdc_scan`` runs the CDC and the TED together, wired as in the top, beside
their reference models, and compares in every clock the valid bit, bank id
and offset of the bins, the tone readings, ``cd_est``, ``cd_done``,
``cd_fail``, the scan's request and state, and the valid bit of the samples.
The samples are the reference model's FE output for a ``chan.py`` vector
(16QAM, 3 dB above the SNR of BER 2e-2), and the span that ``chan.py``
applied is the truth. A win counts when it lies within 2 symbols of the
truth. The cases are listed below. After the decision the N=128 cases drive
``seq_state`` through later states and back to CD_SCAN, and check what each
entry loads: a sweep when no retry applies, the winner's alias after a
return from EQ_CMA, the same span after a return from FO_COARSE or LOCKED,
and a sweep again after a reused span came back without reaching LOCKED. ``model_acq`` also runs the whole
reference model on white noise with CD_CTRL at DVK_CD_SCAN and checks that
the sequencer falls back to SIGNAL with cause CD_FAIL.

===================  ===  ========================  ===========  ===========
Test, case           N    Channel                   Range        Expected
===================  ===  ========================  ===========  ===========
cdc_scan, flat       32   no dispersion, with an    whole        win
                          ``acq_restart`` and a
                          second scan
cdc_scan, notone     32   white noise, no tone      whole        ``cd_fail``
cdc_scan_span6       32   +6 symbols, +1 GHz        whole        win
cdc_scan_n128        128  +48 symbols               +4 to +56    win, sweep
cdc_scan_n128        128  +48 symbols, +2 GHz       whole        win, alias,
                                                                 reuse twice,
                                                                 sweep
cdc_scan_n128        128  +48 symbols, +2 GHz,      whole        alias win,
                          another realization                    alias, reuse
                                                                 twice, sweep
===================  ===  ========================  ===========  ===========

Results at seed 1, where every case had every clock equal to the models:

===================  =======  ==========================================
Case                 Clocks   Result
===================  =======  ==========================================
flat                 11,000   -1 symbol (second scan)
notone               9,000    ``cd_fail``, best coarse score 2 % above
                              the smallest
span6                9,000    ``cd_fail`` (fails, see Limits)
span48, +4 to +56    17,000   +47 symbols, then a sweep
span48, whole        18,600   +47 symbols, then -29.75 (alias), -29.75
                              twice (reuse) and a sweep
span48, alias        18,600   -29 symbols (the alias), then +47.75
                              (alias retry), +47.75 twice (reuse) and a
                              sweep
===================  =======  ==========================================

The whole-range case sends a 17,000-clock vector and then its last 4,000
clocks again, so that its sweep runs on a realization on which it finds the
span. The alias case uses a vector of the full 18,600 clocks, which ``chan.py``
draws differently, and there the sweep picks the alias.

Results at seed 1, with the floating-point model's output rounded to the
output word:

===========================  ===========  ==================  ==========
Case (P=8)                   Error (dB)   Model error (dB)    Estimate
===========================  ===========  ==================  ==========
N=128, S=+56, 0              -19.3        -19.4               +3
N=128, S=-56, 0              -19.6        -19.7               -7
N=128, S=+56, +Rs/8          -19.5        -19.5               4097
N=128, S=-56, -Rs/8          -19.5        -19.6               -4102
N=128, S=+56, -Rs/8          -19.3        -19.3               -4101
N=128, S=+48, +Rs/8          -32.0        -34.9               4097
N=32, S=+8, +Rs/8            -20.8        -20.9               4091
N=32, S=-8, -Rs/8            -20.6        -20.6               -4113
===========================  ===========  ==================  ==========

The pass limits of ``cdc_os`` are an error of -20 dB, a loss of 1 dB against
the model and an offset estimate within 64 units. At N=128 the first limit is
missed in every span-limit case, because the model's own floor lies above it,
although the unit is within 0.1 dB of the model there. The 48-symbol case
loses 3.0 dB, because its estimate is 6 LSB high on average over the last
quarter (the model gives -33.0 dB with its bank there), so the test fails at
N=128. With the earlier tracker the span-limit cases lost up to 1.3 dB and
the 48-symbol case gave -34.0 dB.

``cdc_os_p64`` at seed 1 (``make test TEST=cdc_os_p64``), where "Settled" is
the last clock at which the estimate was more than 8 LSB from the offset:

===========================  ===========  ==================  ========  =======
Case (P=64, N=256)           Error (dB)   Model error (dB)    Estimate  Settled
===========================  ===========  ==================  ========  =======
S=+64, 0                     -28.9        -28.9               -1        374
S=-64, 0                     -28.5        -28.6               +1        1,334
S=+64, +Rs/8                 -28.6        -28.7               4097      814
S=-64, -Rs/8                 -28.6        -28.7               -4096     894
S=+64, -Rs/8                 -28.8        -28.9               -4096     814
S=+48, +Rs/8                 -41.5        -42.7               4095      814
===========================  ===========  ==================  ========  =======

The estimate settles within 1,400 clocks in every case, well inside the
3,000 clocks that the acquisition budget gives the dispersion scan, and the
five cases at the span limit lose 0.1 dB or less. The 48-symbol case loses
1.3 dB against the floor of the output word and misses the loss limit of 0.5
dB, so the test fails. With the bank of the model at the unit's mean estimate
(4095) the model gives -42.4 dB there, so about 0.3 dB of the loss is that
LSB, and the rest is the estimate's jitter by one LSB between banks and the
unit's rounding. Before the changes above, the same test gave -23.8 dB at
S=-64 without an offset and -12.2 to -13.9 dB with the offset, with the
estimate 65 to 78 LSB short after 3,200 clocks.
