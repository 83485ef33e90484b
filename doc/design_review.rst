Design review
=============

The plan was reviewed before design work by engineers who had no part in it.
They worked concrete cases through it and reported only faults they could
show. Each finding below was fixed in the plan before the RTL was written,
and the table keeps the failing case, its severity, the fix and the test or
run that covers it. A second reading of the plan and the requirements later
added the cases R-1 to R-4. Where the covering test does not exist yet, the
last column says so.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A dispersion bank without a delay has a centred impulse response. At
       S = 48 and P = 64, the last 48 of the 128 samples kept per beat wrap
       onto the oldest samples of the frame, and the equalizer never
       converges.
     - Serious
     - The bank carries a delay of (N-2P)/2 samples plus a shift that follows
       the spectral offset. The span is defined over the occupied band and
       the group delay is flat outside it.
     - ``cdc_os``: overlap-save against linear convolution at the span limit,
       both signs, at ±Rs/8. It passes at N = 32 and misses its -20 dB limit
       by up to 1.7 dB at N = 128.
   * - DR-2
     - At ±4.8 GHz the band edges move N/16 bins, out of a fixed timing bin
       set. The tone metric becomes noise, the scan picks a random span and
       TIMING times out. The band edge also needs more group delay than the
       overlap holds.
     - Serious
     - A spectral offset tracker on the CDC bins centres the timing detector's
       bins and shifts the bank delay.
     - Offset tracking is covered at unit level by ``cdc_os`` at ±Rs/8.
       ``offset_edge`` (8 symbols, N = 32) and ``offset_edge_n128`` (48
       symbols) acquire at +4.8 GHz and -4.8 GHz with the design equal to the
       model; both fail on the LLR check.
   * - DR-3
     - The pilot-aided phase recovery knew only the pilot positions. With
       swapped or conjugated outputs it compares against the wrong pilots and
       sync is lost in a loop.
     - Serious
     - The FRM sends the CPR a frame timebase per polarization: offset, swap,
       conjugation and in-sync.
     - The CPR unit test drives the timebase with offsets 8 symbols apart,
       swap and each conjugation against the model. At the top level
       ``pilot_aided`` runs QPSK with the CPR outputs swapped and one
       conjugated, equal to the model.
   * - DR-4
     - A power drop late in an FE beat trips only the next beat, and its
       effect spreads back through the CDC, MEQ and CPR windows, leaving 50 to
       117 symbols unerased at full magnitude. A clipping burst over a
       training word raised no flag at all.
     - Serious
     - An in-band suspect bit from the FE, set on the beat before as well and
       held for the loops' settling time, ORed over each unit's window. The
       FRM erases suspect beats.
     - ``fe`` drops the power at every position in a beat. ``dr4`` runs
       eight dropouts covering every symbol position of a beat and a clip
       burst over a training word at the top level and finds no unerased LLR
       wrong at full magnitude. It fails on the payload bit error rate,
       because the LLRs after LOCKED are nearly all 0.
   * - DR-5
     - The gap between the last pilot of a superframe and the first of the
       next is 96 symbols, so a slip at 8170 is confirmed after a one-beat
       delay line has already released symbols a quadrant off.
     - Serious
     - Training symbols are checked as known symbols too, so known symbols
       are never more than 32 apart. The delay line covers the reach-back
       plus the decision latency in whole beats.
     - ``frm_checks`` compares the FRM with ``CHECKS`` = 1 against the
       model clock by clock, with slips next to a pilot and at 8170, and
       finds no unerased symbol off the transmitted frame. ``CHECKS`` is 1 by
       default. At the top level ``slip`` (blind search) still finds a few
       unerased symbols, because the phase search also slips and slips back
       between two pilots, which no known-symbol check can see.
   * - DR-6
     - After a one-symbol shift in LOCKED, pilot positions hold payload
       symbols that pass a quadrant test one time in four, and frame loss
       needs three misses, so misaligned frames leave unerased.
     - Serious
     - The training word is checked absolutely at its expected position and
       pilots by full decision for 16QAM and 64QAM. After a bad known symbol,
       erasure reaches back to the last good one and lasts until K known
       symbols in a row are good.
     - ``frm_checks`` runs a gained and a lost symbol in LOCKED against the
       model clock by clock and finds no unerased symbol off the transmitted
       frame. The top-level ``shift`` test runs it in the assembled chain.
   * - DR-7
     - With a 45-degree polarization state and PDL, the re-seeded second row
       sits a symbol away from the first, so the X and Y words are found a
       lane apart and one frame offset cannot serve both.
     - Serious
     - One frame offset per polarization, supporting ±8 symbols. The re-seed
       reverses about the first row's centroid.
     - ``frm`` checks offsets per polarization up to 8 symbols apart. The
       re-seed is modelled and compared in ``eq`` with 3 dB and 6 dB of PDL
       at 45 degrees. In ``eq_reseed_delay``, with the signal 0.7 symbols
       late, a reversal point from the whole first row left the second row
       one symbol away, so the point now comes from the first row's cross
       filter. The re-seed is on by default and ``pdl45`` runs it at the top
       level.
   * - DR-8
     - By stage count the equalizer loop was 37 clocks, over the 32 required.
     - Serious
     - Carry-save reduction in the MEQ, FOE phasors a beat ahead, gradient
       lanes at the start of the beat. Budget MEQ 7, FOE 3, CPR 11, MUP 11.
     - ``eq_latency`` measures the loop at P=64 and P=8.
   * - DR-9
     - With N = 4P the span at P = 8 is 8 symbols, so dispersion tests could
       only run at P = 64.
     - Serious
     - NFFT is its own parameter. P = 8 with N = 128 carries 56 symbols.
     - ``cdc_os`` runs at P = 8 with N = 128, and the reference model locks
       on the example channel there (``model_lock``). At N = 128 the scan's
       tone metric repeats every 76.8 symbols of span, so the example's 48
       symbols have an alias inside the whole range and ``acq`` with the scan
       misses its budget (``model_scan``, ``acq``).
   * - DR-10
     - The customer's firmware reads the monitors without latching them and
       would read stale values.
     - Minor
     - Every STATUS read also latches the monitor set.
     - ``regs`` checks the latch on a STATUS read. ``fw_customer`` runs the
       sequence as written, reaches LOCKED and reads FO_EST within its
       accuracy, but fails on SNR_EST, because the 64QAM equalizer output
       carries almost no signal after LOCKED.
   * - DR-11
     - Unreset history feeds loop integrators on the first beat after reset,
       so runs from a random initial state and the netlist run from X fail.
     - Minor
     - History-valid bits, with the output held invalid or the history taken
       as zero until filled, as each unit chapter states.
     - ``reset`` at the top level from a random initial state, seeds 1 to 7.
       The netlist run from X is not done.
   * - DR-12
     - An ADC at +1,000 ppm makes the clock 600.6 MHz.
     - Minor
     - The clock is constrained at 1.665 ns.
     - ``make synth`` of slices at 1.665 ns. Layout is not run yet.
   * - DR-13
     - Frame sync takes 257 clocks at P = 64 but 2,056 at P = 8, so timeouts
       set in clocks for P = 64 fail at P = 8.
     - Minor
     - Timeouts scale by 64/P, and their defaults depend on P.
     - ``ctl_unit`` checks the default timeouts at P = 8.
   * - DR-14
     - At P = 64 a flat synthesis of the MEQ or CPR does not fit in memory.
     - Minor
     - Lane-slice modules. Synthesis takes each distinct module once at full
       size and sums the instances.
     - ``make synth`` with ``SYN_SLICE`` at P = 64, N = 256. Some units have
       not been timed yet (see the synthesis notes).
   * - R-1
     - The timing detector adds the X and Y Godard products. With
       differential group delay D the two principal states give a tone of
       2cos(πD/T), which vanishes at D = T/2, so TIMING never locks and the
       dispersion scan finds no peak.
     - Serious
     - The TED accumulates all four polarization products, takes timing from
       half the phase of the 2x2 determinant and uses the root of its
       magnitude as the tone metric.
     - ``ted`` at D = T/2 at N = 32 and N = 128, seed 1 in CI.
   * - R-2
     - After a timing slip in LOCKED, a payload symbol at a pilot position
       matches the expected corner point by chance (1/16 for 16QAM), so
       erasure reaches back only to that false pilot and misaligned symbols
       leave unerased.
     - Serious
     - Symbols are released only after M later known symbols in a row are
       good, with M sized for chance matches, and after misalignment erasure
       lasts until the training word matches again.
     - ``frm_checks`` runs the 16QAM chance-match case against the model
       with ``CHECKS`` = 1, the default.
   * - R-3
     - In pilot-aided QPSK the CPR rotates by the phase of the pilot under
       test, so a payload symbol at a pilot position after a slip passes the
       quadrant check, and about 8,000 symbols leave with wrong LLRs.
     - Serious
     - Each pilot is checked with a phase estimated from other pilots only,
       and the multi-pilot release rule applies to this mode too.
     - The pilot-aided mode is built as the CPR chapter gives it. At the top
       level ``pilot_aided`` gains a symbol in LOCKED in pilot-aided QPSK,
       equal to the model, and leaves no slipped or misaligned symbol
       unerased.
   * - R-4
     - A dropout shorter than the LOS debounce adds its pilots' large errors
       to the superframe's noise variance, so the next superframe's LLRs are
       about 14 times too small for 64QAM.
     - Serious
     - Erased and suspect pilots are left out of both the error sum and its
       count, and the previous variance is kept when too few remain.
     - ``dmp`` with a dropout over pilots.

