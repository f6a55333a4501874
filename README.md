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
- SECDED on every scratchpad word with correction, counters and a log
  of the first corrected and the first uncorrectable read.

## Layout

| Path | Content |
|---|---|
| rtl/ | one folder per unit, shared leaf modules in rtl/common, includes in rtl/include, file list rtl/bxm.f |
| dv/ | testbench (tb), bound checkers (sva), unit benches (unit), reference model (model), mutant table (mutants), gate-level reset bench and flip-flop models (gl) |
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

`make ci` runs five stages: the per-landing checks of the large build,
those of the small build, formal, the mutant table on the small build
and coverage. The first four run side by side on one pool of `PAR`
jobs, and coverage follows them. It prints the wall-clock and CPU
seconds of each stage and of the four together, the five costliest
checks of each build and one line with the totals. Tests
listed in dv/known_fail.txt are reported but do not fail the run; each
is explained in doc/known_issues.rst. A release also runs
`make test_full BUILD=large`, `make test_full BUILD=small` and
`make stream2000`. Single steps are `make lint`, `make elab`,
`make test`, `make coverage`, `make unit T=<bench>` and
`make case C=<case>`, each with `BUILD=large` or `BUILD=small`, and
`make formal`, whose proof models have their own small sizes and take
no `BUILD`. Checks run one per core by default, and `PAR=<n>` sets
another count. Every run of `make test` writes the wall-clock and CPU
seconds and the peak memory of each check to `build/<build>/times.txt`.

Every simulation is built with Verilator's line, branch and cover-point
counters, so the runs of `make test` are also the coverage runs.
`make coverage` merges the data of the last `make test` of both builds
and writes `build/coverage/report.txt` with the line and branch figures
of every RTL file and unit and every cover point (doc/verification.rst,
sections 4.5 and 5.4). The formal stage runs `make formal`, which
writes `build/formal/results.txt`.

The checks held by each list are given below. The case lists are
dv/tb/cases_large.txt and dv/tb/cases_small.txt for each landing, and
dv/tb/cases_large_full.txt and dv/tb/cases_small_full.txt for the rest
(doc/verification.rst, section 5.2). A case that leaves a per-landing
list moves to the full list of its build or to a named release target.

| Check | Per landing (`make ci`) | Release only |
|---|---|---|
| Lint, elaboration, testbench build | both builds | |
| Reference model self-test | once, with the small build | |
| Unit benches | small build | large build (`make test_full BUILD=large`) |
| Every operation at the smallest and largest N and limb count, every malformed class, slot loads, ordering and resets | both builds | rest of the size cross (`make test_full`) |
| Interrupts, barrier, ring_wrap_max, rejected commands beside other jobs, rotations by g other than 2N - 1 at N = 4,096 | | both builds (`make test_full`) |
| ring_wrap_min, ecc_single, reset_key_stream, soft_reset_key_stream, mal_class_ops, watchdog_expiry, barrier_both_busy, reset_write_back and soft_reset_write_back, for their cover points | small build | large build (`make test_full BUILD=large`) |
| Multiply cycle targets and lane-use floors | both builds | |
| Review-table cases | both builds at N = 4,096, small build at its largest size and with reordering | large build at its largest size and with reordering (`make test_full BUILD=large`) |
| 200-job stream with every operation and malformed class (stream_mix) | both builds | |
| Other 200-job streams (stream, stream_all) and query chains | | both builds (`make test_full`) |
| 2,000-job stream (stream2000) | | both builds (`make stream2000`) |
| Coverage of lines, branches and cover points | both builds, merged | |
| Mutant table | small build | |
| SymbiYosys proofs of the ring path, the scratchpad arbiter, the read-ID pool and the completion bounds (`make formal`, doc/verification.rst, section 6) | once, at small sizes | |
| Exhaustive Shenoy-Kumaresan sweep | | `make sksc_full` |

The per-landing run time is given below, read from the stage lines of
`.ci/run` on a clean clone of the merged tree. The large, small, formal
and mutant stages share one pool of eight jobs, each testbench build
compiles every generated C++ file on its own, and mutant copies are
built without coverage counters (doc/verification.rst, section 5.5).
The earlier runs shared the 8 cores with layout, gate-level and
synthesis jobs, so their wall-clock times are long and their CPU times
somewhat inflated. The last row was measured with nothing else running
on the machine, on a clone whose ccache was empty.

| Run | Wall-clock | CPU time | Aim | Measured by |
|---|---|---|---|---|
| Per-landing CI, earlier lists | 51.1 min | 151.5 CPU-min (large 89.0, small 45.7, mutants 16.7) | 60 CPU-min | `.ci/run` (stage lines) |
| Per-landing CI, lists before coverage | 52.6 min | 109.0 CPU-min (large 60.2, small 27.1, mutants 21.4, setup 0.3) | 60 CPU-min | `.ci/run` (stage lines) |
| Per-landing CI, coverage in every simulation, stages in series | 52.6 min | 181.3 CPU-min (large 76.5, small 66.2, mutants 37.2, formal 0.7, coverage 0.1, setup 0.6) | 30 min, 60 CPU-min | `.ci/run` (stage lines) |
| Per-landing CI, stages side by side, loaded machine | 69.0 min | 143.8 CPU-min (checks 143.2, of which large 58.2, small 59.8, mutants 24.2, formal 1.1, and coverage 0.1, setup 0.4) | 30 min, 60 CPU-min | `.ci/run` (stage lines) |
| Per-landing CI, present lists, nothing else running | 19.5 min | 141.5 CPU-min (checks 140.9, of which large 56.2, small 50.7, mutants 32.5, formal 1.6, and coverage 0.1, setup 0.5) | 30 min, 60 CPU-min | `.ci/run` (stage lines), commit 09b1c6e |

The last run passed all 201 checks with no known failure. Its testbench
builds took 1,737 CPU-s (large) and 531 CPU-s (small), and the longest
simulations were stream_mix at 242 CPU-s (large) and 300 CPU-s (small).
The wall-clock aim of 30 minutes is met on 8 cores, and the CPU-time aim
of 60 CPU-minutes is missed, which is listed in doc/known_issues.rst.

The cost of the coverage counters was measured on the small build,
from the checks of `make test BUILD=small PAR=3` and from single runs of
the same commands, on 8 cores that carried about 25 to 45 runnable jobs
of other work. Such load inflates CPU seconds as well, so the figures
below compare builds more reliably than they predict a quiet run.

| Check, small build | Without counters | All counters | Counters without the lane leaves | Measured by |
|---|---|---|---|---|
| Testbench build | 569 CPU-s | 879 CPU-s | 780 CPU-s | `make test BUILD=small` (tb_build), the first and last at two compile jobs |
| ctmul_n4096_l4, simulation | 16.6 CPU-s | 33.9 CPU-s | 24.9 CPU-s | the testbench run on one case folder |
| Unit benches, all 15 | | 875 CPU-s | | `make test BUILD=small` (unit_*) |
| Top-level cases, all 83 | | | 1,413 CPU-s | `make test BUILD=small` (top_*) |
| Coverage merge and report | | | 5 CPU-s | `make coverage` |

The lanes, arithmetic leaves and the LP-set decoder of bxm_cmd are
therefore counted from their unit benches only (doc/verification.rst,
section 5.4).

## Measured results

The figures below come from the simulation of the RTL with the AXI4
memory model at 200 cycles of read latency and up to 32 reads
outstanding. Synthesis and layout results follow in the next sections.
Only bxm_check, the lane leaves bxm_mulred, bxm_mmul_lane and
bxm_ksw_lane and five blocks of bxm_cmd have been placed and routed, and
no unit that places blocks has, so nothing here says that the design as
a whole closes at 400 MHz after placement and routing.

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
| The same multiply with reordered and interleaved responses and no backpressure, seeds 1, 2 and 3 | 683,320, 683,275 and 683,208 | 96.7% | 438,865, 438,825 and 438,845 | 97.7% | 750,000 and 500,000 cycles, lane use 75% | `make case C=ctmul_n16384_l8_reorder_seed1 BUILD=large` (and `_seed2`, `_seed3`), `make case C=ctmul_n8192_l4_reorder_seed1 BUILD=small` (and `_seed2`, `_seed3`) |
| Rotation by g = 2N - 1 | 401,825 | 97.9% | 163,944 | 98.5% | lane use 75% | `make case C=rotate_n16384_l8 BUILD=large`, `make case C=rotate_n8192_l4 BUILD=small` |
| Modulus drop | 68,492 | | 34,810 | | | `make case C=moddrop_n16384_l8 BUILD=large`, `make case C=moddrop_n8192_l4 BUILD=small` |

Without reordering and backpressure the memory model has a fixed
latency, so the multiply takes the same number of cycles for every
seed. Reordering and interleaving alone cost the large build about
2,700 cycles and the small build about 850, and both stay within their
targets. With reordering and 20% backpressure the large build misses its
multiply target by about 34,000 cycles, which stands with the other open
items in the known-issues list (doc/known_issues.rst). The six runs with
reordering only are in the full case lists, and their seed is part of
the case name.

The other figures are listed below. They were measured on the same
design.

| Figure | Large build | Small build | Target | Measured by |
|---|---|---|---|---|
| Lane use, back-to-back NTTs, full grant | 91.0% to 97.7% | 97.4% to 98.3% | 75% | `make unit T=ntt BUILD=large`, `make unit T=ntt BUILD=small` |
| Command rejected at its check (malformed command, unloaded slot, Galois element) in the 200-job stream, last fetch beat to completion, latency 20 to 400 cycles with reordering and 10% backpressure | 42 cycles at most (32 commands) | 35 cycles at most (32 commands) | 20,000 | `make case C=stream BUILD=large`, `make case C=stream BUILD=small` |
| Any malformed job of that stream, detection to completion | 914 cycles at most (86 bounds) | 875 cycles at most (86 bounds), commit 160c426 | 20,000 | same runs |
| AXI4 read rate inside a stream of 4 LPs with interleaved responses (ingest, key stream and both at once) | 1.00 beats per cycle | 1.00 | 1 | `make unit T=dma BUILD=large`, `make unit T=dma BUILD=small` |
| AXI4 read rate of one lone LP | 0.86 interleaved, 1.00 in order | 0.87 to 0.89 interleaved, 0.99 to 1.00 in order | | same runs |

The small-build figure for malformed jobs was measured again on commit
160c426 (`make case C=stream BUILD=small`), and the large-build figure
has not been measured since the earlier design.

Every listed top-level case that is not on the known-failure list is
bit-exact with the reference model, and every malformed class reports
its own status. After the scoreboard of bxm_cmd was changed to check
one LP per cycle and the slot-load fold of bxm_sksc gained its operand
register, the multiply took 680,643 cycles on the large build and
438,030 on the small one, seed 1 each, with lane use 96.7% and 97.7%
(same make targets as above). They are unchanged after the reduction
constants of the conversion lanes gained their register and the input
stage of bxm_bconv_io its constant selects, and again in the `.ci/run`
of commit 09b1c6e, after the control queue of bxm_cmd became
round-robin and the MAC lanes of bxm_bconv and bxm_sksc moved into
slice modules.

