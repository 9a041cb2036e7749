# Cleat-ZFBF

Cleat-ZFBF is a multi-user MIMO zero-forcing precoder for Wi-Fi 7 access points, in
SystemVerilog. It drives 16 transmit chains, of which a job uses 1 to 16, and 8 spatial streams
shared by up to 8 users, over 256 to 4,096 tones. A sounding job turns each user's
Givens-angle compressed beamforming report, read over AXI4, into weights for every feedback group
by regularized complex Gauss-Jordan inversion in a 25-bit float. The tone path precodes one tone
per cycle onto all 16 chains and delivers it exactly 16 cycles after it enters, in every mode. A
tone between the representative tones of two groups can take weights interpolated between the two
groups' words, at the same rate and latency. A job can regularize each stream by the SNR that its
user reported (MMSE), and can scale each group's weights so that no transmit chain passes its own
power limit. A selection job picks, from up to 32 candidate users whose reports are in memory, a
set with nearly orthogonal channels for the next weight job.

This is release 2.0.1 (`VERSION`). What it leaves open is listed in `doc/known_issues.rst`.

```
            APB4                TX vector      TSF
             │                      │           │
        ┌────▼─────┐          ┌─────▼────┐      │
        │ czf_regs │◄────────►│ czf_seq  │◄─────┘
        └────┬─────┘ tone map └──┬────┬──┘
             │ jobs              │    │ bank, group, α
        ┌────▼──────┐  grant     │ ┌──▼───────┐  w0, w1  ┌─────────────┐  weights  ┌──────────┐
        │czf_jobctl │◄───────────┘ │ czf_wmem │─────────►│ czf_winterp │──────────►│ czf_tone │──► m_axis, 16 chains
        └────┬──────┘              └──▲───────┘ 3,072 b  └─────────────┘  16 x 8   └────▲─────┘  of 32 bits
             │ group tokens           │ half-words, 1,536 b                             │
  AXI4 ◄─ czf_rdma ─► czf_unpack ─► czf_givens ─► czf_gram ─► czf_gj ─► czf_wprod
             │ passes, choice                  │ columns, codes    s_axis (8 streams) ──┘
             └──────────────────────────► czf_sel ◄─ selection table (czf_regs)
```

The sounding units from czf_unpack to czf_wprod carry eight lanes, the job's active antennas in
mask order. A job of up to 8 antennas runs in a frame of 8 (F = 8), one beat a vector. A job of 9
to 16 runs in a frame of 16, with every vector over antennas as two beats of eight and every sum
over antennas as the sum of the two beats' trees, at the same arithmetic rates and twice the group
period. czf_wprod places the rows at their physical antennas in the word.

## Features

- APB4 registers, a four-entry job queue, a four-entry result FIFO, eight descriptor layouts of up
  to 128 entries in two windows and four tone-map slots, with table locks, interrupts, a fault
  bitmap and counters. Writes take no wait state, and reads return registered data after one wait
  state (three for table entries).
- AXI4 128-bit read master: INCR bursts of up to 16 beats that never cross 4 KB, eight reads
  outstanding, space reserved before every burst, SLVERR and DECERR handling that never waits for
  the memory.
- Every mode at run time: 1 to 16 antennas, any of the 16 chains (`JOB_MODE` bits 7:0 and
  `JOB_ANT_HI` bits 7:0), 1 to 8 users with 1 to 4 streams each and at most 8 in total, FFT sizes
  of 256 to 4,096, grouping of 1 to 16 with up to 1,024 groups, SU steering, λ regularization,
  per-stream or Frobenius normalization and an output gain. Firmware of release 1.x, which writes
  neither `JOB_ANT_HI` nor the upper limits, runs on antennas 0 to 7 as before. Descriptor entries
  have a 4-bit row (φ rows up to 14, ψ rows up to 15) for the reports of 9 to 16 antennas.
- MMSE regularization: with the `JOB_MODE` MMSE bit, row `k` of G and of the residual takes its
  own `λ_k = JOB_LAMBDA × 10^(-SNR_k/10)`, from the 8-bit SNR codes (22 + c/4 dB) in each user's
  report header. Each layout says where its codes are, one for the user or one for each stream. A
  header step reads them before group 0 within the job time of every other job.
