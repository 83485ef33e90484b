Carrier phase recovery (dvk_cpr)
================================

The CPR removes the laser phase noise that the FOE leaves. It is a blind
phase search with B test phases over π/2 (B = 32, or 16 when QAM64_EN = 0).
Each input polarization is first multiplied by a gain of its own, so that
the search sees the constellation at its own scale whatever gain the
equalizer holds (see Scale normalization). Every symbol is rotated by every
test phase, sliced to the active constellation and scored by a squared
distance at reduced precision. The scores are summed over a 33-symbol window
centred on the symbol, and the test phase with the smallest sum wins. The winners are unwrapped across the beat
modulo 4 quadrants, and the symbol is rotated by the unwrapped phase.

A second, faster path serves the equalizer's decision-directed update. For
the S gradient lanes it delivers the decision and the total derotation phasor
without unwrapping, as soon as the lane's window is complete.

With ``cfg_pilots`` at 1 the main output takes its phase from the known
symbols instead, on the FRM's timebase (see Pilot-aided mode). The blind
search keeps running for the decisions and the residual phase word.

The unit's top, ``dvk_cpr``, holds the input scale, the symbol input
register, the configuration and slip registers and the delay of the symbols
to the window stage. The rest is placed in four sub-modules:

=====================  =======================================================
Module                 Content
=====================  =======================================================
``dvk_cpr_search``     Distance metrics, prefix sums, windows and minima of
                       every lane and test phase
``dvk_cpr_decide``     Decision codes and phasor candidates of the gradient
                       lanes, carried as the minimum's payload, and the
                       decision stream
``dvk_cpr_blind``      Unwrap, rotation of the main output, residual phase
                       word and winner-jump flags
``dvk_cpr_handover``   Pilot-aided path, choice of the main output by
                       ``cfg_pilots`` and ``pa_mode``
=====================  =======================================================

Ports
-----

===============  ===  =========================================================
Port             Dir  Meaning
===============  ===  =========================================================
cfg_mod          in   active modulation (slicer and distance scale)
cfg_pilots       in   pilot-aided main output
cfg_pa_len       in   N, slots in the pilot-aided estimate (0 acts as 1)
cfg_wj_en        in   winner-jump flag on (CPR_CTRL.WJ_EN)
cfg_wj_thr       in   winner-jump threshold in test phases (CPR_CTRL.WJ_THR)
seq_state        in   sequencer state, for the scale's restart on entry to SIGNAL
s_sym_*          in   derotated symbols from the FOE
s_sym_phasor     in   FOE phasor of gradient lanes 0 to S-1
s_tb_*           in   frame timebase from the FRM, for the pilot-aided mode
                      and (``s_tb_swap``) the scale's target
s_dmp_sig_pow    in   DMP ``sig_pow``, 32 bits (FRM output X in bits 15:0)
s_dmp_noise_var  in   DMP ``noise_var``, 32 bits (FRM output X in bits 15:0)
s_slip_valid     in   one-clock slip turn request from the FRM
s_slip_pol       in   polarization that takes the turn
s_slip_turn      in   turn to add to its quadrant carry, in quarter turns
m_sym_*          out  phase-corrected symbols, beat number, suspect bit
m_sym_mode       out  0 for a blind beat, 1 for a pilot-aided one
m_sym_turn       out  applied slip turns A_p, 2 bits per polarization
m_sym_jump       out  winner-jump flag per symbol, index pol·P + lane
m_dec_*          out  decisions and total phasors of the gradient lanes
m_res_valid      out  one residual phase word per blind output beat
m_res_phase      out  unwrapped phase of polarization X lane 0, 2π/2^16
pa_mode          out  bit p: mode tag of the last main output beat, for output p
m_scale          out  gains of the input multiply in this clock, a_X in bits
                      13:0 and a_Y in bits 27:14, to the MUP
===============  ===  =========================================================

Scale normalization
-------------------

The slicer, the distances, the decisions that the MUP's DD error uses, the
FRM's checks and the DMP's regions all assume the constellation at its own
scale (design overview, Constellation scale). The equalizer's gain reaches
that scale only in DD with correct decisions, and in RDE it sits 3 to 15 %
low, which for 64QAM puts many outer decisions on the wrong side. So the
module ``dvk_cpr_scale`` at the CPR's input multiplies each polarization p
by its own gain a_p, taken from a decision-free average of the input power.
Only the CPR's input is scaled. The MUP's DD error stays at the MEQ's scale,
so DD-LMS still pulls the taps' gain to the constellation's scale, and the
normalization protects the decisions until it has.

