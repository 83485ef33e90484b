Demapper and LLR output (dvk_dmp)
=================================

The DMP turns each aligned symbol from the FRM into six 5-bit max-log LLRs
and sends them out on AXI4-Stream. Each dimension (I and Q) is demapped on
its own. The LLRs are scaled by the reciprocal of a noise variance that the
DMP measures on the known symbols of every superframe, so the FEC sees LLRs
in natural units. Bits that a clipped outer point could have flipped are held
to a small magnitude, because clipping moves points much further than the
noise. A polarization's symbols leave erased until its variance has been
measured since the frame was last found. The same measurement feeds the SNR
monitor.

Ports
-----

==================  =====  ===================================================
Port                Dir    Meaning
==================  =====  ===================================================
``cfg_mod``         in     Modulation (0 QPSK, 1 16QAM, 2 64QAM)
``force_erase``     in     Erase every symbol of the beat sampled with it
``frm_sync``        in     Frame sync from the FRM
``s_frm_*``         in     Frame stream from the FRM (see the FRM chapter)
``m_axis_tvalid``   out    High on every beat that carries LLRs
``m_axis_tdata``    out    60P bits of LLRs
``m_axis_tuser``    out    Frame start and 2P erasure flags
``mon_valid``       out    One-clock pulse per superframe, monitors updated
``sig_pow``         out    Signal power per polarization, X in the low half
``noise_var``       out    Noise variance per polarization, X in the low half
``mon_sig_pow``     out    Signal power of the SNR monitor, X in the low half
``mon_noise_var``   out    Noise variance of the SNR monitor, X in the low half
==================  =====  ===================================================

Symbol ``idx = pol*P + lane`` sits at ``m_axis_tdata[idx*30 +: 30]`` and
its LLR slot s at ``[idx*30 + 5*s +: 5]``. ``m_axis_tuser[0]`` is the frame
start, ``[1+k]`` the X erasure of lane k and ``[1+P+k]`` the Y erasure of
lane k. There is no TREADY. TVALID is low on idle beats and while the unit
is in reset.

LLR computation
---------------

For one dimension with m bits, grid step D and received coordinate y (the
10-bit I or Q), the exact max-log metric of label bit b is::

    t_b = (min over points x with bit b = 1 of (y - x)^2
           - min over points x with bit b = 0 of (y - x)^2) / (2D)

which is always an integer and positive for bit 0. In hardware t_b is found
from a = |y| and the region ``R = min(a / 2D, 2^(m-1) - 1)`` (found by
comparing a with 2D, 4D and 6D). Within a region every t_b is linear in a:

==========  ======  ==============  ==============  ==============
Modulation  Region  Bit 0           Bit 1           Bit 2
==========  ======  ==============  ==============  ==============
QPSK        0       -2a
16QAM       0       -2a             2a - 4D
16QAM       1       -4a + 4D        2a - 4D
64QAM       0       -2a             4a - 12D        -2a + 4D
64QAM       1       -4a + 4D        2a - 8D         -2a + 4D
64QAM       2       -6a + 12D       2a - 8D         2a - 12D
64QAM       3       -8a + 24D       4a - 20D        2a - 12D
==========  ======  ==============  ==============  ==============

Bit 0 is the most significant bit of the dimension. Its value from the table
is negated when y is negative. The other bits depend on a alone.

The LLR is then::

    LLR_b = rnd_sat(t_b · scale_p, 14, 5)

where scale_p is the 16-bit unsigned scale of the symbol's polarization (14
fraction bits, so it stands for D/σ² with σ² the noise variance per
dimension) and rnd_sat adds 2^13, shifts right arithmetically by 14 and
saturates to -15 ... +15. A result of 0 becomes +1, or -1 when t_b · scale_p
is negative. We keep 0 for erased symbols because the FEC reads it as a bit
with no information, and an unerased bit whose metric is small still has the
sign that a hard decision on the symbol would give, right more often than
not. A t_b of exactly 0 (y on a region boundary) gives +1. The I bits go to
slots 0 to m-1 and the Q bits to slots m to 2m-1, and the other slots are 0.

On a Gaussian channel an unerased bit with LLR L that is not capped (see
Compressed points) is wrong with probability about 1/(1 + e^|L|), and at ±15
never more often than that. A capped bit there is wrong less often than its
LLR of ±7 says, because the cap only lowers LLRs that were larger. Clipping
is not Gaussian, and the cap keeps the compression it can reach from putting
wrong bits at ±15.

A symbol is erased when its ``s_frm_erase`` bit is set, when ``force_erase``
is high in the clock its beat is sampled, when its polarization has no
measured scale (see Noise variance and scale), or when its beat is in flight
at a restart (see Timing). An erased symbol has all six
slots 0 and its TUSER erasure bit set. A ``cfg_mod`` of 3 is demapped as QPSK. In
the build with ``QAM64_EN`` = 0 the 64QAM tables are left out and a
``cfg_mod`` of 2 is demapped as 16QAM.