### Coverage

The coverage of the RTL is listed below, merged by `make coverage` in
the `.ci/run` of the merged tree (commit 09b1c6e) from the unit benches
and the per-landing cases of both builds, all of which passed, with the
six constant-function exclusions of dv/coverage_exclude.txt. Every unit
folder meets the goal of 90% of lines and 90% of branches, and every
cover point of the test plan was hit.

| Unit folder | Lines | Branches |
|---|---|---|
| auto | 138 of 140 (98.6%) | 183 of 185 (98.9%) |
| bconv | 379 of 382 (99.2%) | 460 of 466 (98.7%) |
| check | 313 of 313 (100%) | 388 of 388 (100%) |
| cmd | 1,237 of 1,247 (99.2%) | 1,464 of 1,480 (98.9%) |
| common | 205 of 205 (100%) | 243 of 243 (100%) |
| dma | 619 of 620 (99.8%) | 766 of 768 (99.7%) |
| include | 25 of 25 (100%) | 27 of 27 (100%) |
| ksw | 260 of 263 (98.9%) | 318 of 321 (99.1%) |
| mmul | 262 of 262 (100%) | 286 of 286 (100%) |
| ntt | 503 of 503 (100%) | 634 of 634 (100%) |
| regs | 379 of 380 (99.7%) | 458 of 462 (99.1%) |
| sksc | 263 of 264 (99.6%) | 323 of 324 (99.7%) |
| spad | 265 of 266 (99.6%) | 304 of 306 (99.3%) |
| All RTL | 4,848 of 4,870 (99.5%) | 5,854 of 5,890 (99.4%) |

## Arrays kept in flops

Every register array above 4,096 bits sits behind `bxm_ram_sp` or
`bxm_ram_tp` unless it is read in many places in the same cycle. The
arrays that stay in flops are listed below, with sizes at the large
build's parameters.

| Unit | Array | Bits | Reason |
|---|---|---|---|
| bxm_auto | network stages, `data_reg` of the two `bxm_auto_sign` slices and `upper_reg` and `lower_reg` of the four `bxm_auto_net` slices | 3 x 4,608 in all | every switch of the permutation network reads its pair of words in the same cycle |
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
of input and output delay. Before timing, high-fanout nets are buffered
as placement would buffer them, and wires are not estimated.

The lane modules (bxm_ntt_bfly, bxm_mmul_lane, bxm_bconv_lane,
bxm_ksw_lane and bxm_mulred) have no build parameter. They are
synthesized and timed first, once for both builds, in build/syn/leaves.
Each leaf then writes an OpenSTA timing model of its buffered netlist
(`write_timing_model`) and a footprint abstract, and every unit keeps
its lanes as black boxes and is timed against those models. A path into
a lane is timed to the lane's first register, with a setup time that
includes the lane's own logic, and a path out of a lane starts at its
last register, so every path that crosses a lane boundary is timed.
Paths inside a lane are timed in the leaf's own run. A unit's cell count
and area include one leaf netlist per lane. `SYN_LEAF_VIEW=netlist`
links one copy of each leaf netlist per lane instead, which fits the
machine only for the small build.

syn/report.py prints the cells, area, worst setup slack, run time and
peak memory of each unit, and every path group that meets by less than
300 ps, which is about what wire delay is expected to take after
placement. It fails on a missing or unreadable report or a failed step.
`make synth-all` runs both builds, and
`make synth BUILD=<b> SYN_UNITS=<unit>` reruns one unit with the leaves
already built.

The two views agree within a few tens of picoseconds. On the small
build, bxm_mmul meets by +825 ps against the models and by +820 ps with
the netlists linked, and bxm_ksw by +714 ps and +710 ps, with the same
cell counts. On the large build, bxm_mmul meets by +783 ps against the
models and by +812 ps with the netlists linked, and bxm_ksw by +739 ps
and +735 ps. The timing step of the large bxm_ksw took 0.4 GB against
the models and 8 GB with the netlists linked.

The results are listed below. A leaf's worst path starts at its modulus
or accumulate input, which inside a unit comes from a register.

| Unit | Small cells | Small area (um2) | Small slack (ps) | Large cells | Large area (um2) | Large slack (ps) | Worst path (small build) |
|---|---|---|---|---|---|---|---|
| bxm_ntt_bfly (leaf) | 27,383 | 3,497 | +432 | same | same | same | `p` to `u_post_add.out_r` |
| bxm_mmul_lane (leaf) | 25,377 | 3,187 | +489 | same | same | same | `p` to `u_barrett.out_r` |
| bxm_bconv_lane (leaf) | 25,433 | 3,195 | +670 | same | same | same | `acc_first` to `acc_lo_reg` |
| bxm_ksw_lane (leaf) | 26,035 | 3,251 | +512 | same | same | same | `q` to `u_centre.out_r` |
| bxm_mulred (leaf) | 24,292 | 2,980 | +353 | same | same | same | `p` to `u_barrett.out_r` |
| bxm_regs | 34,576 | 93,376 | +1,339 | 37,261 | 93,953 | +1,401 | `err_count_code` to `err_reg` |
| bxm_cmd | 157,578 | 19,285 | +601 | 157,539 | 19,392 | +538 | `ring_size_log2` to `u_fetch.f_req_addr` |
| bxm_dma | 189,267 | 37,432 | +1,044 | 152,178 | 87,617 | +1,036 | `kill_job` to `g_split.u_split.beats_reg` |
| bxm_check | 15,099 | 2,221 | +1,469 | 19,561 | 2,887 | +1,450 | `chk_start_valid` to `g_job.u_job.bytes_reg` |
| bxm_spad | 57,684 | 1,308,632 | +1,134 | 250,073 | 5,236,015 | +1,111 | `req_valid` to `req_ready` |
| bxm_ntt | 1,054,153 | 139,187 | +684 | 3,628,792 | 471,812 | +411 | `u_compute.lane_p_reg` into the twiddle lanes |
| bxm_mmul | 421,589 | 57,504 | +825 | 1,677,024 | 222,515 | +783 | `p_reg` into a lane's `p` |
| bxm_bconv | 1,046,109 | 155,667 | +961 | 2,072,006 | 303,344 | +960 | `pipe_reg` into a lane's `acc_first` |
| bxm_sksc | 1,066,836 | 162,585 | +751 | 2,079,352 | 326,125 | +751 | `u_const.fold_mu_reg` into the `mu` of `u_const.u_fold` |
| bxm_ksw | 429,962 | 61,355 | +714 | 1,700,472 | 232,753 | +739 | `join_reg` into a lane |
| bxm_auto | 86,749 | 16,018 | +1,351 | 185,634 | 32,170 | +1,160 | `p_reg` to `g_level.level_in` |

Every unit that was timed meets the clock. The leaf rows and the
bxm_mmul, bxm_bconv, bxm_sksc and bxm_ksw rows were measured on the
present design by `make synth BUILD=small` and
`make synth BUILD=large`, with `SYN_UNITS` set to one unit per run.
The bxm_spad and bxm_regs rows were measured again with the scratchpad
error log, by `make synth BUILD=small SYN_UNITS="spad regs"`,
`make synth BUILD=large SYN_UNITS=spad` and
`make synth BUILD=large SYN_UNITS=regs`, and their worst paths are those
of the earlier design. The other rows come from earlier runs of
`make synth` and were not repeated. The bxm_dma rows predate the
reorder buffers of the fetch and slot-load clients in register-file
macros and the CRC shift sized by LOGN_MAX and LMAX, and were not
measured again on the small and large builds. The bxm_dma and bxm_cmd rows come
from `make synth SYN_UNITS="regs dma"` and `SYN_UNITS=cmd` on their own,
and the large bxm_check and bxm_auto rows from the flat flow before the
lane leaves and the shared RAM-wrapper include were added. These units
hold no lane, so the leaf models do not change their timing, and the
include leaves every macro choice unchanged. The bxm_ntt row was
measured on the present design by `make synth BUILD=small SYN_UNITS=ntt`,
and 130,221 of its cells are its own (36 of them RAM macros). The
reduced bxm_ntt has 1,054,028 cells and 139,219 um2 and meets by
+651 ps (`make synth BUILD=reduced SYN_UNITS=ntt`), its worst path
running from `rd_data` into the buffer macros. The large bxm_ntt was
synthesized and timed against the leaf models by
`make synth BUILD=large SYN_UNITS="ntt_bfly mulred ntt"` in 14.7 minutes
at a peak of 1.5 GB, and its worst path also runs from `rd_data` into
the buffer macros (+410.5 ps). Its 3,628,792 cells include the 64
bxm_ntt_bfly and 68 bxm_mulred leaves at their leaf counts, which leaves
about 224,000 of its own.

The input stage of bxm_bconv and bxm_sksc (bxm_bconv_io) used to pick
each MAC lane's residue from the read row with a part-select indexed by
a register. Yosys built a shifter across the whole row for every lane,
which grew with the square of the lane count and took the large build of
both units past the machine's memory (8.7 GB when the run was ended).
The pieces, parts and lanes are now picked with constant part-selects
and compares. Synthesis of the small bxm_bconv then fell from 3.4 GB to
0.8 GB, and the large bxm_bconv and bxm_sksc took 1.4 GB in Yosys and
2.5 GB in timing. The 4,608-bit matrices that stay in flops were not
the cause, because each unit reads them through one select per cycle.

bxm_ntt used to route operands and results through crossbars in
bxm_ntt_lanes, which grew with the square of the lane count, and kept
its batch buffer in 32 one-port RAMs of four rows. Those RAMs stayed in
flops in the small build and would take 288 fakeram7_64x256 macros in
the large one. Every stage reads the pair (k, k + E/2) and writes the
pair (2k, 2k + 1), so the lanes now use fixed wiring with a three-way
select per lane, the twiddle lanes pick their base-table entry by
stage, and the buffer is four register files of 32 words, tiled from
36 fakeregfile_64x64 macros in the small build and 204
fakeregfile_32x46 in the large one (doc/units.rst, section 2.1). The
unit benches of both builds give the same cycle counts and lane use as
the design before the change (`make unit T=ntt BUILD=small` and
`BUILD=large`).

Each MAC lane of bxm_bconv and bxm_sksc registers the reduction modulus
and mu that the constant tables broadcast across the lane array, and the
units select both one pipeline stage earlier. The broadcast used to run
from the table select straight into every lane's last Barrett stage and
met by +29 ps in bxm_sksc and +290 ps in bxm_bconv on the small build.
No path of either unit now meets by less than 300 ps, and the multiply
takes the same number of cycles.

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
maximum and 50 ps minimum, outputs 500 ps and 0 ps). A unit that
places blocks takes those delays from a virtual clock with its own
clock insertion delay (Hierarchical layout below). The false path on
rst holds through synthesis, floorplan and placement only, where the
reset is still one unbuffered net. From clock tree synthesis on,
syn/reset_timed.tcl removes it, so the buffered reset tree is timed
like any other input. Hold repair is left to the flow. `make pnr-all`
runs the list in PNR_RUNS one after another.

