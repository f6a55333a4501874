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
     - ``make pnr`` passes, with every net routed, no DRC violation and
       no negative setup or hold slack at either corner, for bxm_check on
       the small build (worst setup +1,123.6 ps), for the lane leaves
       bxm_mulred (flat grid), bxm_mmul_lane and bxm_ksw_lane (block
       grid) at full size (+392.4, +398.3 and +357.2 ps), and for the
       blocks bxm_cmd_reject, bxm_cmd_fetch, bxm_cmd_ctl,
       bxm_cmd_dispatch and bxm_cmd_prog at the reduced size (+668.9 ps
       or more, worst hold +10.3 ps over both corners), each with its
       abstract and Liberty models written (``make pnr UNIT=<unit>
       BUILD=<size>``, README section Layout runs). No unit that places
       blocks has passed. The misses are listed below with their best
       figures.

       * bxm_mmul at the reduced size, with its 16 lanes as macros,
         closed hold in clock tree synthesis with 1,915 buffers once its
         ports were timed against the port clock, but after global
         routing 148 setup endpoints had -114 ps, on paths from
         ``p_reg`` across the die to the ``p`` and ``in_y`` inputs of
         the lanes. The run was stopped there, so detailed routing was
         not reached (``make pnr UNIT=mmul BUILD=reduced``). A register
         after the decrement ``p_minus_one`` or a smaller die would
         shorten those paths, and neither has been tried.
       * bxm_ksw at the reduced size failed in clock tree synthesis with
         hold at -1,570 ps when hold repair reached its buffer limit
         (RSZ-0060), before the port clock was added, and has not been
         run with it (``make pnr UNIT=ksw BUILD=reduced``).
       * The blocks bxm_auto_net and bxm_auto_sign failed in clock tree
         synthesis at the hold repair buffer limit (RSZ-0060), with
         -70.6 and -98.7 ps left after 2,247 and 3,300 buffers (-93.0
         and -123.6 ps on 802 and 1,152 endpoints before repair,
         ``make pnr UNIT=auto_net BUILD=reduced`` and
         ``UNIT=auto_sign``). Almost every input of these slices goes
         straight to a register, and the 50 ps minimum input delay is
         measured from the clock at the block's port, while the block's
         own tree reaches those registers later. In a parent the block's
         clock pin is reached earlier by the clock tree path of its
         Liberty model, so the block runs are pessimistic here, but no
         block run models that yet.
       * The block bxm_cmd_sb closed hold in clock tree synthesis with
         2,245 buffers and was stopped by hand in detailed routing to end
         the working session, with 784 router violations left after the
         second optimization pass (``make pnr UNIT=cmd_sb
         BUILD=reduced``).
       * Not laid out: bxm_regs (small build, whole), bxm_ntt_bfly and
         bxm_bconv_lane on the block grid, bxm_mulred on the block grid,
         the blocks of bxm_dma, bxm_bconv, bxm_sksc, bxm_ntt and
         bxm_spad, and every parent other than bxm_mmul and bxm_ksw.

       The port delays of a parent are given against a virtual clock
       with the parent's insertion delay at the slow corner (1,020 ps
       for bxm_mmul and 1,070 ps for bxm_ksw). One latency serves both
       corners, and the tree is about a quarter shorter at the fast
       corner, so the fast-corner hold check of a parent's input is
       optimistic by about 250 ps and that of an output as much too
       strict. Runs ended by the out-of-memory killer of the shared
       machine are listed in the README as failed runs and were rerun,
       except the first run of bxm_bconv_lane.
   * - Completion bounds proved on a model of the jobs and of bxm_dma
     - ``make formal`` proves unbounded that no ring command is lost or
       duplicated, that one writer owns the scratchpad banks per cycle,
       that no read ID is reused while a burst on it is open, that a
       fetched command has its verdict within its bound, that verdicts
       are at least 6 cycles apart, and that the completion bounds of
       the interface specification (section 3.5), with their fixed limits
       on A, hold from the reject queue's take of a rejected command to
       its completion write, from a job's last body response to its
       result header write, and from a job's header response or an
       aborted job's kill acknowledge to its completion write. The cpl
       proof models
       bxm_cmd_job and bxm_cmd_issue by their kill and write-back
       sequence and bxm_dma by a queue that answers control writes in
       issue order, and the cmd proof models bxm_cmd_dispatch and
       bxm_cmd_job (Brixham-FHE Verification, section 6.3). No bound from
       a kill to the end of the job's DMA traffic is proved, and the
       rules that the interface specification gives at the ports for a
       job's completion are derived from the proved count and the
       structure of bxm_dma, not proved.
       In ``cpl_behind_rejects`` (``make case C=cpl_behind_rejects``,
       ``BUILD=small`` and ``BUILD=large``) the write channel is never
       idle after t_H, so that case counts no cycle and checks only the
       count of other control writes (four on both builds against the
       limit of eight). ``cpl_rule_idle`` and ``cpl_rule_pause`` leave
       the write channel idle after t_H and check both rules at nine job
       completions each among rejected commands, without and with 25%
       stalls on every channel (``make case C=cpl_rule_idle`` and
       ``C=cpl_rule_pause``, ``BUILD=small`` and ``BUILD=large``, seed
       1). Every completion met both rules. At most 9 cycles were counted
       against limits of 128 and 136, every completion had counted cycles
       except one of the large build's ``cpl_rule_pause``, and at most one
       other control write and no body burst fell between a header and
       its completion. The allowances of 8 per write and 32 per body
       burst are therefore exercised only at n of 1 and m of 0, and no
       case checks the rules beside an aborted other job or a software
       reset, under which they do not hold.
   * - Per-landing CPU time above its aim
     - ``.ci/run`` is meant to take about half an hour on 8 cores and at
       most about 60 CPU-minutes, so that a two-core machine finishes well
       inside the landing limit. On a clean clone of the merged tree with
       nothing else running it took 19.5 minutes and 141.5 CPU-minutes
       (large 56.2, small 50.7, mutants 32.5, formal 1.6, ``.ci/run``
       stage lines), with an empty ccache. The wall-clock aim is met and
       the CPU-time aim is missed. The large testbench build (1,737 CPU-s),
       the unit benches and cases of both builds and the mutant table set
       most of the CPU time, and no single simulation passed 300 CPU-s.
       On two cores the same work would take about 71 minutes of CPU per
       core, inside the 120-minute landing limit but not well inside it.
   * - Oversized programs only reachable in the unit bench
     - The slot load limits the size of B to L + 2, so no loaded slot yields a
       program larger than the scratchpad, and the limb-count rule for
       such jobs is tested only in ``unit_cmd``.
   * - Gate-level cases of four lane units run with one lane netlist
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
       (``make gl-case GL_UNIT=auto BUILD=reduced``). The bxm_bconv
       netlist passes ``ctmul_n4096_l2_t257`` with all 8 lane netlists
       (``make gl-case GL_UNIT=bconv BUILD=reduced``). The netlists of
       bxm_ntt, bxm_sksc and bxm_mmul pass ``ctmul_n4096_l2_t257`` and
       the bxm_ksw netlist passes ``rotate_n4096_l2``
       (``make gl-case GL_UNIT=<unit> GL_LANES=1 BUILD=reduced``), each
       with one instance of each lane leaf as a netlist and the other
       lanes as RTL. The memory of a Verilator build grows with the
       cell instances, because every instance gets its own scope. The
       build of bxm_mmul with its 16 lane netlists and
       the build of bxm_mmul with bxm_ksw passed 5 GiB during verilation
       and were stopped, and verilating the leaves once each as
       hierarchical blocks did not bring them under it. The bxm_ntt build
       with one netlist of each leaf (about 181,700 cell instances)
       peaked at 5.64 GiB of the 6 GiB that one gate-level build may take
       on the shared machine, while Verilator stayed resident beside the
       compile jobs. With the C++ compiled after Verilator has exited,
       bxm_bconv with its 8 lane netlists (about 273,400) peaked at
       3.6 GiB. bxm_ntt, bxm_sksc, bxm_mmul and bxm_ksw have not been
       built with every lane as a netlist since that change. Their lanes
       that run as RTL rely on the equivalence check of each leaf netlist
       against its RTL.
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
       In the block form of their layout, with the parent and block
       netlists of ``make synth-blocks`` (``GL_BLOCKS=1``), bxm_cmd and
       bxm_dma pass the stream, bxm_auto passes ``rotate_n4096_l2`` and
       bxm_spad passes ``ctmul_n4096_l2_t257``, and all four pass the
       reset check (``make gl GL_UNIT=<unit> GL_BLOCKS=1 BUILD=reduced``).
       With their block netlists (``GL_BLOCKS=1``), bxm_bconv and
       bxm_sksc pass the reset check and ``ctmul_n4096_l2_t257`` with
       every block and leaf as a netlist, and bxm_ntt passes both with
       every block and one instance of each leaf in each block netlist
       (``GL_LANES=1``).
   * - Block grids and block paths of the split units not checked in layout
     - ``make synth-blocks BUILD=reduced`` puts every block and parent of
       bxm_cmd, bxm_dma, bxm_auto, bxm_spad, bxm_bconv, bxm_sksc and
       bxm_ntt under 40,000 standard cells (largest: bxm_ntt_table with
       35,300 and the bxm_cmd parent with 32,249). The split costs cells,
       because a block keeps the logic that the constant inputs and
       unread outputs of its parent would remove (bxm_cmd grows from
       66,296 to 77,829). The grid that syn/pdn.tcl builds for a parent
       has run only in bxm_mmul and bxm_ksw, whose blocks are lane leaves
       and RAM macros, and the flow does not check that every macro's
       supply pins are joined. Paths between two blocks are timed only
       in the parent's run, against the blocks' Liberty models, and no
       parent of a split unit has run. The parent and block netlists of
       every split unit pass the gate-level reset check and one
       top-level case (``make gl GL_UNIT=<unit> GL_BLOCKS=1
       BUILD=reduced``), which checks their logic but not the layout.
   * - Some paths between the layout blocks of bxm_ntt pass logic on both
       sides of a block pin
     - The compute stage and the twiddle tables of bxm_ntt drive each
       other and the batch buffers from registers or from a select of
       registers. Three groups of paths still pass logic on both sides.
       The store read-ahead (store_fetch, store_row) and the retire and
       first-pass flags of bxm_ntt_port follow the scratchpad grant of
       the same cycle, which only a row of holding registers would
       remove. The pass order (pass_push), the table start (table_init)
       and the end of a kill drain (clear) are decoded in the parent from
       its own registers, the kill input and registered block flags. The
       butterfly results reach the buffer through the result select of
       bxm_ntt_compute and the bank select of the parent. Each block run
       budgets its side of these paths with the port delays of
       syn/bxm.sdc, and only the run of the bxm_ntt parent times them
       whole. No layout of the split has been run.
   * - Equivalence proofs of the bxm_ntt parent and bxm_ntt_compute fail on merged registers
     - ``make gl-equiv EQUIV_UNIT=ntt BUILD=reduced`` proves the three
       block netlists of bxm_ntt but fails on the parent. Each entry of
       ``ctx_logn_reg`` holds bits equal to the same entry of
       ``ctx_logn_code_reg``, and synthesis merges each such pair into one
       flip-flop. For entry 1 the flow's netlist names the two merged
       flip-flops after ``ctx_logn_code_reg`` and the RTL side after
       ``ctx_logn_reg``, so two cut points have no partner and ``dsec``
       stops before it starts. Every other register of the parent pairs
       up. The proof has to pair such merged registers by function, or
       keep them as registers as it does for unnamed ones, before it can
       decide the parent. The parent netlist passes its reset check and
       ``ctmul_n4096_l2_t257`` at gate level
       (``make gl GL_UNIT=ntt GL_BLOCKS=1 GL_LANES=1 BUILD=reduced``).
       On the present RTL, after the controls between the blocks of
       bxm_ntt were registered, the proof of bxm_ntt_compute fails the
       same way, because synthesis merged two stages of its
       ``op_loge_pipe_reg`` pipeline that hold equal bits, and the two
       tables and bxm_ntt_port pass (``make gl-equiv EQUIV_UNIT=ntt
       BUILD=reduced``, commit 6e52002).
   * - Younger job reads wait for the older job's checks
     - In ``kill_beside_ntt`` (``make case C=kill_beside_ntt
       BUILD=small``, seed 1) a one-limb add at N = 8,192, dispatched
       beside a PTMUL of four limbs at N = 8,192 and faulty in the second
       word of operand B, reported RANGE 71,077 cycles after its dispatch,
       while the PTMUL's checks passed 62,156 cycles after its own. The
       objects of the two jobs lie 8 MiB apart and both programs fit the
       scratchpad together (13 and 4 of 48 limb polynomials). In the
       same case a one-limb add at N = 4,096 beside a CTMUL of four limbs
       at N = 4,096, whose key is checked as it streams, reported RANGE
       197,883 cycles after its dispatch, against 191,963 for the CTMUL's
       checks. The younger job's reads therefore appear to wait
       for the older job's checks, a wait that the interface
       specification (section 3.3) does not name among the waits before
       a job's first read. It also means that no top-level case kills a
       younger job while the older one streams its key.
