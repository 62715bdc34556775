# Sampit-BB

Sampit-BB is a 64-channel GNSS tracking baseband in SystemVerilog. It takes one
complex 4-bit sample stream at 38.4 Msps and tracks BPSK-R signals with code
and carrier loops closed in hardware, on one 384 MHz clock. Eight correlator
engines each own eight channels and correlate every 512-sample block once for
each running channel. One loop processor closes the loops for all of them and
writes NCO updates back. Measurement records leave on AXI4-Stream, and the host
programs the block over AXI4-Lite.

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
  saturating complex correlators a channel (E1, E2, L1, L2, P, VE, VL).
- Code RAM of 10,230 chips and a secondary code of up to 2,048 bits a channel,
  loaded by the host, with parity.
- Dumps on the exact code-epoch sample anywhere in a block, integrations of a
  programmed number of epochs.
- Loop processor with a pipelined CORDIC, normalized early-minus-late code
  discriminator, Costas or PLL carrier discriminator with FLL assist, a
  second-order carrier-aided DLL and a third-order PLL. NCO updates take effect
  at the first sample of the second block after the dump.
- Lock monitor with C/N0, phase-lock indicator and code lock referenced to a
  noise floor from the measured input power.
- Measurement records for every running channel on one sample, with a record
  FIFO and AXI4-Stream backpressure.
- Shadow configuration with commit and configuration generations, session
  tags, and a C register header (`include/spt_regs.h`).
- Build options `VEVL_ENABLE` and `SECONDARY_ENABLE`.

The specification is [doc/interface.rst](doc/interface.rst) and the review
table is [doc/design_review.rst](doc/design_review.rst).

## Running

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the default build and the build with both options removed |
| `make elab` | The synthesis tool's lint: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Every test in `dv/tests/tests.list` on the simulator, in parallel |
| `make synth` | Synthesis of the full-size build at the slow corner (see `syn/`) |

CI runs `.ci/run`, which installs its packages and calls `make lint`,
`make elab` and `make test`. The tools and their versions are listed in
[tools/README.rst](tools/README.rst).

## Measured results

To be filled from the runs of this release.

## Known issues

To be filled.