A run passes when every signal net of two or more pins has wires, the
detailed router reports no DRC violation, and the worst setup and hold
slack are 0 ps or more at both corners. syn/layout_report.py reads the
summary that syn/layout_summary.tcl writes after the final report, the
router's metrics and the /usr/bin/time record of the run. It fails the
run on a missing file or section, a line it cannot parse, a flow exit
status other than 0, or a run ended by the kernel's out-of-memory
killer or the memory limit.

### Hierarchical layout

A unit that is too large to lay out whole is split into blocks. The
submodules named in its `LAYOUT_BLOCKS_<unit>` line of syn/config.mk
(module names without the bxm_ prefix) are laid out first, each by its
own `make pnr UNIT=<block> BUILD=reduced` in build/pnr/reduced_<block>.
Each block run also writes a LEF abstract and a Liberty model per
corner. The unit's run keeps the blocks as black boxes in synthesis and
places them as hard macros from those views, so only its own logic is
placed and routed. A block may name blocks of its own in the same way.
The lane leaves (LAYOUT_LEAVES) are blocks too, but they have no build
parameter and are laid out at full size in build/pnr/full_<leaf>.

A block other than a leaf is laid out with the parameters that its
instances have in the unit at that build. syn/block_params.py
elaborates the unit with slang and reads them from the instances, and
the run stops if two instances differ, because one macro serves every
instance. A layout run of a submodule that no list names also stops,
so that nothing is laid out at its RTL defaults.

A block is floorplanned at CORE_UTILIZATION 35 unless its ports need
longer edges. The pin placer keeps two tracks between pins on M4 and
M5, so a block with many ports and few cells can have more pins than
its edges hold (PPL-0024). syn/block_floorplan.tcl runs before the
floorplan of every block other than a leaf and lowers the utilization
until the die edges have 1.25 pin slots per port, which is about the
share with which bxm_cmd_fetch routed (1,352 pins on 1,684 slots).

The power grids are nested as listed below. A block keeps its signals
at or below its top strap layer, so the parent's straps above it reach
its supply pins. Each macro is joined from the strap layer just above
its highest supply pin, which is M4 for the RAM macros.

| Run | Grid | Top strap and supply pin layer | Highest signal layer |
|---|---|---|---|
| Lane leaf | platform block grid (BLOCK_grid_strategy.tcl) | M5 | M5 |
| Block | syn/pdn.tcl | M5 | M5 |
| Block that places blocks | syn/pdn.tcl | M6 | M6 |
| Unit that places blocks | syn/pdn.tcl | M6 | M7 |
| Unit whose blocks place blocks | syn/pdn.tcl | M7 | M7 |

The flow does not check that every macro's supply pins are joined, so
the grid of each parent must be inspected in its first run. The
floorplan of the bxm_dma_pool block (the flow's `floorplan` target on the
folder of `make synth-blocks UNIT=dma BUILD=reduced`) joined each of its
20 register-file macros to the M5 straps with 88 to 132 vias per supply
net. The parents bxm_mmul and bxm_ksw have been floorplanned and placed
with their lane leaves as macros, and bxm_mmul has been taken through
clock tree synthesis into global routing (Runs below). No parent of a
split unit has, because a parent needs the LEF abstracts of its blocks.

A parent's die is about 630 um on a side, so its clock tree is long.
Its clock pin is fixed at the middle of the bottom edge by
syn/clock_pin.tcl before pin placement, and clock tree synthesis
clusters the lane and RAM macros eight at a time (CTS_ARGS). The ports
of a parent meet other units' registers, which a chip-level tree
reaches at about the same insertion delay as the parent's own flops.
syn/bxm.sdc therefore gives the port delays of a parent against clk_io,
a virtual clock with that insertion delay as its source latency
(PORT_CLOCK_LATENCY in syn/config.mk). The values are 1,020 ps for
bxm_mmul and 1,070 ps for bxm_ksw, the median slow-corner clock arrival
at their flops (Runs below). Until the tree is built, clk carries the
same latency as an ideal estimate. The input and output delays are
unchanged, so setup at the ports still leaves a fifth of the cycle to
the far side. One latency serves both corners, while the tree is about
a quarter shorter at the fast corner, so the fast-corner hold check of
a parent's input is optimistic by about 250 ps and that of an output
pessimistic by as much. Leaf and block runs keep their port delays on
clk.

`make synth-blocks UNIT=<unit> BUILD=reduced` runs the flow's synthesis
step as `make pnr` would, for each block of the unit and then for the
unit with its blocks as black boxes, in build/syn/blocks.
syn/block_report.py prints the standard cells and RAM macros of each
and fails on a missing report, a failed step or more than BLOCK_CELLS
(40,000) standard cells.

### Runs

The runs are listed below. Each was started with `make pnr` under a
memory limit of 7 to 12 GiB with NUM_CORES=5 (the first three rows) or
NUM_CORES=4 (the rest, two runs at a time), on a machine shared with
other synthesis and simulation jobs, so the wall times are long for the
cell counts. Cells are the standard cells of the final netlist without fill
and tap cells, and slack is in picoseconds.

| Unit | Size | Cells | Die area (um2) | Utilization | WC setup | WC hold | BC setup | BC hold | DRC | Hold buffers | Wall time | Peak memory | Result | Commit | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| bxm_mulred (leaf) | full | 24,155 | 7,800 | 40.4% | +392.4 | +57.4 | +1,281.1 | +40.5 | 0 | 414 | 91.0 min | 7.5 GB | pass | 48c3ca7 | `make pnr UNIT=mulred` |
| bxm_check | small | 15,099 after synthesis | | | | | | | | 2,592 | 63 min | 5.5 GB | failed in detailed routing, machine out of memory | c4a7a2b | `make pnr UNIT=check BUILD=small` |
| bxm_check | small | 17,779 | 5,855 | 45.2% | +1,123.6 | +39.9 | +1,613.1 | +28.8 | 0 | 2,592 | 45.0 min | 6.5 GB | pass | 16cd543 | `make pnr UNIT=check BUILD=small` |
| bxm_mmul_lane (leaf) | full | 25,619 | 8,328 | 40.8% | +407.6 | +57.1 | +1,285.3 | +25.1 | 0 | 737 | 120.0 min | 7.7 GB | pass | 7ba8cfa | `make pnr UNIT=mmul_lane` |
| bxm_ksw_lane (leaf) | full | 26,035 after synthesis | | | | | | | | | 50.3 min | 6.1 GB | failed in detailed routing, machine out of memory | 7ba8cfa | `make pnr UNIT=ksw_lane` |
| bxm_ksw_lane (leaf) | full | 26,802 | 8,492 | 41.2% | +391.0 | +45.2 | +1,281.9 | +27.3 | 0 | 1,118 | 86.5 min | 7.9 GB | pass | 7ba8cfa | `make pnr UNIT=ksw_lane` |
| bxm_bconv_lane (leaf) | full | 25,433 after synthesis | | | | | | | | | 47.5 min | 4.4 GB | failed in detailed routing, machine out of memory | 7ba8cfa | `make pnr UNIT=bconv_lane` |
| bxm_mmul | reduced | 15,573 after synthesis, 16 bxm_mmul_lane macros | | | | | | | | | 5.4 min | 0.5 GB | failed in floorplan, power grid blocked at the lane macros | 7ba8cfa | `make pnr UNIT=mmul BUILD=reduced` |
| bxm_mmul_lane (leaf, block grid) | full | | | | | | | | | | 55.8 min | 8.6 GB | failed in detailed routing, machine out of memory | 85ef3b5 | `make pnr UNIT=mmul_lane` |
| bxm_ksw_lane (leaf, block grid) | full | 27,093 | 9,678 | 36.4% | +357.2 | +56.4 | +1,255.9 | +26.1 | 0 | 1,418 | 69.1 min | 8.2 GB | pass | 85ef3b5 | `make pnr UNIT=ksw_lane` |
| bxm_mmul_lane (leaf, block grid) | full | 25,624 | 9,490 | 35.7% | +398.3 | +57.1 | +1,274.5 | +26.7 | 0 | 745 | 51.3 min | 8.4 GB | pass | 85ef3b5 | `make pnr UNIT=mmul_lane` |
| bxm_ksw | reduced | 13,463 after synthesis, 16 bxm_ksw_lane macros | | | | | | | | | 4.5 min | 0.4 GB | failed in floorplan, ring of the grid for blocks outside the die (PDN-0351) | 85ef3b5 | `make pnr UNIT=ksw BUILD=reduced` |
| bxm_ksw | reduced | 13,463 after synthesis | | | | | | | | | | | stopped in placement, the platform's grid for blocks leaves the M4 supply pins of the RAM macros unjoined | 5d705b9 | `make pnr UNIT=ksw BUILD=reduced` |
| bxm_ksw | reduced | 13,463 after synthesis | | | | | | | | | 28.4 min | 2.8 GB | failed in detailed placement, 13 cells in the 4 um channels between lane macros (DPL-0036) | da7227b | `make pnr UNIT=ksw BUILD=reduced` |
| bxm_mmul | reduced | 15,573 after synthesis | | | | | | | | | | | stopped in global placement, the same 4 um channels between lane macros | da7227b | `make pnr UNIT=mmul BUILD=reduced` |
| bxm_mmul | reduced | 15,573 after synthesis | | | | | | | | 12,534 | 21.9 min | 2.6 GB | failed in clock tree synthesis, hold repair reached its buffer limit at -1,378 ps (RSZ-0060) | 9bdb5e5 | `make pnr UNIT=mmul BUILD=reduced` |
| bxm_ksw | reduced | 13,463 after synthesis | | | | | | | | 12,926 | 30.4 min | 2.7 GB | failed in clock tree synthesis, hold repair reached its buffer limit at -1,570 ps (RSZ-0060) | 9bdb5e5 | `make pnr UNIT=ksw BUILD=reduced` |
| bxm_mmul | reduced | 15,573 after synthesis | | | | | | | | | 26.5 min | 2.7 GB | stopped by hand in clock tree synthesis, setup repair at -220 ps from `p_reg` to the lane inputs | c84f7c2 | `make pnr UNIT=mmul BUILD=reduced` |
| bxm_mmul | reduced | 15,573 after synthesis | | | | | | | | 1,915 | 74.6 min | 5.3 GB | stopped by hand in global routing to end the working session, setup repair at -114 ps into the lane inputs | c84f7c2 | `make pnr UNIT=mmul BUILD=reduced` |
| bxm_cmd_reject (block of bxm_cmd) | reduced | 3,113 | 1,242 | 37.5% | +1,272.6 | +10.8 | +1,500.0 | +25.8 | 0 | 217 | 10.6 min | 2.2 GB | pass | d2a99a6 | `make pnr UNIT=cmd_reject BUILD=reduced` |
| bxm_cmd_fetch (block of bxm_cmd) | reduced | 5,967 | 1,760 | 45.6% | +789.9 | +13.2 | +1,434.7 | +28.1 | 0 | 977 | 21.8 min | 3.5 GB | pass | d2a99a6 | `make pnr UNIT=cmd_fetch BUILD=reduced` |
| bxm_cmd_ctl (block of bxm_cmd) | reduced | 4,238 after synthesis | 1,551 | | | | | | | | 2.4 min | 0.3 GB | failed in pin placement, 2,634 pins on 1,580 slots (PPL-0024) | d2a99a6 | `make pnr UNIT=cmd_ctl BUILD=reduced` |
| bxm_cmd_ctl (block of bxm_cmd) | reduced | 4,238 after synthesis | | | | | | | | | | | failed in floorplan, syn/block_floorplan.tcl read IO_PLACER_H, which that step does not keep | 6f8796f | `make pnr UNIT=cmd_ctl BUILD=reduced` |
| bxm_cmd_ctl (block of bxm_cmd) | reduced | 6,630 | 6,495 | 11.0% | +900.4 | +10.3 | +1,308.4 | +19.7 | 0 | 55 | 28.0 min | 4.9 GB | pass | 46b2d5a | `make pnr UNIT=cmd_ctl BUILD=reduced` |
| bxm_cmd_dispatch (block of bxm_cmd) | reduced | 7,668 | 2,280 | 42.3% | +957.8 | +10.4 | +1,431.3 | +20.4 | 0 | 774 | 25.3 min | 4.3 GB | pass | 46b2d5a | `make pnr UNIT=cmd_dispatch BUILD=reduced` |
| bxm_cmd_prog (block of bxm_cmd) | reduced | 9,049 | 3,188 | 35.4% | +668.9 | +40.2 | +1,114.2 | +35.0 | 0 | 3 | 36.7 min | 3.9 GB | pass | 46b2d5a | `make pnr UNIT=cmd_prog BUILD=reduced` |
| bxm_auto_net (block of bxm_auto) | reduced | 10,728 after synthesis | | | | | | | | | | | failed in clock tree synthesis, syn/reset_timed.tcl found no rst port (STA-0447) | b939542 | `make pnr UNIT=auto_net BUILD=reduced` |
| bxm_auto_net (block of bxm_auto) | reduced | 10,728 after synthesis | | | | | | | | 2,247 | 13.8 min | 0.6 GB | failed in clock tree synthesis, hold repair reached its buffer limit at -70.6 ps (RSZ-0060) | 6c0f3c5 | `make pnr UNIT=auto_net BUILD=reduced` |
| bxm_auto_sign (block of bxm_auto) | reduced | 13,906 after synthesis | | | | | | | | 3,300 | 10.6 min | 0.6 GB | failed in clock tree synthesis, hold repair reached its buffer limit at -98.7 ps (RSZ-0060) | 6c0f3c5 | `make pnr UNIT=auto_sign BUILD=reduced` |
| bxm_cmd_sb (block of bxm_cmd) | reduced | 19,186 after synthesis | | 35% at floorplan | | | | | | 2,245 | 61 min | not recorded | stopped by hand in detailed routing, 784 violations after the second optimization pass | 6e52002 | `make pnr UNIT=cmd_sb BUILD=reduced` |