Decision quality and output scale
---------------------------------

The MUP's decision-aided gain term and decision-quality measure, and the
sequencer's rules on that measure, change the equalizer loop and the
sequencer, so they were reviewed in the same way. The reviewer had the
requirements, the MUP chapter and the control chapter, and worked each case
with a single-gain noise model built from the chapters' definitions, with
perfect phase and no intersymbol interference, so its measures are best
cases. Q-1 and Q-2 were fixed by the defaults. The other findings stand, and
the known issues list them.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Q-1
     - 64QAM at 3 dB margin (21.4 dB). With the first defaults (DQ_ENTER
       0.30 D², 1229) the measure in FRAME is 1195 even without
       implementation loss and about 1321 with 0.5 dB of it, so FRAME never
       advances and 64QAM never locks.
     - Serious
     - DQ_ENTER is 3072 (0.75 D²), above every FRAME figure of the MUP
       chapter's table (largest 2882, 64QAM 6 dB below the SNR of the BER
       target).
     - The reference model locks 16QAM and 64QAM on the example channel at
       P=8, N=128 with the defaults. At the top level ``top_chain``,
       ``min_chain``, ``pilot_aided``, ``slip``, ``shift`` and ``dr4``
       reach LOCKED against the model.
   * - Q-2
     - 16QAM and 64QAM at the SNR of the BER target. A correct output
       measures 1839 (16QAM) and 2015 (64QAM) without loss, above the first
       DQ_COLLAPSE (1843), so LOCKED falls back and FRAME then times out.
     - Serious
     - DQ_COLLAPSE is 3584 (0.875 D²), above every locked figure of the MUP
       chapter's table with 0.2 D² to spare.
     - ``quality`` runs each rule at the top level with the real measure.
       The accuracy sweep at the SNR of the BER target was not run with the
       gate at the top level.
   * - Q-3
     - 16QAM in LOCKED whose gain falls below about 0.63, for example after
       a fast input step. DD-LMS has a second stable point at g = 0.42
       with every symbol on the inner ring. The measure there is 1648 to
       1818, below DQ_COLLAPSE, LOCKED has no timeout, and the framer keeps
       sync, so the LLRs are released.
     - Serious
     - None yet. A measure of the output scale (mean \|y\|² against the
       constellation's) would catch it. Known issue.
     - None.
   * - Q-4
     - The requirement of 1 % on the output scale. With correct decisions
       DD settles at (1 + N0/Es)^-1/2, 0.974 for 16QAM at the SNR of the
       BER target, and the measured LOCKED gain is 0.95 to 0.98 for 64QAM
       at 3 dB margin.
     - Minor
     - None yet. Known issue (MUP chapter, Measured figures).
     - The MUP chapter's table of measured gains.
   * - Q-5
     - The gain term's loop at P=64: a beat's decision arrives 19 clocks
       after it enters the MEQ, the gain register is updated at 26, and the
       first taps that include it are used at 36 (39 through the RDE term),
       beyond the 32 clocks of the tap loop. The chapter gives only the
       28-clock DD figure.
     - Minor
     - None yet. The gain term is a slow scalar loop (a 16-beat time
       constant), and its strength was set to the largest that does not
       ring in the equalizer test, but its latency is not stated.
     - ``eq`` at the MUP chapter's strengths.
   * - Q-6
     - DD_DWELL = 0 or a small TIMEOUT_EQ_DD. The measure restarts at the
       entry into EQ_DD and is valid 64 beats later, so LOCKED comes at the
       earliest about 77 clocks after the entry, and a TIMEOUT_EQ_DD below
       that always times out. The control chapter's example with
       DD_DWELL = 0 is a unit-level case.
     - Minor
     - None yet. Known issue.
     - None.
   * - Q-7
     - The chapter's statement that a random phase or wrong scale measures
       about 0.67 D² holds for 16QAM only: QPSK of random phase measures
       0.40 D², below DQ_COLLAPSE, and 64QAM about 0.96 D².
     - Minor
     - The MUP chapter now gives the defaults' reasons and says which cases
       the fall-back does not catch.
     - None.

Tracking at P = 64 and the slicer's scale
-----------------------------------------

The runs at P = 64 led to two more changes of the plan: a second-order tap
update in RDE and DD, and a gain per polarization at the CPR's input
that holds the slicer at the constellation's scale (CPR chapter, Scale
normalization). One reviewer read the requirements, the revised plan and the
MUP, CPR, DMP, FOE, FRM and verification chapters. Its findings are below.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T-1
     - The revision sized the tap loop on μ alone. With the window's
       eigenvalue near 4 the first-order lag is about 0.04 rad, not 0.16,
       and second-order gains sized on μ would cross over near 2 rad over
       28 beats and go unstable.
     - Serious
     - The gains are sized on μ·λ with λ measured in the model (signal band
       3.0 to 4.03): w_n 10.6 times the rotation per beat at the smallest
       eigenvalue, crossover times delay 0.49 rad at 30 beats (MUP chapter,
       Second-order tracking). The budget's rotation row was measured with
       and without V after the scale normalization, and V stays.
     - ``accuracy_budget`` rows ``fixed`` and ``dgd`` at P = 64 with
       TRACK_EN set and clear (``--eq-ctrl 3``), and
       ``model_track_sweep``, which also checks both sizing rules on the
       eigenvalues it measures.
   * - T-2
     - A power target of Es alone leaves the slicer 3.2 % low for 64QAM
       and 4.0 % for 16QAM, because the known symbols sit at corner power
       and the noise adds its variance. That costs about 0.5 dB, and the
       DMP cannot move an LLR sign.
     - Serious
     - The target is the payload's Es plus the known symbols' share at
       their power plus the DMP's noise variance of that polarization.
     - ``model_scale``: the least-squares gain of the CPR output on the
       transmitted grid in LOCKED, at the SNR of the BER target, P = 64
       and N = 256, within 0.5 % of 1.0 for 16QAM and 64QAM in both
       models. The channel is AWGN alone. On the whole example channel
       the penalty budget at the target's SNR measures 1.0046 for 16QAM
       (floating-point model 1.0054). 64QAM, which collapses on that
       channel even 1 dB above the target's SNR, was not measured there.
   * - T-3
     - With the slicer normalized, an RDE output at gain 0.9 with correct
       decisions measures about 3,600 at the MEQ's scale, above DQ_ENTER and
       DQ_COLLAPSE, so 64QAM never enters EQ_DD.
     - Serious
     - The quality error is taken at the slicer's scale, u - a·y with the
       CPR's gain a of the polarization. The gain estimate stays at the
       MEQ's scale.
     - ``model_dq_figures``: the measure in FRAME and LOCKED on the example
       channel at P = 64 against the DQ_THR defaults, with the equalizer's
       gain in both states. ``eq`` compares the RTL's ``dq_level`` with the
       model in every clock. The top-level quality test was not run with
       the new measure.
   * - T-4
     - A 10-beat dropout below the LOS debounce puts 640 near-zero symbols
       into the power average, so the gain stays 8.8 % high for 4,096
       symbols and the released 64QAM symbols after it rise from 2.0e-2
       to 2.8e-2.
     - Serious
     - Beats with the suspect bit are left out of the average, and the
       gains hold.
     - ``cpr``: single suspect beats and a burst of 33 against the model,
       whose gains follow the chapter's rule in every clock.
       ``model_scale_dropout``: a 10-beat dropout in LOCKED at P = 64. It
       passes for 16QAM (gain 1.0015 after the dropout) and for 64QAM
       (1.0019) since the MUP leaves suspect beats out of its updates
       (T-7) and the CPR's gain moves halfway per block in LOCKED (N-1).
       ``dr4`` runs eight dropouts with 64QAM at the top level
       against the model, but the LLRs after its dropouts are not scored
       on their own.
   * - T-5
     - At P = 8 the same dynamics per symbol need s_V near 16.6, so
       G >> s_V is only 0 or -1 and V never acts. CI would never exercise
       the second-order loop.
     - Serious
     - V carries 8 fraction bits below the tap's LSB and both of its shifts
       round, so s_V is 8 for DD at P = 8.
     - ``model_mup`` at P = 8 and P = 64: DD updates with V against numpy,
       V nonzero after 240 of 248 updates at P = 8, a hold and a TRACK_EN
       gap that clear it, and TRACK_EN low against the first-order update.
       RDE with V, and V's shift and re-seed, are left to ``eq`` (DGD
       with a rotating state, shifts and re-seeds at P = 8 against the
       model), whose stimulus holds TRACK_EN high except for 100 clocks
       of DD in the PDL cases.
   * - T-6
     - The revision's own figures: 5 times the rotation gives 28 dB, not
       30, and a V leak faster than the rotation makes the loop first order
       again.
     - Minor
     - w_n is at least 8 times the rotation per beat, and l_V is 14 at
       P = 64.
     - As T-1.

