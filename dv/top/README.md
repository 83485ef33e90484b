# Top-level testbench

The testbench `tb_top` instantiates `dvk_top` with `SPC`, `NFFT`, `CDC_EN`,
`QAM64_EN` and `SNAP_EN` taken from `-G`, and drives it from three places:

* a file-driven ADC model (`tb_adc.sv`) that reads the `adc.txt` beat file of
  `model/chan.py`, or sends zeros or random noise, with optional extra idle
  beats (`+adc_gap=<percent>`),
* an APB3 master that runs a firmware sequence written in C against
  `sw/dvk_regs.h`,
* a monitor on the LLR stream (`tb_axi_mon.sv`) that checks the packing rules
  and can dump every valid beat (`+llr_dump=<file>`).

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

## Stream checks

| Check | Where |
|---|---|
| PREADY low while `rst_n` is low and up to R3 | SVA |
| PREADY low in the setup clock and the first access clock | SVA |
| PENABLE only with PSEL, a setup clock before every access phase, the access phase held until PREADY | SVA |
| TVALID and `irq` low from the third edge with `rst_n` low, TVALID low up to R3 | SVA, monitor |
| Every LLR within -15 to +15 | monitor |
| An erased symbol has all six slots zero | monitor |
| Slots 2m to 5 are zero for QPSK and 16QAM | monitor |
| No unerased symbol while the test expects erasure | monitor |

## Tests

Tests run at SPC=8 and NFFT=32, except `acq` and `los_relock`, which carry
the example channel's dispersion and run at NFFT=128.

| Test | What it checks |
|---|---|
| `regs` | On both CI builds: the reset value and access type of every register (the size-dependent ones computed from SPC and NFFT), read-back of every RW field with undefined bits ignored, W1C, RC and WO behaviour, five back-to-back transfers that each complete three clocks after the one before, SNR_EST zero when latched before any superframe, every PSLVERR case with nothing changed, PRDATA zero on writes and errors, exactly one wait state per transfer, a write during reset that never completes, the first access after reset completing at R4, a one-clock reset, and the meeting cases that can be driven from the ports: counter read at an increment, W1C at an event, STATUS read at a state change, ACQ_STOP and ACQ_START at a timeout edge, and a shadow write after ACQ_START. SIGNAL timeouts with the ADC idle give the exact event edges. The clip counters are compared with the clipped codes that the ADC model sent. |
| `reset` | Six resets of one to four clocks at random points of running traffic, starting from a random initial state (`+verilator+rand+reset+2`, seeded by SEED). PREADY and TVALID low during reset, the first access after reset (read or write) completing at R4, the sequencer back in IDLE with registers at reset values, and LLR beats flowing again. |
| `fw_customer` | The customer's bring-up sequence compiled as written, on a 64QAM vector with 3 dB margin, 2 GHz offset, 200 kHz linewidth, 500 ppm and 1% clipping, no dispersion. It must reach LOCKED before the vector ends, then SNR_EST must be positive for both polarizations, CD_EST 0 (no scan and a zero span), SLIP_CNT 0 and FO_EST within 2,000 LSB (73 MHz) of the channel's offset. |
| `seq` | ACQ_START to SIGNAL with cause NONE, zero input holding SIGNAL with LOS set, SIGNAL advancing on a settled signal, timeouts of 200 clocks falling back to SIGNAL with retries counted, ERR_TIMEOUT and the TIMEOUT interrupt, LOS in TIMING falling back to SIGNAL with cause LOS and the LOS interrupt on `irq`, and ACQ_STOP to IDLE with cause STOP. Every LLR must be erased throughout, and at least 100 LLR beats must have come out. |
| `acq` | `make test TEST=acq VEC=<dir>` runs a `chan.py` vector through the top level with the customer's sequence (modulation from the vector), requires LOCKED within 2^19 symbols, and compares every unerased LLR with the transmitted bits, aligned by frame start. Without VEC the test makes the customer's example channel at 72 superframes. |
| `los_relock` | `make test TEST=los_relock SEED=<n>` makes the example channel with a 4,000-symbol loss of signal in superframe 66 and the polarizations swapped on return, requires lock, the fall-back to SIGNAL, and relock within 2^19 symbols of LOS clearing, and checks the LLRs as `acq` does. |

`dv/top/acq_check.py` does the LLR comparison. Each run of beats between two
frame starts is matched to the transmitted superframe that agrees best with
its signs. It fails on any wrong LLR at full magnitude (at the demapper's
scale of one unit per nat, a correct LLR of 15 is wrong with probability
below 3e-7), on any unerased symbol outside a known frame alignment, and on a
payload BER above 2e-2, which a vector with 3 dB of margin must beat by far.

## Long tests

`acq` and `los_relock` are in `LONG_TESTS` and are left out of the default
test list. They are the only tests that need the NFFT=128 build, and that
build, the vector and the simulation together take longer than a CI run
allows for one test. They run by name as shown below.

## Running

```
make test TEST=regs
make test TEST=acq VEC=build/vec
make test TEST=los_relock SEED=4
```

Builds go to `build/top_p<SPC>_n<NFFT>_<full|min>/`, firmware to
`build/fw/`, and the vectors that the tests make to `build/vec_*`. Each of
these directories is made under its own `flock` lock, so tests that run side
by side build a shared output once and never wait for a build they do not
use.
