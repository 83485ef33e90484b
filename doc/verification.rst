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
only add rows, such as the four on the CPR's pilot-aided path and the TED's
gear shift. The table in ``dv/mutants/table.tsv`` names the test that runs
against each row. A mutant
counts as killed only when that test's simulation fails (an assertion, a
mismatch or the cycle watchdog). A build error or a wall-clock time-out is
not a kill.

The channel vectors that the top-level tests make are written down as
``chan.py`` arguments, one case per file in ``dv/tests/cases``. After every
top-level run with a vector, the LLRs are compared with the transmitted
bits. Besides the floating-point model's bound on wrong LLRs at full
magnitude, the comparison looks for unerased symbols that fit the
transmitted ones turned by a quarter turn or one symbol early or late, which
are slipped or misaligned. No LLR of such a symbol may have the wrong sign.
The rule is given with the top-level testbench.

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
is neither counted nor reported as missed. Lines left out of the figures are
listed with their reason in ``dv/cov/exclusions.txt``. Building with coverage can be turned off with
``COVERAGE=0``, which the mutant runner does.

The cover points are ``cover property`` statements whose labels begin with
``c_``, one per item below, and ``make coverage`` lists each as hit or not.
A point that no run reached fails the target. Covergroups are not used,
because under Verilator ``get_coverage()`` returns 0 and ``binsof`` is
ignored. A missed target fails ``make coverage`` unless
``dv/known_issues.txt`` lists it as ``coverage_lines``,
``coverage_branches`` or ``coverage_points``, and a listed miss is reported
as a known issue, as ``make test`` does with a failing test.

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
       beat.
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
   * - ``cdc_scan``, ``cdc_scan_span6``
     - unit
     - The CDC and TED wired as in the top, clock by clock against the
       model through a blind scan: no dispersion with a restart and a second
       scan, white noise giving cd_fail, and a +6-symbol channel, at N = 32.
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
   * - ``ted``
     - unit
     - Timing lock with an offset and +500 ppm, and at DGD = T/2 (R-1),
       through the gear shift and gearbox overflows.
     - see README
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
       output against the model.
     - see README
   * - ``eq_reseed_delay``
     - unit
     - The re-seed with the signal 0.7 symbols late: both outputs must end
       on different polarizations at the same delay.
     - written, fails, listed as a known issue
   * - ``eq_latency``
     - unit
     - Equalizer loop latency at P = 64 and P = 8 (DR-8).
     - see README
   * - ``cpr``
     - unit
     - The blind search under phase steps, phase noise and additive noise,
       and slip turn requests on the FRM's port in a blind stream, with the
       turn tag of every beat. The pilot-aided mode with the timebase driven
       as the FRM drives it (offsets 8 symbols apart, swapped outputs, each
       conjugation, sync lost and found again, one output out of sync, an
       acq_restart in sync), PA_LEN 0, 1, 8 and 15, QPSK and 16QAM with
       200 kHz of laser phase noise at the SNR of the accuracy target (6.25
       and 12.71 dB). The mode tag is checked against the chapter's rule.
       The pilot-aided symbol error rate, taken against the transmitted
       symbols with no quadrant search, may exceed a floating-point
       estimate from the channel's own pilots by at most 10% and three
       standard deviations.
     - see README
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
       may be off the transmitted frame (DR-5, DR-6, R-2).
     - see README
   * - ``dmp``
     - unit
     - LLRs for the three modulations, erasures, packing, noise variance with
       erased pilots left out (R-4).
     - see README
   * - ``ctl_unit``
     - unit
     - Registers, PSLVERR, meeting cases, sequencer transitions and timeouts,
       snapshot capture at each tap point, with every read, PREADY, irq and
       output replayed through the model clock by clock.
     - see README
   * - ``ctl_monitors``
     - model (by name)
     - FO_EST, SNR_EST and DGD_EST of the model on seven channel vectors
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
     - written, fails, listed as a known issue
   * - ``slip``
     - top
     - Quarter-turn carrier jumps one symbol after a pilot and at symbol 8170
       of a superframe, in LOCKED (DR-5). SLIP_CNT must count both, and no
       unerased LLR of a slipped symbol may have the wrong sign.
     - written, fails, listed as a known issue
   * - ``shift``
     - top
     - A symbol gained and a symbol lost in LOCKED, for QPSK, 16QAM (blind)
       and 64QAM, with no unerased LLR of a misaligned symbol of the wrong
       sign (DR-6).
     - written, fails, listed as a known issue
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
       conjugated (DR-3). No unerased LLR of a slipped or misaligned symbol
       may have the wrong sign, and there may be no more wrong LLRs at full
       magnitude than the floating-point model gives with the mode on.
     - see README. The CPR's own part (swap, conjugation, offsets and sync
       changes of the timebase) runs in ``cpr``.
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
       The LLRs then follow the top-level rule: no more wrong LLRs at full
       magnitude than the floating-point model gives on the same vector with
       the same settings, and no wrong sign on an unerased slipped or
       misaligned symbol. The share of symbols released from LOCKED on is
       printed.
     - written, fails for 64QAM, listed as a known issue
   * - ``model_robust``
     - model (long, by name)
     - The robustness target on the reference model at P = 8 and N = 128:
       QPSK with MODE.PILOTS set and 16QAM in the blind mode, on the example
       channel at the SNR of the BER target itself (no margin), for 2^22
       symbols after LOCKED. The vector leaves 16 superframes for the lock.
       Against the channel's truth, no unerased stretch of the LLR output
       may fit the transmitted symbols turned by a quadrant, so a slip of
       the CPR output that the FRM neither corrects nor erases fails here.
       No unerased symbol may lie outside a known frame alignment or fit
       the transmission one symbol early or late. The CPR's quadrant slips
       in LOCKED, the slips the FRM confirmed and the payload BER are
       printed without a limit. ``--superframes`` runs a shorter piece and
       ``--margin`` a higher SNR, and both fail the length check.
     - written, fails, listed as a known issue
   * - ``min_chain``
     - top
     - The build without CDC, 64QAM and snapshot: QPSK and 16QAM without
       dispersion to LOCKED within the budget, with the scoreboard's model in
       the same build, and the LLRs checked against the transmitted bits.
     - see README
   * - ``pdl45``
     - top
     - 45-degree PDL axis at 3 dB and 6 dB: LOCKED, and both polarizations'
       LLRs equal to the model and checked against the transmitted bits
       (DR-7).
     - written, fails, listed as a known issue
