# Brixham-FHE

Brixham-FHE is a BFV homomorphic evaluation engine for a PCIe database
accelerator. The host posts 64-byte commands on four rings in card
memory, and the engine reads the operands, keys and parameter sets
through an AXI4 master, evaluates the operation in RNS over up to eight
36-bit limbs, and writes the result body, its header and a completion
entry. It runs in one 400 MHz clock domain and is written in
Verilog-2005, with a SystemVerilog testbench and a Python reference
model.

## Block diagram

```
            AXI4-Lite (s_)                         AXI4 (m_, 512 or 256 bits)
                 |                                          |
           +-----v-----+   rings, slots     +---------------v---------------+
  irq <----+ bxm_regs  +------------------->+            bxm_dma            |
           | slot RAM  |<---- slot load ----+ ID shares, reorder, CRC-32C   |
           +-----+-----+                    +--+--------+---------+------+--+
                 | constants       ingest bus  |   rows |  key    | rows |
           +-----v-----+   micro-ops     +-----v----+   |  stream |      |
           |  bxm_cmd  +---------------->+ bxm_check|   |    +----v----+ |
           | fetch,    |  verdicts       +----------+   |    | bxm_ksw | |
           | programs, |                                |    +----+----+ |
           | scoreboard|                 +--------------v---------v------v-+
           +-----------+                 |            bxm_spad             |
                 |                       | banks, SECDED, skew, scrub      |
                 |                       +--+-------+-------+-------+---+--+
                 |                          |       |       |       |   |
                 +---------------------> bxm_ntt bxm_mmul bxm_bconv bxm_sksc bxm_auto
```

## Features

- Seven operations: add, subtract, plaintext add, plaintext multiply,
  ciphertext multiply with relinearization, rotation by Galois element
  and modulus drop.
- Ring dimension 4,096 to 16,384 and up to eight limbs (large build),
  4,096 to 8,192 and up to four limbs (small build), from the same RTL.
- Negacyclic NTT and INTT on LANES butterfly lanes with twiddles built
  from per-stage seeds, Barrett reduction of lazy sums below 2^76.
- Exact RNS base extension by fast conversion with the m~ step and
  Shenoy-Kumaresan correction, hybrid key switching with one special
  prime.
- Two jobs in flight, versioned scoreboard, range hazards and a barrier
  flag between jobs, per-job watchdog, abort and drain by in-flight
  index, scratchpad scrub between jobs.
- Streaming header, range and CRC-32C checks, conservative noise
  estimate with a budget test, and one status code per malformed class.
- SECDED on every scratchpad word with correction and counters.

## Layout

| Path | Content |
|---|---|
| rtl/ | one folder per unit, shared leaf modules in rtl/common, includes in rtl/include, file list rtl/bxm.f |
| dv/ | testbench (tb), bound checkers (sva), unit benches (unit), reference model (model), mutant table (mutants) |
| doc/ | interface, arithmetic, unit interfaces, verification, design review and known issues |
| sw/ | C register header |

## Build and test

The checks need Verilator 5, slang, Yosys with SymbiYosys and eqy, GNU
make, GNU time, ccache, a C compiler and Python 3.11. `.ci/run` installs
the system packages and the Python packages (NumPy, galois, pytest),
the latter into a virtual environment, and runs the test command:

```
make ci
```

`make ci` runs the per-landing checks of the large build, then those of
the small build, then the mutant table on the small build. It prints the
wall-clock and CPU seconds of each stage, the five costliest checks of
each build and one line with the totals. Tests listed in
dv/known_fail.txt are reported but do not fail the run; each is
explained in doc/known_issues.rst. A release also runs
`make test_full BUILD=large`, `make test_full BUILD=small` and
`make stream2000`. Single steps are `make lint`, `make elab`,
`make test`, `make unit T=<bench>` and `make case C=<case>`, each with
`BUILD=large` or `BUILD=small`. Checks run one per core by default, and
`PAR=<n>` sets another count. Every run of `make test` writes the
wall-clock and CPU seconds of each check to `build/<build>/times.txt`.

The checks held by each list are given below. The case lists are
dv/tb/cases_large.txt and dv/tb/cases_small.txt for each landing, and
dv/tb/cases_large_full.txt and dv/tb/cases_small_full.txt for the rest
(doc/verification.rst, section 5.2).

