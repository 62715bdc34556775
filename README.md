# Sampit-BB

Sampit-BB is a family of GNSS baseband blocks in SystemVerilog, each usable
alone, on one 384 MHz clock and one 4-bit I/Q sample stream at 38.4 Msps. The
tracking baseband (`spt_top`) tracks 64 channels of BPSK-R and sine-BOC
signals with code and carrier loops closed in hardware. The acquisition engine
(`spt_acq_top`) searches long BOC codes by FFT correlation and hands the host
the code phases and Dopplers that start the tracking channels. The tools, their
versions and the step each one runs are listed in [tools/README.rst](tools/README.rst).

## Tracking baseband

The tracking baseband takes one complex 4-bit sample stream at 38.4 Msps and
tracks BPSK-R and sine-BOC signals with code and carrier loops closed in
hardware, on one 384 MHz clock. Eight correlator engines each own eight
channels and correlate every 512-sample block once for each running channel.
One loop processor closes the loops for all of them and writes NCO updates
back. Sine-BOC channels use the unambiguous pseudo-correlation-function (PCF)
discriminator with a kappa ramp, and a lock monitor flags and recovers from
side-peak locks. Measurement records leave on AXI4-Stream, and the host
programs the block over AXI4-Lite. This is release 1.1, and the VERSION
register reads 0x0001_0100.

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

### Features

- Up to 64 channels in eight engines (`NUM_ENGINES` 1 to 8), seven 28-bit
  saturating complex correlators a channel (gated E1, E2, L1, L2, and P, VE,
  VL).
- BPSK-R(n) and sine-BOC(m,n) with M = 2m/n even from 2 to 12, at code rates
  up to 10.23 Mcps. MBOC (CBOC and TMBOC) is tracked as sine-BOC(1,1).
- Code RAM of 10,230 chips and a secondary code of up to 2,048 bits a channel,
  loaded by the host, with parity. A parity error stops only its channel.
- Dumps on the exact code-epoch sample anywhere in a block, integrations of a
  programmed number of epochs.
- Loop processor with a pipelined CORDIC, the gated PCF discriminator of
  equation (41) of Yao et al. (Section IV.D) or normalized early-minus-late for
  BPSK-R, Costas or PLL carrier discriminator with FLL assist, a second-order
  carrier-aided DLL and a third-order PLL. NCO updates take effect at the first
  sample of the second block after the dump.
- Lock monitor with C/N0, phase-lock indicator, the PCF energy test, the VE/VL
  side-peak watchdog, cycle-slip flags and recovery sweeps over +/-1.5 chips.
  The side-peak tests decide on power averages over several dumps with
  hysteresis, and the slip test on an averaged phase error, so that sine-BOC
  tracking at 35 dB-Hz and 1 ms is not swamped by false flags. Both tests
  settle after a session's start and after a sweep's return, and code lock is
  reported only while they are clean and the carrier loop has locked since
  code lock was gained. Its noise floor comes from the measured input power
  and a noise-bandwidth factor that you program from your front end, and a
  C/N0 offset takes the signal loss of the front-end filter. Every record is
  held until the dumps after its measurement sample have been judged.
- Measurement records for every running channel on one sample, with lock time,
  a record FIFO of 85 records and AXI4-Stream backpressure.
- Shadow configuration with commit and configuration generations, session
  tags, and a C register header (`include/spt_regs.h`). VERSION reads 1.1.
- Build options `VEVL_ENABLE` and `SECONDARY_ENABLE`. The default build and the
  build with both removed are linted, elaborated, tested and synthesized.

The specification is [doc/interface.rst](doc/interface.rst), and the review
table is [doc/design_review.rst](doc/design_review.rst).

## Acquisition engine

The acquisition engine captures a snapshot of the sample stream, resampled by
an integrate-and-dump NCO so that N = 2^n samples span one code period, and
searches one satellite at a time over every code phase of that period and a
grid of Doppler bins. Each block of the snapshot is wiped of the bin's Doppler,
transformed by a streaming FFT, multiplied by the conjugate spectrum of the
code replica and transformed back, and the powers of K blocks are summed with
a code-Doppler offset. One record leaves for every bin and a summary for every
job. This is release 1.0 of the engine, and its VERSION register reads
0x0001_0000.