The first bxm_check run, the first runs of bxm_ksw_lane and
bxm_bconv_lane and the first block-grid run of bxm_mmul_lane were ended
in detailed routing by the kernel's out-of-memory killer when the
machine as a whole ran out of memory, at 5.5, 6.1, 4.4 and 8.6 GB. They
are failed runs. The reruns of bxm_check, bxm_ksw_lane and
bxm_mmul_lane passed, and bxm_bconv_lane was not run again.

bxm_mmul at the reduced size, with its 16 lanes placed as macros from
the first bxm_mmul_lane run, stopped in floorplanning at the power grid
(PDN-0006), because that leaf run had its supply pins on M6 and routed
signals up to M7. The leaves were therefore laid out again on the
platform's block grid (supply pins on M5, signals at M5 and below), and
bxm_mmul_lane and bxm_ksw_lane passed that way (the rows marked block
grid). Their abstracts have obstructions on M1 to M5 only.

The reduced bxm_ksw and bxm_mmul with those lanes as macros then ran
into four faults of the parent setup, each fixed in syn/config.mk or
syn/pdn.tcl before the next run. The ring of a parent's grid sits
outside its core and did not fit in the default margin (PDN-0351), so
a parent's core is now 2 um inside its die. The platform's grid for
blocks joins every macro from M6 to M5, which leaves the M4 supply pins
of the RAM macros unjoined, so syn/pdn.tcl now joins each macro from
the strap layer above its own supply pins, and that run was stopped by
hand. With the flat macro halo of 2 um the macro placer left 4 um
channels between lane macros, whose rows the grid's halo removes, and
13 cells placed in them could not be legalized (DPL-0036), so blocks
are now 20 um apart. In the last runs the power grid step built a
macro grid for each of the 16 lanes (M5 to M6) and each of the 18 and
21 RAM macros (M4 to M5) without an error, and placement passed, but
clock tree synthesis failed on both units. The clock tree across the
parent's die (633 um on a side) reaches the RAM macros and flops 0.75
to 1.6 ns after the clock port, while the inputs were constrained at
50 ps of minimum delay from the port's clock, so the paths from the
input ports to the RAM write data and the staging registers had hold
slack of -1,378 ps (bxm_mmul) and -1,570 ps (bxm_ksw), and hold repair
stopped at its buffer limit (RSZ-0060).

The trees of those runs were rebuilt on the placed databases by clock
tree synthesis in openroad, outside `make pnr`, with the flow's
settings and placement parasitics. The figures below are clock arrivals
at the slow corner. The pin placer had put clk at a corner of the die,
so the tree took about 550 ps to reach its root buffer. The macro clock
net, clustered four macros at a time over up to 195 um, reached the
lane macros between 990 and 1,670 ps and the RAM macros between 1,050
and 1,400 ps, against 1,190 to 1,540 ps at the flops. A buffer every 40
um and level balancing changed these by less than 35 ps, because the
delay is in the distance from the port. With clk at the middle of the
bottom edge every arrival fell by about 210 ps, and with the macros
clustered eight at a time over up to 400 um the lanes took 790 to 1,180
ps and the RAM macros 930 to 1,130 ps. The median at the flops was then
1,020 ps in bxm_mmul and 1,070 ps in bxm_ksw. The lane Liberty models
add a clock tree path of 159 to 203 ps inside each lane.

A tree of about a nanosecond is what this die gets, so the port
constraints of a parent were changed instead (Hierarchical layout
above).

With the new tree, the placed database of the first bxm_mmul run with
the change had a worst hold slack of -247 ps before repair, on 128
endpoints at the slow corner and 274 at the fast corner. The database
of the failed bxm_ksw run, with the port latency at 1,000 ps, had -325
ps on 599 and 1,590 endpoints and setup paths of -275 ps into the
lanes. Its flops reached up to 1,490 ps. The first bxm_mmul run with
the change placed the path
from `p_reg` through its decrement `p_minus_one` and the `y_word`
multiplexers to the `in_y` inputs of the lane macros at -566 ps of
setup slack (-68 ps in the run before), and setup repair in clock tree
synthesis had brought it to -220 ps when the run was stopped by hand to
examine that path. The default macro clustering gave -561 ps on the
same placement, so the second run kept the settings.

The second run repaired hold in clock tree synthesis with 1,915
buffers, where the run at 9bdb5e5 had stopped at 12,534, and ended
that step at +0.1 ps of hold slack over both corners. It left 26 setup
endpoints at the lane inputs with -216 ps. After global routing, setup
repair had 148 endpoints at -114 ps when the run was stopped by hand
to end the working session, so detailed routing and the final report
were not reached. The failing paths run from `p_reg` to the `p` and
`in_y` inputs of lanes across the die, the latter through the
decrement. They are internal to bxm_mmul and do not depend on the port
constraints. A register for `p_minus_one` would take the decrement out
of them and a smaller die would shorten their wires, but neither was
tried. bxm_ksw was not run again.

The blocks of bxm_cmd were laid out next at the reduced size, smallest
first, each on syn/pdn.tcl with its top straps and supply pins on M5.
bxm_cmd_reject, bxm_cmd_fetch, bxm_cmd_ctl, bxm_cmd_dispatch and
bxm_cmd_prog passed, and each run wrote the LEF abstract and the WC and BC Liberty models
that the bxm_cmd parent needs. In every one of those abstracts the
supply pins are on M5 and the metal obstructions on M1 to M5 only, and
no routed DEF has a signal wire above M5. The first run of
bxm_cmd_ctl, whose 4,238 cells after synthesis have 2,634 ports,
stopped in pin placement on a 39 um die (PPL-0024), so
syn/block_floorplan.tcl was added (Hierarchical layout above). Its
first version read the pin layers from IO_PLACER_H and IO_PLACER_V,
which the floorplan step does not keep, and that run stopped in the
floorplan. syn/config.mk now passes them in BLOCK_PIN_LAYERS.
bxm_cmd_ctl then passed on an 81 um die, started at 7.9% utilization
and finished at 11.0%. The flow puts a buffer on every port, and those
port buffers make up most of the cells that its layout adds.
bxm_cmd_dispatch (1,385 ports) and bxm_cmd_prog (596) kept the 35%
utilization.

The two slice blocks of bxm_auto have no reset port, and the first
bxm_auto_net run stopped at clock tree synthesis when
syn/reset_timed.tcl found no rst to drop its false path from. The
exception is now set and dropped only where the port exists. Both
slices then failed in clock tree synthesis at the hold repair buffer
limit (RSZ-0060), bxm_auto_net with -93.0 ps on 802 endpoints before
repair and -70.6 ps after 2,247 buffers, bxm_auto_sign with -123.6 ps
on 1,152 endpoints and -98.7 ps after 3,300 buffers. Almost every input
of these slices goes straight to a register (`level_in` of the
butterfly levels, `data_reg` of the sign step), so each bit needs its
own hold delay. The deficit is the block's own clock insertion against
the 50 ps minimum input delay, the same effect as in the parents, and
the block runs do not yet model the earlier clock that a parent gives
a block's clock pin.

bxm_cmd_sb (19,186 cells after synthesis) closed hold in clock tree
synthesis with 2,245 buffers, and its detailed routing went from 5,835
violations after the first pass to 784 after the second optimization
pass, when the run was stopped by hand after 61 minutes to end the
working session.

bxm_ntt_bfly, bxm_bconv_lane, bxm_mulred on the block grid, bxm_regs,
the blocks of bxm_dma, bxm_bconv, bxm_sksc, bxm_ntt and bxm_spad, and
every parent other than bxm_mmul and bxm_ksw have not been laid out.