| Check | Per landing (`make ci`) | Release only |
|---|---|---|
| Lint, elaboration, testbench build | both builds | |
| Reference model self-test | once, with the small build | |
| Unit benches | small build | large build (`make test_full BUILD=large`) |
| Every operation at the smallest and largest N and limb count, every malformed class, slot loads, ordering and resets | both builds | rest of the size cross (`make test_full`) |
| Interrupts, barrier, ring wrap, rejected commands beside other jobs, rotations by g other than 2N - 1 at N = 4,096 | | both builds (`make test_full`) |
| Multiply cycle targets and lane-use floors | both builds | |
| Review-table cases | both builds at N = 4,096, small build at its largest size and with reordering | large build at its largest size and with reordering (`make test_full BUILD=large`) |
| 2,000-job stream (stream2000) | large build | small build (`make stream2000`) |
| 200-job streams (stream, stream_mix) and query chains | stream_mix on the small build | the others (`make test_full`) |
| Mutant table | small build | |
| Exhaustive Shenoy-Kumaresan sweep | | `make sksc_full` |

The per-landing run time is given below, read from the stage lines of
`.ci/run` on a clean clone of the merged tree, on 8 cores shared with
synthesis runs. The present lists were run before the fold operands of
bxm_sksc_const gained their register, which changes no check's cost.

| Run | Wall-clock | CPU time | Aim | Measured by |
|---|---|---|---|---|
| Per-landing CI, earlier lists | 51.1 min | 151.5 CPU-min (large 89.0, small 45.7, mutants 16.7) | 60 CPU-min | `.ci/run` (stage lines) |
| Per-landing CI, present lists | 52.6 min | 109.0 CPU-min (large 60.2, small 27.1, mutants 21.4, setup 0.3) | 60 CPU-min | `.ci/run` (stage lines) |

The present lists still miss the aim, because three items stay in every
landing. stream2000 on the large build takes 33.7 CPU-minutes, the
mutant table 21.4 and the two testbench builds 17.9, most of it in the
C++ compiler. The large build's wall-clock time is set by stream2000,
a single simulation of 34.5 minutes.

## Measured results

The figures below come from the simulation of the RTL with the AXI4
memory model at 200 cycles of read latency and up to 32 reads
outstanding. Synthesis and layout results follow in the next sections.
Only bxm_check and bxm_mulred have been placed and routed, so nothing
here says that the design as a whole closes at 400 MHz after placement and routing.

Each operation was run at the largest size of each build, N = 16,384
with eight limbs on the large build and N = 8,192 with four limbs on the
small one, on the merged design with the key-stream changes, the
scratchpad arbiter's register stage and the result-CRC wait of bxm_dma.
The doorbell-to-completion times and the butterfly lane use (NTT_BUSY
over NTT_CYCLES, for operations with NTT phases) are listed below with
the make target of each, where SEED defaults to 1. Every run ended with
a result that is bit-exact with the reference model.

| Operation | Large build, cycles | Lane use | Small build, cycles | Lane use | Target | Measured by |
|---|---|---|---|---|---|---|
| Add | 100,590 | | 52,164 | | | `make case C=add_n16384_l8 BUILD=large`, `make case C=add_n8192_l4 BUILD=small` |
| Subtract | 100,590 | | 52,164 | | | `make case C=sub_n16384_l8 BUILD=large`, `make case C=sub_n8192_l4 BUILD=small` |
| Plaintext add | 69,099 | | 36,289 | | | `make case C=ptadd_n16384_l8 BUILD=large`, `make case C=ptadd_n8192_l4 BUILD=small` |
| Plaintext multiply | 131,170 | 92.9% | 106,240 | 95.7% | lane use 75% | `make case C=ptmul_n16384_l8 BUILD=large`, `make case C=ptmul_n8192_l4 BUILD=small` |
| Multiply with relinearization, seeds 1, 2 and 3 | 680,591 for each seed | 96.7% | 438,009 for each seed | 97.7% | 750,000 and 500,000 cycles, lane use 75% | `make case C=ctmul_n16384_l8 BUILD=large SEED=1` (and SEED=2, 3), `make case C=ctmul_n8192_l4 BUILD=small SEED=1` (and SEED=2, 3) |
| The same multiply with reordered and interleaved responses and 20% backpressure, seeds 1, 2 and 3 | 784,290, 784,266 and 783,875, misses | 96.7% | 457,569, 457,646 and 457,495 | 97.6% to 97.7% | 750,000 and 500,000 cycles, lane use 75% | `make case C=ctmul_n16384_l8_rb BUILD=large SEED=1` (and SEED=2, 3), `make case C=ctmul_n8192_l4_rb BUILD=small SEED=1` (and SEED=2, 3) |
| Rotation by g = 2N - 1 | 401,825 | 97.9% | 163,944 | 98.5% | lane use 75% | `make case C=rotate_n16384_l8 BUILD=large`, `make case C=rotate_n8192_l4 BUILD=small` |
| Modulus drop | 68,492 | | 34,810 | | | `make case C=moddrop_n16384_l8 BUILD=large`, `make case C=moddrop_n8192_l4 BUILD=small` |