Compressed points
~~~~~~~~~~~~~~~~~

The ADC clips the signal peaks, and after dispersion compensation and the
equalizer a clipped outer point arrives pulled towards the centre by many
times the noise. The training word suffers most, because its 64 corners in a
row raise the sample peaks. A 64QAM corner pulled in by more than D crosses
the boundary at 6D, and pulled in by about 2D or more (3 dB above the SNR of
the BER target) its last bit would leave at ±15 with the wrong sign, scaled
by the noise variance of the superframe. So we hold the LLR of a bit to
at most ``L_CAP`` = 7 in magnitude whenever a point of a higher level,
compressed by no more than a reach R, could have landed on y.

With a = |y|, bit b (never bit 0) is capped when one of its boundaries e
lies above a and the level just beyond it is within R::

    a < e  and  e + D - a <= R

==========  ===  ==========
Modulation  Bit  Boundaries
==========  ===  ==========
16QAM       1    2D
64QAM       1    4D
64QAM       2    2D, 6D
==========  ===  ==========

A capped bit whose LLR is above 7 or below -7 leaves as +7 or -7. The sign
never changes, so hard decisions and the bit error rate are the same as
without the cap. Bit 0 and QPSK are never capped, because a point would
have to lose more than its whole amplitude to flip them. ``L_CAP`` = 7
stands for an error rate of about 1e-3 (1/(1 + e^7)), which the FEC treats
as a weak bit.

A known symbol is a corner, so its shortfall is its own compression and every
boundary above a is in reach. Its R is the largest possible, 510, which caps
every bit with a boundary between the point and its corner. This covers the
training word and the pilots. Every other symbol uses the larger of two
reaches of its polarization. R_p = 2·c_max is taken with the noise variance
on the beat with index 32, where c_max is the largest compression of the
counted known symbols of the last closed measurement (see Noise variance and
scale). The open reach R_o = 2·c_open, where c_open is the largest
compression of the counted known symbols of the measurement still open, grows
from the frame start on. A beat sees in it every beat before it (see Timing),
so a clipping burst over the training word already covers the payload right
behind it at every P. This matters most for the beats below index 32, because
their R_p comes from the superframe two back. The factor of two leaves room
for payload that is compressed more than the known symbols around it.

For example, with 64QAM (D = 28, corner 196) and c_max = 60, R_p is 120. A
payload coordinate at a = 150 is decided as level 5, and level 7 lies 46
above it, so bit 2 is capped. At a = 60 the nearest level beyond a bit 2
boundary is again level 7, 136 away, so bit 2 keeps its LLR, but bit 1 is
capped because level 5 beyond its boundary at 4D is 80 away.

In a second example, take 64QAM 3 dB above the BER target (σ² of about 118) after
clean superframes, so R_p is about 66. A burst over the training word pulls
its corners and the payload corner behind it in by 90 LSB. The training word
makes R_o at least 180, so the payload point at a = 106, decided as level 3,
has bit 2 capped (level 7 beyond 6D is 90 away) and leaves it at -7, not
at -15.

Without clipping, c_max is the noise maximum of the known symbols (about 3σ),
so the cap also lowers payload bits near a boundary to ±7 when nothing is
compressed. Their signs, and so the hard decisions, are unchanged.

The cap covers compression only. A payload point compressed by more than
both reaches, or a point pushed outwards past a boundary (the dispersion
compensation spreads a clipped sample over its neighbours with either sign),
can still leave at ±15 with the wrong sign. So can a payload point whose
compression only the known symbols of its own beat show, because they join
R_o from the next beat on.

Noise variance and scale
------------------------

A symbol is **counted** when it is valid, known and not erased by the FRM.
The DMP's own erasures (``force_erase`` and the rule for an unmeasured
scale below) do not stop counting. They could not, because the first
measure has to be made on symbols that the DMP still erases. With its
known-symbol checks built in, the FRM
also erases the known symbols around a failed check and every symbol of a
misaligned frame, so payload symbols that have moved into pilot positions
never enter the variance. For a counted symbol r with reference point
c = (±A, ±A) from ``s_frm_ref``, the DMP sums |r - c|^2 and |r|^2 per
polarization and counts the symbols. The sums are 32 bits and the count 16
bits, all saturating, which a superframe (at most 318 known symbols) never
reaches. Beside them it keeps the largest compression c_max of a counted
symbol, the larger of A - r_I·sgn(c_I) and A - r_Q·sgn(c_Q), floored at 0
and saturated to 255. The running value c_open of the open measurement goes
to the cap as it grows (see Timing).

