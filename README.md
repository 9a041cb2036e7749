# Cleat-ZFBF

Cleat-ZFBF is a multi-user MIMO zero-forcing precoder for Wi-Fi 7 access points, in
SystemVerilog. It drives 16 transmit chains, of which a job uses up to 8 (any 8 of them), and
8 spatial streams shared by up to 8 users, over 256 to 4,096 tones. A sounding job turns each user's
Givens-angle compressed beamforming report, read over AXI4, into weights for every feedback group
by regularized complex Gauss-Jordan inversion in a 25-bit float. The tone path precodes one tone
per cycle onto all 16 chains and delivers it exactly 16 cycles after it enters, in every mode. A
tone between the representative tones of two groups can take weights interpolated between the two
groups' words, at the same rate and latency. A job can regularize each stream by the SNR that its
user reported (MMSE), and can scale each group's weights so that no transmit chain passes its own
power limit. A selection job picks, from up to 32 candidate users whose reports are in memory, a
set with nearly orthogonal channels for the next weight job.

This is release 1.5.0 (`VERSION`). A job of more than 8 antennas is refused with `BAD_MODE` until
the sounding path takes 16. What it leaves open is listed in `doc/known_issues.rst`.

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
mask order. czf_wprod places them at their physical antennas in the word.

## Features

- APB4 registers, a four-entry job queue, a four-entry result FIFO, eight descriptor layouts of up
  to 128 entries in two windows and four tone-map slots, with table locks, interrupts, a fault
  bitmap and counters. Writes take no wait state, and reads return registered data after one wait
  state (three for table entries).
- AXI4 128-bit read master: INCR bursts of up to 16 beats that never cross 4 KB, eight reads
  outstanding, space reserved before every burst, SLVERR and DECERR handling that never waits for
  the memory.
- Every mode at run time: 1 to 8 antennas, any 8 of the 16 chains (`JOB_MODE` bits 7:0 and
  `JOB_ANT_HI` bits 7:0), 1 to 8 users with 1 to 4 streams each and at most 8 in total, FFT sizes
  of 256 to 4,096, grouping of 1 to 16 with up to 1,024 groups, SU steering, λ regularization,
  per-stream or Frobenius normalization and an output gain. Firmware of release 1.x, which writes
  neither `JOB_ANT_HI` nor the upper limits, runs on antennas 0 to 7 as before. A job of more than
  8 antennas, or a selection job on more than 8, ends `BAD_MODE`.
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
  from the selection table, reconstructs their reports at up to 16 sample groups in passes of up
  to eight streams through the sounding units, and runs greedy selection by modified Gram-Schmidt
  in czf_sel. Each stream's metric may be weighted by its reported SNR, a candidate is dropped
  when one of its streams lies too close to the chosen span, and the chosen candidates are
  returned in order in `RESULT_SEL`, `RESULT_SEL_ORDER0` and `RESULT_SEL_ORDER1`. A selection job
  writes no weights, needs no bank and never changes a bank state, and its time is a closed form
  of its passes and of the rows it projects (interface specification, section Selection jobs).
- One group every `8K` cycles through every sounding unit, on whichever 8 antennas the job uses.
  Job time is a closed form of K and Ngroups (interface specification, section Job time). The
  worst job takes 67,115 cycles.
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
| `make lint` | Verilator `-Wall` and slang on the block and on the simulation build, a check that every RTL file is as Verible's formatter writes it, and a check that the sine and SNR tables are as their scripts write them |
| `make elab` | the elaboration check for latches, combinational loops, undriven and multiply driven nets |
| `make test` | model self-tests, the mutant runner's job-slot tests, the czf_arith, czf_givens, czf_gj, czf_wprod and czf_sel unit testbenches (Verilator and the event simulator), every top-level case (Verilator, in the build with coverage counters, and the event simulator), twelve top-level cases from two random starts in each simulator (`test-top-random`, `test-top-random-sim`) and `make accuracy` |
| `make formal` | SymbiYosys proofs on czf_seq and czf_regs, and their properties as SVA in the event simulator |
| `make coverage` | line, branch and cover-point coverage of every test in Verilator, with the exclusions of `dv/cov/exclusions.txt`; the top-level cases' data is that of their runs in `make test` |
| `make mutants` | the 52 deliberate test bugs of `dv/mutants/mutants.tsv` (27 control, 25 datapath), each applied to a copy of the RTL and run against its test, and the equivalence proof of each survivor listed in `dv/mutants/equivalent.tsv`, run on that copy |
| `make accuracy` | the inter-stream leakage measure over 10,000 groups on the bit-true model, the error of MMSE weights on the same groups against float64 MMSE weights, and how often the bit-true selection chooses as a float64 selection on the same reconstructed V |
| `make accuracy-rtl` | the same measures on the weights that the RTL returns through the tone path, 30 jobs of up to 1,024 groups (outside CI, 28 minutes with a cold build on three cores of a machine shared with other work) |
| `make synth` | synthesis of the whole block at the slow corner, with figures per unit |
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

