Frequency offset estimator (dvk_foe)
====================================

The FOE removes the offset between the transmit laser and the local
oscillator. A coarse estimator raises the equalizer outputs to the fourth
power, correlates neighbouring symbols and takes the angle of the sum with a
serial CORDIC, which covers ±Rs/8 (±4.8 GHz at 38.4 GBd). From EQ_RDE on, a
second-order loop driven by the CPR's residual phase tracks what is left. Both
act on one frequency word, and a parallel phase ramp built from that word
derotates every symbol of both polarizations with one complex multiply.

Ports
-----

===============  ===  =========================================================
Port             Dir  Meaning
===============  ===  =========================================================
seq_state        in   sequencer state, selects the coarse and the fine loop
cfg_foe_len      in   coarse length, 2^min(cfg_foe_len, 10) taken beats
s_sym_*          in   symbols from the MEQ (see the design overview)
s_res_valid      in   one residual phase word from the CPR
s_res_phase      in   residual phase, signed, 2π/2^16 per LSB
s_fcorr_valid    in   one-clock pulse, apply a ±Rs/4 step to the frequency word
s_fcorr_sign     in   0 adds +Rs/4, 1 subtracts Rs/4
m_sym_*          out  derotated symbols, beat number and suspect bit
m_sym_phasor     out  derotation phasor of gradient lanes 0 to S-1
fo_est           out  frequency word F
fo_done          out  high while the coarse estimate is loaded (state DONE)
===============  ===  =========================================================

Frequency word and phase ramp
-----------------------------

The frequency word F is a signed 20-bit number in cycles per symbol times
2^20, so Rs/4 is 2^18 and one LSB is 36.6 kHz at 38.4 GBd. It is the top 20
bits of a 32-bit loop register ``freq_reg`` (F = freq_reg[31:12]). Every
addition to ``freq_reg`` wraps modulo 2^32, which is harmless because F and
F ± 2^20 give the same derotation.

Phases are 20-bit unsigned fractions of a turn. The ramp is a pipeline of four
register stages that all advance together on every valid input beat, so that
the phasors of a beat are ready before the beat arrives:

=====  ======================  ================================================
Stage  Registers               Value loaded on a valid input beat
=====  ======================  ================================================
0      nco_phase, nco_freq,    nco_phase + P·nco_freq, F, phase_ofs
       nco_ofs
1      ramp_base, ramp_step_k  nco_phase + nco_ofs, k·nco_freq (k = 0 .. P-1)
2      ramp_phase_k            ramp_base + ramp_step_k
3      phasor_k                table value at address ramp_phase_k[19:10]
=====  ======================  ================================================

All sums are modulo 2^20. The lane multiply k·nco_freq is a 6 x 20-bit
constant multiply and has its own stage. Written per beat, beat n lane k is
derotated by the phase

.. math::

    \theta_{n,k} = A_n + O_n + k F_n, \qquad A_{n+1} = A_n + P F_n

where F_n and O_n are the values of F and of ``phase_ofs`` in the clock of
input beat n-4, and A_n = F_n = O_n = 0 for beats 0 to 3. In other words a
change of F or ``phase_ofs`` first reaches the fourth valid beat after the
first valid beat that samples it. Reset and ``acq_restart`` clear every
register of the ramp to phase zero, with ``phasor_k`` = (1024, 0).

Sine and cosine table
~~~~~~~~~~~~~~~~~~~~~

The table holds a quarter wave at 256 points,
C[i] = round(1024 cos(2πi/1024)) and S[i] = round(1024 sin(2πi/1024)) for
i = 0 to 255, with round to nearest (no ties occur). For a 10-bit address
a = {q, i} (quadrant q = a[9:8]) the table gives the cosine and sine of
2πa/1024 as (C, S), (-S, C), (-C, -S), (S, -C) for q = 0, 1, 2, 3. The
derotation phasor of phase θ is (cos, -sin), both 12-bit signed with 1024 for
1.0. The CPR uses the same table for its test phases. The generator is
``syn/tables/dvk_foe_sincos.py``.

Derotation
----------

Each of the 2P symbols x = (I, Q) is multiplied by the phasor p = (c, s) of
its lane, and both polarizations of a lane share one phasor:

.. math::

    y_I = \mathrm{rs}(I c - Q s), \qquad y_Q = \mathrm{rs}(I s + Q c)

where rs() rounds half up by 10 bits and saturates to 10 bits. The products
are registered in the first clock, with the rounding half added into I c and
I s. In the second clock the two sums are formed, shifted and saturated, and
the results are registered, so every output of the FOE has a latency of 2
clocks. The CPR registers the symbols once more at its input, because its
rotation by the test phases needs the whole clock. Beat number and suspect bit travel with the beat
unchanged. ``m_sym_phasor`` carries the phasors that derotated lanes 0 to S-1
of the output beat, lane k in bits [24k+23:24k] as {imaginary part, real part}.

Coarse estimator
----------------

The coarse estimator runs on the FOE input, before derotation, so its result
is an absolute offset whatever F was before. Per symbol, per polarization:

================  =============================================================
Step              Arithmetic
================  =============================================================
square            u = (I² - Q², 2IQ), then x2 = rs(u, 6, 14)
fourth power      v = (a² - b², 2ab) for x2 = (a, b), then z = rs(v, 8, 16)
correlation       w_k = z_k · conj(z_(k-1)) for lanes k = 1 .. P-1, then
                  c_k = rs(w_k, 14, 14)
beat sum          sum of c_k over k = 1 .. P-1 and both polarizations, exact
================  =============================================================

Here rs(v, s, n) rounds half up by s bits and saturates each part to n bits
signed. Lane 0 is not paired with the previous beat, so no history is kept.
The pipeline is free-running. The sum of a beat presented in clock t is added
to the accumulator at the end of clock t + 9 + log2(2P), which is t + 13 at
P = 8 and t + 16 at P = 64.