```
 sample in --> spt_acq_in --> snapshot RAM
                                   |
 AXI4-Lite --> spt_acq_reg --> job queue --> spt_acq_seq --> Doppler wipe-off --> forward FFT --+
     irq <---- spt_acq_reg                        |                              (spt_acq_fft)  |
                                                  +--> spt_acq_code --> code replica --^        |
                                                                                                v
                                                            code spectrum RAM --> spt_acq_mul
                                                                                                |
 AXI4-Stream <-- spt_acq_res <-- spt_acq_acc (power, sums, peaks) <-- inverse FFT (spt_acq_fft) <--+
```

### Features

- Snapshot of up to `SNAP_SAMPLES` complex samples (131,072 by default) at
  38.4 MHz x RATE / 2^32, with rounding and saturating requantization to
  4 bits, a saturation count, input power windows and captures at a given
  sample count of the block's own 64-bit counter.
- Two code banks of 10,230 chips with parity, BPSK-R and sine-BOC with
  M = 2m/n even from 2 to 12, loaded by the host while the other bank is read.
- Plain circular correlation (L = N) and a zero-padded mode (L = 2N) that keeps
  a whole code period under every lag, so data and secondary-code sign changes
  cost nothing. N from 1,024 to `N_MAX` (32,768 by default).
- Streaming radix-2^2 single-path delay-feedback FFTs of 1,024 to 65,536
  points, one point a cycle, 16-bit data with a programmable shift at every
  stage and saturation counts, twiddles from two 256-entry tables.
- Non-coherent sums of K blocks at a code-Doppler offset of round(k d_b)
  cells, and a one-pass peak search per bin: the maximum with its two
  neighbours, the largest cell at least EXCL cells away, the mean and a
  detection test.
- A job queue of two with refusals, ABORT at a block boundary, a record FIFO
  whose credits pause the search between bins when the stream is held, and a
  C register header (`include/spt_acq_regs.h`).

The specification is [doc/acq_interface.rst](doc/acq_interface.rst).

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the tracking baseband's default build, its build with both options removed, and the acquisition engine |
| `make elab` | The synthesis tool's lint of the same three builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Every test in `dv/tests/tests.list` on the simulator, in parallel |
| `make seeds N=10` | Every test with random stimulus again at `N` seeds derived from its listed one |
| `make mutants` | Deliberate one-line RTL faults, each run on a copy against its test (`dv/mutants`) |
| `make coverage`, `make formal` | Line, branch and cover-point coverage, and the proofs (`dv/cov`, `dv/formal`) |
| `make synth`, `make synth-small`, `make synth-noopt` | Synthesis at the slow corner: full size, one engine, or full size with both options removed (`syn/`) |
| `make pnr` | Synthesis, then place and route of the engine, the loop processor with the monitor, and the registers with the measurement unit, each at both corners (`syn/README.rst`) |
| `make equiv-units`, `make equiv-routed` | Equivalence of the synthesized units and of the routed units with the RTL |
| `make gate-test`, `make gate-reset` | The one-engine netlist in a top-level tracking test, and leaving reset from unknown values |
| `make synth-acq` | Synthesis of the full-size acquisition engine at the slow corner |
| `make acq-detect` | Detection and false-detection rates of the 4,092-chip search at full size in the NumPy model (`dv/acq/py`), outside CI |

CI runs `.ci/run`, which installs its packages and calls `make lint`,
`make elab`, `make test`, `make coverage`, `make formal` and `make mutants`
for both blocks. Coverage and the proofs cover the tracking baseband only.

## Measured results

Each figure was measured by the make target named in its row, on the default
build unless the test sets other parameters. Tests run with their listed seeds.
The figures of `make test` were measured on the CI machine (8 cores, AMD
EPYC). Another build machine with the same simulator version drew other noise
in the statistical runs, so their figures can differ by a few counts from one
machine to another (known issues).