Most hold buffers sit on input registers. The 50 ps minimum input delay
is measured from the clock at the port, while the capturing flops see
the clock later through the clock tree, so the flow buffers those
inputs. In bxm_check the worst hold slack before repair was -174.6 ps, at
`r0_data_reg`, which registers `ing_data`. bxm_mulred needed 414.

### Units and sizes

A unit of fewer than about 40,000 cells is laid out whole from the small
build. A larger unit is laid out at the reduced size (`BUILD=reduced`,
PARAMS_reduced in syn/config.mk: LANES=16, AXI_DW=256, LOGN_MAX=12,
LMAX=2, MAC_LANES=8, SPAD_DEPTH=12288, CMD_LPS=32, UOP_DEPTH=2,
UOP_TRACK=2), which changes only sizes. A unit whose own logic stays
above the limit there is split into blocks (Hierarchical layout above),
and a unit that holds lanes places them as blocks, so only its own
logic counts against the limit. The table below gives the plan for each
unit that is laid out whole or places only lanes, with its own cell
count after the flow's synthesis.

| Unit | Own cells | Other instances | Size | Layout | Result |
|---|---|---|---|---|---|
| bxm_check | 15,099 | | small | whole | see the runs above |
| bxm_regs | 34,407 | | small | whole | not started |
| bxm_ntt_bfly, bxm_mmul_lane, bxm_bconv_lane, bxm_ksw_lane, bxm_mulred | 24,292 to 27,383 | | full | whole, block grid | bxm_mmul_lane and bxm_ksw_lane passed on the block grid, bxm_mulred passed on the flat grid only, bxm_bconv_lane and bxm_ntt_bfly not laid out |
| bxm_mmul | 15,539 | 16 bxm_mmul_lane, 18 RAM macros | reduced | lanes as macros | hold closed with the port clock, setup -114 ps into the lanes when stopped in global routing |
| bxm_ksw | 13,426 | 16 bxm_ksw_lane, 21 RAM macros | reduced | lanes as macros | failed in clock tree synthesis (hold at the input ports), not run with the port clock |

The counts of bxm_check, bxm_regs and the leaves are those of
`make synth BUILD=small` in the Synthesis section. The reduced counts
were measured by the synthesis step of
`make synth BUILD=reduced SYN_UNITS=<unit>` (the flow's Yosys run with
the lanes as black boxes), without its timing step.

The units that are split into blocks are listed below. Own cells are
the standard cells that a block or a parent keeps after the flow's
synthesis at the reduced size, without its blocks and RAM macros, and a
block's count is that of one instance. Every row was measured by
`make synth-blocks UNIT=<unit> BUILD=reduced`, which took at most
2.1 minutes and 0.4 GB per run.

| Unit | Run | Instances | Own cells | RAM macros | Layout |
|---|---|---|---|---|---|
| bxm_cmd | bxm_cmd (parent) | 1 | 32,249 | 0 | not run |
| bxm_cmd | bxm_cmd_sb | 1 | 19,186 | 0 | stopped in detailed routing |
| bxm_cmd | bxm_cmd_prog | 1 | 9,198 | 0 | passed |
| bxm_cmd | bxm_cmd_dispatch | 1 | 5,788 | 0 | passed |
| bxm_cmd | bxm_cmd_ctl | 1 | 4,658 | 0 | passed |
| bxm_cmd | bxm_cmd_fetch | 1 | 3,893 | 0 | passed |
| bxm_cmd | bxm_cmd_reject | 1 | 2,857 | 0 | passed |
| bxm_dma | bxm_dma (parent) | 1 | 25,117 | 12 | not run |
| bxm_dma | bxm_dma_ingest | 1 | 27,789 | 0 | not run |
| bxm_dma | bxm_dma_wr | 1 | 18,055 | 3 | not run |
| bxm_dma | bxm_dma_pool | 1 | 18,228 | 20 | not run |
| bxm_auto | bxm_auto (parent) | 1 | 17,681 | 51 | not run |
| bxm_auto | bxm_auto_sign | 2 | 13,906 | 0 | failed in clock tree synthesis (hold) |
| bxm_auto | bxm_auto_net | 4 | 10,728 | 0 | failed in clock tree synthesis (hold) |
| bxm_spad | bxm_spad (parent) | 1 | 31,314 | 0 | not run |
| bxm_spad | bxm_spad_arb | 1 | 9,076 | 0 | not run |
| bxm_spad | bxm_ram_sp | 16 | 369 | 12 | not run |
| bxm_bconv | bxm_bconv (parent) | 1 | 18,386 | 28 | not run |
| bxm_bconv | bxm_bconv_slice | 8 | 6,215 | 0 | not run |
| bxm_sksc | bxm_sksc (parent) | 1 | 11,379 | 33 | not run |
| bxm_sksc | bxm_sksc_const | 1 | 30,913 | 0 | not run |
| bxm_sksc | bxm_sksc_slice | 8 | 5,604 | 0 | not run |
| bxm_ntt | bxm_ntt (parent) | 1 | 25,001 | 36 | not run |
| bxm_ntt | bxm_ntt_table | 2 | 35,300 | 0 | not run |
| bxm_ntt | bxm_ntt_compute | 1 | 21,378 | 0 | not run |
| bxm_ntt | bxm_ntt_port | 1 | 15,257 | 0 | not run |

Synthesized flat before the split, the reduced units had 66,296
(bxm_cmd), 84,893 (bxm_dma) and 86,674 (bxm_auto) cells. Split, they
have 77,829, 89,189 and 88,405, because a block keeps the logic that
its parent's constant inputs and unread outputs would have removed. The
fetch and reject stages of bxm_cmd are blocks only to keep the parent
well under the limit (38,290 cells without them), because layout adds
buffers and hold cells to the parent's own logic. The two job controllers
(bxm_cmd_job) stay in the bxm_cmd parent, because their JOB parameters
differ and one macro cannot serve both. The ingest block of bxm_dma
includes its row queue, which stays in flops at the reduced size.

bxm_auto used to be one module. Its stage 1 registers and sign step are
now two position slices (bxm_auto_sign, 32 positions each at the small
and reduced sizes) and its stage 2 and 3 registers with the butterfly
levels four bit slices (bxm_auto_net, 9 bits of every position), so one
block serves every slice of a kind. The cycle counts of
`make unit T=auto` are unchanged in all 12 cases of the small build
and all 18 of the large one, the
small-build cases rotate_n4096_l1 and rotate_n8192_l4 pass (`make case`),
and `make lint` and `make elab` pass on all three builds.

bxm_spad keeps its pipeline, lane rotation and SECDED and places its
arbiter and its 16 banks, one bxm_ram_sp block of 12 RAM macros serving
every bank. Whole, it holds 47,321 cells beside 192 RAM macros (about
0.65 mm2), which the runs above (about 7.5 GB at 25,000 cells and 18 GB
at 60,000) put at about 14 GB. bxm_ntt keeps its constants and
batch buffer and places its two twiddle tables, its compute stage and
its port. bxm_ntt_table places two bxm_mulred leaves and bxm_ntt_compute
its 16 bxm_ntt_bfly and 16 bxm_mulred. bxm_sksc_const places the fold
multiplier (bxm_mulred). Split, the reduced units have 46,294
(bxm_spad), 68,106 (bxm_bconv), 87,124 (bxm_sksc) and 132,236 (bxm_ntt)
cells, against 47,321, 69,711, 85,988 and 129,901 flat.

Each MAC lane of bxm_bconv and bxm_sksc now sits in a slice module
(bxm_bconv_slice, bxm_sksc_slice) with its bxm_bconv_lane, its own
overflow, z, v or gamma registers and its operand select, so one block
serves every lane. Those registers used to stay in the parent and made
up most of its own cells. The cycle counts
of `make unit T=bconv` and `make unit T=sksc` on the small build are
unchanged, and the small-build cases ctmul_n4096_l4, ctmul_n8192_l4,
moddrop_n4096_l2, moddrop_n8192_l4, ptmul_n4096_l1, ptmul_n8192_l4,
two_in_flight, c1_reused_result and stream_mix pass (`make case`). The base-conversion
matrix stays in flops, in bxm_bconv_const inside the bxm_bconv parent
and in the bxm_sksc_const block, and the parent selects one entry per
cycle into the operand register that feeds every lane.

The paths from one block to another in these four units were reviewed
in the RTL. The constant tables of bxm_sksc drive the slices from
registers, and each lane registers the modulus and mu it receives. The
twiddle tables of bxm_ntt drive bxm_ntt_compute from registers through
at most a two-way select, and bxm_ntt_compute drives the tables and the
batch buffers from registers. Its sequencer decides the group-scale step
and read a cycle early, and bxm_ntt_port registers its loaded rows after
the load transform, which costs no cycle. The unit bench prints the same
cycle counts and lane use as before these registers
(`make unit T=ntt BUILD=small` with SEED=1 to 4, and `BUILD=large`), and
the small-build cases ctmul_n4096_l4, ctmul_n8192_l4, rotate_n8192_l4,
ptmul_n8192_l4 and stream_mix give the same doorbell-to-completion
cycles for every job (`make case C=<case> BUILD=small`, 438,030 cycles
for ctmul_n8192_l4). ctmul_n8192_l4 and stream_mix give the same cycles
with the RAM macro models (`RAM=macro`). The paths of bxm_ntt that still pass logic on both
sides of a block pin are listed in doc/known_issues.rst. The largest
layout runs of the split are
bxm_ntt_table, bxm_sksc_const and the bxm_spad parent, expected at 10 to
12 GB each by the same rule, so no two of them should run at once.

## Reduced build

`BUILD=reduced` is a third parameter set of the same RTL, for the
layout of the units too large to place whole and for their gate-level
runs. It has LANES=16, AXI_DW=256, LOGN_MAX=12, LMAX=2, MAC_LANES=8 and
SPAD_DEPTH=12288 (48 LPs at N = 4,096), CMD_LPS=32, UOP_DEPTH=2 and
UOP_TRACK=2. Eight lanes were the first choice, but the twiddle base
table of bxm_ntt needs 16. The scratchpad bank depth SPAD_DEPTH, the LP
slots per job of bxm_cmd (CMD_LPS) and the pending and issued entries of
each micro-op queue (UOP_DEPTH, UOP_TRACK) are parameters of bxm_top.
Their defaults (24,576, 128, 4 and 8) are the values of the large and
small builds, which are unchanged by them.
`make test BUILD=reduced` runs lint, elaboration and the cases of
dv/tb/cases_reduced.txt (doc/verification.rst, section 5.6). It is not
part of `make ci`.

The results of that run with the reduced queue and scoreboard sizes are
listed below. Before them the multiply took 140,981 cycles.

| Check | Result | CPU time | Measured by |
|---|---|---|---|
| Lint, elaboration | pass | 0.5 and 0.6 min | `make test BUILD=reduced` |
| 13 operation cases at N = 4,096, one and two limbs | all pass | 0.6 min | same run |
| ctmul_n4096_l2_t257, multiply with relinearization | exact, 141,374 cycles | 0.2 min | same run |
| stream, 200 jobs, 30% malformed | pass | 2.5 min | same run |

