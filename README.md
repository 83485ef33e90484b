# Dannevirke-DSP

Dannevirke-DSP is the receive DSP of a dual-polarization coherent receiver
for 38.4 GBd DP-QPSK, DP-16QAM and DP-64QAM. It takes four 8-bit ADC
tributaries at two samples per symbol and delivers 5-bit max-log LLRs to an
external FEC over AXI4-Stream, with P symbols per polarization per clock
(P = 64 at 600 MHz in the product). It is written in Verilog-2005, and the
specification is in `doc/`.

```
 ADC 4x2Px8b ─► fe ─► cdc ─► rsm ─► meq ─► foe ─► cpr ─► frm ─► dmp ─► AXI4-Stream (60P + TUSER)
                        │bins   ▲       ▲│      ▲ │     │▲      │
                        ▼       │       │└─►mup─┼─┼─────┘│      │
                       ted ─────┘ NCO   └──taps─┘ │      │      │
                        └─tone metric─► cdc       └fine──┘ frame timebase, ±Rs/4, swap/conj, slips
 APB3 ◄──► ctl: shadowed registers, sequencer, monitors, snapshot, interrupts ──► irq
```

## Features

| Unit | Built |
|---|---|
| `dvk_fe` | Clip counters, skew removal of ±8 samples, DC removal, AGC, Gram-Schmidt I/Q orthogonalization, LOS with debounce, in-band suspect bit |
| `dvk_cdc` | Overlap-save over NFFT points with a parallel pipelined FFT and IFFT, centred bank with offset shift, double-buffered banks, spectral offset tracker, manual and held settings, blind scan (coarse then fine, scored by the tone metric per bank id, CD_FAIL when no peak stands out) |
| `dvk_ted` | Godard detector over all four polarization products (determinant), PI loop with a frequency term, NCO, tone metric, lock and loss |
| `dvk_rsm` | Cubic Farrow interpolator and gearbox for an ADC 0 to +1,000 ppm fast, overflow by whole symbols |
| `dvk_meq` | 2x2 butterfly of 15 T/2-spaced taps, carry-save lanes, window offset of ±2 symbols |
| `dvk_mup` | CMA, RDE anchored by a quarter of the CMA term, and DD-LMS with leakage, gradients over the first S lanes, beat-number pairing with the phase search, beat store behind a one-read one-write RAM wrapper, tap-centroid recentering and the singular-row re-seed (both off by default, EQ_CTRL) |
| `dvk_foe` | 4th-power coarse estimate with a serial CORDIC, second-order fine loop with a trend term, parallel derotation, ±Rs/4 correction |
| `dvk_cpr` | Blind phase search with 32 (or 16) test phases over 33 symbols, parallel unwrap, fast decision path, slip turns from the FRM |
| `dvk_frm` | Correlation sync with swap, conjugation, quadrant and ±pi/2 ramp resolution, per-polarization offsets, output alignment and erasure; known-symbol checks, slip correction, release rule and hold delay line (parameter `CHECKS`, 1 by default) |
| `dvk_dmp` | Max-log LLRs for Gray QPSK, 16QAM and 64QAM, pilot noise variance per superframe without erased pilots, reciprocal by table, AXI4-Stream output |
| `dvk_ctl` | APB3 with shadowed registers, sequencer with timeouts and fall-backs, interrupts, SNR, offset, dispersion, DGD, slip, retry, re-seed and clip monitors, 4,096-symbol snapshot buffer from the FE, MEQ or CPR tap |

Not built yet: the pilot-aided phase recovery (specified in the CPR
chapter). Recentering and the re-seed are built and compared with the
reference model in the equalizer test, but are off by default until a
top-level run shows them right (see known issues).

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, `dvk_defs.vh` shared definitions, `dvk.f` file list |
| `doc/` | Specification in reStructuredText, `interface.rst` for ports and registers |
| `sw/` | Register header `dvk_regs.h` |
| `model/` | Channel model `chan.py` and the C++ reference model |
| `dv/` | Unit and top-level testbenches, bound checkers, formal harnesses, mutants |
| `syn/` | OpenROAD flow configuration for ASAP7, slice definitions, table generators |

## Build and test