Python 3.11 with NumPy, SciPy and pytest runs the model (`dv/requirements.txt`).

## Measured results

The figures of release 1.5.0, each with the target that measured it. The CI figures come from
`.ci/run` on a fresh clone of revision e040f0a with an empty `HOME`, once on two cores of the
development machine (`taskset -c 0,1`) and once on all eight. Other work ran on the other six cores
during the first 15 minutes of the two-core run, and nothing else ran beside the eight-core run. The
commits after it change documents only. Synthesis, the layouts of the changed units, the netlist
runs and `make accuracy-rtl` ran on trees whose RTL is that of this revision (`syn/README.rst`,
section Results). Units whose RTL did not change, and czf_givens, czf_gram and the parts of czf_sel,
whose RTL changed only where its eight lanes are named apart from the 16 chains and the job's
antenna count gained a bit, keep their layouts of an earlier release and were not laid out again.

| figure | target | result |
|---|---|---|
| tone latency L | `make test` (IFFT sink checks every cycle of all 16 antennas) | 16 cycles in every tested mode, interpolated or not |
| random PPDUs on random interpolated maps, 200 PPDUs, masks over all 16 chains | `make test`, case `ppdu_random_alpha_200` | 97,432 passed, 0 failed, every tone bit-exact on its cycle |
| worst job time (8 antennas, 8 users, 1,024 groups) | `make test`, cases `job_u8s1_g1024` and `wide_job_u8s1_g1024_spread` (antennas 4 to 11) | 67,115 cycles from doorbell to `irq`, equal to the formula, as in release 1.4.0 |
| worst job time with the limit bit set, every group limited through one tight antenna | `make test`, case `limit_u8s1_g1024` | equal to the formula, 36,955 passed, 0 failed |
| random limited and unlimited jobs, 16 jobs of random mode over all 16 chains, limits around each antenna's row powers | `make test`, case `limit_random_16` | 34,905 passed, 0 failed, every word, tone and `RESULT_LIMITED` exact, every limited word and interpolated weight within its bound |
| worst MMSE job time, every report 4 bytes below a 4 KB boundary, reads at 256 cycles | `make test`, case `mmse_u8s1_g1024_4k` | equal to the formula, 36,947 passed, 0 failed |
| random MMSE and fixed jobs, 16 jobs of random mode, SNR mode, position and code, random limits on half of them | `make test`, case `mmse_random_16` | 20,958 passed, 0 failed, every weight and tone bit-exact |
| job time against the formula | `make test`, every job case | equal to the cycle, both counts, reads at random latency up to 256 cycles |
| sixteen chains: spread and upper-half masks, upper-half mode refusal, limits tight in the upper half, interpolation on spread masks, a bank rewritten from antennas 8 to 15 to 0 to 7, layouts past 64 entries and their lock, BAD_ENTRY edges of the 4-bit row, refusals of more than 8 antennas, staging after reset | `make test`, the 14 `wide_` cases | every check passed in each simulator |
| top-level cases in each simulator | `make test-top`, `make test-top-sim` | 143 passed, 0 failed in each |
| selection jobs, worst size (32 candidates, last sample at group 1,023) | `make test`, case `sel_u32_g1024` | equal to the time formula, 180 passed, 0 failed |
| random selection jobs, 16 jobs of random mode, candidates, limits and channel correlation | `make test`, case `sel_random_16` | 1,404 passed, 0 failed, every result field and job time exact |
| czf_sel against the model, 201 jobs (C of 1 to 32, S of 1 to 16, twins, repeated streams, floors, ties, every stop, overflows, flushes and resets) | `make test-sel` | 201 passed, 0 failed in each simulator |
| selection against a float64 selection on the same reconstructed V, 100 sets a setting (no target) | `make accuracy` (bit-true model) | same users in 47%, 49% and 38% of the sets with unit weights (antenna correlation 0, 0.7, 0.9), 100%, 99% and 99% with SNR weights |
| top-level cases from random initial values, 12 cases from 2 starts | `make test-top-random`, `make test-top-random-sim` | 24 passed, 0 failed in each simulator |
| czf_wprod against the model, 3,712 half-words of 242 jobs (105 with the limit bit), 18 jobs with an overflow, 122 half-words dropped by flushes | `make test-wprod` | 3,750 passed, 0 failed in each simulator |
| inter-stream leakage, 99th percentile, 10,000 groups, `JOB_GAIN` 1.25 | `make accuracy` (bit-true model) | -42.1 dB i.i.d. (70 saturated parts), -40.6 dB correlated (25 saturated parts) |
| the same, on the RTL's own weights | `make accuracy-rtl` | `JOB_GAIN` 1.25: -42.1 dB i.i.d., -40.6 dB correlated, both met; 1.0: -40.4 dB and -38.8 dB, the correlated set misses; all 20,000 weight words of both gains bit-exact with the model |
| MMSE weights against float64 MMSE, 99th percentile of the relative error, `JOB_LAMBDA` 8, codes over 0 to 40 dB (no target) | `make accuracy` (bit-true model) | 5.66e-4 i.i.d., 5.65e-4 correlated |
| limited jobs, `JOB_ANT_LIMIT` 8, 8, 6, 6, 4, 4, 3 and 3, `JOB_GAIN` 1.25, the same 10,000 groups (no target) | `make accuracy` (bit-true model) | leakage at the 99th percentile -41.6 dB i.i.d. and -40.3 dB correlated over all groups, -39.6 dB and -38.4 dB over the limited groups (21.6% and 16.8%); power given up 0.17 dB and 0.12 dB, 0.85 dB and 0.79 dB in the limited groups; no row above its bound |
| the same MMSE measure, on the RTL's own weights, 10 MMSE jobs at `JOB_GAIN` 1.25 | `make accuracy-rtl` | 5.64e-4 i.i.d., 5.63e-4 correlated, all 10,000 weight words bit-exact with the model |
| line and branch coverage of `rtl/` | `make coverage` | 100% of lines (2,157 of 2,157) and 99.5% of branches (1,213 of 1,219), 165 of 165 cover points of the plan; the six missed branches are the `if` arms of czf_seq_txv that return from a function, which Verilator does not count (see `doc/verification.rst`, section Coverage) |
| formal proofs | `make formal` | 18 of 18 (16 unbounded proofs and 2 cover runs) |
| mutants | `make mutants` | 45 of 52 killed (m060 to m063 drawn from the lines of this release, m063 proved equivalent), m009, m038, m039, m048 and m063 proved equivalent by proofs run on their copies, m004 and m018 waived |
| whole CI run on eight cores | `.ci/run` | 16.9 minutes (test 13.1, mutants 12.3, coverage 1.0), summary 175,510 passed and 0 failed |
| whole CI run on two cores | `.ci/run` | 53.3 minutes against the limit of 90 (test 42.1, mutants 41.0, side by side), summary 175,510 passed and 0 failed |
| synthesis of `czf_top`, slow corner, 3,125 ps | `make synth` | 1,329,892 cells, area 536,696 um2, +61.1 ps by the layout estimate, with gates sized for 98.5% of the period |
| layout of every changed unit | `make pnr-UNIT`, `make pnr-table` | 15 of 15 units and parts laid out on this RTL route with no DRC violation, meet setup and hold at WC and BC, and are proved equal to the RTL (table below); the other 16 rows keep their layouts of an earlier release |
| netlist from unknown values: control outputs in and after reset | `make gate-reset` | 1,413 passed, 0 failed |
| netlist, case `wide_interp_spread` (interpolated tones on masks 0x3C3C and 0xC003), random and unknown start | `make gate-top GATE_CASE=wide_interp_spread`, `make gate-top-x GATE_CASE=wide_interp_spread` | 3,440 passed, 0 failed, each |

