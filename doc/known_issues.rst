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
       every channel, the multiply at N = 16,384 and eight limbs takes
       784,290, 784,266 and 783,875 cycles from doorbell to completion
       for seeds 1, 2 and 3 against the target of 750,000
       (``make case C=ctmul_n16384_l8_rb BUILD=large SEED=1``, and
       ``SEED=2`` and ``SEED=3``). The result is exact and lane use is
       96.7%. The read channel then delivers at most 0.8 beats per cycle,
       so the 294,912 key beats alone need 368,640 cycles, and the
       compute that does not overlap the key stream has to shrink by
       about 34,000 cycles. Without backpressure the same job takes
       680,591 cycles for every seed
       (``make case C=ctmul_n16384_l8 BUILD=large``) and meets the target.
   * - The double-bit error of ``top_ecc_double_relin`` is not one word
     - The placement of LPs in the scratchpad is not part of the
       specification, so the case cannot name the word that the key
       switch reads next. It flips two bits of every word of bank 0 that
       the job has written by the first key beat of target limb 1, and the
       first read of a live row reports ECC. That read may come from the
       scale-and-round of e1 or e0 rather than from the key switch.
   * - Resets during key streaming reach about 20 reads, not 32
     - ``reset_key_stream`` and ``soft_reset_key_stream`` reset the block
       at a key beat of the second target limb and require 16 read bursts
       outstanding. They find 18 on the large build and 20 on the small
       build, and ``reset_in_soft_reset`` finds 22 on both, so no case
       resets the block with all 32 read IDs in use.
   * - Scratchpad commands read a copy under the macro models
     - With ``RAM=macro`` the testbench's scratchpad commands
       (``spad_snapshot``, ``spad_flip_written``, ``spad_expect_scrubbed``)
       read each word through ``peek_word`` of the bank wrapper, which
       returns a simulation copy of every word written through the wrapper,
       because the macro tiles cannot be indexed by a variable. A fault
       that changed a macro's contents without a write through the wrapper
       would not be seen by those commands. ``unit_ram`` checks the copy
       against its reference array, and the job's reads still come from
       the macros.
   * - Scrub checked by equality only
     - ``spad_expect_scrubbed`` checks that every word a job changed ends
       with one common code. It reads 0 in both builds, but the check does
       not decode the word, so a scrub that wrote one wrong constant
       everywhere would pass.
   * - Read rate of a lone LP with interleaved responses
     - Inside a stream of transfers, ingest and the key stream take one
       beat per cycle with interleaved returns (``make unit T=dma``). A
       single LP with nothing queued behind it runs at 0.86 to 0.89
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
   * - Coverage and formal flows
     - ``make coverage`` and ``make formal`` do not exist yet. The
       SymbiYosys proofs of ring ordering and bank exclusivity are not
       written.
   * - Layout sign-off incomplete
     - ``make pnr`` has laid out two blocks to sign-off, each with every
       net routed and no DRC violation. bxm_mulred (full size, 24,155
       cells) has worst setup and hold slack of +392.4 ps and +57.4 ps
       at the slow corner and +1,281.1 ps and +40.5 ps at the fast
       corner (``make pnr UNIT=mulred``), and bxm_check (small build,
       17,779 cells) +1,123.6 ps and +39.9 ps, and +1,613.1 ps and
       +28.8 ps (``make pnr UNIT=check BUILD=small``). An earlier
       bxm_check run was ended in detailed routing by the out-of-memory
       killer when the shared machine ran out of memory. bxm_ntt_bfly,
       bxm_mmul_lane, bxm_bconv_lane, bxm_ksw_lane and bxm_regs were not started, and neither were
       bxm_mmul and bxm_ksw, which fit at the reduced size with their
       lanes as macros (15,539 and 13,426 cells of their own). bxm_spad
       (47,321), bxm_bconv (69,711), bxm_sksc (85,988), bxm_auto
       (86,674), bxm_cmd (157,575), bxm_dma (189,267) and bxm_ntt
       (about 690,000) stay above 40,000 cells at the reduced size
       without their lanes and need their submodules laid out as
       macros, which is not built. Cell counts are from the synthesis
       step of ``make synth`` at the reduced size, and bxm_dma's and
       bxm_ntt's from the small build, as the README's layout section
       describes.
   * - Large-build timing of the lane-heavy units not run
     - ``make synth`` times every unit of the small build, and every unit
       of the large build except bxm_ntt, bxm_bconv and bxm_sksc. Their
       lanes are the same leaf modules in both builds, and those leaves
       meet the clock. The
       large bxm_bconv and bxm_sksc stopped in Yosys at 8.7 GB when the
       out-of-memory killer ended the run on the shared machine, and the
       large bxm_ntt run was stopped after 30 minutes at 4.6 GB to leave
       memory for the test runs. Timing the stitched large bxm_ksw, with
       1.7 million cells, took 8 GB in OpenROAD, and in the small build
       bxm_ntt has 3.6 times the cells of bxm_ksw. The largest size that ran
       for these units is the small build (16 lanes, 32 MAC lanes).
   * - Modulus broadcast of bxm_sksc has no timing margin
     - ``make synth BUILD=small SYN_UNITS=sksc`` meets the clock by
       +29 ps on the path from the constant table ``u_const.mod_p_reg``
       through the buffer tree that feeds every MAC lane to the lane's
       final Barrett stage. Wire delay after placement will take more
       than that. A register on the selected modulus inside each lane, or
       at the broadcast, would give the margin back.
   * - Per-landing CI time above its aim
     - ``.ci/run`` is meant to stay within about 60 CPU-minutes. On a clean
       clone of the merged tree it took 109.0 CPU-minutes and 52.6 minutes
       of wall-clock time on 8 shared cores (``.ci/run`` stage lines),
       against 151.5 CPU-minutes with the earlier lists. stream2000 on
       the large build (33.7), the mutant table (21.4) and the two
       testbench builds (17.9) stay in every landing and take most of it.
   * - Oversized programs only reachable in the unit bench
     - The slot load limits the size of B to L + 2, so no loaded slot yields a
       program larger than the scratchpad, and the limb-count rule for
       such jobs is tested only in ``unit_cmd``.
