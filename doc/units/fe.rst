Front end (dvk_fe)
==================

The front end takes the four 8-bit ADC tributaries (XI, XQ, YI, YQ, 2P samples
each per beat) and hands the CDC two polarizations of 10-bit complex samples
at the level set in the design overview. Per tributary it counts clipped
codes, removes the integer skew, removes DC with a leaky average and sets the
gain with an AGC. Per polarization a Gram-Schmidt stage then removes the I/Q
correlation and equalizes the Q gain. A power meter on the raw codes drives
the loss-of-signal detector and the in-band suspect bit.

Ports
-----

==================  ===  ==================================================
Port                Dir  Meaning
==================  ===  ==================================================
s_adc_valid         in   ADC beat valid, ignored while reset is asserted
s_adc_xi .. yq      in   2P codes each, lane 0 earliest
cfg_skew            in   four signed 5-bit skews, XI in the low bits
cfg_los_level       in   loss-of-signal level, same units as the meter
clip_clear          in   bit i clears clip counter i (XI, XQ, YI, YQ)
m_smp_*             out  samples to the CDC, index pol·2P + lane
los                 out  loss of signal, debounced level
fe_settled          out  the loops have settled since LOS cleared
clip_cnt            out  four 32-bit clip counters, XI in the low bits
==================  ===  ==================================================

Pipeline
--------

All stages below are clocked. A valid ADC beat presented at clock t is in
stage k at clock t+k. L2 = log2(2P), and a "tree" is a pipelined adder tree
that adds one level per clock, so a tree of n inputs takes log2(n) clocks.

======  ===================================================================
Stage   Content
======  ===================================================================
1       input register (valid is reset)
2       skewed samples, clip flags and squares of the raw codes
3       DC removed, d = 16x - (dc >>> (8+E)), 14 bits, 1/16 code per LSB
4       AGC product d·(g >>> E)
5       z = rnd_sat(d·(g >>> E), 16, 10)
6       (c1 >>> E)·zI
7       v14 = zQ·2^14 - (c1 >>> E)·zI
8       v = rnd_sat(v14, 14, 12)
9       (c2 >>> E)·v
10      Q' = rnd_sat((c2 >>> E)·v, 14, 10), I' = zI
======  ===================================================================

rnd_sat(a, s, w) is round half up by s bits, then saturation to w signed bits
(``dvk_rnd_sat``). The output beat of a polarization is I' and Q'.

Skew
----

Each tributary keeps the last 16 samples of its earlier valid beats. Lane l
of the skewed beat is sample 2P·b + l - 8 + s of the tributary, where b is the
beat and s is its ``cfg_skew`` field clamped to -8 to +8, sampled while the
beat is in stage 1. A positive skew
therefore advances a tributary that arrives late. The history is valid after
ceil(16/2P) valid beats (two at P=4, one otherwise). Until then the beats
still feed the clip counters and the power meter but produce no output.
Reset and ``acq_restart`` clear the history-valid count, and a beat in stage 1
in the clock of ``acq_restart`` produces no output either.

Loops
-----

Every loop register updates once per valid output beat, in the clock after
its tree's last level, and the new value is first used by the beat that
reaches the using stage in the next clock. Reset and ``acq_restart`` load the
initial values, and ``acq_restart`` wins over an update in the same clock.
Beats already past stage 2 are not dropped by ``acq_restart`` and use the
reloaded values.

