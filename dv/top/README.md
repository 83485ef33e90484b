# Top-level testbench

The testbench `tb_top` instantiates `dvk_top` with `SPC`, `NFFT`, `CDC_EN`,
`QAM64_EN` and `SNAP_EN` taken from `-G`, and drives it from three places:

* a file-driven ADC model (`tb_adc.sv`) that reads the `adc.txt` beat file of
  `model/chan.py`, or sends zeros or random noise, with optional extra idle
  beats (`+adc_gap=<percent>`),
* an APB3 master that runs a firmware sequence written in C against
  `sw/dvk_regs.h`,
* a monitor on the LLR stream (`tb_axi_mon.sv`) that checks the packing rules
  and can dump every valid beat (`+llr_dump=<file>`),
* a scoreboard (`tb_score.sv`) that runs the reference model beside the design
  when `+model=<file>` names the model's shared object.

The port checks in `dv/sva/dvk_top_sva.sv` are bound to `dvk_top`, together
with checks that our own APB3 master is legal. Every unit's checker in
`dv/sva/` and the gearbox checker in `dv/unit/gearbox/` are bound into the
same build (`dv/top/tb_bind.sv` binds the two whose files carry no `bind`), so
every top-level test runs them. A watchdog ends the run with FAIL after
`+max_clocks` clocks. With `+apb_trace` the testbench prints the APB signals
once per clock, in the middle of the clock.

## Firmware

Each test's firmware is a C file in `dv/fw/` with an entry point `fw_main`,
built into a shared object and loaded with `+fw=<file>`. The firmware calls
`dvk_wr` and `dvk_rd` exactly as software on the platform would. We run it
as a coroutine (`ucontext`) inside the simulation: each call switches back to
the testbench, which performs the APB transfer and returns the result when
the transfer completes. The firmware can also wait clocks, drive `rst_n`,
pick the ADC source and read the monitor's counters through the calls in
`tb_fw.h`. A `dvk_wr` or `dvk_rd` issued straight after another transfer
starts its setup phase in the clock after the previous access phase, with
PSEL held high and PENABLE low, as APB3 allows. The master drops PSEL only
when the firmware lets time pass (`tb_wait` or the end of the firmware),
because under Verilator a clear of PSEL at the end of one transfer won over
the set of the next setup phase in the same time step. The helpers in `dv/fw/fw_util.h` and the
register test's own helpers leave one idle clock before each transfer
instead, so that the tests of other features do not depend on back-to-back
transfers, which `regs` checks on their own. The customer's sequence runs as
written, back to back. A run passes when the firmware reports no error, the monitor saw
no violation and no assertion fired, and it then prints a line starting with
PASS.

## Scoreboard

The scoreboard is bound into `dvk_top` and reads its inter-unit buses by
name. At every falling edge it hands the ADC beat and the APB signals of that
clock to the bit-exact model (`model/dvk_model_dpi.cc`, loaded with `dlopen`
so that a model change rebuilds no Verilator model) and compares the model's
outputs for the clock with the design's. The units apply reset up to R2, so
the clock ending at R3 is the model's first step, and every reset starts a
fresh model there. A transfer whose setup phase lies before R3 is therefore
not seen by the model, and the scoreboard is not run in the `reset` test.
The model is opened with the build's `CDC_EN`, `QAM64_EN` and `SNAP_EN`, so
that its BUILD register and its PSLVERR cases match the build.