Each gain register is 14 bits unsigned with 12 fraction bits (1.0 = 4096,
at most 16383). For a valid beat presented in clock c, every part x (I or Q,
10 bits signed) of every lane of polarization p gives the product
t = x·a_p + 2048 at the end of clock c, with a_p the register value in
clock c. At the end of clock c + 1 the input register takes
z = sat10(t >>> 12), saturated to -512..511. The beat number, the suspect
and valid bits and the FOE phasors travel with the beat, so the stage adds
one clock to every latency of this chapter. ``m_scale`` shows the two
register values that the multiply uses in each clock.

Power measure
~~~~~~~~~~~~~

A beat counts when it is valid and its suspect bit is low. For each counted
beat and polarization, the sum of I² + Q² of the input symbols (before the
multiply) over all P lanes is added to a 34-bit sum S_p, which cannot
overflow. One count of beats serves both polarizations. The beat that brings
the count to 2^14/P closes a block, which is 16,384 symbols per polarization
(256 beats at P = 64, 4,096 at P = 4). If that beat is presented in
clock c, the sums and the target inputs as they are in clock c give the new
gains, and the registers hold them from clock c + 16 on (in LOCKED they move
only halfway, see Update in LOCKED below). The sums and the
count start again from zero with the next counted beat. A beat that does not
count neither adds nor counts, and the gains hold between updates, so a
dropout or clipping burst shorter than the LOS debounce does not move the
scale of the symbols after it. This relies on the equalizer's gain holding
too, which it does because the MUP makes no update on suspect beats (MUP
chapter, section Suspect beats).

Reset, ``acq_restart`` and the clock in which ``seq_state`` first shows
SIGNAL after another state (compared with its value in the clock before, as
in the MUP) set both gains to 4096, clear the sums and the count, and drop a
block that has closed but not yet reached the registers. A beat presented in
that clock is still multiplied with the old gains but is not counted.

Target
~~~~~~

The target of polarization p is T_p = E + N_p. E is the mean power of the
stream at the constellation's scale, with 7,874 payload symbols at Es and
318 known symbols at the corner power 2A² in every 8,192 (for 16QAM
(7874·32490 + 318·58482)/8192 = 33,499):

==========  ==============================  ======
Modulation  ``cfg_mod``                     E
==========  ==============================  ======
QPSK        0 and 3                         32,768
16QAM       1, and 2 when QAM64_EN = 0      33,499
64QAM       2                               34,632
==========  ==============================  ======

N_p adds the noise that the DMP measures on the FRM output f = p XOR
``s_tb_swap``, which carries CPR output p. With v_f the noise_var half f
(the noise variance per dimension), N_p = 2·min(v_f, 16383) when the
sig_pow half f is nonzero, that is when the DMP has a counted measure, and 0
otherwise. T_p is therefore at most 67,398 (17 bits). Without the share of
the known symbols and the noise the slicer would sit 3 to 5 % low, which
costs about 0.5 dB.

Gain
~~~~

The gain is a_p = 4096·sqrt(T_p / (S_p / 2^14)) to about 0.4 %, taken
from two constant tables without a divide. The tables have an 8-bit index
i = 128h + f (h is 0 or 1, f is 0 to 127) and, with
m_i = 2^h·(1 + (f + 0.5)/128) and round(x) = floor(x + 0.5),

* RS(i) = round(2^16 / sqrt(m_i)), 16 bits unsigned, 65,408 down to 32,800,
* SQ(i) = round(2^15·sqrt(m_i)), 16 bits unsigned, 32,832 up to 65,472.

For the sum S with e_S = floor(log2 S), the gain is 16383 when S = 0 or
e_S < 18. Otherwise h_S = e_S mod 2, f_S is the 7 bits of S directly below
its leading one, i_S = 128h_S + f_S and j_S = (e_S - h_S)/2. The target T
(at least 32,768) gives i_T and j_T in the same way. With
k = 12 + j_S - j_T, which is at least 13,

  a = min(16383, (SQ(i_T)·RS(i_S) + 2^(k-1)) >> k).