### Tracking baseband

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Engine cycles a block, 64 channels, integrations of 1 to 20 ms | at most 4,608 of 5,120 | 4,214 | `make test` (`top_throughput`) |
| Input samples against correlated samples per channel | equal | equal in every record | `make test` (`top_throughput`) |
| Dump to NCO update taking effect, every channel dumping in one block | at most two blocks | two blocks, each update at least 6,006 cycles before its apply block | `make test` (`top_update_latency`) |
| Loop-processor initiation interval | 16 cycles | 16 | `make test` (`lp_burst`, `lp_boc_burst`) |
| Pull-in, sine-BOC(1,1), 40 dB-Hz, 500 trials | at least 98% | 100.0% (500 of 500) with the recommended monitor settings and with the settings of `lp_pullin` (loop settings below the table) | `make test` (`lp_pullin_recommended`, `lp_pullin`) |
| Code-error deviation against double precision, eight cases, monitor active | at most 1.1 | 0.997 to 1.004, no recovery started | `make test` (`lp_accuracy`) |
| S-curve zero crossings over +/-1 chip, kappa up to 0.5 | one | one unfiltered for every M from 2 to 12 and for CBOC and TMBOC. Through the 4 MHz double-sided filter one for M = 2, CBOC and TMBOC, seven up to kappa 0.15 and five above for M = 4, and seven at kappa 0 and five from 0.05 for M = 6 to 12 (known issues). One for every M with 8 MHz for M = 4 and 20 MHz for M = 6 to 12. Stable crossings are counted on the ideal-code S-curve R_E^2 - R_L^2 of the PCF of equation (41) for sine-BOC(M/2,1) at the recommended early-late spacing of 2/(5M) chip, kappa 0 to 0.5 in steps of 0.05, on a 1/2,400-chip grid, with lobes below 0.1% of its largest magnitude ignored | `make test` (`pcf_scurve`, `pcf_scurve_wide`, `pcf_mboc_cboc`, `pcf_mboc_tmboc`) |
| Side-peak handover of sine-BOC(1,1) at +/-Ts, recommended settings, 64 handovers a level | no code lock without the flag off the main peak; at least 98% of channels end on the main peak | no unflagged lock off the main peak at any level in either build, and at 35 dB-Hz, where `lp_monitor_side_35` and `lp_monitor_side_35_novevl` gate it, none in 484 and 223 records taken more than 0.25 chip off; on the main peak 64 of 64 at 40 and 45 dB-Hz in both builds, 51 of 64 at 35 dB-Hz, and 4 of 64 at 35 dB-Hz without VE and VL (`lp_monitor_side_35_target`, `lp_monitor_side_35_novevl_target`, known issues) | `make test` (`lp_monitor_side*`) |
| Dumps flagged on the main peak, sine-BOC(1,1), 64 channels over 600 dumps, after settling | at most 1% at 35 dB-Hz with no recovery and no channel idled, at most 0.5% at 40 and 45 dB-Hz | 1.183% at 35 dB-Hz with three recoveries on two data channels after real slips (known issues); 0% at 40 and 45 dB-Hz; without VE and VL 0.124% at 40 and 0% at 45 dB-Hz, and at 35 dB-Hz lock is withheld below the C/N0 floor (known issues) | `make test` (`lp_monitor_main*`) |
| False cycle slips from noise, 35 dB-Hz, 1 ms, 64,000 dumps a kind | at most 1 in 10,000 dumps | pilots: 0 (sine-BOC) and 1.6e-5 (BPSK-R); data: 1.09e-4 (7 in 64,000) for both sine-BOC and BPSK-R (known issues) | `make test` (`lp_slip_noise_35`) |
| Carrier phase step of 0.3 cycle at 40 dB-Hz flagged in the record that covers it | every trial | pilots 64 of 64; data channels 59 of 64 for both BPSK-R and sine-BOC (known issues) | `make test` (`lp_slip_step_40`) |
| C/N0 against the synthesized value, BPSK-R(1) and sine-BOC(1,1), 35 to 45 dB-Hz, 4 MHz and unfiltered | within 1 dB | -0.66 to +0.04 dB at the listed seeds | `make test` (`top_cn0_bpsk_filtered`, `top_cn0_bpsk_unfiltered`, `top_cn0_boc_filtered`, `top_cn0_boc_unfiltered`) |
| Code lock reported by a channel without signal, at least 50 dumps | never | never, 6 channels over 53 or 54 dumps each | `make test` (`top_no_signal_filtered` and the C/N0 tests) |
| Second-order DLL and third-order PLL at the top level, code error after lock | within 0.05 chip | 0.037 chip at worst, five modulations | `make test` (`top_loop_*`) |
| Doppler ramp of 50 Hz/s with a slope step, 40 dB-Hz, 4 MHz | lock held, no slip, within 0.05 chip | held for BPSK-R(1) (0.011 chip, phase error -0.007 +/- 0.025 cycle), sine-BOC(1,1) (0.022 chip, 0.010 +/- 0.014 cycle), both time-scaled, BPSK-R(10) at 1 ms (0.027 chip, no slip flagged) and with 2 ms integrations (0.021 chip) | `make test` (`top_dyn_*`) |
| MBOC tracked as sine-BOC(1,1), code error after lock | within 0.05 chip, no unflagged side peak | 0.021 chip (CBOC), 0.024 chip (TMBOC), no exception | `make test` (`top_mboc_cboc`, `top_mboc_tmboc`) |
| Slow-corner timing at 2.604 ns, full size | no negative slack | WNS 0 ps, worst path +36.4 ps, +2 ps by the layout estimate | `make synth` |
| Size, full build | | 565,897 cells (146,781 registers), 46 macros, 179,654.5 um^2 | `make synth` |
| Cost of the two build options | | 61,718 cells, 12,588 registers, 8,355 um^2 (4.7%) | `make synth`, `make synth-noopt` |
| Layout at 384 MHz, per unit | every net routed, no DRC violation, no negative slack at WC and BC | met for the engine on the final RTL (setup slack 260.2 ps at WC, hold 17.0 ps at BC), and for the loop processor with the monitor (setup 423.9 ps, hold 10.8 ps) and the registers with the measurement unit (setup 49.6 ps, hold 14.6 ps) on RTL of those units unchanged since their layout (figures in `syn/README.rst`) | `make pnr` |
| Equivalence of netlist and RTL | proved | every unit of the full-size build (eight engines, loop processor, registers with the measurement unit, sample intake) proved on the final RTL as synthesized, and the engine as routed; the loop processor and the registers with the measurement unit proved as routed on RTL of those units unchanged since their layout; the whole flat netlist gave no answer on an earlier RTL and was not run again | `make equiv-units`, `make equiv-routed`, `make equiv` |
| One-engine netlist in a top-level tracking test | passes | passed, 1,333,671 cycles with no output mismatch against the RTL | `make gate-test` |
| Control outputs leaving reset from unknown values | known | all seven known from the first clock edge in reset | `make gate-reset` |
| Mutants | 30, at most two waived | 50 rows, every one run on the final RTL: 46 killed, 3 proved equivalent, 1 waived (`m055`, known issues) | `make mutants` |
| Tests, both blocks | all pass | 180 passed and 7 known failing, each with the failure its entry names | `make test` |
| Seed sweep of the monitor, recovery and lock tests of the loop processor on its final RTL (18 tests) | failures fixed or listed | 180 runs on the earlier build machine: 175 passed, 5 failed, each listed (known issues); not run on the CI machine, and the top-level dynamics and C/N0 tests were not swept | `make seeds N=10` (named tests) |
| Proofs | proved | 14 of 14, the held-record release bound checked to 32 cycles | `make formal` |
| Line and branch coverage of the RTL, per unit and in total | 90% each | 98.5% of lines and 99.0% of branches in total on the final tree, loop processor 100% and lock monitor 99.4% of lines; 62 of 93 cover bins hit and 31 listed as holes | `make coverage` |
| CI run (`.ci/run`: lint, elab, test, coverage, formal, mutants of both blocks) in a clean clone | passes, about half an hour | passed in 27 min 16 s of wall time on the CI machine's 8 cores, with an empty HOME, every step in one run | `.ci/run` |