Convergence flag
----------------

The rules of ``eq_conv`` were changed after the robustness run on the
reference model showed QPSK stuck in EQ_CMA at the SNR of the BER target.
This entry comes from measurements of F on the model's MEQ and MUP in closed
loop, not from a review of the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C-1
     - The CMA thresholds were set for 3 dB above the SNR of the BER target.
       At that SNR itself a converged QPSK output averages F = 3562 (P=8)
       against the threshold 3580, so at P=64 pilot-aided QPSK never left
       EQ_CMA in ``model_robust``, and 16QAM at 1 dB below averaged about
       one standard deviation under its threshold of 5030.
     - Serious
     - The 16QAM and 64QAM CMA thresholds are 5350 and 5750, between a
       converged output at 1 dB below the target and an output that stays
       mixed at 10 dB above it (MUP chapter, Convergence flag). QPSK keeps
       3580, because a mixed QPSK output at high SNR has the F of a
       converged one at 1 dB below the target. It needs a second measure.
       Known issue.
     - ``model_conv``: 16QAM and 64QAM raise the flag in EQ_CMA on
       separated outputs at the target's SNR and 1 dB below, and mixed,
       Gaussian and rotated outputs of every modulation never do, at P=8
       and P=64. ``eq`` (its ``snr`` case) compares the flag with the model
       clock by clock on the same kinds of input. ``model_conv_qpsk``
       fails at 1 dB below at P=8.

Scale normalization and tap tracking, as built
----------------------------------------------