- Power limits per transmit chain: with the `JOB_MODE` limit bit, each group's weights are scaled
  by one common factor, exactly enough that no active antenna passes the power that
  `JOB_ANT_LIMIT` gives for its chain (16 limits, antennas 8 to 15 from 0x260), so the
  zero-forcing nulls are kept. `RESULT_LIMITED` counts the groups that the limits scaled. A
  limited job refuses a limit that is not positive, and the step runs in every job, so the job
  time does not depend on the limits.
- Semi-orthogonal user selection: with the `JOB_MODE` select bit, a job takes up to 32 candidates
  from the selection table, reconstructs their reports on up to 16 antennas at up to 16 sample
  groups in passes of up to eight streams through the sounding units, and runs greedy selection by
  modified Gram-Schmidt in czf_sel. Each stream's metric may be weighted by its reported SNR, a candidate is dropped
  when one of its streams lies too close to the chosen span, and the chosen candidates are
  returned in order in `RESULT_SEL`, `RESULT_SEL_ORDER0` and `RESULT_SEL_ORDER1`. A selection job
  writes no weights, needs no bank and never changes a bank state, and its time is a closed form
  of its passes and of the rows it projects (interface specification, section Selection jobs).
- One group every `P = F K` cycles through every sounding unit: `8K` for a job of up to 8
  antennas, whichever they are, and `16K` for 9 to 16. Job time is a closed form of F, K and
  Ngroups (interface specification, section Job time). The worst job on 8 antennas takes 67,115
  cycles, and on 16 antennas 133,326.
- Two weight banks of 1,024 words of 3,072 bits (16 antenna rows of 8 columns), each word written
  as two half-words of 1,536 bits, the half with the group's last entry in the cycle of the
  single word write of release 1.4.0, with bank states, a two-entry pending queue of TX vectors,
  commit on the PPDU-start tone, CSI-age checks and muting. A TX vector's 16-bit mask must equal
  its bank's.
- Tone path with no stall at a fixed latency `L` = 16: tone-map lookup, 16x8 complex product of
  16-bit tones and 12-bit weights in two antenna halves, rounding, shift, saturation and antenna
  masking, onto a 512-bit `m_axis_tdata` (antenna `p` in bits `32p + 31:32p`).
- Linear interpolation of weights between groups: each tone-map entry carries an 8-bit fraction α,
  and the tone takes `w0 + ((α(w1 - w0) + 128) >>> 8)` of the words of its group and the next, for
  each of the 256 parts. Each bank is split by group parity so that both words are read in the
  tone's cycle, α is taken as 0 on the last group, and a map with α = 0 gives release 1.0 results.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the RTL, with `czf_top.f` (the block), `czf_check.f` (bound checkers), `czf_arith.f`, `czf_ram.f` and `czf_ram_models.f` (simulation models of the macros) |
