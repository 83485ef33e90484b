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
3       DC removed, d = 16x - (dc >>> 8), 14 bits, 1/16 code per LSB
4       AGC product d·g
5       z = rnd_sat(d·g, 16, 10)
6       c1·zI
7       v14 = zQ·2^14 - c1·zI
8       v = rnd_sat(v14, 14, 12)
9       c2·v
10      Q' = rnd_sat(c2·v, 14, 10), I' = zI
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

========  ====================================================  =======  =========
Register  Update                                                Initial  Used in
========  ====================================================  =======  =========
dc        dc - (dc >>> 4) + ((Σx·2^(12-L2)) >>> 4), 21 bits     0        stage 2→3
g         clamp(g + 128 - ((Σz²) >>> (L2+5)), 0, 32767)         4096     stage 3→4
c1        clamp(c1 + ((ΣI'Q') >>> (L2+3)), -32767, 32767)        0        stage 5→6
c2        clamp(c2 + 256 - ((ΣQ'²) >>> (L2+4)), 0, 32767)       16384    stage 8→9
========  ====================================================  =======  =========

The sums run over the 2P lanes of one tributary (dc, g) or one polarization
(c1, c2) of one beat. Σx is the tree over the skewed codes of stage 2 and
updates dc in stage 2+L2+1. Σz² is formed from stage 5 and updates g in
stage 6+L2+1. ΣI'Q' and ΣQ'² are formed from stage 10 and update c1 and c2
in stage 11+L2+1. The gain g is unsigned with 12 fraction bits, c1 is signed
and c2 unsigned with 14 fraction bits. With the ADC at its usual level every
loop has a time constant of about 16 to 32 beats.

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
tributaries' mean powers in code². In the same stage three events are
evaluated against the meter register m as it stands in that clock:

* drop: 4·pw < m, a drop of more than 6 dB in one beat,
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

``los`` is debounced from m < ``cfg_los_level`` per valid beat, one stage
after the meter: it changes after 16 consecutive beats disagreeing with it.
Reset sets ``los``. ``fe_settled`` is set after 96 consecutive valid beats
with ``los`` clear both before and after the beat, so the beat on which
``los`` clears does not count. It is cleared by reset, ``acq_restart`` and
``los``, and the beat that sets ``los`` clears it in the same clock.

The data of output beat b and the flag of raw beat b reach the join together
in stage J+1, with J = max(10, L2+6) (10 up to P=8, 13 at P=64) and the
shorter path padded. The join holds each beat until the next valid beat
arrives. Then it sends the held beat with ``m_smp_suspect`` set to the OR of
the flags of beats b-H to b+1, where H = ceil(16/2P), because the skew window
reaches H beats back and a drop late in a beat may only show in the next.
A beat whose history was not yet valid passes the join as an empty slot, so
it releases the held beat but is not sent itself.

Latency
-------

The output of beat b is presented at clock t' + J + 2, where t' is the clock
at which the next valid ADC beat is presented, so the last beat before a gap
in the ADC stream waits for the gap to end. ``los`` and ``fe_settled`` are
presented in stage L2+7 and the clip counters in stage L2+3. Only P=8 has
been simulated, P=4 and P=64 have been linted only.

Verification
------------

The ``fe`` test runs at P=8 against a clock-stepped NumPy model of this
chapter and compares every output beat, the suspect bit, ``los``,
``fe_settled`` and the clip counters bit for bit. It covers skew of every
tributary, DC and AGC convergence, I/Q correlation, clip counts with a clear
colliding with an increment, LOS debounce and a power drop at every position
in a beat (every one of the 16 lanes at P=8).