The estimate runs as a small state machine (``coarse_state``):

========  =====================================================================
State     Behaviour
========  =====================================================================
IDLE      Goes to ACC when seq_state is FO_COARSE. The accumulator and both
          counters are cleared and N = 2^min(cfg_foe_len, 10) is latched.
ACC       The first N valid input beats with the suspect bit low are taken.
          Each taken beat's sum is added to a 32-bit complex accumulator when
          it leaves the pipeline. The clock after the N-th sum is added, the
          state goes to ANGLE.
ANGLE     A serial CORDIC takes the angle of the accumulator in 33 clocks,
          and at the end of the 34th clock F is loaded with it.
DONE      fo_done is high. F is held until the fine loop runs.
========  =====================================================================

From every state, the clock after seq_state is seen outside FO_COARSE, the
state returns to IDLE (the sums still in the pipeline are dropped, and so is a
load due in that clock), so each entry into FO_COARSE starts a fresh
estimate. Reset and ``acq_restart`` also
return it to IDLE. With N at most 1024 and each sum below 2^20 in magnitude the
accumulator never overflows.

The CORDIC works in vectoring mode on 32-bit X and Y and a 20-bit angle Z in
turns times 2^18. In the first clock X and Y take the accumulator shifted
right arithmetically by 2. If X is negative, both are negated and Z starts at
+2^17 (Y not negative before the negation) or -2^17, otherwise Z starts at 0.
Iteration i = 0 to 15 takes two clocks. The first registers X >>> i and
Y >>> i, the second updates

.. math::

    (X, Y, Z) \leftarrow
    \begin{cases}
    (X + (Y \ggg i),\; Y - (X \ggg i),\; Z + T_i) & Y \ge 0 \\
    (X - (Y \ggg i),\; Y + (X \ggg i),\; Z - T_i) & Y < 0
    \end{cases}

with T_i = round(2^18 atan(2^-i) / 2π) from ``syn/tables/dvk_foe_atan.py``.
The accumulated angle is 8π times the offset in cycles per symbol, so Z is
already F, and ``freq_reg`` is loaded with {Z, 12'b0}. The angle's
quantization and the CORDIC leave an error of a few LSB of F. Because the
fourth power folds +Rs/8 onto -Rs/8, an offset at the edge of the range can be
estimated at either edge. The FRM then sees a rotation of ±π/2 per symbol and
sends the ±Rs/4 correction.

Fine loop and correction
------------------------

The fine loop runs while seq_state is EQ_RDE, FRAME, EQ_DD or LOCKED. Each
valid residual word e (the phase the CPR still finds in the FOE output, in
2π/2^16) updates

.. math::

    \mathrm{freq\_reg} \leftarrow \mathrm{freq\_reg} + (e \cdot 4 + d \cdot 2^{10}) \ggg \log_2 P,
    \qquad
    \mathrm{phase\_ofs} \leftarrow \mathrm{phase\_ofs} + (e \ggg 2)

with e sign-extended and the shifts arithmetic (floor). Here d is the trend,
the wrapped difference (e - e') mod 2^16 read as a signed 16-bit number, where
e' is the previous valid residual word seen in these states. The trend is
taken as 0 for the first word after the fine loop starts (the first of these
states after any other state, reset or ``acq_restart``) and whenever
\|d\| > 2^13. The register e' is loaded with every valid residual word in
the four states, also with a word that loses to the coarse load or a
correction below.

In phase units the phase path is a proportional gain of 2^-6 and an integral
gain of 2^-14 per beat. The trend term moves F by 2^-6 of the frequency error
that d measures per beat, so it works as a frequency detector. We need it
because the coarse estimate leaves an error of several hundred to several
thousand LSB of F, most for 64QAM and small P, while the phase path, with
about 25 beats of delay through the CPR, pulls in only about 2^14/(2πP) LSB,
some 300 at P=8. Beyond that the wrapped phase error averages to zero and the
loop creeps towards the offset over tens of thousands of beats. The trend of
a residual that rotates steadily does not wrap, so F moves straight to the
offset. A step of more than π/4 in one beat is a quadrant slip of the phase
search rather than a frequency, and it is left out so that slips do not kick
F. That limit keeps the trend term to errors below 2^17/P LSB of F (16,384 at
P=8, 2,048 at P=64).

A correction pulse adds 2^30 to ``freq_reg`` (F + 2^18, that is +Rs/4) when
s_fcorr_sign is 0 and subtracts it when it is 1. It is applied in every state.

At most one of these changes ``freq_reg`` in a clock. The order is reset or
``acq_restart`` (clears ``freq_reg`` and ``phase_ofs``), then the coarse load,
then the correction, then the residual word, and a residual word that loses is
dropped entirely, ``phase_ofs`` included. Every change is visible at the
output ``fo_est`` and to the ramp in the next clock.

Latency and reset
-----------------

==========================  ==================================================
Path                        Latency
==========================  ==================================================
s_sym to m_sym              2 clocks
F or phase_ofs to data      4 valid beats (see Frequency word and phase ramp)
N-th taken beat to fo_est   44 + log2(2P) clocks (48 at P = 8)
==========================  ==================================================

The FOE registers ``rst_n`` once, so its reset ends one clock after
``rst_n`` rises, and a beat presented in that clock is dropped. Reset and
``acq_restart`` clear the valid bits of every pipeline (beats in flight are
dropped, including one presented in the clock of ``acq_restart``), the ramp,
``freq_reg``, ``phase_ofs`` and the coarse state machine. There is no history to fill,
since the coarse estimator pairs symbols within a beat only.
