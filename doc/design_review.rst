=========================
Brixham-FHE Design Review
=========================

1 Method
========

The architecture plan was reviewed before design work by reviewers who
had no part in it and were given only the requirements and the plan.
They worked concrete cases through it step by step, including operations
that meet on the same state, full queues, and errors and resets in
mid-operation, and they recomputed its cycle and capacity budgets. Only
faults that could be shown with a failing case were reported. The plan
was then fixed, and a second review of the fixed plan found five more
cases, which are settled in the Brixham-FHE Interface Specification.

Each finding names the tests that cover it. A top-level case carries
the name that the reference model's case generator gives it and runs as
``make case C=<case>``, and the case list of each build names those
that ``make test`` runs. A unit bench is named ``unit_<name>`` and runs
as ``make unit T=<name>``. Every covering test below exists as a bench
or a case generator in the repository. A test that still fails is listed
in Brixham-FHE Known Issues, and "full lists" marks a case that runs only
from the full case lists.

2 Findings on the plan
======================

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 29 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R1
     - Key MAC or base conversion with 8 lazy terms, or Shenoy-Kumaresan
       with 10, all at p - 1. The sum is near 2^75, and with
       mu = floor(2^72 / p) the reduction needs up to 11 subtractions, so
       results are not bit-exact.
     - high
     - All reducers take inputs below 2^76 with mu = floor(2^76 / p)
       (41 bits) and the quotient ((x >> 35) mu) >> 41, which leaves at
       most two subtractions over the legal prime range. The slot holds
       mu, and the slot load checks it.
     - ``unit_barrett``, with 10-term sums of (p - 1)^2 at the smallest
       and largest legal primes. ``ctmul_max_residue``,
       ``ctmul_max_residue_key`` and ``ctmul_max_residue_nmax``, multiplies
       with every residue at q_i - 1.
   * - R2
     - Multiply in the large build. The in-place NTT of c1 limb 0 can run
       before base conversion has read c1, or a reader count does not drain
       and the engine deadlocks. The key switch reuses its digit buffers
       for all nine target limbs.
     - high
     - The scoreboard counts completed writes and reads per LP slot, and
       each micro-op records the counts its sources and destination must
       reach before it issues.
     - The version checks of ``unit_cmd``, which fail if a source LP
       changes before its micro-op ends. ``ctmul_n8192_l4``,
       ``ctmul_n16384_l8``, ``rotate_n8192_l4`` and ``rotate_n16384_l8``.
   * - R3
     - Rotation at N = 16,384 and l = 8. The key stream takes all read
       IDs and the whole reorder buffer, c1 can no longer be fetched, its
       digits never appear and the job hangs.
     - high
     - The key-stream micro-op takes its target limb's digit LPs as
       sources. Ingest and the key stream draw read IDs and reorder
       space from one pool in which neither can take the last 6 IDs, and
       a client above its share of 14 takes no new ID while the other
       waits.
     - The key gating checks of ``unit_ksw``, which fail on a key request
       without a key-stream micro-op, and of ``unit_cmd``, which fail on
       a key stream issued before its digits.
       ``rotate_n4096_l1``, ``rotate_n8192_l4``, ``rotate_n4096_l2`` and
       ``rotate_n16384_l8``. The pool-share assertions of the
       dma checker in ``unit_dma`` and every top-level case.
       ``ctmul_n16384_l8_rb``, ``rotate_n16384_l8_rb``,
       ``ctmul_n8192_l4_rb`` and ``rotate_n8192_l4_rb``, rotation and
       multiply at maximum size with reordering and backpressure.
   * - R4
     - A multiply at its peak of 76 LPs with a second job ingesting 32 LPs
       needs 108 of the 96 LPs of the large build (60 of 48 in the small
       build), so the jobs overwrite each other.
     - high
     - bxm_cmd computes each program's peak LP count, and the younger job
       starts its ingest only when both peaks fit.
     - ``two_in_flight``. The peak checks of ``unit_cmd``,
       which fail on an LP write outside the job's region and expect
       LIMBS for a program over the capacity.
       ``ctmul_back_to_back``, two maximum-size multiplies in flight.
   * - R5
     - Ring 0 holds a large multiply and then a rotation with g = 2 that
       is caught near cycle 70,000. With completions in command order its
       completion waits until about cycle 600,000.
     - high
     - Each completion is written at its own index as soon as its job
       ends, so the order between jobs is free. The watchdog starts at a
       job's first compute micro-op.
     - ``malformed_behind_long_job``
   * - R6
     - A double-bit error during the key MAC while the scale-and-round
       unit works on e0. That micro-op takes about 58,000 cycles, and the key MAC
       waits for ever for key rows that are being discarded.
     - high
     - A kill makes each unit drop the job's micro-op at the next row
       boundary within 100 cycles, and no unit waits for DMA data after a
       kill. Bursts are at most 16 beats.
     - The kill tests of ``unit_dma``, with 32 reads outstanding, during
       ingest, during writes and at random points. ``mal_ecc``,
       ``mal_range_key`` and ``mal_crc_key``.
       ``ecc_double_relin`` and ``ecc_double_relin_nmax``, a double-bit
       error during relinearization, and ``abort_key_slverr`` and
       ``abort_key_range``, aborts during key streaming, each with the
       bound, the reads outstanding at detection and the writes after it
       measured.
   * - R7
     - A reset during key streaming with 32 reads outstanding. The first
       fetch after reset reuses ARID 0 and receives stale key data, or a
       stale write response releases a header early.
     - high
     - The memory interconnect and the AXI4-Lite master are reset with the
       block, as AXI requires. A software reset stops fetch, kills the
       jobs and waits for all outstanding transactions before it clears
       any state.
     - ``r7_reset_first_access``, ``r7_soft_reset_first_access``,
       ``reset_mid_traffic``, ``soft_reset_mid_traffic``.
       ``reset_key_stream`` and ``soft_reset_key_stream`` reset the block
       during key streaming with reordered responses and 18 to 20 reads
       outstanding, and ``reset_in_soft_reset`` applies the pin reset
       inside a software reset (full lists). In every software
       reset that reaches its clear the testbench checks that no new
       burst starts and bounds the clear after the last response, as the
       interface specification requires (section 9.2).
   * - R8
     - Slot 2 is reloaded from N = 16,384 to 4,096 while a rotation with
       g = 9,001 naming it is decoded. The job runs with g mod 8,192 and
       reports OK.
     - medium
     - The Galois element is checked at header parse against N of the
       verified slot and against the key's element. The classes found
       together follow a fixed priority with the unloaded slot first.
     - ``mal_galois_even``, ``mal_galois_range``, ``mal_galois_key`` and
       ``c4_slot_reload``, whose reload changes N. The
       ``rotate_*`` cases use g = 2N - 1. A rotation on a slot
       reloaded to another N (``galois_after_reload``) and an unloaded
       slot together with a bad g (``slot_and_galois``). A
       reload to a larger N (``galois_after_grow``) and a failed reload
       with a bad g (``galois_bad_reload``) (full lists).
   * - R9
     - Job A writes result R and job B on another ring reads R. The
       completion's write response overtakes the header's, B is released
       and reads the old header.
     - medium
     - The completion is written only after the header's write response,
       and dependent jobs are released on that response.
     - ``r9_reordered_writes``, ``dependent_other_ring``
   * - R10
     - Multiply in the small build at N = 8,192 and l = 4 needs about
       219,000 NTT row slots and 134,000 others. At 75% lane use it takes
       about 505,000 cycles against a target of 500,000.
     - medium
     - bxm_ntt has priority at the scratchpad arbiter, bxm_dma writes whole
       rows and the final add is folded into the mod-down, for a budget of
       about 420,000 cycles. A second grant per cycle in another depth
       segment is held in reserve.
     - ``ctmul_n8192_l4`` on the small build. It takes 438,009 cycles
       from doorbell to completion against the target of 500,000, with
       97.7% lane use (``make case C=ctmul_n8192_l4 BUILD=small``).
   * - R11
     - The key is read P limb first and row by row across 16 polynomials,
       so about 9,000 partial CRCs wait to be combined in memory order. A
       smaller buffer stalls bxm_dma and the key stream hangs.
     - medium
     - Each transfer's CRC is multiplied by x^(8 bytes after it) modulo
       the CRC polynomial, using a table of x^(8 2^k), and XORed into one
       accumulator per body, so any read order works.
     - The CRC tests of ``unit_dma`` over random transfer orders, 4 KiB
       splits and LP orders, and ``mal_crc_key``