## Gate level

`make gl GL_UNIT=<units> BUILD=<build>` replaces the RTL of one or more
units in the top level by their netlists (doc/verification.rst,
section 5.7). It starts the top level from X in Icarus with the
platform's ASAP7 cell models and checks that 120 named control outputs
of the pins and of every unit are known on each of the 64 cycles after
reset (`make gl-reset`), then runs the units' top-level cases in
Verilator, checked against the reference model (`make gl-case`).
bxm_check and bxm_regs run on the small build, where they are laid out
whole, and the other units on the reduced build. By default the
netlists come from `make synth`, and `GL_NETLIST` and `GL_LEAF_NETLISTS`
name others. The gate-level testbench is built without coverage
counters, at `-O1`, with two compile jobs. Neither target is part of
`make ci`.

With `GL_BLOCKS=1` a unit that is laid out in blocks (Hierarchical
layout above) runs as `make synth-blocks UNIT=<unit> BUILD=reduced`
leaves it. The parent netlist, synthesized with its blocks as black
boxes, replaces the unit, and each block's netlist serves every instance
of that block, nested blocks included. Each block run records its
parameters in `params.txt`, and `make gl-prep` fails when a block
instance in the parent netlist has other values, so a block netlist
made with other parameters is refused. `GL_BLOCK_NETLISTS` and
`GL_BLOCK_PARAMS` name other netlists, such as those of a layout, in the
alphabetical order of the block names.

The block runs of bxm_bconv, bxm_sksc and bxm_ntt are
the rows marked blocks below and under Reset from X, and bxm_bconv and
bxm_sksc ran with every block and leaf as a netlist. bxm_ntt with every
leaf as a netlist has about 1.06 million cell instances, so it ran with
`GL_LANES=1`. Every block instance then takes its netlist, and only the
first instance of each leaf within each block netlist does, which gives
each twiddle table one bxm_mulred netlist and bxm_ntt_compute one
bxm_ntt_bfly and one bxm_mulred. Each block netlist is also proved equal
to its RTL (Netlist equivalence below).
The first bxm_ntt runs and proofs used netlists of the RTL before the
controls between its blocks were registered (commit d2a99a6). The rows
marked after the boundary registers repeat them on the present RTL,
with block netlists of `make synth-blocks UNIT=ntt BUILD=reduced` on
commit 6e52002.

bxm_bconv ran with every lane as a netlist. bxm_ntt, bxm_mmul, bxm_sksc
and bxm_ksw ran with their own netlists and one instance of each lane
leaf as a netlist (`GL_LANES=1`), and their other lanes kept the leaf's
RTL. The instance with the netlist is lane 0, except in bxm_ntt, whose
bxm_mulred netlist went to the first scalar multiplier of the twiddle
base table, and in bxm_sksc, which has one bxm_mulred. The lanes that
run as RTL rely on the equivalence check of each leaf netlist against
its RTL.

Verilator gives every cell instance its own scope, so the build memory
grows with the cell instances. bxm_mmul with its 16 lane netlists passed
5 GiB during verilation. With `--binary`, Verilator also stayed resident
at its peak while the C++ compiled, and bxm_ntt with one netlist of each
leaf (about 181,700 cell instances) peaked at 5.64 GiB of the 6 GiB that
one gate-level build may take. The C++ is now compiled after Verilator
has exited, and bxm_bconv with its 8 lane netlists (about 273,400 cell
instances) then peaked at 3.6 GiB. bxm_sksc (about 314,100), bxm_mmul
(about 421,600), bxm_ksw (about 430,000) and bxm_ntt (about 1,054,000)
have not been built with every lane as a netlist since that change.

The runs on the present RTL are listed below. Each netlist was made by
the synthesis step of the OpenROAD flow with syn/config.mk, the step
that `make synth` runs before its timing step, and no layout had
finished, so no final netlist was run. A dash marks a run that was not
made, for the reason given in doc/known_issues.rst. Build CPU time and
case CPU time come from `times.txt` of the run folder. Build memory is
the peak resident memory of all processes of the Verilator build
together, sampled every two seconds from the memory cgroup that the
build ran in under a 5 GiB limit (6 GiB for the lane units),
with the largest single process from `times.txt` in parentheses. A
passing case is bit-exact with the reference model, and in the stream
every malformed job reports its own status.

| Unit | Build | Standard cells (macros) | Reset from X | Case | Build CPU time | Build memory | Case CPU time | Commit | Measured by |
|---|---|---|---|---|---|---|---|---|---|
| bxm_check, bxm_regs, in one build | small | 14,923 and 34,544 (32) | pass (3ece56d) | stream: pass | 393 CPU-s, 4.0 min | 2.7 GiB (1.3 GiB) | 204 CPU-s | 8680ee5 | `make gl GL_UNIT="check regs" BUILD=small` |
| bxm_spad | reduced | 48,100 (192) | pass (08dff18) | ctmul_n4096_l2_t257: pass, 141,374 cycles | 350 CPU-s, 4.1 min | 2.4 GiB (1.2 GiB) | 21 CPU-s | dad2b15 | `make gl-case GL_UNIT=spad BUILD=reduced`, reset as listed under Reset from X |
| bxm_mmul | reduced | 15,539 (18) plus 16 x 25,377 | pass (3ece56d) | - | stopped at the memory limit after 3.5 min | over 5 GiB | - | 5c3ebf4 | `make gl-case GL_UNIT=mmul BUILD=reduced` |
| bxm_mmul, bxm_ksw, in one build | reduced | 15,539 (18) plus 16 x 25,377, and 13,426 (21) plus 16 x 26,035 | - | - | stopped at the memory limit after 3.7 min | over 5 GiB | - | 8680ee5 | `make gl-case GL_UNIT="mmul ksw" BUILD=reduced` |
| bxm_ntt, one bxm_ntt_bfly and one bxm_mulred as netlists | reduced | 130,024 (36) plus 27,383 and 24,292, with 15 bxm_ntt_bfly and 19 bxm_mulred as RTL | pass, see Reset from X | ctmul_n4096_l2_t257: pass, 141,374 cycles | 1,100 CPU-s, 13.5 min | 5.64 GiB (3.54 GiB) | 39 CPU-s | 717e4fd | `make gl-case GL_UNIT=ntt GL_LANES=1 BUILD=reduced` |
| bxm_sksc, one bxm_bconv_lane and its bxm_mulred as netlists | reduced | 86,353 (33) plus 25,433 and 24,292, with 7 bxm_bconv_lane as RTL | pass, see Reset from X | ctmul_n4096_l2_t257: pass, 141,374 cycles | 1,010 CPU-s, 12.5 min | 4.34 GiB (2.61 GiB) | 37 CPU-s | 717e4fd | `make gl-case GL_UNIT=sksc GL_LANES=1 BUILD=reduced` |
| bxm_bconv, all 8 lanes as netlists | reduced | 69,953 (28) plus 8 x 25,433 | pass, see Reset from X | ctmul_n4096_l2_t257: pass, 141,374 cycles | 1,481 CPU-s, 16.2 min | 3.59 GiB (3.64 GiB) | 75 CPU-s | 53d6218 | `make gl-case GL_UNIT=bconv BUILD=reduced` |
| bxm_bconv, lane 0 as netlist | reduced | 69,953 (28) plus 25,433, with 7 bxm_bconv_lane as RTL | pass, see Reset from X | ctmul_n4096_l2_t257: pass, 141,374 cycles | 570 CPU-s, 6.6 min | 3.23 GiB (1.87 GiB) | 23 CPU-s | 717e4fd | `make gl-case GL_UNIT=bconv GL_LANES=1 BUILD=reduced` |
| bxm_mmul, lane 0 as netlist | reduced | 15,539 (18) plus 25,377, with 15 bxm_mmul_lane as RTL | pass, see Reset from X | ctmul_n4096_l2_t257: pass, 141,374 cycles | 365 CPU-s, 4.2 min | 2.19 GiB (1.04 GiB) | 20 CPU-s | 717e4fd | `make gl-case GL_UNIT=mmul GL_LANES=1 BUILD=reduced` |
| bxm_ksw, lane 0 as netlist | reduced | 13,426 (21) plus 26,035, with 15 bxm_ksw_lane as RTL | pass, see Reset from X | rotate_n4096_l2: pass, 34,813 cycles | 342 CPU-s, 3.9 min | 2.10 GiB (1.02 GiB) | 6 CPU-s | 717e4fd | `make gl-case GL_UNIT=ksw GL_LANES=1 BUILD=reduced` |
| bxm_bconv, lane 0 as netlist, lanes in bxm_bconv_slice | reduced | 69,524 (28) plus 25,433, with 7 bxm_bconv_lane as RTL | pass (407ef07) | ctmul_n4096_l2_t257: pass | 496 CPU-s, 6.0 min | largest process 1.9 GB | 27 CPU-s | 407ef07 | `make gl GL_UNIT=bconv GL_LANES=1 BUILD=reduced` |
| bxm_sksc, one bxm_bconv_lane and its bxm_mulred as netlists, lanes in bxm_sksc_slice | reduced | 85,381 (33) plus 25,433 and 24,292, with 7 bxm_bconv_lane as RTL | pass (407ef07) | ctmul_n4096_l2_t257: pass | 771 CPU-s, 9.5 min | largest process 2.6 GB | 45 CPU-s | 407ef07 | `make gl GL_UNIT=sksc GL_LANES=1 BUILD=reduced` |
| bxm_bconv, blocks, all 8 slices and 8 lanes as netlists | reduced | 18,386 (28) plus 8 x 6,215 and 8 x 25,433 | pass (f15aa08) | ctmul_n4096_l2_t257: pass, 141,374 cycles | 1,349 CPU-s, 14.2 min | largest process 3.43 GiB | 109 CPU-s | f15aa08 | `make gl GL_UNIT=bconv GL_BLOCKS=1 BUILD=reduced` |
| bxm_sksc, blocks, all 8 slices, bxm_sksc_const, 8 lanes and the fold bxm_mulred as netlists | reduced | 11,379 (33) plus 30,913, 8 x 5,604, 8 x 25,433 and 24,292 | pass (0d9757f) | ctmul_n4096_l2_t257: pass, 141,374 cycles | 1,584 CPU-s, 17.1 min | largest process 4.16 GiB | 104 CPU-s | 0d9757f | `make gl GL_UNIT=sksc GL_BLOCKS=1 BUILD=reduced` |
| bxm_ntt, blocks, every block as netlist, one bxm_ntt_bfly and one bxm_mulred per block netlist | reduced | 25,007 (36) plus 2 x 35,740, 21,706 and 15,470, and 27,383 and 3 x 24,292, with 15 bxm_ntt_bfly and 17 bxm_mulred as RTL | pass (fddd852) | ctmul_n4096_l2_t257: pass, 141,374 cycles | 1,305 CPU-s, 16.6 min | largest process 3.63 GiB | 64 CPU-s | fddd852 | `make gl GL_UNIT=ntt GL_BLOCKS=1 GL_LANES=1 BUILD=reduced` |
| bxm_ntt, blocks, as above, after the boundary registers | reduced | 25,001 (36) plus 2 x 35,300, 21,378 and 15,257, and 27,383 and 3 x 24,292, with 15 bxm_ntt_bfly and 17 bxm_mulred as RTL | pass (6e52002) | ctmul_n4096_l2_t257: pass, 141,374 cycles | 1,226 CPU-s, 16.7 min | largest process 3.62 GiB | 52 CPU-s | 6e52002 | `make gl GL_UNIT=ntt GL_BLOCKS=1 GL_LANES=1 BUILD=reduced` |
| bxm_cmd | reduced | 66,296 | pass (08dff18) | stream: pass | 401 CPU-s, 5.0 min | 2.7 GiB (1.4 GiB) | 210 CPU-s | 58f09c7 | `make gl-case GL_UNIT=cmd BUILD=reduced` |
| bxm_auto | reduced | 86,674 (51) | pass (08dff18) | rotate_n4096_l2: pass, 34,813 cycles | 586 CPU-s, 7.3 min | 3.3 GiB (1.8 GiB) | 8 CPU-s | 58f09c7 | `make gl-case GL_UNIT=auto BUILD=reduced` |
| bxm_dma | reduced | 84,947 (35) | pass (08dff18) | stream: pass | 606 CPU-s, 6.6 min | 3.2 GiB (1.6 GiB) | 258 CPU-s | 58f09c7 | `make gl-case GL_UNIT=dma BUILD=reduced` |

