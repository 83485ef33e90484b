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
                        └─tone metric─► cdc       └fine──┘ frame timebase, ±Rs/4, swap/conj
 APB3 ◄──► ctl: shadowed registers, sequencer, monitors, interrupts ──► irq
```

## Features

| Unit | Built |
|---|---|
| `dvk_fe` | Clip counters, skew removal of ±8 samples, DC removal, AGC, Gram-Schmidt I/Q orthogonalization, LOS with debounce, in-band suspect bit |
| `dvk_cdc` | Overlap-save over NFFT points with a parallel pipelined FFT and IFFT, centred bank with offset shift, double-buffered banks, spectral offset tracker, manual and held settings |
| `dvk_ted` | Godard detector over all four polarization products (determinant), PI loop, NCO, tone metric, lock and loss |
| `dvk_rsm` | Cubic Farrow interpolator and gearbox for an ADC 0 to +1,000 ppm fast, overflow by whole symbols |
| `dvk_meq` | 2x2 butterfly of 15 T/2-spaced taps, carry-save lanes, window offset of ±2 symbols |
| `dvk_mup` | CMA, RDE and DD-LMS with leakage, gradients over the first S lanes, beat-number pairing with the phase search |
| `dvk_foe` | 4th-power coarse estimate with a serial CORDIC, second-order fine loop, parallel derotation, ±Rs/4 correction |
| `dvk_cpr` | Blind phase search with 32 (or 16) test phases over 33 symbols, parallel unwrap, fast decision path |
| `dvk_frm` | Correlation sync with swap, conjugation, quadrant and ±pi/2 ramp resolution, per-polarization offsets, output alignment and erasure |
| `dvk_dmp` | Max-log LLRs for Gray QPSK, 16QAM and 64QAM, pilot noise variance per superframe without erased pilots, reciprocal by table, AXI4-Stream output |
| `dvk_ctl` | APB3 with shadowed registers, sequencer with timeouts and fall-backs, interrupts, SNR, offset, dispersion, slip, retry and clip monitors |

Not built yet: the blind dispersion scan (scan mode acts as manual), the
pilot-aided phase recovery, slip detection and correction and the
misalignment checks in LOCKED, tap-centroid recentering and the singularity
re-seed, the DGD monitor and the snapshot buffer.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, `dvk_defs.vh` shared definitions, `dvk.f` file list |
| `doc/` | Specification in reStructuredText, `interface.rst` for ports and registers |
| `sw/` | Register header `dvk_regs.h` |
| `model/` | Channel model `chan.py` and the C++ reference model |
| `dv/` | Unit and top-level testbenches, bound checkers, formal harnesses, mutants |
| `syn/` | OpenROAD flow configuration for ASAP7, table generators |

## Build and test

The test command is `make check`. It runs `make lint`, `make elab`,
`make test`, `make formal` and `make mutants` at SPC=8 and NFFT=32. `.ci/run`
installs the Python packages of `dv/requirements.txt` (NumPy and SciPy) in a
virtual environment and calls it. The EDA tools (Verilator 5.052, Yosys with
slang, SymbiYosys, Verible, Icarus) and g++ must be on `PATH`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` at SPC=8, NFFT=32 and slang at that size and at SPC=64, NFFT=256, each on the default build and on the build with CDC, 64QAM and snapshot left out, and a Verible format check |
| `make elab` | Yosys with slang on both builds: no latch, loop, undriven or multiply driven net |
| `make test [TEST=name] [SEED=n] [VEC=dir] [SPC=p] [NFFT=n]` | Unit and top-level tests, listed in `doc/verification.rst` |
| `make formal` | SymbiYosys proofs of the gearbox, the bank swap and the sequencer |
| `make mutants` | The deliberate test bugs of `dv/mutants/table.tsv` for the units whose tests pass |
| `make synth SYN_UNIT=module` | OpenROAD flow synthesis of one module on ASAP7 (outside CI) |

The customer's runs are `python3 model/chan.py ... --out build/vec`,
`make test TEST=acq VEC=build/vec` and `make test TEST=los_relock SEED=4`.

## Measured results

All figures are at SPC=8 on seed 1 unless the row says otherwise, and come
from the make target named in the row. The accuracy, acquisition and
robustness targets of the requirements have not been measured, because the
chain does not reach LOCKED yet (see known issues).

