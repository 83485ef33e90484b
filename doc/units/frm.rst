Frame sync and alignment (dvk_frm)
==================================

The FRM finds the superframe in the phase-corrected symbols of the CPR, works
out which transmitted polarization each CPR output carries, whether it is
conjugated and how far its constellation is turned, and then hands the DMP
aligned symbols in which superframe symbol 0 of both polarizations sits in
lane 0 of one beat. It also tells the CPR where the frame is (the timebase),
asks the FOE for a ±Rs/4 step when it sees the frequency alias of the coarse
estimator, and erases every symbol it cannot vouch for.

The unit is a correlator (``dvk_frm_corr``, one per CPR output), a small
sync state machine per CPR output in the unit top, and an output stage
(``dvk_frm_align``). The training and pilot sequences come from the generated
table ``dvk_frm_seq``.

Ports
-----

==================  =====  ===================================================
Port                Dir    Meaning
==================  =====  ===================================================
``seq_state``       in     Sequencer state. Sync runs in FRAME, EQ_DD and
                           LOCKED only.
``cfg_mod``         in     Modulation. The FRM itself ignores it.
``s_sym_*``         in     CPR output: valid, 2P symbols ``{Q, I}``, beat
                           number, suspect bit, mode tag (0 blind, 1 pilot)
``m_frm_valid``     out    One output beat per valid input beat
``m_frm_data``      out    2P aligned symbols, index ``pol*P + lane``, X first
``m_frm_erase``     out    Erasure flag per symbol
``m_frm_known``     out    Symbol is a training or pilot symbol
``m_frm_ref``       out    Expected quadrant of a known symbol, 2 bits each
``m_frm_start``     out    The beat holds superframe symbols 0 to P-1
``m_tb_offset``     out    Frame offset per CPR output, 13 bits each, output 0
                           in the low half
``m_tb_swap``       out    CPR output 0 carries the transmitted Y
``m_tb_conj``       out    Bit p: CPR output p carries the conjugated sequence
``m_tb_sync``       out    Bit p: CPR output p is in sync
``m_fcorr_valid``   out    One-clock request for a ±Rs/4 step
``m_fcorr_sign``    out    0 asks the FOE to add +Rs/4, 1 to subtract it
``frm_sync``        out    Level, the frame is in sync
``frm_loss``        out    One-clock pulse when sync is lost by misses
``frm_degen``       out    Level, both CPR outputs carry the same word
``frm_slip``        out    Tied to 0 (slip handling is not built yet)
==================  =====  ===================================================

``m_frm_ref`` bit ``2*idx`` is 1 when the expected I of symbol ``idx`` is -A
and bit ``2*idx+1`` is 1 when the expected Q is -A, so the two bits are the
sign bits of the expected corner point. Both are 0 on symbols that are not
known.

Quadrants
---------

The correlator works on the hard quadrant of each symbol. With sI and sQ the
sign bits of I and Q, the quadrant is q = {sQ, sI XOR sQ}, which numbers the
quadrants 0 to 3 counter-clockwise starting with (+, +), so that a turn by
+pi/2 adds 1 modulo 4. A training symbol with sequence bits (bI, bQ) has the
quadrant of the point ((2bI-1)A, (2bQ-1)A). Q^X_n and Q^Y_n denote the
quadrants of training symbols n = 0 to 63 of the X and Y words.

Correlator
----------

Each CPR output keeps a window of the quadrants of its last 63+P symbols.
For lane k of a valid beat the window w_0 ... w_63 is the 64 symbols that end
at that lane (w_63 is the lane itself), and the received differentials are
d_n = w_n - w_{n-1} mod 4 for n = 1 to 63. There are four hypotheses h:

===  ======  ============  ==========================
h    Word    Conjugated    Expected differential D_n
===  ======  ============  ==========================
0    X       no            Q^X_n - Q^X_{n-1}
1    X       yes           -(Q^X_n - Q^X_{n-1})
2    Y       no            Q^Y_n - Q^Y_{n-1}
3    Y       yes           -(Q^Y_n - Q^Y_{n-1})
===  ======  ============  ==========================

For each lane and hypothesis the correlator counts, over the 63 steps, how
often d_n - D_n mod 4 equals 0, 1 and 3 (the ramp bins). A steady extra turn
of +pi/2 per symbol puts the peak in bin 1 and -pi/2 puts it in bin 3. For
the quadrant it also looks at the 64 absolute errors w_n - E_n mod 4, where
E_n is the expected quadrant: Q_n of the hypothesis word for plain
hypotheses and 3 - Q_n (the quadrant of the conjugated symbol) for
conjugated ones. Bit 0 of the rotation is 1 when at least 33 of the errors
have bit 0 set, and bit 1 likewise.

