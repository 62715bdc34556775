# Sampit-BB

Sampit-BB is a 64-channel GNSS tracking baseband in SystemVerilog. It takes one
complex 4-bit sample stream at 38.4 Msps and tracks BPSK-R and sine-BOC
signals with code and carrier loops closed in hardware, on one 384 MHz clock.
Eight correlator engines each own eight channels and correlate every 512-sample
block once for each running channel. One loop processor closes the loops for
all of them and writes NCO updates back. Sine-BOC channels use the unambiguous
pseudo-correlation-function (PCF) discriminator with a kappa ramp, and a lock
monitor flags and recovers from side-peak locks. Measurement records leave on
AXI4-Stream, and the host programs the block over AXI4-Lite.

```
 sample in --> spt_smp --------------------> sample buffer (one per engine)
                                                   |
 AXI4-Lite --> spt_reg --> config, code RAM --> spt_sch --> spt_rep --> spt_cor --> dump FIFO --+
     irq <---- spt_reg                 ^   (x8 engines: state RAM, code RAM, mailboxes)         |
                                       |                                                        v
                                       +------------- NCO updates <----------- spt_lp <--> spt_mon
                                                                                 |
                                          AXI4-Stream <-- spt_meas <-------------+
```

## Features

- Up to 64 channels in eight engines (`NUM_ENGINES` 1 to 8), seven 28-bit
  saturating complex correlators a channel (gated E1, E2, L1, L2, and P, VE,
  VL).
- BPSK-R(n) and sine-BOC(m,n) with M = 2m/n even from 2 to 12, at code rates
  up to 10.23 Mcps. MBOC is tracked as sine-BOC(1,1).
- Code RAM of 10,230 chips and a secondary code of up to 2,048 bits a channel,
  loaded by the host, with parity. A parity error stops only its channel.
- Dumps on the exact code-epoch sample anywhere in a block, integrations of a
  programmed number of epochs.
- Loop processor with a pipelined CORDIC, the gated PCF discriminator of
  equation (41) of Yao et al. (Section IV.D) or normalized early-minus-late for
  BPSK-R, Costas or PLL carrier discriminator with FLL assist, a second-order
  carrier-aided DLL and a third-order PLL. NCO updates take effect at the first
  sample of the second block after the dump.
- Lock monitor with C/N0, phase-lock indicator, a noise floor from the measured
  input power, the PCF energy test, the VE/VL side-peak watchdog, cycle-slip
  flags and recovery sweeps over +/-1.5 chips. A record of a sine-BOC channel
  is held until the dumps after its measurement sample have been judged.
- Measurement records for every running channel on one sample, with lock time,
  a record FIFO of 85 records and AXI4-Stream backpressure.
- Shadow configuration with commit and configuration generations, session
  tags, and a C register header (`include/spt_regs.h`).
- Build options `VEVL_ENABLE` and `SECONDARY_ENABLE`. The default build and the
  build with both removed are linted, elaborated and tested.

The specification is [doc/interface.rst](doc/interface.rst), and the review
table is [doc/design_review.rst](doc/design_review.rst).

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the build with both options removed |
| `make elab` | The synthesis tool's lint: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Every test in `dv/tests/tests.list` on the simulator, in parallel |
| `make mutants` | Deliberate one-line RTL faults, each run on a copy against its test (`dv/mutants`) |
| `make coverage`, `make formal` | Line and branch coverage, and the proofs (`dv/cov`, `dv/formal`) |
| `make synth`, `make synth-small` | Synthesis at the slow corner, full size or one engine (`syn/`) |