The two rows with lanes in slices were run after the MAC lanes of bxm_bconv and
bxm_sksc moved into their slice modules, with unit netlists from the
flow's synthesis step on that commit and the leaf netlists of the Leaf
equivalence table. Their build memory is the largest single process
from `times.txt`, because the cgroup was not sampled.

The lane units' netlists were made by the synthesis step of
`make synth BUILD=reduced SYN_UNITS=<unit>`, and their leaf netlists by
the same step of the leaf runs in build/syn/leaves on the same RTL,
named with `GL_LEAF_NETLISTS`. The memory of those six builds is the
`total_rss` of the cgroup. For bxm_ntt the sampling began at about the
end of verilation, during the C++ compile, while Verilator still held
its largest size. For bxm_bconv with all lanes the samples fell below
the largest process, whose peak lasted less than the two seconds between
them.

The split units were also run in their block form (`GL_BLOCKS=1`), and
those runs are listed below with the same columns. Every block instance
took its block's netlist, so no RTL of these units was left. The
standard cells (macros) are given per netlist, the parent first and
then each block's netlist, which serves all its instances. The parent
and block netlists were made by `make synth-blocks UNIT=<unit>
BUILD=reduced` on the commit of the run. The steps of `make gl`
(gl-prep, gl-reset, gl-build and gl-case) were called one after another
under one memory cgroup, whose `total_rss` was sampled every two seconds
during the Verilator build, and the largest process of `times.txt` is
given in parentheses.

| Unit | Build | Standard cells (macros) | Reset from X | Case | Build CPU time | Build memory | Case CPU time | Commit | Measured by |
|---|---|---|---|---|---|---|---|---|---|
| bxm_cmd, parent and 6 blocks | reduced | 32,249 parent, 19,186 bxm_cmd_sb, 9,198 bxm_cmd_prog, 5,788 bxm_cmd_dispatch, 4,238 bxm_cmd_ctl, 3,893 bxm_cmd_fetch, 2,857 bxm_cmd_reject (77,409 in all) | pass (8b5ad9d) | stream: pass | 392 CPU-s, 4.7 min | 1.61 GiB (1.62 GiB) | 213 CPU-s | 8b5ad9d | `make gl GL_UNIT=cmd GL_BLOCKS=1 BUILD=reduced` |
| bxm_dma, parent and 3 blocks | reduced | 25,117 (12) parent, 27,789 bxm_dma_ingest, 18,228 (20) bxm_dma_pool, 18,055 (3) bxm_dma_wr (89,189 and 35 in all) | pass (8b5ad9d) | stream: pass | 592 CPU-s, 7.5 min | 1.67 GiB (1.68 GiB) | 244 CPU-s | 8b5ad9d | `make gl GL_UNIT=dma GL_BLOCKS=1 BUILD=reduced` |
| bxm_auto, parent, 2 bxm_auto_sign and 4 bxm_auto_net | reduced | 17,681 (51) parent, 13,906 bxm_auto_sign, 10,728 bxm_auto_net (88,405 and 51 in all) | pass (8b5ad9d) | rotate_n4096_l2: pass, 34,813 cycles | 398 CPU-s, 4.6 min | 1.37 GiB (1.39 GiB) | 7 CPU-s | 8b5ad9d | `make gl GL_UNIT=auto GL_BLOCKS=1 BUILD=reduced` |
| bxm_spad, parent, bxm_spad_arb and 16 bxm_ram_sp | reduced | 31,314 parent, 9,076 bxm_spad_arb, 369 (12) bxm_ram_sp (46,294 and 192 in all) | pass (8b5ad9d) | ctmul_n4096_l2_t257: pass, 141,374 cycles | 327 CPU-s, 3.7 min | 1.18 GiB (1.11 GiB) | 15 CPU-s | 8b5ad9d | `make gl GL_UNIT=spad GL_BLOCKS=1 BUILD=reduced` |

For bxm_cmd, bxm_dma and bxm_auto the samples fell just below the
largest process, which is Verilator and whose peak lasted less than the
two seconds between them. For bxm_spad a sample lay above it. The
bxm_cmd_ctl netlist of these runs has 4,238 cells, where the table in
Units and sizes gives 4,658, and the cause was not looked into. A copy
of the bxm_auto_net netlist with one NAND2 cell of its level 3 data path
changed to AND2, named with `GL_BLOCK_NETLISTS`, fails rotate_n4096_l2
with 16,385 result words differing, so the block netlists are on the
checked path.

The earlier runs are listed below, one unit per build, with coverage
counters in the Verilator build. Since they were made, the RTL of
bxm_spad, bxm_regs, bxm_bconv, bxm_bconv_io, bxm_bconv_lane, bxm_sksc
and bxm_top has changed. The files of bxm_check, bxm_cmd, bxm_dma,
bxm_auto, bxm_mmul and bxm_ksw are unchanged, and the shared include
has only gained definitions. The reset checks were run on commits
8b2ebe6 and 035b1ab and the cases on b464c64. "flow, reduced" marks a
netlist made by the flow's synthesis step outside `make synth`. A
passing case is bit-exact with the reference model for every valid job
of the stream, and every malformed job reports its own status.

| Unit | Build | Netlist | Standard cells (macros) | Reset from X | Case |
|---|---|---|---|---|---|
| bxm_check | small | `make synth` | 14,923 | pass | stream: pass |
| bxm_regs | small | `make synth` | 34,375 (32) | pass | stream: pass |
| bxm_cmd | reduced | `make synth` | 157,575 | pass | - |
| bxm_dma | reduced | `make synth` | 189,244 (23) | pass | - |
| bxm_spad | reduced | flow, reduced | 47,321 (192) | pass | - |
| bxm_auto | reduced | flow, reduced | 86,674 (51) | pass | - |
| bxm_mmul | reduced | flow, reduced, and 16 bxm_mmul_lane leaves | 15,539 (18) plus 16 x 25,377 | pass | - |
| bxm_ksw | reduced | flow, reduced, and 16 bxm_ksw_lane leaves | 13,426 (21) plus 16 x 26,035 | pass | - |
| bxm_bconv | reduced | flow, reduced, and 8 bxm_bconv_lane leaves | 69,711 (28) plus 8 x 25,221 | pass | - |
| bxm_sksc | reduced | flow, reduced, 8 bxm_bconv_lane leaves and one bxm_mulred | 85,988 (33) plus 8 x 25,221 and 24,292 | pass | - |
| bxm_ntt | reduced | `make synth` | 130,024 (36) plus 16 x 27,383 and 20 x 24,292 | - | - |

### Reset from X

The reset checks of `make gl-reset` on the present RTL are listed below.
Each run compiles the top level in Icarus with the unit's netlist and
its leaf netlists and passes when all 120 control outputs are known on
each of the 64 cycles after reset. Every unit netlist is that of the
synthesis step of `make synth`, or of `make synth-blocks` for the rows
marked blocks, and the leaf netlists are those of the Netlist
equivalence tables. Compile memory is the peak resident memory of
iverilog, and both figures come from `times.txt` of the run folder.
bxm_ntt with all 36 leaf netlists has about 1.05 million cells, 2.4
times those of bxm_ksw, so it was not tried within the 6 GiB that one
gate-level job may use and ran with the netlist in the first instance of
each leaf (`GL_LANES=1`) and RTL in the other 15 butterflies and 19
multipliers.