A lane has a **hit** for hypothesis h when its bin-0 count is at least 48,
and the rotation above is the quadrant of the hit. With 48 matching steps
most errors are equal, so the bitwise majority is their common value. A
lane has a **ramp** when the bin-1 or the bin-3 count of any hypothesis is
at least 48. Random data reaches 48 of 63 with negligible probability, and a
wrong hypothesis on a clean training word peaks at 39 (the plain word seen
through the conjugated hypothesis, in its bin 2 or, under a ramp, bin 1 or
3).

Per CPR output and beat the first hit wins, taking the lowest lane and then
the lowest h, and the same order picks the first ramp, bin 1 before bin 3. A
hit at beat b, lane k places training symbol 63 there, so its frame offset is
(b·P + k - 63) mod 8192.

The comparisons are bitwise on the two bit planes of the quadrants, and each
count is a ones counter of 64 bits with two adder levels per register stage.
With three step counts and two rotation counts per lane and hypothesis, the
two correlators hold 40P counters, 2,560 at P=64.

Hits and ramps are ignored until the window holds real symbols, that is for
the first ceil(63/P) valid beats after reset or ``acq_restart`` (beat count
0 is the first).

Sync state machine
------------------

Each CPR output p has its own state machine with a stored offset, hypothesis
and rotation. The expected beat of output p is the beat whose number is
((offset_p + 63) mod 8192) / P, the one that should hold training symbol 63.
A **match** is a hit whose offset and hypothesis both equal the stored ones.
The machine advances once per valid beat, on that beat's correlator result.

=========  ====================================  =============================
State      Event on a valid beat                 Next state and action
=========  ====================================  =============================
SEARCH     hit                                   VERIFY, store offset,
                                                 hypothesis and rotation
VERIFY     match                                 SYNC, store rotation, misses 0
VERIFY     other hit                             VERIFY, store the new hit
VERIFY     expected beat without a hit           SEARCH
SYNC       expected beat with a match            SYNC, store rotation, misses 0
SYNC       expected beat without a match         misses + 1, at 3 go to SEARCH
=========  ====================================  =============================

Hits elsewhere are ignored in SYNC, so the offset never moves while in sync.
Reset, ``acq_restart`` and every sequencer state other than FRAME, EQ_DD and
LOCKED put both machines in SEARCH with offset 0, hypothesis 0, rotation 0
and no misses.

The unit-level results are:

* The word of output p is X for h = 0, 1 and Y for h = 2, 3, and its
  conjugation flag is h odd.
* ``m_tb_swap`` is 1 when output 0 is out of SEARCH with the Y word, or output
  0 is in SEARCH and output 1 is out of SEARCH with the X word.
* ``m_tb_sync[p]`` is 1 when output p is in SYNC and its word is X for
  p = ``m_tb_swap`` and Y otherwise.
* ``frm_degen`` is 1 when both outputs are out of SEARCH with the same word.
* ``frm_sync`` is 1 when both outputs are in SYNC with different words and
  their offsets are at most 8 apart (the circular distance modulo 8192).
* ``frm_loss`` pulses when ``frm_sync`` was 1 and an output leaves SYNC on its
  third miss.

All of these, and ``m_tb_offset`` and ``m_tb_conj``, are registers that
follow the state machines one clock later.

Frequency correction
--------------------

In FRAME, EQ_DD and LOCKED a ramp on a valid beat sends a one-clock pulse on
``m_fcorr_valid``, output 0 taking priority over output 1. Bin 1 (an extra
+pi/2 per symbol) sets ``m_fcorr_sign`` to 0 so that the FOE adds +Rs/4, and
bin 3 sets it to 1. After a request, ramps are ignored for the next 8192/P
valid beats, so that the FOE step has passed through the pipeline before the
next look. The hold-off is cleared like the state machines.

Output stage
------------

Write off_p = A_p·P + r_p with 0 <= r_p < P. Superframe beat m of CPR
output p is made of lanes r_p to P-1 of input beat m + A_p followed by lanes
0 to r_p-1 of input beat m + A_p + 1. The output stage keeps the last
ceil(8/P) + 2 valid beats in a delay line. On every valid beat it emits
superframe beat m = b - 1 - A_late, where b is the number of the newest beat
and A_late is the later of A_0 and A_1 (the two are at most ceil(8/P) beats
apart when frm_sync is 1). Every symbol carries the suspect bit and mode tag
of the input beat it came from.