Without reordering and backpressure the memory model has a fixed
latency, so the multiply takes the same number of cycles for every
seed. With reordering and 20% backpressure the large build misses its
multiply target by about 34,000 cycles, which stands with the other open
items in the known-issues list (doc/known_issues.rst).

The other figures are listed below. They were measured on the same
design.

| Figure | Large build | Small build | Target | Measured by |
|---|---|---|---|---|
| Lane use, back-to-back NTTs, full grant | 91.1% to 97.7% | 97.4% to 98.3% | 75% | `make unit T=ntt BUILD=large`, `make unit T=ntt BUILD=small` |
| Command rejected at its check (malformed command, unloaded slot, Galois element) in the 200-job stream, last fetch beat to completion, latency 20 to 400 cycles with reordering and 10% backpressure | 42 cycles at most (32 commands) | 35 cycles at most (32 commands) | 20,000 | `make case C=stream BUILD=large`, `make case C=stream BUILD=small` |
| Any malformed job of that stream, detection to completion | 914 cycles at most (86 bounds) | 883 cycles at most (86 bounds) | 20,000 | same runs |
| AXI4 read rate inside a stream of 4 LPs with interleaved responses (ingest, key stream and both at once) | 1.00 beats per cycle | 1.00 | 1 | `make unit T=dma BUILD=large`, `make unit T=dma BUILD=small` |
| AXI4 read rate of one lone LP | 0.86 interleaved, 1.00 in order | 0.87 to 0.89 interleaved, 0.99 to 1.00 in order | | same runs |

Every listed top-level case that is not on the known-failure list is
bit-exact with the reference model, and every malformed class reports
its own status. After the scoreboard of bxm_cmd was changed to check
one LP per cycle and the slot-load fold of bxm_sksc gained its operand
register, the multiply took 680,643 cycles on the large build and
438,030 on the small one, seed 1 each, with lane use 96.7% and 97.7%
(same make targets as above).

## Arrays kept in flops

Every register array above 4,096 bits sits behind `bxm_ram_sp` or
`bxm_ram_tp` unless it is read in many places in the same cycle. The
arrays that stay in flops are listed below, with sizes at the large
build's parameters.

| Unit | Array | Bits | Reason |
|---|---|---|---|
| bxm_auto | network stages `s1_data_reg`, `s2_data_reg`, `s3_data_reg` | 3 x 4,608 | every switch of the permutation network reads its pair of words in the same cycle |
| bxm_mmul | staging rows `stage0_reg` to `stage3_reg` and `key_row_reg` | 5 x 2,304 | every lane's operand select reads all five rows in the same cycle |
| bxm_ksw | staged rows `stage_a_reg`, `stage_top_reg` | 2 x 2,304 | all lanes read both rows in the cycle the joined row arrives |
| bxm_spad | request registers of `bxm_spad_arb` | 8 x 2,304 | all eight requesters are registered in every cycle |
| bxm_bconv, bxm_sksc | base-conversion matrix `mat_reg` of the constant loader | 4,608 each | every MAC lane reads its matrix entries in the same cycle |
| bxm_ntt | twiddle base table (`base_reg` of each `bxm_ntt_table`) | 2,304 per held micro-op | all 64 entries feed the twiddle lanes every cycle |

