# Lorca-EQ

Lorca-EQ is a parallel PAM4 receive equalizer for one 53.125 GBd IM/DD optical
lane. It takes 160 seven-bit ADC samples per clock at 332.03 MHz and returns
160 Gray-coded PAM4 symbols per clock. Two variants are built from one
Verilog-2005 source: `lq_eq_ffe` (15-tap FFE and slicer, for 500 m) and
`lq_eq_dfe` (FFE and one-tap look-ahead DFE, for 2 km).

```
             +------------+   +--------+   +---------------+   +--------+
 adc_data -->| lq_ingress |-->| lq_ffe |-->| lq_slicer  or |-->| lq_out |--> dec_data
 1120 bits   | trim, LOS  |   | 15 taps|   | lq_dfe        |   | Gray   |    320 bits
             +------------+   +--------+   +---------------+   +--------+
                  |                ^               ^
                  v                |  active set   |
             +----------+     +-----------------------+
   los <-----| lq_regs  |---->| lq_coef: shadow and   |
   irq <-----| APB3     |     | active sets, commit   |
  APB3 <---->+----------+     +-----------------------+
```

## Features

- 160 lanes per clock, no stalls, fixed latency of 5 cycles (`lq_eq_ffe`)
  and 8 cycles (`lq_eq_dfe`) from ADC port to decision port.
- Polyphase 15-tap FFE with 9-bit coefficients, main tap at position 1 to 4,
  Booth carry-save trees and a 10-bit output.
- Look-ahead DFE with a parallel-prefix composition of selection maps and a
  carry into the next word (`lq_eq_dfe`).
- Per-sub-ADC offset trim for 16 interleaved sub-ADCs, with a calibration
  engine, saturation counter and loss-of-signal detection.
- Shadow and active coefficient sets with an atomic commit tied to one word,
  and tap gating at commit.
- APB3 register port with zero wait states and interrupts.

Adaptation, timing recovery, the monitor and the bring-up sequencer are not
built yet. The list is in [doc/known_issues.rst](doc/known_issues.rst).

## Build and test

Verilator 5.052, slang, Verible, Yosys with SymbiYosys and a C++17 compiler
are needed. Synthesis is used for the elaboration check, and the team's tool
flow is described in [tools/README.rst](tools/README.rst).

```
make lint      # Verilator -Wall and slang, both variants, 160 and 20 lanes
make test      # unit testbenches and top-level tests against the model
make elab      # elaboration by synthesis: latches, loops, undriven nets
make formal    # DFE proof against the serial recursion at 8 lanes
make mutants   # deliberate one-line RTL faults, each against its test
make channels  # fixed-coefficient runs on the four channels
make synth     # synthesis of both variants for ASAP7
```

Every build goes into `build/`. Each test program ends with a line
`N passed, N failed`. Continuous integration runs `.ci/run`, which calls
`make lint test elab formal mutants` and sums the results.

## Documents

The datasheet is in [doc/](doc/index.rst): design, interface and register
map, channel model, verification plan, design review and known issues.

## Results

The following figures were measured on the current RTL. Each row names the
make target that measured it.

| Result                                              | Target          | Value                                                        |
|-----------------------------------------------------|-----------------|--------------------------------------------------------------|
| Lint, both variants at 160 and 20 lanes             | `make lint`     | clean (Verilator `-Wall`, slang as Verilog-2005)             |
| Top-level tests, 4 builds, seeds 1 and 2            | `make test`     | 197 passed, 0 failed, model self-check included              |
| FFE and DFE unit testbenches                        | `make test`     | all pass at 160 and 20 lanes (DFE also at 8)                 |
| Top-level tests on the second simulator, 20 lanes   | `make test`     | 24 passed (`lq_eq_ffe`), 25 passed (`lq_eq_dfe`)             |
| Latency `lq_eq_ffe` with P-symbol tail (limit 10)   | `make test`     | 6 cycles (5 per word on gapped streams)                      |
| Latency `lq_eq_dfe` with P-symbol tail (limit 16)   | `make test`     | 9 cycles (8 per word on gapped streams)                      |
| DFE prefix against the serial recursion             | `make formal`   | proved by k-induction (depth 6) at 8 and at 20 lanes         |
| Elaboration: latches, loops, undriven nets          | `make elab`     | none, both variants at 160 and 20 lanes                      |
| One-line RTL faults caught by their tests           | `make mutants`  | 29 of 30 killed, 1 waived as equivalent                      |
| Fixed-coefficient SER, block against serial, 20 lanes | `make channels` | 1.07e-4 to 1.46e-4 against 0.96e-4 to 1.32e-4 at code 64  |
| Fixed-coefficient SNR loss against serial, 20 lanes | `make channels` | 0.02 to 0.15 dB                                              |
| Synthesis at 160 lanes, ASAP7 slow corner, 3.012 ns | `make synth`   | `lq_eq_ffe` 380,902 cells, `lq_eq_dfe` 422,569 cells, clock met |
| Synthesis at 20 lanes, same corner and clock        | `make synth SYNTH_LANES=20` | `lq_eq_ffe` 53,471 cells, `lq_eq_dfe` 59,901 cells, clock met |

The channel runs use a converged set of the serial equalizer, quantized and
written over APB, on the four channels of [doc/channel.rst](doc/channel.rst)
at the noise level where the serial equalizer reaches SER 1e-4. They are
figures for comparison, not the convergence target, which needs adaptation.
Timing is the synthesis estimate at the slow corner, before place and route.

Convergence, the tracking toggle ratio and place and route at 20 lanes need
units that are not built yet and have no rows here.
