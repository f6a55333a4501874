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
     - ``make pnr`` has laid out four blocks to sign-off, each with every
       net routed, no DRC violation and no negative setup or hold slack
       at either corner: bxm_mulred, bxm_mmul_lane and bxm_ksw_lane at
       full size (worst setup +392.4, +407.6 and +391.0 ps at the slow
       corner, worst hold +25.1 ps over both corners, ``make pnr
       UNIT=<leaf>``) and bxm_check on the small build (+1,123.6 ps,
       ``make pnr UNIT=check BUILD=small``). The first runs of
       bxm_check, bxm_ksw_lane and bxm_bconv_lane were ended in detailed
       routing by the out-of-memory killer of the shared machine, and
       bxm_bconv_lane was not run again. bxm_mmul at the reduced size
       with its lanes as macros stopped at the power grid (PDN-0006),
       because the leaf runs place their supply pins on M6 and route up
       to M7, so the lane abstracts block every layer the unit's grid
       would use. The leaves need new runs with the platform's block
       grid before bxm_mmul and bxm_ksw can be laid out that way.
       bxm_ntt_bfly was started and not finished, and bxm_regs (34,407
       cells, small build) was not started. bxm_spad (47,321),
       bxm_bconv (69,711), bxm_sksc (85,988), bxm_auto (86,674), bxm_cmd
       (66,296), bxm_dma (84,893) and bxm_ntt (130,096) stay above
       40,000 cells of their own at the reduced size and need their
       submodules laid out as macros, which is not built. Cell counts are
       from the synthesis step of ``make synth`` at the reduced size, as
       the README's layout section describes.
   * - Completion bounds proved on a model of the jobs and of bxm_dma
     - ``make formal`` proves unbounded that no ring command is lost or
       duplicated, that one writer owns the scratchpad banks per cycle,
       that no read ID is reused while a burst on it is open, that a
       fetched command has its verdict within its bound, that verdicts
       are at least 6 cycles apart, and that the completion bounds of
       the interface specification (section 3.5) hold from a rejected
       command's verdict, a job's header response or an aborted job's
       kill acknowledge to the completion write. The cpl proof models
       bxm_cmd_job and bxm_cmd_issue by their kill and write-back
       sequence and bxm_dma by a queue that answers control writes in
       issue order, and the cmd proof models bxm_cmd_dispatch and
       bxm_cmd_job (Brixham-FHE Verification, section 6.3). No bound from
       a kill to the end of the job's DMA traffic is proved.
   * - A job's completion has no fixed bound behind rejected commands
     - The control queue of bxm_cmd takes a rejected command's completion
       ahead of a job's control write, and job 0's write ahead of job 1's
       (Brixham-FHE Units, section 7.1). The completion bounds therefore
       grow by two own cycles for every write that passes (A in the
       interface specification, section 3.5). The design sets no limit on
       A for a job's completion, so rejected commands that keep arriving
       while bxm_dma takes or answers control writes slowly can hold it
       back.
       An earlier form of the cpl harness, with a verdict possible in
       every cycle, bxm_dma taking each control write within 2 cycles and
       answering within 3, found a kill-acknowledged job whose completion
       was still not issued 20 cycles later, passed by rejected
       completions. Whether A has a limit with verdicts 6 cycles apart,
       as the fetch guarantees, has not been checked. At the memory
       model's 200-cycle latency a command fetch takes longer than the
       control queue needs per write, so the measured detection-to-
       completion times stay far inside 20,000 cycles.
   * - Per-landing CI time above its aim
     - ``.ci/run`` is meant to take about half an hour on 8 cores and at
       most about 60 CPU-minutes, so that a two-core machine finishes well
       inside the landing limit. The best complete run, on a clean clone
       of the merged tree with the stages side by side on one job pool,
       took 69.0 minutes and 143.8 CPU-minutes (large 58.2, small 59.8,
       mutants 24.2, formal 1.1, ``.ci/run`` stage lines), on 8 cores
       that also ran two layouts, a gate-level build and a synthesis. The
       earlier run with the stages in series took 52.6 minutes and 181.3
       CPU-minutes on a less loaded machine. The two testbench builds
       (1,903 and 788 CPU-s) and the unit benches and cases of both
       builds set most of the CPU time, and no single simulation passed
       300 CPU-s. On two cores the same work would take about 72 minutes
       of CPU per core, inside the 120-minute landing limit but not well
       inside it.
   * - Cover points missed in the per-landing runs
     - One cover point of the test plan is missed by the per-landing
       runs. ``c_read_ids_all`` of ``bxm_top_cover`` (all 32 read IDs in
       use at once) cannot be hit, because at most 31 read bursts can be
       outstanding (see the item on resets with all 32 read IDs). The
       other 49 points that the ``.ci/run`` of the earlier tree missed
       (43 pairs of a malformed class and an operation, CTMUL completing
       at one limb, a completion with WATCHDOG, both job slots busy with a
       barrier waiting, a pin and a software reset during write-back, and
       ``c_kill_streaming`` of the bxm_ksw checker) are hit by
       ``mal_class_ops``, ``watchdog_expiry``, ``barrier_both_busy``,
       ``reset_write_back`` and ``soft_reset_write_back`` on the small
       build and by a directed step of ``unit_ksw``.
   * - Rejected completion passed by another write not reached in simulation
     - The cover point ``c_reject_cpl_behind`` of ``bxm_cmd_cpl_sva`` (a
       rejected command's completion passed by a control write taken
       after its verdict) was reached neither by a ``make unit T=cmd
       BUILD=small`` run nor by the small-build cases
       malformed_behind_long_job, mal_bus_write_slverr and
       abort_key_slverr, so ``cover_bxm_cmd_cpl_sva`` is listed as a
       known failure of ``make coverage``, which has not been run with
       the checker bound in every case. A rejected completion is passed
       only while the control queue of bxm_cmd stays full for longer than
       the 6 cycles between verdicts, which needs bxm_dma to hold back
       control writes. The cpl proof reaches the same event
       (c_reject_behind) and proves the bound for it.
   * - Oversized programs only reachable in the unit bench
     - The slot load limits the size of B to L + 2, so no loaded slot yields a
       program larger than the scratchpad, and the limb-count rule for
       such jobs is tested only in ``unit_cmd``.
   * - Gate-level cases of the lane units not run
     - The requirement is one passing top-level case per unit netlist,
       at the size of its layout. On the present RTL the netlists of
       bxm_check and bxm_regs pass the 200-job stream together
       (``make gl GL_UNIT="check regs" BUILD=small``), the bxm_cmd
       netlist passes it on the reduced build
       (``make gl-case GL_UNIT=cmd BUILD=reduced``), and so does the
       bxm_dma netlist (``make gl-case GL_UNIT=dma BUILD=reduced``). The
       bxm_spad
       netlist passes ``ctmul_n4096_l2_t257``
       (``make gl-case GL_UNIT=spad BUILD=reduced``) and the bxm_auto
       netlist passes ``rotate_n4096_l2``
       (``make gl-case GL_UNIT=auto BUILD=reduced``). A Verilator build
       with lane netlists does not fit in the 5 GiB that one gate-level
       build may take on the shared machine, because every cell instance
       gets its own scope. The build of bxm_mmul with its 16 lanes and
       the build of bxm_mmul with bxm_ksw passed that limit during
       verilation and were stopped, and verilating the leaves once each
       as hierarchical blocks did not bring them under it. bxm_mmul,
       bxm_ksw, bxm_bconv, bxm_sksc and bxm_ntt have therefore run no
       gate-level case, and the reduced netlists of bxm_bconv and
       bxm_sksc were not made again.
       On the present RTL the reset check from X passes for bxm_check
       and bxm_regs together on the small build, for bxm_cmd, bxm_dma,
       bxm_spad and bxm_auto on the reduced build, and for bxm_bconv,
       bxm_sksc, bxm_mmul and bxm_ksw on the reduced build with every
       lane leaf as a netlist (``make gl-reset``). bxm_ntt passes it
       with one instance of each leaf as a netlist
       (``make gl-reset GL_UNIT=ntt BUILD=reduced GL_LANES=1``). With all
       36 leaf netlists it has about 1.05 million cells, 2.4 times those
       of bxm_ksw, whose compile took 3.9 GB, so it was not tried within
       the 6 GiB that one gate-level job may use. The bxm_spad netlist
       cannot run the 200-job stream, because its scratchpad bit flips
       reach into the RTL bank wrappers, so it runs the multiply only.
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
