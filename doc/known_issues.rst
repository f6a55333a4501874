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
   * - Layout, coverage and formal flows
     - ``make pnr``, ``make coverage`` and ``make formal`` do not exist
       yet. Synthesis and slow-corner timing before placement are run by
       ``make synth``, but no unit has been placed or routed, so wire
       delay, clock skew and hold timing are unverified. The SymbiYosys
       proofs of ring ordering and bank exclusivity are not written.
   * - Slot-load CRC path of bxm_regs fails timing (small build)
     - ``u_load.crc_reg`` to itself has -4,371 ps of slack at the slow
       corner (``make synth BUILD=small``). bxm_crc32c_step folds the
       beat one bit at a time, and synthesis keeps the XOR chain about 80
       gates deep. Each CRC bit should be written as the parity of a
       constant mask over the state and the beat.
   * - CRC paths of bxm_dma fail timing (small build)
     - The write-path CRC (``u_wr.crc_first_reg`` to ``u_wr.crc_run_reg``,
       -4,542 ps), the ingest CRC (``u_ingest.bus_key_reg`` to
       ``u_ingest.crc_din_reg``, -4,507 ps) and the x^(8n) shift
       (``u_crc_shift.crc_reg`` to itself, -728 ps) fail at the slow
       corner (``make synth BUILD=small``), for the same reason as in
       bxm_regs.
   * - bxm_cmd cannot be synthesized within 8 GB
     - Yosys was stopped by the out-of-memory killer while synthesizing
       bxm_cmd, at 8.3 GB resident after 54 minutes in the small build
       and at 7.6 GB after 60 minutes in the large build
       (``make synth``, unit cmd). The scoreboard head check and the
       decode path are therefore untimed.
   * - Units not synthesized
     - In the small build bxm_mmul, bxm_ntt, bxm_bconv, bxm_sksc and
       bxm_ksw did not finish synthesis within the session, so the
       Barrett stages and the 72-bit final add of bxm_mul are still
       untimed. No other unit of the large build was synthesized, on a
       machine whose 24 GiB were shared with other jobs.
   * - ``add_n4096_l1`` fails on the macro models (small build)
     - ``make case C=add_n4096_l1 BUILD=small RAM=macro`` reports 7,953
       result words wrong, while ``ctmul_n4096_l2`` passes the same way.
       bxm_dma_wr keeps a fetched row in the read port of its row RAM
       until the row is promoted, and writes of later rows into that RAM
       destroy it on a macro, whose read data is undefined after a write.
       The case passes when only that RAM keeps its read data. The
       macro-model cases are not part of ``make test``.
   * - Arrays over 4,096 bits outside the RAM wrappers
     - The bxm_fifo queues of bxm_mmul, bxm_bconv, bxm_sksc, bxm_ksw and
       bxm_auto hold register arrays of up to 18,488 bits
       (8 x 2,311 in the small build). The flow refuses them, so
       ``make synth`` fails for those units until the queues move behind
       ``bxm_ram_tp``. The figures for those units in the README come
       from a run that let the flow keep them as flip-flops
       (``SYNTH_MEMORY_MAX_BITS`` raised on the command line).
   * - Ring wrap not exercised at the top level
     - The case scripts cannot rewrite memory, so no case posts more
       commands than a ring holds and the completion phase bit is only
       seen at 1 at the top level. The cmd unit bench covers the wrap.
   * - Oversized programs only reachable in the unit bench
     - The slot load limits the size of B to L + 2, so no loaded slot yields a
       program larger than the scratchpad, and the limb-count rule for
       such jobs is tested only in ``unit_cmd``.