Both pull-in runs use the same loops, with 1 ms integrations, an early-late
spacing of 0.2 chip and carrier aiding (`AID.SCALE` of 1/1540). The wide set
(`COEF_WIDE`) holds a third-order PLL of 15 Hz, no FLL assist (`FLL_K1` and
`FLL_K2` are 0) and a first-order DLL of 4 Hz, and the tracking set
(`COEF_TRACK`) the same PLL, no FLL assist and a second-order DLL of 2 Hz.
These are noise bandwidths, and each DLL gain is scaled by the discriminator
slope at its set's kappa (0 for the wide set, 77/256 for the tracking set).
Kappa starts at 0 and rises by 8/256 a dump, up to 77/256, while code lock
has been clean for the last 10 dumps. `lp_pullin_recommended` uses the
recommended monitor settings of `doc/interface.rst`. `lp_pullin` differs from
them in `SLIP_SHIFT` 0, `WINDOW` 0, `SETTLE` 8, `ENERGY_THR` 4, `WD_THR` 24,
`SLIP_THR` 255 and a sweep of 16 offsets 13,108/65,536 chip apart.

Synthesis, the engine's layout and the netlist checks of the tracking baseband
ran on its final RTL. The loop processor and the registers with the
measurement unit were laid out on an earlier RTL, in which those units are
the same as in the final RTL.