| Unit | Build | Standard cells (macros) | Leaf netlists | Reset from X | Compile | Run | Commit | Measured by |
|---|---|---|---|---|---|---|---|---|
| bxm_check, bxm_regs, in one build | small | 14,923 and 34,544 (32) | none | pass | 16 CPU-s, 0.7 GB | 10 CPU-s | 3ece56d | `make gl-reset GL_UNIT="check regs" BUILD=small` |
| bxm_cmd | reduced | 66,296 | none | pass | 20 CPU-s, 0.8 GB | 8 CPU-s | 08dff18 | `make gl-reset GL_UNIT=cmd BUILD=reduced` |
| bxm_auto | reduced | 86,674 (51) | none | pass | 21 CPU-s, 1.0 GB | 11 CPU-s | 08dff18 | `make gl-reset GL_UNIT=auto BUILD=reduced` |
| bxm_dma | reduced | 84,947 (35) | none | pass | 22 CPU-s, 0.9 GB | 9 CPU-s | 08dff18 | `make gl-reset GL_UNIT=dma BUILD=reduced` |
| bxm_spad | reduced | 48,100 (192) | none | pass | 25 CPU-s, 0.7 GB | 8 CPU-s | 08dff18 | `make gl-reset GL_UNIT=spad BUILD=reduced` |
| bxm_bconv | reduced | 69,953 (28) | 8 of 8 bxm_bconv_lane | pass | 54 CPU-s, 2.6 GB | 39 CPU-s | 700713c | `make gl-reset GL_UNIT=bconv BUILD=reduced` |
| bxm_sksc | reduced | 86,353 (33) | 8 of 8 bxm_bconv_lane, 1 of 1 bxm_mulred | pass | 64 CPU-s, 3.0 GB | 45 CPU-s | 3ece56d | `make gl-reset GL_UNIT=sksc BUILD=reduced` |
| bxm_mmul | reduced | 15,539 (18) | 16 of 16 bxm_mmul_lane | pass | 73 CPU-s, 3.8 GB | 52 CPU-s | 3ece56d | `make gl-reset GL_UNIT=mmul BUILD=reduced` |
| bxm_ksw | reduced | 13,426 (21) | 16 of 16 bxm_ksw_lane | pass | 71 CPU-s, 3.9 GB | 62 CPU-s | 3ece56d | `make gl-reset GL_UNIT=ksw BUILD=reduced` |
| bxm_ntt | reduced | 130,024 (36) | 1 of 16 bxm_ntt_bfly, 1 of 20 bxm_mulred | pass | 48 CPU-s, 1.9 GB | 26 CPU-s | 3ece56d | `make gl-reset GL_UNIT=ntt BUILD=reduced GL_LANES=1` |
| bxm_cmd, block form | reduced | 32,249 parent, 6 blocks of 2,857 to 19,186 | 6 of 6 blocks | pass | 19 CPU-s, 0.9 GB | 12 CPU-s | 8b5ad9d | `make gl-reset GL_UNIT=cmd GL_BLOCKS=1 BUILD=reduced` |
| bxm_dma, block form | reduced | 25,117 (12) parent, 3 blocks of 18,055 to 27,789 (23) | 3 of 3 blocks | pass | 28 CPU-s, 1.0 GB | 16 CPU-s | 8b5ad9d | `make gl-reset GL_UNIT=dma GL_BLOCKS=1 BUILD=reduced` |
| bxm_auto, block form | reduced | 17,681 (51) parent, 2 x 13,906 and 4 x 10,728 | 6 of 6 block instances | pass | 23 CPU-s, 1.0 GB | 11 CPU-s | 8b5ad9d | `make gl-reset GL_UNIT=auto GL_BLOCKS=1 BUILD=reduced` |
| bxm_spad, block form | reduced | 31,314 parent, 9,076 and 16 x 369 (192) | 17 of 17 block instances | pass | 15 CPU-s, 0.7 GB | 10 CPU-s | 8b5ad9d | `make gl-reset GL_UNIT=spad GL_BLOCKS=1 BUILD=reduced` |
| bxm_bconv, blocks | reduced | 18,386 (28) plus 8 x 6,215 | 8 of 8 bxm_bconv_lane | pass | 51 CPU-s, 2.5 GB | 38 CPU-s | f15aa08 | `make gl-reset GL_UNIT=bconv GL_BLOCKS=1 BUILD=reduced` |
| bxm_sksc, blocks | reduced | 11,379 (33) plus 30,913 and 8 x 5,604 | 8 of 8 bxm_bconv_lane, 1 of 1 bxm_mulred | pass | 64 CPU-s, 3.0 GB | 43 CPU-s | 0d9757f | `make gl-reset GL_UNIT=sksc GL_BLOCKS=1 BUILD=reduced` |
| bxm_ntt, blocks | reduced | 25,007 (36) plus 2 x 35,740, 21,706 and 15,470 | 1 of 16 bxm_ntt_bfly, 3 of 20 bxm_mulred | pass | 55 CPU-s, 2.3 GB | 29 CPU-s | fddd852 | `make gl-reset GL_UNIT=ntt GL_BLOCKS=1 GL_LANES=1 BUILD=reduced` |
| bxm_ntt, blocks, after the boundary registers | reduced | 25,001 (36) plus 2 x 35,300, 21,378 and 15,257 | 1 of 16 bxm_ntt_bfly, 3 of 20 bxm_mulred | pass | 57 CPU-s, 2.3 GB | 29 CPU-s | 6e52002 | `make gl-reset GL_UNIT=ntt GL_BLOCKS=1 GL_LANES=1 BUILD=reduced` |

The block-form rows ran the parent and block netlists of
`make synth-blocks UNIT=<unit> BUILD=reduced` with `GL_BLOCKS=1`, as the
first step of the block-form runs in Gate level above.

### Netlist equivalence

`make gl-equiv` proves each lane leaf netlist of `make synth` equal to
its RTL with ABC's `cec`, the flip-flops of both sides paired by name
(doc/verification.rst, section 5.7). `make gl-equiv EQUIV_UNIT=<units>
BUILD=reduced` proves the block and parent netlists of
`make synth-blocks` in the same way, each at the parameters that its
synthesis run recorded and with the blocks and RAM macros that it
places as black boxes on both sides. Each netlist writes a PASS or FAIL
line to `build/equiv/results.txt` (`results-<build>-<units>.txt` for
blocks), and the target fails on any FAIL. The leaves and their
netlists are listed below.

| Leaf | Standard cells | Flip-flops | Result | cec time | Commit | Measured by |
|---|---|---|---|---|---|---|
| bxm_ntt_bfly | 27,383 | 1,355 | pass | 39.7 s | 700713c | `make gl-equiv` |
| bxm_mmul_lane | 25,377 | 979 | pass | 29.6 s | 700713c | `make gl-equiv` |
| bxm_bconv_lane | 25,433 | 960 | pass | 25.9 s | 700713c | `make gl-equiv` |
| bxm_ksw_lane | 26,035 | 917 | pass | 58.2 s | 700713c | `make gl-equiv` |
| bxm_mulred | 24,292 | 731 | pass | 36.3 s | 700713c | `make gl-equiv` |

The netlists are those of the synthesis step of `make synth` on commit
85ef3b5, whose leaf RTL is unchanged at 700713c. Each proof took under a
minute of `cec` time, and the RTL synthesis and netlist reading before
it took about 30 s more. A copy of the bxm_mulred netlist with one
XNOR2 cell changed to XOR2 fails the same check as not equivalent.
`dsec` on the same netlists, which has to find the register pairs
itself, aborted in its min-register retiming on bxm_ntt_bfly and, with
retiming off, was still undecided after 900 s, so the target cuts the
registers and compares combinational logic instead.

The three leaves that the split units place were proved again after the
RTL side moved to the flow's own first step, on netlists of
`make synth SYN_UNITS="bconv_lane mulred ntt_bfly" BUILD=reduced` at
commit d2a99a6. bxm_bconv_lane, bxm_mulred and bxm_ntt_bfly passed in
31.6, 32.9 and 32.3 s of `cec` time with the cell and flip-flop counts
above (`make gl-equiv EQUIV_LEAVES="bconv_lane mulred ntt_bfly"`, commit
0d9757f).

The block and parent netlists of bxm_bconv, bxm_sksc and bxm_ntt at the
reduced size are listed below. Each was made by
`make synth-blocks UNIT=<unit> BUILD=reduced` on commit d2a99a6, whose
RTL is unchanged at the commit of the proof. The black boxes are the
blocks and lane leaves that the netlist places, and the time is that of
the `cec` or `dsec` step alone.

| Netlist | Parameters | Standard cells | Flip-flops | Black boxes | Result | Proof time | Commit | Measured by |
|---|---|---|---|---|---|---|---|---|
| bxm_bconv_slice | MW=36 | 6,215 | 1,152 | 1 bxm_bconv_lane | pass | 1.4 s | fddd852 | `make gl-equiv EQUIV_UNIT="bconv sksc ntt" BUILD=reduced` |
| bxm_bconv (parent) | LANES=16, MAC_LANES=8, LMAX=2 | 18,386 | 3,474 | 8 bxm_bconv_slice, 28 RAM macros | pass | 8.0 s | fddd852 | same run |
| bxm_sksc_slice | MW=36 | 5,604 | 872 | 1 bxm_bconv_lane | pass | 1.5 s | 0d9757f | `make gl-equiv EQUIV_UNIT="sksc ntt" BUILD=reduced` |
| bxm_sksc_const | LMAX=2, MW=36 | 30,913 | 5,805 | 1 bxm_mulred | pass with `dsec`, 4 flip-flops kept as registers | 2.6 s | 0d9757f | same run |
| bxm_sksc (parent) | LANES=16, MAC_LANES=8, LMAX=2 | 11,379 | 945 | 1 bxm_sksc_const, 8 bxm_sksc_slice, 33 RAM macros | pass | 4.3 s | 0d9757f | same run |
| bxm_ntt_table | LANES=16 | 35,740 | 5,004 | 2 bxm_mulred | pass | 28.8 s | 0d9757f | same run |
| bxm_ntt_compute | LANES=16, BW=4 | 21,706 | 318 | 16 bxm_ntt_bfly, 16 bxm_mulred | pass | 9.0 s | 0d9757f | same run |
| bxm_ntt_port | LANES=16, BW=4 | 15,470 | 155 | none | pass | 21.1 s | 0d9757f | same run |
| bxm_ntt (parent) | LANES=16, LOGN_MAX=12 | 25,007 | 1,414 | 2 bxm_ntt_table, bxm_ntt_compute, bxm_ntt_port, 36 RAM macros | fail, 2 merged flip-flops named differently | - | 0d9757f | same run |
| bxm_ntt_table, after the boundary registers | LANES=16 | 35,300 | 5,007 | 2 bxm_mulred | pass | 29.5 s | 6e52002 | `make gl-equiv EQUIV_UNIT=ntt BUILD=reduced` |
| bxm_ntt_compute, after the boundary registers | LANES=16, BW=4 | 21,378 | | 16 bxm_ntt_bfly, 16 bxm_mulred | fail, 2 merged flip-flops named differently | - | 6e52002 | same run |
| bxm_ntt_port, after the boundary registers | LANES=16, BW=4 | 15,257 | 741 | none | pass | 28.1 s | 6e52002 | same run |
| bxm_ntt (parent), after the boundary registers | LANES=16, LOGN_MAX=12 | 25,001 | | 2 bxm_ntt_table, bxm_ntt_compute, bxm_ntt_port, 36 RAM macros | fail, 2 merged flip-flops named differently | - | 6e52002 | same run |

bxm_sksc_const keeps the inverse table `hqinv_reg` in flops, and its
read register drives no named wire, so its 4 flip-flops are numbered in
the netlist and stay registers in the proof, which `dsec` then decides
with every other cut point paired by name. The bxm_ntt parent fails
because two flip-flops that synthesis merged from equal bits of
`ctx_logn_reg` and `ctx_logn_code_reg` carry one name in the netlist and
the other on the RTL side (doc/known_issues.rst). The last four rows
were proved on the present RTL, after the controls between the blocks
of bxm_ntt were registered, with netlists of `make synth-blocks UNIT=ntt
BUILD=reduced` on the same commit. There bxm_ntt_compute fails in the
same way, because synthesis merged two stages of its `op_loge_pipe_reg`
pipeline that hold equal bits and named the survivor after the other
stage. The blocks of bxm_cmd,
bxm_dma, bxm_auto and bxm_spad have not been proved. The six proofs of
bxm_sksc and bxm_ntt took 4.6 minutes together, with the flow's first
step and both Yosys runs of each, and their largest process held
0.5 GB.

## Documents

- doc/interface.rst: ports, registers, memory formats, status codes.
- doc/arithmetic.rst: moduli, NTT order, conversions, key switching,
  noise accounting, slot layout.
- doc/units.rst: unit interfaces and micro-op formats.
- doc/verification.rst: testbench, case format and test plan.
- doc/design_review.rst: review findings and their tests.
- doc/known_issues.rst: failing tests, missed targets and missing
  features.