The test command is `make check`. It runs `make lint`, `make elab`,
`make test` and `make formal` side by side, then `make mutants`, at SPC=8 and
NFFT=32. `.ci/run` installs the Python packages of `dv/requirements.txt`
(NumPy and SciPy) in a virtual environment and calls it. The EDA tools
(Verilator 5.052, Yosys with slang, SymbiYosys, Verible, Icarus) and g++ must
be on `PATH`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` at SPC=8, NFFT=32 and slang at that size and at SPC=64, NFFT=256, each on the default build and on the build with CDC, 64QAM and snapshot left out, and a Verible format check |
| `make elab` | Yosys with slang on both builds at SPC=8, NFFT=32: no latch, loop, undriven or multiply driven net |
| `make test [TEST=name] [SEED=n] [VEC=dir] [SPC=p] [NFFT=n]` | Unit and top-level tests, listed in `doc/verification.rst` |
| `make formal` | SymbiYosys proofs of the gearbox, the bank swap, the sequencer and saturation |
| `make mutants` | The deliberate test bugs of `dv/mutants/table.tsv` for the units whose tests pass |
| `make synth SYN_UNIT=module` or `SYN_SLICE=name` | OpenROAD flow synthesis of one module or slice on ASAP7 (outside CI, see `syn/README.rst`) |

Unit tests take their expected values from the C++ reference model, driven
with the stimulus the RTL got. The top-level tests run the same model beside
the design and compare every unit boundary, the LLRs and every register read
clock by clock.

The customer's runs are `python3 model/chan.py ... --out build/vec`,
`make test TEST=acq VEC=build/vec` and `make test TEST=los_relock SEED=4`.

## Measured results

All figures are at SPC=8 on seed 1 unless the row says otherwise, and come
from the make target named in the row. The accuracy and robustness targets
of the requirements have not been met (see known issues).

| Target | Figure |
|---|---|
| `make test TEST=top_chain` | Every unit boundary stream, the taps, decisions, LLRs, erasures, sequencer state and every register read equal to the reference model over 9,341 clocks through LOCKED (16QAM, N=32). With the FRM checks on, LLR bit error rate 1.28e-2 on the 18% of symbols left unerased (floating-point model 1.39e-2), no slipped or misaligned symbol unerased, but 1 wrong LLR at full magnitude against the floating-point model's 0 (fails) |
| `make test TEST=model_lock_long` | Reference model on the example channel (72 superframes, N=128, manual span 48): LOCKED 41,160, 57,552 and 57,552 symbols after LOS clears for QPSK, 16QAM and 64QAM, against the 2^19 budget; LLR bit error rate 8.6e-2, 0.26 and 0.50 (fails) |
| `make test TEST=model_lock_long_checks` | The same with the FRM checks on: LLR bit error rate 6.07e-3 for QPSK on 1.02 million and 1.65e-2 for 16QAM on 3.13 million unerased payload bits, 16 and 39 wrong LLRs at full magnitude, no 64QAM slot released (fails) |
| `make test TEST=model_lock` | Reference model locks on the example channel at 20 superframes: clock 8,342 (16QAM) and 6,293 (QPSK) |
| `make test TEST=model_scan` | Reference model's blind scan on the example channel, 20 seeds, offsets -4.8 to +4.8 GHz: 2,421 clocks in CD_SCAN and +46 to +49 symbols for +48 on every seed at P=64, N=256; at P=8, N=128 the alias at -28.8 symbols on 7 seeds (fails) |
| `make test TEST=cdc_scan` | CDC and TED equal to the reference model in every clock through a blind scan at N=32: a channel without dispersion (-1 symbol found, with a restart and a second scan) and white noise (cd_fail) |
| `make test TEST=cdc_scan_n128` | Equal to the model in every clock of 2 x 17,000 at N=128; +47 symbols found for the example's +48 |
| `make test TEST=cdc_fft` | FFT and IFFT equal to the reference model at N=32 and N=128; 68.0 and 65.1 dB (FFT), 61.8 and 60.0 dB (IFFT) against NumPy |
| `make test TEST=cdc_os` | Error against ideal compensation -20.8 and -20.6 dB at N=32 (span ±8, ±Rs/8); -18.3 to -19.2 dB at N=128 and 56 symbols, against the -20 dB limit (fails) |
| `make test TEST=cdc_os_floor` | Floating-point overlap-save at the span limit: -28.7 dB at N=256, P=64 (64 symbols), -19.4 dB at N=128, P=8 (56 symbols) |
| `make test TEST=ted SEED=n` | Closed loop equal to the reference model clock by clock at N=32 and N=128, DGD 0 and T/2, +500 ppm, for seeds 1 to 5 |
| `make test TEST=gearbox` | Equal to the reference model clock by clock at SPC=8 and SPC=4, no sample lost or duplicated |
| `make test TEST=eq` | Filter and closed MEQ/MUP loop equal to the reference model; output SNR under a rotating Jones matrix with 0.7 symbol DGD 13.9, 18.6 and 23.1 dB for QPSK, 16QAM and 64QAM at 14, 20 and 26 dB input. With EQ_CTRL on, the re-seed fires under 3 dB and 6 dB of PDL at 45 degrees and the outputs end on different polarizations; a ±3.3-symbol delay walk gives 6 recentering shifts both ways and the offset limit at +2 and -2; every output equal to the model |
| `make test TEST=eq_latency` | Equalizer loop 28 clocks (DD) and 18 clocks (CMA, RDE) at SPC=64, against the 32-clock budget; 29 and 18 at SPC=8 |
| `make test TEST=cpr` | Equal to the reference model; symbol error rate 1.04e-4, 7.30e-4 and 1.04e-3 for QPSK, 16QAM and 64QAM at 12, 19 and 25 dB with 200 kHz linewidth |
| `make test TEST=foe` | Equal to the reference model over 13,170 clocks; coarse estimate within 19.6 MHz across ±4.8 GHz |
| `make test TEST=frm` | 41,778 beats and status points equal to the reference model in 14 scenarios, all eight swap, conjugation and quadrant cases, offsets up to 8 symbols apart, a leave from the frame states and a restart in sync (`CHECKS` = 0) |
| `make test TEST=frm_checks` | `CHECKS` = 1 equal to the model in every clock of 35,699 over 8 scenarios (slips next to a pilot and at 8170, gained and lost symbols, slip under erased pilots, 16QAM chance matches, resync); none of 252,690 unerased symbols off the transmitted frame |
| `make test TEST=dmp` | 295,680 LLR fields per build equal to the reference model, whose LLRs `model_dmp` checks against brute-force max-log |
| `make test TEST=ctl_unit` | Every APB read, PSLVERR, PREADY, irq, sequencer state and configuration output equal to the reference model in every clock at SPC=8, 4 (minimal build) and 64, with every register, PSLVERR case, sequencer transition, meeting case and snapshot tap covered |
| `make test TEST=ctl_monitors` | Reference model on seven channels: FO_EST -33 to +169 LSB from the offset at the first latch in LOCKED (limit 600 LSB); SNR_EST within 0.05 dB of its formula; DGD_EST 0.47 and 0.45 symbols for 0.5 and 1 symbol of DGD at 30 degrees, 0.35 and 0.00 with the axes on X and Y |
| `make test TEST=reset` | Resets at random points of traffic from a random initial state, seeds 1 to 7: ports quiet and first access at the bounds of the interface chapter |
| `make test TEST=slip` | Quarter-turn phase jumps after LOCKED: every stream equal to the model over 18,077 clocks, slips corrected, LLR bit error rate 1.15e-2 on the 46% of symbols left unerased, but 18 slipped symbols unerased (31 wrong-sign LLRs) and 16 wrong LLRs at full magnitude against the floating-point model's 5 (fails) |
| `make test TEST=scan_noise` | Blind scan on noise at the top level: cd_fail, fall-back to SIGNAL with cause CD_FAIL and a new scan |
| `make test TEST=ppm1000` | ADC at +1,000 ppm: every stream and the LLR beat count equal to the model, gearbox idle 1.05 per thousand beats; LLR bit error rate 1.20e-2 on unerased symbols, but 13 slipped symbols unerased (20 wrong-sign LLRs), so the test fails |
| `make test TEST=offset_edge_n128` | ±4.8 GHz with the example's 48 symbols of dispersion at N=128: both lock, every stream equal to the model over 74,559 clocks (the LLR check fails) |
| `make test TEST=dr4` | Eight dropouts covering every symbol position of a beat and a 12 dB clip burst over a training word: no unerased LLR wrong at full magnitude (the test fails on the payload bit error rate) |
| `make test` | 37 passed, 0 failed, and the 13 listed known issues failed (`cdc_os`, `cdc_scan_span6`, `eq_reseed_delay`, `model_llr`, `fw_customer`, `top_chain`, `dr4`, `slip`, `shift`, `offset_edge`, `ppm1000`, `pdl45`, `min_chain`), on a clean clone with `.ci/run` |
| `make mutants` | 27 rows of the ten units whose own tests pass: 23 killed by their tests and 4 listed as proved equivalent (M11 by eqy, M16, M30 and M33 by the Yosys equivalence proofs in `dv/mutants/eqy`, which run outside CI). None is waived. The CDC's rows wait for `cdc_os`. Rows that left the table are in `dv/mutants/retired.tsv`. These are deliberate test bugs, each applied to a copy |
| `.ci/run` | 14 minutes 35 seconds and 17 minutes 36 seconds in two runs on clean clones on 8 cores (the second on the final tree), with lint, elab, test, formal and the mutants side by side |
| `make formal` | Gearbox: no loss or duplication, unbounded (abc pdr). Bank swap: bounded, depth 32. Sequencer: leaves every state within its bound and returns after a loss, k-induction. Saturation: never wraps, complete for every input |

### Synthesis

`make synth` at SPC=64, NFFT=256 on ASAP7 at 1.665 ns (slow corner, before
placement, data pins only), one unit, slice or slice in its unit's context
at a time. The full table, with the commands and the runs that were refused
or not finished, is in `syn/README.rst`.

| Run | Cells | Worst slack (ps) | Register to register (ps) |
|---|---|---|---|
| gearbox | 378,504 | +268.1 | +662.6 |
| MEQ lane | 218,828 | +345.9 | +1,064.0 |
| MUP tap, alone and in context | 60,273, 62,392 | -11.8 (from an input), +226.4 | +419.8, +226.4 |
| MUP track | 83,407 | +334.0 | +658.8 |
| CDC bank multiply, alone and in context | 6,958, 7,020 | -57.8 (from an input), +332.6 | +441.0, +332.6 |
| FFT butterfly, alone and in context | 7,888, 4,567 | -79.6 (from the twiddle input), +330.3 | +322.5, +330.3 |
| CDC coefficient lane | 7,068 | +110.7 | +502.2 |
| TED (whole unit, area script) | 503,367 | +655.5 | +655.5 |
| FRM correlator (popcounts as timing models) | 226,781 | +621.0 | +961.1 |
| DMP dimension, scale | 4,758, 5,514 | +69.7, +276.9 | +463.0, +574.8 |
| FOE lane, FOE ramp lane | 3,602, 1,767 | +194.7, +554.9 | +630.2, +709.0 |
| CPR metric | 45,401 | -69.4 (from the unit's symbol input) | +726.2 |
| CPR minimum, prefix, window, unwrap | 3,246 to 15,243 | +406.3 to +887.2 | +753.5 to +1,274.0 |
| Control unit (112 RAM macros) | 70,096 | +131.7 | +131.7 |

## Known issues

Each failing test below stays in the suite and is listed in
`dv/known_issues.txt`, so that it is run and reported without failing CI.

| Issue | Reason |
|---|---|
| Accuracy target not met (`top_chain`, `dr4`, `fw_customer`, `model_llr`, `model_lock_long`, `model_lock_long_checks`, `offset_edge`, `offset_edge_n128`, `pdl45`, `ppm1000`) | Design and model agree, and both lock on the example channel, but the LLRs after LOCKED miss the target. The timing loop jitters about 0.1 sample RMS in LOCKED and can settle on a false frequency there, so the sample phase walks by tens of samples and the equalizer output collapses (QPSK) or loses 1 to 2 dB (16QAM); the phase search slips where it does. In a model run outside the suite, the chapter's loop gains in TIMING and a quarter of them from EQ_CMA on held the phase within 0.5 sample and gave QPSK an LLR bit error rate of 3.7e-3; that change is not made. For 64QAM the equalizer output degrades in LOCKED (DD-LMS on wrong decisions is suspected, not shown), nearly every 64QAM symbol is erased or has LLRs of 0, and `fw_customer` reads SNR_EST 0x80008000. |
| Slips undone between two pilots (`slip`, `ppm1000`, `model_lock_long_checks`, `top_chain`) | The FRM checks are on by default and erase slipped and misaligned stretches that a known symbol shows, but the phase search also slips and slips back between two pilots, which no known-symbol check can see, so a few such symbols leave unerased with confident wrong LLRs. The block therefore does not yet keep its promise of no confident wrong LLR in LOCKED. |
| FRM check weaknesses found by reasoning | SLIP_CNT takes one slip bit from the FRM, so two slips confirmed in one clock count once. A misaligned polarization keeps confirming and correcting slips without releasing anything, so a truly misaligned stream sends chance turn requests to the CPR (35 for QPSK and 43 for 16QAM in about a superframe of a shifted stream), and the residual phase to the FOE takes those turns. The RTL keeps the slot correction per output polarization and the model per CPR output; they disagree when swap or conjugation changes across a resync, and `shift` finds the CPR output a quarter turn from the model's after such a resync. The erasure rates in the FRM chapter come from AWGN theory, not from a run. `frm_checks` runs at P=8 only. |
| Acquisition over budget (`acq`, `model_scan`, `los_relock`) | At N=128 the scan's tone metric repeats every 76.8 symbols of span, so the example's +48 symbols has an alias of equal height at -28.8 inside the whole range. On the customer's vector the first scan picks it, EQ_CMA times out and a second scan finds +49, and LOCKED comes after 566,720 symbols, against 2^19 (524,288). At the product's N=256 the range holds no alias (`model_scan`, 20 seeds). A time-domain check that would tell the two peaks apart is not built. `los_relock` (seed 4) locks, sees LOS set and clear, but does not lock again within the vector. The 20-seed acquisition target has been run only with the model. |
| Timing loop pull-in | A gearbox overflow now clears the TED loop, which fixed the fall-back loop at -4.8 GHz (`offset_edge`). From a cleared loop the pull-in at N=32 takes 5,000 to 15,000 clocks, and in 5 of 20 long model runs the step ended far from the channel's after LOCKED was lost. No unit test drives the TED's overflow input. |
| Blind scan at N=32 (`cdc_scan_span6`) | At N=32 the whole range holds three coarse trials within one 19.2-symbol period of the tone metric, so a +6-symbol channel gives cd_fail. Design and model agree in every clock. |
| `cdc_os` fails at NFFT=128 | At the 56-symbol span limit the error against ideal compensation is -18.3 to -19.2 dB, against -20 dB. A floating-point overlap-save reaches only -19.4 dB there (`cdc_os_floor`), because a block of 2P samples is short against the overlap, so the test asks more than overlap-save gives at that size. |
| Recentering and re-seed (`eq_reseed_delay`, `pdl45`) | Compared with the model only in the `eq` unit test, and off by default. With the signal 0.7 symbols late the re-seed leaves Y one symbol from X. The hysteresis block is exercised by no test. `pdl45` runs with EQ_CTRL = 3 but no re-seed fired. |
| `min_chain` | The scoreboard opens its model without the snapshot setting (the DPI entry has no argument for SNAP_EN yet), so the BUILD register read differs in bit 26 and the scoreboard stops before the build without CDC, 64QAM and snapshot has been shown to lock. |
| Monitors (`ctl_monitors`) | DGD_EST reads below the channel's DGD (0.35 and 0.00 for 0.5 and 1 symbol on the X and Y axes, 0.47 and 0.45 at 30 degrees); the cause has not been found. SNR_EST measures the noise around the nominal corners, so it reads 0.66 to 1.97 dB below the symbols' Es/N0 at amplitudes of 0.89 to 0.96. On one channel (DGD 0.5 on axes 0.6 degrees off X and Y) the model reaches LOCKED with FO_EST 19,000 LSB off. No top-level test reads the snapshot buffer after a capture. |
| CPR request path | The CPR unit test ties the FRM's turn request to 0, so the CPR's receive path runs only at the top level. |
| TED | Seeds 8 and 9 at N=32 with DGD = T/2 end unlocked. Lock at P=64 has not been shown. CI runs seed 1. |
| Synthesis | Two figures fail. The CPR metric misses its input budget at the unit's symbol input by 69.4 ps (registering the input costs the equalizer loop its last spare clock at P=64). The MUP beat store, timed on a copy of its code, fails register to register by 231.8 ps on the unbuffered 54-load address and enable nets into its macros, which layout should buffer. The MUP's re-seed path and the logic around its 60 taps are not timed, nor are the whole FFT, MEQ, CPR, FRM, DMP, FE, FOE and RSM units and the top. No layout (`make pnr`), gate-level run from X or coverage has been run. |
| Pilot-aided phase recovery | Specified in the CPR chapter, not built; PILOTS_ON has no effect, and the pilot-aided cases of the test plan are not written. |
| CI time | `.ci/run` took 14 minutes 35 seconds and 17 minutes 36 seconds in two clean-clone runs on 8 cores, against the ten minutes aimed at, after the second attempt (slow tests and the two top-level builds first, mutants beside the tests). Each top-level Verilator build takes about 7 minutes, and the top-level tests added in this release take about 4 minutes of CPU. |