### Acquisition engine

Tests run at their listed seeds, most at N_MAX = 1,024 and SNAP_SAMPLES =
8,192 to keep the memories small, and `acq_full_size` and `acq_full_4092` at
full and 16,384-cell size.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Records and summaries against the reference model | bit for bit | bit for bit in every top-level test, the cycle count against its bound | `make test` (`acq_*`) |
| Found cell and bin against the synthesized signal | within one cell and one bin | on the truth in every test that knows it | `make test` (`acq_search_*`, `acq_full_4092` and others) |
| Forward FFT points over the job's cycles, 100 bin-blocks, L = 1,024 | at least 97% | 97.9% (103,424 of 105,595 cycles) | `make test` (`acq_throughput`) |
| Search of a 4,092-chip code, zero-padded, N = 16,384, K = 4, 81 bins | 10.7 M cycles plus the job's overhead | 10,715,309 cycles (27.9 ms), 99.4% of them with a forward FFT point | `make test` (`acq_full_4092`) |
| Search of a 10,230-chip code, zero-padded, N = 32,768, K = 3, 201 bins | from the measured throughput | about 39.7 M cycles (103 ms): 604 frames of 65,536 points and the 2 L drain measured on the 4,092-chip search | computed from `acq_full_4092` |
| Implementation loss, peak-to-mean of the true cell against double precision, 20 snapshots at 35 to 45 dB-Hz | within 0.5 dB | -0.001 dB mean, +0.020 dB worst | `make test` (`acq_loss`) |
| Detection of a 4,092-chip sine-BOC(1,1) signal with a data sign on every period, zero-padded, K = 4, 81 bins, 4 MHz front end, 38 dB-Hz | at least 90% within one cell and one bin, at a threshold with at most 1% false detections on noise | 100% (200 of 200) at THR 6.625, which gave 1.00% false detections in 300 searches of noise; the loss measured first (+0.02 dB) is taken off the C/N0 | `make acq-detect` |
| FFT against its model and NumPy's FFT, every length from 1,024 to 65,536, both forms | bit for bit, and within the rounding bound | bit for bit in every test of the FFT's own testbench; within the bound for every length and form | `make test` (`acq_fft_*`) |
| Slow-corner timing at 2.604 ns, full size | no negative slack | WNS 0 ps, worst path +26.6 ps, +147 ps by the layout estimate | `make synth-acq` |
| Size, full build | | 203,117 cells (52,083 registers), 143 macros, 463,722 um^2 | `make synth-acq` |
| Mutants | 30, at most two waived | 30 rows: 27 killed, 1 proved equivalent, 2 waived | `make mutants MUTANT_BLOCK=acq` |

## Known issues

Each line gives the issue and its reason.

### Acquisition engine