The frame-start beat closes a measurement. Its own symbols belong to the
next measurement. With the closed sums E (errors) and S (power) and count n,
when n is at least 64:

* The count is normalized: e_n = floor(log2 n), and its index is the 7 bits
  below the leading one, left-aligned and padded with zeros. R_n is the
  table entry at that index.
* Each sum X (E or S) is reduced to 16 bits: k = max(0, floor(log2 X) - 15)
  and M = X >> k (k = 0 when X is 0).
* The per-dimension mean is floor(M · R_n / 2^(13 + e_n - k)), saturated to
  65535. The noise variance v is this mean for E, with 0 replaced by 1, and
  the signal power is the mean for S.
* The scale is found from v the same way: e_v = floor(log2 v), the index is
  the 7 bits below the leading one of v, R_v is the table entry, and
  scale = min(65535, floor(4 · D · R_v / 2^e_v)).
* The reach R_p is twice the closed c_max, 9 bits.

The reciprocal table has 128 entries of 12 bits, entry
i = round(2^20 / (257 + 2i)), the reciprocal of the centre of the index
interval. It is generated by ``syn/tables/dvk_dmp_recip_rom.py``.

When n is below 64 the previous variance, signal power, scale and reach are
kept.
This keeps a dropout from spoiling the next superframe. The FRM erases every
symbol of a suspect beat, so the pilots of a dropout are not counted, and
without them a dropout of 10 beats at P=64 would add 20 pilots with an error
power of about 98 D^2 to a 64QAM variance of about 0.6 D^2 and make the next
superframe's LLRs 14 times too small.

The new values take effect on the beat with index 32 after the frame-start
beat (the start beat is index 0, counting valid beats) and stay until the
next update. From that beat on the LLRs use the new scale, and ``mon_valid``
pulses with the new ``sig_pow`` and ``noise_var`` when that beat leaves the
unit, whether or not the values changed. Both ports change only in the clock
of that pulse, because the CPR reads them in every clock (CPR chapter,
Scale normalization). The measurement is finished 16 +
log2(P) clocks after the frame-start beat is presented, well before the
index-32 beat reaches the scale multiplier.

After reset, and until the first update, the variance reads 1024, the signal
power 0, the scale is 16·D (the value for σ² = 1024) and the reach is 0. The
sums, count and compression start from zero.

Measured scale
~~~~~~~~~~~~~~

From LOCKED on, every unerased symbol is scaled with a noise variance that
was measured on its own polarization's counted symbols since ``frm_sync``
last rose. Symbols of a polarization whose scale is not yet measured in
this sense leave erased. The variance, signal power and scale are still
taken at every update as described above, so ``noise_var`` and ``sig_pow``
do not depend on this rule.

Each polarization p has a flag M_p (scale measured) and the rule is applied
in the order of the beats presented at the DMP's inputs. In every clock the
beat presented in that clock (if any) is counted and takes its update first,
and then ``frm_sync`` of the same clock is applied:

* The open sums of p are **mixed** when they received a counted symbol and
  then, in the same or a later clock, ``frm_sync`` was low. Sums that
  received no counted symbol before ``frm_sync`` went low stay clean, so a
  loss of sync before the first counted symbol costs nothing. Reset and
  ``acq_restart`` leave empty sums that are not mixed. A counted symbol of a
  beat that the framer's hold still delivers after ``acq_restart`` mixes
  them, which only delays M_p by a superframe.
* The frame-start beat closes the sums. The closed result is **clean** when
  its sums were not mixed and n is at least 64.
* The update on the beat with index 32 sets M_p when its result is clean
  and ``frm_sync`` was high in every clock from that of the frame-start beat
  to that of the index-32 beat. Otherwise M_p keeps its value.
* M_p is cleared in every clock in which ``frm_sync`` is low, by reset and
  by ``acq_restart``.
* A symbol of p is erased when M_p is 0 after the clock in which its beat
  was presented. So the beat that takes a clean update already leaves with
  the new scale unerased, and a beat presented in a clock with ``frm_sync``
  low leaves erased.

M_0 and M_1 are separate, so a polarization whose known symbols are still
erased by the FRM does not hold back the other.

Every fall-back from LOCKED, to FRAME on a frame loss or to an earlier state,
takes ``frm_sync`` low until the FRM has found the frame again on two
training words, and ``acq_restart`` clears M_p as well. The first LLRs released after
a relock or an ACQ_START are therefore always scaled with a variance of the
new sync. For example, when the frame is lost in LOCKED, the sums open at
the loss hold symbols of the old sync. They are closed at the first frame
start after the new sync and their result is taken, but it does not set
M_p, and the symbols stay erased until the update of the next superframe
with 64 counted symbols.

