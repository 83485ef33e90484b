Verification
============

The block is checked at three levels. The hardest units (the CDC's FFT and
overlap-save, the gearbox, the equalizer and its update, the phase search and
the frame unit) have testbenches of their own. They drive the reference
model's unit entries with the stimulus the RTL got and compare the two clock
by clock, and some add a floating-point check written independently (the FFT
against NumPy, the LLRs against brute-force max-log). The top level has a
Verilator testbench driven by files from the channel model and by firmware
written in C against the register header. The transaction-level reference
model in ``model/`` is written from this specification alone, by engineers
who do not read the RTL, and the top-level scoreboard compares every unit
boundary, the LLRs, the erasures and the monitors with it bit for bit. Where
the model and the RTL disagree, the specification decides which is fixed.

SymbiYosys proves at P = 4 and reduced widths what simulation misses most
easily: the gearbox loses or duplicates no sample, a bank swap never mixes
coefficients within a beat, and the sequencer leaves every state within a
bound and returns to acquisition after a loss. Each property is also written
as concurrent SVA in a bound checker that runs in simulation.

One-line faults are planted in copies of the RTL to check that the tests
can find bugs. Thirty lines were drawn once with ``shuf`` across the units,
half of them in control logic, by ``dv/mutants/draw.py``, and later draws
only add rows on paths that no row covered: four on the CPR's pilot-aided
path and the TED's gear shift, and eleven on the CPR's winner-jump flag, the
MUP's decision-aided gain term and decision-quality measure, and the
sequencer's decision-quality rules, and one that replaced a row whose line
was rewritten. The table in ``dv/mutants/table.tsv``
names the test that runs against each row. Before any row, the runner runs
every test that the rows name once on an unmutated copy of the tree, at the
size the rows use, and fails without judging a row when one of these runs
fails, unless it fails only on its listed checks (see Known issues below). A
mutant counts as killed only when its test's simulation fails on a check
that is not listed for that test: a ``FAIL`` line, an assertion, a mismatch
or the cycle watchdog. A build error, a wall-clock time-out or a failure of
only a listed check is not a kill. A mutant that no test can kill is proved
equivalent to the design, and at most two survivors may be waived with their
reason.

The channel vectors that the top-level tests make are written down as
``chan.py`` arguments, one case per file in ``dv/tests/cases``. After every
top-level run with a vector, the LLRs are compared with the transmitted
bits. The FEC must never be handed confident LLRs that are wrong, and an
unerased LLR of ±15 on a calibrated scale stands for an error probability of
at most 1/(1 + e^15), about 3.1e-7. The top-level LLR rule therefore counts
the unerased LLRs at ±15 (n) and those of them whose sign disagrees with the
transmitted bit (w), and allows w up to the 1e-6 upper tail of a Poisson
count with mean 4·n/(1 + e^15). The factor of 4 leaves room for a noise
variance measured about 10 % low on one superframe of known symbols. The
bound depends on neither model. For example, 30,000 saturated LLRs allow 3
wrong ones, and a million allow 9. A single wrong LLR never exceeds the
bound, so a test aimed at a rare event repeats it over several seeds or
bursts. The count of the floating-point model on the same vector with the
same settings is reported beside it, and more wrong LLRs at ±15 than that
model gives fails as a separate check. The comparison also looks for
unerased symbols that fit the transmitted ones turned by a quarter turn or
one symbol early or late, which are slipped or misaligned. No LLR of such a
symbol may have the wrong sign. How the LLR output is aligned with the
transmitted superframes is described with the top-level testbench.

Every check of an LLR comparison that fails prints one line of the form
``FAIL <check>: <details>``:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - Fails when
   * - ``llr_confident``
     - w exceeds the bound of the LLR rule
   * - ``llr_float``
     - w exceeds the floating-point model's count on the same vector
   * - ``llr_confident_payload``, ``llr_confident_training``, ``llr_confident_pilot``
     - with ``--by-kind``, w exceeds the bound of the LLR rule among the
       unerased LLRs at ±15 of payload symbols, training words or pilots
       alone. The rule holds for every bit, so it holds for each kind of
       symbol on its own. A fault confined to the few known symbols can
       stay under the bound of the whole run, which a 10-superframe 16QAM
       run sets by some 300,000 saturated bits, while only about 2,000 of
       them belong to training words
   * - ``llr_slip``
     - an unerased LLR of a slipped or misaligned symbol has the wrong sign
   * - ``llr_unaligned``
     - an unerased symbol lies outside a known frame alignment
   * - ``llr_payload``, ``llr_payload_x``, ``llr_payload_y``
     - no unerased payload LLR came out, in all or on one polarization
   * - ``llr_ber``, ``llr_ber_x``, ``llr_ber_y``
     - the payload bit error rate of the unerased LLRs is above 2e-2, in all
       or on one polarization
   * - ``llr_input``
     - a dump or vector cannot be read, or was made for another P

The model checks of ``model_lock_long_pilots`` use the same names with the
modulation appended, for example ``llr_confident_64qam``.

Known issues
------------

``make test`` fails when a test fails, unless every failure of that test is
listed in ``dv/known_issues.txt``. Each line of the file names the test, one
of its checks and the reason, which the README's known issues also give. The
check is a regular expression without spaces (``\s`` stands for a space)
that must match the check's line in the test's log, and a test can have
several lines.

The checkers of the listed tests (``run_eq.py``, ``run_os.py``,
``run_scan.py``, ``acq_check.py``, ``steady_check.py``, ``monitors.py`` and
the model checks)
print one line for each check that fails, in the form
``FAIL <check>: <details>``. The check's name has no spaces and names the leg
it belongs to where a test has several, for example
``cdc_os.n128.example_48.loss`` or ``pdl45_6db.ber_y``, so a waiver covers
that check of that leg and nothing else. A listed test that fails is counted
as a known issue only when all of these hold:

- It ended within the runner's wall-clock limit (3,600 s for a test in the
  whole suite, 14,400 s for a test run by name).
- At least one ``FAIL <check>:`` line of its log matches a line of the file
  for that test.
- Every other line of its log that holds the word ``FAIL`` is such a listed
  line too.
- No line of its log holds a sign of a build error, a crash or a mismatch,
  which is never waived: ``%Error``, ``%Fatal``, ``Assertion failed``,
  ``Traceback``, ``Segmentation``, ``core dumped``, ``Killed``, ``Aborted``,
  ``MISMATCH``, a count of mismatches above zero, ``TIMEOUT``, a watchdog,
  a compiler's ``error:``, or a make line with ``***`` other than make's
  own ``Error 1`` or ``Error 2`` for a ``test-`` or ``case-`` recipe.

Otherwise the test fails the suite. A checker prints its check's line only
after the simulation of that leg has ended, so a test that stops on a build
error, a crash or a time-out has no listed line. A listed test that passes is
reported as passing, with a note that it is still listed. ``make coverage``
reads the same file for its three targets, and there the expression is
matched against the miss that it prints.

Coverage
--------