- Line and branch coverage, the proofs and the layout of the acquisition
  engine have not been run. Its reference model builds under Verilator only
  with `-Wno-IMPURE`, because the FFT model's functions read a static table
  from class methods, so the coverage build needs that waiver or a change of
  the model first.
- The full 4,092-chip search (`acq_full_4092`) checks every record against the
  reference model only for the five bins around the truth, to keep its run
  near a minute and a half. The other bins are checked for the found cell and
  against the summary.
- The detection figure comes from the double-precision NumPy model with the
  measured implementation loss taken off the C/N0. The RTL is held to the
  bit-exact model on the searches of the top-level tests, not on the 500
  searches of the detection run.
- Two of the acquisition engine's mutants are waived (`dv/mutants/waivers.tsv`).
  `a004` changes the FFT only in the first cycle after reset, when every
  reader sees valid low, but it has no proof, because the equivalence route
  cannot box the FFT's delay RAMs of several shapes. `a030` is not equivalent:
  it moves the accumulator's end-of-frame pulse by a few cycles, which changes
  no record or summary, and no test observes it.
- Three register cases are not tested: the upper half of the sample counter
  above 2^32 samples (COUNT_HI is only seen as 0), a job-register write
  followed by START in the next cycle, and a write of 1 to an IRQ_STATUS bit in
  the cycle in which the bit is set again.

### Tracking baseband

- Through a 4 MHz double-sided filter the S-curve has more than one stable
  zero crossing over +/-1 chip for every sine-BOC order above M = 2, against
  the one the requirements ask for (`pcf_scurve`, known failing). At the
  recommended spacing BOC(2,1) (M = 4) has seven up to kappa 0.15 and five
  above. BOC(3,1), BOC(4,1), BOC(5,1) and BOC(6,1) (M = 6, 8, 10 and 12) have
  seven at kappa 0 and five from kappa 0.05 to 0.5. The filter removes most of
  the main lobes of these signals, and unfiltered every order has one. The
  invariant holds with 8 MHz for M = 4 and 20 MHz for M = 6 to 12
  (`pcf_scurve_wide`), and the top-level tests for M = 4 and 12 use such
  filters. A wider filter does not always help, and `dv/pcf/README.rst` lists
  the bandwidths that meet it for each order.
- The lock monitor misses some of its 35 dB-Hz targets after two design
  passes, each listed as known failing with its figure, and the specification's
  recommended settings say so. On the main peak at 35 dB-Hz 1.183% of dumps
  are flagged against 1%, and two data channels lose presence lock after real
  cycle slips and start three recoveries (`lp_monitor_main_35_target`; the
  400-dump run `lp_monitor_main_35` without the target passes). A side-peak
  handover at 35 dB-Hz ends on the main peak on 51 of 64 channels against 98%
  (`lp_monitor_side_35_target`). The same run without that target
  (`lp_monitor_side_35`) passes, with no unflagged lock off the peak.
- The build without VE and VL has only the energy test, and below its C/N0
  floor of 38 dB-Hz it withholds code lock, so at 35 dB-Hz every dump is
  flagged and recoveries repeat until channels idle (`lp_monitor_main_35_novevl`,
  and `lp_monitor_side_35_novevl_target` with 4 of 64 on the main peak). Its
  side-peak run without the target (`lp_monitor_side_35_novevl`) passes, with
  no unflagged lock off the peak. That build meets the targets at 40 and
  45 dB-Hz.
- The averaged slip test flags every 0.3-cycle step on pilot channels but 59
  of 64 on data channels of both modulations (`lp_slip_step_40`): the static
  phase error of the Costas loops leaves the average of some steps just under
  `SLIP_THR` 30, and 28 breaks the noise target. At 35 dB-Hz BPSK-R and
  sine-BOC data channels each flag 1.09e-4 false slips against 1e-4
  (`lp_slip_noise_35`); the rule gives 7 to 11 in 100,000, so the result is
  marginal.