For example, a noiseless 16QAM stream at its scale has
S = 33499·16384 = 548,847,616 (e_S = 29, i_S = 130, j_S = 14), and
T = 33,499 (e_T = 15, i_T = 130, j_T = 7) gives k = 19 and a = 4096. The
same stream from an equalizer at a gain of 0.9 has S = 444,566,568 and
gets a = 4550 (exactly 4096/0.9 = 4551.1). The floating-point model takes
a = 4096·sqrt(T / (S / 2^14)) with no table or rounding, limited to 16383,
and multiplies without rounding.

Update in LOCKED
~~~~~~~~~~~~~~~~

A block whose closing beat is presented while ``seq_state`` shows LOCKED
moves each gain only halfway to its new value. With a the gain from the
formula above and a_old the register value in clock c + 15, the register
holds (a_old + a + 1) >> 1 from clock c + 16 on, and the floating-point
model takes (a_old + a)/2. A block closed in any other state loads a as it
is, so the scale keeps up with the equalizer while it converges.

We take half a step because in LOCKED a full step feeds the equalizer's gain
back to it. The MUP's DD decisions are taken at the slicer's scale, so part
of a gain error here moves into the taps within the block, and the next
block's measure then sets a gain that is low by most of what the last one
was high. In a copy of the model whose gains were held at 4,178 and 4,260
instead of 4,096 (64QAM at the SNR of the BER target, P = 64), the MEQ
output's gain rose by 1.6 % and 3.1 %. With full steps the gains on the
vector of ``model_scale_dropout`` alternated from block to block (4,066 to
4,204 in LOCKED), and the CPR output's gain over a stretch of 32,768
symbols sat up to 1.1 % off on the seeds we ran (MUP chapter, Suspect
beats). The half step leaves the loop nearly deadbeat, and the gains on that
vector then stay between 4,112 and 4,149. These traces were taken outside
the suite. ``make test TEST=model_scale_dropout`` checks the output gain
over one such stretch.

Implementation
~~~~~~~~~~~~~~

In ``dvk_cpr_scale`` the lanes are handled in groups of four
(``dvk_cpr_scale_group``), each with its own copy of the gain, so that no
gain bit drives every multiplier. A group registers the squares I² and Q² of
its input symbols and adds them a clock later, and an adder tree of one level
per clock sums the P powers of a beat. The 34-bit sum is kept as a 32-bit
word whose carry reaches the top two bits one clock later. The gain stages
(leading one, table indices, tables, product, shift with rounding) work on
the held sums, and a strobe 15 clocks behind the closing beat loads the
result, or half its sum with the held gain for a block closed in LOCKED,
so the timing is the same at every P. A restart reaches the gain
registers one clock late, and in that clock the multiply and ``m_scale`` take
1.0 instead, because the restart comes from input ports in its own clock. RS
and SQ are constant ROMs of 256 words of 16 bits, written by
``syn/tables/dvk_cpr_scale_rom.py``. At P = 64 the stage is about 415,000
cells and passes before placement with +27.2 ps, on the gain multiply behind
the symbol input port (``make synth`` with ``SYN_SLICE=cpr_scale``, see
Synthesis on ASAP7, section Results at SPC=64, NFFT=256). That run predates the
half step, whose adder sits between the last gain stage and the gain copies
and has not been timed.

Test phases
-----------

Test phase b = 0 to B-1 is φ_b = (b - B/2)·2π/(4B), which runs from -π/4 in
steps of π/(2B). Its cosine and sine (tc_b, ts_b) are the FOE's table entries
at address (b - B/2)·256/B modulo 1024, with 1024 for 1.0. The metric and
the decision path's phasor candidates both take them from
``dvk_cpr_test_phase``.

Distance metric
---------------

All symbols are handled alike. For a symbol x = (I, Q) of the input and each
test phase b:

1. Rotation. r_I = (I·tc_b + Q·ts_b) >>> 10 and
   r_Q = (Q·tc_b - I·ts_b) >>> 10, 12-bit signed, where >>> is an arithmetic
   shift (floor).