========  ===============================================================  ==========  =========
Register  Update                                                           Initial     Used in
========  ===============================================================  ==========  =========
dc        dc - (dc >>> (4+E)) + ((Σx·2^(12-L2)) >>> 4), 21+E bits          0           stage 2→3
g         clamp(g + 128 - ((Σz²) >>> (L2+5)), 0, 2^(15+E) - 1)             4096·2^E    stage 3→4
c1        clamp(c1 + ((ΣI'Q') >>> (L2+3)), -32767·2^E, 32767·2^E)          0           stage 5→6
c2        clamp(c2 + 256 - ((ΣQ'²) >>> (L2+4)), 0, 2^(15+E) - 1)           16384·2^E   stage 8→9
========  ===============================================================  ==========  =========

E = max(0, 7 - L2) is the number of extra low bits that every loop register
carries below P=64 (3 at P=8, 0 at P=64). The stages use the register
shifted right by E (by 8+E for dc), so the value used has the range and
scale it has at P=64, and each update moves it 2^E times less.

The sums run over the 2P lanes of one tributary (dc, g) or one polarization
(c1, c2) of one beat. Σx is the tree over the skewed codes of stage 2 and
updates dc in stage 2+L2+1. Σz² is formed from stage 5 and updates g in
stage 6+L2+1. ΣI'Q' and ΣQ'² are formed from stage 10 and update c1 and c2
in stage 11+L2+1. The gain g is unsigned with 12+E fraction bits, c1 is signed
and c2 unsigned with 14+E fraction bits. With the ADC at its usual level every
loop has a time constant of about 16 to 32 beats at P=64, that is 1,024 to
2,048 symbols, and E keeps that time in symbols at smaller P.

The time constant is chosen against the training word. Its 64 corner symbols
carry 1.8 (16QAM) and 2.3 (64QAM) times the mean payload energy, and a loop
that settles within a few hundred symbols follows the word and then recovers
over the slots after it. The slot here is the framer's, the 32 symbols from
one pilot to the next. Because the equalizer does not follow a gain step of
that length, the dip reaches the decisions.

Before the extra bits the loops had 16 to 32 beats at every P, which is 128
to 256 symbols at P=8. On the example channel at P=8 (``make test
TEST=model_slots`` and ``model_slots_64qam``) the gain of the FE, its output
over its input level per beat, then fell after each training word to 0.85 of
its mean in slot 4 (16QAM). The Q tributaries lost more than the I
tributaries (0.88 against 0.92 over slots 2 to 7), because c2 follows the
same power on top of the AGC. The RMS radial error of the payload in slots 2
to 7, against the transmitted symbols, was 1.28 (16QAM) and 1.96 (64QAM)
times that of slots 8 to 255 at the MEQ output, and the same at the framer
output. For 16QAM 29 % of the payload in those slots was erased (3 %
elsewhere), and the unerased bit error rate there was 2.0e-2 against 9.8e-3.
The fast loops also added gain noise to every slot.

With E = 3 at P=8 the lowest slot's gain is 0.975 (16QAM) and 0.962 (64QAM)
of the mean, and the ratio of the radial errors is 1.02 and 1.11. For 16QAM
the radial error of slots 8 to 255 fell from 0.216 to 0.195 of the point
spacing 2D, no payload of slots 2 to 7 is erased, and the unerased bit error
rate is 5.7e-3 there and 5.2e-3 elsewhere. The remaining 64QAM excess sits
mostly in slot 2 (0.32 against 0.25 of 2D). There the ADC clipped the word's
corners at the example's 1 % clipping, and the dispersion compensation
spreads that distortion over the following symbols. Without clipping the
ratio is 1.04 (``check_slots.py --mods 64qam --clip 0``). The dip that is
left has the P=64 time constant.

At P=64, where E = 0, nothing changed. A gain update reaches the samples
4+L2 beats after the beat it was measured on, which is 704 symbols at P=64
against 64 at P=8, so there the word's effect on the gain starts near slot
22 rather than right after the word. With ``SPC=64 NFFT=256`` (64 superframes) the 16QAM gain
over slots 2 to 7 is within 1 % of its mean, its lowest slot is slot 31 at
0.98, and the radial error ratio is 1.00.

Clip counters
-------------

A code of -128 or +127 is clipped. The clip flags of stage 2 are summed per
tributary by a tree, and in stage 2+L2+1 each counter becomes
``clip_clear[i] ? n : min(cnt + n, 2^32-1)`` where n is that beat's count (0
in a clock without a beat). ``clip_clear`` is sampled in the clock in which
the count leaves the tree, so a clear in the same clock as an increment loses
no count. ``clip_cnt`` is the counter register.

Power meter, LOS and suspect bit
--------------------------------

The squares of the raw codes of all four tributaries go through a tree of 8P
inputs. In stage L2+5, pw = min(65535, Σ >> L2) is the sum of the four
tributaries' mean powers in code². The drop is judged over a window of
W = max(1, 32/P) beats, so it always spans at least 32 symbols. Its power is
s = pw(b) + pw(b-1) + ... + pw(b-W+1), with the beats before reset counted as
0. Below P=32 the sum takes one more stage, so the events, the meter, the hold
and LOS all sit one stage later there. We call the stage of the events
E = L2+5 (P=32 and 64) or L2+6 (P=4 to 16). In stage E three events are
evaluated against the meter register m as it stands in that clock:

* drop: 4·s < W·m, a drop of more than 6 dB over the window,
* low: pw < ``cfg_los_level``,
* burst: more than 2P of the beat's 8P codes were clipped (density over
  1/4).

The burst level sits well clear of ordinary clipping. With 1 % of the samples
clipped, as on the example channel of the requirements, a beat at P=8 holds
0.64 clipped codes on average, and a few percent of the beats hold more than
two. A level of P/4 codes would take those beats as bursts, and because every
event holds the flag for 96 beats, nearly every beat would be suspect and the
coarse offset estimate would find almost no beat to take. A clipping burst of
12 dB, the channel model's default, clips about half of the codes of a
Gaussian-like signal.

The beat's event is the OR of the three. In the next clock
m = m - (m >>> 3) + (pw >>> 3) (16 bits, reset to 0), and the hold counter
becomes 96 after an event beat and counts down by one per valid beat
otherwise. The beat's suspect flag is its event ORed with a nonzero hold
count from before the beat, so a beat is suspect while power is low and for
96 beats after the last event. Reset and ``acq_restart`` load the hold
counter with 96, because the loops start again from their initial values.

Because m is updated in the clock after each beat, beat b is compared with a
meter that already holds beat b-1, also when the two beats are in
consecutive clocks. The sum s is kept with one add per stage. Register k of
W-1 prefix registers holds the power of the last k beats that left stage
L2+5, and each one takes pw plus register k-1 as a beat leaves. In stage
L2+5 of beat b the last of them already holds beats b-W+1 to b-1, and the sum
with pw is registered into stage E.

A clipping burst raises m, and the windows after it are drops until m has
decayed to four times their power. On the ``llr_clip_burst`` channel at P=8
the first burst clips more than 2P codes in beats 9,214 to 9,227, the windows
that end at beats 9,232 to 9,235 are drops, and the last suspect output beat
is 9,332 (``make test TEST=fe``).

``los`` is debounced from m < ``cfg_los_level`` per valid beat, one stage
after the meter: it changes after 16 consecutive beats disagreeing with it.
Reset sets ``los``. ``fe_settled`` is set after 96·2^E consecutive valid
beats (768 at P=8, 96 at P=64) with ``los`` clear both before and after the
beat, so the beat on which ``los`` clears does not count. The count scales
with the loops, so the sequencer waits the same number of symbols at every P
before it trusts the level. It is cleared by reset, ``acq_restart`` and
``los``, and the beat that sets ``los`` clears it in the same clock.

The data of output beat b and the flag of raw beat b reach the join together
in stage J+1, with J = max(10, E+1) and the shorter path padded. The join
holds the last W beats. When the next valid beat arrives it sends the oldest,
beat b, with ``m_smp_suspect`` set to the OR of the flags of beats b-H to
b+W, where H = ceil(16/2P). The skew window reaches H beats back, and a drop
that starts late in beat b leaves that beat's power nearly whole, so the
first window that shows it may end at b+W. A beat whose history was not yet
valid passes the join as an empty slot. It moves the held beats on like any
other beat but is not sent itself.

======  ===  =========  ===  ==
P       W    E          J    H
======  ===  =========  ===  ==
4       8    L2+6 = 9   10   2
8       4    L2+6 = 10  11   1
16      2    L2+6 = 11  12   1
32      1    L2+5 = 11  12   1
64      1    L2+5 = 12  13   1
======  ===  =========  ===  ==

Drop window
-----------

The window is sized so that the ordinary power of a steady signal never
makes a drop. A window of n symbols holds 2n samples per tributary, and its
power falls below a quarter of the mean only when many samples sit near the
origin together. With dispersion the samples are Gaussian-like, and the
probability of that follows from the eigenvalues of the samples' covariance
(the raised-cosine autocorrelation at two samples per symbol), by a
saddle-point approximation. With 3 dB between the two polarizations it is
4.8e-4 for 4 symbols, 2.0e-6 for 8, 4.3e-11 for 16 and 2.8e-20 for 32
(6.4e-18 with 6 dB between them, where 16 symbols give 7.1e-10). At a
clock of 600 MHz a rate of 4e-11 per beat is still a drop about every 40
seconds, which is why the window is 32 symbols and not 16. Note that one
beat holds only 4 symbols at P=4 and 8 at P=8.

Long steady vectors show the same. The table gives the drop events per beat
on 4,194,304 symbols of each channel (Es/N0 28 dB, carrier -565 MHz, a
45-degree state with 3 dB of loss on transmitted Y, 32 codes RMS, dispersion
of 0 or 48 symbols), regrouped into beats of each P (``make fe-drop-rate``).
The window's drops are counted by the model, and the one-beat drops by the
same program from the same beat powers and meter. Without dispersion the
one-beat rate is lower than for Gaussian samples, but far from zero at P=4.

=====  ==========  =========  =========  ==========  ==========
Modu-  Dispersion  One beat   One beat   One beat    Window,
lation (symbols)   P=4        P=8        P=16, 64    every P
=====  ==========  =========  =========  ==========  ==========
QPSK   0           0          0          0           0
QPSK   48          4.4e-4     1.9e-6     0           0
16QAM  0           1.7e-5     0          0           0
16QAM  48          5.0e-4     1.9e-6     0           0
64QAM  0           3.7e-5     0          0           0
64QAM  48          4.9e-4     0          0           0
=====  ==========  =========  =========  ==========  ==========

A zero is none in 1,048,576 beats at P=4, 524,288 at P=8, 262,144 at P=16
and 65,536 at P=64.

A real dropout takes the signal to the noise floor, and it is a drop once
nearly all of a window lies inside it, while the meter decays by 1/8 per
beat. For Gaussian samples at 32 codes RMS with the low event left out, the
shortest dropout that is a drop at eight offsets across a beat is 32 symbols
at P=4 and P=8, 36 at P=16, 44 at P=32 and 92 at P=64 (``make
fe-drop-rate``, from the rule above in Python). The beats of a shorter
dropout are still suspect when their power falls below ``cfg_los_level``,
that is when the noise left in the dropout is more than 18 dB below a signal
at the usual level (64 against 4,096 at the reset value).

Latency
-------

The output of beat b is presented at clock t' + J + 2, where t' is the clock
at which valid ADC beat b+W is presented, so the last W beats before a gap in
the ADC stream wait for the gap to end. With a beat every clock that is
J + W + 2 clocks (20 at P=4, 17 at P=8, 16 at P=16, 15 at P=32 and 16 at
P=64).
``los`` and ``fe_settled`` are presented in stage E+2 and the clip counters
in stage L2+3. The ``fe`` test runs P=4 and P=8. The drop case has also been
run by hand at P=16 and P=32 (lanes 0, P and 2P-1), equal to the model, and
P=64 has been linted only.

Verification
------------

The ``fe`` test runs at P=8 and P=4 against the reference model and compares
every output beat, the suspect bit, ``los``, ``fe_settled`` and the clip
counters bit for bit. It covers skew of every tributary, DC and AGC
convergence, I/Q correlation, clip counts with a clear colliding with an
increment, LOS debounce, ``fe_settled`` rising 96·2^E beats after
``acq_restart`` and a power drop at every position in a beat (16 lanes at
P=8, 8 at P=4). For the drop, the model's output must mark every beat that
holds a dropped sample after the skew, the beat in which the drop starts
included. At P=8 a further case replays beats 9,000 to 9,399 of the
``llr_clip_burst`` channel, made by ``chan.py`` with that test's arguments,
over the first clipping burst, the drops after it and the end of the hold.
At P=4 a steady 16QAM signal from reset (the channel of the drop window's
table without dispersion, seed 21, 20,500 beats) must give no event in the
chapter's rule, computed in Python, and no suspect output beat after the
initial hold, in the model and in the design. Its beat 8,979 has 0.18 of
the meter's power, a drop under a one-beat window.

``model_slots`` and ``model_slots_64qam`` run the whole reference model on
the example channel and hold the radial error of the payload in slots 2 to 7
within 5 % of the rest of the superframe, which a loop that follows the
training word fails (see Loops).
