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
| `dvk_mup` | CMA, RDE anchored by a quarter of the CMA term, and DD-LMS with leakage, gradients over the first S lanes, beat-number pairing with the phase search, beat store behind a one-read one-write RAM wrapper; tap-centroid recentering and the singular-row re-seed are built but off by default (EQ_CTRL) |
| `dvk_foe` | 4th-power coarse estimate with a serial CORDIC, second-order fine loop with a trend term, parallel derotation, ±Rs/4 correction |
| `dvk_cpr` | Blind phase search with 32 (or 16) test phases over 33 symbols, parallel unwrap, fast decision path, slip turns from the FRM |
| `dvk_frm` | Correlation sync with swap, conjugation, quadrant and ±pi/2 ramp resolution, per-polarization offsets, output alignment and erasure; known-symbol checks, slip correction, release rule and hold delay line are built behind the parameter `CHECKS`, which is 0 by default |
| `dvk_dmp` | Max-log LLRs for Gray QPSK, 16QAM and 64QAM, pilot noise variance per superframe without erased pilots, reciprocal by table, AXI4-Stream output |
| `dvk_ctl` | APB3 with shadowed registers, sequencer with timeouts and fall-backs, interrupts, SNR, offset, dispersion, DGD, slip, retry, re-seed and clip monitors, 4,096-symbol snapshot buffer from the FE, MEQ or CPR tap |

Not built yet: the pilot-aided phase recovery (specified in the CPR
chapter). The FRM checks, recentering and the re-seed are built but switched
off until they are compared with the reference model (see known issues).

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
| `make test TEST=top_chain` | Every unit boundary stream, the taps, decisions, LLRs, erasures, sequencer state and every register read equal to the reference model over 9,305 clocks through LOCKED (16QAM, N=32) |
| `make test TEST=model_lock_long` | Reference model on the example channel (72 superframes, N=128, manual span 48): LOCKED 41,160, 57,552 and 57,552 symbols after LOS clears for QPSK, 16QAM and 64QAM, against the 2^19 budget; LLR bit error rate 0.25, 0.48 and 0.50 (fails) |
| `make test TEST=model_lock_long_checks` | The same with the FRM checks on: LLR bit error rate 7.1e-3 for QPSK and 1.95e-2 for 16QAM on the 12% and 14% of payload bits left unerased, 53 and 98 slips corrected, 36 wrong 16QAM LLRs at full magnitude, every 64QAM bit erased (fails) |
| `make test TEST=model_lock` | Reference model locks on the example channel at 20 superframes: clock 8,342 (16QAM) and 6,293 (QPSK) |
| `make test TEST=cdc_fft` | FFT and IFFT equal to the reference model at N=32 and N=128; 68.0 and 65.1 dB (FFT), 61.8 and 60.0 dB (IFFT) against NumPy |
| `make test TEST=cdc_os` | Error against ideal compensation -20.8 and -20.6 dB at N=32 (span ±8, ±Rs/8); -18.3 to -19.2 dB at N=128 and 56 symbols, against the -20 dB limit (fails) |
| `make test TEST=ted SEED=n` | Closed loop equal to the reference model clock by clock at N=32 and N=128, DGD 0 and T/2, +500 ppm, for seeds 1 to 5 |
| `make test TEST=gearbox` | Equal to the reference model clock by clock at SPC=8 and SPC=4, no sample lost or duplicated |
| `make test TEST=eq` | Filter and closed MEQ/MUP loop equal to the reference model; output SNR under a rotating Jones matrix with 0.7 symbol DGD 13.9, 18.6 and 23.1 dB for QPSK, 16QAM and 64QAM at 14, 20 and 26 dB input |
| `make test TEST=eq_latency` | Equalizer loop 28 clocks (DD) and 18 clocks (CMA, RDE) at SPC=64, against the 32-clock budget; 29 and 18 at SPC=8 |
| `make test TEST=cpr` | Equal to the reference model; symbol error rate 3.1e-4, 5.2e-4 and 8.4e-4 for QPSK, 16QAM and 64QAM at 12, 19 and 25 dB with 200 kHz linewidth |
| `make test TEST=foe` | Equal to the reference model over 13,170 clocks; coarse estimate within 19.6 MHz across ±4.8 GHz |
| `make test TEST=frm` | 32,972 beats and status points equal to the reference model in 12 scenarios, all eight swap, conjugation and quadrant cases, offsets up to 8 symbols apart (`CHECKS` = 0) |
| `make test TEST=dmp` | 295,680 LLR fields per build equal to the reference model, whose LLRs `model_dmp` checks against brute-force max-log |
| `make test TEST=reset` | Resets at random points of traffic from a random initial state, seeds 1 to 7: ports quiet and first access at the bounds of the interface chapter |
| `make test TEST=dr4` | Eight dropouts covering every symbol position of a beat and a 12 dB clip burst over a training word: no unerased LLR wrong at full magnitude (the test fails on the payload bit error rate) |
| `make test` | 33 passed, 0 failed, and the 6 listed known issues failed (`cdc_os`, `ctl_unit`, `model_llr`, `fw_customer`, `top_chain`, `dr4`), on a clean clone with `.ci/run` |
| `make mutants` | 26 rows of the nine units whose own tests pass: 22 killed by their tests, 3 listed as proved equivalent (M16, M30 and M33, by the Yosys equivalence proofs in `dv/mutants/eqy`, which run outside CI) and 1 waived with its reason (M26). The control unit's row is not run while `ctl_unit` fails, and the CDC's rows wait for `cdc_os`. Rows that left the table are in `dv/mutants/retired.tsv` |
| `.ci/run` | 16 minutes 40 seconds on a clean clone on 8 cores: lint, elab, test and formal side by side in about 11 minutes, then the mutants in about 5 |
| `make formal` | Gearbox: no loss or duplication, unbounded (abc pdr). Bank swap: bounded, depth 32. Sequencer: leaves every state within its bound and returns after a loss, k-induction. Saturation: never wraps, complete for every input |