2. Slicing. Per dimension, with M = 2^m levels and grid step D of the active
   modulation (see Constellation scale in the design overview), the level
   index is i = clamp(floor(r / 2D) + M/2, 0, M-1), the decision is
   L·D with L = 2i - (M-1), and the error is e = r - L·D.
3. Distance. Each error is reduced to a = min(|e|' >> E, 7), where |e|' is e
   for e >= 0 and -e-1 otherwise, and d = min(a_I² + a_Q², 63).

==========  ===  ===
Modulation  D    E
==========  ===  ===
QPSK        128  5
16QAM       57   4
64QAM       28   3
==========  ===  ===

The shift E puts about 3.5 steps of a between a point and its decision
boundary in every modulation, so the clamp at 7 only acts on errors of about
twice that distance. Every symbol inside its decision region keeps its full
score. A finer shift would clamp inside the region, and near the SNR of the
accuracy target the window sums would then lose most of what tells the test
phases apart, which shows up as quadrant slips. A cfg_mod value that the
build lacks (64QAM with QAM64_EN = 0) slices as 16QAM.

Window sums and minimum
-----------------------

Per polarization and test phase the CPR keeps a running sum G of d, modulo
2^12, over the symbols seen since reset or ``acq_restart`` (G is 0 before
the first symbol). The window sum of a symbol at position j is

.. math::

    W_j(b) = \left(G_{j+16}(b) - G_{j-17}(b)\right) \bmod 2^{12}

which is exactly the sum of d over the 33 symbols j-16 to j+16, because that
sum is at most 33·63 < 2^12. Symbols before the first one count as d = 0.
Within a beat, G comes from a parallel prefix sum over the P lanes added to
the running base of the previous beat.

The winning index b̂_j is the smallest b at which W_j(b) is minimal. The
minimum is taken by a binary tree in which every node keeps its left input
when the two sums are equal.

A window needs K = ceil(16/P) beats after its own beat: 1 beat at P >= 16, 2
at P = 8 and 4 at P = 4. The main output of beat m is therefore computed when
beat m + K arrives. The decision path uses the same window, but its lanes
j < S need only K_dec = floor((S + 15)/P) later beats: none at P = 64 and
P = 32, and K_dec = K below.

Unwrapping
----------

The winners are unwrapped per polarization over the sequence of main output
beats. With b̂_(-1) the last winner of the previous beat (B/2 after reset or
``acq_restart``), each lane gets a step

.. math::

    \delta_j = \hat b_j - \hat b_{j-1}, \qquad
    c_j = \begin{cases} +1 & \delta_j < -B/2 \\ -1 & \delta_j > B/2 \\
    0 & \text{otherwise} \end{cases}

A step of exactly ±B/2 is π/4 either way and gets no correction (c_j = 0).
With B = 32, for example, a winner going from 3 to 19 keeps the quadrant,
while one going from 3 to 20 (δ = 17) takes c = -1 and the unwrapped index
moves by -15. Lane 0 follows the same rule against b̂_(-1), so a first winner
of 0 after reset is a step of exactly -B/2 and stays in quadrant 0.

The quadrant is q_j = (q_carry + Σ_(l<=j) c_l) mod 4, with q_carry the
quadrant of the previous beat's last lane (0 after reset or ``acq_restart``).
The sum is a parallel prefix across the beat. The unwrapped index is
t_j = b̂_j + B·q_j modulo 4B, so the phase is (t_j - B/2)·2π/(4B).

Outputs
-------

The main output rotates the input symbol by the unwrapped phase. With
x' = x·(-j)^q (that is (I, Q), (Q, -I), (-I, -Q), (-Q, I) for q = 0 to 3, at
11 bits) the output is

.. math::

    y_I = \mathrm{rs}(x'_I tc + x'_Q ts), \qquad
    y_Q = \mathrm{rs}(x'_Q tc - x'_I ts)

where (tc, ts) belongs to b̂ and rs() rounds half up by 10 bits and saturates
to 10 bits. The beat number is that of the symbol's own beat. The suspect bit
is the OR of the suspect bits of beats m-K to m+K, which contain every
window of the beat.

The residual phase word of beat m is
((t_0 - B/2) mod 4B)·2^16/(4B) for polarization X lane 0, a 16-bit signed
phase in 2π/2^16. It is valid in the same clock as the blind main output
beat, so with ``cfg_pilots`` at 1 it leaves before the beat it belongs to.