CI runs `.ci/run`, which installs its packages and calls `make lint`,
`make elab`, `make test`, `make formal` and `make mutants`. The tools, their versions and the
step each one runs are listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure was measured by the make target named in its row, on the default
build unless the test sets other parameters.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Engine cycles a block, 64 channels, integrations of 1 to 20 ms | at most 4,608 of 5,120 | 4,214 | `make test` (`top_throughput`) |
| Input samples against correlated samples per channel | equal | equal in all 6,208 records | `make test` (`top_throughput`) |
| Dump to NCO update taking effect, every channel dumping in one block | at most two blocks | two blocks, each update at least 6,006 cycles before its apply block | `make test` (`top_update_latency`) |
| Loop-processor initiation interval | 16 cycles | 16, 128 records in 2,019 cycles | `make test` (`lp_burst`, `lp_boc_burst`) |
| Pull-in, sine-BOC(1,1), 40 dB-Hz, 500 trials | at least 98% | 100.0% (500 of 500) | `make test` (`lp_pullin`) |
| Code-error deviation against double precision, eight cases | at most 1.1 | 0.997 to 1.004, no recovery started | `make test` (`lp_accuracy`) |
| S-curve zero crossings over +/-1 chip, kappa up to 0.5 | one | one unfiltered for M = 2, 4, 12; through 4 MHz one for M = 2, five to seven for M = 4 and 12 | `make test` (`pcf_scurve`) |
| Slow-corner timing at 2.604 ns | no negative slack | WNS 0 ps, worst path +78 ps | `make synth` |
| Size, full build | | 545,790 cells (140,177 registers), 46 macros, 176,420 um^2 | `make synth` |
| Mutants | 30, at most two waived | 28 killed, 2 proved equivalent, none waived | `make mutants` |
| Tests | all pass | 74 passed, 1 known failing | `make test` |
| Line and branch coverage of the RTL | 90% each | 98.1% of lines, 98.4% of branches, all 9 cover points hit | `make coverage` |
| Proofs | proved | 8 of 8 proved in full (no bound) | `make formal` |

## Known issues

Each line gives the issue and its reason.

- The S-curve of sine-BOC(2,1) and sine-BOC(6,1) through a 4 MHz double-sided
  filter has five to seven stable zero crossings over +/-1 chip, against the
  one the requirements ask for (`pcf_scurve`, kept on the known-failing list).
  The filter removes most of the main lobes of these signals. The invariant
  holds with 8 and 20 MHz filters (`pcf_scurve_wide`), and the top-level tests
  for M = 4 and 12 use such filters.
- C/N0 reads about 7.5 dB high when the front end band-limits the noise to
  4 MHz, because the noise floor assumes independent samples.
- Top-level tracking tests run the DLL as first order (DLL_K2 = 0). A
  second-order DLL with carrier aiding wound up during pull-in in an early
  top-level run, when the aiding scale was still 16 bits. The second-order
  path is checked bit-exactly in the loop-processor tests but was not checked
  again at the top level.
- The side-peak watchdog count is not cleared by a recovery, so `WD_THR` and
  `REC1.WAIT` must leave room for it to drain after a return (stated in the
  specification). The pull-in run needed WD_THR = 1.5 and WAIT = 80.
- Found by reading the record-release logic, not by a test: while a channel
  waits for a release by its session event, a new marker of that channel with
  a window above 0 may overwrite the held record before it is read.
- The channel-state RAM cannot be corrupted from the ports, so its parity
  error is tested only at engine level by a fault-injection test
  (`eng_ctx_parity`). The top-level parity test covers the code RAM.
- Verilator reads freed memory during elaboration when `NUM_ENGINES` is
  overridden with the loop-processor bind file in the build. The top-level
  testbench therefore defaults to eight engines, and its tests name smaller
  builds with a parameter.
- `spt_lp.sv` (about 625 lines of logic) and `spt_reg_cmd.sv` (601 lines) are
  just past the 600-line guideline for splitting a module.
- Equivalent mutants are proved by SymbiYosys miters from reset, not by eqy,
  because a changed reset value cannot be shown equivalent partition by
  partition.
- The timing margin is thin in places: the layout estimate of synthesis meets
  the clock by 11 ps, and the monitor's threshold products moved by up to
  250 ps between synthesis runs. Place and route (`make pnr`) has not been run,
  and hold is not timed before layout.
- `make coverage` is not in CI yet, and it fails as a target today although
  its figures pass. `top_mon_regs` expects at least one cycle-slip flag with
  SLIP_THR = 1, which depends on the random sequence: it passes at its listed
  seed but fails at seeds 1, 2 and 4 in the simulator and under Verilator's
  random generator. The coverage builds also leave out the bound checkers,
  because Verilator 5.052 evaluates `$stable` wrongly on a signal declared in
  a generate loop (the checkers still run in `make test`).
- The measurement record FIFO of `spt_meas` is not proved formally, because
  its depth is fixed in the RTL and has no small size to prove at.
- The 28-bit accumulators cannot saturate in a 1 to 20 ms integration (the
  bound is 29.1 ms at full scale), which conflicts with the wording of the
  jammer case. The jammer test uses a longer integration.
