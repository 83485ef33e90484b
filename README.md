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
| `dvk_fe` | Clip counters, skew removal of ±8 samples, DC removal, AGC, Gram-Schmidt I/Q orthogonalization (loops with the same time constant in symbols at every P), LOS with debounce, in-band suspect bit |
| `dvk_cdc` | Overlap-save over NFFT points with a parallel pipelined FFT and IFFT, centred bank with offset shift, double-buffered banks, spectral offset tracker with fraction bits and a gear shift, manual and held settings, blind scan (coarse then fine, scored by the tone metric per bank id, CD_FAIL when no peak stands out) |
| `dvk_ted` | Godard detector over all four polarization products (determinant), moving sum of the detector matrix over 16 beats at N=16, PI loop with a frequency term and a gear shift to a quarter of the gains from EQ_DD on, a start step per acquisition attempt (the loop's own mean step after a run that held the phase, else the fixed steps 0, +1,000 and +500 ppm in turn), NCO, tone metric, lock and loss |
| `dvk_rsm` | Cubic Farrow interpolator and gearbox for an ADC 0 to +1,000 ppm fast, overflow by whole symbols |
| `dvk_meq` | 2x2 butterfly of 15 T/2-spaced taps, carry-save lanes, window offset of ±2 symbols |
| `dvk_mup` | CMA, RDE anchored by a quarter of the CMA term, a decision-aided gain term in the RDE and DD errors, and DD-LMS with leakage, gradients over the first S lanes, beat-number pairing with the phase search, decision-quality level at the slicer's scale for the sequencer, second-order tap tracking with a velocity per tap part in RDE and DD (EQ_CTRL.TRACK_EN, on after reset), beat store and output store behind one-read one-write RAM wrappers, tap-centroid recentering and the singular-row re-seed (both on after reset, EQ_CTRL) |
| `dvk_foe` | 4th-power coarse estimate with a serial CORDIC, second-order fine loop with a trend term, parallel derotation, ±Rs/4 correction |
| `dvk_cpr` | Input scale per polarization from a decision-free power measure over 2^14 symbols, with a target from the modulation and the DMP's noise variance, moving halfway per block in LOCKED; blind phase search with 32 (or 16) test phases over 33 symbols, parallel unwrap, fast decision path, slip turns from the FRM, winner-jump flag per symbol (CPR_CTRL); pilot-aided mode (MODE.PILOTS) with slot phasors on the FRM's timebase, an estimate that leaves each slot's own known symbols out, CORDIC angle, interpolation between slots and a K_PA-beat delay in RAM |
| `dvk_frm` | Correlation sync with swap, conjugation, quadrant and ±pi/2 ramp resolution, per-polarization offsets, output alignment and erasure; known-symbol checks, slip correction kept per CPR output, turn requests only from a trusted polarization, release rule, scale check of the known symbols for 16QAM and 64QAM, erasure of the two slots at a CPR winner jump and hold delay line (parameter `CHECKS`, 1 by default) |
| `dvk_dmp` | Max-log LLRs for Gray QPSK, 16QAM and 64QAM, pilot noise variance per superframe without erased pilots (one estimate module for the LLR scale and the SNR monitor), reciprocal by table, erasure of a polarization until its noise variance has been measured since frame sync, AXI4-Stream output |
| `dvk_ctl` | APB3 with shadowed registers (FOE_LEN resets to 13 - log2 P), sequencer with timeouts and fall-backs, decision-quality entry and collapse rules, interrupts, SNR, offset, dispersion, DGD, slip, retry, re-seed and clip monitors, 4,096-symbol snapshot buffer from the FE, MEQ or CPR tap |

Recentering, the re-seed and the second-order tracking are on after reset.
The equalizer tests compare them with the reference model, and `pdl45` runs
the re-seed at the top level (see known issues).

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
`make test`, `make formal` and `make mutants` side by side at SPC=8 and
NFFT=32, and `make coverage` after `make test`. `.ci/run` installs the Python packages of `dv/requirements.txt`
(NumPy and SciPy) in a virtual environment and calls it. The EDA tools
(Verilator 5.052, Yosys with slang, SymbiYosys, Verible, Icarus) and g++ must
be on `PATH`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` at SPC=8, NFFT=32 and slang at that size and at SPC=64, NFFT=256, each on the default build and on the build with CDC, 64QAM and snapshot left out, and a Verible format check |
| `make elab` | Yosys with slang on both builds at SPC=8, NFFT=32: no latch, loop, undriven or multiply driven net |
| `make test [TEST=name] [SEED=n] [VEC=dir] [SPC=p] [NFFT=n]` | Unit and top-level tests, listed in `doc/verification.rst` |
| `make formal` | SymbiYosys proofs of the gearbox, the bank swap, the sequencer and saturation |
| `make coverage` | Over every CI test of both builds on a clean clone of the merged tree: 98.7 % of the lines of `rtl/` (2,735 of 2,770), 98.8 % of the branches (1,148 of 1,162), and 112 of 112 cover points hit (the run of the `make test` row). Left out with their reasons in `dv/cov/exclusions.txt`: the line points of constant functions that only elaboration runs (the FFT's twiddle table and bit reversal, the adder tree's level counts), and the entries of the CPR scale's two root tables, of which CI runs read only those near the nominal power |
| `make mutants` | The deliberate test bugs of `dv/mutants/table.tsv` for the units whose tests pass, after one run of every kill test on the unmutated tree, which must fail on nothing but its listed checks |
| `make synth SYN_UNIT=module` or `SYN_SLICE=name` | OpenROAD flow synthesis of one module or slice on ASAP7 (outside CI, see `syn/README.rst`) |
| `make pnr SYN_UNIT=module` | The whole OpenROAD flow on one unit at SPC=4, NFFT=16, then its size, slack at both corners and routing (outside CI) |
| `make pnr-report [PNR_UNITS=...]` | The layout results table of those runs, failing on a missing or unreadable report |
| `make gate_x [GATE_UNIT=module]` | A synthesized netlist (the top by default) started from X in Icarus, reset and released, failing on any unknown control output |

Unit tests take their expected values from the C++ reference model, driven
with the stimulus the RTL got. The top-level tests run the same model beside
the design and compare every unit boundary, the LLRs and every register read
clock by clock.

The customer's runs are `python3 model/chan.py ... --out build/vec`,
`make test TEST=acq VEC=build/vec` and `make test TEST=los_relock SEED=4`.

## Measured results

All figures are at SPC=8 on seed 1 unless the row says otherwise, and come
from the make target named in the row.
The monitor limits of the control chapter and the 2^19-symbol acquisition
budget apply at every P and N that the overview allows, but each figure below
holds only for the sizes its row names, mostly P=8 and P=64, and no other
size has been measured. The accuracy and robustness targets
of the requirements have not been met (see known issues). Three changes alter
every P=8 run: the FE's loops now keep their P=64 time constant in symbols
(FE chapter, Loops), `fe_settled` waits for them with a count of 96·2^E beats
(768 at P=8, so SIGNAL lasts 672 beats longer), and FOE_LEN resets to
13 - log2(P), 10 at P=8 (it was 7), which lengthens FO_COARSE by about 900
clocks. Rows that do not say they were measured after all three keep the
figures of the earlier design.

| Target | Figure |
|---|---|
| `make test TEST=top_chain` | Every unit boundary stream, the taps, decisions, the CPR's jump flags, LLRs, erasures, sequencer state and every register read equal to the reference model over 34,734 clocks through LOCKED at clock 8,783 (16QAM with MODE.PILOTS, N=32, 81,920 symbols), the CPR's input gains and the DMP's noise words included, measured on the design with every change above and the MUP's tracking. LLR bit error rate 4.36e-3 on the 21 % of symbols left unerased (floating-point model 4.23e-3), measured with the CPR's half step in LOCKED (an earlier run before it gave 4.51e-3, floating-point model 4.19e-3). Before `fe_settled` waited 768 beats the 65,536-symbol vector locked at clock 7,691 with 4.85e-3 on 14 % (floating-point model 4.87e-3), and 9.92e-3 on 26 % before the FE's loops and FOE_LEN changed. No slipped or misaligned symbol unerased, no wrong LLR at full magnitude (floating-point model 0). A snapshot of the CPR tap taken at the first LOCKED is read back over APB, all 8,192 entries equal to the model and to the tap stream |
| `make test TEST=model_lock_long` | Reference model on the example channel (72 superframes, N=128, manual span 48, FRM checks off): every modulation locks within the 2^19 budget; LLR bit error rate 3.7e-3 for QPSK, which never leaves LOCKED, but 0.16 and 0.47 for 16QAM and 64QAM, whose turned stretches leave unerased without the checks (fails) |
| `make test TEST=model_lock_long_checks` | The same with the FRM checks on and the blind search, with the winner-jump flag at WJ_THR 6: LLR bit error rate 3.69e-3 for QPSK on 2.08 million and 1.02e-2 for 16QAM on 3.46 million unerased payload bits, no wrong LLR at full magnitude (floating-point model 0 and 0, `check_lock.py --float-bound`), 98.9 % and 84.5 % of the symbols from LOCKED on released, 1.1 % and 1.3 % of the slots erased by the flag alone. Without the flag 0 and 57 wrong LLRs at full magnitude (floating-point model 1 and 31) at 100 % and 85.7 %. The flag's figures come from `check_lock.py --mods 16qam,qpsk` with CPR_CTRL at WJ_EN 1, WJ_THR 6, held in a copy of the control model before the register existed, and before the MUP's gain term; with the gain term and without the flag 16QAM has 48 wrong LLRs at full magnitude. 64QAM, run before the slow gear's mean and guard, releases 96.1 % of its symbols from LOCKED on at 1.33e-2 with no wrong LLR at full magnitude, and the test passes |
| `make test TEST=model_lock_long_pilots` | The same with MODE.PILOTS set and the FRM checks on: QPSK and 16QAM meet every check with no wrong LLR at full magnitude (floating-point model 0 and 0), no slipped or misaligned symbol unerased and every symbol from LOCKED on released in an earlier run. Run before the slow gear's mean and guard, 64QAM passes every check (1.47e-2, floating-point model 1.43e-2, 99.7 % released), but QPSK leaves 20 unerased symbols that fit a turned or shifted transmission with 14 LLRs of the wrong sign (fails, listed, not traced) |
| `make test TEST=model_robust SPC=64 NFFT=256` | Robustness target on the reference model at the product size (example channel at the SNR of the BER target, 1e-5 rad per symbol, 1 % clipped, 576 superframes, MODE.PILOTS set). Measured after the CPR's input scale and the MUP's second-order tracking but before the MUP's rule for suspect beats and the changes merged with it (64QAM in a second run, `MODEL_ROBUST_ARGS='--mods 64qam --pilots 64qam'`, after the first run's vector generation was killed for lack of memory): QPSK reaches LOCKED only at clock 57,289, 3.66 million symbols after LOS clears, so only 1,053,888 symbols follow it against 2^22 (fails the length check). 16QAM and 64QAM reach LOCKED at clocks 2,989 and 2,605 and never leave it. Over the symbols from LOCKED on (more than 2^22 for 16QAM and 64QAM) no modulation leaves a slipped or misaligned symbol unerased or an LLR wrong at full magnitude, and QPSK, 16QAM and 64QAM release 93.3 %, 100.0 % and 99.6 % of them at bit error rates of 2.80e-2, 2.77e-2 and 3.80e-2. Before those changes QPSK never reached LOCKED, and 16QAM and 64QAM left it 16 and 28 times and released 18.7 % and 4.2 %. At P=8, N=128 (`check_robust.py --mods qpsk --pilots qpsk --superframes 528`) pilot-aided QPSK reaches LOCKED at clock 321,902 after nine EQ_CMA timeouts, releases 50.2 % at 3.18e-2 with no LLR wrong at full magnitude, and leaves 82 symbols unerased in 13 eight-symbol windows that fit a turned or shifted transmission (50 wrong-sign LLRs), which are noise on slots whose pilot-aided phase is 25 to 40 degrees off (see known issues). The floating-point model on the same vector, which locks at clock 13,523, leaves 159 such symbols among 3.1 million unerased, the same rate as the 82 among 1.7 million of the fixed-point model. With PA_LEN 15 the fixed-point model gave 403 on that vector. Earlier P=8 runs, not repeated: blind 16QAM with the winner-jump flag (`check_robust.py --mods 16qam --pilots none`, CPR_CTRL held at WJ_EN 1, WJ_THR 6 in a copy) left no slipped symbol unerased at 3.85e-2 on 28.7 % released (414 slipped symbols unerased without the flag), and pilot-aided 16QAM had nothing uncorrected at 4.27e-2 on 99.9 % released. All these runs used the earlier CMA thresholds of `eq_conv` for 16QAM and 64QAM (5030 and 5500, now 5350 and 5750) and have not been repeated; the QPSK threshold is unchanged (fails) |
| `make test TEST=accuracy` | Accuracy target on the reference model at P=64, N=256 on the full example channel (SNR of a payload bit error rate of 2e-2 by a 0.25 dB sweep, at least 2^22 bits a point from the first LOCKED on, an erased bit at half an error), with the MUP's low-pass start taps, the CPR's input scale, the MUP's second-order tracking and its rule for suspect beats, and the DMP's sign for unerased LLRs that round to 0. 16QAM with MODE.PILOTS reaches 2e-2 at 13.39 dB, 0.67 dB above theory (12.71 dB), and 0.01 dB from the floating-point model (13.38 dB), within the 1.0 dB and 0.3 dB allowed (passes). 64QAM with MODE.PILOTS needs 20.88 dB, 2.46 dB above theory (18.43 dB), against 1.0 dB (fails), 0.04 dB below the floating-point model (20.92 dB, +2.50 dB). Every point reached LOCKED. 64QAM left it once at +1.75 dB and erased 11.7 % of its bits there (the floating-point model left it at +0.5 and +2.25 dB), and the other points erased 0.08 to 0.28 %. 15 minutes on one process with `ACC_ARGS='--jobs 1 --runs fixed_pilots,float_pilots'`, so the blind search was not run. On the model before the suspect-beat rule blind 16QAM needed 15.39 dB, and blind 64QAM did not reach 2e-2 up to 6 dB above theory |
| `make test TEST=accuracy_budget` | The example's impairments added one at a time on both models, 1 dB above the target's SNR, 48 superframes (tables in the verification chapter), at P=64 with the MUP's low-pass start taps and the CPR's scale normalization. AWGN alone leaves the equalizer output 0.15 dB (16QAM) and 0.39 dB (64QAM) below the channel and costs 0.46 and 0.83 dB of required SNR (floating-point model 0.39 and 0.71 dB; before the normalization 0.49 and 0.84 dB). On the whole channel 16QAM costs 1.37 dB (1.26 dB; before 1.46 dB). The CPR output's gain on the transmitted grid is 0.9994 to 1.0036 in every row that does not collapse. In that run the bit-exact model's LLR signs lost 4 to 8 % of bit error rate against hard decisions on the CPR output, because 0.85 to 1.8 % of its unerased payload LLRs were 0. The DMP now gives those LLRs ±1 by their sign, and the AWGN rows run again before and after that change (`BUDGET_ARGS='--rows awgn'`, 17 minutes on two processes beside other jobs) went from 1.448e-2 to 1.393e-2 (16QAM) and from 1.913e-2 to 1.810e-2 (64QAM) against hard decisions of 1.393e-2 and 1.801e-2, with no unerased LLR at 0, and their penalties from 0.50 to 0.44 dB and from 0.99 to 0.88 dB (floating-point model 0.43 and 0.85 dB); the other rows have not been run since. 0.16 to 0.23 % of the payload bits are erased, all in aligned, unslipped symbols (64QAM with the dispersion 1.45 %). 64QAM collapses from the row with the DGD and the rotating state on (equalizer output 11.3 to 11.8 dB, 6.5 dB before) and no longer reaches LOCKED in the clock-offset row (fails). 17 minutes on two processes beside other jobs; P=8 not rerun |
| `make test TEST=model_track_sweep` | The MUP's second-order tracking at P=64, N=256 on the budget's DGD row (example channel without phase noise, offset and clock offset, 1 dB above the target's SNR, 48 superframes), 64QAM: equalizer output 18.55 dB with a fixed state, 18.43 dB at 1e-5 rad per symbol and 18.18 dB at 2e-5, LOCKED never left (passes), measured with the MUP's rule for suspect beats (18.53, 18.42 and 18.19 dB before it). The window's signal-band eigenvalues measure 3.00 to 4.03, giving w_n 10.6 times the rotation per beat and a crossover times delay of 0.486 rad at 30 beats. Without V (`--eq-ctrl 3` in `accuracy_budget`) the rotating row collapses 64QAM (12.35 dB against 18.62 dB) |
| `make test TEST=model_dq_figures` | The MUP's decision-quality measure at the slicer's scale on the whole example channel at P=64, N=256 (MUP chapter, Measured figures), and the DQ_THR reset values against it. Measured after the CPR's input scale and the MUP's second-order tracking but before the MUP's rule for suspect beats and the changes merged with it, with 3072 and 3584 (10th to 90th percentile, every 64 clocks): 64QAM 6 dB below the target's SNR does not lock (FRAME 3294-4639), 64QAM at the target's SNR locks but leaves LOCKED twice (FRAME 2783-6669, LOCKED 2559-4859), and 16QAM 3 dB above it locks with FRAME figures of 3157-3474, above DQ_ENTER. These three DQ_ENTER checks fail; 16QAM at the target's SNR (FRAME 2508-2544, LOCKED 2104-2237) and 64QAM 3 dB above it (FRAME 2726-3034, LOCKED 1652-2310) pass. 8 minutes on one process (`DQ_ARGS='--jobs 1'`). The runs with 4096 and 4608 (`--dq-thr`), in which every run locked and only 64QAM 6 dB below the target fell back once, were made before those changes and have not been repeated |
| `make test TEST=model_scale` | The CPR output's least-squares gain on the transmitted grid in LOCKED at the SNR of the BER target (P=64, N=256, AWGN alone, 24 superframes, MODE.PILOTS set), with the MUP's gain term at half its former strength and the CPR's gain moving halfway per block in LOCKED: 1.0015 (16QAM) and 1.0000 (64QAM), floating-point model 1.0012 and 1.0008, hard decisions 2.33e-2 and 2.57e-2, against 1.0 ± 0.5 % (passes). With full steps of the CPR's gain 1.0009 and 0.9999 with 2.34e-2 and 2.68e-2, and with the gain term also at full strength 1.0008 and 1.0008 with 2.34e-2 and 2.78e-2 |
| `make test TEST=model_scale_dropout` | The same gain over the 32,768 symbols after a 10-beat dropout in LOCKED (P=64, under the LOS debounce, after the FE's 96-beat hold), with the MUP making no update on suspect beats (MUP chapter, Suspect beats) and the CPR's gain moving halfway per block in LOCKED (CPR chapter, Update in LOCKED): 16QAM 1.0015 (floating-point model 1.0017), 64QAM 0.9994 (1.0005) with its hard decisions at 2.57e-2 after the dropout against 2.51e-2 before, LOCKED never left (passes, clean-clone CI run of the merged tree). With full steps of the CPR's gain 64QAM gave 1.0058 (fails). Before the MUP's rule for suspect beats, with the gain term at full strength and full steps, it gave 1.0174 (1.0158), 8.65e-2 after the dropout and one exit from LOCKED. 74 s on two processes |
| `make test TEST=top_p64` | At P=16 and N=128 (`TOP_P64_SPC=16 TOP_P64_NFFT=128`, the smallest N that holds the example's 48 symbols of span at P=16) on the full example channel (64QAM with MODE.PILOTS, 48 superframes): every unit boundary stream, the taps, decisions, LLRs, erasures, sequencer state and every register read equal to the reference model over 25,405 clocks, with no mismatch on any stream (`+sb_all`). LOCKED at clock 5,503, back to FRAME three times and LOCKED again each time, LOCKED at the end of the vector. LLR bit error rate 8.0e-2 on the 26,176 unerased symbols (floating-point model 4.86e-2 on 125,088) against 2e-2, no wrong LLR at full magnitude (floating-point model 0) and no slipped or misaligned symbol unerased. The build took 5.1 minutes and 3.7 GB in Verilator and about 13 minutes in under 1 GB for the C++ with two jobs, and the simulation 36 s (298 s under load). At P=64 and N=256 one attempt ran on the full example channel, started with 14.5 GB free on the machine: Verilator held 9.7 GB after two minutes and had written no C++ when the free memory fell under 2 GB after 5 minutes and the build was stopped. The earlier attempts, with coverage, Verilator kept through the compile and the evaluation code in two units (Verilator groups its C++ by its job count), stopped at 4.06 GB in Verilator after 5 min 49 s at P=64, and at P=16 after 17 of 235 C++ files. A build at P=32, N=256 was tried four times: Verilator reached 6.8 GB and had not finished after 9.6 minutes in its longest try, three tries were stopped when the free memory fell under 2 GB and the last was stopped unfinished. So P=64 does not fit beside the other jobs on this machine, and P=16, N=128 is the largest size built and run. (fails) |
| `make test TEST=model_slots` | Reference model on the example channel at P=8, N=128 (32 superframes, FRM checks on, blind search): RMS radial error of the 16QAM payload in slots 2 to 7 after the training word 0.199 of the point spacing against 0.195 in slots 8 to 255, at the MEQ output and at the framer output (ratio 1.02, limit 1.05). No payload of slots 2 to 7 erased, unerased bit error rate 5.7e-3 there and 5.2e-3 elsewhere. With the FE loops as they were before, the ratio was 1.28, 29 % of that payload was erased, and the rest of the superframe had 0.216 at 9.8e-3. `model_slots_64qam` gives 1.11 (was 1.96) and 12,071 of 13,732 slots released (was 268 of 13,220), most of the excess in slot 2 from the ADC clipping of the training word, 1.04 without clipping (fails, see known issues). At P=64, N=256 (`SPC=64 NFFT=256`, 64 superframes), where the FE is unchanged, 16QAM gives 0.202 against 0.202 (ratio 1.00) |
| `make test TEST=model_lock` | Reference model locks on the example channel at 20 superframes: clock 8,343 (16QAM) and 7,318 (QPSK), the same clocks with the start steps as without them |
| `make test TEST=model_span` | Reference model on the channel of `llr_span_16qam` at P=8, N=32 with that case's registers, 16 superframes, seeds 10, 18 and 21: LOCKED at clock 4,480 on each, the lowest MEQ output power in LOCKED 31,821, 31,718 and 31,722 (median about 33,350), no unerased LLR at full magnitude wrong, none with a wrong sign on a slipped or misaligned symbol (passes). The same check over seeds 1 to 24, run by hand (`check_span.py --seeds`), passes on every seed, and one of them (seed 12) still dips to 22,253 in LOCKED for a stretch that the framer erases |
| `make test TEST=llr_span_sag` | The channel of `llr_span_16qam` on seed 153 at P=8, N=32 with its registers: LOCKED at clock 4,683, every stream equal to the model over 9,037 clocks, 45,904 symbols unerased at a payload bit error rate of 2.83e-5 (floating-point model 1.78e-5), none of 181,301 unerased LLRs at full magnitude wrong (limit 5; training word 0 of 1,014, pilots 0 of 5,661), no slipped or misaligned symbol unerased (passes) |
| `make test TEST=model_scan` | Reference model's blind scan on the example channel, 20 seeds, offsets -4.8 to +4.8 GHz: 2,421 clocks in CD_SCAN and +46 to +49 symbols for +48 on every seed at P=64, N=256; at P=8, N=128 the alias at -28.8 symbols on 7 seeds (fails) |
| `make test TEST=cdc_scan` | CDC and TED equal to the reference model in every clock through a blind scan at N=32: a channel without dispersion (-1 symbol found, with a restart and a second scan, then a walk back to CD_SCAN that reloads -1 symbol after FO_COARSE and again after LOCKED, and sweeps again after a reload that did not lock; 11,400 clocks), white noise with a range past the span limit on both sides (cd_fail), and 600 clocks without input that cut a trial short (cd_fail over 8,600 clocks, where the same case without the stretch finds -1 symbol, run by hand) |
| `make test TEST=cdc_bypass` | The build without the compensator (CDC_EN = 0) equal to the reference model in all 2,600 clocks at P=8 with N=32 and at P=4 with N=16, samples, bins, offset and the cd_* outputs, and 2,008 and 2,014 sample beats equal to the input stream delayed by D at a latency of 8L + 5 clocks, as the CDC chapter gives |
| `make test TEST=cdc_scan_n128` | Equal to the model in every clock of three runs at N=128 (17,000, 18,600 and 18,600 clocks): the sweep finds +47 symbols for the example's +48, and after a walk back to CD_SCAN the alias retry and the reuse of a span that got past EQ_CMA load what the CDC chapter gives |
| `make test TEST=model_acq_scan` | Reference model, blind scan on the example channel, 20 seeds at P=8, N=128: LOCKED within 2^19 symbols on 20 of 20. 11 seeds whose sweep found the span lock in 172,296 to 188,688 symbols, 9 that picked the alias lock after the alias retry in 434,568 to 450,960 |
| `make test TEST=model_ppm_p64` | Reference model at P=64, N=256 with the span set: LOCKED 76,608 to 207,808 symbols after LOS clears on the example channel at 0, +500 and +1,000 ppm (seeds 1 to 3), and 158,528 to 183,232 on the acquisition target's channel at +500 and +1,000 ppm (seeds 11 and 12), against the 2^19 budget. The 64-word mean step stays within 5 % of the channel's from 1,512 to 1,650 words after TIMING begins at +500 ppm and 1,728 to 1,899 at +1,000 ppm |
| `make test TEST=model_acq_p64` | Reference model with the blind scan on the example channel at P=64, N=256, 20 seeds, offsets -4.8 to +4.8 GHz: LOCKED 271,936 to 370,304 symbols after LOS clears for QPSK (latest seed 5, -4.8 GHz), 288,320 to 353,920 for 16QAM (seed 9, +4.8 GHz) and 296,512 to 387,456 for 64QAM (seed 10, -4.8 GHz), 20 of 20 each within 2^19, measured after the CPR's input scale and the MUP's second-order tracking but before the MUP's rule for suspect beats and the changes merged with it. The three modulations ran one after the other with `check_acq.py --lock --product --mods ... --jobs 1`, 35 minutes in all |
| `make test TEST=model_ted_jitter` | Sample-phase error of the TED loop in LOCKED against the channel's ADC clock, example channel at +500 ppm, seed 1: 0.025 and 0.022 sample RMS (16QAM, 64QAM) at P=64, N=256, 0.047 and 0.044 at P=8, N=128; walk 0.12, 0.10, 0.21 and 0.23 sample peak to peak; LOCKED never left. Estimated SNR penalty at the BER target's SNR between 0.000 and 0.118 dB at P=64, and between 0.035 and 0.147 dB (16QAM) and 0.122 and 0.457 dB (64QAM) at P=8, for an equalizer that follows everything slower than 4,096 symbols or nothing (TED chapter, Gear shift) |
| `make test TEST=model_ted_entry` | TED model alone on bins of the acquisition target's channel without dispersion (seed 21), taken from TIMING into EQ_DD and LOCKED and held for 2^19 symbols. In the fast gear alone the 64-word mean step stays within 5 % of the channel's from word 1,616 (+500 ppm) and 1,876 (+1,000 ppm) at P=64, N=256. Entering at 1,600 words at +500 ppm the mean step of the slow gear is 1,048.9 for 1,048.6 and the 4,096-symbol mean sample phase moves 0.36 sample peak to peak. Entering at 1,000 words the slow gear starts at 831 (+500 ppm) and 1,781 (+1,000 ppm), and the phase moves 13.1 and 32.1 samples, and at +1,000 ppm from 1,600 words (1,919) 6.4 samples, against half a sample, while the mean step stays within 2.9 %. At P=8, N=32 (+500 ppm from a start of 0, +1,000 ppm from the second attempt's step) every entry at 1,024 words passes (0.07 and 0.06 sample), and so do entries at 64 and 128 words at +1,000 ppm, but at +500 ppm those hold a false step near 510 and move about 265 samples (fails, 2 minutes 20 s) |
| `make test TEST=model_ted_los` | Reference model with a 300-beat loss of light during the first acquisition attempt (the example channel's impairments, QPSK at 9.25 dB or 16QAM at 15.71 dB, ADC 0 to +1,000 ppm fast, MODE 0 or 1, both dwells 256, CD_SPAN -3): 13 cases at P=8, N=32 lock 29,232 to 104,424 symbols after the light returns, and two at P=64, N=256 after 167,616 (+500 ppm, light gone in EQ_CMA) and 60,032 (+39.8 ppm, light gone in LOCKED), against 2^19 (TED chapter, Verification). Before the held-phase start rule the channel of the first case (another seed, 70 superframes, run by hand) locked only after 295,944 symbols (passes, about 7 minutes) |
| `make test TEST=acq VEC=build/vec` | The customer's vector (80 superframes, `chan.py`'s default length, made with the requirements' line) at N=128 with the blind scan (64QAM), on the merged tree with the timing loop's start rule, the FE's drop window and the DMP's short compression path: LOCKED after 182,016 symbols, within the 2^19 budget, every stream equal to the model over 82,699 clocks, payload bit error rate 1.437e-2 on 5,458,068 unerased payload bits (floating-point model 1.418e-2), none of 1,899,919 unerased LLRs at full magnitude wrong and no slipped or misaligned symbol unerased (passes, 806.5 s with the build). An earlier tree, before the slow gear's mean and this work, locked after 181,984 symbols at 1.64e-2 |
| `make test TEST=los_relock SEED=4` | On the merged tree with the timing loop's start rule, the FE's drop window and the DMP's short compression path: LOCKED after 182,016 symbols, LOS set in LOCKED and cleared with the fall-back to SIGNAL, LOCKED again 67,136 symbols after LOS cleared (75,296 on the tree before the start rule, which relocked from the step that locked). Every stream equal to the model over 135,975 clocks, payload bit error rate 1.445e-2 on 9,532,950 unerased payload bits (X 1.464e-2, Y 1.427e-2, floating-point model 1.407e-2), none of 3,316,808 unerased LLRs at full magnitude wrong (limit 17, training word 0 of 42,571 and pilots 0 of 190,399) and no slipped or misaligned symbol unerased (passes, 657.9 s with the build made) |
| `make test TEST=cdc_fft` | FFT and IFFT equal to the reference model at N=32 and N=128; 68.0 and 65.1 dB (FFT), 61.8 and 60.0 dB (IFFT) against NumPy |
| `make test TEST=cdc_os` | Error against ideal compensation -20.8 and -20.6 dB at N=32 (span ±8, ±Rs/8); at N=128 and 56 symbols -19.3 to -19.6 dB, within 0.1 dB of the floating-point overlap-save but above the -20 dB limit, and -32.0 dB at 48 symbols, 3.0 dB from the model with the offset estimate 6 LSB high on average (fails) |
| `make test TEST=cdc_os_p64` | Product size, P=64 and N=256, for 8,192 clocks (the 2^19-symbol acquisition budget) on a record that does not repeat: -28.5 to -28.9 dB at the 64-symbol span limit in all five cases, within 0.1 dB of the floating-point overlap-save with the output word (-28.6 to -28.9 dB), the offset estimate within 8 LSB of the offset from clock 1,334 at the latest; -41.5 dB at 48 symbols against -42.7 dB, a loss of 1.3 dB against the 0.5 dB limit (fails) |
| `make test TEST=cdc_os_floor` | Floating-point overlap-save at the span limit: -28.7 dB at N=256, P=64 (64 symbols), -19.4 dB at N=128, P=8 (56 symbols) |
| `make test TEST=fe` | Equal to the reference model in every clock at P=8 (a power drop at each of the 16 lanes of a beat, and beats 9,000 to 9,399 of `llr_clip_burst`, last suspect output beat 9,332) and at P=4 (the drop at each of 8 lanes, and 20,500 beats of steady 16QAM at 28 dB with 3 dB of PDL whose beat 8,979 falls to 0.18 of the meter: no suspect beat after the initial hold). The drop is judged over max(1, 32/P) beats (FE chapter, Drop window) |
| `make fe-drop-rate` | False drop events per beat on 4,194,304 steady symbols of QPSK, 16QAM and 64QAM (28 dB, 3 dB PDL, dispersion 0 or 48 symbols) through the model: a one-beat window gives up to 5.0e-4 at P=4 and 1.9e-6 at P=8 with dispersion, and 1.7e-5 (16QAM) and 3.7e-5 (64QAM) at P=4 without; the 32-symbol window gives none at P=4, 8, 16 and 64, and 2.8e-20 per beat for Gaussian samples by the saddle point |
| `make test TEST=los_first_attempt` | Light gone for ADC beats 1,911 to 2,210, in FO_COARSE of the first attempt, on the example's impairments 3 dB above the SNR of the BER target at P=8, N=32 (QPSK at +39.8 ppm, 16QAM at +500 ppm): LOS ends the first attempt, the second starts from the first one's mean step, and LOCKED comes 34,368 symbols after LOS clears in both cases, RETRY_CNT 0, every compared clock equal to the model, none of 41,342 unerased QPSK LLRs at full magnitude wrong (bit error rate 2.70e-3; 16QAM 5.35e-3). With the fixed start steps alone the QPSK case had not locked when the budget ended |
| `make test TEST=p4_steady` | Blind 16QAM at 28 dB at P=4, N=16, steady 45-degree state with 3 dB of PDL, on a seed where the one-beat drop rule fired twice: LOCKED at clock 6,563 and kept, equal to the model over 39,477 clocks, none of 214,358 payload symbols in the window erased (limit 0.3 %), none of 971,008 unerased LLRs at full magnitude wrong (long, by name; run on the merged tree before the timing loop's start rule) |
| `make test TEST=ted SEED=n` | Closed loop equal to the reference model clock by clock at N=32 and N=128, DGD 0 and T/2, +500 ppm, through the gear shift at EQ_DD and back and two gearbox overflows per run, and through the start rule: two noise stretches in TIMING that end on the fixed steps 2,097 and 1,049, two short attempts that keep 1,049, and attempts that start from the loop's mean step (715 and 815 at N=32, 758 and 747 at N=128). With the start rule this was run at seed 1 only; seeds 2 to 5, 8 and 9 passed before it. At P=4 and N=16 (`TED_SPC=4 TED_SIZES=16`, seed 1) the model's own premise fails (mean step 1,192.1 for 1,048.6, see `p4_step`), and the testbench run by hand on that stimulus passes, equal over 8,599 clocks. At P=64 and N=256 (`TED_SPC=64 TED_SIZES=256`, seed 1, run by hand before the start rule) equal over 6,917 clocks at both DGD values, mean step 1,048.7 for 1,048.6 |
| `make test TEST=gearbox` | Equal to the reference model clock by clock at SPC=8 and SPC=4, no sample lost or duplicated |
| `make test TEST=eq` | Filter and closed MEQ/MUP loop equal to the reference model; output SNR under a rotating Jones matrix with 0.7 symbol DGD 13.9, 18.6 and 23.1 dB for QPSK, 16QAM and 64QAM at 14, 20 and 26 dB input. With EQ_CTRL on, the re-seed fires under 3 dB and 6 dB of PDL at 45 degrees and the outputs end on different polarizations; a ±3.3-symbol delay walk gives 6 recentering shifts both ways and the offset limit at +2 and -2; every output equal to the model. At the SNR of the BER target and 1 dB below (case `snr`, 1,200 beats each) `eq_conv` and every output beat equal the model in every clock; 16QAM raises the flag at clocks 471 and 786 and 64QAM at 387 and 385, QPSK not, and outputs with two streams on each input polarization 10 dB above the target never raise it. A second restart from 3 clocks before to 8 clocks after an entry to SIGNAL in mid-CMA (case `restart`) strobes the start taps in the clock after each restart and nothing else up to 9 clocks after the last, every output equal to the model; with the MUP checker's earlier rule every case with two restarts stopped on it. The 64QAM convergence case at SPC=8 ends at 23.11 and 23.13 dB against its allowance of 22.22 dB, with the MUP's gain term at half its former strength (21.53 and 21.45 dB at full strength, where the gain estimate rang). Case `scale` (64QAM at 34 dB, no DGD) keeps the output gain of every 64-beat window in the second half of DD between 0.9963 and 1.0019. Case `suspect` (16QAM, 20 dB, TRACK_EN set) puts dropouts in CMA, RDE and DD and a 12 dB clipping burst in DD, each followed by 40 to 60 suspect beats at a wrong input gain: every output, tap set, `eq_conv` and `dq_level` equal to the model, no tap strobe and no new `dq_level` from the suspect beats, and after the DD stretches an output gain of 0.9960 / 0.9994 and 0.9939 / 0.9895 against 0.9893 / 0.9886 and 0.9939 / 0.9912 before, SNR 17.60 / 17.42 and 17.86 / 17.61 dB against 17.02 / 16.91 and 17.71 / 17.67 dB. On a copy of the RTL that updates on suspect beats the checker's `p_dd_suspect_unused` fires, and with it let through the burst leaves the output at a gain of 0.17 / 0.34. RECENTRE_EN cleared while `tap_limit` is high, by COMMIT and by ACQ_START (case `limit_clear`), and RESEED_EN cleared as a re-seed starts (case `reseed_stop`), every output equal to the model and the MUP checker's rules met |
| `make test TEST=model_conv` | MEQ and MUP of the reference model in closed loop at P=8, and at P=64 with `SPC=64`. 16QAM and 64QAM under 0.7 symbols of DGD and a rotating state raise `eq_conv` in EQ_CMA at the SNR of the BER target and 1 dB below, first at update 524 and 638 (16QAM, 12.71 and 11.71 dB) and 384 and 312 (64QAM, 18.4 and 17.4 dB) at P=8, and at 371, 444, 356 and 367 at P=64, with at most 1.6 % (P=8) and 3.0 % (P=64) of the other polarization's power in either output. Outputs that stay mixed (two streams on each input polarization, at the target's SNR and 10 dB above), a Gaussian output and outputs rotated 45 degrees while still mixed never raise it, for every modulation at both sizes. The mean F of each case is in the MUP chapter's table. 47 s at P=8 |
| `make test TEST=model_conv_qpsk` | The converged cases of `model_conv` for QPSK: at 6.25 dB the flag rises at update 2,134 of 5,998 at P=8 (mean F 3562 against the threshold 3580) and never in 4,095 updates at P=64 (3593), and at 5.25 dB never (3800 and 3864) (fails) |
| `make test TEST=eq_reseed_delay` | 6 dB PDL at 45 degrees with the signal 0.7 symbols late: the re-seed takes R = 13 from filter 1 where the whole X row gives 14, and both outputs end on different polarizations at the same delay (13.4 and 7.8 dB, the weaker polarization 6 dB down), every output equal to the model |
| `make test TEST=eq_hysteresis` | 18 tap sets given to the recentering one at a time, equal to the model in all 400 clocks: shifts at exactly the 5 results the MUP chapter gives, none at the 4 results its block holds back, `tap_limit` at offset +2, none in hold or with RECENTRE_EN low. A copy without the block shifts at those 4 results and fails |
| `make test TEST=eq_latency` | Equalizer loop 28 clocks (DD) and 18 clocks (CMA, RDE) at SPC=64, against the 32-clock budget; 29 and 18 at SPC=8 |
| `make test TEST=cpr`, `cpr_restart`, `cpr_pilot` | The CPR unit test in three parts that CI runs side by side, each case with the stimulus of one run through all three (every stimulus file equal to that of the single test). Alone on the shared machine with two build jobs, `cpr` took 410 s with both testbench builds, `cpr_restart` 407 s and `cpr_pilot` 499 s on the B=32 build, against 1,219 s for the single test. Equal to the reference model in every clock, blind, with FRM slip requests and pilot-aided; blind symbol error rate 1.04e-4, 7.30e-4 and 1.04e-3 for QPSK, 16QAM and 64QAM at 12, 19 and 25 dB with 200 kHz linewidth; pilot-aided 4.95e-2 (QPSK, PA_LEN 8) and 8.82e-2 (16QAM, PA_LEN 15) at 6.25 and 12.71 dB against floating-point targets of 4.95e-2 and 8.80e-2. Winner-jump flags equal to the model in the random channels, the directed unwrap steps (a step of B/2 flagged, B/2 - 1 not) and the pilot-aided cases, and MODE.PILOTS and PA_LEN changed with acq_restart in traffic, blind to pilot-aided and back. Pilot-aided restarts in sync at six clocks around a slot end equal to the model (`make test TEST=cpr_restart_slot` alone, 3 minutes). At SPC=64 every case passed in one run of all three parts, and the three tests have not been run at that size, its directed case reading the winners of all 64 lanes from the model. The bound checker also holds the chapter's rule that reset clears the registered CPR_CTRL (passed at SPC=8 after it was added) |
| `make test TEST=foe` | Equal to the reference model over 13,170 clocks; coarse estimate within 19.6 MHz across ±4.8 GHz |
| `make test TEST=frm` | 41,778 beats and status points equal to the reference model in 14 scenarios, all eight swap, conjugation and quadrant cases, offsets up to 8 symbols apart, a leave from the frame states and a restart in sync (`CHECKS` = 0) |
| `make test TEST=frm_checks` | `CHECKS` = 1 equal to the model in every clock of 68,790 over 15 scenarios (scale steps of 15 % down and back and 15 % up on the other output with 16QAM, a 15 % sag and a 30 % burst over three pilots with 64QAM, with no symbol 10 % or more off the scale left unerased, slips next to a pilot and at 8170, gained and lost symbols, slip under erased pilots, 16QAM chance matches, resync, swap and conjugation changed across two resyncs with a slip outstanding, pilot-aided beats with turned known symbols, CPR winner-jump flags, which erase exactly their 9 slots and the slots after them, pilots with I exactly 0 under a waiting slip correction and a symbol at -512 under a rotation of 3, and a resync with both offsets below P); none of 383,482 unerased symbols off the transmitted frame, and no turn request from a misaligned polarization. The last two scenarios fail on the design before the hold kept its sync bit and the checks sorted each correction on its own, and the -512 symbol on the model before its turns were made in one step. P=4 passed by hand with every scenario (119,474 clocks); P=64 passed by hand with every scenario (`make test TEST=frm_checks SPC=64`, 9,082 clocks); P=4 has not been rerun since the scale check |
| `make test TEST=dmp` | 380,160 LLR fields per build equal to the reference model (303,360 before the erasure for an unmeasured scale), with a restart while a scale is measured, `frm_sync` low mid-superframe and between a frame start and its update, Y measured a superframe after X, and sync lost before the new sums counted a symbol; `model_dmp` checks the model's LLRs against brute-force max-log and its scale erasures against the DMP chapter's rule Restarts with unerased beats in flight at every pipeline position after an apply beat and after a frame start, whose beats all leave erased (7,720 beats, 741,120 fields). The suite runs both builds at the default SPC and at SPC=64, where all 8,600 beats (6,604,800 LLRs per build) equal the model, in 5 min 21 s on 8 shared cores (SPC=64 builds 2.6 min each, side by side). At SPC=4 and 16 (`make test TEST=dmp SPC=n DMP_SIZES=n`, run by hand) all beats of both builds equal the model as well. The clipping burst over a training word leaves no payload bit wrong above the cap at SPC=4, 8, 16 and 64 (SPC=64: 0 of 3,030 for 64QAM with 439 wrong at ±7, 0 of 2,020 for 16QAM with 496 at ±7) |
| `make test TEST=ctl_unit` | Every APB read, PSLVERR, PREADY, irq, sequencer state and configuration output equal to the reference model in every clock at SPC=8, 4 (minimal build) and 64 (54,699, 45,106 and 47,805 clocks), with every register (the reset value of FOE_LEN at each P and EQ_CTRL.TRACK_EN through COMMIT and ACQ_START included), PSLVERR case, sequencer transition (the decision-quality fall-backs from EQ_DD and LOCKED included), decision-quality entry held and timed out, meeting case and snapshot tap covered |
| `make test TEST=ctl_monitors` | Reference model on nineteen channels (QPSK, 16QAM and 64QAM, DGD of 0 to 2 symbols with the axes at -0.6 to 45 degrees, ±4.8 GHz, the example's dispersion) with FOE_LEN at its reset value of 10 at P=8: 17 of 19 channels meet every limit. DGD_EST means within 0.15 symbol of the channel's DGD (1.000 for 1 symbol on the X and Y axes, 1.990 for 2, 0.59 to 0.63 for 0.5, 1.36 and 1.40 for 1.5; limit 0.25); SNR_EST within 0.08 dB of its formula, a measure at the first latch in LOCKED on all 19 channels, and on average -0.58 to -0.05 dB from the framer output's Es/N0 for QPSK and 16QAM but -1.88 and -1.27 dB for 64QAM (limit 1 dB; -2.37 and -1.72 dB when the test's rules ran those two cases again alone on the current design); FO_EST -46 to +252 LSB from the offset at the first latch in LOCKED, -391 and -155 on 64QAM (limit 600 LSB). 18 minutes on two processes beside other jobs (fails on the two 64QAM channels) |
| `make test TEST=reset` | Resets at random points of traffic from a random initial state, seeds 1 to 7: ports quiet and first access at the bounds of the interface chapter |
| `make test TEST=slip` | Quarter-turn phase jumps after LOCKED, blind search with the winner-jump flag at WJ_THR 6: every stream equal to the model, the CPR's jump flags included, over 18,081 clocks, LOCKED at ADC beat 10,375 (required by 11,264, before the first jump), SLIP_CNT 4, no slipped symbol unerased, LLR bit error rate 4.25e-3 on the 38 % of symbols left unerased (floating-point model 4.07e-3), no wrong LLR at full magnitude (floating-point model 0), measured after `fe_settled` waited 768 beats. Before that 4.42e-3 on 63 %. Before the FE's loops kept their P=64 time constant, on a copy whose control unit and model held CPR_CTRL at WJ_EN 1, WJ_THR 6: 9.04e-3 on 45 %, 11 wrong LLRs at full magnitude against 6 without the flag |
| `make test TEST=pilot_aided` | Pilot-aided QPSK (MODE.PILOTS, PA_LEN 8): a symbol gained in LOCKED, and a channel that leaves the CPR outputs swapped and one conjugated. Measured after `fe_settled` waited 768 beats: LOCKED at ADC beat 6,556 in both (the first required by 7,168, before the gained symbol), every stream equal to the model over 13,133 and 10,949 clocks, LLR bit error rate 3.03e-3 and 3.33e-3 (floating-point model 3.05e-3 and 3.21e-3; before the change 3.76e-3 and 3.79e-3), no slipped or misaligned symbol unerased, no wrong LLR at full magnitude (floating-point model 0 and 0). STATUS.PA_X and PA_Y set in every read in LOCKED (15 of 15 and 14 of 14), never before FRAME, equal to the model at every read |
| `make test TEST=min_chain` | Build without CDC, 64QAM and snapshot: 16QAM and QPSK without dispersion LOCKED at ADC beats 9,301 and 6,475 with every stream equal to the model over 13,649 clocks each; LLR bit error rate 4.61e-3 and 3.28e-3 (floating-point model 4.35e-3 and 3.17e-3), no wrong LLR at full magnitude, measured after `fe_settled` waited 768 beats (9.94e-3 and 3.71e-3 before the FE's loops kept their P=64 time constant) |
| `make test TEST=robust` | Robustness target at the top level, 16QAM with MODE.PILOTS at the SNR of the BER target, 1e-5 rad per symbol, 1 % clipped, 2^22 symbols (528 superframes, without the scoreboard): LOCKED at ADC beat 12,536, no unerased slipped or misaligned symbol, 97.8 % of symbols unerased at 3.96e-2 (floating-point model 3.76e-2), but 1 unerased LLR wrong at full magnitude against the floating-point model's 0. The design's run came from `make test-robust` on the final tree; its floating-point run and check were repeated by hand with the target's own commands after a full disk stopped them (fails) |
| `make test TEST=scan_noise` | Blind scan on noise at the top level: CD_SCAN from clock 835 to 7,403, then SIGNAL with cause CD_FAIL and INT_STATUS.CD_FAIL set, and CD_SCAN again at clock 7,411, with every stream equal to the model over 7,405 clocks. Before `fe_settled` counted 96·2^E beats (FE chapter, Power meter, LOS and suspect bit) the scan began at clock 163, while the FE's slower loops were still settling, and left CD_SCAN to TIMING |
| `make test TEST=ppm1000` | ADC at +1,000 ppm: every stream and the LLR beat count equal to the model, gearbox idle 0.77 per thousand beats; LOCKED at ADC beat 11,704 of 14,336, LLR bit error rate 4.43e-3 on the 21 % of symbols left unerased, no slipped or misaligned symbol unerased, no wrong LLR at full magnitude, measured after `fe_settled` waited 768 beats (9.97e-3 and 1.05 per thousand before the FE's loops kept their P=64 time constant). The floating-point model times out of FRAME at clock 11,487 on this vector and releases nothing, so its bound on wrong LLRs at full magnitude is 0 |
| `make test TEST=llr_clip_burst` | Five dropouts and 12 dB clipping bursts over training words in LOCKED (16QAM, P=8, N=32): every stream equal to the model over 19,173 clocks, LOCKED kept, bit error rate 0 on 640,964 unerased payload bits and none of 665,216 unerased LLRs at full magnitude wrong (floating-point model none of 654,080), so it does not show the fault it was written for (clean-clone run of the `make test` row) |
| `make test TEST=llr_clip_16qam`, `llr_clip_64qam` | The example channel's impairments at 28 dB (16QAM) and 34 dB (64QAM) with about 1 % of the ADC samples clipped, P=8, N=32, in the clean-clone run of the `make test` row: LOCKED at ADC beat 4,632, every stream equal to the model, and none of 242,434 and 175,779 unerased LLRs at full magnitude wrong (training word 0 of 2,009 and 1,891, pilots 0 of 9,762 and 10,219), payload bit error rate 6.6e-6 and 1.02e-3 (floating-point model 1.02e-5 and 9.77e-4, also none wrong), with the open reach of the DMP's cap holding every earlier beat. On the tree before the DMP's cap for compressed points they failed with 4 training-word LLRs and 26 LLRs wrong at full magnitude |
| `make test TEST=model_scale_first_sync`, `model_scale_step` | 64QAM at 34 dB on the reference model, P=8: release of LLRs within 2^19 symbols and the bound on wrong LLRs at full magnitude, from the first sync on the example channel and after ADC gain steps of 0.5 and 1.5 dB in LOCKED (both fail, see known issues) |
| `make test TEST=offset_edge_n128` | ±4.8 GHz with the example's 48 symbols of dispersion at N=128: both lock, every stream equal to the model over 74,559 clocks (the LLR check fails) |
| `make test TEST=dr4` | Eight dropouts covering every symbol position of a beat and a 12 dB clip burst over a training word (64QAM): LOCKED after 7,348 ADC beats, within the budget, over 49,880 clocks, payload bit error rate 1.051e-2 on 635,206 unerased symbols (floating-point model 1.038e-2), no unerased LLR wrong at full magnitude (floating-point model 0), in the clean-clone run of the `make test` row with the FE's 32-symbol drop window, measured with the CPR's half step in LOCKED (CPR chapter, Update in LOCKED). An earlier run with the MUP's rule for suspect beats, before the half step, gave 1.21e-2 on 638,612 (1.10e-2). Run with the scoreboard (`+model`, `+adc_late=1`) every stream equals the model over 49,893 clocks and the LLR check gives the same result. Before that rule the clip burst took the equalizer's gain to 0.64, and with the CPR's scale one block late 38 LLRs were wrong at full magnitude against the floating-point model's 7 |
| `make test TEST=quality` | The sequencer's decision-quality rules at the top level with the MUP's real measure: DQ_ENTER 0 holds FRAME (with FRM_SYNC) and then EQ_DD until their timeouts with cause TIMEOUT, and DQ_COLLAPSE 0 written in EQ_DD and in LOCKED falls back to EQ_RDE with cause QUALITY, DQ_CNT 1, INT bit 11 and `irq`, then on to FRAME; every stream equal to the model in all four runs |
| `make test TEST=shift` | A gained and a lost symbol in LOCKED. Every stream of all three cases equal to the model in every clock (clean-clone CI run of the merged tree). QPSK 3.05e-3 (floating-point model 3.11e-3), blind 16QAM 4.20e-3 (4.40e-3) and 64QAM 1.39e-2 (1.35e-2) on the unerased symbols, with no wrong LLR at full magnitude and no slipped or misaligned symbol unerased. Before the CPR scale and MUP merges the 16QAM case showed the FRM differences that the FRM fixes remove |
| `make test` | On a clean clone of the merged tree with `.ci/run`, every RTL simulation from random initial state at seed 1, before known-issue and documentation changes: 65 passed, 10 listed known issues failed on their listed checks only (`cdc_os`, `cdc_os_p64`, `cdc_scan_span6`, `model_conv_qpsk`, `model_ted_entry`, `model_scale_first_sync`, `model_scale_step`, `pdl45`, `fw_customer`, `model_slots_64qam`), and `offset_edge` failed on its -4.8 GHz bit error rate, which was then listed beside +4.8 GHz (see known issues). `los_first_attempt`, `dmp` at SPC=8 and 64, `fe` at SPC=8 and 4, `llr_clip_16qam`, `llr_clip_64qam`, `llr_clip_burst`, `dr4` and `ppm1000_reset` pass. The whole `make check` took 58 minutes on 8 cores beside a layout and other builds |
| `make mutants` | 57 rows of the eleven units, all run in CI on a clean clone of the merged tree: every row killed by its test, proved equivalent or waived. M35 and M54 are waived with their reasons in `dv/mutants/waived.txt`. M11 (eqy), M16, M30, M33, M46, M48 and M57 (Yosys equivalence proofs in `dv/mutants/eqy`) are proved equivalent by `make -f dv/mutants/eqy/eqy.mk eqy`, which runs outside CI; M57's proof (`eqy-M57`, 28 s) checks every signal but the gain registers and the closed sums before every load, and argues the last step, that equal sums and equal held gains give equal gains through the same five-clock stages and the half step in LOCKED. The MEQ and MUP rows that named `eq` had counted as killed only because `eq` fails on its listed 64QAM case; they now run against `eq_loop`, the checks of `eq` that pass at SPC=8 and SPC=4, and all ten are killed or proved (M05 only by the SPC=4 leg, where the history count is exercised). M23 is killed by `cdc_bypass`. These are deliberate test bugs, each applied to a copy |
| `make coverage` | See the build and test table above: 98.7 % of lines, 98.8 % of branches and 112 of 112 cover points on the merged tree |
| `.ci/run` | 58 minutes on a clean clone of the merged tree on 8 cores beside a layout (two router threads) and, for its first 20 minutes, two more top-level builds (46 minutes 29 seconds on the tree before, beside a layout alone); the `dmp` test now also runs SPC=64 (about 5 minutes, beside the others), with lint, elab, test (coverage builds), formal and the mutants side by side and `make coverage` after the tests (57 of 57 mutants killed, proved equivalent or waived); the CPR unit test runs as three tests and the longest tests start first. A run under `taskset -c 0,1` has not been finished, so the two-core figure is not known |
| `make formal` | Gearbox: no loss or duplication, unbounded (abc pdr). Bank swap: bounded, depth 32. Sequencer: leaves every state within its bound, returns after a loss and falls back to EQ_RDE on a run of bad decisions, EQ_DD and LOCKED entered only on good ones, k-induction (unbounded). Saturation: never wraps, complete for every input |

### Synthesis

`make synth` at SPC=64, NFFT=256 on ASAP7 at 1.665 ns (slow corner, before
placement, data pins only), one unit, slice or slice in its unit's context
at a time. The full table, with the commands and the runs that were refused
or not finished, is in `syn/README.rst`.

| Run | Cells | Worst slack (ps) | Register to register (ps) |
|---|---|---|---|
| gearbox | 378,504 | +268.1 | +662.6 |
| MEQ lane | 218,828 | +345.9 | +1,064.0 |
| MEQ whole, its 128 lanes as timing models | 85,293 | +300.0 | +300.0 |
| MUP tap, alone and in context | 60,273, 62,392 | -11.8 (from an input), +226.4 | +419.8, +226.4 |
| MUP track | 83,407 | +334.0 | +658.8 |
| MUP window and output RAMs with registered ports (41 and 14 RAM macros) | 1,970, 692 | +947.5, +947.5 | +1,463.9, +1,463.9 |
| MUP recentering and re-seed with the track (area script) | 85,610 | +339.2 | +668.4 |
| CDC bank multiply, alone and in context | 6,958, 7,020 | -57.8 (from an input), +332.6 | +441.0, +332.6 |
| FFT butterfly, alone and in context | 7,888, 4,567 | -79.6 (from the twiddle input), +330.3 | +322.5, +330.3 |
| CDC coefficient lane | 7,068 | +110.7 | +502.2 |
| TED (whole unit, area script) | 503,367 | +655.5 | +655.5 |
| TED at SPC=4, NFFT=16 (`make synth SYN_UNIT=dvk_ted SYN_SPC=4`, speed script), with the held-phase start rule; worst path in the update of the mean m (+214.6 ps on 135,115 cells before the rule) | 135,430 | +50.4 | +50.4 |
| FRM correlator (popcounts as timing models) | 226,781 | +621.0 | +961.1 |
| DMP dimension, scale, measure (area script) | 4,758, 5,514, 453,019 | +69.7, +276.9, +482.7 | +463.0, +574.8, +755.4 |
| DMP at SPC=4, NFFT=16 (`make synth SYN_UNIT=dvk_dmp SYN_SPC=4`) | 165,848 | +373.0 | +373.0 |
| FOE lane (two clocks), FOE ramp lane | 3,588, 1,767 | +154.3, +554.9 | +687.2, +709.0 |
| CPR metric, alone and behind the CPR's symbol input register | 45,401, 44,229 | -69.4 (from an input), +275.1 | +726.2, +275.1 |
| CPR pilot-aided slot, interpolation, angle | 91,966, 49,238, 19,504 | +501.4, +507.8, +670.3 | +501.4, +507.8, +797.9 |
| CPR minimum, prefix, window, unwrap | 3,246 to 15,243 | +406.3 to +887.2 | +753.5 to +1,274.0 |
| Control unit (112 RAM macros) | 70,096 | +131.7 | +131.7 |
| Control unit DGD estimate, with the framer's offsets | 32,459 | +166.2 | +166.2 |
| CPR rotator product (one of 256, blind and pilot-aided) | 4,993 | +394.4 (from an input) | +465.6 |
| FRM hold (76 RAM macros) | 28,402 | +451.7 | +488.4 |
| FRM alignment | 164,820 | +682.9 | +958.0 |
| RSM Farrow lane (one of 516) | 7,287 | +430.1 | +430.1 |
| CDC coefficient bank | 82,987 | +822.1 | +1,195.7 |
| MUP tap step, alone and in the tap's context | 2,731, 60,773 | +126.3 (from an input), +76.1 (from an input) | +541.1, +342.3 into the step |
| MUP DD lane, alone and behind registers | 5,748, 5,826 | +167.2 (from an input), +560.0 | +688.4, +560.0 |
| FOE coarse estimator's fourth power (one of 128) | 6,602 | +36.9 (from an input) | +397.2 |
| CPR pilot-aided path, its slot, angle and interpolation units and 128 products as timing models (83 RAM macros) | 8,061 | +342.9 (from an input) | +580.3 |

### Place and route

`make pnr` on ASAP7 at 1.665 ns, one whole unit per run, timed on the routed
layout at the slow (WC) and fast (BC) corners. The control unit ran at SPC=4,
NFFT=16, and the DMP at SPC=1 without 64QAM
(`make pnr SYN_UNIT=dvk_dmp SYN_SPC=1 SYN_SIZES='SPC 1 NFFT 16 QAM64_EN 0'`),
because at SPC=1 with 64QAM its synthesis already held 60,400 cells.
The FOE ran at SPC=1 (`make pnr BUILD=build_pnr SYN_UNIT=dvk_foe SYN_SPC=1`).
`make pnr-report BUILD=build_pnr PNR_UNITS=<units>` prints the results table of
finished runs (cells, area, worst setup and hold slack per corner, router
violations, routed and unrouted nets) and fails when a run misses. The FOE's
is the one finished run:

| Run | Cells | Area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) | Router DRC | Routed nets | Unrouted nets | Result |
|---|---|---|---|---|---|---|---|---|---|---|
| `dvk_foe_p1_n16` | 14,702 | 1,779.2 | -112.9 | +64.4 | +344.9 | +30.5 | 0 | 14,748 | 0 | fails |

Every net is routed with no router violation and hold is met at both corners,
but setup misses by 112.9 ps at the slow corner on the path from the symbol
input `s_sym_data` through a derotation lane's multiplier to its product
register (22 cells). The FOE multiplies its input in the clock it arrives,
so with the SDC's input delay of 30 % of the period the multiply has 70 %
of it. The first run was killed by the out-of-memory killer at 30 % of
detailed routing while other jobs shared the machine, and the second resumed
from global routing and finished. The units, their sizes and the gate-level
runs are described in `syn/README.rst`.

| Unit | Cells after synthesis | How far `make pnr` got |
|---|---|---|
| Control unit | 42,317 (20 RAM macros) | Third run: clock-tree synthesis repaired hold with 584 buffers to +0.04 ps, but the repair after global routing stopped at -75.4 ps hold on the write data of the snapshot RAM macros after 121 more buffers and 44 minutes, and detailed placement then failed on two of those buffers beside the macros (DPL-0036), 1 hour 16 minutes into global routing. The first run (41,073 cells) was killed by the out-of-memory killer in detailed routing, with -64.9 ps hold left at the same pins, and the second (HOLD_SLACK_MARGIN = 80 ps) was stopped in the same repair at -121 ps against its margin |
| Control unit without the snapshot (`make pnr SYN_UNIT=dvk_ctl SYN_SIZES='SPC 4 NFFT 16 SNAP_EN 0'`) | 36,967 (no RAM macro) | No hold violation after clock-tree synthesis or after global routing, and the repair after global routing left one setup path at -0.5 ps (in the DGD estimate as it was before its last change). Detailed routing reached 80 % of its first iteration with 4,760 violations after 20 minutes at 9.4 GB, and was stopped by us to leave the machine's memory to a CI run. A second run of the same command on today's control unit (48,923 cells after synthesis, with the DGD estimate's latest change, `NUM_CORES=4`) met setup after global routing (worst slack +52.96 ps at WC, no hold violation) and was killed by the out-of-memory killer at 30 % of the first detailed-routing iteration with 1,830 violations and 10.2 GB, while other builds ran on the machine. The control unit has now failed in detailed routing in four runs, and is listed |
| DMP at SPC=1 without 64QAM | 57,737 (49,166 after placement and repair, no RAM macro) | Placement, clock-tree synthesis and global routing finished, with no setup or hold violation after the repair at global routing (1.4 GB, 49 minutes). Detailed routing was killed by the out-of-memory killer twice while other jobs ran on the machine: at 10 % of its first iteration with 0 violations and 5.1 GB, and, resumed from global routing, at 20 % with 0 violations and 9.6 GB, its memory growing about 4 GB per 10 %. The DMP is listed |
| FE (`make pnr SYN_UNIT=dvk_fe SYN_SPC=4 SYN_NFFT=16`) | 143,064 | Placement and clock-tree synthesis finished (worst setup slack -7.17 ps after clock-tree synthesis); stopped by us 1 hour 12 minutes into global routing, when the machine ran short of memory beside a CI run. An earlier run (155,011 cells) stopped in the floorplan |
| FOE at SPC=1 | 12,877 | Finished (table above): routed, setup -112.9 ps at WC |
| DMP, TED, FOE, FRM at SPC=4 | 114,993, 115,779, 134,556, 135,017 | Synthesis only, too large to route here. The DMP passes setup before placement with +317.9 ps since its multipliers take the scale from a register (-26.2 ps before) |
| RSM (`make pnr SYN_UNIT=dvk_rsm`, SPC=4, NFFT=16) | 22,525 | Second run (`NUM_CORES=2`, on the tree before the latest TED, FE and DMP changes, which leave the RSM as it was): placed, clock tree built with worst setup slack +55.76 ps, globally routed with no setup or hold violation after the repair (worst setup slack +86.26 ps at the slow corner, 1 hour 58 minutes, 6.6 GB peak), and detailed routing still in its first iteration (70,000 groups) when this table was last written, so routing DRC and the fast corner are not known. The first run's detailed routing was killed by the kernel for memory after 63 minutes while top-level builds shared the machine. Listed after two runs |
| TED (`make pnr SYN_UNIT=dvk_ted`, SPC=4, NFFT=16), on the tree before the slow gear's mean | 134,980 | Placed, clock tree built with worst setup slack +1.79 ps at the slow corner, globally routed with worst setup slack -15.52 ps (total -39.47 ps) before detailed routing. Detailed routing was killed by the kernel for memory at 10 % of its first iteration with four router threads (24 GB peak), and a second run from the global route with one thread had reached 13.3 GB at 10 % after 17 minutes, still growing, and was stopped by us; routing DRC and the fast corner are not known. The unit with the mean synthesizes at +214.6 ps (Synthesis) |
| CDC | not known | Stopped after 21 minutes in synthesis |
| CPR, MEQ, MUP | not known | Not run |

`make gate_x GATE_UNIT=dvk_ctl GATE_BUILD=build_pnr` and the same for `dvk_dmp`:
PRDATA, PREADY, PSLVERR and irq of the control unit's netlist, and TVALID and
TUSER of the DMP's, are known in all 199 clocks after reset from an X start,
with known inputs. The DMP's netlist after its scale register
(`make gate_x GATE_UNIT=dvk_dmp GATE_BUILD=build_synth`) passes as well. The
top has no netlist: `make synth SYN_UNIT=dvk_top SYN_MIN=1` at SPC=4, NFFT=16
was refused by the flow's memory check after 35 minutes in Yosys (0.9 GB).

## Known issues

Each failing check below stays in the suite and is listed in
`dv/known_issues.txt` with its test, a regular expression for its FAIL line
and the reason. `make test` counts a listed test as a known issue only when
it ran to its end and failed on nothing but its listed checks (verification
chapter, Known issues). A build error, a crash, a mismatch with the model or
a time-out always fails.

| Issue | Reason |
|---|---|
| Accuracy target not met (`model_lock_long`, `model_lock_long_checks`, `model_lock_long_pilots`, `offset_edge`, `offset_edge_n128`, `pdl45`, `accuracy`) | The MUP's decision-aided gain term (MUP chapter, Gain estimate), now at half its former strength because at full strength it rang in FRAME and LOCKED at P=8, keeps 64QAM in LOCKED on the example channel, where it used to collapse in DD, but in the runs before that change its equalizer output stayed about 6 dB below the channel (15.5 dB on 21.4 dB at P=8, N=128) with its gain 2 to 5 % below the constellation scale, against the 1 % asked for. At the SNR of the BER target 64QAM still collapses in LOCKED, and 16QAM 6 dB below the target does not lock. So 64QAM LLRs stay above the bit error rate target at the top level (`shift` 4.93e-2, `offset_edge` 7.8e-2 and 7.4e-2 with few symbols released) and in the model (`model_lock_long_pilots` 4.70e-2 then, 1.47e-2 in its latest run). These were measured before the FE's loops kept their P=64 time constant at P=8, after which `dr4` gives 1.28e-2 and `shift` 1.93e-2 for 64QAM, and `fw_customer` 3.13e-2 on its 240 symbols. `fw_customer` now passes its LLR check at 1.45e-2 on 224 symbols and `offset_edge` gives 3.17e-2 at +4.8 GHz (7,664 symbols released) and 2.05e-2 at -4.8 GHz (floating-point model 2.36e-2 and 2.08e-2), where -4.8 GHz passed with 1.98e-2 before the FE's drop window moved the P=8 latency (that vector runs 72 superframes, the acquisition budget and eight after it); the others have not been rerun. QPSK and 16QAM meet the rate at the 3 dB margin (`top_chain`, `min_chain`, `ppm1000`, `pilot_aided`, `shift`, `quality`). `pdl45` misses on its attenuated polarization (see Recentering and re-seed). The TED's sample-phase error in LOCKED costs an estimated 0.118 dB at most at P=64 at the BER target's SNR (`model_ted_jitter`); the equalizer SNR with the loop frozen has not been measured. Without the FRM checks (`model_lock_long`) turned stretches leave unerased, as before; `model_llr` now passes. |
| Accuracy target at the product size (`accuracy`, `accuracy_budget`, `top_p64`) | At P=64, N=256 the MUP now starts from low-pass taps, because from the centre spike the noise band above 0.6/T stayed open for the whole run (MUP chapter, Master taps). With AWGN alone this took the equalizer loss from 1.4 to 0.15 dB (16QAM) and from 3.3 to 0.39 dB (64QAM) (`accuracy_budget`). On the example channel pilot-aided 16QAM now meets the target, 0.67 dB above theory and 0.01 dB from its floating-point model (`accuracy`; it was 1.71 dB and 0.46 dB before the CPR's input scale and the MUP's second-order tracking). 64QAM collapsed as soon as the polarization state rotated, because the first-order tap loop does not follow 1e-5 rad per symbol at P=64 (one update per 64 symbols). With the MUP's second-order tracking the budget's rotating row keeps 18.42 dB against 18.53 dB with a fixed state (`model_track_sweep`, `accuracy_budget` rows `fixed,dgd`), and with it `accuracy` finds pilot-aided 64QAM at 2e-2 2.46 dB above theory, 0.04 dB below the floating-point model (+2.50 dB), so the remaining loss is common to both models. P=8 keeps the spike, because there the low-pass start made the 64QAM gain loop less stable (`eq` conv 64QAM 21.4 against 22.7 dB). At P=16 and N=128 the design equals the model in every clock of the example channel through LOCKED (`top_p64` at that size), with its 64QAM LLRs at 8.0e-2 (floating-point model 4.86e-2). At P=64 the build does not fit beside the other jobs on this machine: Verilator alone holds 9.7 GB after two minutes, and the one attempt was stopped after 5 minutes when the machine ran short. Run by hand, the model alone reaches LOCKED at P=64 on the full example channel 2,604 clocks in, but falls back to FRAME three times, ends in FRAME and releases none of its 8,644 slots. |
| Slips undone between two pilots in the blind search (`slip`, `model_lock_long_checks`, `model_robust`, `robust`) | The FRM checks erase slipped and misaligned stretches that a known symbol shows, but the blind phase search can also leave a quadrant and come back between two pilots, which no known-symbol check sees. The CPR flags every step of its winner of WJ_THR = 6 test phases or more between neighbouring symbols, and the FRM erases the flagged slot and the next (CPR chapter, Winner-jump flag). With the flag on, blind 16QAM at the SNR of the BER target (`check_robust.py --mods 16qam --pilots none`, P=8) leaves no slipped symbol unerased (414 without it), and `slip` and `model_lock_long_checks` (QPSK and 16QAM) have no wrong LLR at full magnitude (11 and 57 without it). The price is erasure: the flag alone erases 1.1 % (QPSK) and 1.3 % (16QAM) of the slots on the example channel, but 12.7 % at the SNR of the BER target, where only 28.7 % of the blind 16QAM symbols from LOCKED on are released. An excursion that starts or ends with steps below the threshold is not flagged. These figures were taken with CPR_CTRL held at WJ_EN 1, WJ_THR 6 in a copy of the control unit and model, before the register existed and before the MUP's gain term, and have not been rerun since. Most flagged jumps fell in slots 2 to 7 after the training word, where the radial error was larger. The cause was the FE: at P=8 its loops settled within 128 to 256 symbols, so the AGC and the Q gain followed the training word's corner symbols and the gain dipped by up to 12 % over the next slots (FE chapter, Loops). The loops now keep their P=64 time constant in symbols at every P. On the example channel at P=8 (`model_slots`, 32 superframes) the slots that the flag alone erased fell from 151 of 13,200 decided to 19 of 14,224 for 16QAM (CPR_CTRL at its reset value), the erased share of the payload in slots 2 to 7 from 29 % to 0 %, and the radial error there is within 2 % of the other slots (was 28 %). The flag's erasure shares above were measured before that change. Pilot-aided beats carry no flag and need none, because their phase holds the quadrant. The 82 symbols that pilot-aided QPSK leaves unerased at P=8 in windows that fit a turned or shifted transmission are no slip. They sit on slots where the pilot-aided phase is 25 to 40 degrees off, which the noise of 6.25 dB then pushes past 45 degrees for a few symbols in a row. The mean phase error of a slot has a standard deviation of 7.4 degrees there, of which about 6 come from the estimate of PA_LEN 8 pilots, and 199 and 177 of about 27,000 slots per polarization are more than 20 degrees off. The known-symbol checks test only the quadrant of a pilot, so a phase error below 45 degrees leaves them good. None of these LLRs is at full magnitude, and the floating-point model leaves such windows at the same rate, so this is the estimate's own error at that SNR and not a fault of the fixed-point design. `robust` has 1 unerased LLR wrong at full magnitude against the floating-point model's 0. |
| Radial error after the training word (`model_slots_64qam`) | At P=8 on the example channel the 64QAM payload in slots 2 to 7 has 1.11 times the radial error of slots 8 to 255, against the 5 % that `model_slots` allows (16QAM passes at 1.02). Most of the excess is in slot 2 (0.32 against 0.25 of the point spacing), where the ADC clips the training word's corners, which carry 2.3 times Es, at the example's 1 % clipping, and the dispersion compensation spreads that distortion over the following symbols. The rest is an FE gain dip of 3.8 % in slot 4 that lasts the loops' time constant of about 1,000 to 2,000 symbols. Without clipping the ratio is 1.04 (`check_slots.py --mods 64qam --clip 0`). At P=64, where the FE is unchanged, a gain update reaches the samples 11 beats (704 symbols) after the beat it was measured on, which puts the dip further from the training word: 16QAM there has its lowest FE gain in slot 31 (0.98) and a ratio of 1.00 (`make test TEST=model_slots SPC=64 NFFT=256`, 64 superframes). No 64QAM run at P=64 has measured it, because the equalizer there does not hold the example channel (see accuracy). |
| FRM check weaknesses | A misaligned polarization still confirms and corrects slips in the FRM's own output, but its turn requests to the CPR wait until it has released a slot since sync and is not misaligned, and are dropped when sync is lost. Before the misaligned flag is set, a QPSK stream can still send chance turns (4 in the gained scenario of `frm_checks`). The erasure rates in the FRM chapter come from AWGN theory, not from a run. CI runs `frm_checks` at P=8 (P=4 and P=64 passed by hand). |
| Acquisition (`acq`, `model_scan`) | At N=128 the scan's tone metric repeats every 76.8 symbols of span, so the example's +48 symbols has an alias of equal height at -28.8 inside the whole range, and the sweep picks it on 9 of 20 seeds (`model_scan`). After such a pick the scan tries the alias directly when EQ_CMA times out, and reloads a span that got past EQ_CMA after a fall-back, instead of sweeping again (CDC chapter, Retries), and the MUP restarts from the centre spike on every entry to SIGNAL (MUP chapter). The model then locks within 2^19 symbols on 20 of 20 seeds (`model_acq_scan`, latest 450,960). `chan.py` now makes 80 superframes unless told otherwise, the 2^19-symbol budget and 2^17 symbols after it. On the customer's vector `acq` equals the model over 82,701 clocks, picks the alias, takes the alias retry and reaches LOCKED after 452,448 symbols. Since `fe_settled` waits 768 beats the scan on the customer's vector finds the span itself, and `acq` locks after 182,016 symbols and passes at 1.437e-2 on the latest tree. For `los_relock` (SEED=4) see its row in Measured results. At the product's N=256 the range holds no alias. |
| QPSK acquisition at the SNR of the BER target (`model_robust`, `model_conv_qpsk`) | The MUP's CMA threshold for `eq_conv` is still 16 x 1.1 times the mean dispersion of QPSK at 9.3 dB, 3 dB above the SNR of the BER target (MUP chapter, Convergence flag). A converged QPSK output has a mean F of 3562 at P=8 and 3593 at P=64 at 6.25 dB, against the threshold 3580, and 3800 and 3864 at 5.25 dB, so the flag rises only on a lucky stretch at the target's SNR and never 1 dB below it (`model_conv_qpsk` fails at 5.25 dB at P=8 and at both SNRs at P=64). At P=64 and N=256 pilot-aided QPSK left EQ_CMA for LOCKED only 3.66 million symbols after LOS cleared (`model_robust`), and at P=8 it got through after nine timeouts. The threshold cannot simply be raised. The CMA loop sets the gain of whatever it sees, and at that gain an output that mixes two QPSK streams at equal power is far from Gaussian: with two streams on each input polarization its F at 16.25 dB is 4129 (P=8) and 4004 (P=64), within about two standard deviations of a converged output at 5.25 dB (`model_conv`). A second measure that sees the mixing itself is needed, for example how the powers of the two outputs move against each other, and it is not built. In model runs outside the suite, the ratio of the summed |rX - rY| to the summed |rX + rY - m| (r the signed radius error of each output's lane, m its running mean) stayed at 0.98 to 1.02 for converged QPSK at 5.25 to 16 dB, and rose to 1.3 to 11 for outputs held at a 45-degree mix from 6.25 to 25 dB, so a rule that this ratio stay below 1.5, beside a QPSK threshold near 4200, would separate the two; mixing with rows that are not orthogonal was not measured. The 16QAM and 64QAM thresholds were raised to 5350 and 5750, and both converge at the target's SNR and 1 dB below in `model_conv`. |
| Framer's scale check | The check (FRM chapter, Scale check) erases the slots of a 16QAM or 64QAM stream whose known symbols' mean amplitude leaves its bound. On the reference model on the example channel at the SNR of the BER target (MODE.PILOTS, runs by hand outside the suite, before the MUP's gain term was halved), 16QAM at P=64, N=256 and at P=8, N=128 failed no check and erased as before (0.305 % and 0.025 % of the payload bits), but 64QAM at P=64 erased 36.5 % of its payload instead of 11.7 %, because its equalizer's scale wanders at that SNR (1,657 of 7,520 checks fail on the same trajectory without the check), so the erasure budget of 0.3 % is not met for 64QAM. These runs have not been repeated with the halved gain term. Symbols erased by the check are not counted by the DMP, so a lasting scale error keeps the noise variance of the superframe before, and after a new sync no LLR is released until the scale is back (design review V-1, not fixed). The channel could not provoke that case on the reference model (`model_scale_first_sync`, `model_scale_step`, both listed): at 34 dB the check erased only 11 slots by itself, because the CPR's input gain follows the power, and the channel model has no SNR step. Its wrong LLRs at full magnitude on the training word's clipped corners are gone since the DMP's cap for compressed points (see LLR cap for compressed points). In `model_scale_step` a 1.5 dB ADC gain step in LOCKED with 1 % clipping raises the clipping to 6 %, every training word then trips the FE's burst rule and the framer's misaligned flag never clears, so nothing is released for 543,056 symbols while LOCKED holds; without clipping the same step now passes every check (LOCKED kept, at most 12,704 symbols erased), where before the CPR's half step in LOCKED it lost the carrier. A 0.5 dB step is absorbed. Between the SNRs of the chapter's table a scale error just inside the bound raises the chance of an outer bit at -15 to about 2.7e-5 for 64QAM at 23 dB until the DMP's next estimate (V-3). QPSK has no scale check, so a QPSK stream that has grown leaves with LLRs too large until the DMP's next estimate. |
| Slip counted on the customer's channel (`fw_customer`) | The design counts one slip before LOCKED on the customer vector (SLIP_CNT 1 at clock 14,560), from zero and from random initial state alike, and the firmware's check, which wants none on a channel without a phase jump, fails (the requirement asks for no uncorrected slip). Every data stream equals the model up to LOCKED, so the model confirms the slip too; on the standalone model with its own register timing the count is 0. Not traced. |
| Quarter turn after a dropout (QPSK, model) | On a QPSK channel at 9.25 dB (P=8, N=32, an 80-symbol dropout, seed 3, run by hand on the reference model) 44 unerased symbols turned by a quarter turn leave at clocks 7,657 to 7,661 after the dropout, with 21 of their LLRs wrong at full magnitude under a measured scale. The cause, in the FRM or the CPR, has not been traced, and no test runs the case. |
| Equalizer sag at the span limit (`model_span`) | On the channel of `llr_span_16qam` the TED's detector carries a weak tone. The slow gear now starts from the mean of the integrator over the last 2^12 symbols and leaves out wrapped differences (TED chapter, Gear shift), and `model_span` and `llr_span_sag` pass. Over 24 seeds of that channel in the model one output still dips to 22,253 for a stretch in LOCKED (seed 12), which the framer erases without a wrong LLR. The fast gear's walk on the weak tone is the likely cause (design review W-2), not traced further. A detector with more tone at N=32 would cut it |
| Slow gear's guard and clock steps (design review X-2, X-6) | In the slow gear a difference of errors beyond an eighth of a turn is taken as 0, which also drops what a step error beyond the slow gear's hold would show, so such an error is pulled in slowly; clamping the difference was suggested and not tried. A step of the ADC clock offset in LOCKED (not among the requirements' impairments) slips the sample phase in a review script: 3 to 5 slips for +50 ppm at P=64. Neither has a test. |
| LLR scale after a fast gain loss in LOCKED (`offset_edge`) | On the CI run of the tree before the slow gear's mean (-4.8 GHz case), polarization Y's 64QAM output lost 13 % of its gain and gained noise within one superframe in LOCKED. For about 500 clocks the DMP's variance, measured on the superframe before, was 2.6 to 4.4 times low, the framer's scale check widened its bound with the noise and the pilots stayed clear, so two payload LLRs left wrong at ±15 (within the LLR rule's bound of 9 over 892,777, but above the floating-point model's 0, which had taken another acquisition path and released 23 times fewer saturated LLRs). The trigger of the gain loss was not traced. On today's tree that case falls from LOCKED to EQ_RDE once on decision quality and relocks, with no LLR at ±15 wrong. The `llr_float` check compares counts on runs that can release very different numbers of symbols. |
| Random initial state | Every RTL simulation of `make test` now starts from random initial state (`+verilator+rand+reset+2 +verilator+seed+$(SEED)`, builds with `--x-assign unique --x-initial unique`). Two unreset flops were found and reset: the CDC scan's span request and the valid bits of the framer's input delay line, whose older beat the first aligned beat after reset read before anything was written to it. The `eq`, `cdc_os`, `dmp`, `frm`, `foe` and `cpr` testbenches ignore outputs in the first two clocks of the power-up reset, which the interface chapter leaves arbitrary, and `ctl_unit` compares SNAP_DATA only after DONE. A search of the netlist for flops without reset listed more candidates than were read: edge detectors in the MUP, the CPR's scale and the MUP's convergence flag are ANDed with the reset sequencer state and have no effect, but the DMP's measure counts, the resampler's `r7_count_reg` and the CDC bank's registers were not read. Each test was run at seeds 1 and 2 while this was mended; CI runs seed 1. |
| Timing loop at P=4, N=16 and after a failed first attempt (`p4_step`) | At an attempt end the next attempt starts the loop from the loop's own mean step when the loop held the phase over its last 2^12 symbols, from the same step when it ran less than that, and otherwise from the next of the fixed steps 0, +1,000 and +500 ppm; at N=16 the detector sums the matrices of 16 beats from TIMING on (TED chapter, Start steps and Moving sum at N=16). On the model, a 300-beat loss of light during the first attempt at P=8, N=32 locks 29,232 to 104,424 symbols after the light returns for QPSK at 9.25 dB and 16QAM at 15.71 dB with the ADC 0 to +1,000 ppm fast, and the QPSK case at +39.8 ppm with the dropout at ADC beat 1,911 locks after 34,552 symbols, where the fixed steps alone took its second attempt to +1,000 ppm (`model_ted_los`). On the design `los_first_attempt` (QPSK at +39.8 ppm and 16QAM at +500 ppm, light gone in FO_COARSE of the first attempt) locks 34,368 symbols after LOS clears in both cases. `ppm1000_reset` locks on seeds 1 to 6 of the model 11,402 to 11,403 clocks after LOS clears as before (`ppm1000_reset_seeds`); on the design it locks on its second attempt at ADC beat 11,704 with the rule, as before it (`make test TEST=ppm1000_reset`). `p4_clean`, `p4_clean_long`, `p4_ppm1000_reset` and `p4_step` have not been rerun with the rule. At P=4, N=16 with the ADC +119 ppm fast the step still swings in LOCKED: the 600-word means lie from 154.2 to 420.1 against 249.6 on the design (`p4_step`, before the rule, which does not act in LOCKED), in bursts about every 2,100 clocks, the time in which the ADC drifts a symbol against the FFT frames, which points to a detector bias tied to that phase (not traced). The TED chapter states this swing. The rule rests on a threshold of the mean |e| (14,336 of 16,384 for a uniform error) that was set from runs by hand at P=8, N=32: loops that held the phase ended at 8,838 to 13,513, loops that slipped at 15,665 to 17,581. A review of the rule on the model found held loops up to 13,766 (QPSK at 9.25 dB, 0 ppm, a LOS in LOCKED, over a sweep of the sampling phase), 570 below the threshold; a held loop above it would send a 0 ppm channel to +1,000 ppm after a LOS in LOCKED, which at P=8 cannot pull in (design review Y-3, not fixed; no run crossed). A loop on a weaker tone that follows the ADC but ends above the threshold falls back to the fixed steps as before, and a loop that slips steadily on a weak tone could end below it and hand on a wrong step, which the next attempt, not holding the phase, then leaves for the fixed steps. The moving sum and its two extra clocks of latency have not run with the CDC built at N=16. |
| Timing loop pull-in | A gearbox overflow clears the TED loop, which fixed the fall-back loop at -4.8 GHz (`offset_edge`). From a cleared loop the pull-in at N=32 takes 5,000 to 15,000 clocks, and in 5 of 20 long model runs the step ended far from the channel's after LOCKED was lost. The `ted` test drives the overflow input (before TIMING, in TIMING and in LOCKED). At the top level the gear shift is compared with the model in the chain tests that reach LOCKED; `top_front` ends in FRAME. Mutant rows M36 and M37 on the gear shift are killed by `ted`. |
| Slow gear entered before the pull-in (`model_ted_entry`) | The slow gear starts from the mean of i over the last 2^12 symbols, which lags i while the step still moves, and its phase path follows only about 64 LSB of step error at P=64 (512 at P=8). Taken into EQ_DD 1,000 words after TIMING at P=64, the model starts the slow gear some 200 to 300 LSB short of the channel's step and its NCO slips 13 to 32 samples over 2^19 symbols, and at +1,000 ppm it still slips 6 samples from 1,600 words. At P=8 an entry 64 or 128 words after TIMING at +500 ppm settles on a false step near half the channel's. In the 13 runs of `model_ppm_p64` the whole model reaches EQ_DD 2,084 to 2,855 words after TIMING at +500 and +1,000 ppm, 313 to 1,110 words after its 64-word mean step stayed within 5 % of the channel's, so these entries are earlier than the sequencer has been seen to make them. Nothing at the top level or in the sequencer keeps EQ_DD from coming that early, and the test drives the TED alone, without the CDC, FE or resampler. |
| LLR cap for compressed points (`dmp`, `llr_clip_16qam`, `llr_clip_64qam`) | The DMP caps at ±7 the LLRs of bits that a point of a higher level could have flipped when pulled in by no more than twice the largest compression of the known symbols, closed or still open, and the open measurement holds every beat before the compared one at every P (DMP chapter, Compressed points and Timing). Since that change `llr_clip_16qam` and `llr_clip_64qam` pass with no wrong LLR at full magnitude (0 of 246,995 and 0 of 177,552, training word 0 of 2,006 and 1,827, pilots 0 of 9,768 and 10,336), the confident check of `model_scale_first_sync` passes (5 of 2,838,568, limit 15), and the `dmp` burst check passes at SPC=4, 8, 16 and 64. The cap changes no sign, so the bit error rate is unchanged. Without clipping the reach is mostly the largest noise excursion, and at the SNR of the BER target 5 to 9 % of the 16QAM and 64QAM LLRs are lowered from 8 to 14 to 7 (design review K-4, model runs by hand before the change). A noise allowance taken off the measure would avoid most of that and is not built. Inner points pushed outward, payload compressed by more than the reach, and payload whose compression only the known symbols of its own beat show are not covered. Before the change the 5 wrong LLRs of `model_scale_first_sync` were traced to inner payload points pushed outward, and it still leaves 5 (not traced again). |
| Blind scan at N=32 (`cdc_scan_span6`) | At N=32 the whole range holds three coarse trials within one 19.2-symbol period of the tone metric, so a +6-symbol channel gives cd_fail. Design and model agree in every clock. |
| 64QAM in the penalty budget (`accuracy_budget`) | 64QAM collapses from the budget's DGD row on and, with the slicer normalized, no longer reaches LOCKED in the clock-offset row, where it falls back from EQ_DD (the MUP's decision-quality measure at the MEQ's scale is the expected cause, not confirmed). The LLRs at 0 that cost the bit-exact model 4 to 8 % of bit error rate against hard decisions are gone: the DMP gives them ±1 by their sign, and the AWGN rows now lose nothing against hard decisions. The other rows have not been run since that change. |
| DQ_THR defaults against the measure at the slicer's scale (`model_dq_figures`) | The defaults were set from the measure at the MEQ's scale at P=8. At P=64 on the example channel, measured after the CPR's input scale and the MUP's second-order tracking, 64QAM's FRAME figures reach 4639 6 dB below the target's SNR, above DQ_ENTER, so it never locks, 64QAM at the target's SNR leaves LOCKED twice (LOCKED figures up to 4859, above DQ_COLLAPSE), and 16QAM 3 dB above the target waits in FRAME at up to 3474. Earlier runs supported 4096 and 4608, which are not the reset values and have not been rerun on today's model. 64QAM 6 dB below the target measures 0.9 to 1.6 D², where a Gaussian 16QAM output lies, so no pair serves it. |
| Decision-quality rules | The defaults DQ_ENTER 3072 and DQ_COLLAPSE 3584 (0.75 and 0.875 D², MUP chapter) let FRAME advance at the SNR of the BER target and 6 dB below it, where the 64QAM measure reaches 2,882. The measure is taken against the nearest decision, so it cannot see a collapse of the scale: a 64QAM output that has lost a third of its scale measures 2,434 to 2,792, like a locked one, and a 16QAM output collapsed onto its inner ring stays below DQ_COLLAPSE too, so such an equalizer stays in LOCKED. The framer's scale check (FRM chapter, Scale check) now erases the slots of a 16QAM or 64QAM stream whose known symbols leave the bound, but the sequencer does not fall back. An output of the wrong phase (0.67 D² for 16QAM, 0.40 D² for QPSK) is not caught either. A measure of the output scale, for example the mean of \|y\|² against the constellation's, would catch the first two and is not built. The gain loop through the decisions closes in about 36 clocks at P=64 (39 through the RDE term), beyond the 32 of the tap loop, and the MUP chapter gives no figure for it. The measure is valid 64 beats after each restart, so with DD_DWELL = 0 LOCKED comes at the earliest about 77 clocks after the entry into EQ_DD, and a TIMEOUT_EQ_DD below that always times out; the control chapter does not say so. These points come from the design review of the change (design review, Q-1 to Q-7) and have no test |
| Recentering and re-seed (`pdl45`) | Both are on after reset. `pdl45` puts a 45-degree polarization state and 3 dB or 6 dB of loss on transmitted Y in front of the receiver (40 superframes). With EQ_CTRL cleared both CPR outputs carry transmitted X (correlation 0.95 to 0.98) and FRAME times out again and again. With the TED's held-phase start rule the attempts after the first start from the loop's own mean step (271, 276 and 206 on the model at 3 dB, for the channel's 210), and on the design both outputs carry X at 3 dB and 6 dB (correlation 0.97 and 0.98) with every stream equal to the model over 41,793 clocks in each case. At the reset value the re-seed is counted (once at 3 dB, twice at 6 dB), the outputs carry X and Y, LOCKED comes at clock 9,563 (3 dB) and 28,127 (6 dB) since `fe_settled` waits 768 beats (7,691 and 34,159 before) and the design equals the model in every clock. The LLR check still fails on Y: 2.80e-2 at 3 dB and 7.86e-2 at 6 dB (4.03e-2 and 1.14e-1 before, floating-point model 3.81e-2 and 1.08e-1 then). The loss takes Y's Es/N0 to 12.71 dB and 9.71 dB, where AWGN theory gives 2.0e-2 and 6.4e-2, so at the case's 3 dB margin no receiver meets 2e-2 on Y at 6 dB. Whether the requirements' margin is meant before or after the PDL has not been settled. No test runs the re-seed with DGD, where filter 1 and the whole X row lie apart, and a probe on the model alone found the two outputs a symbol apart in some such runs. |
| Monitors (`ctl_monitors`) | On 64QAM SNR_EST reads 1.88 dB (2 GHz, DGD 1 at 30 degrees) and 1.27 dB (the example channel) below the Es/N0 on average against the 1 dB of the control chapter, because the known symbols it measures are corners in both polarizations at the same instant, which the 1 % ADC clipping compresses harder than the payload's corners (control chapter, SNR). Run again alone, the two cases read 2.37 and 1.72 dB low, and the first reads 0.57 dB low without the clipping. Leaving the training word out would not be enough (the pilots alone read 2.16 dB low on the first), so a measure that meets the limit would have to use payload symbols. The other 17 channels meet every limit. At P=8 FOE_LEN now resets to 10 (13 - log2 P, at most 10), which removed the two failures that a coarse estimate outside the fine loop's trend range caused at the earlier reset value of 7. At P=64 the reset value stays 7, and `model_acq_p64` has not been rerun. |
| Pilot-aided mode | The angle table of the pilot-aided path (32 x 16 bits, up to two writes and four reads a clock) stays in flip-flops, not behind the RAM wrapper, for the reason the CPR chapter gives; the K_PA delay and the other two stores are behind it. The pilot-aided main output leaves 36 + ceil(log2(P)/2) clocks after beat m + K_PA, against the plan's 23 (CPR chapter). The unit test's error-rate check alone, without the model comparison, would miss a missing interpolation at PA_LEN 8 and 15. |
| TED | CI runs seed 1 at P=8. The TED at P=64, N=256 (`TED_SPC=64 TED_SIZES=256`), `model_ppm_p64` and `model_ted_jitter` are run by name only. At P=64 the step takes 1,500 to 1,900 beats, most of them in EQ_CMA, to pull in at +500 to +1,000 ppm, up to about half of that state's 4,096-clock timeout. |
| Synthesis | Every run passes register to register, and every run in its unit's context passes. The CPR metric's failure (-69.4 ps at the input budget) was fixed by pipelining: the CPR registers its symbol input while the FOE drops a clock, so the DD loop stays at 28 clocks. Both RAMs of the MUP's beat store (windows and outputs) now register their ports with one address and enable copy per six macros (`mup_store`, `mup_out_store`: +1,463.9 ps into the macros, was -231.8 ps on the 54-load nets). To keep the DD loop at 28 clocks the DD error is formed in the clock the output word arrives, as one 10x14-bit multiply-add and a saturation (bit-exact, `eq` and `eq_latency` pass), and no run times that path. The DMP's miss at SPC=4, NFFT=16 (-26.2 ps from the grid register through the scale select) was fixed with a scale register per polarization (+317.9 ps in `make synth SYN_UNIT=dvk_dmp`). The MEQ passes whole with its lanes as timing models (+300.0 ps), and the CDC bank (+822.1 ps) and the DMP's measure (+459.1 ps, area script) pass. Not timed at SPC=64, NFFT=256: the whole FFT and IFFT, the MUP and the CPR's pilot-aided path as wholes (the rotator is timed as one lane), the DMP, FE, FOE and RSM as whole units, the MUP's beat-number flops and DD multiply-add, and the top. The FE run ended in the Yosys check pass and the FOE run was killed in techmap while the machine was out of memory. The top has no netlist at any size: its reduced build at SPC=4, NFFT=16 was refused by the flow's memory check after 35 minutes (1,477 inferred memories, the largest a 10,240-bit CDC delay against the 4,096-bit limit) and was not repeated, so `make gate_x` and the top-level test on the netlist have not run. |
| Output scale after a dropout, margin (`model_scale_dropout`) | The test passes on its seed (64QAM 0.9994 after the dropout) since the CPR's gain moves only halfway per block in LOCKED (CPR chapter, Update in LOCKED). On seven more seeds of its channel, run outside the suite with a copy of the model before the timing loop's slow gear started from its mean, the gain after the FE's hold lay between 0.99496 and 1.0035, so seed 13 misses the 0.5 % by 0.004 %. What remains is the equalizer's own gain wander over 512 beats: with the CPR's gain held at one value the same seeds gave 0.9971 to 1.0046. CI runs seed 11 only. |
| Suspect stretch with a rotating state | The MUP makes no update on a suspect beat, and its taps hold rather than move on with their velocity. By the design review's estimate (U-3) a 45-beat dropout just under the LOS debounce at P=64, with the state rotating at 1e-5 rad per symbol, leaves the taps 0.092 rad behind and the 64QAM SINR at 16.4 dB instead of 18.4 dB for about a superframe. No test runs a dropout with a rotating state. |
| LLRs of ±1 | Where an unerased LLR would round to 0, the DMP gives ±1 by its sign, so the LLR signs lose nothing against hard decisions. By the design review's estimate (U-4) only 54 to 58 % of those bits have the right sign at the SNR of the BER target, while an LLR of 1 stands for 73 %, and the bitwise mutual information falls slightly. No test checks the LLRs' calibration. |
| FE hold after an event at P=8 | The FE marks a beat suspect for 96 beats after an event, but at P=8 its loops are 8 times slower in beats. In the bit-exact model on `dr4` the FE gain at the first clean beat is +0.7 to +1.6 % after its dropouts and -4.6 to -5.9 % after its clipping burst, back within 1 % some 13 to 210 beats after the hold, with no rise in the bit error rate after the events (design review U-1). A hold of 96·2^E beats, tried on a copy, brought the gain within 0.2 % but erased 20.9 % of `dr4`'s payload instead of 6.8 % for no gain in bit error rate, so it was not adopted. A channel that clips harder than `dr4` has not been run. |
| Layout, gate level and CI on two cores | The one finished layout, the FOE at SPC=1, misses setup by 112.9 ps at the slow corner on its input multiply (see Place and route), after two runs, and is listed. The control unit failed in detailed routing in four runs and the DMP at SPC=1 in two, each time killed for memory or stopped while other jobs shared the machine, so both are listed. The FE at SPC=4 was stopped in global routing to leave memory to a CI run, the RSM at SPC=4 was killed for memory in detailed routing after clock-tree synthesis with +55.8 ps of setup slack, the TED at SPC=4 failed in detailed routing twice for memory (after global routing at -15.52 ps of setup slack), and the FRM, CDC, CPR, MEQ and MUP were not started. `make gate_x` has no output list for the FOE and was not run on its netlist. The top has no netlist, so neither a top-level test on it nor `make gate_x` on it has run. `top_p64` was not built again at P=64, because the machine was never free of other jobs. A clean-clone `.ci/run` under `taskset -c 0,1` beside seven other jobs and a layout had finished 19 of its tests after 1 hour 55 minutes and was stopped, so the two-core figure is not known. On 8 cores a run took 46 minutes beside a layout, and 58 minutes on the latest tree with other builds beside it, against the half hour aimed at, so 2 cores would need smaller CI sizes, which has not been measured. |
| Restarts | The DMP erases every beat in flight at a restart (DMP chapter, Timing), and the `dmp` test restarts at every pipeline position after an apply beat and a frame start. Mutant M54 stays waived: it changes the apply beat's clear of the held-result flag, which by reading cannot change any output (no proof was run). `llr_first_scale` now equals the model on the LLR stream through five restarts, but the framer's erasure stream differs 16 clocks after the fifth ACQ_START (not traced). At unit level the CDC's model and design differ when the sequencer leaves IDLE without `acq_restart`; at the top ACQ_START raises both in the same clock, so `cdc_bypass` and `cdc_scan` leave IDLE only with a restart. |
| Short dropouts (FE chapter, Drop window) | The FE judges a power drop over at least 32 symbols, so a steady signal raises no drop event at any P (`make fe-drop-rate`, none in 65,536 to 1,048,576 beats per channel). The price is the shortest dropout that the drop rule marks at every offset in a beat: 32 symbols at P=4 and P=8, 36 at P=16, 44 at P=32 and 92 at P=64 (unchanged), from the rule in Python on Gaussian samples. A shorter dropout is suspect only where its power falls below LOS_LEVEL, that is with the noise left in it more than 18 dB below the signal. No test drops the light for less than 32 symbols. |
| Coverage (`make coverage`) | The 35 line points still unhit in the last clean-clone run (36 and 39 in the runs before) have no test or exclusion of their own yet. By file in the earlier run's annotated sources, which do not apply the exclusions: `dvk_mup_update.v` 15, `dvk_fe.v` 6, `dvk_ted_atan.v` 5, `dvk_ted.v` 4, the two ROMs `dvk_cdc_qcos_rom.v` and `dvk_dmp_recip_rom.v` 4 each, `dvk_foe_sincos.v` 2, and one each in `dvk_cpr_unwrap.v`, `dvk_ctl_dgd.v`, `dvk_ctl_log2.v`, `dvk_ctl_regs.v`, `dvk_ctl_seq.v` and `dvk_foe_atan.v`. Those seen in unit runs are saturations that a CI-sized run cannot reach (the sequencer's dwell count at 2^20 clocks, SLIP_CNT at 2^32) and the default entries of full ROM cases. Generate branches that no CI build elaborates carry no points. No cover point separates a slip next to a pilot from one mid-slot, because the design cannot tell them apart, and no test reads RETRY_CNT at the edge of a timeout. |