Cells, area and the worst path of each unit inside the synthesized block (`make synth`). Slack is
by ideal clocks with no buffering, which is pessimistic on wide nets, and the whole block meets
3,125 ps by the layout estimate.

| unit | cells | area (um2) | worst path with ideal clocks that ends in the unit | slack (ps) |
|---|---|---|---|---|
| czf_regs | 60,492 | 38,851 | `u_tables.sum_layout[2]` to `u_tables.part_sum[94]` | +901 |
| czf_jobctl | 14,376 | 2,116 | `u_regs/u_jobs.read_ptr[0]` to `doorbell_cycles[31]` | +307 |
| czf_rdma | 13,054 | 7,294 | `u_issue.pick_user[2]` to `u_issue.req_beat[39]` | +692 |
| czf_unpack | 10,356 | 1,481 | `u_jobctl/job[597]` to `ready_end[144]` | +1442 |
| czf_givens | 121,209 | 17,990 | `g_stage[0].u_pe.u_psi_re.u_sin_y.s1_partial[1][0]` to `g_stage[0].u_pe.u_psi_re.u_sin_y.y[0]` | -75 |
| czf_gram | 72,764 | 15,616 | `u_dot.g_product[2].u_cmul.u_imag_real.s1_partial[0][6]` to `u_dot.g_product[2].u_cmul.u_imag_real.y[1]` | -154 |
| czf_sel | 208,565 | 51,778 | `u_dot.u_dot.g_product[1].u_cmul.u_real_real.s1_partial[1][0]` to `u_dot.u_dot.g_product[1].u_cmul.u_real_real.y[0]` | -65 |
| czf_gj | 131,026 | 23,778 | `phase[3]` to `u_array.u_run_store.g_macros.g_copy[1].u_copy.g_macros.g_row[0].g_column[0].u_tile.g_64x25.u_macro/ce_in` | +182 |
| czf_wprod | 290,908 | 57,756 | `u_fix.u_product.g_product[4].u_cmul.u_imag_real.s1_partial[1][0]` to `u_fix.u_product.g_product[4].u_cmul.u_imag_real.y[1]` | -217 |
| czf_wmem | 31,355 | 268,710 | `read_bank` to `g_bank[0].g_parity[0].g_half[0].u_ram.g_macros.g_row[1].g_column[0].u_tile.g_256x256.u_macro/ce_in` | +1801 |
| czf_winterp | 68,858 | 9,357 | `g_half[1].u_half.alpha_row[52]` to `g_half[1].u_half.out_weights[1259]` | +1152 |
| czf_seq | 13,644 | 2,205 | `u_txv.in_tsf[0]` to `u_txv.fmt_oldest[40]` | +797 |
| czf_tone | 292,711 | 39,540 | `u_winterp/g_half[1].u_half.out_weights[433]` to `g_half[1].u_half.product_ir[2][2][26]` | +629 |

