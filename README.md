# Cleat-ZFBF

Cleat-ZFBF is a multi-user MIMO zero-forcing precoder for Wi-Fi 7 access points, in
SystemVerilog. It drives up to 8 transmit chains and 8 spatial streams shared by up to 8 users,
over 256 to 4,096 tones. A sounding job turns each user's Givens-angle compressed beamforming
report, read over AXI4, into weights for every feedback group by regularized complex Gauss-Jordan
inversion in a 25-bit float. The tone path precodes one tone per cycle and delivers it exactly
16 cycles after it enters, in every mode.

```
            APB4                TX vector      TSF
             │                      │           │
        ┌────▼─────┐          ┌─────▼────┐      │
        │ czf_regs │◄────────►│ czf_seq  │◄─────┘
        └────┬─────┘ tone map └──┬────┬──┘
             │ jobs              │    │ bank, group
        ┌────▼──────┐  grant     │ ┌──▼───────┐   weights  ┌──────────┐
        │czf_jobctl │◄───────────┘ │ czf_wmem │───────────►│ czf_tone │──► m_axis (8 antennas)
        └────┬──────┘              └──▲───────┘            └────▲─────┘
             │ group tokens           │ weight words            │
  AXI4 ◄─ czf_rdma ─► czf_unpack ─► czf_givens ─► czf_gram ─► czf_gj ─► czf_wprod
                                                                        s_axis (8 streams) ──┘
```

## Features

- APB4 registers, a four-entry job queue, a four-entry result FIFO, eight descriptor layouts and
  four tone-map slots, with table locks, interrupts, a fault bitmap and counters.
- AXI4 128-bit read master: INCR bursts of up to 16 beats that never cross 4 KB, eight reads
  outstanding, space reserved before every burst, SLVERR and DECERR handling that never waits for
  the memory.
- Every mode at run time: 1 to 8 antennas, 1 to 8 users with 1 to 4 streams each and at most 8 in
  total, FFT sizes of 256 to 4,096, grouping of 1 to 16 with up to 1,024 groups, SU steering,
  λ regularization, per-stream or Frobenius normalization and an output gain.
- One group every `8K` cycles through every sounding unit. Job time is a closed form of K and
  Ngroups (interface specification, section Job time). The worst job takes 67,067 cycles.
- Two weight banks of 1,024 words of 1,536 bits, with bank states, a two-entry pending queue of TX
  vectors, commit on the PPDU-start tone, CSI-age checks and muting.
- Tone path with no stall at a fixed latency `L` = 16: tone-map lookup, 8x8 complex product of
  16-bit tones and 12-bit weights, rounding, shift, saturation and antenna masking.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, with `czf_top.f` (the block), `czf_check.f` (bound checkers), `czf_arith.f`, `czf_ram.f` and `czf_ram_models.f` (simulation models of the macros) |
| `doc/` | `interface.rst` (ports, registers, formats, timing), `architecture.rst` and the unit notes, `verification.rst`, `design_review.rst`, `known_issues.rst` |
| `dv/` | reference model (`model/`), top-level testbench (`tb/`), unit testbenches (`unit/`), formal proofs (`formal/`) |
| `sw/` | `czf_regs.h`, the register header |
| `syn/` | constraints and layout settings |
| `tools/` | the commands of the synthesis, layout, simulation and equivalence tools (see `tools/README.rst`) |

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make lint elab test formal coverage mutants
```

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the block and on the simulation build |
| `make elab` | the elaboration check for latches, combinational loops, undriven and multiply driven nets |
| `make test` | model self-tests, the czf_arith, czf_givens and czf_gj unit testbenches (Verilator and the event simulator) and every top-level case (Verilator) |
| `make formal` | SymbiYosys proofs on czf_seq and czf_regs, and their properties as SVA in the event simulator |
| `make coverage` | line, branch and cover-point coverage of every test in Verilator, with the exclusions of `dv/cov/exclusions.txt` |
| `make mutants` | the 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test |
| `make accuracy` | the inter-stream leakage measure over 10,000 groups on the bit-true model |
| `make synth`, `make pnr-UNIT` | synthesis and layout, see `syn/` and `tools/README.rst`; `make pnr-czf_wmem` runs the weight memory as written, at full depth, and no reduced-depth configuration is provided yet |

Python 3.11 with NumPy, SciPy and pytest runs the model (`dv/requirements.txt`).

## Measured results

Figures from this revision, each with the target that measured it.

| figure | target | result |
|---|---|---|
| tone latency L | `make test` (IFFT sink checks every cycle) | 16 cycles in every tested mode |
| worst job time (8 antennas, 8 users, 1,024 groups) | `make test`, case `job_u8s1_g1024` | 67,067 cycles from doorbell to `irq`, equal to the formula |
| job time against the formula | `make test`, every job case | equal to the cycle, both counts, reads at random latency up to 256 cycles |
| inter-stream leakage, 99th percentile, 10,000 groups, `JOB_GAIN` 1.25 | `make accuracy` (bit-true model) | -42.1 dB i.i.d., -40.6 dB correlated |
| line and branch coverage of `rtl/` | `make coverage` | 99.9% and 99.6% (Verilator's block points); 83 of the plan's 85 cover points, two open (see known issues) |
| formal proofs | `make formal` | 14 of 14 (12 unbounded) |
| mutants | `make mutants` | 25 of 30 killed, 2 waived, 3 open (see known issues); after m032 was drawn only m020, m021, m030 and m032 were run again |
| whole CI run (`.ci/run`, 8 cores) | | about 17 minutes |
| synthesis of `czf_top`, slow corner, 3,125 ps | `make synth TOP=czf_top` | about 979,000 cells, +12 ps with the layout estimate |
| layout | `make pnr-UNIT` | czf_fmul, czf_cdot8, czf_unpack and czf_jobctl routed clean with positive slack at both corners and proved equal to the RTL; units with RAM macros do not route clean (see known issues) |

See `doc/known_issues.rst` for what is missing or failing.