| Stream | Compared in a valid beat, besides the valid bit |
|---|---|
| `fe`, `cdc`, `rsm` | 4P samples, suspect bit |
| `bin` | 2N bins, bank id, offset |
| `tim`, `tone` | NCO phase and step; tone metric and its bank id |
| `meq`, `foe`, `cpr` | 2P symbols, beat number, suspect bit |
| `win` | the gradient lanes' window, beat number |
| `taps` | 60 taps, window offset |
| `dec`, `dec_phasor` | decisions and total phasors of the gradient lanes, beat number |
| `frm`, `frm_erase`, `frm_known`, `frm_ref` | 2P symbols, frame start, erasure, known-symbol and quadrant flags |
| `llr`, `tuser` | `m_axis_tdata` and `m_axis_tuser` |
| status, every clock | `los`, `fe_settled`, `cd_est`, `tim_lock`, `tim_loss`, `gb_overflow`, `eq_conv`, `fo_est`, `fo_done`, `frm_sync`, `mon_valid`, the four clip counters, `seq_state`, `force_erase`, `acq_restart`, PREADY and `irq` |
| `sig_pow`, `noise_var`, `cpr_scale` | in every clock, because the CPR's gains (`cpr_scale`, a_X and a_Y of its `m_scale` port) come from the first two |
| `apb` | PRDATA and PSLVERR in every clock with PREADY, so every register read by firmware, monitors included |

The model gives no FOE phasors, CPR residual phase, frame timebase, frequency
correction, `cd_done`, `cd_fail`, `frm_loss` or `frm_degen`, so these are not
compared. The streams are checked in pipeline order, and the run stops at the
first mismatch with a line such as

```
MISMATCH stream taps clock 607 beat 251 lane 0 of 60 expected (3, -2) got (3, -3)
```

where the beat counts the stream's valid beats and a complex lane prints as
(I, Q). `+sb_all` reports the first mismatch of every stream instead, and
after a mismatch of the valid bit also the clock of the next valid beat on
each side. `+sb_follow` makes the model's units see the design's sequencer
state, and `+sb_front` limits the comparison to the FE to RSM streams and the
control unit. `make test TEST=top_chain SB_ARGS=+sb_all` passes these on.

The scoreboard also records the snapshot tap as the design presents it.
After a SNAP_CTRL write with START that completes without PSLVERR, it keeps
the first 4,096 entries per polarization of the selected tap (FE samples,
MEQ or CPR symbols), taken from the valid beats from the clock after the
write's action edge on, which is the clock in which the write completes. Firmware reads an entry back with `tb_tap_word`, in
SNAP_DATA's format, and compares it with what the buffer returned. This runs
with or without `+model`.

## LLR check

`dv/top/acq_check.py` runs after every top-level test with a vector. Each run
of beats between two frame starts is matched to the transmitted superframe
that agrees best with its signs. The unerased LLRs at ±15 whose sign
disagrees with `truth.txt` are then held to the LLR rule of the verification
chapter (Verification, the paragraph on LLR comparisons), which bounds them by
what Gaussian noise gives on that many saturated LLRs. The floating-point
model is run on the same vector with the same settings, MODE.PILOTS included
(`--pilots` wherever the firmware writes it, which is every test but `slip`),
and more wrong LLRs at ±15 than it gives fail as a check of their own. Each
failed check prints `FAIL <check>: <details>` with the names of the
verification chapter. The check also fails on any unerased symbol outside a known
frame alignment and on a payload BER above 2e-2, and, except in `top_chain`,
where no unerased payload LLR came out. With `--no-ber-limit` the BER is
printed but not limited, which `robust` uses because its vector sits at the
SNR of the BER target itself. The dumps are decoded in pieces of 32,768
beats, so that a run of 2^22 symbols fits in memory.

It also looks for slipped and misaligned symbols that were let out. For
each polarization it walks the unerased symbols in output order and tries,
over every window of 8 of them, the transmitted symbols turned by one, two
or three quarter turns and taken one symbol early or late. A window whose
LLR signs agree with such a variant in at least 85% of the bits, and with
the transmitted symbols in at most 70%, is slipped or misaligned, and every
LLR of it whose sign disagrees with `truth.txt` is counted. That count must
be zero. LLRs of 0 carry no sign, so they count for neither side, and a
window needs at least half of its LLRs nonzero, so that weak LLRs seldom fit
a variant by chance. A run of fewer than 8 such symbols between correct ones
can go unseen, and where nearly every LLR is 0, as in the known issue of the
64QAM runs, the count has nothing to look at. With
`--both-pols` the check also requires unerased payload and the BER limit on
each polarization on its own.