Layout of each unit on its own die (`make pnr-UNIT`). Cells and area are those of the routed
design with its macros, and slacks are in picoseconds. czf_wprod and czf_sel are laid out by their
parts, czf_tone and czf_winterp by one antenna half each, and the weight memory at 64 words a bank.
Rows marked with an earlier release or revision keep the figures of that run, and were not laid out
again on this revision (`syn/README.rst`, section Results).

| target | cells | area (um2) | setup WC | hold WC | setup BC | hold BC | router DRC | equivalence |
|---|---|---|---|---|---|---|---|---|
| pnr-czf_regs | 78,097 | 40,409 | 617.1 | 64.2 | 1,276.6 | 11.1 | 0 | equal |
| pnr-czf_jobctl | 24,871 | 2,961 | 880.7 | 37.2 | 1,713.8 | 23.3 | 0 | equal |
| pnr-czf_rdma (earlier release) | 20,844 | 8,320 | 1,184.1 | 33.6 | 1,935.2 | 9.4 | 0 | equal |
| pnr-czf_unpack | 12,798 | 1,679 | 1,465.9 | 36.1 | 1,807.7 | 22.8 | 0 | equal |
| pnr-czf_givens (earlier release) | 128,432 | 18,790 | 1,084.5 | 40.6 | 1,881.9 | 14.9 | 0 | equal |
| pnr-czf_gram (earlier release) | 85,625 | 17,089 | 658.3 | 41.5 | 1,682.7 | 16.3 | 0 | equal |
| pnr-czf_sel_load (revision 4183776) | 4,438 | 497 | 1,935.4 | 25.1 | 2,231.6 | 32.5 | 0 | equal |
| pnr-czf_sel_dot (earlier release) | 84,301 | 11,204 | 708.6 | 47.0 | 1,667.4 | 16.9 | 0 | equal |
| pnr-czf_sel_update (earlier release) | 94,851 | 12,586 | 597.7 | 40.7 | 1,636.7 | 17.3 | 0 | equal |
| pnr-czf_sel_energy (earlier release) | 28,261 | 3,697 | 1,025.9 | 41.0 | 1,822.6 | 20.4 | 0 | equal |
| pnr-czf_sel_metric (revision 4183776) | 27,112 | 3,897 | 1,117.4 | 48.0 | 1,754.0 | 21.0 | 0 | equal |
| pnr-czf_sel_ctl (revision 4183776) | 8,707 | 1,096 | 1,577.2 | 41.3 | 2,073.5 | 37.0 | 0 | equal |
| pnr-czf_sel_rows (earlier release) | 10,180 | 23,372 | 1,361.9 | 8.6 | 1,944.2 | 5.7 | 0 | equal |
| pnr-czf_gj (earlier release) | 146,245 | 25,640 | 1,178.9 | 35.9 | 1,836.0 | 16.9 | 0 | equal |
| pnr-czf_wprod_ctl | 12,766 | 1,560 | 960.8 | 36.2 | 1,771.0 | 21.5 | 0 | equal |
| pnr-czf_wprod_w | 59,704 | 7,891 | 1,181.0 | 50.9 | 1,760.1 | 18.4 | 0 | equal |
| pnr-czf_wprod_resid | 66,998 | 8,727 | 946.2 | 49.7 | 1,828.0 | 20.1 | 0 | equal |
| pnr-czf_wprod_fix | 63,791 | 8,441 | 1,193.1 | 49.5 | 1,729.7 | 18.9 | 0 | equal |
| pnr-czf_wprod_norm | 18,217 | 2,444 | 824.3 | 47.6 | 1,726.0 | 21.2 | 0 | equal |
| pnr-czf_wprod_limit | 55,264 | 7,476 | 1,040.8 | 50.5 | 1,515.4 | 20.5 | 0 | equal |
| pnr-czf_wprod_out | 20,885 | 4,148 | 1,299.3 | 79.3 | 1,702.0 | 32.4 | 0 | equal |
| pnr-czf_wprod_store (earlier release) | 4,815 | 2,945 | 1,622.6 | 38.7 | 2,052.6 | 24.6 | 0 | equal |
| pnr-czf_wprod_transpose (earlier release) | 17,859 | 4,788 | 1,688.7 | 72.1 | 2,098.9 | 29.4 | 0 | equal |
| pnr-czf_wprod_wrows | 14,408 | 4,410 | 1,813.1 | 59.9 | 2,138.0 | 25.8 | 0 | equal |
| pnr-czf_wprod_collect (earlier release) | 1,996 | 248 | 1,592.1 | 28.4 | 1,732.1 | 35.4 | 0 | equal |
| pnr-czf_wmem_layout | 91,648 | 143,810 | 683.1 | 36.2 | 1,652.7 | 37.1 | 0 | equal |
| pnr-czf_winterp_half | 44,043 | 5,348 | 1,200.4 | 67.3 | 1,900.9 | 38.0 | 0 | equal |
| pnr-czf_seq | 18,011 | 2,551 | 577.3 | 45.2 | 1,629.6 | 16.4 | 0 | equal |
| pnr-czf_tone_half | 176,155 | 22,267 | 387.2 | 33.7 | 1,511.1 | 23.8 | 0 | equal |

See `doc/known_issues.rst` for what is missing or failing.