| `doc/` | `interface.rst` (ports, registers, formats, timing), `architecture.rst` and the unit notes, `verification.rst`, `design_review.rst`, `known_issues.rst` |
| `dv/` | reference model (`model/`), top-level testbench (`tb/`), unit testbenches (`unit/`), the clock and reset shared by the testbenches (`common/`), formal proofs (`formal/`), netlist testbenches (`gate/`), coverage (`cov/`) and mutants (`mutants/`) |
| `sw/` | `czf_regs.h`, the register header |
| `syn/` | constraints, layout settings, the layout table and its notes (`syn/README.rst`) |
| `tools/` | the commands of the synthesis, layout, simulation and equivalence tools (see `tools/README.rst`) |

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make -k -j"$(nproc)" ci
```

`ci` runs `make lint elab test formal coverage mutants`, each target in a make of its own that
shares the job slots of the top one, so that the targets overlap, and prints the wall-clock minutes
of each. The same targets can be run one by one. `.ci/run` installs what they use, ccache among
them, and compiles Verilator's generated C++ through a cache that starts empty in `build/ccache`.

| target | what it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the block and on the simulation build, Verilator and slang on each layout top with the checkers, a check that every RTL file is as Verible's formatter writes it, and a check that the sine and SNR tables are as their scripts write them |
| `make elab` | the elaboration check for latches, combinational loops, undriven and multiply driven nets |
| `make test` | model self-tests, the mutant runner's job-slot tests, the czf_arith, czf_givens, czf_gj, czf_wprod and czf_sel unit testbenches (Verilator and the event simulator), every top-level case (Verilator, in the build with coverage counters, and the event simulator), twelve top-level cases from two random starts in each simulator (`test-top-random`, `test-top-random-sim`) and `make accuracy` |
| `make formal` | SymbiYosys proofs on czf_seq and czf_regs, and their properties as SVA in the event simulator |
| `make coverage` | line, branch and cover-point coverage of every test in Verilator, with the exclusions of `dv/cov/exclusions.txt`; the top-level cases' data is that of their runs in `make test` |
| `make mutants` | the 58 deliberate test bugs of `dv/mutants/mutants.tsv` (30 control, 28 datapath), each applied to a copy of the RTL and run against its test, and the equivalence proof of each survivor listed in `dv/mutants/equivalent.tsv`, run on that copy |
| `make accuracy` | the inter-stream leakage measure over 10,000 groups on the bit-true model, the error of MMSE weights on the same groups against float64 MMSE weights, and how often the bit-true selection chooses as a float64 selection on the same reconstructed V |
| `make accuracy-rtl` | the same measures on the weights that the RTL returns through the tone path, 60 jobs of up to 1,024 groups on 8 and 16 antennas (outside CI, 16 minutes with a cold build on three cores of a machine shared with other work) |
| `make synth` | synthesis of the whole block at the slow corner, with figures per unit; fails when the slack of the layout estimate, the only timing of the paths between units, is negative |
| `make pnr`, `make pnr-UNIT`, `make pnr-table` | layout unit by unit and its table (outside CI, see `syn/README.rst`) |
| `make gate-reset`, `make gate-top`, `make gate-top-x` | the netlist of `make synth` in the event simulator: reset from unknown values, and one top-level case from a random and from an unknown start (outside CI) |

Layout takes each unit of `czf_top` on its own die from one `syn/config.mk` and
`syn/constraints.sdc`. czf_wprod, past 150,000 cells, is laid out by its eleven parts and holds
nothing but their instances. czf_sel, also past the limit, is laid out by its seven parts, the row
store czf_sel_rows among them, and only the OR of its overflow flags is in no layout. The weight
memory is laid out as `czf_wmem_layout`, whose banks have 64 words instead of 1,024 but keep the
full width, the macro shape, the split by group parity and antenna half and the tiling across the
half-word, because a full bank is 48 macros. The copy holds 48 macros, one row of six in each of
the eight arrays. czf_tone and czf_winterp are laid out by their antenna halves, czf_tone_half and
czf_winterp_half, one layout standing for both halves of each. Which tool runs each step is given in
`tools/README.rst`.

`rst_n` is also the reset of the AXI4 read interface. The memory or interconnect must be reset with
the block, or no read may be outstanding when `rst_n` asserts (write `CTRL.ABORT` and wait for
`STATUS` bit 16 to clear).

Python 3.11 with NumPy, SciPy and pytest runs the model (`dv/requirements.txt`).

## Measured results

The figures of release 2.0.1, each with the target that measured it. The test, coverage, mutant
and accuracy figures come from `.ci/run` on a fresh clone of revision ebbee51 with an empty `HOME`,
pinned to two cores of the development machine (`taskset -c 0,1`) with nothing else running. The
commits after it change documents and, in 45b5162, the declared width of one checker port to the
package constant of the same value, after which `make lint-format`, Verilator and slang on the
build with the checkers, `make test-wprod` and four top-level cases were run again and passed.
The commits from ace252a change only the checker of czf_wmem, which now takes the job's flush
from a module bound into czf_top, and `make lint`, which now elaborates `czf_wmem_layout` with the
checkers. `.ci/run` on a fresh clone of f32f835 with an empty `HOME`, on all eight cores, passed
with the same 180,575 passed, 0 failed, in 25.3 minutes. Its two-core time was not measured. Synthesis, the layouts of the units changed
in this release and the netlist runs are of revision f3899eb, whose RTL the later revisions keep,
and `make accuracy-rtl` ran on revision 00efcf4, which has the same RTL (`syn/README.rst`, section
Results).

| figure | target | result |
|---|---|---|
| tone latency L | `make test` (IFFT sink checks every cycle of all 16 antennas) | 16 cycles in every tested mode, interpolated or not, on 1 to 16 antennas |
| random PPDUs on random interpolated maps, 200 PPDUs, jobs of 1 to 16 antennas over all 16 chains | `make test`, case `ppdu_random_alpha_200` | 114,043 passed, 0 failed, every tone bit-exact on its cycle |
| worst job time on 8 antennas (8 users, 1,024 groups) | `make test`, cases `job_u8s1_g1024`, `wide_job_u8s1_g1024_spread` and `f16_job_u8s1_g1024` | 67,115 cycles from doorbell to `irq`, equal to the formula, as in release 1.4.0 |
| worst job time on 16 antennas (8 single-stream users, 1,024 groups, 256-cycle reads, reports just below a 4 KB boundary) | `make test`, case `f16_job_u8s1_g1024` | 133,326 cycles, equal to the formula; 73,902 passed, 0 failed |
| jobs of 9 to 16 antennas: Nt 9, one stream on 16, φ(14,3) and ψ(15,3), limited jobs at K 6 to 8 binding in every group, two four-stream users, SU, a singular group, MMSE and limits with the tight antenna in the upper half, interpolation, selection, BAD_LAYOUT past 2P, 16/8/16 PPDUs, SLVERR, abort and reset | `make test`, the 16 `f16_` cases | every check passed in each simulator |
| worst job time with the limit bit set, every group limited through one tight antenna | `make test`, case `limit_u8s1_g1024` | equal to the formula, 36,955 passed, 0 failed |
| random limited and unlimited jobs, 16 jobs of random mode on 1 to 16 antennas, limits around each antenna's row powers | `make test`, case `limit_random_16` | 28,587 passed, 0 failed, every word, tone and `RESULT_LIMITED` exact, every limited word and interpolated weight within its bound |
| worst MMSE job time, every report 4 bytes below a 4 KB boundary, reads at 256 cycles | `make test`, case `mmse_u8s1_g1024_4k` | equal to the formula, 36,947 passed, 0 failed |
| random MMSE and fixed jobs, 16 jobs of random mode on 1 to 16 antennas | `make test`, case `mmse_random_16` | 31,644 passed, 0 failed, every weight and tone bit-exact |
| job time against the formula | `make test`, every job case | equal to the cycle, both counts, reads at random latency up to 256 cycles |
| top-level cases in each simulator | `make test-top`, `make test-top-sim` | 177 passed, 0 failed in each |
| ABORT, ABORT with FLUSH and FLUSH alone in the take cycle of a sounding job, a selection job and a flushed head, and the abort swept from 3 cycles before to 3 after the take | `make test`, the 6 `take_` cases | every check passed in each simulator; a job taken in the abort cycle ends `ABORTED` 3 cycles after the write with no read and no bank change |
| jobs cut by an abort, an error beat, a flush or a reset next to the steps of a job, with every bound checker on | `make test`, the 10 `cut_` cases | every check passed in each simulator |
| words of 144 and 256 saturated parts | `make test`, cases `f16_weight_sat_144` and `f16_weight_sat_256` | `RESULT_WEIGHT_SAT` 144 and 256, `WEIGHT_SAT` and `IRQ_STATUS.FAULT` set |
| selection jobs, worst size (32 candidates, last sample at group 1,023) | `make test`, case `sel_u32_g1024` | equal to the time formula, 180 passed, 0 failed |
| random selection jobs, 16 jobs of random mode on 1 to 16 antennas | `make test`, case `sel_random_16` | 2,417 passed, 0 failed, every result field and job time exact |
| unit testbenches at both frames | `make test-givens`, `test-gj`, `test-wprod`, `test-sel` | czf_givens 2,576, czf_gj 848 (857 in the event simulator), czf_wprod 4,405 (with the limited jobs at Nt 16 and K 6 to 8 and the words of 144 and 256 saturated parts), czf_sel 281, all passed in each simulator |
| top-level cases from random initial values, 12 cases from 2 starts | `make test-top-random`, `make test-top-random-sim` | 24 passed, 0 failed in each simulator |
| inter-stream leakage (power of column k of HW on the other rows against the desired term), 99th percentile over every stream, 10,000 groups, `JOB_GAIN` 1.25 | `make accuracy` (bit-true model) | 8 antennas: -42.1 dB i.i.d., -40.6 dB correlated; 16 antennas: -60.7 dB i.i.d., -56.5 dB correlated |
| the same, on the RTL's own weights | `make accuracy-rtl` | `JOB_GAIN` 1.25: 8 antennas -42.1 and -40.6 dB, 16 antennas -60.7 and -56.5 dB, all met; 1.0: 8 antennas -40.4 and -38.8 dB (the correlated set misses), 16 antennas -58.8 and -54.5 dB; all 60,000 weight words bit-exact with the model |
| MMSE weights against float64 MMSE, 99th percentile of the relative error (no target) | `make accuracy` | 5.66e-4 and 5.65e-4 on 8 antennas, 7.50e-4 and 7.49e-4 on 16 |
| limited jobs, the same groups (no target) | `make accuracy` | 8 antennas: -41.6 dB i.i.d. and -40.3 dB correlated; 16 antennas (tight antennas 12 to 15): -60.7 and -56.5 dB; no row above its bound |
| selection against a float64 selection on the same reconstructed V, 100 sets a setting (no target) | `make accuracy` | 8 antennas: same users in 47%, 49% and 38% with unit weights (correlation 0, 0.7, 0.9), 100%, 99%, 99% with SNR weights; 16 antennas: 50%, 58%, 46% and 100%, 100%, 98% |
| line and branch coverage of `rtl/` | `make coverage` | 100% of lines (2,194 of 2,194) and 99.5% of branches (1,305 of 1,311), 176 of 176 cover points of the plan; the six missed branches are the `if` arms of czf_seq_txv that return from a function, which Verilator does not count |
| formal proofs | `make formal` | 18 of 18 (16 unbounded proofs and 2 cover runs) |
| mutants | `make mutants` | 51 of 58 killed (m064 to m069 drawn from the lines of the frame of 16), m009, m038, m039, m048 and m063 proved equivalent by proofs run on their copies, m004 and m018 waived |
| synthesis of `czf_top`, slow corner, 3,125 ps | `make synth` | 1,415,836 cells, area 582,602 um2, +57.4 ps by the layout estimate, with gates sized for 98.5% of the period (revision f3899eb) |
| layout of every changed unit | `make pnr-UNIT`, `make pnr-table` | czf_regs, czf_jobctl and czf_wprod_out, whose RTL changed in release 2.0.1, laid out again: each routes with no DRC violation, meets setup and hold at WC and BC and is proved equal to its RTL; the other 23 units and parts keep their layouts of release 2.0.0 and czf_tone_half, czf_winterp_half and czf_wmem_layout those of release 1.5.0, whose RTL of those units is unchanged (`syn/README.rst`) |
| netlist from unknown values: control outputs in and after reset | `make gate-reset` | 1,413 passed, 0 failed (revision f3899eb) |
| netlist, a selection job aborted in its take cycle from a random start, and a word with 256 saturated parts from an unknown start | `make gate-top GATE_CASE=take_abort_sel`, `make gate-top-x GATE_CASE=f16_weight_sat_256` | 1,153 and 2,412 passed, 0 failed (revision f3899eb) |
| whole CI run on two pinned cores | `.ci/run` | 91.0 minutes against the limit of 90 (test 76.1, mutants 66.5, coverage 3.4), summary 180,575 passed and 0 failed (`doc/known_issues.rst`) |

Cells and area of each unit inside the synthesized block, with the worst path of each, are in
`syn/README.rst` (section Synthesis).

Layout of each unit on its own die (`make pnr-UNIT`). Cells and area are those of the routed
design with its macros, and slacks are in picoseconds. czf_wprod and czf_sel are laid out by their
parts, czf_tone and czf_winterp by one antenna half each, and the weight memory at 64 words a bank.
The rows of czf_regs, czf_jobctl and czf_wprod_out are of release 2.0.1, the rows marked with
release 1.5.0 keep the figures of that release, and the others those of release 2.0.0, whose RTL of
those units is unchanged (`syn/README.rst`, section Results).

| target | cells | area (um2) | setup WC | hold WC | setup BC | hold BC | router DRC | equivalence |
|---|---|---|---|---|---|---|---|---|
| pnr-czf_regs | 81,365 | 40,718 | 564.8 | 53.4 | 1,262.4 | 8.8 | 0 | equal |
| pnr-czf_jobctl | 23,773 | 2,900 | 863.0 | 28.6 | 1,706.5 | 22.9 | 0 | equal |
| pnr-czf_rdma | 21,098 | 8,345 | 1,314.2 | 47.4 | 1,910.7 | 21.4 | 0 | equal |
| pnr-czf_unpack | 12,883 | 1,691 | 1,485.2 | 31.7 | 1,798.3 | 22.0 | 0 | equal |
| pnr-czf_givens | 111,415 | 19,568 | 750.6 | 39.1 | 1,964.2 | 14.1 | 0 | equal |
| pnr-czf_gram | 104,965 | 26,359 | 639.4 | 41.1 | 1,636.5 | 10.1 | 0 | equal |
| pnr-czf_gj | 148,590 | 25,754 | 1,184.6 | 39.6 | 1,818.9 | 17.3 | 0 | equal |
| pnr-czf_sel_load | 4,423 | 499 | 1,928.7 | 22.6 | 2,228.8 | 30.4 | 0 | equal |
| pnr-czf_sel_dot | 90,984 | 12,166 | 667.6 | 40.7 | 1,479.1 | 14.5 | 0 | equal |
| pnr-czf_sel_update | 125,449 | 16,892 | 703.1 | 43.0 | 1,673.1 | 14.1 | 0 | equal |
| pnr-czf_sel_energy | 29,030 | 3,817 | 923.1 | 39.4 | 1,611.7 | 16.4 | 0 | equal |
| pnr-czf_sel_metric | 27,112 | 3,897 | 1,117.4 | 48.0 | 1,754.0 | 21.0 | 0 | equal |
| pnr-czf_sel_ctl | 8,814 | 1,108 | 1,607.0 | 53.5 | 2,085.2 | 29.4 | 0 | equal |
| pnr-czf_sel_rows | 22,055 | 46,936 | 415.3 | 89.9 | 1,498.5 | 47.5 | 0 | equal |
| pnr-czf_wprod_ctl | 14,681 | 1,700 | 1,213.0 | 45.0 | 1,780.9 | 22.1 | 0 | equal |
| pnr-czf_wprod_w | 59,744 | 7,958 | 574.4 | 52.0 | 1,765.7 | 21.2 | 0 | equal |
| pnr-czf_wprod_resid | 67,948 | 8,939 | 793.0 | 49.5 | 1,551.5 | 18.6 | 0 | equal |
| pnr-czf_wprod_fix | 64,045 | 8,463 | 1,164.0 | 50.3 | 1,734.2 | 19.7 | 0 | equal |
| pnr-czf_wprod_norm | 19,053 | 2,561 | 881.0 | 42.7 | 1,747.3 | 21.3 | 0 | equal |
| pnr-czf_wprod_limit | 82,960 | 10,896 | 991.7 | 49.7 | 1,501.6 | 17.5 | 0 | equal |
| pnr-czf_wprod_out | 20,957 | 4,155 | 1,277.3 | 53.1 | 1,682.2 | 25.1 | 0 | equal |
| pnr-czf_wprod_store | 4,733 | 2,937 | 1,536.2 | 46.9 | 2,019.0 | 26.0 | 0 | equal |
| pnr-czf_wprod_transpose | 16,926 | 4,725 | 1,764.1 | 55.4 | 2,123.5 | 29.0 | 0 | equal |
| pnr-czf_wprod_wrows | 25,326 | 5,981 | 1,786.4 | 59.2 | 2,129.2 | 31.4 | 0 | equal |
| pnr-czf_wprod_collect | 1,988 | 248 | 1,598.8 | 25.4 | 1,740.1 | 35.3 | 0 | equal |
| pnr-czf_seq | 18,011 | 2,551 | 577.3 | 45.2 | 1,629.6 | 16.4 | 0 | equal |
| pnr-czf_wmem_layout (release 1.5.0) | 91,648 | 143,810 | 683.1 | 36.2 | 1,652.7 | 37.1 | 0 | equal |
| pnr-czf_winterp_half (release 1.5.0) | 44,043 | 5,348 | 1,200.4 | 67.3 | 1,900.9 | 38.0 | 0 | equal |
| pnr-czf_tone_half (release 1.5.0) | 176,155 | 22,267 | 387.2 | 33.7 | 1,511.1 | 23.8 | 0 | equal |

See `doc/known_issues.rst` for what is missing or failing.
