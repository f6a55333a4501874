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
   * - ``top_ctmul_n16384_l8_rb`` fails on the large build (cycle target)
     - With responses reordered and interleaved and 20% backpressure on
       every channel, the multiply at N = 16,384 and eight limbs takes up
       to 789,910 cycles from doorbell to completion against the target
       of 750,000 (``make case C=ctmul_n16384_l8_rb BUILD=large SEED=2``,
       seeds 1 to 3, measured before the scratchpad arbiter gained its
       register stage). The result is exact and lane use is 96.6%. The
       read channel then delivers at most 0.8 beats per cycle, so the
       294,912 key beats alone need 368,640 cycles, and the compute that
       does not overlap the key stream has to shrink by about 40,000
       cycles. Without backpressure the same job takes 680,591 cycles
       (``make case C=ctmul_n16384_l8 BUILD=large``) and meets the target.
   * - ``top_abort_key_slverr`` and ``top_abort_key_range`` fail on the
       large build (write window of the case)
     - A rotation at N = 4,096 with eight limbs is aborted during key
       streaming by a SLVERR in the first third of the key or by a key
       word equal to P, with 21 read bursts outstanding at detection (at
       least 16 asked). The write seen after detection is at 0x1A8E000,
       which is the result header of the second rotation of the case and
       not an address of the aborted job. The case checks the aborted job
       once after its completion and again, for the count of 16
       outstanding reads, after the second rotation has ended. The watch
       is still open at that point, so it holds the second job's own
       writes, the first of which is the one-beat invalid header that
       section 3.4 of the interface specification prescribes. The small
       build asks for one outstanding read and skips the second check.
       The design is not at fault. The second check has to leave out the
       writes that follow the aborted job's completion.
   * - ``top_reject_behind_wait`` fails on the large build
     - The completion at 0x41000000 is not seen within the case's wait of
       133,728 cycles (``make case C=reject_behind_wait BUILD=large``).
       The case passes on the small build. Whether the wait is too short
       for the large build's jobs or a command is held has not been
       analysed.
   * - The double-bit error of ``top_ecc_double_relin`` is not one word
     - The placement of LPs in the scratchpad is not part of the
       specification, so the case cannot name the word that the key
       switch reads next. It flips two bits of every word of bank 0 that
       the job has written by the first key beat of target limb 1, and the
       first read of a live row reports ECC. That read may come from the
       scale-and-round of e1 or e0 rather than from the key switch.
   * - Scrub checked by equality only
     - ``spad_expect_scrubbed`` checks that every word a job changed ends
       with one common code. It reads 0 in both builds, but the check does
       not decode the word, so a scrub that wrote one wrong constant
       everywhere would pass.
   * - Read rate of a lone LP with interleaved responses
     - Inside a stream of transfers, ingest and the key stream take one
       beat per cycle with interleaved returns (``make unit T=dma``). A
       single LP with nothing queued behind it runs at 0.86 to 0.88
       beats per cycle from request to last beat, because the memory
       model spreads its last bursts over every due ID and bxm_dma hands
       them out in address order, so they drain after the final beat
       arrives. With the larger ID share more bursts are in flight at
       that point than before (0.91 to 0.93). In-order returns give 0.99
       to 1.00.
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
   * - Synthesis of the whole design not finished
     - ``make synth BUILD=small`` finished five units (spad, check, auto,
       regs, dma) on a machine whose cores and 24 GiB were shared with
       other jobs. bxm_mmul, bxm_ntt, bxm_bconv, bxm_sksc and bxm_ksw
       did not finish within the session, bxm_cmd was stopped by the
       out-of-memory killer at 8.3 GB (small) and 7.6 GB (large). Of the
       large build only regs and dma have been synthesized
       (``make synth BUILD=large SYN_UNITS="regs dma"``), and both meet
       timing. The Barrett stages, the 72-bit final add of bxm_mul, the
       scoreboard head check and the decode path are therefore untimed.
   * - ``top_ring_wrap_max`` not run to its end after the result CRC fix
     - ring_wrap_max stopped at command 32,767, a SUB between rejected
       commands, of ring 0 in the small build and of ring 1 in the large
       build, with an exact result body and a wrong CRC-32C in the result
       header. The same fault failed reject_beside_job and
       reject_near_completion. The header was released by the write
       response of the last body burst, which can arrive before the CRC
       of that burst has left the 17-stage x^(8n) shifter, so the header
       missed the CRC of the last LP. bxm_dma now holds the response of
       the last burst of a body transfer until every CRC report of its
       job is out. Both cases pass. A run of ring_wrap_max on the small
       build went past command 32,767 of every ring with exact results,
       but it was stopped after 10 minutes, before the end of the case,
       and the large build has not been run.
   * - ``top_stream2000`` on the small build not run to its end
     - One run takes about 34 CPU-minutes of simulation on the large
       build and about 50 on the small one, so the large build runs it
       in ``make test`` and ``make stream2000`` runs the small build.
       The large build's run passes (``.ci/run``, 2,046 CPU-seconds of
       simulation). The small build's run has not been completed. stream_mix, the
       same stream with 200 jobs, passes on both builds.
   * - Per-landing CI time above its aim, not measured in full
     - ``.ci/run`` is meant to stay within about 60 CPU-minutes. The
       large build's stream2000 alone takes about 34 CPU-minutes of
       simulation. The large-build stage of ``.ci/run`` on a clean
       clone of the merged tree took 45.6 minutes and 92.4 CPU-minutes on
       8 cores shared with other runs, and the run was stopped there, so
       the small-build and mutant stages were not timed.
   * - Oversized programs only reachable in the unit bench
     - The slot load limits the size of B to L + 2, so no loaded slot yields a
       program larger than the scratchpad, and the limb-count rule for
       such jobs is tested only in ``unit_cmd``.