The budget review also found that a serial multiply schedule takes about
1,100,000 cycles, not 850,000 to 900,000 as first estimated. The plan
was corrected, and the large build relies on starting the key switch
early so that the key read overlaps the remaining transforms.

3 Second review
===============

The cases found in the fixed plan and the rule that now settles each of
them are listed below. The sections named are those of the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 29 28

   * - ID
     - Failing case
     - Severity
     - Rule in the specification
     - Covering test
   * - C1
     - A result body is written under an old valid header before the
       job's inputs are checked. This happens with a reused result
       buffer, with an add that names operand A as its result, and with an
       abort after part of the write-back.
     - high
     - Body writes start only after all operand and key checks have
       passed. The result header is first overwritten with an all-zero
       header, then the body is written, then the new header
       (section 3.4).
     - ``c1_result_is_operand``, ``c1_reused_result``
   * - C2
     - A kill is matched on the host tag, which two jobs in flight can
       share, so an abort of one job also ends the other.
     - high
     - Kills, flushes and DMA ownership use the internal in-flight index.
       The tag is only echoed in the completion (sections 5.4 and 8).
     - ``c2_shared_tag``
   * - C3
     - A job waits on an older job that aborts. It waits for that job's
       header write response, which never comes, so it hangs.
     - high
     - An aborted job counts as done once its reads have drained and
       all its started write bursts have their responses. The younger job's
       compute gate opens on the same event (sections 3.3 and 8).
     - ``c3_wait_on_abort_barrier``, ``c3_wait_on_abort_overlap``
   * - C4
     - A slot is reloaded under traffic. The load waits for a job that
       waits for the load, or a stream of new jobs postpones the load for
       ever.
     - high
     - A started load blocks the command check of new commands naming
       the slot at once, and the load waits only for commands and jobs
       that had already passed the slot check (sections 6.4 and 8).
     - ``c4_slot_reload``
   * - C5
     - Modulus drop of a ciphertext with one limb would leave a result
       with no limbs.
     - medium
     - Modulus drop needs a limb count of at least 2. A count of 1
       reports LIMBS at header parse, ahead of the noise check
       (sections 4.1 and 7.2).
     - ``mal_limbs_moddrop``