- The noise of the statistical tests is drawn by the simulator, and another
  build machine with the same simulator version drew other noise. There the
  35 dB-Hz runs gave 0.435% flagged main-peak dumps with one recovery, 58 and
  6 of 64 side-peak handovers ending on the main peak (default build and
  without VE and VL), 7.8e-5 false slips on sine-BOC data channels, and
  0.030 chip as the worst top-level loop error. Each known-failing entry names
  the target misses seen on both machines. A third machine can miss another
  target of these marginal runs, which then fails `make test`. The cause of
  the difference was not found. Every seed sweep and derived-seed result in
  this list was run on the earlier machine.
- `top_integ_lower` starts channels at ecount 2 of 3 and lowers INTEG_EPOCHS
  to 1 or 2 before the start block. Larger overshoots, a START that restarts a
  running channel, and a COMMIT inside the start block's own slot have no test
  of their own. The replica checker's assertion that ecount stays below
  INTEG_EPOCHS from the first epoch boundary on runs in every test.
- Code lock is reported only once the carrier loop has locked since code lock
  was gained, which withholds lock from a code loop drifting off the main peak
  with an unlocked carrier. At 35 dB-Hz this and the 32 settling dumps delay
  lock, so `top_cn0_boc_unfiltered` fails at seeds 64001 and 64004 and
  `top_cn0_boc_filtered` at 63003 and 63005 on too few records after lock in
  their 53 ms (21 to 56 against 60). They pass at their listed seeds and at
  64005.
- For M of 6 and more the recommended settings give no watchdog threshold,
  because the averaged VE/VL ratio on the main peak, ((M-1)/M)^2, comes too
  close to that of a side peak at 1 ms. The top-level tests of BOC(6,1) and
  BOC(10,5) use thresholds of 20 and 24.
- The seed sweep of the loop-processor monitor tests on the loop processor's
  final RTL failed at five derived seeds, with no output mismatch against the
  model: `lp_boc_side_peak` at 42002 and 42003 (one M = 6 channel of 24 does
  not end locked on the main peak, see below), `lp_monitor_main_novevl` at
  1007 (one recovery started on the main peak at 40 dB-Hz), and `lp_lock_time` at 51009 and
  51010 (one record that the model expects has not left by the end of the
  run; the cause, a late release at the end of the run or a lost record, was
  not found). The top-level dynamics and C/N0 tests were not swept after the
  monitor change.
- `lp_boc_side_peak` hands 24 channels of M = 2, 4 and 6 over on side peaks
  at 50 dB-Hz, and every channel must end locked within half the PCF
  half-width of the main peak (0.034 chip for M = 6). It passes at its listed
  seed on the CI machine, on the simulator and in the coverage build, so it
  gates, and a channel that ends with code lock beyond the main peak fails it
  as an unflagged side-peak lock. On the earlier build machine each miss seen
  was on an M = 6 channel, which relies on the watchdog alone: 9 of 100
  derived seeds left one channel off the end window or relocking after a late
  recovery (`make seeds N=100 TEST_ARGS=lp_boc_side_peak`), so 2,415 of the
  2,424 channels of these 101 runs ended locked on the main peak (99.6%), and
  in the coverage build at the listed seed two channels ended locked 0.044
  and 0.046 chip off.
- Both pull-in runs give the wide coefficient set a third-order PLL
  (`PLL_K3` not 0) and no FLL assist, where the specification's Filters
  section advises a wide set with a second-order PLL and first-order FLL
  assist. The pull-in figure has not been measured with a wide set that
  follows that advice.
- `lp_slip_rates` does not check that every channel keeps running, so a
  channel that idles in the run lowers the count of dumps without an error.
- `top_loop_bpsk10` passes at seeds 62001 to 62009 with a worst code error of
  0.046 chip against 0.05, so its margin is thin.
- In the build without VE and VL the energy test is the only side-peak test.
  It is open above M = 4, so for M of 6 and more that build relies on the PCF
  discriminator to leave a side peak. Side-peak handover in that build was measured at the loop
  processor for sine-BOC(1,1) only (`lp_monitor_side_novevl`), and at the top
  level by `top_boc_side_peak_novevl` with M = 2 and 4.
- The record release bound (32 cycles) is proved only to a depth of 32 cycles.
  Induction fails at depths 34 and 48 on states that the lemmas allow, and
  whether those states are reachable was not settled. The longest wait seen in
  simulation is 19 cycles. The order and contents of released records are
  proved for all time.
