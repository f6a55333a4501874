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
   * - No reset with all 32 read IDs in use
     - The command fetch reads one command at a time (interface
       specification, section 3.2), so IDs 28 and 29 are never
       outstanding together and at most 31 read bursts can be
       outstanding. ``reset_ids_full`` and ``soft_reset_ids_full`` reset
       the block with 31 outstanding on both builds (28 pool IDs held by
       a key stream and an ingest, one command fetch and both slot-load
       IDs), then access a register in the first cycle after the reset
       and run the jobs again exactly (``make case C=reset_ids_full`` and
       ``C=soft_reset_ids_full``, ``BUILD=large`` and ``BUILD=small``).
       ``reset_key_stream``, ``soft_reset_key_stream`` and
       ``reset_in_soft_reset`` still reset with 18 to 22 outstanding.
   * - A software reset lets a slot load and a killed ingest go on
     - After the software reset request of ``soft_reset_ids_full``, with
       31 read bursts outstanding, the slot load issues every remaining
       burst of its object (63 more on the small build) and the ingest of
       the killed add issues 22 new bursts about 1,600 cycles after the
       request, once the key stream's IDs return. The interface
       specification (section 9.2) has the load abandoned and the jobs
       killed before the engine waits for the bus, so the clear comes
       66,055 cycles after the request on the small build and 33,761 on
       the large build instead of within a few read latencies of 2,000
       cycles. The case passes, because no check bounds the wait, and
       the bursts were read from the ``+axi_trace`` output of the
       testbench on the case folder of
       ``make case C=soft_reset_ids_full BUILD=small``.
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
       (86,674), bxm_cmd (66,296), bxm_dma (84,893) and bxm_ntt
       (about 690,000) stay above 40,000 cells at the reduced size
       without their lanes and need their submodules laid out as
       macros, which is not built. Cell counts are from the synthesis
       step of ``make synth`` at the reduced size, and bxm_ntt's from the
       small build, as the README's layout section describes.
   * - Formal progress bound proved only to the command verdict
     - ``make formal`` proves that no ring command is lost or duplicated,
       that one writer owns the scratchpad banks per cycle, that no read
       ID is reused while a burst on it is open and that a fetched
       command has its verdict within its bound. No bound from the
       verdict to the completion write is proved. A bounded model check
       of the whole path reached 15 cycles from reset in the time it was
       given, which says nothing about the 20,000-cycle guarantee. The
       proof of the ring path models bxm_cmd_dispatch and bxm_cmd_job by
       its harness (Brixham-FHE Verification, section 6.3).
   * - Large-build timing of bxm_ntt not run
     - ``make synth BUILD=large`` times every unit of the large build
       except bxm_ntt, whose synthesis has not completed on the shared
       machine. The last run reached technology mapping in Yosys at
       2.6 GB after 14 minutes and was stopped at 3.8 GB a few seconds
       later, and an earlier run was stopped after 30 minutes at 4.6 GB.
       The result rows of ``bxm_ntt_lanes`` are an AND-OR crossbar that
       grows with the square of the lane count (about 590,000 AND terms
       at 64 lanes against 37,000 at 16), which is the likely bulk, but
       it has not been measured on its own. The small bxm_ntt (16 lanes)
       meets the clock by +611 ps with its lane netlists linked
       (``make synth BUILD=small SYN_UNITS=ntt``), and its lanes are the
       same leaves in both builds.
   * - Per-landing CI time above its aim
     - ``.ci/run`` is meant to take about half an hour on 8 cores and at
       most about 60 CPU-minutes, so that a two-core machine finishes well
       inside the landing limit. On a clean clone of the merged tree it
       took 52.6 minutes and 181.3 CPU-minutes (large 76.5, small 66.2,
       mutants 37.2, ``.ci/run`` stage lines), on 8 cores that also ran a
       layout. The coverage counters make every simulation and both
       testbench builds dearer (2,388 and 1,217 CPU-s for the two builds),
       and the large and small stages run one after the other, so the
       wall-clock time is set by the two testbench builds in series.
   * - Cover points missed in the per-landing runs
     - ``make coverage`` in ``.ci/run``, over the unit benches and the
       per-landing cases of both builds, missed 51 cover points. In
       ``bxm_top_cover`` they are 43 pairs of a malformed class and an
       operation (most classes are run with ADD and ROTATE alone), CTMUL
       completing at one limb, a completion with WATCHDOG, all 32 read IDs
       in use at once, both job slots busy with a barrier waiting, and a
       pin or software reset during write-back. No per-landing case
       expires a watchdog or resets during write-back, and 32 read IDs
       cannot be in use at once (see the item on resets with all 32 read
       IDs). In the bxm_ksw checker ``c_kill_streaming`` (a kill while a
       key request waits) is missed by ``unit_ksw``. The run also missed
       a job ending with RESET, a point that was then removed from the
       plan because the engine never writes that status, so 50 remain.
   * - Oversized programs only reachable in the unit bench
     - The slot load limits the size of B to L + 2, so no loaded slot yields a
       program larger than the scratchpad, and the limb-count rule for
       such jobs is tested only in ``unit_cmd``.
   * - Gate-level cases of bxm_cmd, bxm_dma and the datapath units not run
     - ``make gl`` has run the reset check from X on the netlists of
       every unit but bxm_ntt, and the top-level case on the netlists of
       bxm_check and bxm_regs (small build), both passing. The
       testbench build with the bxm_cmd netlist (157,575 cells) had not
       finished after 22 minutes and was stopped, and the bxm_dma build
       was not started. The cases of bxm_spad, bxm_auto, bxm_mmul,
       bxm_ksw, bxm_bconv and bxm_sksc were not run, because each
       gate-level testbench build takes the one shared slot for large
       Verilator builds and the queue did not reach them. bxm_spad would also need the testbench's
       scratchpad commands (``spad_snapshot``, ``spad_flip_written``,
       ``ecc_flip_span``) kept out of its build, because they reach into
       the RTL bank wrappers, which its netlist does not have. bxm_ntt
       has no reduced netlist yet, because its synthesis did not get a
       turn on the machine. No layout had finished, so every run used a
       synthesis netlist.
   * - bxm_cmd and bxm_dma stay above 40,000 cells in the reduced build
     - With CMD_LPS=32, UOP_DEPTH=2 and UOP_TRACK=2, bxm_cmd has 66,296
       cells at the reduced size (``make synth BUILD=reduced
       SYN_UNITS=cmd``), against 157,575 before. bxm_dma has 84,893
       standard cells and 35 RAM and register-file macros (the synthesis
       step of ``make synth BUILD=reduced SYN_UNITS=dma``, run alone),
       against 189,267 cells before its fetch and slot-load reorder
       buffers moved into register-file macros and its CRC shift was
       sized by LOGN_MAX and LMAX. The rest of bxm_cmd is mostly the
       scoreboard with its set decoders, the eight micro-op queues, the
       program generator, the range checks of dispatch and the two job
       controllers. The rest of bxm_dma is mostly the two CRC-32C steps
       over a 256-bit beat, the CRC shift, the ingest queues and the
       output queues of the reorder buffers, all below the 4,096 bits
       that the RAM wrappers place in macros. None of this shrinks
       further with the reduced parameters, so a layout of either unit
       needs its submodules placed as macros.