Every Verilator build of the suite is made with line and user coverage
(``--coverage-line --coverage-user``), and every simulation writes its own
coverage file into ``build/cov``. ``make coverage`` then merges them with
``verilator_coverage`` after ``make test`` and checks three targets over the
unit and top-level tests of both builds (the default and the one without CDC,
64QAM and snapshot): 90 % of the line points and 90 % of the branch points of
``rtl/``, and every cover point of the bound checkers hit. Verilator's line
points are blocks of statements, not source lines. Before the merge the
instance path is dropped from each point, so that a line's point counts as hit
when any testbench, build or generate instance reached it. The merged database
is in ``build/coverage/merged.dat`` and the annotated sources in
``build/coverage/annotate``, where an uncovered point is marked with ``%``.
Verilator gives points only to elaborated code, so a generate branch that no
build of the suite elaborates (the product size's wide branches, for example)
is neither counted nor reported as missed. Verilator does give points to the
bodies of constant functions, although only elaboration runs them: the FFT's
generated twiddle table and its bit reversal, and the level counts of the
adder tree, 266 line points in all. No simulation can reach them, so they are
left out, and every line left out of the figures is listed with its reason
in ``dv/cov/exclusions.txt``. Building with coverage can be turned off with
``COVERAGE=0``, which the mutant runner does. ``python3 dv/cov/coverage.py
--dir build/cov --out build/coverage --unhit`` also lists the line points
that no run hit, file by file.

The cover points are ``cover property`` statements whose labels begin with
``c_``, one per item below, and ``make coverage`` lists each as hit or not.
A point that no run reached fails the target. Covergroups are not used,
because under Verilator ``get_coverage()`` returns 0 and ``binsof`` is
ignored. A missed target fails ``make coverage`` unless
``dv/known_issues.txt`` lists it as ``coverage_lines``,
``coverage_branches`` or ``coverage_points`` (see Known issues), and a
listed miss is reported as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Checker
     - Cover points
   * - ``dvk_ctl_sva``
     - Every sequencer state, every arc of the state graph (the forward
       arcs, the fall-backs to SIGNAL, TIMING and FRAME, and ACQ_STOP from
       every state), every cause of a state change including ACQ_START, each
       PSLVERR case of the interface chapter, and each case of its table
       When requests meet that involves the registers and the sequencer
   * - ``dvk_ctl_snap_cov``
     - A capture from each tap point, each trigger, and the snapshot's
       cases of When requests meet
   * - ``dvk_cpr_sva``
     - QPSK, 16QAM and 64QAM each with and without MODE.PILOTS, and a
       pilot-aided beat
   * - ``dvk_frm_sva``
     - Sync with and without the swap, conjugation of each output, each
       quadrant, and a confirmed slip on each output
   * - ``dvk_rsm_gearbox_sva``
     - An idle output beat while input arrives, and an overflow
   * - ``dvk_cdc_sva``
     - A bank swap while coefficients stream
   * - ``dvk_mup_sva``
     - The re-seed, and a recentering shift each way

A slip next to a pilot and one in the middle of a slot look the same to the
design, which sees a slip only through the turned known symbols that follow,
so no cover point separates them. ``frm_checks`` runs both as scenarios. The
counter read at the edge of an increment is covered for SLIP_CNT and
RESEED_CNT. No test reads RETRY_CNT at the edge of a timeout, so it has no
point of its own.

Test plan
---------

The status column says what runs today. A test that is planned but not
written says so.

.. list-table::
   :header-rows: 1
   :widths: 18 12 50 20

   * - Test
     - Level
     - What it checks
     - Status
   * - ``fe``
     - unit
     - Skew, DC and AGC loops, clip counts with a clear in the clock of an
       increment, LOS debounce, suspect bit for a drop at every position in a
       beat (P = 8 and P = 4), and no suspect beat on a steady 16QAM signal
       at P = 4 whose one-beat power falls below a quarter of the meter.
     - see README
   * - ``cdc_fft``
     - unit
     - FFT and IFFT against the reference model and against NumPy's FFT.
     - see README
   * - ``cdc_os``
     - unit
     - Overlap-save against linear convolution at the span limit, both signs,
       at ±Rs/8 (DR-1, DR-2).
     - see README
   * - ``cdc_os_p64``
     - unit
     - Overlap-save at the product size (P = 64, N = 256) at its 64-symbol
       span limit, both signs, with and without an offset of ±Rs/8.
     - written, fails, listed as a known issue
   * - ``cdc_bank``
     - unit
     - A bank swap never mixes coefficients within a beat.
     - see README
   * - ``cdc_bypass``
     - unit
     - The build without the compensator (CDC_EN = 0) at P = 8 with N = 32
       and P = 4 with N = 16, every output against the model in every
       clock, with idle clocks, a gap, suspect beats, a tone near full
       scale, restarts and a stretch in IDLE. The samples are also checked
       against the CDC chapter: stream sample b·2P + j - D at a latency
       of 8L + 5 clocks.
     - see README
   * - ``cdc_scan``, ``cdc_scan_span6``
     - unit
     - The CDC and TED wired as in the top, clock by clock against the
       model through a blind scan at N = 32: no dispersion with a restart
       and a second scan, then a walk through the sequencer states that
       reloads the span after FO_COARSE and after LOCKED and sweeps again
       after a reload that did not lock, white noise giving cd_fail with a
       range past the span limit on both sides, a stretch without input
       that cuts a trial short and must give cd_fail, and a +6-symbol
       channel.
     - ``cdc_scan`` see README, ``cdc_scan_span6`` fails, listed as a known
       issue
   * - ``cdc_scan_n128``, ``model_scan``, ``cdc_os_floor``
     - unit, model (by name)
     - The scan at N = 128 on the example's +48 symbols, with the walk back
       to CD_SCAN that loads the alias and reuses a span past EQ_CMA, the
       model's scan on 20 seeds with offsets up to ±4.8 GHz at P = 64 and
       P = 8, and the floating-point overlap-save floor at the span limit.
     - ``model_scan`` fails at P = 8, listed as a known issue
   * - ``model_acq_scan``
     - model (long, by name)
     - The whole model with the blind scan on the example channel, 20 seeds
       at P = 8 and N = 128: LOCKED within 2^19 symbols on every seed.
     - see README
   * - ``model_acq_p64``
     - model (long, by name)
     - The same at P = 64 and N = 256 for QPSK, 16QAM and 64QAM.
     - see README
   * - ``ted``
     - unit
     - Timing lock with an offset and +500 ppm, and at DGD = T/2 (R-1),
       through the gear shift, gearbox overflows and two timeouts that
       move the loop through its three start steps. ``TED_SPC=64
       TED_SIZES=256`` runs it at the product size and ``TED_SPC=4
       TED_SIZES=16`` with the moving sum (by hand, where the DGD = T/2
       case stops on the test's premise, see the TED chapter).
     - see README
   * - ``model_ppm_p64``
     - model (long, by name)
     - The model at P = 64 and N = 256 with the span set, on the example
       channel at 0, +500 and +1,000 ppm (seeds 1 to 3) and on the
       acquisition target's channel (64QAM at the BER target's SNR plus
       3 dB, clock offset alone) at +500 and +1,000 ppm (seeds 11 and 12):
       LOCKED within 2^19 symbols of LOS clearing on every run.
     - see README
   * - ``model_ted_jitter``
     - model (long, by name)
     - Sample-phase error of the timing loop in LOCKED on the example
       channel at +500 ppm, P = 64 with N = 256 and P = 8 with N = 128,
       16QAM and 64QAM, against the channel's own ADC clock: RMS error, the
       part above 4,096 symbols, walk and drift, and the SNR penalty that
       this error gives on a raised-cosine signal. The run fails only when
       a run has less than 65,536 symbols in LOCKED or a mean step more than
       10 % off the channel's. The figures are printed without a limit.
     - see README
   * - ``model_ted_entry``
     - model
     - The TED model alone on bins of the acquisition target's channel
       without dispersion, at +500 and +1,000 ppm, P = 64 with N = 256 and
       P = 8 with N = 32, with the state taken from TIMING into EQ_DD and
       LOCKED early in the pull-in (1,000 and 1,600 words after TIMING at
       P = 64, 64, 128 and 1,024 at P = 8) and held there for 2^19 symbols.
       The mean step of the slow gear must lie within 5 % of the channel's
       offset, and the mean sample phase over 4,096 symbols, against the
       channel's own ADC clock, must move less than half a sample, which is
       where the error's branch changes and the NCO slips.
     - fails at P = 64 from 1,000 words, at P = 64 and +1,000 ppm from
       1,600 words and at P = 8 and +500 ppm, listed as a known issue
   * - ``farrow``
     - unit
     - Farrow interpolation against the reference model.
     - see README
   * - ``gearbox``
     - unit
     - Random production counts, idle beats, +1,000 ppm and overflow, with
       no sample lost or duplicated.
     - see README
   * - ``eq``
     - unit
     - MEQ/MUP convergence under a rotating Jones matrix with DGD for the
       three modulations, and the MEQ filter bit for bit. With EQ_CTRL on:
       the re-seed under 3 dB and 6 dB of PDL at 45 degrees, and recentering
       both ways up to the offset limit under a ±3.3-symbol delay walk, every
       output against the model. RECENTRE_EN cleared while ``tap_limit`` is
       high, once alone as a COMMIT does and once with ``acq_restart`` as
       ACQ_START does (case ``limit_clear``), where the flag must still be
       high in the first clock with the bit low and low in the next, and
       RESEED_EN cleared in the clock a re-seed starts, which must still run
       to its load (case ``reseed_stop``), every output against the model.
       ``eq_conv`` and every output beat equal to
       the model clock by clock at the SNR of the BER target and 1 dB below
       for each modulation, where 16QAM and 64QAM must raise the flag in
       EQ_CMA, and on outputs that stay mixed 10 dB above it, which must
       never raise it. A second restart from 3 clocks before to 8 clocks
       after an entry to SIGNAL in mid-CMA, where each restart must strobe
       the start taps in the next clock and nothing else may strobe, with
       every output against the model.
       Dropouts in CMA, RDE and DD and a clipping burst in
       DD with suspect stretches after them (case ``suspect``): every
       output against the model, no tap set and no new ``dq_level`` from a
       suspect beat, and the DD output's gain within 2 % and its SNR
       within 1 dB of what they were before the stretch.
     - see README
   * - ``eq_loop``
     - unit
     - Every check of ``eq`` but its 64QAM convergence case. The MEQ and MUP
       mutant rows run against it.
     - see README
   * - ``model_conv``
     - model
     - The MEQ and MUP of the reference model in closed loop at P from
       ``SPC``. 16QAM and 64QAM under 0.7 symbols of DGD and a rotating
       polarization state, at the SNR of the BER target and 1 dB below, must
       raise ``eq_conv`` within 6,000 beats or EQ_CMA's reset timeout in
       beats, whichever is shorter, on outputs that each carry one sent
       polarization with less than 5 % of the other's power. For every
       modulation, outputs that stay mixed (two streams of equal power on
       each input polarization, at the target's SNR and 10 dB above) and a
       Gaussian output must never raise it, and with both polarizations rotated 45 degrees onto the
       inputs the flag must stay low while either output still holds more
       than 25 % of the other polarization. The flag must also equal the
       chapter's rule applied to the model's outputs.
     - passes
   * - ``model_conv_qpsk``
     - model
     - The converged cases of ``model_conv`` for QPSK at 6.25 and 5.25 dB.
     - written, fails, listed as a known issue
   * - ``eq_reseed_delay``
     - unit
     - The re-seed with the signal 0.7 symbols late: both outputs must end
       on different polarizations at the same delay.
     - see README
   * - ``eq_hysteresis``
     - unit
     - Recentering on tap sets given by the test, one at a time, against the
       model's MUP clock by clock: a late set shifts down, early sets that
       follow before a set within half a symbol do not shift back, the same
       the other way round, ``tap_limit`` at offset +2, no shift in hold or
       with RECENTRE_EN low. The shifts must fall on exactly the results the
       MUP chapter gives, so a missing block fails.
     - see README
   * - ``eq_latency``
     - unit
     - Equalizer loop latency at P = 64 and P = 8 (DR-8).
     - see README
   * - ``cpr``
     - unit
     - The blind search under phase steps, phase noise and additive noise,
       with the winner-jump flag on in the random channels and in the
       directed unwrap steps at a threshold of B/2 (a step of B/2 flagged,
       B/2 - 1 not), compared with the model, whose flags are checked
       against the chapter's rule on its own winners. The directed case
       reads the winners of every lane from the model, so it runs at every
       P. The input scale with ``seq_state``, ``s_dmp_sig_pow`` and
       ``s_dmp_noise_var`` driven and ``m_scale`` compared in every clock:
       seven blocks at low, tiny (the gain limit) and overdriven (the
       multiply saturates) power, the first three closed in FRAME and the
       rest in LOCKED, 2 % suspect beats and a burst of 33,
       targets that follow the DMP's words and ``s_tb_swap``, an entry to
       SIGNAL seven clocks after a block closes and an acq_restart. The
       model's gains are checked against the chapter's rule in every clock.
       The cases of ``cpr``, ``cpr_restart`` and ``cpr_pilot`` get the
       stimulus of one run through all three in that order, because each
       test draws the stimulus of the tests before it again without running
       them.
     - see README
   * - ``cpr_restart``
     - unit
     - An acq_restart at each of the beats 28 to 39 of the directed step
       plan, while the unwrap stages still hold the steps of dropped beats.
       The beats after the restart must start again from quadrant 0, equal
       to the model.
     - see README
   * - ``cpr_pilot``
     - unit
     - Slip turn requests on the FRM's port in a blind stream, with the
       turn tag of every beat. The pilot-aided mode with the timebase driven
       as the FRM drives it (offsets 8 symbols apart, swapped outputs, each
       conjugation, sync lost and found again, one output out of sync, an
       acq_restart in sync), PA_LEN 0, 1, 8 and 15, QPSK and 16QAM with
       200 kHz of laser phase noise at the SNR of the accuracy target (6.25
       and 12.71 dB). The mode tag is checked against the chapter's rule.
       The pilot-aided symbol error rate, taken against the transmitted
       symbols with no quadrant search, may exceed a floating-point
       estimate from the channel's own pilots by at most 10% and three
       standard deviations. MODE.PILOTS and PA_LEN changed with
       acq_restart in traffic, from blind to pilot-aided and back, with the
       winner-jump flag on. Pilot-aided QPSK at PA_LEN 15 restarted in sync
       next to a slot end, once at each clock from two before to three after
       the one in which the slot's phasors reach the angle stage
       (``cpr_restart_slot`` runs these cases alone).
     - see README
   * - ``model_scale``
     - model
     - The scale of the CPR output (design review T-2) at the SNR of the BER
       target, 16QAM and 64QAM with MODE.PILOTS set, at P = 64 and N = 256
       whatever ``SPC`` is, 24 superframes of the example channel's AWGN
       alone (``SCALE_ARGS`` passes ``--without`` to keep impairments). The
       least-squares gain of the CPR output on the transmitted grid, per
       1,024 symbols from the first LOCKED on with the quadrant taken from
       its phase, must lie within 0.5 % of 1.0 in both models.
     - passes: 1.0015 and 1.0000 (16QAM, 64QAM), floating-point model
       1.0012 and 1.0008, 77 s on two processes
   * - ``model_scale_dropout``
     - model
     - The same measure after a 10-beat dropout in LOCKED at P = 64 (design
       review T-4), under the 16-beat LOS debounce, 16QAM and 64QAM: the
       gain over the 32,768 symbols after the FE's 96-beat hold must lie
       within 0.5 % of 1.0. The gain over as many symbols before the
       dropout and the hard-decision bit error rates before and after are
       reported.
     - passes: 16QAM 1.0015, 64QAM 1.0019 with its hard decisions at
       2.70e-2 after against 2.52e-2 before, floating-point model 1.0019
       and 1.0007, since the MUP makes no update on suspect beats and the
       CPR's gain moves only halfway per block in LOCKED
   * - ``foe``
     - unit
     - Coarse estimate across ±Rs/8, derotation, ±Rs/4 correction.
     - see README
   * - ``frm``
     - unit
     - All eight swap, conjugation and quadrant cases, ±1 quadrant per
       symbol ramps, per-polarization offsets up to 8 symbols (DR-7), and a
       leave from the frame states and an acq_restart while in sync, with
       ``CHECKS`` = 0.
     - see README
   * - ``frm_checks``
     - unit
     - The FRM with ``CHECKS`` = 1 against the model clock by clock, with the
       CPR's turns emulated in the loop: slips next to a pilot and at 8170,
       a gained and a lost symbol in LOCKED, a slip under erased pilots,
       16QAM chance matches, a 64QAM slip and a resync. No unerased symbol
       may be off the transmitted frame (DR-5, DR-6, R-2). CPR winner-jump
       flags at the end of a slot, on a pilot, in neighbouring slots and at
       the end of a superframe: exactly the flagged slots and the slots
       after them must be erased there. Pilots received with I exactly 0
       while a waiting slip request leaves them under a correction of 2, a
       payload symbol at -512 under a rotation of 3, and a resync with both offsets below P after a slip of a conjugated
       output, where the beats aligned out of sync must leave the hold as
       the output stage gave them.
     - see README
   * - ``dmp``
     - unit
     - LLRs for the three modulations, erasures, packing, noise variance with
       erased pilots left out (R-4), and the erasure of a polarization
       without a measured scale: after an acq_restart with a measured scale
       in hand, after ``frm_sync`` low in the middle of a superframe and
       between a frame start and its apply beat, with Y measured a
       superframe after X, and with sync lost before the new sums counted a
       symbol. The stimulus checks the model's erasures of these frames
       against the DMP chapter's rule before the design is compared. A
       64QAM clipping burst over a training word and about 200 payload
       symbols behind it (pulled in by 90 to 130 LSB, 3 dB above the BER
       target, after clean frames) must leave no wrong payload bit above
       the cap of ±7 and some wrong bits at it. Each build runs at the
       default SPC and at SPC=64, where the training word is two beats long
       and the cap's compression tree is deepest.
       The bound checker also holds that an unerased symbol has no LLR of 0
       in the slots of its modulation, and that the monitor words change
       only three clocks ahead of ``mon_valid`` or after a restart.
     - see README
   * - ``ctl_unit``
     - unit
     - Registers, PSLVERR, meeting cases, sequencer transitions and timeouts,
       the decision-quality entries, collapse runs and their meeting cases,
       snapshot capture at each tap point, with every read, PREADY, irq and
       output replayed through the model clock by clock.
     - see README
   * - ``ctl_monitors``
     - model (by name)
     - FO_EST, SNR_EST, CD_EST and DGD_EST of the model on nineteen channel
       vectors (QPSK, 16QAM and 64QAM, DGD of 0 to 2 symbols at axes from
       -0.6 to 45 degrees, offsets to ±4.8 GHz, the example's dispersion)
       against the channel's truth and the control chapter's accuracy.
     - see README
   * - ``chan``
     - model
     - Channel model: SNR, framing, Gray map, BER against theory, dispersion,
       and carrier phase jumps against a run without them, sample by sample.
     - see README
   * - ``regs``
     - top
     - Reset values, access types, PSLVERR on both builds, meeting cases, an
       access in the first clock after reset.
     - see README
   * - ``reset``
     - top
     - Reset in mid-traffic from a random initial state (DR-11).
     - see README
   * - ``seq``
     - top
     - Sequencer transitions and fall-backs from directed stimuli.
     - see README
   * - ``fw_customer``
     - top
     - The customer's firmware sequence through DPI-C.
     - see README
   * - ``top_chain``
     - top
     - The scoreboard on a 16QAM vector without dispersion through LOCKED,
       with every monitor read, and a snapshot capture at the CPR tap at
       the first LOCKED. All 8,192 entries are read back over APB, and each
       read is compared with the model by the scoreboard and with the tap
       stream that the scoreboard recorded after the START write.
     - see README
   * - ``acq``, ``los_relock``
     - top
     - Acquisition on a channel-model vector, and relock after loss of signal
       with swapped polarizations.
     - see README
   * - ``dr4``
     - top
     - Dropouts shorter than the LOS debounce at every position in a beat,
       and a clipping burst over a training word, with no unerased LLR wrong
       (DR-4).
     - see README
   * - ``offset_edge``, ``offset_edge_n128``
     - top
     - Acquisition at +4.8 GHz and at -4.8 GHz with dispersion (DR-2): 8
       symbols at N = 32, and the example channel's 48 symbols at N = 128
       against the 2^19-symbol budget (a long test). The scoreboard and the
       LLR check follow.
     - written; ``offset_edge`` fails its bit error rate at both offsets
       and ``offset_edge_n128`` its LLR check, both listed as known issues
   * - ``slip``
     - top
     - Quarter-turn carrier jumps one symbol after a pilot and at symbol 8170
       of a superframe, in LOCKED (DR-5), blind, with the winner-jump flag
       on at 6 test phases. SLIP_CNT must count both, and the LLRs must
       meet the LLR rule, with the floating-point model run with the flag
       on.
     - written, passes
   * - ``shift``
     - top
     - A symbol gained and a symbol lost in LOCKED, for QPSK, 16QAM (blind)
       and 64QAM, with no unerased LLR of a misaligned symbol of the wrong
       sign (DR-6).
     - written, passes
   * - chance pilot match
     - top
     - A chance pilot match after a shift (R-2): ``shift_16qam`` in
       ``shift`` gains and loses a symbol in blind 16QAM, where moved pilots
       match payload symbols one time in four.
     - written, runs in ``shift``
   * - ``ppm1000``
     - top
     - The ADC at +1,000 ppm, so the gearbox idles about once per thousand
       clocks. Every stream equal to the model, and the LLR beats counted at
       the AXI4-Stream port equal to the model's.
     - written, fails, listed as a known issue
   * - ``scan_noise``
     - top
     - A blind scan on noise, which has no clock tone: CD_SCAN falls back to
       SIGNAL with cause CD_FAIL and starts again, every stream equal to the
       model.
     - see README
   * - ``pilot_aided``
     - top
     - Pilot-aided phase recovery in QPSK (MODE.PILOTS on): a symbol gained
       in LOCKED, so that payload symbols move onto pilot positions (R-3),
       and a channel that leaves the CPR outputs swapped with one of them
       conjugated (DR-3). The LLRs must meet the LLR rule, with the
       floating-point model run with the mode on.
       STATUS.PA_X and PA_Y, compared with the model at every read, must be
       0 before FRAME, set in LOCKED and equal to each other.
     - see README. The CPR's own part (swap, conjugation, offsets and sync
       changes of the timebase) runs in ``cpr_pilot``.
   * - ``quality``
     - top
     - The sequencer's decision-quality rules on a 16QAM channel, one run per
       rule with the model alongside: DQ_ENTER at 0 holds FRAME, with
       FRM_SYNC set, until it times out to SIGNAL with cause TIMEOUT and
       never reaches EQ_DD. DQ_ENTER lowered to 0 in EQ_DD holds it until it
       times out and never reaches LOCKED. DQ_COLLAPSE lowered to 0 in EQ_DD
       and in LOCKED falls back to EQ_RDE with cause QUALITY, DQ_CNT 1,
       INT_STATUS.QUALITY (and LOCK_LOST from LOCKED) and ``irq``, and
       EQ_RDE then hands on to FRAME.
     - written, needs the MUP's measure (see README)
   * - ``robust``
     - top (long, by name)
     - The robustness target at P = 8: 16QAM at the SNR of the BER target,
       polarization rotating at 1e-5 rad per symbol and 1% of samples
       clipped, for 2^22 symbols after a lock within the first 16
       superframes. No unerased LLR of a slipped or misaligned symbol may
       have the wrong sign, and no unerased symbol may lie outside a known
       frame alignment. The payload BER is printed without a limit.
       ``ROBUST_SUPERFRAMES`` runs a shorter piece of the same channel.
     - written, fails, listed as a known issue
   * - ``model_lock_long_pilots``
     - model (long, by name)
     - The reference model on the example channel for 72 superframes at
       P = 8 and N = 128, with the FRM checks on and MODE.PILOTS set, for
       QPSK, 16QAM and 64QAM. Each must reach LOCKED within the 2^19-symbol
       budget and give a payload BER of at most 2e-2 on the unerased
       symbols, with no unerased symbol outside a known frame alignment.
       The LLRs must then meet the LLR rule, with the floating-point model
       run on the same vector with the same settings. The share of symbols
       released from LOCKED on is printed.
     - written, fails for 64QAM, listed as a known issue
   * - ``model_robust``
     - model (long, by name)
     - The robustness target on the reference model, with P from ``SPC``
       and N from ``NFFT`` (N = 128 when ``NFFT`` is left at 32, so that
       ``SPC=64 NFFT=256`` gives the product size): QPSK, 16QAM and 64QAM
       with MODE.PILOTS set, on the example
       channel at the SNR of the BER target itself (no margin), for 2^22
       symbols after LOCKED. The vector leaves the 2^19-symbol budget for
       the lock.
       Against the channel's truth, no unerased stretch of the LLR output
       may fit the transmitted symbols turned by a quadrant, so a slip of
       the CPR output that the FRM neither corrects nor erases fails here.
       No unerased symbol may lie outside a known frame alignment or fit
       the transmission one symbol early or late. The CPR's quadrant slips
       in LOCKED, the slips the FRM confirmed and the payload BER are
       printed without a limit. ``--superframes`` runs a shorter piece and
       ``--margin`` a higher SNR, and both fail the length check.
     - written, fails, listed as a known issue
   * - ``model_slots``, ``model_slots_64qam``
     - model
     - The reference model on the example channel for 32 superframes (64 at
       P = 64), P from ``SPC``, FRM checks on, 16QAM and 64QAM. From two superframes
       after LOCKED on, the MEQ and framer outputs are aligned with the
       transmitted symbols, and the RMS radial error of the payload is taken
       per slot, with one gain per polarization and superframe. Slots 2 to 7
       must be within 5 % of the mean of slots 8 to 255, with at least 1,000
       payload symbols in every slot. The AGC gain per slot (from the FE
       output and ADC powers of each beat), the erased share and the
       unerased bit error rate of both groups of slots are printed.
     - ``model_slots`` passes, ``model_slots_64qam`` fails, listed
       as a known issue
   * - ``model_span``
     - model
     - The reference model on the channel of ``llr_span_16qam`` (16QAM at
       the dispersion limit of N = 32) at P = 8 with that case's registers,
       on 16-superframe vectors of seeds 10, 18 and 21. Each must reach
       LOCKED, and the LLRs must meet the LLR rule, with the floating-point
       model run on the same vector. The lowest MEQ output power in LOCKED
       (mean of |y|² over 128 beats) is printed.
     - passes (lowest MEQ output power in LOCKED 31,821, 31,718 and
       31,722, no unerased LLR at ±15 wrong)
   * - ``min_chain``
     - top
     - The build without CDC, 64QAM and snapshot: QPSK and 16QAM without
       dispersion to LOCKED within the budget, with the scoreboard's model in
       the same build, and the LLRs checked against the transmitted bits.
     - see README
   * - ``pdl45``
     - top
     - A 45-degree polarization state with 3 dB and 6 dB of loss on one
       transmitted polarization (DR-7). With EQ_CTRL cleared, both CPR
       outputs in FRAME must carry the same transmitted polarization. With
       EQ_CTRL at its reset value, RESEED_CNT must count a re-seed, the
       outputs must carry different polarizations, and the run must reach
       LOCKED with both polarizations' LLRs equal to the model and checked
       against the transmitted bits.
     - written, fails, listed as a known issue
   * - ``accuracy``
     - model (long, by name)
     - The accuracy target on the reference model at P = 64 and N = 256
       (see Accuracy below): the SNR of a payload bit error rate of 2e-2 on
       the example channel within 1.0 dB of theory and within 0.3 dB of the
       floating-point model, for 16QAM and 64QAM with MODE.PILOTS set. The
       blind search is reported beside it.
     - written, fails, listed as a known issue
   * - ``accuracy_budget``
     - model (long, by name)
     - The penalty budget of the example channel, one impairment added at a
       time, on both models (see Penalty budget below). The budget has no
       limit on its penalties, so it fails when its SNR estimate misses a
       synthetic stream's SNR by more than 0.15 dB, when a run does not
       reach LOCKED or leaves a dump missing, and when the bit error rate
       of the unerased LLR signs exceeds that of hard decisions on the CPR
       output by more than three standard deviations of the count (not
       compared on a collapsed output). With ``BUDGET_ARGS='--margin 0'``
       it also fails when more than 0.3 % of the payload bits are erased in
       aligned and unslipped symbols.
     - written, fails, listed as a known issue: 64QAM collapses from the
       DGD row on and no longer locks in the clock-offset row. The LLR signs
       met their rule in the AWGN rows once the DMP kept unerased LLRs off
       0, and the other rows have not been run since
   * - ``llr_clean_64qam``
     - top
     - 64QAM at 34 dB without dispersion, blind (MODE 2) and with
       MODE.PILOTS (MODE 0x12), RDE_DWELL and DD_DWELL at 256. LOCKED by
       superframe 5, then the LLR rule over the superframes that follow,
       with the scoreboard alongside.
     - passes since the MUP's gain term has half its former strength
       (before, blind, 8 of 39,643 unerased LLRs at ±15 were wrong against
       a bound of 3). With the CPR's half step in LOCKED none of 272,052
       (blind) and 266,883 (pilot-aided) unerased LLRs at ±15 is wrong,
       with the design equal to the model over 9,033 clocks in each
   * - ``llr_span_16qam``
     - top
     - Blind 16QAM at 28 dB with 8 symbols of dispersion, the span limit at
       N = 32 (CD_SPAN 64), tributary delays removed by SKEW (+8, +8, +7,
       -3 samples), tributary gains of +1.0 to +2.5 dB, DC of about 5 codes,
       quadrature errors of 4.2 and -3.7 degrees and swapped polarizations.
       LOCKED by superframe 5, the scoreboard and the LLR rule.
     - passes (none of 185,561 unerased LLRs at ±15 wrong, the design
       equal to the model). Its own vector did not show the equalizer sag
       at this limit, which ``llr_span_sag`` and ``model_span`` were added
       for
   * - ``llr_clip_burst``
     - top
     - Blind 16QAM at 28 dB with five pairs of events in LOCKED, two
       superframes apart: a dropout of 56 symbols, then a 12 dB clipping
       burst of 120 symbols that starts 20 symbols before a training word.
       The scoreboard and the LLR rule over the stretches that the FRM
       releases between the bursts.
     - passes: the design equals the model over 19,173 clocks, LOCKED is
       kept, and none of 665,216 unerased LLRs at ±15 is wrong (the
       floating-point model none of 654,080), so it does not yet show the
       fault it was written for. It stopped at clock 9,393 before the FE
       compared a beat's power drop with the meter after the previous beat
   * - ``llr_clip_16qam``
     - top
     - Blind 16QAM at 28 dB with the ADC at 49 codes RMS, so that 0.65 % of
       the samples clip, -2 GHz, 200 kHz linewidth, the polarization
       state rotating at 1e-5 rad per symbol, 1.03 symbols of DGD, +500 ppm
       and 3.27 symbols of dispersion (CD_SPAN 26), 10 superframes. LOCKED
       by superframe 5, the scoreboard, and the LLR rule with ``--by-kind``.
     - passes: the design equals the model over 10,957 clocks, LOCKED is
       seen at ADC beat 4,632, and none of 246,785 unerased LLRs at ±15 is
       wrong (payload 0 of 235,018, training words 0 of 2,004, pilots 0 of
       9,763). The floating-point model has none wrong of 237,751
   * - ``llr_clip_64qam``
     - top
     - The same channel with blind 64QAM at 34 dB (0.8 % clipped), 0.63
       symbols of DGD and -4.77 symbols of dispersion (CD_SPAN -38).
     - passes: the design equals the model over 10,957 clocks, LOCKED is
       seen at ADC beat 4,632, and none of 182,945 unerased LLRs at ±15 is
       wrong (payload 0 of 170,679, training words 0 of 1,710, pilots 0 of
       10,556). The floating-point model has none wrong of 166,427
   * - ``llr_span_sag``
     - top
     - The channel of ``llr_span_16qam`` on a vector (seed 153) whose weak
       tone walks the timing loop's step off in the fast gear. A slow gear
       that kept that step let the equalizer output power dip to about
       60 % some 1,750 clocks after LOCKED (TED chapter, Gear shift). LOCKED by superframe
       5, the scoreboard, and the LLR rule with ``--by-kind``.
     - passes (none of 181,301 unerased LLRs at ±15 wrong, 45,904
       symbols unerased at a bit error rate of 2.83e-5, the design equal
       to the model)
   * - ``llr_first_scale``
     - top (long, by name)
     - Blind QPSK at 9.25 dB, 3 dB above the SNR of the BER target. The
       firmware writes ACQ_START again 2,048 clocks after each LOCKED, so
       that every LLR checked comes from the first two superframes after a
       LOCKED, when the DMP may still scale by its initial noise variance.
       At least four acquisitions in 32 superframes, the scoreboard and the
       LLR rule.
     - fails, listed as a known issue: the LLR stream equals the model
       through all five restarts, but the framer's erasure stream differs
       at clock 31,439, 16 clocks after the fifth ACQ_START. With the
       scoreboard going on that is the only mismatch, none of 52,969
       unerased LLRs at ±15 is wrong and no unerased symbol lies outside a
       known frame alignment
   * - ``model_scale_first_sync``
     - model
     - 64QAM at 34 dB on the example channel (P = 8, N = 128, 80
       superframes): the framer's scale check must erase at least 256 slots
       by itself (design review V-1's case), neither polarization may stay
       fully erased for more than 2^19 symbols from LOCKED, and the LLR rule
       on the unerased LLRs from LOCKED on.
     - fails, listed as a known issue: the scale check erases 11 slots, so
       the case is not reached, and 87 of 3,612,740 unerased LLRs at ±15 are
       wrong against a bound of 18
   * - ``model_scale_step``
     - model
     - 64QAM at 34 dB (P = 8, N = 32, 91 superframes) with an ADC gain step
       at symbol 200,000 to the end: +0.5 dB and +1.5 dB with 1 % clipping,
       and +1.5 dB with the ADC at 32 codes RMS. The same three checks, the
       release measured from the first aligned beat after the step.
     - fails, listed as a known issue: the 0.5 dB step is absorbed before
       the scale check sees it, and after the 1.5 dB step with clipping both
       polarizations stay erased for 543,056 symbols while LOCKED holds.
       The unclipped 1.5 dB step passes every check
   * - ``ppm1000_reset``, ``ppm1000_reset_long``, ``ppm1000_reset_seeds``
     - top; top (long, by name); model (long, by name)
     - Blind QPSK at 22 dB with the ADC 1,000 ppm fast and TONE_THR at its
       reset value. The requirement is LOCKED within 2^19 symbols, which
       ``ppm1000_reset_long`` checks on the design over 66 superframes and
       ``ppm1000_reset_seeds`` on the bit-exact model on seeds 1 to 6. The
       CI run has 16 superframes and must reach LOCKED by superframe 12,
       over twice the time the same channel takes from 0 to +500 ppm. The
       scoreboard, and the LLR rule once it locks.
     - ``ppm1000_reset`` passes on the design: LOCKED on the second attempt
       (TED chapter, Start steps) at ADC beat 11,704 against the required
       12,288, no scoreboard mismatch in 17,259 clocks and no wrong LLR at
       full magnitude. ``ppm1000_reset_seeds`` passes, 11,402 to 11,403
       clocks after LOS clears on seeds 1 to 6 with LOCKED kept. The long
       run has not been run on the design
   * - ``los_first_attempt``
     - top
     - A loss of signal in FO_COARSE of the first acquisition attempt must not
       cost the lock budget. The light goes for the 300 ADC beats from beat
       1,911 on the example's impairments 3 dB above the SNR of the BER target,
       with 0.87 symbol of DGD, -0.36 symbol of dispersion and the ADC at 49
       codes RMS (0.29 and 0.30 % of the samples clip): blind QPSK at 9.25 dB
       with the ADC 39.8 ppm fast (seed 5), and blind 16QAM at 15.71 dB at +500
       ppm (seed 1), 70 superframes each. The firmware writes MODE, RDE_DWELL
       and DD_DWELL at 256, CD_CTRL manual and CD_SPAN -3, then ACQ_START,
       starts the ADC in the next clock and reads STATUS back to back. LOCKED
       must come within 65,536 clocks (2^19 symbols) of the read that sees LOS
       clear after the vector's loss. Reads come every 4 clocks and at most 12
       apart, so both clocks are known to the distance from the read before,
       which the check prints. The first fall-back to SIGNAL must have cause
       LOS, so that the loss still ends the first attempt. The run ends three
       superframes after LOCKED, or 65,536 clocks after LOS cleared without it.
       The scoreboard over the whole run, and the LLR rule on each polarization
       when those three superframes are in the run (``los_check.py``, then
       ``acq_check.py``).
     - passes (the clean-clone run of the ``make test`` row): in both cases
       the light goes in FO_COARSE and LOS takes the first attempt to SIGNAL
       at clock 2,019, the second attempt starts the timing loop from the
       first one's mean step (TED chapter, Start steps), and LOCKED comes
       4,296 clocks (34,368 symbols) after LOS clears, with RETRY_CNT 0. The
       design equals the model in every compared clock. QPSK leaves none of
       41,342 unerased LLRs at ±15 wrong at a payload bit error rate of
       2.70e-3, and 16QAM 5.35e-3. With the fixed start steps alone the QPSK
       case timed out in EQ_CMA from +1,000 ppm and had not locked when the
       budget ended
   * - ``p4_ppm1000_reset``
     - top (long, by name)
     - The channel of ``ppm1000_reset`` at P = 4 and N = 16 on the build
       without CDC, 64QAM and snapshot, with the same lock requirement
       (LOCKED by superframe 12 of 16), the scoreboard, and the LLR rule
       once it locks.
     - passes on the design: LOCKED on the first attempt at ADC beat 6,792
       and kept to the end, equal to the model over 33,497 clocks, none of
       387,296 unerased LLRs at ±15 wrong
   * - ``p4_clean``, ``p4_clean_long``, ``p4_clean_seeds``
     - top (long, by name); top (long, by name); model (long, by name)
     - The build without CDC, 64QAM and snapshot at P = 4 and N = 16, clean
       blind QPSK at 22 dB: LOCKED within 12 of 16 superframes and kept to
       the end, with the scoreboard and the LLR rule. ``p4_clean_long`` asks
       the same of the design over 66 superframes, and ``p4_clean_seeds``
       asks the bit-exact model on seeds 1 to 6 for LOCKED within 2^19
       symbols and kept.
     - all three pass. ``p4_clean`` on the design: LOCKED at ADC beat
       6,532 and kept, equal to the model over 33,497 clocks, none of
       387,312 unerased LLRs at ±15 wrong. ``p4_clean_long`` on the design:
       LOCKED at ADC beat 6,532 and kept over 66 superframes, equal to the
       model over 135,769 clocks, no slip counted and none of 2,025,712
       unerased LLRs at ±15 wrong. ``p4_clean_seeds``: LOCKED 6,273 clocks
       after LOS clears on seeds 1 to 6 and kept over 66 superframes
   * - ``p4_step``
     - top (long, by name)
     - The same build at P = 4 and N = 16, blind 16QAM at 28 dB with the ADC
       119 ppm fast. Every mean of 600 timing words in LOCKED must lie
       within 10 % of the right step, ppm·2^21·10^-6, which is what the
       ``ted`` test asks of the pull-in. The scoreboard and the LLR rule.
     - fails, listed as a known issue: the means of 600 words in LOCKED lie
       from 154.2 to 420.1 against 249.6. LOCKED comes at ADC beat 6,792
       and is kept, no unerased LLR at full magnitude is wrong, and the
       design equals the model in every clock. Note that the LLR rule lets
       up to 5 wrong LLRs at ±15 pass on this vector, so a swing that leaves
       fewer is caught by the step check alone. A swing faster than 600
       words is not caught, because the timing detector chapter gives no
       limit for shorter means
   * - ``p4_steady``
     - top (long, by name)
     - The same build at P = 4 and N = 16, blind 16QAM at 28 dB in a fixed
       45-degree polarization state with 3 dB of loss on transmitted Y, 19
       superframes, with the ADC running from reset. A steady, clean signal
       must raise no drop event in the FE, so LOCKED must be reached and
       kept (STATUS and INT_STATUS as firmware reads them), and of the
       payload symbols from 2.25 superframes after the LOCKED read to the
       end at most 0.3 % may leave erased, the framer chapter's budget for
       aligned symbols (Scale check). The scoreboard and the LLR rule.
     - passes: LOCKED at clock 6,563 and kept, the design equals the model
       over 39,477 clocks, none of the 214,358 payload symbols in the
       window is erased and none of 971,008 unerased LLRs at ±15 is wrong.
       The seed (28) is one on which the FE's former one-beat drop rule
       fired twice, at ADC beats 13,532 and 32,586
   * - ``top_p64``
     - top (long, by name)
     - The design at the product size, P = 64 and N = 256, on the example
       channel (48 superframes) through LOCKED and some thousands of clocks
       of payload, with the scoreboard and the LLR check of the other
       top-level tests. ``TOP_P64_SPC`` and ``TOP_P64_NFFT`` run another
       size and ``TOP_P64_CHAN`` appends ``chan.py`` options.
     - written, fails, listed as a known issue: equal to the model at
       P = 16 and N = 128 with the 64QAM bit error rate above 2e-2, and
       the build at P = 64 does not fit beside the other jobs (see README)

Accuracy
--------

The accuracy target is judged on the reference model at P = 64 and N = 256
with ``make test TEST=accuracy``. The example channel of the requirements
runs with only its SNR changed, for 16QAM and 64QAM, on a grid of 0.25 dB
above the SNR at which AWGN theory gives a pre-FEC bit error rate of 2e-2
(the exact bit error rate of Gray-coded square QAM, which ``chan.py
--snr-at-ber`` also uses). Theory needs 12.71 dB for 16QAM and 18.43 dB for
64QAM. Every point is one ``chan.py`` vector with the example's seed, long
enough for 2^22 payload bits after a lock within 32 superframes (99
superframes for 16QAM, 77 for 64QAM). The model runs with MODE.PILOTS set,
as the customer's firmware sets it, with the FRM checks on and the span set
by hand (CD_SPAN 384), so that the scan plays no part. The floating-point
model then runs on the same vector, and so does the bit-exact model with
MODE.PILOTS clear. The blind search is reported, but the target is judged on
the pilot-aided mode.

Every payload bit of the LLR output from the first LOCKED clock on is
counted, whether the FRM released it or not. An erased bit, and a bit of a
symbol that cannot be aligned with a transmitted superframe, counts as half
an error, because the FEC sees an LLR of 0 for it. The erased share is
printed beside each point. The SNR for 2e-2 is found by linear interpolation
of log BER between the two neighbouring grid points that bracket it. A point
at which the model leaves LOCKED can lie above 2e-2 between two points below
it, so the highest such pair that was measured is taken. The sweep takes
its next points from the theory curve shifted by the penalty measured so
far, and jumps to the top of its range (6 dB above theory) after a point
that has no LOCKED or a bit error rate above 0.1, where the slope tells
nothing. A point without LOCKED, a failed run, a missing or unparsed
dump or a point with fewer than 2^22 bits fails the test, and so does a
curve that does not cross 2e-2 between -0.5 and +6 dB.

The test runs its points two at a time, each point's vector and runs in one
process. On the shared machine a sweep took 33 minutes at P = 8 and 16
minutes at P = 64, in which the collapsed 64QAM curves took only two points
each. A sweep in which every curve crosses 2e-2 will take longer.

The figures below come from today's model, which meets the target for
16QAM and misses it for 64QAM. The first row is the target's measurement on
the whole example channel at P = 64 and N = 256, pilot-aided runs only
(``ACC_ARGS='--runs fixed_pilots,float_pilots'``), with the CPR's input scale,
the MUP's second-order tracking and its rule for suspect beats, and the
DMP's rule for LLRs that round to 0. The second row is the whole sweep on
the model before the last two rules. The other rows are older sweeps before
the MUP's low-pass start taps (MUP chapter, section Master taps), at
P = 64 without the clock offset (``ACC_ARGS='--without ppm'``) and at P = 8
and N = 128 (``ACC_SPC=8 ACC_NFFT=128``). P = 8 still starts from the spike.

.. list-table:: SNR for a payload bit error rate of 2e-2, in dB above theory
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Run
     - 16QAM, MODE.PILOTS set
     - 16QAM, floating-point model
     - 16QAM, blind search
     - 64QAM
   * - P = 64, N = 256, example channel
     - 13.39 dB (+0.67)
     - 13.38 dB (+0.67)
     - not run
     - 20.88 dB (+2.46), floating-point model 20.92 dB (+2.50)
   * - Same, before the rules for suspect beats and LLRs at 0
     - 13.48 dB (+0.77)
     - 13.38 dB (+0.67)
     - 15.39 dB (+2.68)
     - 21.00 dB (+2.57) with MODE.PILOTS, floating-point model 20.92 dB
       (+2.50); blind search none up to +6 dB
   * - P = 64, N = 256, without the clock offset, spike start
     - 16.37 dB (+3.66)
     - 16.85 dB (+4.14)
     - 16.87 dB (+4.16)
     - none up to +6 dB, where 98.5 % of the payload is erased
   * - P = 8, N = 128
     - 15.14 dB (+2.43)
     - 14.69 dB (+1.98)
     - 18.28 dB (+5.57)
     - none up to +6 dB, where the bit error rate is 0.22 with 39.8 %
       erased (floating-point model 0.12)

Before the CPR's input scale and the MUP's second-order tracking the first
row's sweep gave 14.42 dB (+1.71) with MODE.PILOTS set and 13.96 dB (+1.25)
in the floating-point model, and 64QAM did not reach 2e-2 up to +6 dB.
Before the low-pass start the same sweep gave 14.45 dB
(+1.74) with MODE.PILOTS set and 14.23 dB (+1.52) in the floating-point
model. The floating-point model gained 0.27 dB. The bit-exact model's
figure is set by one point. At +1.5 dB it erased 10.8 % of its payload
(BER 7.0e-2), where the floating-point model erased 0.08 % (BER 1.7e-2), and
the sweep takes the highest crossing that was measured. Its other points,
3.2e-2 at +0.5 dB and 1.6e-2 at +1.75 dB, cross 2e-2 near +1.3 dB. So the
gap of 0.46 dB between the models is that one event, not rounding, and the
16QAM penalty without such events is about 1.3 dB against the 1.0 dB
allowed. 64QAM stays collapsed, because the equalizer does not follow the
rotating polarization state at P = 64 (see the budget below).

Most of the 16QAM penalty is the equalizer's (see the budget below), and the
rest of the curve is rough. At some points up to 4 dB above theory at
P = 64, and at +1.75 and +2.25 dB at P = 8, a model leaves LOCKED once in
the vector, and such a point lies far above its neighbours (0.12 at
+1.75 dB between 2.1e-2 and 1.7e-2 for the floating-point model at P = 8).
Which model loses the lock decides the gap between them, so the gap changes
sign between the two sizes. At P = 64 the 16QAM points at +0.5 dB reached LOCKED only after 27
superframes and fell 2 to 4 % short of 2^22 bits, so the vector now leaves
32 superframes for the lock.

Penalty budget
~~~~~~~~~~~~~~

``make test TEST=accuracy_budget`` adds the example's impairments one at a
time, 1 dB above the SNR of the target, for 16QAM and 64QAM on both models
with MODE.PILOTS set. Each run is 48 superframes long (the P = 8 table below
came from 24) and is measured from its first LOCKED clock on. The rows add, in this order, AWGN, 1 % clipping,
the dispersion, the DGD with the rotating state, the phase noise with the
frequency offset, and the ADC clock offset. The channel model always
quantizes to 8 bits. In the first row the full scale is the largest sample,
which leaves the quantization noise 42.4 dB below the signal, and from the
second row on the full scale clips 1 % of the samples (the quantization
noise alone is then 44 to 46 dB down). Each row gives
three figures:

* the equalizer output SNR, from the MEQ stream dump,
* the SNR after phase recovery, from the CPR stream dump,
* the required-SNR penalty, which is the channel's SNR less the SNR that
  theory needs for the bit error rate measured on the LLRs (counted as in
  the accuracy test).

Both SNRs are Es/N0 with Es the mean energy of the payload grid, as in the
channel model. A stream is aligned with the transmitted symbols in blocks of
4,096 symbols by correlating the products of neighbouring symbols, which a
carrier offset and phase noise leave intact. Either output may follow either
transmitted polarization, conjugated or not. Gain and phase are then fitted
by least squares over blocks of 64 symbols at the MEQ output and 1,024
symbols at the CPR output. The residual counts as noise, scaled by
B/(B - 1) for the one complex gain fitted per block of B symbols, and the
signal is the fitted gain squared times Es. The MEQ output still carries the
carrier, so we take out a frequency fitted to each 4,096-symbol block first,
and the short blocks follow the laser phase, which is not the equalizer's to
remove. The CPR output should carry no carrier phase, so its long blocks take
out only the gain and the quadrant, and the phase error left by the CPR
counts as noise. Crosstalk from the other polarization counts as noise at
both points.

The SNR estimate itself is checked first, on a synthetic stream with the
polarizations swapped, one output conjugated, a 2 GHz offset, 200 kHz of
laser phase noise and AWGN at 12 and 18 dB. It must come within 0.15 dB
(11.98 and 17.90 dB).

Today's figures are in the tables below, the bit-exact model first and the
floating-point model in parentheses. The channel's SNR is 13.71 dB for
16QAM and 19.43 dB for 64QAM. A bit error rate of 0.1 or more is given
instead of a penalty, because the output has then collapsed. The P = 64
tables come from ``make test TEST=accuracy_budget`` on the model with the
MUP's low-pass start taps and the CPR's scale normalization (CPR chapter,
Scale normalization), 17 minutes on two processes beside other jobs. The
P = 8 table is the model before both (P = 8 still starts from the spike,
and earlier fixes to the TED and the MUP's gain term came after it).

.. list-table:: Penalty budget at P = 64, N = 256, 1 dB above the target's SNR, 48 superframes (dB)
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Impairments
     - 16QAM MEQ
     - 16QAM CPR
     - 16QAM penalty
     - 64QAM MEQ
     - 64QAM CPR
     - 64QAM penalty
   * - AWGN alone
     - 13.56 (13.56)
     - 13.44 (13.45)
     - 0.46 (0.39)
     - 19.04 (19.06)
     - 18.92 (18.95)
     - 0.83 (0.71)
   * - + 1 % clipping
     - 13.58 (13.58)
     - 13.46 (13.47)
     - 0.47 (0.40)
     - 19.00 (19.01)
     - 18.86 (18.89)
     - 0.92 (0.78)
   * - + dispersion
     - 13.45 (13.45)
     - 13.32 (13.33)
     - 0.58 (0.51)
     - 18.63 (18.64)
     - 18.48 (18.51)
     - 1.84 (1.67)
   * - + DGD and rotation
     - 12.94 (12.93)
     - 12.79 (12.79)
     - 1.11 (1.02)
     - 11.82 (11.87)
     - 6.50 (6.88)
     - BER 0.50 (0.50)
   * - + phase noise and offset
     - 12.85 (12.85)
     - 12.66 (12.66)
     - 1.26 (1.16)
     - 11.31 (11.36)
     - 5.72 (6.25)
     - BER 0.49 (0.49)
   * - + ADC clock offset
     - 12.76 (12.77)
     - 12.57 (12.58)
     - 1.37 (1.26)
     - no LOCKED (no LOCKED)
     - no LOCKED
     - no LOCKED

The second P = 64 table comes from the same runs. The gain is the
least-squares gain of the CPR output on the transmitted grid, averaged over
its blocks of 1,024 symbols. The hard decisions slice the CPR output at the
grid step D, as the slicer does, after the quadrant of each block is taken
from the phase of its gain, and their Gray bits are compared with the
transmitted ones on the payload symbols of the aligned blocks. The LLR signs
are the bit error rate of the unerased payload LLRs, with an LLR of 0
counted as half an error. The last column is the share of the payload bits
from the first LOCKED clock on that the FRM erased. Every erased bit in
these runs lay in a block of 32 symbols of the FRM output whose
least-squares gain on the transmitted symbols is at least 0.5 with a phase
within 45 degrees, that is in symbols that are neither slipped nor
misaligned.

.. list-table:: Decisions and erasures at P = 64, N = 256, 1 dB above the target's SNR
   :header-rows: 1
   :widths: 24 10 14 16 18 18

   * - Impairments
     - Mod
     - CPR gain
     - Hard decisions
     - LLR signs (LLRs at 0)
     - Erased
   * - AWGN alone
     - 16QAM
     - 0.9999 (1.0005)
     - 1.35e-2 (1.35e-2)
     - 1.41e-2 (1.35e-2), 0.85 %
     - 0.16 % (0.16 %)
   * - + 1 % clipping
     - 16QAM
     - 0.9994 (0.9998)
     - 1.36e-2 (1.36e-2)
     - 1.42e-2 (1.36e-2), 0.85 %
     - 0.16 % (0.16 %)
   * - + dispersion
     - 16QAM
     - 1.0011 (1.0013)
     - 1.46e-2 (1.46e-2)
     - 1.52e-2 (1.46e-2), 0.91 %
     - 0.16 % (0.16 %)
   * - + DGD and rotation
     - 16QAM
     - 1.0032 (1.0034)
     - 1.94e-2 (1.94e-2)
     - 2.03e-2 (1.94e-2), 1.36 %
     - 0.16 % (0.16 %)
   * - + phase noise and offset
     - 16QAM
     - 1.0031 (1.0033)
     - 2.08e-2 (2.08e-2)
     - 2.20e-2 (2.09e-2), 1.50 %
     - 0.17 % (0.17 %)
   * - + ADC clock offset
     - 16QAM
     - 1.0036 (1.0034)
     - 2.17e-2 (2.16e-2)
     - 2.29e-2 (2.17e-2), 1.58 %
     - 0.23 % (0.23 %)
   * - AWGN alone
     - 64QAM
     - 1.0008 (1.0001)
     - 1.67e-2 (1.66e-2)
     - 1.77e-2 (1.66e-2), 1.25 %
     - 0.16 % (0.16 %)
   * - + 1 % clipping
     - 64QAM
     - 1.0016 (1.0009)
     - 1.75e-2 (1.73e-2)
     - 1.85e-2 (1.73e-2), 1.36 %
     - 0.16 % (0.16 %)
   * - + dispersion
     - 64QAM
     - 1.0018 (1.0016)
     - 2.01e-2 (1.98e-2)
     - 2.17e-2 (1.98e-2), 1.76 %
     - 1.45 % (1.45 %)
   * - + DGD and rotation
     - 64QAM
     - 0.929 (0.937)
     - 1.55e-1 (1.53e-1)
     - collapsed
     - collapsed
   * - + phase noise and offset
     - 64QAM
     - 0.922 (0.929)
     - 1.75e-1 (1.67e-1)
     - collapsed
     - collapsed

.. list-table:: Penalty budget at P = 8, N = 128, 1 dB above the target's SNR, 24 superframes (dB)
   :header-rows: 1
   :widths: 22 13 13 13 13 13 13

   * - Impairments
     - 16QAM MEQ
     - 16QAM CPR
     - 16QAM penalty
     - 64QAM MEQ
     - 64QAM CPR
     - 64QAM penalty
   * - AWGN alone
     - 13.01 (13.01)
     - 12.78 (12.77)
     - 1.19 (1.12)
     - 10.84 (10.10)
     - 6.04 (1.88)
     - BER 0.50 (0.50)
   * - + 1 % clipping
     - 12.45 (13.01)
     - 4.98 (12.72)
     - BER 0.19 (1.17)
     - 10.45 (9.81)
     - 2.39 (-2.83)
     - BER 0.50 (0.50)
   * - + dispersion
     - 12.75 (12.75)
     - 12.51 (12.52)
     - 1.50 (1.39)
     - 11.42 (9.83)
     - -4.50 (4.89)
     - BER 0.50 (0.50)
   * - + DGD and rotation
     - 12.61 (12.62)
     - 12.37 (12.37)
     - 1.68 (1.58)
     - 7.64 (8.36)
     - 2.99 (2.14)
     - BER 0.50 (0.50)
   * - + phase noise and offset
     - 5.75 (12.66)
     - -0.32 (12.37)
     - BER 0.45 (1.60)
     - 5.82 (7.91)
     - -1.12 (-2.33)
     - BER 0.50 (0.50)
   * - + ADC clock offset
     - 12.61 (12.64)
     - 12.31 (12.32)
     - 1.76 (1.65)
     - 7.41 (8.52)
     - -0.24 (2.39)
     - BER 0.50 (0.50)

Before the low-pass start the equalizer held most of the penalty at
P = 64, in both models. With AWGN alone its output lay 1.4 dB (16QAM) and
3.3 to 4.0 dB (64QAM) below the channel, and the floating-point model showed
the same. The float build's MUP adapts in integers like the fixed one, so
the floating-point model could not separate the algorithm from the MUP's
own rounding. The cause was the start from a centre spike: at T/2 the band
above 0.6/T holds only noise, the taps there adapt with the noise power as
their eigenvalue, and with one update per 64 symbols they kept the spike's
full gain in that band for the whole run (MUP chapter, section Master taps).
In scratch runs of the model, a DD step twice as large or up to 64 times
smaller, no leakage or less leakage, a rounded step and no DD gain term
each moved the 16QAM output by 0.15 dB or less. A blind step twice as
large gained 0.5 dB on 16QAM and a leakage of 2^-11 per update 0.8 dB,
because both close that band sooner. The low-pass start took the output to
within 0.15 dB (16QAM) and 0.4 dB (64QAM) of the channel, and a smaller
step in LOCKED added only 0.03 dB to it while it broke the 16QAM run on the
whole channel, where the state rotates.

With the low-pass start and the scale normalization, AWGN alone costs
0.46 dB on 16QAM and 0.83 dB on 64QAM at P = 64 (0.39 and 0.71 dB in the
floating-point model), of which the equalizer takes 0.15 and 0.39 dB and
the CPR about 0.1 dB. Before the normalization the same run gave 0.49 and
0.84 dB (0.41 and 0.71 dB) with the same SNRs at the MEQ and the CPR, so
with AWGN alone, where RDE has already brought the gain close to the
constellation's scale, the normalization moves the penalty by 0.03 dB at
most. Clipping costs 0.01 dB on 16QAM and 0.09 dB on 64QAM, and the
dispersion 0.11 dB on 16QAM and 0.92 dB on 64QAM. The DGD of two symbols
with the rotating state costs 0.53 dB on 16QAM, and the phase noise, the
offset and the clock offset 0.26 dB more. So on the whole channel 16QAM is
1.37 dB (1.26 dB) above theory at this margin, against 1.46 dB (1.34 dB)
before the normalization. The CPR output's gain stays within 0.4 % of 1.0
in every row that does not collapse.

The rest of the penalty was the bit error rate of the LLRs against the SNR
after the CPR. When these tables were measured the DMP rounded an LLR with a
small metric to 0, so between 0.85 and 1.8 % of the bit-exact model's
unerased payload LLRs were 0. Each counts as half an error, while a hard
decision on the same symbol is right more often than not, so the LLR signs
lost 4 to 8 % of bit error rate against hard decisions on the CPR output in
every row (the LLR column of the second table), which was most of the 0.07
to 0.17 dB between the two models' penalties. The DMP now gives such an LLR
±1 by its sign (DMP chapter, LLR computation), and 0 marks only an erasure.
The AWGN rows were run again on the model before and after that change
(``BUDGET_ARGS='--rows awgn'``, in the same conditions). Before, 16QAM had
0.87 % of its LLRs at 0 and LLR signs at 1.448e-2 against 1.393e-2 for hard
decisions, and 64QAM 1.38 % at 0 and 1.913e-2 against 1.801e-2. After, no
unerased LLR is 0, and the LLR signs give 1.393e-2 and 1.810e-2, within the
count's spread of the hard decisions. The penalties fell from 0.50 to 0.44 dB
(16QAM) and from 0.99 to 0.88 dB (64QAM), against 0.43 and 0.85 dB in the
floating-point model. The other rows have not been run since the change. At
this margin 0.16 to 0.23 % of
the payload bits are erased, all of them in aligned and unslipped symbols,
except 64QAM with the dispersion at 1.45 %.

At the SNR of the target itself, with AWGN alone
(``BUDGET_ARGS='--margin 0 --rows awgn'``), the CPR output's gain is
1.0003 for 16QAM and 1.0002 for 64QAM (floating-point model 1.0001 and
1.0001), and 0.16 % of the payload bits are erased, all in aligned and
unslipped symbols, within the 0.3 % that the budget allows there. Before
the DMP kept unerased LLRs off 0, the LLR signs gave 2.41e-2 against 2.31e-2
for hard decisions on 16QAM and 2.67e-2 against 2.55e-2 on 64QAM, with 1.50
and 1.73 % of the unerased LLRs at 0 (floating-point model 2.31e-2 and
2.53e-2, equal to its hard decisions).
On the whole example channel at the target's SNR
(``BUDGET_ARGS='--margin 0 --rows ppm --mods 16qam'``), 16QAM locks at
clock 2,862 and erases 0.25 % of its payload bits, again all in aligned and
unslipped symbols, with a penalty of 1.46 dB (1.41 dB). Its LLR signs gave
3.73e-2 against 3.54e-2 (2.62 % of the LLRs at 0) before that change. The CPR output's gain
there is 1.0046, and 1.0054 in the floating-point model, which is outside
the 0.5 % that ``model_scale`` asks with AWGN alone. The gain grows with
the impairments (0.9994 to 1.0011 in the first three rows 1 dB above the
target's SNR, 1.0031 to 1.0036 from the DGD row on), and the cause has not
been found.

64QAM still collapses from the DGD row on, in both models, although its
equalizer output with the DGD and the rotating state rose from 6.5 to
11.8 dB with the normalization. In the clock-offset row it no longer reaches
LOCKED. In a repeat of that row the bit-exact model fell back from EQ_DD to
EQ_RDE at clock 3,146, reached FRAME again and timed out to SIGNAL at clock
4,174. The expected cause is the MUP's decision-quality measure, which
compares at the MEQ's scale while the decisions are now at the slicer's
scale, but that has not been confirmed. In scratch runs
of the model at P = 64 before the normalization, 64QAM with a DGD of two
symbols and a fixed state stayed at 19.0 dB, while the rotating state alone
(1e-5 rad per symbol, no DGD) took the equalizer output through 0.7 to
16 dB and back, with the polarizations mixed at the low points. The MUP
does not follow the rotation at P = 64, where it updates once per 64
symbols. A DD step four times larger did not change this.

The tables above predate the MUP's second-order tracking (MUP chapter,
section Second-order tracking). With it, ``BUDGET_ARGS='--rows fixed,dgd'``
gives 64QAM with the DGD and the rotating state 18.42 dB at the MEQ output,
18.27 dB after the CPR and a penalty of 1.55 dB (1.34 dB), against 18.53 dB,
18.38 dB and 1.98 dB (1.24 dB) with a fixed state, and 16QAM 13.35 dB,
13.22 dB and 0.68 dB (0.60 dB) against 13.39 dB, 13.26 dB and 0.63 dB
(0.55 dB). The other rows have not been measured with it.

At P = 8 (the older table) the 16QAM equalizer output is 0.7 dB below the
channel with AWGN alone from either start, and 64QAM is limited by its
gain loop (MUP chapter, section Gain estimate). The phase noise and offset
row at P = 8 is dominated by one lock loss of the bit-exact model (the
floating-point model lost 0.02 dB there), and so is the clipping row, so a
single 24-superframe run per row is too short to separate these small
penalties from such events. The ADC clock offset costs 0.16 dB on 16QAM at
P = 8.