## Synthesis

`make synth BUILD=large|small` synthesizes each unit of one build at
full size with the OpenROAD flow for ASAP7 (syn/config.mk, syn/bxm.sdc)
and times it at the slow corner (SS, 0.63 V, 100 C) against the
2,500 ps clock, one unit after another. bxm_top holds only wiring
between the units, so each unit is timed at its own ports with 500 ps
of input and output delay. The lane modules (bxm_ntt_bfly,
bxm_mmul_lane, bxm_bconv_lane, bxm_ksw_lane and bxm_mulred) are
synthesized first as leaves, because the slang front end elaborates
every lane instance on its own and the flat units did not fit the
machine. Each unit keeps its lanes as black boxes, and syn/sta.tcl
links the leaf netlists back in, so every path of the unit is timed
through the lane gates. Before timing, high-fanout nets are buffered as
placement would buffer them, and wires are not estimated. syn/report.py
prints the cells, area, worst setup slack and run time of each unit
with its failing path groups, and fails on a missing or unreadable
report. `make synth-all` runs both builds, and
`make synth BUILD=<b> SYN_UNITS=<unit>` reruns one unit with the leaves
already built.

The results on the merged design are listed below. They were measured
by `make synth BUILD=small` and `make synth BUILD=large`, run as several
`SYN_UNITS` groups side by side to save time. A unit's row counts
the cells of its stitched lanes. The leaves have no build parameter, so
they are the same in both builds, and the worst path of each starts at
its modulus input, which inside a unit comes from a register. A dash
marks a unit whose large-build timing did not fit the machine.

| Unit | Small cells | Small area (um2) | Small slack (ps) | Large cells | Large area (um2) | Large slack (ps) | Worst path (small build) |
|---|---|---|---|---|---|---|---|
| bxm_ntt_bfly (leaf) | 27,383 | 3,497 | +432 | same | same | same | `p` to `u_post_add.out_r` |
| bxm_mmul_lane (leaf) | 25,377 | 3,187 | +489 | same | same | same | `p` to `u_barrett.out_r` |
| bxm_bconv_lane (leaf) | 25,221 | 3,152 | +450 | same | same | same | `red_p` to `u_barrett.out_r` |
| bxm_ksw_lane (leaf) | 26,035 | 3,251 | +512 | same | same | same | `q` to `u_centre.out_r` |
| bxm_mulred (leaf) | 24,292 | 2,980 | +353 | same | same | same | `p` to `u_barrett.out_r` |
| bxm_regs | 34,407 | 93,351 | +1,322 | 36,749 | 93,908 | +1,429 | `err_count_code` to `err_reg` |
| bxm_cmd | 157,578 | 19,285 | +601 | 157,539 | 19,392 | +538 | `ring_size_log2` to `u_fetch.f_req_addr` |
| bxm_dma | 189,267 | 37,432 | +1,044 | 152,178 | 87,617 | +1,036 | `kill_job` to `g_split.u_split.beats_reg` |
| bxm_check | 15,099 | 2,221 | +1,469 | 19,561 | 2,887 | +1,450 | `chk_start_valid` to `g_job.u_job.bytes_reg` |
| bxm_spad | 56,716 | 1,308,490 | +1,122 | 251,794 | 5,237,260 | +1,162 | `req_valid` to `req_ready` |
| bxm_ntt | 1,561,930 | 203,909 | +611 | - | - | - | `rd_data` to the NTT buffer |
| bxm_mmul | 421,589 | 57,504 | +820 | 1,677,024 | 222,516 | +812 | `p_reg` to a lane's `u_barrett.out_r` |
| bxm_bconv | 1,039,150 | 154,259 | +290 | - | - | - | `pipe_reg` to a lane's `u_barrett.out_r` |
| bxm_sksc | 1,061,585 | 161,301 | +29 | - | - | - | `u_const.mod_p_reg` to a lane's `u_barrett.out_r` |
| bxm_ksw | 429,962 | 61,355 | +710 | 1,700,472 | 232,754 | +735 | `join_reg` to a lane's `u_join.out_r` |
| bxm_auto | 86,749 | 16,018 | +1,351 | 185,634 | 32,170 | +1,160 | `p_reg` to `g_level.level_in` |