Output X is taken from CPR output ``m_tb_swap`` and output Y from the other.
Each symbol of CPR output p is then, in this order:

1. turned by -pi/2 times the stored rotation of output p, but only when its
   input beat was blind (mode 0); a pilot-aided beat has no quadrant
   ambiguity;
2. conjugated when output p is conjugated.

Turning by -pi/2 maps (I, Q) to (Q, -I). Negation saturates, so -(-512) is
+511.

Lane j of output beat m is superframe symbol pos = m·P + j of the output
polarization. It is known when pos < 64 or pos is a multiple of 32, and its
reference is training symbol pos or pilot (pos/32) - 2 of the output
polarization's own sequences. ``m_frm_start`` is set when m is 0.

While ``frm_sync`` is 0 every symbol is erased, ``m_frm_known``,
``m_frm_ref`` and ``m_frm_start`` are 0, and the stage behaves as if both
offsets were 0 with no swap, conjugation or rotation, so the data is the
previous valid input beat unchanged. While ``frm_sync`` is 1, a symbol is
erased exactly when its input beat was suspect. The suspect window of the
FRM is that one beat, because the output stage moves symbols but reads no
other beat to compute them.

Timing
------

An input beat at clock t produces its output beat at clock t+11. The
correlator result of a beat updates the state machines at the end of clock
t+7. The output stage reads its configuration (sync, offsets, swap,
conjugation and rotations) from registers that follow the state machines one
clock later, so the output of beat i uses the state left by beats 0 to i-1,
and a state change caused by beat i applies from the output of the next
valid beat on. All decisions depend only on the order of valid beats, never
on idle clocks between them. The registered status outputs (``frm_sync``,
``frm_degen``, ``frm_loss``, ``m_tb_*``) show the state left by the beat
presented at clock t from clock t+9, and ``m_fcorr_valid`` is high during
clock t+9 for a request raised by that beat. Seen at the ports, ``frm_sync``
at clock t+8 is the sync state that decides the erasure of the beat leaving
at clock t+11.

A pulse on ``acq_restart`` at clock c returns both state machines, the
hold-off and the status outputs to their reset values, and the correlator
results of beats presented at clock c-7 or later are discarded. The history
count of the correlator restarts with the beat presented after clock c.
Beats are never dropped by ``acq_restart``. Leaving the frame states has the
same effect on the state machines and the hold-off as soon as the state
machines see it, one clock after ``seq_state`` changes at the earliest.

The delay line and the correlator windows are not reset. Before sync the
output data may be undefined, but it is erased, and sync needs two training
words, so the delay line has filled long before.

Slip and misalignment handling
------------------------------

Slip detection, slip correction and the misalignment checks in LOCKED are
not built yet, and ``frm_slip`` is tied to 0. The rules below are the
contract for that work.

Once in sync every known symbol is checked: the 64 training symbols and the
254 pilots, so known symbols are never more than 32 apart, across the
superframe boundary too. A known symbol one quadrant off marks a slip as
suspected, the same quadrant offset at the next known symbol confirms it,
the quadrant correction then changes from that symbol on, and the slip is
counted on ``frm_slip``. The training word is also checked absolutely at its
expected position, and for 16QAM and 64QAM the pilots are checked by full
decision rather than by quadrant, so that a symbol gained or lost upstream
is found.

After a timing slip a payload symbol sitting where a pilot is expected
equals the expected corner point by chance, with probability 1/4 for QPSK,
1/16 for 16QAM and 1/64 for 64QAM. A single good pilot must therefore never
release symbols. A symbol is released unerased only after M later known
symbols in a row have been checked good, and after any bad known symbol
everything back to the last good known symbol is erased. M is chosen so that
a misaligned stream is released with probability below 1e-12:

==========  ===  ===========================
Modulation  M    False release probability
==========  ===  ===========================
QPSK        20   4^-20 = 9.1e-13
16QAM       10   16^-10 = 9.1e-13
64QAM       7    64^-7 = 2.3e-13
==========  ===  ===========================

After a misalignment the output is erased until the training word matches
again at its place.

The output delay line must hold a symbol until the M-th known symbol after
it has been checked. That reach-back is at most 32·M symbols, plus one beat
for the lane position and the decision latency of the checks (budgeted at 4
clocks, so 4 beats). With M = 20 for the worst case, QPSK, the delay line is
ceil(640/P) + 5 beats: 15 beats at P=64 and 85 beats at P=8. It sits behind
the RAM wrapper.
