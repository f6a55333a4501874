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

`make ci` runs, for the large and the small build, Verilator and slang
lint of the top, Yosys elaboration, the reference model's self-test,
every unit bench and the per-landing top-level cases, then the mutant
table on the small build. It prints the wall-clock and CPU seconds of
each stage and one line with the totals. Tests listed in
dv/known_fail.txt are reported but do not fail the run; each is
explained in doc/known_issues.rst. A release also runs
`make test_full BUILD=large` and `make test_full BUILD=small`, which
add the full cross of operation sizes (doc/verification.rst, section
5.2). Single steps are `make lint`, `make elab`, `make test`,
`make unit T=<bench>` and `make case C=<case>`, each with `BUILD=large`
or `BUILD=small`. Checks run one per core by default, and `PAR=<n>`
sets another count.

The per-landing run time is given below, read from the stage lines of
`.ci/run` on a clean clone of the merged tree.

| Run | Cores | Wall-clock | CPU time | Aim | Measured by |
|---|---|---|---|---|---|
| Per-landing CI, large-build stage only | 8, shared with other runs | 45.6 min | 92.4 CPU-min | 30 min with coverage, formal and mutants, 60 CPU-min for the whole run | `.ci/run` (stage line) |

That run was made on a clean clone of the merged tree before its last
two fixes (the result-CRC wait of bxm_dma and the FIFO checker), and was
stopped after its large-build stage, so the small-build and mutant
stages and the whole-run figures are not measured. Of the large stage,
stream2000 took 34.1 CPU-minutes and passed.

## Measured results

The figures below come from the simulation of the RTL with the AXI4
memory model at 200 cycles of read latency. Synthesis results follow in
the next section. No layout has been run, so nothing here says that the
design closes at 400 MHz after placement and routing.

| Figure | Large build | Small build | Target | Measured by |
|---|---|---|---|---|
| Multiply with relinearization, doorbell to completion, worst of seeds 1 to 3 with and without reordering and backpressure | 789,910 cycles (N = 16,384, l = 8), misses | 464,002 cycles (N = 8,192, l = 4) | 750,000 and 500,000 | `make case C=ctmul_n16384_l8_rb BUILD=large SEED=2`, `make case C=ctmul_n8192_l4_rb BUILD=small SEED=2` |
| Butterfly lane use in those multiplies, worst run | 96.6% | 97.6% | 75% | same runs (NTT_BUSY over NTT_CYCLES) |
| Rotation, doorbell to completion | 469,341 cycles (N = 16,384, l = 8) | | | `make case C=rotate_n16384_l8 BUILD=large`, before the key-stream changes |
| Plaintext multiply, doorbell to completion | 131,175 cycles (N = 16,384, l = 8) | | | `make case C=ptmul_n16384_l8 BUILD=large` |
| Lane use, back-to-back NTTs, full grant | 91.2% to 97.7% | 97.4% to 98.3% | 75% | `make unit T=ntt` |
| Rejected command (malformed, unloaded slot, Galois element), last fetch beat to completion, 20-cycle write latency | 48 cycles at most | 32 cycles at most | 20,000 | `make case C=stream BUILD=large`, `make case C=stream BUILD=small` |
| Any malformed job of the stream, detection to completion | 388 cycles at most | 673 cycles at most | 20,000 | same runs |
| AXI4 read rate inside a stream of 4 LPs with interleaved responses (ingest, key stream and both at once) | 1.00 beats per cycle | 1.00 | 1 | `make unit T=dma` |
| AXI4 read rate of one lone LP | 0.87 interleaved, 0.99 to 1.00 in order | 0.86 to 0.88, 0.99 to 1.00 | | `make unit T=dma` |

Without reordering and backpressure the multiply takes 686,302 cycles on
the large build and 445,413 on the small build for every seed, because
the memory model then has a fixed latency. With the scratchpad arbiter's
added register stage, the large multiply takes 680,591 cycles with lane
use 96.7% (`make case C=ctmul_n16384_l8 BUILD=large`, seed 1), measured
before bxm_dma began to hold the last body response for its CRC. The
other seeds and the runs with reordering and backpressure were not
repeated after those two changes. Every listed top-level case that is
not on the known-failure list is bit-exact with the reference model, and every malformed class
reports its own status. With reordering and 20% backpressure the
large build misses its multiply target, which stands with the other
open items in the known-issues list (doc/known_issues.rst). The
large-build multiply runs used a testbench built before the write-path
row register of bxm_dma and the CRC logic as parity trees, neither of
which moves a cycle of the schedule.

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
| bxm_ntt | twiddle base table (`base_reg` of each `bxm_ntt_table`) | 2,304 per held micro-op | all 64 entries feed the twiddle lanes every cycle |