The decision stream carries, for polarization p and gradient lane j at index
p·S + j, the decision (L_I·D, L_Q·D) of test phase b̂_j, which is the slicer
output of step 2 without unwrapping, and the total phasor

.. math::

    (\mathrm{rs}_{12}(f_c tc + f_s ts),\; \mathrm{rs}_{12}(f_s tc - f_c ts))

where (f_c, f_s) is the FOE phasor of lane j, (tc, ts) belongs to b̂_j and
rs_12 rounds half up by 10 bits and saturates to 12 bits. m_dec_beat is the
beat number of the symbols' own beat.

Pipeline and latency
--------------------

Latencies count from the clock in which the beat that completes the window
is presented at the input (beat m + K for the main output, beat m + K_dec for
the decisions).

=================  ====================================  ======================
Stage              Work                                  Clocks
=================  ====================================  ======================
scale              product x·a_p + 2048                  1
input register     scaled symbols, beat number, phasors  1
rotate             product-sum per test phase            1
slice              compare and subtract                  1
distance           squares by table, add, clamp          1
prefix             log2(P) levels of 12-bit adds         ceil(log2(P)/2)
window             add base, subtract, history select    1
minimum            log2(B) compare levels                ceil(log2(B)/2)
step               δ_j and c_j                           1
unwrap             log2(P) + 1 levels of 2-bit adds,     ceil((log2(P)+1)/2)
                   jump size and threshold
output             quadrant, products, sums, round       4
=================  ====================================  ======================

A stage holds at most two adds or compares of up to 12 bits, or one
product-sum. The decisions leave at the end of the minimum stage, so

=========  ===========  =============
P (B=32)   decisions    main, residual
=========  ===========  =============
64         12           21
32         12           20
16         11           19
8          11           18
4          10           17
=========  ===========  =============

At P = 64 the decision path is 12 clocks from the FOE output. Together with
the FOE's 2 clocks this is the 14 clocks that the equalizer loop allows
between the MEQ output and the decisions (MUP chapter, Loop latency). At P < 32 the loop is longer by the time until beat
m + K_dec arrives. The running base, q_carry and b̂_(-1) each close in one
clock, so back-to-back beats need no stall.

History, reset and restart
--------------------------

The CPR registers ``rst_n`` once, so its reset ends one clock after ``rst_n``
rises, and a beat presented in that clock is dropped. Reset and
``acq_restart`` clear every valid bit in the pipeline (beats in flight are
dropped, including one presented in the clock of ``acq_restart``), the
history-valid bits, the running base, q_carry and b̂_(-1). ``cfg_mod`` is
registered once and acts from the next clock. A history slot whose bit is clear reads as
G = 0, so the first beats see d = 0 before the start. The main output of beat
m appears once beat m + K has arrived, so no beat is lost and beat 0 is the
first output. The last K beats before a restart are never output.

Slip correction
---------------

When the FRM confirms a cycle slip it sends one request (``s_slip_valid``)
with the CPR output p (``s_slip_pol``) and a turn s (``s_slip_turn``). The
CPR registers the request and adds s to the quadrant carry q_carry of
polarization p at the end of the next clock, so every main beat whose carry
is added two clocks after the request or later is turned back, and so is
its residual phase word. Per polarization the CPR also keeps the sum A_p of
the turns it has applied, modulo 4, and sends it with every main output beat
(``m_sym_turn``, 2 bits per polarization), taken from the same clock as the
q_carry that beat used, which is the clock of its last unwrap level, 5
clocks before the beat leaves as ``m_sym_*`` with ``cfg_pilots`` at 0. The FRM uses the tag to tell the beats it still has
to correct from those the CPR has already fixed. Reset and ``acq_restart``
clear A_p, and a request in the clock of ``acq_restart`` or in the clock
before it is dropped.

Winner-jump flag
----------------

A slip that the phase search undoes before the next known symbol is never
seen by the FRM's checks (FRM chapter, Slip correction), so its symbols would
leave a quadrant off and unerased. Such an excursion begins and ends with a
large step of the winner between two neighbouring symbols, and the unwrap
stage has that step already. With ``cfg_wj_en`` at 1 the CPR flags lane j of
a blind main beat when

.. math::

    \left| \delta_j + B \cdot c_j \right| \ge \mathrm{WJ\_THR}