4 Code review
=============

The RTL was read against the specification once every unit ran at the
top level. The findings that changed the design or its tests are listed
below, with the failing case that showed each one.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 29 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - K1
     - Two jobs in flight hold both job slots. A malformed command or
       one naming an unloaded slot is fetched behind them and waits
       undecoded for a slot, up to 38,185 cycles from its fetch beat in
       the 200-job stream of the small build, against the 20,000-cycle
       bound.
     - high
     - Every command is checked when its last fetch beat arrives. A
       rejected command takes no job slot, and its completion is
       written by its own path in bxm_cmd, so a write error on that
       completion is charged to no job (interface specification,
       sections 3.2 and 7.5).
     - ``stream``, ``stream_mix``, ``reject_beside_job``,
       ``reject_near_completion``, ``reject_cpl_bus``,
       ``reject_behind_wait``, ``reject_two_rings``, ``ring_wrap_max``,
       ``stream2000``
   * - K2
     - The large multiply at N = 16,384 with eight limbs takes 754,135
       cycles against 750,000. The key stream runs at about 0.81 beats
       per cycle, because it holds only 14 read IDs and the 64-byte
       header puts every fourth 16-beat key burst across a 4 KiB
       boundary, where it is split.
     - high
     - Ingest and the key stream share a pool of 28 read IDs with a
       share for each, and key bursts are aligned to the 16-beat grid,
       with only the first and last burst of each polynomial short
       (Brixham-FHE Unit Interfaces and Micro-ops, section 5).
     - ``ctmul_n16384_l8`` (cycle target), ``ctmul_n16384_l8_rb``,
       ``unit_dma`` (read rate)
   * - K3
     - ``make synth SYN_UNITS=cmd`` does not finish. The scoreboard
       reads its count entries at variable indices for every local LP
       of every queue in one cycle, which Yosys expands to about three
       million multiplexer bits and runs out of memory.
     - high
     - Each queue keeps a completed micro-op until the scoreboard takes
       it, one per cycle, the counts are plain registers, and the head of
       each queue is checked one member per cycle.
     - ``unit_cmd``, ``two_in_flight``, ``ctmul_n16384_l8`` and
       ``ctmul_n8192_l4`` (cycle targets), ``make synth SYN_UNITS=cmd``
   * - K4
     - ``make synth BUILD=small SYN_UNITS=sksc`` meets the clock by
       +29 ps on the modulus broadcast from the constant table to the
       final Barrett stage of every MAC lane, which leaves nothing for
       wire delay after placement.
     - medium
     - Each MAC lane of bxm_bconv and bxm_sksc registers the reduction
       modulus and mu of the broadcast, and both units select them one
       pipeline stage earlier, so every row still gets its own constant.
       The worst paths of the small build then meet by +751 ps (bxm_sksc)
       and +961 ps (bxm_bconv) (``make synth BUILD=small
       SYN_UNITS=sksc`` and ``SYN_UNITS=bconv``).
     - ``unit_sksc``, ``unit_bconv``, ``ctmul_n8192_l4``,
       ``ctmul_n16384_l8``, ``make synth SYN_UNITS=sksc``
   * - K5
     - A double-bit scratchpad error ends the job with ECC and raises
       ECC_UNCORR, but software cannot tell which bank, word or unit
       failed. The top-level case flipped every written word of bank 0,
       so the first failing read could come from any unit.
     - medium
     - ECC_ULOG and ECC_CLOG hold the bank, word, requester and job of
       the first uncorrectable and the first corrected read until
       cleared (interface specification, section 6.7). The case flips
       one word that bxm_ksw is about to read.
     - ``unit_spad``, ``unit_regs``, ``ecc_double_relin``,
       ``ecc_single``
   * - K6
     - A ring that keeps posting malformed commands holds back the
       completion of a job on another ring while bxm_dma takes or answers
       control writes slowly. The control queue of bxm_cmd took a
       rejected completion ahead of a job's control write, and job 0
       ahead of job 1, so the job's completion had no fixed bound. With a
       verdict possible in every cycle, a bounded run of the cpl harness
       passes a job's completion after write-back by 4 writes and one
       after an abort by 3 within 20 cycles.
     - high
     - The control queue takes its writes in round-robin order from the
       rejected completions, job 0 and job 1, so a waiting write is
       passed by at most one write of each other source. A is at most
       11 for a rejected completion, 2 for a result header, 3 for a
       job's completion after write-back and 2 after an abort, and the
       bounds are 30, 12, 15 and 12 own cycles (interface
       specification, section 3.5).
     - ``make formal`` (cpl proof with a verdict possible in every
       cycle), ``unit_cmd`` (reject flood), ``bxm_cmd_cpl_sva`` in
       ``unit_cmd`` and every top-level case, ``cpl_behind_rejects``
       on both builds (a multiply's completion among malformed commands
       on three rings, with write backpressure)

5 Items found sound
===================

The reviewers recomputed the following and found no fault: the key
sizes (18 MiB in the large build and 2.5 MiB in the small), the NTT cycle
counts and totals, the scratchpad peak of a single job, the bank layout
at each N of both builds, the m~ step, the Shenoy-Kumaresan step with a
centred gamma, the rounding of the mod-down and the modulus drop, the
single-subtraction digit reduction, the automorphism map including
g = 2N - 1 and its butterfly-network realization, the size of B
(L + 2 primes give M_B > 2^350 against 8tNq < 2^337), the AXI bandwidth
with 8-beat key bursts after 4 KiB splitting, and the timing of the
eight-stage Barrett multiplier.