### Synthesis

`make synth` at SPC=64, NFFT=256 on ASAP7 at 1.665 ns (slow corner, before
placement, data pins only), one slice at a time. The full table, with the
runs that were refused or not finished, is in `syn/README.rst`.

| Slice | Cells | Worst slack (ps) | Register to register (ps) |
|---|---|---|---|
| gearbox | 378,504 | +268.1 | +662.6 |
| MEQ lane | 218,828 | +345.9 | +1,064.0 |
| MUP tap | 60,273 | -11.8 (from an input) | +419.8 |
| CDC bank multiply | 6,958 | -57.8 (from an input) | +441.0 |
| FFT butterfly | 7,888 | -79.6 (from the twiddle input) | +322.5 |
| CDC coefficient lane | 7,068 | +110.7 | +502.2 |
| DMP dimension, scale | 4,758, 5,514 | +69.7, +276.9 | +463.0, +574.8 |
| FOE lane, FOE ramp lane | 3,602, 1,767 | +194.7, +554.9 | +630.2, +709.0 |
| CPR minimum, prefix, window, unwrap | 3,246 to 15,243 | +406.3 to +887.2 | +753.5 to +1,274.0 |

## Known issues

Each failing test below stays in the suite and is listed in
`dv/known_issues.txt`, so that it is run and reported without failing CI.

| Issue | Reason |
|---|---|
| LLRs wrong after LOCKED (`top_chain`, `dr4`, `fw_customer`, `model_llr`, `model_lock_long`) | Design and model agree, and both lock on the example channel, but after LOCKED the phase search slips a quadrant every few thousand symbols. With the FRM checks off nothing corrects it, the pilot noise variance is far too high and nearly every LLR is 0. The accuracy target is therefore not met. `fw_customer` also reads SNR_EST and FO_EST outside its limits. |
| FRM checks off by default (`model_lock_long_checks`) | With the checks on, slips are corrected, but a polarization flagged as misaligned confirms no slip and stays erased while the phase search keeps slipping, so most payload is erased and every 64QAM bit. The checks in RTL (`CHECKS` = 1) are not yet compared with the model, and the FRM's request path to the CPR has not been simulated with a real request. Until they are on, the block does not keep its promise of no confident wrong LLRs in LOCKED after a slip or a gained or lost symbol. |
| FRM check weaknesses found by reasoning | SLIP_CNT takes one slip bit from the FRM, so two slips confirmed in one clock count once. A misaligned QPSK stream can confirm a few false slips before misalignment is declared, and a misaligned polarization sends chance turn requests to the CPR (its symbols are erased, but the residual phase to the FOE takes the turns). A training word passing between a slip's confirmation and the CPR's fix can count one extra slip. The erasure rates in the FRM chapter come from AWGN theory, not from a run. |
| Acquisition over budget (`acq`, `los_relock`) | `make test TEST=acq` (the customer's example channel, CD_CTRL = CD_SCAN, N=128) reaches LOCKED after 558,400 symbols, against the 2^19 (524,288) budget, so the acquisition target is missed and the LLR check after it is not reached. The reference model does not have the blind scan yet, so this run is not compared with the model. The scan picked wrong spans near the 56-symbol limit at N=128 in a bench outside the suite. `los_relock` was not run. |
| Recentering, re-seed and the blind scan untested | They are specified and built, but the reference model does not have them and no test in the suite covers them. Recentering and the re-seed are off by default. |
| `cdc_os` fails at NFFT=128 | At the 56-symbol span limit the error against ideal compensation is -18.3 to -19.2 dB, against a -20 dB limit. A floating-point overlap-save with exact coefficients reaches only -19.5 dB there, and the offset estimate costs up to 1.4 dB more. |
| `ctl_unit` fails (it passed before the new control registers) | Its testbench keeps its own register model, which predates BUILD bits 26 and 27, DGD_EST, EQ_CTRL, RESEED_CNT and the snapshot registers, and the clock-by-clock replay through the reference model differs in one FO_EST read after a reset. That register model is a second model of the control unit and is to be replaced by the replay. The control unit's mutant rows are not run in CI until the test passes. |
| Monitors | DGD_EST and the snapshot contents are not compared with the model in any test, and the DGD accuracy on a channel has not been measured. |
| TED | Seeds 8 and 9 at N=32 with DGD = T/2 end unlocked. At +1,000 ppm the loop needs about 4,000 clocks to pull in, and the `ted` stimulus does not show it. Lock at P=64 has not been shown. CI runs seed 1. |
| Synthesis | Three slices miss by up to 80 ps on their input budget only; in their units those inputs come from registers or constants, which a run in context has not yet shown. The MUP beat-store read, the FRM correlator, the TED, the control unit with its snapshot macros and the CPR metric (after the table split) have not been timed. No layout (`make pnr`), gate-level run from X or coverage has been run. |
| Pilot-aided phase recovery | Specified in the CPR chapter, not built; PILOTS_ON has no effect. |
| Test plan cases not written | Acquisition at ±4.8 GHz with dispersion, slip and shift cases, pilot-aided cases, the 45-degree PDL corner, a blind scan with no clock tone. |
| CI time | `.ci/run` took 16 minutes 40 seconds on a clean clone on 8 cores, against the ten minutes aimed at. Each top-level Verilator build takes about 7 minutes of it. |