- The held-record overwrite fixed in the release unit cannot be reached
  through the loop processor's ports with legal timing, so it is shown only by
  the proof on the release unit, not by a loop-processor or top-level test.
- The scheduler proof leaves the content of the context store free, so that
  the store returns the session written back is not proved.
- Mutant `m055` is waived (`dv/mutants/waivers.tsv`). It changes only the
  build without VE and VL, where the monitor discards the late side term, so
  it should be equivalent, but the equivalence checker gave no answer in
  900 s and a miter did not close in 15 minutes on the loaded machine.
- `m040` and `m032` are proved equivalent by SymbiYosys miters. The equivalence
  checker gave no answer on `m040` in two runs of 900 s and found a legal
  difference at the ports for `m032`, and eqy did not finish either
  (`tools/README.rst`). The `m040` miter assumes that the eleven units it cuts
  to black boxes answer alike in both copies.
- The coverage run leaves out 24 tests (`dv/cov/runs.txt`). Eight were measured
  as adding no point, 14 long statistical runs (`top_dyn_*`, `top_cn0_*`,
  `top_no_signal_filtered`, `lp_accuracy`, `lp_slip_noise_35`) were left out
  for time without being measured, and the two 35 dB-Hz side-peak target runs
  repeat the stimulus of their gating runs.
- 31 cover bins are listed holes (`dv/cov/holes.txt`): no full integration of
  1 ms or longer for any modulation but BPSK-R at 1 ms, no second integration
  over 20 ms in any test, and no START refused for parity.
- Coverage excludes 17 points by four rules of `dv/cov/exclusions.txt`, each
  a case arm or branch whose body only returns, which Verilator never counts.
- The loop-processor coverage bench builds at -O0, because one of its files did
  not compile at -O1 within six CPU minutes, so its tests run several times
  slower there than on the simulator.
- Margins are thin on a few paths. The full build meets the layout estimate
  by 2 ps, on a path from the scheduler's block tag, which the flat netlist
  keeps once for all eight engines, to the block comparison of a mailbox.
  With an ideal clock the monitor's energy sum meets the clock by 36.4 ps in
  the full build, and the adder of the energy test's good edge by 15.0 ps in
  the build without both options, which meets the layout estimate by 14 ps.
  The loop processor synthesized alone for its layout misses the clock by
  16.0 ps before placement repair closes it (setup slack 423.9 ps after
  routing).
- The full flat netlist was not proved equal to its RTL. Two runs ended
  without an answer (2,341 and 3,095 s), so the full-size build is proved unit
  by unit.
- The per-record carrier-rate bound of `top_boc_pilot_recovery` was raised
  from 100 Hz to 400 Hz after a run showed loop jitter of up to 215 Hz on
  61.6 us integrations. The 40-integration lock bound is unchanged.
- Most top-level tests use short test codes (integrations of 61.6 us), because
  a 1 ms integration costs about six seconds of simulation a dump. The
  recommended monitor settings are given for 1 ms, and the sine-BOC
  handover tests keep only short codes whose lag-one autocorrelation is at
  least -0.14 of the length, because a deeper sidelobe is a real correlation
  peak that the monitor rules call a lock.
- A COMMIT of a channel that is under way when a failed recovery idles the
  channel passes its check as a COMMIT of an idle channel, so new code, epoch
  or secondary lengths are accepted, and the stop that the recovery sends
  reaches the engine about two cycles after the new configuration. A context
  load of that slot inside those cycles would run the ended session for one
  more slot with the new lengths, which could read code words past CODE_LEN
  and raise a PARITY interrupt that no session filters. This was found by
  reading the RTL and has not been simulated or mended.
- The channel-state RAM cannot be corrupted from the ports, so its parity
  error is tested only at engine level by a fault-injection test
  (`eng_ctx_parity`). The top-level parity test covers the code RAM.
- The 28-bit accumulators cannot saturate in a 1 to 20 ms integration (the
  bound is 29.1 ms at full scale), which conflicts with the wording of the
  jammer case. The jammer test uses a longer integration.