The phase search's input scale, the decision-quality measure at the
slicer's scale and the second-order tap tracking were written down as exact
definitions before their RTL. A reviewer who had only the requirements and
those definitions (with the CPR, MUP, DMP, FRM and control chapters for
context) then worked cases through them. The reviewer's numbers for S-1 and
S-2 come from a short NumPy model of the slicer with linear crosstalk, not
from the project's model.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S-1
     - Proposed single pair DQ_ENTER 4096, DQ_COLLAPSE 4608 (sized on 64QAM
       at the slicer's scale). 16QAM at the SNR of the BER target with the
       output carrying the other polarization at amplitude 0.8 measures
       about 4071 and enters EQ_DD; at 0.7 it measures 4249 and never
       collapses in LOCKED.
     - Serious
     - The reset values stay at 3072 and 3584. Thresholds per modulation
       are not built. Known issue.
     - None yet (a forced-crosstalk run of ``model_dq_figures``).
   * - S-2
     - The same pair for QPSK: a lost output (about 3314) and a 0.8 mix
       (3404) would pass DQ_ENTER.
     - Serious
     - As S-1: the pair was not adopted.
     - None yet.
   * - S-3
     - In ``model_dq_figures`` runs the CPR output of some LOCKED runs
       (16QAM at +3 dB, 64QAM at +3 dB and -6 dB) is far below the MEQ
       output, which the decision-quality gate cannot see because it reads
       the blind decision path while the main output is pilot-aided.
     - Serious
     - Not traced. Known issue.
     - None yet.
   * - S-4
     - Once the tracking acts in RDE as well as DD, any rule that still
       says "DD only" for the clear, the recentering shift, the re-seed or
       the checker makes model and RTL differ from the clock of a shift in
       EQ_RDE.
     - Serious
     - The MUP chapter states one rule for RDE and DD in every place, and
       the bound checker follows it.
     - ``eq`` (recentering walks and the PDL re-seed with TRACK_EN set,
       against the model).
   * - S-5
     - The budget's own 64QAM rows at P=64 are 1.98 dB (fixed state) and
       1.55 dB (rotating) above theory, against 1.0 dB, and 0.74 dB from the
       floating-point model on the fixed row, against 0.3 dB.
     - Serious
     - None. A missed target, listed.
     - ``accuracy_budget``, ``accuracy``.
   * - S-6
     - The quality measure takes a_p as it is when the decision arrives. At
       P=64 about 12 of every 256 decision beats after a gain change are
       measured against the new gain, about 0.02 D² of error.
     - Minor
     - None. The effect is below the thresholds' margins.
     - None.
   * - S-7
     - After LOS in LOCKED the sequencer enters SIGNAL without acq_restart.
       The gain restarts but the DMP keeps its old noise variance, so the
       new acquisition's target carries the old noise (3.5 % high for
       64QAM locked at -6 dB returning at +3 dB) until a new measure.
     - Minor
     - None yet. Known issue.
     - None yet (``los_relock`` with an SNR step).
   * - S-8
     - The MUP chapter's loop latency text still gave 28 clocks beside a
       table of 29.
     - Minor
     - The chapter gives the one figure of ``eq_latency``.
     - ``eq_latency``.

Suspect beats, settle count and LLR signs
-----------------------------------------

The fix for the wrong LLRs of ``dr4`` added a rule to the MUP (T-7), and
with it came a longer settle count in the FE, a sync bit in the FRM's hold,
a second restart rule for the MUP's tap output and a new rounding rule in
the DMP. A reviewer who had only the requirements and the changed chapters
worked cases through them. The reviewer's figures for U-1, U-3 and U-4 come
from short NumPy runs of the chapters' formulas, not from the project's
model. The restart rule, the settle count on its own and the FRM's sync bit
were found sound.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T-7
     - The MUP adapted on every beat, suspect or not. The 12 dB clipping
       burst of ``dr4`` took the XX taps' gain to 0.64 within 10 beats at
       P = 8, and V carried the recovery 10 to 19 % past the scale. The
       CPR's input gain, taken from a block in which the output was low,
       was applied when the output was already high, so the slicer saw
       64QAM about 20 % high for a block. ``dr4`` left 38 LLRs wrong at
       full magnitude against the floating-point model's 7.
     - Serious
     - A suspect beat makes no CMA, RDE or DD update and gives the gain
       estimate and ``dq_level`` no sample. The beat store keeps the bit
       beside the beat number (MUP chapter, Suspect beats).
     - ``eq`` case ``suspect``, ``model_scale_dropout``, ``dr4``.
   * - U-1
     - P = 8, 64QAM in LOCKED, after a 40-beat dropout under the LOS
       debounce or ``dr4``'s burst. The FE's loops are 2^E times slower in
       beats, but the suspect hold stays 96 beats, about 0.75 of the AGC's
       time constant at P = 8. At the first clean beat the FE gain is 5.5 to
       6.5 % high (dropout) or 6 to 9.5 % low (burst), and the MUP adapts
       on those beats.
     - Serious
     - None. In the bit-exact model the gain at the first clean beat of
       ``dr4`` is +0.7 to +1.6 % after its dropouts (of 40 symbols, 5
       beats at P = 8) and -4.6 to -5.9 % after the burst, back within 1 %
       13 to 47 and about 210 beats after the hold ends. The bit error rate
       of the unerased symbols in the 3,200 after each event is 1.06e-2
       and 1.14e-2 against 1.13e-2 elsewhere. A hold of 96·2^E beats
       brought the gain within 0.2 % but raised the erased share of
       ``dr4`` from 6.8 to 20.9 % with no gain in bit error rate (1.130e-2
       against 1.120e-2), so the hold stays 96 beats.
     - ``dr4`` (no unerased LLR wrong at full magnitude). The measurement
       of the gain and of the errors after each event was made outside the
       suite.
   * - U-2
     - The section Suspect beats said that taps, V, A, L and F hold over a
       stretch and no tap strobes. A centroid result of the last clean
       update can still start a shift or a re-seed inside the stretch, and a
       state change still clears its registers.
     - Minor
     - The chapter now says only that a suspect beat adds no update and no
       sample, and that results in flight act as before.
     - ``eq`` case ``suspect`` compares design and model in every clock of
       its stretches. A stretch that starts right after an update whose
       result starts a shift or a re-seed is not built.
   * - U-3
     - P = 64, 64QAM, state rotating at 1e-5 rad per symbol, a 45-beat
       dropout just under the LOS debounce. The held taps lag by 0.092 rad
       after the stretch, and the SINR falls from 18.4 to 16.4 dB for about
       a superframe (13.2 dB at 2e-5). No requirement figure is broken,
       because the example channel has no dropouts.
     - Minor
     - None. Moving the taps by V alone on suspect beats, up to a limit,
       would remove the lag. Known issue.
     - None yet (``model_scale_dropout`` with a rotating state).
   * - U-4
     - The DMP now gives ±1 by the sign where an unerased LLR would round
       to 0. At the SNR of the BER target 1.1 to 2.5 % of the bits did so,
       and only 54 to 58 % of them have the right sign, while an LLR of 1
       stands for 73 %. The bitwise mutual information falls a little for
       every bit (64QAM bit 2 from 0.8690 to 0.8680).
     - Minor
     - Kept. The accuracy target is a pre-FEC bit error rate, which the
       verification chapter takes from the LLR signs with an LLR of 0 at
       half an error, so a 0 for a bit whose sign is known costs bit error
       rate (4 to 8 % in ``accuracy_budget``). TUSER marks an erasure on
       its own. The calibration loss is listed.
     - ``dmp`` (no unerased LLR of 0, checker). A calibration check of each
       LLR value against a NumPy max-log is not built.