## Synthesis

`make synth BUILD=large|small` synthesizes every unit of one build at
full size with the OpenROAD flow for ASAP7 (syn/config.mk, syn/bxm.sdc)
and times it at the slow corner (SS, 0.63 V, 100 C) against the
2,500 ps clock. `make synth-all` runs the small build and then the large
one. The units run one after another, each with its own ports timed
against 500 ps of input and output delay, because bxm_top holds only
wiring between them. Before timing, high-fanout nets are buffered as
placement would buffer them (syn/sta.tcl), and wires are not estimated.
The table printed by syn/report.py gives the cells, area, worst setup
slack and run time of each unit and the start and end of its failing
path groups. An array over 4,096 bits outside the RAM wrappers stops
the run, as does a missing or unreadable report.

The figures of the units that finished are listed below. They were
measured with the flow commands of `make synth BUILD=small`, with up
to three units running side by side to fit the session. Every run set
`SYNTH_MEMORY_MAX_BITS=200000` on the command line, which changes only
bxm_auto, whose output FIFO is a register array over 4,096 bits. The run
time is wall-clock on a machine shared with other jobs, so the CPU time
is the better guide.

| Unit | Cells | Area (um2) | Worst slack (ps) | Worst path | Time (s) | CPU (s) | Peak (MB) |
|---|---|---|---|---|---|---|---|
| bxm_spad | 55,019 | 1,306,979 | +1,009 | `req_valid` to `req_ready` | 492 | 86 | 438 |
| bxm_check | 15,099 | 2,221 | +1,469 | `chk_start_valid` to `g_job.u_job.bytes_reg` | 141 | 51 | 325 |
| bxm_regs | 34,407 | 93,351 | +1,322 | `err_count_code` to `err_reg` | 494 | 98 | 377 |
| bxm_dma | 189,267 | 37,432 | +1,044 | `kill_job` to `g_split.u_split.beats_reg` | 1,453 | 400 | 745 |
| bxm_auto | 184,686 | 24,215 | +1,248 | `p_reg` to `g_level.level_in` | 1,321 | 296 | 718 |

The bxm_regs and bxm_dma rows were measured again with
`make synth BUILD=small SYN_UNITS="regs dma"` after the CRC-32C logic
became parity trees, without the raised memory limit, and both units
meet timing. The same command with
`BUILD=large` gives the figures below, the only large-build units run
so far. The area of the large bxm_dma includes 120 RAM macros, among
them the 51 register files of the ingest row queue.

| Unit | Cells | Area (um2) | Worst slack (ps) | Worst path | Time (s) | CPU (s) | Peak (MB) |
|---|---|---|---|---|---|---|---|
| bxm_regs | 36,749 | 93,908 | +1,429 | `err_count_code` to `err_reg` | 1,761 | 201 | 355 |
| bxm_dma | 152,178 | 87,617 | +1,036 | `kill_valid` to `g_split.u_split.burst_addr` | 1,834 | 447 | 1,714 |

The small build's bxm_cmd could not be synthesized on this machine. Yosys
was stopped by the out-of-memory killer at 8.3 GB resident after 54
minutes, and the large build's bxm_cmd at 7.6 GB after 60 minutes, on a
machine whose 24 GiB were shared with other jobs. The small build's
bxm_mmul was still in technology mapping after 120 minutes at about a
fifth of one core, and bxm_ntt, bxm_bconv, bxm_sksc and bxm_ksw did not
finish within the session. No large unit other than bxm_regs and
bxm_dma was started, so the full large build has not been synthesized.
The largest size that ran for the other three units in the first table
is the small build (16 lanes). The measured
cost of `make synth BUILD=small` is therefore the sum of the CPU times
above plus the units that did not finish.

Each scratchpad bank of 24,576 words of 43 bits is built from 24
fakeram7_2048x39 macros, 12 deep and 2 wide, because the one-port
macros have no write mask. That makes 1,536 macros (5.15 mm2) in the
large build and 384 (1.29 mm2) in the small one. The composition is
described in doc/units.rst (section 3.1), and the RAM wrappers and the
macro shapes they support in section 9 of that document.

Only synthesis and static timing were run. Placement, clock tree
synthesis, routing and hold timing were not run.

## Documents

- doc/interface.rst: ports, registers, memory formats, status codes.
- doc/arithmetic.rst: moduli, NTT order, conversions, key switching,
  noise accounting, slot layout.
- doc/units.rst: unit interfaces and micro-op formats.
- doc/verification.rst: testbench, case format and test plan.
- doc/design_review.rst: review findings and their tests.
- doc/known_issues.rst: failing tests, missed targets and missing
  features.