with δ_j and c_j of Unwrapping, so lane 0 is measured against b̂_(-1). The
left side is the step of the unwrapped index and is at most B/2. WJ_THR
(``cfg_wj_thr``, 0 to 31) counts test phases of the build, so the same value
means twice the angle when B = 16. With B = 32 and WJ_THR = 6, for example,
the winners 10, 11, 17 flag the third symbol (a step of 6), and 30, 31, 1
flag nothing (steps of 1 and 2, the second with c = +1). A threshold above
B/2 never flags, and 0 flags every lane.

The flag leaves with its symbol on ``m_sym_jump``, bit p·P + j, and the FRM
erases the slot of a flagged symbol and the slot after it (FRM chapter,
Winner jumps). A pilot-aided beat carries no flag, because its phase does not
come from the search. The blind beats of the pilot-aided configuration keep
theirs.

``cfg_wj_en`` and ``cfg_wj_thr`` are registered like ``cfg_mod``. CPR_CTRL is
a shadowed register that COMMIT can change in traffic, so the rule above uses
the registered values of one clock for the whole beat: the clock of its last
unwrap level, which is also the clock whose q_carry and A_p the beat takes.
The step size is taken one clock after the step and the comparison sits
beside the carry, so the latencies do not change. Reset clears both
registers, and ``acq_restart`` leaves them alone.

CPR_CTRL resets to WJ_EN = 1 and WJ_THR = 6, or 3 with QAM64_EN = 0. The requirements ask for every
symbol inside a suspected slip to be erased, and without the flag the blind
search lets confident wrong LLRs through between two pilots. The cost falls
on blind beats only, so the pilot-aided mode, which is the one to use near
the SNR of the BER target, pays nothing. The threshold of 6 is for B = 32, and
3 is the same angle for B = 16. The
table gives the slots that the flag alone erases, as a share of all slot
decisions, in the blind search with the FRM checks on:

==================================================  ==================  =======================  ============
Run                                                 Erased by the flag  Released from LOCKED on  Wrong LLRs at full magnitude (floating point)
==================================================  ==================  =======================  ============
``model_lock_long_checks``, example channel, QPSK   1.1 %               98.9 %                   0 (0)
``model_lock_long_checks``, example channel, 16QAM  1.3 %               84.5 %                   0 (0)
``check_robust.py``, BER target's SNR, blind 16QAM  12.7 %              28.7 %                   0
==================================================  ==================  =======================  ============

At the SNR of the BER target the flag erases about 31 % of the slots that the
checks alone would release, and no slipped symbol is left unerased in the
2^22 symbols of that run (``check_robust.py --mods 16qam --pilots none``, at
P=8 and N=128, with the flag on).

Pilot-aided mode
----------------

With ``cfg_pilots`` at 1 the CPR takes the phase of its main output from the
known symbols. It is meant for QPSK and for low SNR, where the blind search
slips, but it runs for any modulation. The decision path and the residual
phase word keep the blind search in both configurations, so the equalizer
loop and the FOE loop do not change. ``cfg_pilots`` and ``cfg_pa_len`` are
registered like ``cfg_mod`` (see Changing the mode below).

The mode is built in ``dvk_cpr_pa`` with one slot unit (``dvk_cpr_pa_slot``),
one angle unit (``dvk_cpr_pa_angle``) and one interpolator
(``dvk_cpr_pa_interp``) per CPR output, and a rotator per symbol. The
rotators of both paths are the same product-and-round module
(``dvk_cpr_product``), with the quadrant step in front of it in the blind
path (``dvk_cpr_rot``).

Frame positions
~~~~~~~~~~~~~~~

A beat takes the timebase that is present at the ports in the second clock
after the one in which the beat is presented, when it leaves the input
register. For CPR output p, lane j of a beat with beat number n
has the superframe position pos = (n·P + j - off_p) mod 8192. Output p
carries the X sequences when p equals ``s_tb_swap`` and the Y sequences
otherwise, and it is conjugated when bit p of ``s_tb_conj`` is 1. A known
symbol (pos < 64, or pos a multiple of 32) has the expected signs
(σ_I, σ_Q), with σ = -1 where the FRM's reference bit would be 1, and σ_Q is
negated for a conjugated output.