Measured scale in the DMP and the framer's scale check
------------------------------------------------------

Two rules were added on the release path: the DMP erases a polarization
until its noise variance has been measured on the current sync, and the
framer checks the amplitude of the known symbols for 16QAM and 64QAM. A
reviewer who had only the requirements, the overview and the two changed
chapters worked cases through them. The figures for V-1 to V-3 come from the
reviewer's hand calculations and a short noise-only script of the bound
(300,000 slots at each SNR of the table), not from the project's model. The
reviewer found the DMP's flag sound against a loss of sync in the clock of a
frame start or of the update beat, a restart with a result in flight, a
dropout over pilots, a relock with the polarizations swapped, and the
absence of a deadlock inside the DMP, and found no false scale failure from
noise alone at the SNRs of the table.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - V-1
     - Symbols erased by the scale check are not counted by the DMP, so a
       scale error that lasts keeps the noise variance and ``sig_pow`` of
       the superframe before, and after a new sync M_p cannot set. With 64QAM
       at 34 dB and a static scale error of 5 % at the first sync the
       check fails from about slot 57, fewer than 64 known symbols are
       released in that superframe, and no LLR is released while LOCKED
       holds. The CPR's input gain follows the power with or without the
       DMP's words (only its noise term N_p comes from the DMP), so a scale
       error of that size needs another cause than the CPR's target, and no
       run has shown one.
     - Serious
     - Not fixed. The proposed fix marks the symbols erased by the scale
       check alone and lets the DMP count them, so the variance takes the
       error in and the LLRs shrink. Known issue.
     - ``model_scale_first_sync`` and ``model_scale_step`` (64QAM at 34 dB
       from the first sync and after ADC gain steps of 0.5 and 1.5 dB in
       LOCKED). Only the unclipped 1.5 dB step reaches the case (392 slots
       erased by the check alone), and there both polarizations are
       released again within 12,704 symbols. The other cases fail their
       check that the case was reached: the channel did not make the check
       erase a superframe of slots by itself.
   * - V-2
     - A step in the scale also adds one large step to V, which raises the
       bound. The chapter gave 1.36 and 1.07 times the bound as the steps
       seen within W slots, and they are 1.34 to 1.41 and 1.09 to 1.10.
       With 16QAM at 16.2 dB a step of 13.3 % at a pilot is first failed
       at the 23rd check, so the two slots of the step are released.
     - Minor
     - Figures corrected in the FRM chapter. The bound is unchanged.
     - ``frm_checks`` scenarios ``scale_step`` and ``scale_sag`` (steps of
       15 % and more). A step at 1.1 times the bound is not built.
   * - V-3
     - Between the SNRs of the table a scale error just inside the bound
       still harms. 64QAM at 23 dB with a 6.7 % step leaves the outer
       margin at 0.52·D, and until the DMP's next estimate an outer bit is
       wrong at -15 with a chance of about 2.7e-5 instead of 1.9e-8.
     - Minor
     - Not fixed. Adding ((L - 16A)/16)² to the variance that the DMP
       scales with would keep such bits off ±15. Known issue.
     - None yet.
   * - V-4
     - The chapter gave the bound as A/2 + V/4 without its rounding, so a
       model and a design could differ at the boundary.
     - Minor
     - The FRM chapter now gives floor(A/2) + floor(V/4), as the model and
       the design compute it.
     - ``frm_checks`` compares every check with the model. No scenario sits
       exactly on the boundary.
   * - V-5
     - Three sentences were wrong. After ``acq_restart`` beats still in the
       framer's hold can be counted and mix the sums, QPSK LLRs grow (not
       shrink) with a grown scale, and the step figures of V-2.
     - Minor
     - The DMP and FRM chapters are corrected.
     - Reading only.

A leak-free gain sum in the MUP (not adopted)
---------------------------------------------

With the MUP's gain term at half its former strength, 64QAM at P = 64 came
back from the dropout of ``model_scale_dropout`` 0.58 % high against 0.5 %,
while the CPR's gain still took full steps (N-1).
A second register B, a sum without a leak of 1/256 of A's input, was tried
beside A, with T = sat22(A + B) in both gain terms, and it passed that test
and ``eq`` on the model and the RTL. A reviewer who had only the requirements
and the changed MUP chapter worked cases through it with a linearized loop and
a small quantized simulation of the chapter's rules, not with the project's
model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G-1
     - B's shift rounds down, and a sum without a leak settles where the
       mean of its shifted input is zero, half a step of 1,024 (64QAM) or
       2,048 (16QAM) of G per lane away from the right gain. The quantized
       loop settled 1.55 % low for 64QAM and 3.15 % low for 16QAM at the SNR
       of the BER target, after some 8,000 beats, which the dropout test is
       too short to see.
     - Serious
     - Not adopted. The halved term stays, and ``model_scale_dropout``
       passes since the CPR's gain moves halfway per block in LOCKED (N-1).
       A rounded sum with 8 more fraction bits removed the bias in
       the reviewer's simulation but leaves a dead zone where noise does not
       dither it, and was not built.
     - ``model_scale_dropout``
   * - G-2
     - B's slow mode takes about 8,200 beats for 64QAM in DD, 2^19 symbols
       at P = 64, so its benefit at the dropout depends on how long DD ran
       before it.
     - Minor
     - Not adopted (see G-1).
     - None
   * - G-3
     - Stability with the extra integrator: phase margins of 95 and 158
       degrees in DD at P = 64 and P = 8 against 97 and 167 without it. The
       same linear model gives 41 to 52 degrees at twice A's strength, where
       the chapter reports ringing, so it lacks some coupling of the real
       loop.
     - None from B
     - None
     - None
   * - G-4
     - A change of the modulation between 16QAM and 64QAM without
       ACQ_START restarts neither register, so A carries over while its
       shift changes.
     - None
     - None needed. MODE takes effect only through ACQ_START (interface
       chapter, Registers), which restarts both registers, so the case cannot
       arise.
     - None