In practice the first clean update comes about one superframe after the
sequencer enters LOCKED, because the FRM releases the known symbols of a
slot only after its checks of the following slots, and the symbols of that
superframe leave erased.

Monitors
--------

Both pairs of monitor words are per-dimension powers in LSB^2 of the 10-bit
symbol words, 16 bits unsigned and saturated: the noise variance is the mean
squared error of the known symbols against their reference corner divided by
two, and the signal power is their mean power divided by two. Because the
known symbols are corner points, the signal power is about A^2 + the noise
variance.

``sig_pow`` and ``noise_var`` are the values that scale the LLRs, measured on
the counted symbols as above. ``mon_sig_pow`` and ``mon_noise_var`` feed the
control unit's SNR monitor and are measured the same way on every valid known
symbol, whether the FRM has erased it or not. The FRM releases a slot only
after W good checks of the slots that follow it, so in the first superframes
after sync most known symbols are still erased, and the counted measure keeps
its reset values (signal power 0, no SNR) until after the sequencer has
reached LOCKED. The monitor's measure of the first superframe after sync is
ready long before. It has its own sums, count, means and 64-symbol minimum
but no reach, and it takes effect on the same beat with index 32 and leaves with the same
``mon_valid`` pulse. Its reset and ``acq_restart`` values are those of the
counted measure (variance 1024, signal power 0).

Unlike ``sig_pow`` and ``noise_var``, the two monitor words do not wait for
the pulse. They change in the clock in which the index-32 beat reads its
scale, three clocks before that beat leaves with ``mon_valid``, and only when
the monitor's count reached 64, so a reader must sample them with
``mon_valid``, as the control unit does.

The price is that the monitor also measures the known symbols that the FRM
erased because they were in a suspect beat, misaligned or slipped, so a
dropout or a slip lowers the SNR reading of its superframe. The LLR scale
never sees them. The control chapter turns the monitor words into Es/N0 with
the amplitude fitted from the two words (Monitors, SNR).

Timing
------

An input beat at clock t leaves on the AXI4-Stream at clock t+8. The stages
are the input register, absolute value, region, slope product, line sum,
scale multiply, round and saturate, and erase and pack. The scale multiply
of a beat presented at clock t reads the scale at clock t+5, and the reach
compare beside it reads R_p in the same clock, so a beat's scale and R_p
always come from the same update. The compare of a beat presented at clock t
sees in R_o exactly the counted known symbols of the beats presented before
clock t, back to and including the last frame-start beat among them, at
every P. A frame-start beat sees the measurement that it closes. After a
restart at clock c, R_o holds only beats presented at clock c or later. The
cap acts in the round and saturate stage.

The measurement path goes from the input register through the error, the
squares, their sum, a tree of log2(P) levels over the lanes, the
accumulators and ten stages of reciprocal arithmetic. The compression has a
shorter path, so that R_o can keep up with the compares. The shortfall of
every I and Q word is formed and clamped in one stage, a maximum tree over
the 2P words has a register after every two levels, and the running maximum
takes a beat in the fourth clock after the input register. At P=64 the last
tree level and the running maximum share that clock, and below P=32 the
tree's result is delayed to it. The same result, delayed further, goes to
the accumulator of c_max.

Reset clears the valid bits, the accumulators, the monitors, the variance,
the reach and the flags of the measured scale. Pipeline data is not reset.

A pulse on ``acq_restart`` at clock c ends the acquisition, but it does not
drop beats, so the stream still carries one output beat for every input
beat. Every beat presented from clock c-7 to clock c, which is every beat
that leaves after clock c, leaves with all its symbols erased, because its
scale and flags belong to the acquisition that has ended. Its frame-start
bit and its ``mon_valid`` pulse are kept. The restart returns the variance,
signal power, scale and reach to their reset values and drops any unfinished
measurement, so an apply beat among these beats takes nothing, and
``noise_var`` and ``sig_pow`` read the reset values from clock c+1 on, also
at that beat's ``mon_valid``. The new sums contain exactly the counted
symbols of beats presented at clock c or later. A beat presented at clock c
does not start the beat index even when it is a frame start, and it is no
apply beat even with index 32.

For example, with a beat in every clock and a restart in the clock in which
the beat with index 40 is presented, beats 0 to 32 leave as they would
without the restart, and beat 32 takes its update and leaves with it in
clock c. Beats 33 to 40 leave erased. With the restart in the clock of beat
34, beat 32 leaves erased in clock c+6 with ``mon_valid`` and the reset
values of ``noise_var`` and ``sig_pow``.

The flags are applied alongside the scale. The sums' mixed state is kept at
the input register, and ``frm_sync`` is registered with the beat and carried
along the control pipeline to the stage ahead of the scale multiply, where
the update and the clear of M_p act, so the scale and the flag a beat reads
always belong together.