## Stream checks

| Check | Where |
|---|---|
| PREADY low while `rst_n` is low and up to R3 | SVA |
| PREADY low in the setup clock and the first access clock | SVA |
| PENABLE only with PSEL, a setup clock before every access phase, the access phase held until PREADY | SVA |
| TVALID and `irq` low from E2 (sampled low from E3), TVALID low up to R4 and `irq` up to R3 | SVA, monitor |
| Unit checkers off at E1 and E2 after the power-on fall of `rst_n`, on from E3 | SVA (`reset_applied`) |
| Every LLR within -15 to +15 | monitor |
| An erased symbol has all six slots zero | monitor |
| Slots 2m to 5 are zero for QPSK and 16QAM | monitor |
| No unerased symbol while the test expects erasure | monitor |

## Tests

Tests run at SPC=8 and NFFT=32, except `acq`, `los_relock` and
`offset_edge_n128`, which carry the example channel's dispersion and run at
NFFT=128, and `p4_clean`, `p4_step`, `p4_ppm1000_reset` and `p4_steady`, which call `make` again with SPC=4
and NFFT=16 and run on the build without CDC, 64QAM and snapshot at that
size.

| Test | What it checks |
|---|---|
| `top_chain` | The scoreboard on a 16QAM vector of 65,536 symbols without dispersion (1 GHz offset, +100 ppm, 1% clipping, 5% idle ADC clocks) at N=32, with STATUS polled and every monitor read, then the LLR check. At the first STATUS read that shows LOCKED, the firmware (`+snap_src=2`) starts a capture at the CPR tap, polls SNAP_CTRL until DONE, and reads all 8,192 entries back to back from SNAP_ADDR 0. The scoreboard compares every read with the model, and each entry must also equal the recorded tap stream. SNAP_ADDR must be back at 0 after the 8,192 reads. The read-out adds about 25,000 clocks after the vector. |
| `dr4` | Eight dropouts of 40 symbols (shorter than the LOS debounce of 16 beats) starting at each of the P symbol positions of a beat, 20,001 symbols apart after the lock, and a 12 dB clipping burst over the training word of superframe 40, on the customer's 64QAM channel without dispersion (48 superframes). The LLR check then holds the LLRs to the LLR rule. |
| `top_front` | The scoreboard on the FE to RSM streams and the control unit, with XQ two samples late and a second ACQ_START with beats in flight, at N=32. `top_front_n128` runs the same on a vector with the example channel's dispersion at N=128 and is a long test. |
| `regs` | On both CI builds: the reset value and access type of every register (the size-dependent ones computed from SPC and NFFT), read-back of every RW field with undefined bits ignored, W1C, RC and WO behaviour, five back-to-back transfers that each complete three clocks after the one before, SNR_EST zero when latched before any superframe, every PSLVERR case with nothing changed, PRDATA zero on writes and errors, exactly one wait state per transfer, a write during reset that never completes, the first access after reset completing at R4, a one-clock reset, and the meeting cases that can be driven from the ports: counter read at an increment, W1C at an event, STATUS read at a state change, ACQ_STOP and ACQ_START at a timeout edge, and a shadow write after ACQ_START. SIGNAL timeouts with the ADC idle give the exact event edges. The clip counters are compared with the clipped codes that the ADC model sent. |
| `reset` | From a random initial state (`+verilator+rand+reset+2`, seeded by SEED), a STATUS read set up in the clock in which the power-on reset ends, then six resets of one to four clocks at random points of running traffic. PREADY and TVALID low during reset, the first access after each reset (read or write) completing at R4, the sequencer back in IDLE with registers at reset values, and LLR beats flowing again. Every bound checker runs from the second rising edge after `rst_n` first falls, which is when the units have applied their reset, and never earlier. |
| `fw_customer` | The customer's bring-up sequence compiled as written, on a 64QAM vector with 3 dB margin, 2 GHz offset, 200 kHz linewidth, 500 ppm and 1% clipping, no dispersion. It must reach LOCKED before the vector ends. The monitors read after the STATUS read that saw LOCKED, which latched them, are then checked against the control chapter's accuracy and the channel: FO_EST within 600 LSB (22 MHz) of the channel's offset, each half of SNR_EST a word of the formula (-3,001 to 25,145, so not the no-signal word), with no limit against the channel's Es/N0 here, SLIP_CNT 0 because the channel has no phase jump, and CD_EST within 16 LSB (2 symbols, a scan win in the CDC chapter) of the span that `chan.py` applied, here 0. |
| `seq` | ACQ_START to SIGNAL with cause NONE, zero input holding SIGNAL with LOS set, SIGNAL advancing on a settled signal, timeouts of 200 clocks falling back to SIGNAL with retries counted, ERR_TIMEOUT and the TIMEOUT interrupt, LOS in TIMING falling back to SIGNAL with cause LOS and the LOS interrupt on `irq`, and ACQ_STOP to IDLE with cause STOP. Every LLR must be erased throughout, and at least 100 LLR beats must have come out. |
| `acq` | `make test TEST=acq VEC=<dir>` runs a `chan.py` vector through the top level with the customer's sequence (modulation from the vector), requires LOCKED within 2^19 symbols, and compares every unerased LLR with the transmitted bits, aligned by frame start. Without VEC the test makes the customer's vector itself (the example channel, seed 11, at `chan.py`'s default length of 80 superframes). The scoreboard runs with `+sb_all` (`LONG_SB_ARGS`), so it reports the first mismatch of every stream and the run goes on to the end. |
| `slip` | The blind search (MODE.PILOTS off, `+pilots=0`), because the pilot-aided mode takes the quadrant from the pilots and leaves the FRM no slip to correct. A 16QAM vector (1 GHz offset, +100 ppm, 5% idle ADC clocks) with the carrier turned by +90 degrees one symbol after the pilot at 3,264 of superframe 11 and by -90 degrees at symbol 8,170 of superframe 13, both after LOCKED (required by ADC beat 11,264, the start of superframe 11). The scoreboard, SLIP_CNT summed over the run at least 2, and the LLR check. |
| `shift` | A symbol gained at 4,000 of superframe 9 and one lost at 2,000 of superframe 16 (`chan.py --shift`), for 64QAM and QPSK on the customer channel without dispersion, LOCKED required by ADC beat 9,216, the start of superframe 9. The scoreboard and the LLR check, which finds the misaligned symbols as those that fit the transmitted stream one symbol early or late. |
| `offset_edge` | The customer channel with 8 symbols of dispersion, the largest span at N=32 (CD_SPAN 64, manual), DGD 2 and polarization rotation, at +4.8 GHz and at -4.8 GHz. LOCKED within the 2^19-symbol budget (ADC beat 65,536), then the scoreboard and the LLR check. The vectors are kept short, 24 superframes at +4.8 GHz and 48 at -4.8 GHz, where the coarse offset estimate falls back several times and LOCKED comes in superframe 42, so a lock after the end of the vector fails here although the budget allows 64. `offset_edge_n128` runs the example channel's 48 symbols at N=128 (CD_SPAN 384) over 72 superframes, which covers the whole budget, and is a long test. |
| `ppm1000` | A 16QAM vector of 14 superframes with the ADC 1,000 ppm fast, so the gearbox idles about once per thousand clocks. LOCKED must come before the vector ends. The scoreboard finds any sample lost or repeated, and `beat_count.py` then requires the LLR beats counted by the AXI4-Stream monitor and dumped to equal the model's, and the resampler to have produced fewer beats than the front end. |
| `pdl45` | 16QAM with 3 dB and with 6 dB of PDL on an axis at 45 degrees, 16 superframes each, with recentering and the re-seed on (EQ_CTRL = 3, RESEED_CNT summed and printed). The floating-point bound comes from a run with EQ_CTRL = 0, because the model's standalone tool cannot set it. LOCKED within the 2^19-symbol budget and before the vector ends, the scoreboard, and the LLR check on each polarization. |
| `los_relock` | `make test TEST=los_relock SEED=<n>` makes the example channel with a 4,000-symbol loss of signal in superframe 66 and the polarizations swapped on return, requires lock, the fall-back to SIGNAL, and relock within 2^19 symbols of LOS clearing, and checks the LLRs as `acq` does, with the scoreboard as in `acq`. |
| `min_chain` | The build without CDC, 64QAM and snapshot, with the scoreboard's model opened for the same build: QPSK and 16QAM without dispersion (1 GHz offset, +100 ppm, 1% clipping, 5% idle ADC clocks, 12 superframes), LOCKED within the 2^19-symbol budget, and the LLR check on each polarization. |
| `pilot_aided` | Pilot-aided phase recovery in QPSK, with MODE.PILOTS on (`+pilots=1`) and PA_LEN at its reset value. `pa_shift_qpsk` (12 superframes) gains a symbol at 4,000 of superframe 7 in LOCKED (required by ADC beat 7,168), so that payload symbols move onto pilot positions. `pa_swap_conj` (10 superframes) sets the polarization state at 90 degrees, which the equalizer's identity start leaves on swapped outputs, and inverts Y's Q in the receiver (`--iq-phase 0 180`), which conjugates it. That channel has no frequency offset, because the conjugated polarization would carry it with the opposite sign. `cpr_pols.py` then requires the floating-point model's CPR output 0 to carry Y and output 1 to carry X conjugated, found by correlating the last 2,048 symbols of each output with the transmitted ones, so that the case cannot quietly lose its point. The scoreboard, then the LLR check on each polarization, with the floating-point model run with `--pilots`. The tests cannot yet see whether a beat was pilot-aided, because the CPR's mode tag reaches neither a port nor a register. |
| `robust` | The robustness target on 16QAM at the SNR of the BER target (no margin), 2 GHz offset, 200 kHz linewidth, 500 ppm, polarization rotating at 1e-5 rad per symbol and 1% clipping, 528 superframes, so at least 2^22 symbols follow a lock within the first 16 superframes (required by ADC beat 16,384). The scoreboard is left out, because the model alongside takes 2.6 times the CPU time of the design alone (measured on 16 superframes), and `ROBUST_SB_ARGS=+sb_all` puts it back. The LLR check must find no unerased slipped or misaligned symbol with a wrong-sign LLR, no unerased symbol outside a known frame alignment and the LLR rule met, and it prints the BER without a limit. `ROBUST_SUPERFRAMES=<n>` runs the first n superframes of the same channel in its own directory. A long test. |
| `quality` | The sequencer's decision-quality rules on 12 superframes of the `top_chain` channel (16QAM, 98,304 symbols), four runs of `dv/fw/quality.c` with the scoreboard, one per rule (`+case=0` to 3). Case 0 writes DQ_ENTER 0 and TIMEOUT_FRAME 3,000 before ACQ_START: FRAME, polled without a gap so that no state of five clocks is missed, must show FRM_SYNC and then time out to SIGNAL with cause TIMEOUT, RETRY_CNT 1 and no EQ_DD. Case 1 sets TIMEOUT_EQ_DD 3,000 and lowers DQ_ENTER to 0 with COMMIT once EQ_DD is seen: EQ_DD must time out to SIGNAL and LOCKED must never show. Cases 2 and 3 set DQ_WIN 64 and lower DQ_COLLAPSE to 0 with COMMIT once EQ_DD or LOCKED is seen: the state must fall back to EQ_RDE with cause QUALITY, `irq` high, INT_STATUS.QUALITY (with LOCK_LOST from LOCKED, never TIMEOUT), DQ_CNT 1 and then 0, and after DQ_THR is restored EQ_RDE must hand on to FRAME with the cause kept. The thresholds sit at 0 because no real measure reaches 0, so the test needs no figure from the MUP. |
| `llr_clean_64qam` | 64QAM at 34 dB, 1.098 GHz below the carrier, no dispersion, ADC at 32 codes RMS, 8 superframes, once blind (`+pilots=0`) and once with MODE.PILOTS, RDE_DWELL and DD_DWELL at 256 (`+rde_dwell`, `+dd_dwell`). LOCKED by ADC beat 5,120 (`lock_check.py`), then the scoreboard and the LLR check. |
| `llr_span_16qam` | Blind 16QAM at 28 dB with 8 symbols of dispersion (CD_SPAN 64), tributaries delayed by 8, 8, 7 and -3 samples and SKEW set to remove them (`+skew=0x1D070808`), tributary gains of +0.99 to +2.45 dB (`chan.py --trib-gain`), DC, quadrature errors and the polarizations swapped, 8 superframes. LOCKED by ADC beat 5,120, the scoreboard and the LLR check. |
| `llr_clip_burst` | Blind 16QAM at 28 dB with five dropouts of 56 symbols, each followed 10,488 symbols later by a 12 dB clipping burst of 120 symbols starting 20 symbols before the training word of superframes 9, 11, 13, 15 and 17. LOCKED by ADC beat 7,168, before the first dropout, the scoreboard and the LLR check. |
| `llr_clip_16qam`, `llr_clip_64qam` | The example channel's impairments at a clean SNR with the ADC at 49 codes RMS, so that about 1 % of the samples clip: blind 16QAM at 28 dB (CD_SPAN 26, DGD 1.03 symbols) and blind 64QAM at 34 dB (CD_SPAN -38, DGD 0.63 symbols), -2 GHz, 200 kHz linewidth, 1e-5 rad per symbol, +500 ppm, 10 superframes. LOCKED by ADC beat 5,120, the scoreboard, and the LLR check with its bound applied to payload, training word and pilots apart (`acq_check.py --by-kind`). |
| `llr_span_sag` | The channel of `llr_span_16qam` on seed 153, where the MEQ output sags in LOCKED, with the same registers, LOCKED by ADC beat 5,120, the scoreboard and the LLR check by kind. |
| `llr_first_scale` | Blind QPSK at 9.25 dB over 32 superframes, with ACQ_START written again 2,048 clocks after every LOCKED that the firmware sees (`+restart_after=2048`), so that the LLRs checked all come from the first two superframes after a LOCKED. At least four entries to LOCKED, the scoreboard and the LLR check. The floating-point model runs without the restarts. |
| `los_first_attempt` | Two example-impairment channels at P=8 and N=32 with the light gone for ADC beats 1,911 to 2,210, during the first acquisition attempt: blind QPSK at 9.25 dB with the ADC 39.8 ppm fast (seed 5) and blind 16QAM at 15.71 dB with the ADC 500 ppm fast. STATUS is polled every 4 clocks: LOS seen and cleared, the first fall-back to SIGNAL with cause LOS, LOCKED within 2^19 symbols of the clear (`los_check.py`), the scoreboard, and the LLR check over three superframes after LOCKED. |
| `ppm1000_reset` | Blind QPSK at 22 dB with the ADC 1,000 ppm fast and TONE_THR at its reset value, 16 superframes, LOCKED by ADC beat 12,288 (superframe 12), the scoreboard, and the LLR check if it locks (`--lock-optional`). `ppm1000_reset_long` runs the same channel over 66 superframes with LOCKED by ADC beat 65,536 (2^19 symbols), and `ppm1000_reset_seeds` runs that vector's case on the bit-exact model on seeds 1 to 6 (`seed_sweep.py`, `SEED_SWEEP_SEEDS`). Both are long tests. `p4_ppm1000_reset` runs the channel at P=4 and N=16 on the reduced build. |
| `p4_clean` | The build without CDC, 64QAM and snapshot at P=4 and N=16: blind QPSK at 22 dB without clock offset, 16 superframes, LOCKED by ADC beat 24,576 and kept to the end of the vector, the scoreboard and the LLR check. `p4_clean_seeds` runs the case on the bit-exact model on seeds 1 to 6 over 66 superframes, LOCKED within 2^19 symbols of LOS clearing and kept, and is a long test. `p4_clean_long` runs the same channel on the design over 66 superframes. |
| `p4_steady` | The same build at P=4 and N=16: blind 16QAM at 28 dB on a fixed 45-degree polarization state with 3 dB of loss on transmitted Y, no clock offset, dispersion or dropout, 19 superframes. LOCKED reached and kept (STATUS and INT_STATUS read every 64 clocks), the scoreboard, at most 0.3 % of the payload symbols erased from 2.25 superframes after LOCKED (`steady_check.py`), and the LLR check. |
| `p4_step` | The same build at P=4 and N=16: blind 16QAM at 28 dB with the ADC 119 ppm fast, 12 superframes, LOCKED by ADC beat 16,384. The scoreboard dumps the TED's timing words (`+tim_dump`), and `step_check.py` requires every mean of 600 words in LOCKED within 10 % of ppm·2^21·10^-6, besides the LLR check. |
| `scan_noise` | The blind scan (CD_CTRL = CD_SCAN) on ADC noise, which has no clock tone, with the scoreboard: CD_SCAN must end in SIGNAL with cause CD_FAIL and INT_STATUS.CD_FAIL set, and start again, with every LLR erased. |

## Channel cases

The chan.py arguments of every vector that the tests make are kept in
`dv/tests/cases/<case>.chan`, one case per file, with comment lines starting
with `#`. The test adds `--spc` and `--out`, and for the older vectors also
the seed and the length, and a vector is made again when its case file
or `chan.py` changes. The tests with several cases (`shift`, `offset_edge`,
`offset_edge_n128`, `pdl45`) run every case and fail at the end if one
failed, each in its own `build/run_<case>/`.

## Long tests

`acq`, `los_relock`, `offset_edge_n128`, `top_front_n128` and `robust` are
in `LONG_TESTS` and are left out of the default test list. The first four
are the only tests that need the NFFT=128 build, and that build, the vector
and the simulation together take longer than a CI run allows for one test.
`robust` runs on the default build, but its 2^22 symbols take far longer
than a CI run. They run by name as shown below.

`top_p64` runs the design at the product size, P=64 and N=256, on the
example channel (48 superframes) with the scoreboard and the LLR check, and
`TOP_P64_SPC` and `TOP_P64_NFFT` set another size. It is a long test too,
and its build is kept small for the shared machine. It has its own
directory (`build/top_long_p<P>_n<N>`) and no coverage, runs Verilator and
the C++ compile as two steps with two jobs at nice 10, limits each process
to 12 GB of virtual memory (`TOP_P64_VMEM`) and groups the C++ into 4P
units (`TOP_P64_GROUPS`). Verilator groups its output into as many units as
it has jobs, so with two jobs and `--build` the first attempts had to
compile the evaluation code as two units (about 90 MB of C++ each at P=16
without coverage), while Verilator kept its 3.7 GB. A compile that is
stopped resumes from the objects it left.

At P=16 and N=128 Verilator takes 5.1 minutes and 3.7 GB for 352 MB of C++
in 1,651 files, which two jobs compile in about 13 minutes in under 1 GB.
At P=32 and N=256 Verilator reached 6.8 GB and had not finished after 9.6
minutes, and at P=64 it held 9.7 GB two minutes in. Neither build has
finished beside the other jobs on the shared machine.

## Running

```
make test TEST=regs
make test TEST=acq VEC=build/vec
make test TEST=los_relock SEED=4
make test-robust
make test-robust ROBUST_SUPERFRAMES=64
make test TEST=top_p64 TOP_P64_SPC=16 TOP_P64_NFFT=128
```

The runner behind `make test` stops a test after 30 minutes of wall clock,
so the full `robust` runs through its own target as shown.

Builds go to `build/top_p<SPC>_n<NFFT>_<full|min>/`, firmware to
`build/fw/`, the model's shared object to `build/model_so/`, and the vectors
that the tests make to `build/vec_*`. Each of these directories is made under
its own `flock` lock, so tests that run side by side build a shared output
once and never wait for a build they do not use. Every CI top-level test,
`top_front` included, runs on the one default build at SPC=8 and NFFT=32, and
`regs` also on the reduced build, so CI makes two Verilator models of the
whole design.

## Build and run time

The C++ of a top-level model is about 127 MB in 94 files, and its compile
takes nearly all of the build (587 s of 673 s in one build). The evaluation
code is compiled at -O1 and the start-up code at -O0, and `TOP_OPT_FAST`
sets the first. The figures below were measured on the shared 8-core machine
while other builds ran, so the build times vary with the load.

| Build or run (P=8, N=32, default build) | -O1 (default) | -O0 |
|---|---|---|
| Verilator build, load 20 to 30 | 11 min 38 s (10 min 16 s CPU) | 8 min 7 s (4 min 35 s CPU) |
| Verilator build, light load | 6 min 50 s (8 min 45 s CPU) | not measured |
| `reset`, SEED=1, 100,000 clocks at most | 6.5 s | 68.7 s |
| `regs`, default build only | 1.0 s | 11.6 s |
| `seq` | 2.6 s | 27.5 s |
| `top_chain` with `+sb_all`, 9,315 clocks with the model | 5.1 s | 36.5 s |
| `fw_customer` up to LOCKED, 15,530 clocks | 4.5 s | 51.1 s |
| `dr4`, 49,176 clocks | 18.3 s | not measured |
| `scan_noise`, whole test, 6,747 clocks with the model | 16.9 s | not measured |
| `ppm1000`, whole test, 15,005 clocks with the model | 26.9 s | not measured |
| `shift`, whole test, two cases of 22,367 clocks | 79.1 s | not measured |
| `offset_edge`, whole test, two cases of 25,323 clocks | 142.0 s | not measured |
| `pdl45`, whole test, two cases of 17,191 clocks | 165.6 s | not measured |
| `top_chain` with the snapshot read-out, 32,560 clocks with the model | 20.0 s (19.6 s CPU) | not measured |
| `min_chain`, one case of 13,659 clocks with the model, minimal build | 55.5 s (12.2 s CPU) | not measured |
| `robust`, 541,675 clocks without the model | 1,015 s (279 s CPU) | not measured |
| `acq` on the customer's vector, 82,711 clocks with the model, N=128 | 1,056 s (381 s CPU) | not measured |
| `los_relock`, SEED=4, 135,971 clocks with the model, N=128 | 1,416 s (638 s CPU) | not measured |

The run figures are the Verilator models run with the arguments of the
`make test` target named in the row, on the RTL as it stood when they were
taken. The rows with CPU time were taken at a load of 20 to 40, so their
wall time says little. Beside its simulation, `robust` spends 1,407 s in
`chan.py` (made once), 386 s of CPU in the floating-point model and 64 s and
1.2 GB in the LLR check. The whole-test rows include making the vectors, the floating-point
model and the LLR check, measured at a load of 12 to 25, and `slip` has no
figure because its one run waited for a build. Beside the simulation, `fw_customer` and `dr4` spend about 40 s and
34 s in the floating-point model and 50 s in `chan.py`. At -O0 a test is
about ten times slower, so `fw_customer` would take over three minutes once
the firmware runs to the end of its vector, and we keep -O1.