Every unit that was timed meets the clock. The bxm_regs, bxm_dma and
bxm_cmd rows come from `make synth SYN_UNITS="regs dma"` and `SYN_UNITS=cmd` on
their own, and the large bxm_check, bxm_spad and bxm_auto rows from the
flat flow before the lane leaves and the shared RAM-wrapper include
were added. None of these units holds a lane, and the include leaves
every macro choice unchanged. The slow-corner failure found in bxm_sksc
(-227 ps, from the table selects of the slot-load fold into its Barrett
estimate) was fixed by registering the fold operands. Its new worst path
of +29 ps, the modulus broadcast from the constant tables to every
lane's final Barrett stage, has no margin for wire delay and is listed
in doc/known_issues.rst. On the large build the stitched timing of
bxm_ntt, bxm_bconv and bxm_sksc did not fit the machine's 24 GiB
beside the test runs, so the largest size that ran for them is the small
build. Their lanes are the
same leaves as in the small build.

Each scratchpad bank of 24,576 words of 43 bits is built from 24
fakeram7_2048x39 macros, 12 deep and 2 wide, because the one-port
macros have no write mask. That makes 1,536 macros (5.15 mm2) in the
large build and 384 (1.29 mm2) in the small one. The composition is
described in doc/units.rst (section 3.1), and the RAM wrappers and the
macro shapes they support in section 9 of that document.

These are synthesis and static timing results before placement. The
layout runs are listed in the next section.

## Layout runs

`make pnr UNIT=<unit> BUILD=small|large|reduced` takes one unit from
RTL to a routed layout with the OpenROAD flow for ASAP7. It uses the
same syn/config.mk and syn/bxm.sdc as `make synth` and writes the run to
build/pnr/<size>_<unit>. Timing after routing is taken on extracted
parasitics at the slow corner (WC) and the fast corner (BC), at the
2,500 ps clock and with the port delays of syn/bxm.sdc (inputs 500 ps
maximum and 50 ps minimum, outputs 500 ps and 0 ps). The false path on
rst holds through synthesis, floorplan and placement only, where the
reset is still one unbuffered net. From clock tree synthesis on,
syn/reset_timed.tcl removes it, so the buffered reset tree is timed
like any other input. Hold repair is left to the flow. A lane leaf has
no build parameter and is laid out at full size, and its run also
writes a LEF and a Liberty model per corner for units that place it as
a hard macro. `make pnr-all` runs the list in PNR_RUNS one after
another.

A run passes when every signal net of two or more pins has wires, the
detailed router reports no DRC violation, and the worst setup and hold
slack are 0 ps or more at both corners. syn/layout_report.py reads the
summary that syn/layout_summary.tcl writes after the final report, the
router's metrics and the /usr/bin/time record of the run. It fails the
run on a missing file or section, a line it cannot parse, a flow exit
status other than 0, or a run ended by the kernel's out-of-memory
killer or the memory limit.

### Runs

The runs are listed below. Each was started with `make pnr` under a
10 GiB memory limit with NUM_CORES=5, on a machine shared with other
synthesis and simulation jobs, so the wall times are long for the cell
counts. Cells are the standard cells of the final netlist without fill
and tap cells, and slack is in picoseconds.

| Unit | Size | Cells | Die area (um2) | Utilization | WC setup | WC hold | BC setup | BC hold | DRC | Hold buffers | Wall time | Peak memory | Result | Commit | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| bxm_mulred (leaf) | full | 24,155 | 7,800 | 40.4% | +392.4 | +57.4 | +1,281.1 | +40.5 | 0 | 414 | 91.0 min | 7.5 GB | pass | 48c3ca7 | `make pnr UNIT=mulred` |
| bxm_check | small | 15,099 after synthesis | | | | | | | | 2,592 | 63 min | 5.5 GB | failed in detailed routing, machine out of memory | c4a7a2b | `make pnr UNIT=check BUILD=small` |
| bxm_check | small | 17,779 | 5,855 | 45.2% | +1,123.6 | +39.9 | +1,613.1 | +28.8 | 0 | 2,592 | 45.0 min | 6.5 GB | pass | 16cd543 | `make pnr UNIT=check BUILD=small` |

