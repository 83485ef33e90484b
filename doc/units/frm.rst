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
``s_sym_turn``      in     Slip turns applied by the CPR, A_p, 2 bits per
                           CPR output
``s_sym_jump``      in     CPR winner-jump flag per symbol, index
                           ``pol*P + lane``
``m_slip_valid``    out    One-clock slip turn request to the CPR
``m_slip_pol``      out    CPR output that takes the turn
``m_slip_turn``     out    Turn to add to its quadrant carry
``frm_slip``        out    Bit o: a slip of output polarization o (0 is X)
                           was confirmed and counted in this clock (0 unless
                           CHECKS = 1)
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
With the known-symbol checks built in (CHECKS = 1), a match in SYNC does not
store its rotation. The rotation then stays the one found on entering SYNC,
because from there on the slip correction below owns the quadrant. A
rotation refreshed by a training word that arrives turned would otherwise
take the turn before the checks have confirmed it, and the training slot
checked half before and half after the refresh would be bad.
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
of the input beat it came from, and its own winner-jump flag, which is 0 in
the beats that leave out of sync.

Output X is taken from CPR output ``m_tb_swap`` and output Y from the other.
Each symbol of CPR output p is then, in this order:

1. turned by -pi/2 times the stored rotation of output p, but only when its
   input beat was blind (mode 0); a pilot-aided beat has no quadrant
   ambiguity;
2. conjugated when output p is conjugated.

Turning by -pi/2 maps (I, Q) to (Q, -I). A turn by r quarters is made in
one step, to (Q, -I), (-I, -Q) or (-Q, I) for r = 1, 2 and 3, so each part
is negated at most once. Negation saturates, so -(-512) is +511.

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

The two differ at the output stage. When the state machines see a state other
than FRAME, EQ_DD and LOCKED in clock c, they ignore the beat presented at
clock c-7, but that beat still leaves with the configuration left by the beats
before it, like any other beat. If the frame was in sync, it leaves aligned
and unerased, and ``frm_sync`` stays 1 up to clock c+1. The beats presented
from clock c-6 on are erased until sync is found again. ``acq_restart`` in
clock c clears the output stage configuration and the status outputs at the
same edge as the state machines, so the beat presented at clock c-7 already
leaves erased and ``frm_sync`` is 0 from clock c+1. A frequency request raised
by the beat before still leaves in clock c+1. The sequencer raises
``acq_restart`` in the clock that first shows SIGNAL, so after ACQ_START the
restart rule decides.

The delay line and the correlator windows are not reset. Before sync the
output data may be undefined, but it is erased, and sync needs two training
words, so the delay line has filled long before.

Known-symbol checks
-------------------

The checks, the slip correction and the hold are built in ``dvk_frm_check``
and ``dvk_frm_hold`` and are switched in by the parameter CHECKS of
``dvk_frm``, which is 1 by default. With CHECKS = 0 the unit behaves as the
sections above describe, ``frm_slip`` is 0 and no slip request is sent.

While ``frm_sync`` is 1, every known symbol of the aligned stream is
checked against its expected corner point c, which has the sign bits of
``m_frm_ref``. We work per output polarization and per slot. Slot k holds
superframe symbols 32k to 32k+31, so a superframe has 256 slots. Slots 0 and
1 are the two halves of the training word, and every other slot starts with
its pilot. Slots are counted on across the superframe boundary, so slot 0 of
the next superframe follows slot 255.

A known symbol y (the aligned output, after the rotation, the slip
correction and the conjugation) gets a turn and a clear flag:

* The turn is e = (q(y) - q(c)) mod 4, with the quadrant numbering of the
  correlator, so y lies e quarter turns counter-clockwise of c.
* y is clear when y_I and y_Q are both at least T in magnitude. T is 0 for
  QPSK and 16QAM and 4D = 112 for 64QAM.

The known symbol is **good** when it is clear with e = 0, a **turn e** when
it is clear with e ≠ 0, and **bad** otherwise. A known symbol of a
pilot-aided beat that is a turn counts as bad, because that mode has no
quadrant ambiguity.

The quadrant q(y) is taken from the sign bits of y itself, after all its
quarter turns. A component of exactly 0 counts as positive, so a symbol on
an axis does not move one quadrant per quarter turn. For example, (40, 0) is
in quadrant 0 and, turned by a half turn, (-40, 0) is in quadrant 1, not 2.
The turn of such a symbol can therefore not be derived from its quadrant
before the slip correction, and the design sorts every known symbol under
each of the four corrections it may meet.