The FRM holds the offsets, the swap and the conjugation still while both
sync bits are 1 (FRM chapter, Sync state machine). The pilot-aided outputs
below are defined for such a timebase. Every symbol that can reach the
estimate of a pilot-aided beat then arrived with the same timebase, because
the sync window G of the mode tag covers it.

Slot phasors
~~~~~~~~~~~~

Slots are those of the FRM chapter, 32 symbols each. For a known symbol y
the CPR forms u = y·(σ_I - jσ_Q), that is
(σ_I·y_I + σ_Q·y_Q, σ_I·y_Q - σ_Q·y_I), 12 bits signed. Every other symbol
has u = 0.

Per output the CPR keeps a running sum of u over its symbols in arrival
order. The sum restarts at every symbol with pos mod 32 = 0, whose u is
then its first term, and at every
symbol with pos mod 32 = 31 it gives the phasor u_k of the slot that ends
there: the sum shifted right arithmetically by 5 for a training slot
(pos 31 or 63), and the sum itself for a pilot slot. The sum is kept
modulo 2^17 and the phasor modulo 2^12, and reset and ``acq_restart`` set the
sum to 0. On a steady timebase a pilot slot's phasor is therefore the u of
its pilot, and a training slot's phasor is the sum of its 32 u shifted
right by 5.

A beat holds the end of P/32 slots at P >= 32, and of at most one at
P < 32. The slot unit adds the u of a beat with one masked adder tree per
slot the beat can touch and completes the first slot from the carried sum.

Phase at the known symbols
~~~~~~~~~~~~~~~~~~~~~~~~~~

The slot phasors form a sequence in the order in which their slots end.
With N = ``cfg_pa_len`` (a value of 0 acts as 1), a = floor(N/2) and
b = N - a, the estimate at slot k is

.. math::

    V_k = \sum_{i = k-a}^{k+b} u_i \; - \; u_k

so exactly N slots enter it and slot k itself never does. The known symbol
of a slot is therefore turned by a phase taken from the other known symbols
only, and a payload symbol that has moved into a pilot position cannot turn
itself onto the expected point. With N = 1 this is the next slot alone.
Slots before the first one since reset or ``acq_restart`` count as u = 0.
V_k is 16 bits signed per part and cannot overflow, because 15 phasors
reach at most 15·1024.

The angle unit keeps a running sum R of the phasors and a history of the
last 17 values of R and u, so that V_k = R_(k+b) - R_(k-a-1) - u_k is ready
when slot k + b has ended. θ_k is the angle of V_k from the 12-iteration
vectoring CORDIC of the TED chapter (Detector section), 16 bits with 2^16
per turn.

Interpolation and rotation
~~~~~~~~~~~~~~~~~~~~~~~~~~