Block steps of the CPR's input gain
-----------------------------------

After the MUP's gain term was halved, ``model_scale_dropout`` failed at
1.0058. This entry comes from gain traces of the model in 64-beat windows
after the dropout and from copies of the model with the CPR's gain held or
stepped differently, not from a review.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N-1
     - 64QAM in LOCKED at the SNR of the BER target, P = 64. The MUP's DD
       decisions are taken at the slicer's scale, so the equalizer's gain
       follows part of a CPR gain error within the block (a 2 % higher CPR
       gain raised it by 1.6 %). With a full step per block, one block
       late, the CPR's gains alternated between 4,066 and 4,204, and the
       output gain over 32,768 symbols lay up to 1.1 % from 1.0 on seven
       other seeds of the test's channel, before as well as after the
       dropout. The dropout itself, the FE's AGC after its hold and the
       DMP's noise word left no lasting error.
     - Serious
     - A block closed in LOCKED moves the gain halfway to its measure (CPR
       chapter, Update in LOCKED). Model and RTL bit-exact.
     - ``model_scale_dropout`` (64QAM 1.0019), ``model_scale``, ``cpr``
       (blocks closed in FRAME and in LOCKED against the chapter's rule).
       On seed 13 of the channel, outside the suite, the gain after the
       dropout is 0.99496, just outside the 0.5 %. Known issue.

Pull-in gear of the timing loop (not adopted)
---------------------------------------------

At P = 8, N = 32 the loop does not pull in at +1,000 ppm with TONE_THR at its
reset value. A pull-in gear was tried: at P of 8 or more and N of 64 or less
the frequency term was four times stronger (a shift of 14 + g) for the first
4,096 errors after the loop is cleared, counted by a 13-bit counter cleared
with the integrator and kept on a fall-back to TIMING. A reviewer who had only
the requirements and the TED chapter (the version before the gear's own
subsection was added, so the rule came from a summary) worked cases through
it with a floating-point detector on AWGN and an integer loop of the chapter's
table, not with the project's model.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T-2
     - At P = 8, N = 32 and 0 ppm the difference term wraps on noise on 12 %
       of the beats at 9.25 dB, and the gear makes each wrap kick the
       integrator four times harder, so the loop settles on a false step of
       about ±1,450 ppm in 6 of 8 runs of that loop. On the project's model
       QPSK at 9.25 dB locked on 6 of 6 seeds within 4,222 clocks without
       the gear and on 5 of 6 within 11,391 to 29,823 clocks with it, and
       six top-level tests missed LOCKED.
     - Serious
     - Not adopted. A clamp of the integrator to the legal step range, or
       of the difference term in the gear, was proposed and not tried.
     - ``shift``, ``min_chain``, ``pilot_aided``, ``quality``,
       ``llr_clean_64qam``, ``llr_span_16qam`` (they failed with the gear)
   * - T-3
     - At the acquisition SNR the gear did not fix +1,000 ppm either: 3 of 8
       runs pulled in at 9.25 dB with it against 4 of 8 without, in the
       reviewer's loop.
     - Serious
     - Not adopted (see T-2).
     - ``ppm1000_reset`` (listed)
   * - T-4, T-5
     - The gear can end with the step far from the right one (417 to 528
       against 2,097), and a fall-back keeps a used-up counter, so a loop
       stuck at a step too high, which never overflows the gearbox, is not
       cleared.
     - Serious with T-2
     - A clear when the step leaves the legal range, proposed, not tried.
     - None
   * - T-7
     - The limit of N of 64 or less rested on one 16QAM run at N = 128.
     - Undecided
     - Not adopted.
     - None

Slow gear of the timing loop
----------------------------

The equalizer output sagged in LOCKED on the channel of
``llr_span_16qam`` (16QAM at the dispersion limit of N = 32), and the framer
released wrong LLRs at full magnitude at the onset of the sag. This entry
comes from measurements on the project's model and the design, not from a
review of the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W-1
     - On that channel the detector carries a weak tone, and the wraps of
       the difference term on noise random-walk the step by a few hundred
       LSB at 0 ppm. The slow gear went on walking in LOCKED, but at a
       quarter of the gains its phase path holds only about 60 LSB of step
       error by our estimate. The NCO then slipped, the resampled stream
       drifted by a symbol, the MEQ output power fell from about 33,500 to
       19,000, and seeds 18 and 21 of 16-superframe vectors released 8 LLRs
       wrong at full magnitude each.
     - Serious
     - Fixed. The slow gear takes a difference beyond ±2^13 as 0 (TED
       chapter, Gear shift). A first version without any difference term in
       the slow gear was withdrawn (W-3).
     - ``model_span``, ``llr_span_sag``
   * - W-2
     - The fast gear walks the same way, and the slow gear kept the step it
       had at the entry to EQ_DD. On seeds 10 and 21 the step stood 220 to
       270 LSB off when EQ_DD began, and the output sagged to 19,300 and
       20,200 although the guard of W-1 was in place.
     - Serious
     - Fixed. The first error of the slow gear starts i from its mean over
       the last 2^12 symbols (TED chapter, Gear shift). The lowest MEQ
       output power in LOCKED on seeds 10, 18 and 21 is then 31,821, 31,718
       and 31,722 in the model. Over seeds 1 to 24 one output (seed 12)
       still dips to 22,253 for a stretch that the framer erases, with no
       LLR wrong at full magnitude. Known issue.
     - ``model_span``, ``check_span.py --seeds`` over 1 to 24 (run by
       hand)

Start steps and moving sum of the timing loop
---------------------------------------------

These entries come from runs of the bit-exact model and the design on the
cases of the verification plan, not from a review of the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 28 24

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L-1
     - At P = 8, N = 32 with the registers at their reset values the loop
       does not pull in at +1,000 ppm (or +750 ppm) from a step of 0. The
       phase slips and FRAME times out on every attempt, so the channel of
       ``ppm1000_reset`` never locks.
     - Serious
     - Each acquisition attempt starts from the next of the steps 0,
       +1,000 and +500 ppm, and reset and ``acq_restart`` go back to 0
       (TED chapter, Start steps). The channel locks on the second attempt,
       11,402 to 11,403 clocks after LOS clears on seeds 1 to 6, and in runs
       by hand at P = 16 and P = 32 as well.
     - ``ppm1000_reset``, ``ppm1000_reset_seeds``, ``ted`` (two attempts end
       in its stimulus)
   * - L-2
     - A single start step of +500 ppm at every clear, tried by hand on a
       copy of the model, locks the channel of ``ppm1000_reset`` but moves
       the pull-in limit to 0 ppm: QPSK at 9.25 dB (the vectors of
       ``llr_first_scale``, seeds 1 to 6) locked after 4,223, 13,439 and
       15,487 clocks on three seeds and not at all on three, against 4,222
       clocks on all six from 0.
     - Serious
     - Not adopted (L-1 instead).
     - None
   * - L-3
     - At P = 4, N = 16 the matrix of one beat is close to rank one, so
       the determinant carries almost no tone (circular mean resultant 0.03
       on clean QPSK at -812 MHz). The loop drifts to a false step and the
       model left LOCKED on the channel of ``p4_clean``.
     - Serious
     - At N = 16 a beat presented from TIMING on uses the sum of the last 16
       matrices (TED chapter, Moving sum at N=16). The model locks 6,273
       clocks after LOS clears on seeds 1 to 6 and keeps LOCKED over 66
       superframes.
     - ``p4_clean``, ``p4_clean_seeds``, ``ted`` with ``TED_SPC=4
       TED_SIZES=16``
   * - L-4
     - At P = 4, N = 16 on 16QAM at 28 dB with the ADC +119 ppm fast the
       step still swings in LOCKED. The means of 600 words lie from 154 to
       420 against 250 (``p4_step`` on the design, -57 to 423 in the model
       before the moving sum). In the model's timing words the 64-word mean
       leaves 250 ± 250 in bursts of 80 to 300 clocks every
       2,031 to 2,200 clocks, about the 2,101 clocks in which the ADC at
       +119 ppm drifts by one symbol against the FFT frames. That points to
       a detector bias that depends on the timing phase against the frames,
       which the sum over beats cannot remove. It has not been traced.
     - Serious
     - Not fixed.
     - ``p4_step`` (fails)
   * - L-5
     - A channel at 0 ppm whose first attempt times out for another reason
       runs its second attempt from +1,000 ppm, which at P = 8 is expected
       to time out too, so its lock comes one timeout later than before.
       ``pdl45`` with EQ_CTRL cleared at 3 dB (+100 ppm, a frame that is
       never found) shows it: EQ_CMA of the second attempt lasts about
       7,600 clocks instead of 800, and the vector ends in EQ_CMA with
       output 0 on no transmitted polarization.
     - Minor
     - Not fixed. Moving on to the next start step only after a gearbox
       overflow was tried: ``pdl45`` then ran as before, but on the model
       ``ppm1000_reset`` locked 40,102 to 51,378 clocks after LOS cleared on
       seeds 1 to 6 instead of 11,402, within 2^19 symbols but past its own
       test's limit, because the first attempt does not always overflow
       before it times out. Known issue.
     - ``pdl45`` (fails, listed)

LLR cap for compressed outer points
-----------------------------------

The ADC clipping of the example channel let the DMP release LLRs of ±15 on
wrong bits, most of them on the training word's corners. The DMP now caps
the LLRs of bits that a compressed point of a higher level could have
flipped (DMP chapter, Compressed points). K-1 comes from runs of the model
and the design. K-2 to K-5 come from a review of the changed chapter by an
engineer who had only the requirements and that chapter.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K-1
     - 64QAM at 34 dB and 16QAM at 28 dB on the example channel's
       impairments with 1 % of the samples clipped, P = 8, N = 32: the
       training word's corners and some payload corners arrive pulled in
       past their inner neighbour, and 4 to 26 unerased LLRs leave at ±15
       with the wrong sign per 10 superframes (the floating-point model
       alike).
     - Serious
     - The DMP measures the largest compression of the counted known
       symbols per polarization, and caps at ±7 every non-sign bit that a
       point of a higher level within twice that reach could have flipped.
       Known symbols use the largest reach.
     - ``llr_clip_16qam``, ``llr_clip_64qam`` (both fail without the cap),
       ``model_scale_first_sync`` (its confident check), ``dmp``,
       ``model_dmp``
   * - K-2
     - A clipping burst over a training word is measured in superframe k
       and applied only from beat 32 of k+1, so it never protects the
       payload behind it. 64QAM 3 dB above the BER target after clean
       superframes (reach about 66 LSB): a payload corner pulled in by
       90 LSB leaves bit 2 at -15, wrong.
     - Serious
     - The cap also uses twice the running largest compression of the open
       measurement, read with a lag of 1 + log2(P) clocks (DMP chapter,
       Timing).
     - ``dmp`` (a burst case that fails without the open reach)
   * - K-3
     - Beats with an index below 32 use the reach of two superframes
       back, not one, as the chapter said.
     - Moderate
     - The chapter says so, and the open reach of K-2 covers those beats.
     - ``dmp``
   * - K-4
     - Without clipping the reach is mostly the largest noise excursion,
       about 3 sigma, so 5 to 9 % of the LLRs at the SNR of the BER target
       (16QAM and 64QAM) are lowered from 8 to 14 to 7. Hard decisions and
       the bit error rate are unchanged.
     - Minor
     - Not fixed. A noise allowance taken off the measured compression
       before it is doubled would avoid most of it. Known issue.
     - None (no test measures the information at the FEC's input)
   * - K-5
     - The chapter said that a corner pulled in by more than D leaves at
       ±15. Near D its last bit has a metric near 0, and -15 needs a pull
       of about 2D 3 dB above the BER target.
     - Minor
     - Wording corrected.
     - None needed

Start steps, moving sum and slow gear of the timing loop
--------------------------------------------------------

The changed TED chapter (Moving sum at N=16, Start steps, Gear shift) was
reviewed by an engineer who had only the requirements and the changed
chapters, with the control and resampler chapters for context.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A-1
     - A LOS in LOCKED also ends an attempt. At P = 8 and 0 ppm a channel
       that locked on attempt 1 would relock from +1,000 ppm, an attempt
       that times out at P = 8, and only then from +500 ppm.
     - Moderate
     - An attempt in which LOCKED was reached is tried once more from its
       own start step when it ends (TED chapter, Start steps).
     - ``ted`` (a stretch of SIGNAL after LOCKED, with the testbench's own
       attempt rule), ``los_relock`` (by name)
   * - A-2
     - ACQ_START from a running state meets "acq_restart goes back to
       attempt 1" and an attempt end in one clock, with no order given.
     - Moderate
     - ``acq_restart`` wins in its own clock (chapter and RTL).
     - ``ted`` restarts, compared with the model
   * - A-3
     - The chapter said the first beat in TIMING has 16 beats in its sum.
       After a restart with a short SIGNAL it has about 6, and its metric is
       about 0.34 of the steady one.
     - Minor
     - Wording corrected. No fill count was added.
     - None
   * - A-4
     - The word of bins presented in the first clock of a clear carries the
       old step and mu, because the clear acts at the edge that ends that
       clock.
     - Minor
     - None needed. The ``ted`` testbench checks the held words from the
       clock after.
     - ``ted``
   * - A-5
     - The clear values read as i equal to the start step and e' set to
       it.
     - Minor
     - Wording corrected: i is 2^8 times the start step, s the start step
       and e' 0.
     - ``ted``
   * - W-3
     - A slow gear that starts from the integrator's mean lags i during a
       pull-in. At P = 64 and +500 ppm with EQ_DD entered 1,600 words after
       TIMING, i is 46 LSB off and a mean over 2^14 symbols 89 LSB off,
       beyond the roughly 60 LSB the slow gear's phase path holds. A first
       version with that mean and no difference term in the slow gear made
       ``ppm1000`` fall from LOCKED to FRAME on the design at P = 8, and the
       same mean with the guarded difference term still left LOCKED on that
       channel in the model.
     - Serious
     - The mean covers 2^12 symbols, a quarter of the first version's, and
       the slow gear keeps its guarded difference term. ``ppm1000``'s
       channel then keeps LOCKED in the model.
     - ``ppm1000``, ``model_ted_entry``
   * - W-4
     - The chapter said the cleared value does not pull the mean down. The
       first update takes it as the mean's first sample.
     - Minor
     - Every clear sets the mean to the cleared i, so a mean read right
       after a clear gives the start step (TED chapter, Gear shift).
     - ``ted``
   * - W-5
     - The slow-gear change and the start steps each had their own clear
       rule.
     - Minor
     - One clear rule (TED chapter, Loop filter and NCO).
     - ``ted``

Mean and guard of the slow gear
-------------------------------

The changed TED chapter (Loop filter and NCO, Gear shift) was reviewed by an
engineer who had only the requirements and that chapter, with the control
and resampler chapters for context. The figures come from the reviewer's own
integer script of the chapter's loop filter on a synthetic detector (a tone
with white noise and a delay of V+26 beats), which matches the chapter's
jitter at P=64 but not at P=8, so they show mechanisms and rough sizes.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X-1
     - The mean lags a pull-in that is still ending, so starting from it
       is further from the channel's step than keeping i. At P = 64 and
       +500 ppm with EQ_DD 1,400 beats after TIMING, i was 45 to 72 LSB low
       and m 70 to 96 LSB low, and on six seeds the NCO slipped 0 to 13
       samples from m against 0 to 1 from i. ``model_ted_entry`` shows
       slips on the model from early entries, also when the slow gear
       starts from i (10.2, 28.1 and 4.4 samples in its three failing P = 64
       cases).
     - Moderate
     - Not fixed. A lag-free estimate (2·m less a second mean), or the mean
       only when it agrees with i within a quarter of the hold, was
       suggested. The whole model reaches EQ_DD 313 to 1,110 words after
       its pull-in in ``model_ppm_p64``. Known issue.
     - ``model_ted_entry`` (fails, listed)
   * - X-2
     - Taking a difference beyond the guard as 0 also drops the
       differences that a real step error beyond the hold makes. Started
       150 LSB low at P = 64, the slow gear took 2,621 to 4,287 beats to pull
       in with the guard and 1,841 to 1,943 without it, and with more noise
       it did not pull in within 6,000 beats.
     - Moderate
     - Not fixed. Clamping d to ±2^13 instead of zeroing it pulled in
       within 1,909 to 3,771 beats in the reviewer's script and kept the
       weak-tone wander low. Not tried on the model. Known issue.
     - None
   * - X-3
     - The chapter gave the slow gear's hold as about 60 LSB, which fits
       P = 64 only. Its bound is 2^(13-L) LSB.
     - Minor
     - Wording corrected.
     - None needed
   * - X-4
     - The chapter called m the plain mean while n is small. The weights
       are unequal, and once n is full m is an exponential average, which
       lags a ramp twice as much as a plain mean.
     - Minor
     - Wording corrected.
     - None needed
   * - X-5
     - The chapter did not say whether errors dropped at a gearbox
       overflow update m and n.
     - Minor
     - They update neither (chapter).
     - ``ted``
   * - X-6
     - A step of the ADC clock offset in LOCKED slips the phase: at P = 64
       +50 ppm gave 3 to 5 slips and +100 ppm 34 to 48 in the script, and
       at P = 8 +300 ppm one. The requirements name no such step.
     - Minor
     - Not fixed. Known issue.
     - None

Start rule of the timing loop after an attempt end
--------------------------------------------------

The changed Start steps section of the TED chapter was reviewed by an
engineer who had only the requirements, that chapter and the control
chapter. The reviewer read the model and ran it on about 30 channel vectors
with a print of n, h and the mean step at each attempt end, and read no RTL.
The review saw the chapter and the model before the RTL, the unit test and
the checker had followed them.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y-1
     - The rule was in the chapter and the model only. The TED checker
       still required the step after a gearbox overflow to be one of the
       fixed steps, which a start from a mean step breaks, and the ``ted``
       stimulus ended its attempts after about 45 errors, so it never
       reached the second or third rule.
     - Serious
     - The RTL follows the model, the checker allows any start step from
       0 to 2,097 with i at 2^8 times it, and the stimulus ends attempts
       after a long tracking run, after a slipping run and right after a
       clear.
     - ``ted``, ``pdl45``
   * - Y-2
     - ``model_ted_los`` was cited but did not exist, and the held and
       slipped ranges of h came from runs by hand.
     - Minor
     - ``model_ted_los`` is in the suite as a long test. The ranges are
       marked as runs by hand in the chapter.
     - ``model_ted_los``
   * - Y-3
     - Loops that held the phase end closer to the limit than the chapter
       gave. QPSK at 9.25 dB, 0 ppm, N = 32, P = 8 with a LOS in LOCKED
       ended at h/2^A of 11,322 to 13,766 over a sweep of the sampling
       phase, and the span-edge channel (N = 32, span 8) at 13,505 to
       13,563, against the limit of 14,336. A held loop above the limit
       would send a 0 ppm channel to +1,000 ppm after a LOS in LOCKED,
       which at P = 8 cannot pull in. No run crossed.
     - Moderate
     - Not fixed. Keeping the former rule that an attempt which reached
       LOCKED hands on its step, or a wider margin at N = 32, was
       suggested. Known issue.
     - None
   * - Y-4
     - The chapter did not say that the first and second rules leave the
       pointer into the fixed steps where it was, and mixed h with
       h/2^A.
     - Minor
     - Stated in the chapter.
     - ``ted``
   * - Y-5
     - The chapter did not say whether the errors still in the loop
       filter's pipeline at an attempt end enter m, n and h, which decides
       the start step bit for bit.
     - Minor
     - They do, those of the two clocks before the last running one, and
       the chapter gives the clocks.
     - ``ted``