The check of a pilot slot is the result of its pilot. A training slot is
good when at least 28 of its 32 symbols are good, a turn e when at least 28
are turns e, and bad otherwise. A slot with a known symbol in a suspect beat
has no check, and neither has a slot that began before ``frm_sync`` rose.
A slot without a check counts as failed for the release, but it is never a
hard failure (see below), so a dropout or a clipping burst over the training
word does not make the unit misaligned.

The threshold T sets how often a payload symbol that has moved into a known
position passes by chance. Without it a 64QAM symbol passes one time in 4;
with it one time in 16. A full decision (T = 6D) would pass one time in 64,
but at the SNR of the accuracy target it also fails 7 % of the true pilots,
while T = 4D fails 5e-8 of them. For 16QAM a full decision fails 5 % of the
true pilots, so T is 0 and the pass rate is one in 4. For QPSK the quadrant
is all there is, and 4 % of the true pilots fail at that SNR.

Slip correction
---------------

A slip shows as turns. Each output polarization keeps a pending suspect s,
0 when there is none, and takes its checks in slot order (two per beat at
P = 64, so the second sees the first's result):

==================  =========================  ================================
Pending             Check of slot k            Action
==================  =========================  ================================
none                turn e (blind beat)        suspect s = e at slot k_s = k
s at slot k - 1     turn e = s                 confirmed slip, no suspect left
s at slot k - 1     no check                   s is dropped
s at slot k - 1     anything else              s is a hard failure, then slot
                                               k is taken as if nothing were
                                               pending
==================  =========================  ================================

A confirmed slip of turn s found on output polarization o is corrected in
three ways:

1. Every symbol of the polarization from slot k_s on is turned by -π/2
   times s, in the output domain. The turn is applied at the output of the
   hold delay line, so it reaches back to slot k_s.
2. Every slot from the last good check before the confirmation up to slot
   k_s is erased, which covers the symbols from the last good known symbol
   to the confirming one. Without dropouts these are slots k_s - 1 and
   k_s.
3. The CPR output p that feeds polarization o gets the request
   t = s, or t = -s mod 4 when output p is conjugated, because conjugation
   turns the output the other way. The CPR adds t to its quadrant carry, so
   that its symbols and its residual phase go back to where they were
   before the slip. When the request leaves is given under Slip requests.

``frm_slip`` then counts the slip on bit o. Both checks of a confirmed slip
still count as failed in the release window below, so a slip always erases
the symbols whose window holds it.

To keep the correction and the CPR's own fix from adding up, the FRM keeps
its correction per CPR output p and in the CPR's terms, never per output
polarization. The CPR turns its own output p, so a correction kept per
polarization would land on the wrong CPR output when the swap changes at the
next sync, and would turn the wrong way when the conjugation does. R_p
(mod 4) is the sum of the turns t of the slips confirmed on the polarization
that output p feeds, and the CPR tags every beat with the sum A_p of the
turns it has applied. A blind symbol of CPR output p in slot j is turned by
-π/2 times rot_p + R_p(j) - A_p before it is conjugated, where R_p(j) sums
the confirmed slips with k_s <= j and A_p is the tag of the symbol's own
beat. The check of slot j uses only the slips confirmed before slot j.

Within one sync the swap and the conjugation never change, so the design
keeps the same correction per output polarization o as R_p, or -R_p when
output p is conjugated, and negates the tag alike. The hold output turns the
symbol of the output stage (already turned by rot_p and conjugated) by that
correction less that tag. A part at -512 that the two turns negate twice
therefore leaves as -511, where one turn by the sum would have kept it. It maps R_p into that form
again each time the checks start.

When the checks start after ``frm_sync`` rises, R_p starts from S_p, the sum
of the turns of the requests that have left for output p. The rotation found
at the new sync is measured on symbols that the CPR has turned by exactly
those, since a sync takes at least one superframe and A_p = S_p by then. A
turn that was confirmed but never requested is dropped with its request. If
the state machine of output p stayed in SYNC through the loss, it keeps its
old rotation, and a dropped turn that was a real slip then shows again at
the first checks of the new sync, where it is confirmed and corrected. Like A_p, S_p is cleared
only by reset and ``acq_restart``.

For example, take a slip of turn 1 on CPR output 0 while it feeds X. Its
request leaves, so S_0 = A_0 = 1 from then on. If the next sync finds output
0 feeding a conjugated Y and output 1 feeding X, R_0 starts from 1, so
R_0 - A_0 = 0 and neither output is turned for the old slip. A correction
kept for X would have turned output 1, which never slipped, by a quarter
turn.

While a polarization is flagged misaligned (see below), slips are still
confirmed and corrected in the FRM's own output, so that a polarization whose
phase search has slipped meets its next training word turned back and can
clear the flag. They are not counted on ``frm_slip``, and their requests
wait until the polarization is trusted again (see Slip requests), so the
turns that a truly misaligned stream confirms by chance never reach the CPR
or its residual phase. A suspect whose next known symbol
is in a suspect beat is dropped, and no correction is made for it. If the
turn persists, the next two checks confirm it, and the erasure of item 2
then reaches back to the last good check, over the dropout. If it does not,
the failed checks keep the slots around it erased through the release
rule.

Note that a slip which the phase search undoes before the next known symbol
is never seen, because the checks only look at known symbols. Its symbols
leave unerased and a quadrant off, so the CPR must not slip and slip back
within 32 symbols.

Release and misalignment
------------------------

While ``frm_sync`` is 1, symbol erasure comes from the release rule. The
symbols of slot j (its known symbols and its payload) leave unerased only
when, among the checks of slots j + 1 to j + W, at most F have failed. A
check has failed unless it is good. W and F depend on the modulation, and a
``cfg_mod`` of 3 is checked as QPSK:

==========  ===  ===  ========================  ==========================
Modulation  W    F    Misaligned released       True pilots erased
==========  ===  ===  ========================  ==========================
QPSK        40   8    4.5e-13                   2.1e-5 per slot
16QAM       20   0    4^-20 = 9.1e-13           1.4e-7 per slot
64QAM       10   0    16^-10 = 9.1e-13          4.7e-7 per slot
==========  ===  ===  ========================  ==========================

On an aligned stream in LOCKED a slot is erased only by this rule, a
suspect beat or a winner-jump flag.

The third column is the chance that a slot of a misaligned stream is
released, with payload symbols passing one check in 4, 4 and 16. The fourth
is the chance that a slot of an aligned stream is erased at the SNR of the
accuracy target, from the noise figures of the checks above. For QPSK a rule
of 20 good checks in a row would erase more than half of the slots there, so
QPSK allows 8 failures in 40.

In every slot the unit also erases a symbol when its beat is suspect, and
when the polarization is misaligned. It becomes misaligned when a training
slot is bad (the absolute check of the training word), or when the window of
slots j + 1 to j + W holds more than F hard failures, which are the bad
checks and the suspects that a later check left unconfirmed. It stays misaligned until
both training slots of a superframe are good while the window holds at most
F hard failures. The setting conditions are taken first, so a good training
word does not clear the flag when the window still holds too many hard
failures. Slot j is erased as
misaligned when the polarization is misaligned after the check of slot
j + W. The release of slot j, its slip erasure and its correction R_p(j) are
all taken at that check, so one decision per slot travels to the hold
output.

Until the flag is set, a misaligned stream can confirm slips by chance,
because two payload symbols in known positions give the same turn one time
in 4 for QPSK and 16QAM, and less often for 64QAM. With QPSK up to 8 hard
failures pass before the flag is set, so a few false slips can be counted
on ``frm_slip``, and a polarization that has released slots before sends
their requests to the CPR. Their symbols are erased like every other symbol
of the misaligned stream.

The window starts empty when ``frm_sync`` rises. A slot with no check yet,
including one that began before sync, counts as failed for the release but
not for misalignment, so no slot is released on fewer than W checks and the
unit does not start misaligned. Slots before sync are decided by the same
rule, although their beats are erased by the output stage anyway. The
window, the pending suspect and the misaligned flag restart when
``frm_sync`` falls. The checks run in FRAME and EQ_DD as well,
so the window is full when the sequencer reaches LOCKED, the only state
whose LLRs are not erased. At the SNR of the accuracy target a QPSK
training slot is bad by noise in 8e-3 of the superframes, which are then
erased from there to the next training word.

Winner jumps
------------

The checks see a slip only at the known symbols, so a slip that the CPR's
phase search undoes between two pilots passes them. The CPR flags the large
steps of its winner that begin and end such an excursion (CPR chapter,
Winner-jump flag), and the flag travels with its symbol through the output
stage. A slot that holds a flagged symbol is erased, and so is the slot after
it, which covers an excursion that starts in one slot and returns in the
next. A longer one meets a pilot and is left to the checks.

The erasure is part of the slot decision. The decision of slot j, taken at
the check of slot j + W, also erases when slot j or slot j - 1 holds a flag.
Each output polarization gathers the flags of a slot over its beats (an OR of
the slot's lanes) and keeps them for the last W + 1 slots, beside the slip
erasures. A slot that began before ``frm_sync`` rose counts only the flags of
its beats in sync, and the slot before the first one of a sync counts as
unflagged. A flag is not a failed check, so it never erases more than its two
slots, never confirms a slip and never makes a polarization misaligned. For
example, at W = 20 a flag on superframe symbol 1,311 of X (slot 40) erases X
symbols 1,280 to 1,343, and the release rule decides the other slots as
before. With CHECKS = 0 the flags are ignored.

Hold delay line
---------------

The release of slot j waits for the check of slot j + W, whose last known
symbol, for a training slot, lies up to 32W + 31 symbols later. With the
largest W, 40, the hold is H = ceil(1311/P) valid beats: 21 at P = 64, 164
at P = 8 and 328 at P = 4. The output of aligned beat m leaves with aligned
beat m + H, whatever the modulation, so the latency is the same in every
mode. With the checks built in, an input beat at clock t releases the output
of the beat H valid beats before it at clock t+21. The read waits 8 clocks
after the releasing beat has been aligned, which is the time the checks take
to write the decision of that beat's own slot.

The hold sits behind the one-read one-write RAM wrapper with
2^ceil(log2(H+9)) entries, so that the 8 beats written during the wait never
reach the entry being read. Each entry holds one aligned beat: the 2P
symbols, their erase, known, reference, mode and turn-tag bits, the
superframe beat number, the sync bit and the start flag. The decisions sit
in a table of 256 slots (two banks at P = 64, where a beat holds two slots),
also behind the wrapper. The beat number of the read entry is predicted from
the releasing beat, which holds while the frame stays in sync. A beat whose
stored number differs, that was aligned out of sync, or whose releasing beat
is out of sync belongs to no slot of the sync in force, so it is erased and
leaves without the slip correction, as the output stage stored it.

The stored number alone does not mark a beat aligned out of sync, because
the output stage numbers such a beat as if both offsets were 0. When the
next sync finds both offsets below P, that is the number predicted for it.
For example, at P = 8 with offsets 2 and 0, the beat aligned out of sync
when input beat 500 arrives is numbered 499, and so is the read that input
beat 500 + H predicts once the frame is in sync. Without the sync bit the
hold would turn it by a decision of the new sync, which was never made for
its symbols.

Check timing
------------

A slot is checked with the aligned beat that holds its last symbol, 32k+31,
so at P < 32 a pilot slot is checked with the last of its 32/P beats. When
that aligned beat leaves the output stage in clock a (a = t+11 for the
input beat presented at clock t), the slot's check acts in clock a+6: a
confirmation shows on ``frm_slip`` in clock a+7 and its request leaves on
``m_slip_valid`` in clock a+9 at the earliest. The slot decision is written
to the table in clock a+7, so the hold reads it in clock a+8. At P = 64 the
two slots of a beat are checked in the same clock in slot order, the second
seeing the result and any confirmed slip of the first. A confirmation leaves
no suspect behind, so a polarization confirms at most one slip per clock and
the two bits of ``frm_slip`` count every confirmation.

Slip requests
-------------

A confirmed slip raises a request for its CPR output one clock after the
confirmation. A request leaves only while the output polarization that its
CPR output feeds is trusted, that is when the polarization has released a
slot since its checks last started and is not misaligned. A slot counts as
released when its decision does not erase it, which includes the slots
that began before sync. Both flags are read from the check registers of
the clock before, so a request leaves on ``m_slip_valid`` two clocks after
the confirmation at the earliest, and one request leaves per clock. When both
CPR outputs have a request ready, they take turns, starting with output 0. A
second confirmation for an output whose request has not left yet is added to
it modulo 4, because the CPR and the tags only need the sum of the turns.

A request that is not trusted waits. When the checks restart, because an
aligned beat out of sync reaches them, every waiting request is dropped, and
its turns never enter S_p. The restart acts in clock a+6 of that beat, like a
check, so the last request can leave in clock a+7 and the waiting ones are
gone from clock a+8. Reset and ``acq_restart`` drop waiting requests and
clear S_p.