Symbol i = 0 to 31 of slot k gets the phase
φ = θ_k + ((i·d_k) >>> 5) modulo 2^16, where d_k is θ_(k+1) - θ_k taken as
a 16-bit signed number, so the step between two slots is always the shorter
way round. The table address is ((φ + 32) >> 6) mod 1024, and the output is
formed as in Outputs above with that table entry and no quadrant step
(x' = x). The phase holds the quadrant, so a pilot-aided beat has no
quadrant ambiguity and the FRM does not turn it.

The interpolator keeps θ in a table of 32 entries by slot number modulo 32.
A beat reads the angles of the slots it touches and of the slot after them
(three at P <= 32, four at P = 64). These lie well within 32 slots of the
newest angle, so the table never overwrites an angle that is still needed.

The table stays in flip-flops instead of behind ``dvk_ram_1r1w``. It holds
only 512 bits, and each clock it takes up to two writes and three or four
reads of neighbouring entries. Behind a one-read one-write wrapper that
would need a copy per read port, and at P = 64 two banks per copy for the two
writes, so eight 16-entry macros whose fixed overhead is larger than the 512
flops. The table is not reset. A pilot-aided beat waits for G beats in sync
(Mode tag and latency), so it reads only angles written since the last
restart.

Mode tag and latency
~~~~~~~~~~~~~~~~~~~~

The estimate of a symbol reaches at most 255 symbols back and 319 symbols
ahead (N = 15, a = 7, b = 8). With ``cfg_pilots`` at 1 the main output of
beat m therefore leaves only once beat m + K_PA has arrived, with
K_PA = ceil(319/P): 5 beats at P = 64 and 40 at P = 8. This holds for blind
beats too, so the latency does not depend on the mode tag. The input beats
wait in a RAM (``dvk_ram_1r1w``, 128 beats at P = 4 and 8, 64 beats at
P >= 16), the blind output beats in a second one of the same depth, and the
lane 0 positions in a third.

A main output beat is pilot-aided (``m_sym_mode`` = 1) when ``cfg_pilots``
is 1 and the last G = ceil(640/P) + 2·K_PA valid beats up to and including
beat m + K_PA all arrived with both bits of ``s_tb_sync`` set. The count
starts again at reset and ``acq_restart``, so after either no beat is
pilot-aided until G beats have arrived in sync. Otherwise the beat is blind:
it leaves with the data, beat number, suspect bit and ``m_sym_turn`` that it
has with ``cfg_pilots`` at 0, only later. Blind search therefore runs until
frame sync and takes over again as soon as sync is lost. A pilot-aided beat
takes the beat number and ``m_sym_turn`` of its blind twin, and its suspect
bit is the OR of the valid beats m - K_PA to m + K_PA since reset or
``acq_restart``.

Reset and ``acq_restart`` drop the pilot-aided beats in flight like the
blind ones, so the beats whose beat m + K_PA arrived in the last clocks
before the restart, or in its clock, never leave.

``pa_mode`` shows the mode tag of the last main output beat, one clock after
it leaves, on both bits. The tag belongs to the whole beat, because a beat is
pilot-aided only when both sync bits were set, so the two bits are always
equal. Reset and ``acq_restart`` clear it, and it stays 0 with ``cfg_pilots``
at 0. The control unit shows it as STATUS.PA_X and PA_Y.

The pipeline counts from the clock in which beat m + K_PA is presented.

=======================  ==========================================  ==================
Stage                    Work                                        Clocks
=======================  ==========================================  ==================
scale                    product x·a_p + 2048                        1
input                    symbol register, register, lane 0 position  3
                         per output
position                 position per lane                           1
signs                    sequence bits in two 16-way selects         2
products                 u per lane                                  1
slot sums                adder trees, two levels a clock             ceil(log2(P)/2)
slot phasors             carried sum, shift                          1
running sum              pair sum, R                                 2
window ends              history select                              1
estimate                 two subtractions                            2
angle                    fold, 12 CORDIC iterations                  13
slot angles              table write, read                           2
step                     d_k, θ_k + 32                               1
symbol                   slot select, i·d_k, add                     3
output                   table, products, sums, round                4
=======================  ==========================================  ==================

The stages hold at most two adds of up to 17 bits or one product-sum. The
main output of beat m leaves 37 + ceil(log2(P)/2) clocks after beat
m + K_PA is presented, against 17 to 21 clocks after beat m + K for the
blind configuration:

=========  ======  =================
P          K_PA    main (clocks)
=========  ======  =================
64         5       40
32         10      40
16         20      39
8          40      39
4          80      38
=========  ======  =================

Changing the mode
~~~~~~~~~~~~~~~~~

MODE.PILOTS and PA_LEN take effect only through ACQ_START, so the control
unit changes ``cfg_pilots`` and ``cfg_pa_len`` in the clock of
``acq_restart`` and at no other time. The restart drops every beat in
flight, and the registered settings act from the next clock, so no beat is
made with a mix of the two. The beats that leave before the restart or in
its clock belong to the old setting. From the restart on the CPR starts as
after reset in the new setting: beat 0 of the new count leaves once beat K
(blind) or beat K_PA (pilot-aided) has arrived, a pilot-aided output is blind
until G beats have arrived in sync, and the slot sums, the running sum R and
the sync count start from zero, so no phasor or angle of the old PA_LEN
reaches an estimate. The blind search, the unwrap and the slip turns restart
as in History, reset and restart. A change of ``cfg_pilots`` or
``cfg_pa_len`` at any other time is outside this specification.

Rules from the frame unit
~~~~~~~~~~~~~~~~~~~~~~~~~

The FRM's checks and its release rule apply to pilot-aided beats as well.
A pilot-aided known symbol that is turned by a quadrant counts as bad there
and never as a slip.
