========================
Brixham-FHE Known Issues
========================

1 Open items
============

This list holds the tests that fail on the current design, the
performance targets that are not yet met and the features that are not
yet built. Work may land with open items, but a release has all its
features and no known data corruption or hang. A failing test stays in
the test suite while its item is open.

The open items are listed below, one line each with its reason.
Figures name the make target that measured them.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Item
     - Reason
   * - ``top_ctmul_n16384_l8`` fails on the large build (cycle target)
     - The multiply with relinearization at N = 16,384 and eight limbs
       takes 754,135 cycles from doorbell to completion against the
       target of 750,000 (``make case C=ctmul_n16384_l8 BUILD=large``),
       after two attempts (792,305 before base conversion overlapped
       the ingest). The result is exact and lane use is 96.6%. The key
       stream now bounds the job: it runs at about 0.81 beats per cycle
       because its 14 read IDs do not cover the latency once the 64-byte
       header offset splits every fourth 16-beat burst at 4 KiB.
   * - ``top_stream`` fails on the small build (detection bound)
     - While two jobs are in flight, bxm_cmd holds the next fetched
       command undecoded until a job slot frees. A malformed command or
       one naming an unloaded slot is then completed up to 38,185 cycles
       after its fetch beat, against the 20,000-cycle bound that the
       bench measures from that beat (``make case C=stream BUILD=small``).
       The fix is to decode at fetch and complete such commands through
       a completion path of their own that needs no job slot.
   * - Read rate with interleaved responses
     - With the memory model returning bursts out of order and
       interleaved, ingest and the key stream run at 0.91 to 0.93 beats
       per cycle instead of one (``make unit T=dma``). In-order returns
       give 0.99 to 1.00.
   * - Exhaustive Shenoy-Kumaresan sweep outside CI
     - ``unit_sksc`` in ``make test`` checks every integer of the exact
       range and a pair sweep at 10 bits. The sweep over all
       147,413,303 residue tuples of three primes below 2^10 takes
       about 18 minutes and runs only with ``make sksc_full``.
   * - Synthesis, layout, coverage and formal flows
     - ``make synth``, ``make pnr``, ``make coverage`` and ``make formal``
       do not exist yet. No unit has been synthesized or timed, so the
       400 MHz closure at ASAP7 and the pipelining of long paths (the
       scratchpad arbiter's same-cycle grant, Barrett stage 2, the
       scoreboard head check) are unverified. The SymbiYosys proofs of
       ring ordering and bank exclusivity are not written.
   * - Arrays over 4,096 bits outside the RAM wrapper
     - The NTT group-scale tables, the mmul read and write queues, the
       bxm_ksw write queue and the bxm_auto group pipeline hold large
       register arrays. They must move behind ``bxm_ram_sp`` or shrink
       before layout.
   * - ``top_reject_beside_job`` and ``top_ring_wrap_max`` fail on both
       builds and ``top_reject_near_completion`` on the small build
       (result header CRC)
     - With the memory at a random latency of 4 to 16 cycles, an ADD of
       N = 4,096 and l = 2 on ring 0 with one command of opcode 0x0F
       posted on ring 1 about 30 cycles later writes its result body
       exactly but a wrong CRC-32C into the result header
       (``make case C=reject_beside_job``: 0x9F56F47D in header word 3
       on both builds, the model gives 0xBF6F6A94). The same ADD alone,
       or with the rejected command at a fixed latency of 16 or 200
       cycles, is exact. reject_near_completion meets the fault on the
       small build, and ring_wrap_max stops on the same fault at command
       32,767, a SUB between rejected commands, of ring 0 in the small
       build and of ring 1 in the large build, before its second wrap is
       reached.
   * - ``top_stream2000`` misses the bound, small build not run to its end
     - A run takes 34 CPU-minutes of simulation on the large build and
       about 50 on the small one, judged from a partial run and from
       stream_mix, the same stream with 200 jobs. With its bounds
       raised, the large build's stream2000 ran to its end with all
       1,400 valid results exact and all 600 malformed jobs reporting
       their class, and 16 of its 808 bounds over 20,000 cycles. stream_mix ran to its end on both builds (252 and
       309 CPU-seconds) with every result exact and every status as
       expected. On the small build seven of its malformed jobs, all of
       them classes of the command check, completed more than 20,000
       cycles after their fetch, because bxm_cmd holds a fetched command
       until a job slot frees (see ``top_stream`` above). The large
       build's stream2000 stops on the same fault at its first SLOT job,
       completed 49,499 cycles after its fetch
       (``make case C=stream2000 BUILD=large``).
   * - Oversized programs only reachable in the unit bench
     - The slot load limits the size of B to L + 2, so no loaded slot yields a
       program larger than the scratchpad, and the limb-count rule for
       such jobs is tested only in ``unit_cmd``.