| Target | Figure |
|---|---|
| `make test TEST=cdc_fft` | FFT and IFFT bit-exact against the fixed-point model at N=32 and N=128; FFT 68.0 and 65.1 dB, IFFT 61.8 and 60.0 dB against NumPy |
| `make test TEST=cdc_os` | Error against ideal compensation -20.8 and -20.6 dB at N=32 (span ±8, ±Rs/8); -18.3 to -19.2 dB at N=128 and 56 symbols, against the -20 dB limit (fails); -34.0 dB at 48 symbols and +Rs/8 |
| `make test TEST=ted` | Lock at +500 ppm: mean step 1045.2 and 1049.4 (expected 1048.6) at N=32 and N=128; at DGD = T/2 the plain X+Y tone falls to 0.36 and 0.044 of the determinant tone, and the loop still locks |
| `make test TEST=gearbox` | No sample lost or duplicated over 11,102 clocks at SPC=8 and SPC=4; at +1,000 ppm 6 idle clocks in 5,968 |
| `make test TEST=eq` | Output SNR after CMA, RDE and DD under a rotating Jones matrix with 0.7 symbol DGD: 13.9, 18.6 and 23.0 dB for QPSK, 16QAM and 64QAM at 14, 20 and 26 dB input |
| `make test TEST=eq_latency` | Equalizer loop 28 clocks (DD) and 18 clocks (CMA, RDE) at SPC=64, against the 32-clock budget; 29 and 18 at SPC=8 |
| `make test TEST=cpr` | Symbol error rate 3.1e-4, 5.2e-4 and 8.4e-4 for QPSK, 16QAM and 64QAM at 12, 19 and 25 dB with 200 kHz linewidth, bit-exact against the model |
| `make test TEST=foe` | Coarse estimate within 19.6 MHz across ±4.8 GHz (±Rs/8 taken modulo Rs/4 at the edge) |
| `make test TEST=frm` | 12 scenarios, 32,972 beats bit-exact against the model, all eight swap, conjugation and quadrant cases, offsets up to 8 symbols apart |
| `make test TEST=dmp` | 295,680 LLR fields per build bit-exact against brute-force max-log; noise variance 237 to 230 with 20 erased pilots per polarization |
| `make test TEST=top_front` | FE, CDC, TED and RSM streams, the bank ids and the tone metric bit-exact against the reference model at the top level over about 8,180 beats at N=32 and N=128; the sequencer state differs in 2 of 9,055 clocks at N=32 (fails, see known issues) |
| `make test TEST=regs` | Every register's reset value and access, every PSLVERR case on both builds, back-to-back transfers with one wait state, an access in the first clock after reset |
| `make test TEST=seq` | Sequencer fall-backs from directed stimuli: 14 retries over 8,317 clocks, every LLR erased outside LOCKED |
| `make test` | 30 passed, 0 failed, and the 4 listed known issues failed (`cdc_os`, `top_front`, `reset`, `fw_customer`), on a clean clone with `.ci/run` |
| `make formal` | Gearbox: no loss or duplication, unbounded (abc pdr). Bank swap: bounded, depth 32. Sequencer: leaves every state within its bound and returns after a loss, k-induction at depth 12 |
| `make mutants` | 27 rows of the ten units whose own tests pass: 23 killed by their tests, 3 proved equivalent (M11 by eqy, M16 and M30 by Yosys's equivalence passes) and 1 waived with its reason (M26). The 3 CDC rows wait for `cdc_os` to pass |
| `make lint-product` | Verilator `-Wall` at SPC=64, NFFT=256, default build: clean, 9 minutes and 7.9 GB (the reduced build was not run at this size) |

## Known issues

Each failing test below stays in the suite and is listed in
`dv/known_issues.txt`, so that it is run and reported without failing CI.

| Issue | Reason |
|---|---|
| The chain does not reach LOCKED (`acq`, `los_relock`, `fw_customer` fail) | On the example channel the sequencer falls back with a gearbox overflow and state timeouts. The accuracy, acquisition and robustness targets are therefore not measured, and the customer's firmware sequence polls STATUS until the watchdog ends it. |
| `cdc_os` fails at NFFT=128 | At the 56-symbol span limit the error against ideal compensation is -18.3 to -19.2 dB, against a -20 dB limit. A floating-point overlap-save with exact coefficients reaches only -19.5 dB there, and the offset estimate costs up to 1.4 dB more. |
| `top_front` fails at NFFT=32 | The design leaves FO_COARSE one clock before the model, whose FOE part predates the FOE chapter. Every front-end stream matches bit for bit. |
| `reset` fails | From a random initial state some unit checkers fire at the first clock edge, before the reset has reached the units. |
| TED at N=32 with DGD = T/2 | For seeds 3 to 5 the loop does not settle (the `ted` test fails at SEED=4). CI runs seed 1. |
| Scoreboard | The top-level scoreboard compares the front-end streams only. MEQ to DMP streams, LLRs, erasures and monitors are not yet compared with the model at the top level. |
| Not built | Blind dispersion scan, pilot-aided phase recovery, slip detection and correction, misalignment checks in LOCKED, tap-centroid recentering and re-seed, DGD monitor, snapshot buffer. |
| Not run | Synthesis and layout (`make synth`, `make pnr`), the gate-level run from X, coverage. Yosys elaboration at SPC=64, NFFT=256 ran out of memory after 6.5 minutes, so `make elab` runs at SPC=8, NFFT=32. |
| Test plan cases not written | Dropouts at every position in a beat and a clipping burst over a training word at the top level, acquisition at ±4.8 GHz with dispersion, slip and shift cases, pilot-aided cases and the 45-degree PDL corner. |
| CI time | `make check` took 26 minutes up to the end of `make formal` on a clean clone on 8 cores, against the ten minutes aimed at, mostly Verilator builds of the testbenches (`top_front` alone 10 minutes). `make mutants` took 12 minutes more. |