The first bxm_check run met setup and hold at both corners after
global routing, but the kernel's out-of-memory killer ended its
detailed router at 5.5 GB, in the first pass at 60%, when the machine
as a whole ran out of memory. It is a failed run. Its rerun passed.
bxm_ntt_bfly,
bxm_mmul_lane, bxm_bconv_lane, bxm_ksw_lane and bxm_regs were not
started.

Most hold buffers sit on input registers. The 50 ps minimum input delay
is measured from the clock at the port, while the capturing flops see
the clock later through the clock tree, so the flow buffers those
inputs. In bxm_check the worst hold slack before repair was -174.6 ps, at
`r0_data_reg`, which registers `ing_data`. bxm_mulred needed 414.

### Units and sizes

A unit of fewer than about 40,000 cells is laid out whole from the
small build. A larger unit is laid out at the reduced size
(`BUILD=reduced`, PARAMS_reduced in syn/config.mk: LANES=16, AXI_DW=256,
LOGN_MAX=12, LMAX=2, MAC_LANES=8, SPAD_DEPTH=12288), which changes only
sizes. A unit that holds lanes places them as hard macros from the leaf
runs (LANE_MACROS in syn/config.mk), so only its own logic counts
against the limit. The table below gives the plan for each unit with
its cell count after the flow's synthesis, lanes not counted.

| Unit | Own cells | Other instances | Size | Layout | Result |
|---|---|---|---|---|---|
| bxm_check | 15,099 | | small | whole | see the runs above |
| bxm_regs | 34,407 | | small | whole | not started |
| bxm_ntt_bfly, bxm_mmul_lane, bxm_bconv_lane, bxm_ksw_lane, bxm_mulred | 24,292 to 27,383 | | full | whole | bxm_mulred passed, the others not started |
| bxm_mmul | 15,539 | 16 bxm_mmul_lane, 18 RAM macros | reduced | lanes as macros | not started, needs the bxm_mmul_lane layout |
| bxm_ksw | 13,426 | 16 bxm_ksw_lane, 21 RAM macros | reduced | lanes as macros | not started, needs the bxm_ksw_lane layout |
| bxm_spad | 47,321 | 192 RAM macros | reduced | does not fit | |
| bxm_bconv | 69,711 | 8 bxm_bconv_lane, 28 RAM macros | reduced | does not fit | |
| bxm_auto | 86,674 | 51 register-file macros | reduced | does not fit | |
| bxm_sksc | 85,988 | 8 bxm_bconv_lane, 1 bxm_mulred, 33 RAM macros | reduced | does not fit | |
| bxm_cmd | 157,575 | | reduced | does not fit | |
| bxm_dma | 189,267 | | small, the same parameters as reduced | does not fit | |
| bxm_ntt | about 690,000 | 16 bxm_ntt_bfly, 18 bxm_mulred | small | does not fit | |

The counts of bxm_check, bxm_regs, bxm_dma and the leaves are those of
`make synth BUILD=small` in the Synthesis section. The reduced counts
were measured by the synthesis step of
`make synth BUILD=reduced SYN_UNITS=<unit>` (the flow's Yosys run with
the lanes as black boxes), without its timing step. bxm_ntt was not
synthesized at the reduced size, and its figure is the small-build
total of 1,561,930 less 16 bxm_ntt_bfly and 18 bxm_mulred leaves at
their leaf counts.

The reduced size does not bring bxm_spad, bxm_bconv, bxm_auto,
bxm_sksc, bxm_cmd, bxm_dma or bxm_ntt under 40,000 cells, because their
own logic does not scale with the lane and limb counts (bxm_cmd,
bxm_dma, bxm_auto) or stays above the limit at eight MAC lanes
(bxm_bconv, bxm_sksc). These units would have to be laid out unit by
unit, with their submodules placed as macros in the way the lanes are.
That was not done, so none of them has been placed or routed.

## Documents

- doc/interface.rst: ports, registers, memory formats, status codes.
- doc/arithmetic.rst: moduli, NTT order, conversions, key switching,
  noise accounting, slot layout.
- doc/units.rst: unit interfaces and micro-op formats.
- doc/verification.rst: testbench, case format and test plan.
- doc/design_review.rst: review findings and their tests.
- doc/known_issues.rst: failing tests, missed targets and missing
  features.
