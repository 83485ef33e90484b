Butterfly equalizer (dvk_meq)
=============================

The MEQ is a 2x2 butterfly of four 15-tap complex FIR filters at two samples
per symbol. Each beat it turns the 2P input samples of each polarization into
P output symbols per polarization, using taps that the MUP loads as one set.
Every output lane is its own module (``dvk_meq_lane``), which forms its 120
real products with one multiply each and reduces them with a pipelined
carry-save tree (``dvk_meq_tree``) and a single carry-propagate add. The MEQ
also hands the MUP the input samples of the gradient lanes, so that both units
see exactly the same window.

Ports
-----

==================  ===  =====================================================
Port                Dir  Meaning
==================  ===  =====================================================
s_pair_*            in   two samples per symbol from the RSM, suspect bit
s_tap_valid         in   load the tap set and window offset below
s_tap_data          in   60 complex taps of 12 bits, index ``filter*15 + tap``
s_tap_offset        in   window offset in symbols, signed, -2 to +2
m_sym_*             out  P symbols per polarization, beat number, suspect bit
m_win_valid         out  always equal to ``m_sym_valid``
m_win_data          out  gradient-lane input window, see below
m_win_beat          out  always equal to ``m_sym_beat``
m_win_offset        out  window offset the beat was filtered with, -2 to +2
==================  ===  =====================================================

Filters 0 to 3 are XX (X out from X in), XY (X out from Y in), YX and YY.
Every tap word packs ``{Q, I}``, each part 12-bit signed with 1.0 = 512, so
a tap reaches -4.0 to +3.998. The equalizer needs a gain of about two (input
RMS 64, constellation scale about 128 per dimension), which a centre tap of
1024 gives, and the range leaves a factor of two of margin on every tap.

Filter
------

Let x_q(j) be input sample j of polarization q, counted from sample 0 of the
current beat, so negative j reach back into the history. With the window
offset o of the beat, the window element e of polarization q is

.. math::

    w_q(e) = x_q(e + 2o - 19), \qquad e = 0 \ldots \max(2P + 12,\ 2S + 13)

and output lane n (0 to P-1) of polarization p is

.. math::

    a_p(n) = \sum_{k=0}^{14} h_{2p}(k)\, w_X(2n + k) + h_{2p+1}(k)\, w_Y(2n + k)

with complex integer products. The real and imaginary sums are exact (they fit
28 bits). Each is rounded half up by 9 bits and saturated to 10 bits
(``dvk_rnd_sat``), that is y = min(511, max(-512, floor((a + 256) / 512))).

Tap 7 reads element 2n + 7, which is sample 2n - 12 + 2o, the on-time sample
of input symbol n - 6 + o of the same beat. So with the centre-spike taps the output is
the input symbol six symbols earlier, scaled by two, and a positive offset
moves the window later.

The offset is clamped to -2..+2 (codes -4 and -3 act as -2, +3 as +2). The
MUP changes it only together with a shift of every tap by two positions, so
the outputs keep their values across the change, apart from the part that
came from the two taps shifted out.

History
-------

The MEQ keeps the last 23 input samples of each polarization, because the
oldest element it can read is x(-23). After reset or ``acq_restart`` the history is
invalid, and the first H valid input beats only fill it and produce no output,
with H = ceil(23 / 2P):

=====  ===  ===  ===  ===  ===
P      4    8    16   32   64
=====  ===  ===  ===  ===  ===
H      3    2    1    1    1
=====  ===  ===  ===  ===  ===

From the (H+1)-th valid input beat on, every valid input beat gives one valid
output beat. The history content itself is not cleared, only its valid bit.

Beat number and suspect bit
---------------------------

The beat number counts valid output beats modulo 8192/P, and the first valid
output after reset or ``acq_restart`` is beat 0. The upper bits of the 13-bit
field are zero.

The suspect bit of an output beat is the OR of ``s_pair_suspect`` over its own
input beat and the H valid input beats before it, which is the whole window
(the oldest sample used lies in the H-th earlier beat at most). Suspect bits
of beats before a reset or ``acq_restart`` are never used.

Taps
----

A tap set and offset presented with ``s_tap_valid`` at clock u apply to every
input beat presented on ``s_pair`` at clock u or later, so a set always changes
between beats. The beat presented at clock u enters the multipliers at clock
u + 1, which is also the first clock in which the new taps are multiplied.
The tap register is reset to zero (all taps zero, offset zero), and the MUP
loads its initial set in the clock after its own reset ends.

Window export
-------------

``m_win_data`` carries, for each polarization, the window elements w(0) to
w(2S+13) of the output beat, index ``pol*(2S+14) + e``, with S = min(P, 16).
Gradient lane n uses elements 2n to 2n+14, and the last element is carried
only to fill the word. The window is the one the filter used, offset included,
and it leaves the MEQ in the same clock as the output symbols of that beat.
``m_win_offset`` carries the clamped offset of the beat, so that the MUP can
tell which gradients belong to taps from before a shift.

Latency
-------

An input beat presented at clock t is registered into the window at the end of
clock t and enters the multipliers at clock t + 1. Its output leaves at clock
t + 7, so the unit latency is 7 clocks and the multiplier-to-output figure used
in the equalizer loop is 6 clocks, for every P.

=====  ======================================================================
Clock  Stage
=====  ======================================================================
t      offset select and history, window register
t+1    120 multiplies per lane, 10x12 and 10x13 bits (the tap register holds
       the negated imaginary part of each tap)
t+2    carry-save levels 1 to 3 (60 terms to 18)
t+3    carry-save levels 4 to 6 (18 to 6)
t+4    carry-save levels 7 to 9 (6 to 2)
t+5    carry-propagate add, 28 bits
t+6    round and saturate, output register
t+7    ``m_sym`` and ``m_win`` at the port
=====  ======================================================================

Each 3:2 level is one full-adder delay, so three levels per stage leave ample
slack at 600 MHz. The tap register feeds 2P lanes and is not replicated in
this release. At P=64 synthesis has to buffer that fanout within the tap-load
cycle.

Reset and restart
-----------------

Reset and ``acq_restart`` clear every pipeline valid bit, the history-valid
count, the suspect history and the beat counter, so no beat in flight leaves
after either. A beat presented in the clock of ``acq_restart`` is ignored, and
the next H valid beats refill the history. Reset alone also clears the tap
register.
