========================
Brixham-FHE Known Issues
========================

1 Open items
============

This list holds the tests that fail on the present design, the targets
that are not met, the checks that are incomplete and the features that
are not built. Work may land with open items, but a release has all its
features and no known data corruption or hang. A failing test stays in
the suite while its item is open. Each figure names the make target that
measured it, and the implementation document holds the detail of the
layout, synthesis and gate-level items.

1.1 Failing tests, misses and weaknesses
----------------------------------------

The tests that fail, the targets and layout runs that miss and the
weaknesses of the design are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``top_ctmul_n16384_l8_rb`` misses the 750,000-cycle target on the
       large build
     - With responses reordered and interleaved and 20% backpressure on
       every channel, the multiply takes 784,290, 784,266 and 783,875
       cycles for seeds 1, 2 and 3 (``make case C=ctmul_n16384_l8_rb
       BUILD=large SEED=<k>``). The result is exact and lane use is 96.7%.
       The read channel then delivers at most 0.8 beats per cycle, so the
       294,912 key beats need 368,640 cycles, and the compute that does
       not overlap the key stream must shrink by about 34,000 cycles.
       Without backpressure the job takes 680,591 cycles on every seed
       (``make case C=ctmul_n16384_l8 BUILD=large``).
   * - ``top_class_pairs_late`` expects RANGE and sees ECC
     - The case adds two operands at the build's largest size, puts
       q_(l-1) in the last word of B and flips two bits of every word of
       bank 5 12,000 cycles after the doorbell (``make case
       C=class_pairs_late BUILD=small``, and the same on the large
       build). It expects RANGE, on the reading that compute waits for
       every operand. The engine reports ECC with T_DETECT 12,747, from a
       row that bxm_mmul read long before B's last beat, because each
       compute micro-op starts once its own limb polynomials are in. The
       interface specification now says so (sections 3.3 and 7.2), so ECC
       is the first class found and the case's expected class depends on
       the compute schedule. The case stays in, failing.
       ``class_pairs_order`` flips the bank only after the beat that
       carries q_(l-1) and reports RANGE on both builds.
   * - Butterfly lane use below the 75% floor for a plaintext multiply
       of one limb at N = 4,096 on the large build
       (``lane_ptmul_n4096_l1_t17``)
     - The interface specification sets a floor of 75% on NTT_BUSY /
       NTT_CYCLES during the NTT phases of every job (section 3.5). A
       plaintext multiply of one limb at N = 4,096 and t = 17, alone on
       the large build with the slot at L = 8 and the memory model in
       order at 200 cycles of read latency, measures 2,048 of 2,830
       cycles (72.3%, ``make case C=ptmul_n4096_l1_t17 BUILD=large``,
       commit c427caf). Its data and cycle checks pass. At this size a
       pass of the large build is two batches of 32 rows, and the five
       transforms of this job mostly run alone in bxm_ntt, so the batch
       load and store and the twiddle-table build are not hidden behind a
       second transform. A lone forward transform takes about 540 cycles
       for 384 busy ones and a lone inverse about 730 for 448, and most of
       the inverse's wait is its table build, 163 cycles from its
       acceptance to its first butterfly. Every other case meets the
       floor. The lowest are the plaintext multiply of two limbs at 4,096
       of 5,446 cycles (75.2%, ``C=ptmul_n4096_l2``) and
       ``cpl_rule_crowd``, eight such multiplies, at 75.2%. Pairing the
       micro-ops of such a job in bxm_cmd's program order, building the
       group-scale tables one stage at a time, or adding table
       multipliers would each shorten the lone transform, and none has
       been tried.
       ``lane_class_pairs_late`` fails on both builds for another reason.
       That run stops at its data failure (``top_class_pairs_late``)
       before the NTT counters are read, so it has no lane verdict.
   * - Read rate of a lone LP with interleaved responses
     - A single LP with nothing queued behind it is read at 0.86 to 0.89
       beats per cycle from request to last beat (``make unit T=dma``).
       The memory model spreads its last bursts over every due ID and
       bxm_dma hands them out in address order, so they drain after the
       final beat arrives. Inside a stream of transfers, ingest and the
       key stream take one beat per cycle, and in-order returns give 0.99
       to 1.00.
   * - Layout of bxm_mmul not routed
     - At the reduced size, with its 16 lanes as macros and the parent's
       clock tree balanced to the lanes' insertion delay (Brixham-FHE
       Implementation, section 3.3), clock tree synthesis closed hold
       with 4,869 buffers and repair after global routing left a worst
       setup slack of +405.3 ps at WC and a worst hold slack of -0.6 ps
       at BC on a lane's ``in_x`` input, after 854 more buffers
       (``make pnr UNIT=mmul BUILD=reduced``, settings of commit
       c43650a). Detailed routing was started four times from that
       result. Limits of 12 and 16 GiB ended the first two, and the third
       was stopped at 10% of its first pass. The fourth, under a 21.2 GiB
       limit with three threads, finished its first pass in 75.7 minutes
       with 8,862 violations at a peak of 20.7 GB, held 21.5 GB in the
       second pass and was stopped by hand at 10% of that pass (7,412
       violations) because it left too little of the machine for any
       other work and its second pass ran slower than the first. Its
       figures are the best reached. The 581 um die with 34,509 nets
       needs more memory in detailed routing than one run can be given
       here beside other work, so a smaller parent (fewer lanes per
       run, or a die sized closer to its macros) is the next step. The
       flow repairs no hold after detailed routing, so the -0.6 ps may
       remain. A lane flop is clocked about 150 ps after the group
       register that feeds it, because clock tree synthesis balances the
       lane tree against the register tree only at their roots.
   * - Layout of bxm_ksw not routed
     - At the reduced size, with the lane input stage (commit c8138e4)
       and the macros packed at 70% (00bc1b1), repair after global
       routing left a worst setup slack of +35.8 ps at WC and a hold
       slack of +0.1 ps by the repair's own count, after 2,353 hold
       buffers in clock tree synthesis and 609 after global routing,
       mostly at the lanes' registered inputs (``make pnr UNIT=ksw
       BUILD=reduced``, 50 minutes to global routing, 4.8 GB). The run
       was stopped at the start of detailed routing, because the
       bxm_mmul parent, with a die of the same size, needed more than 20
       GB there. The first attempt under the same clock rule (settings
       of c43650a) missed setup by 65.1 ps at the lanes' ``mu`` inputs,
       before the lanes registered their inputs. At 75% packing the
       grown lanes left the macro placer no tiling (MPL-0003). Detailed
       routing of the parent has not been run to the end.
   * - Layout of bxm_cmd_sb not routed
     - At 35% utilization the block closed hold in clock tree synthesis
       with 2,245 buffers and was stopped by hand in detailed routing
       with 784 router violations left after the second optimization
       pass (``make pnr UNIT=cmd_sb BUILD=reduced``, commit 6e52002). At
       25% (commit 8042411) global routing left +800.7 ps of setup slack,
       the first pass of detailed routing ended with 5,036 violations,
       and the run was ended by its 7 GiB memory cap at 7.4 GB during
       the second pass, 22 minutes after its start. Since commit a181a03
       the block's outputs leave registers and the completion pick has
       moved out of it, so it has about 630 fewer input pins, and it has
       not been laid out again. Its range and version compares are
       unchanged, because their crowding comes from the 16 read trees
       over the count flops, and a compare one cycle ahead would need a
       second read per queue.
   * - Units and blocks not laid out
     - No unit that places blocks has passed ``make pnr``. All five lane
       leaves pass on the block grid, and so do bxm_bconv_slice and
       bxm_sksc_slice (commit 2826dbf). The first runs of bxm_ram_sp,
       bxm_spad_arb and bxm_dma_wr were ended by their memory caps in
       detailed routing (12 GiB at 60% of the first pass, and 8 GiB at
       10%) or failed global routing with congestion (bxm_dma_wr at 35%).
       Detailed routing needed 6 to 8.5 GB for every block that passed,
       and more than 12 GB for a bank of 12 RAM macros with 412 cells on
       a 370 um die, so its memory follows the die area more than the
       cell count. The other blocks of bxm_dma and bxm_ntt have no
       layout, and the blocks of bxm_cmd and bxm_auto
       passed before their pins were registered (a181a03, fc60a45) and
       have not run since. Every parent other than bxm_mmul, bxm_ksw and
       bxm_bconv has no layout. The runs that pass are listed in the
       implementation document.
   * - Layout of bxm_bconv not routed
     - The parent (8 slices and 28 RAM macros on a 689 um die) closed hold
       in clock tree synthesis with 4,989 buffers on its own wire
       estimate, met setup after global routing, and then had 1,098 hold
       violations at the slices' ``x_data`` and ``y_data`` inputs, worst
       -396.3 ps, TNS -125.9 ns (``make pnr UNIT=bconv BUILD=reduced``,
       commit 2826dbf with the power grid of 9b15f0c, first attempt).
       Repair gained about 10 ps in 50 iterations and the run was stopped
       by hand. The slice registers those inputs, and the cause has not
       been traced (Brixham-FHE Implementation, section 4). Detailed
       routing of a die this size also needs more memory than a run
       gets here (bxm_mmul, above).
   * - Layout of bxm_sksc_const not routed
     - The block (38,803 cells and one bxm_mulred) is clean after global
       routing, with +520.4 ps of setup slack and hold repaired by 135
       buffers (``make pnr UNIT=sksc_const BUILD=reduced``, commit
       2826dbf). Detailed routing was ended twice by the run's memory
       cap, at 12 GiB at 20% of the first pass and at 16 GiB (16.8 GB)
       at 70% of it, with 4,158 violations at that point. A run with one
       thread grew at the same rate, so the memory cannot be cut by
       threads. The bxm_sksc parent cannot run without this block.
   * - Layout of bxm_regs not routed
     - With the slot RAM banked by word (commit 53b7630) global routing
       converges, with +58.5 ps of setup slack and 5 hold endpoints at
       -12.4 ps after 5,792 hold buffers, on a 529 um die that is nearly
       all RAM macros (``make pnr UNIT=regs BUILD=small``, commit
       2826dbf). Detailed routing was ended by the memory cap at 7 GiB
       and, restarted from global routing, at 13 GiB before 10% of its
       first pass. The RAM clock pins are reached through long wires at a
       slew of 1.4 ns, which sets the hold paths. A die sized from the
       macros as for a parent, about 425 um, and the parents' clock
       settings are the next step.
   * - Full-size synthesis figures behind the RTL
     - ``make synth`` ran for every unit on both builds at commit c8138e4
       (Brixham-FHE Implementation, section 1.1). Since then every unit
       other than bxm_check has changed by register stages at its
       block pins or its micro-op port, and bxm_regs by its banked slot
       RAM, whose small build alone was synthesized again (18,637 cells,
       +1,334 ps, commit 53b7630). The other units have not been
       synthesized again at full size. Their blocks were synthesized at
       the reduced size by ``make synth-blocks`` on the commits named in
       Brixham-FHE Implementation, section 3.1, and every one is under
       40,000 cells. The reduced bxm_ntt figure is from commit 3be0119.
   * - Per-landing CPU time above its aim
     - ``.ci/run`` aims at about half an hour on 8 cores and at most about
       60 CPU-minutes. On a clean clone of commit 7f8930f with an empty
       ccache and nothing else running it took 11.8 minutes and 69.6
       CPU-minutes (large 25.9, small 26.7, mutants 16.1, formal 0.7,
       from the stage lines of ``.ci/run``). The two testbench builds
       (407 and 230 CPU-s), the unit benches, the cases of both builds and
       the mutant table take most of it. On two cores (``taskset -c 6,7
       make ci PAR=2``) the code of 2550b80, before its merge with the
       cases added since, took 31.9 minutes and 63.6 CPU-minutes, inside
       the 120-minute landing limit. The case simulations, about half of
       that, are untouched by the compile options. Commit 1f92099, with
       32 more cases, took 11.6 minutes and 74.4 CPU-minutes beside two
       layout runs, and commit 15bcc9e, with 5 more cases and the new
       block-pin registers, 17.6 minutes and 85.3 CPU-minutes beside two
       layout runs and a loaded machine. Commit c427caf, with 9 more cases
       and a lane verdict beside every case verdict, took 13.5 minutes and
       85.9 CPU-minutes beside two 2,000-job streams. Commit bee2848, with
       one more case per build and 44 more slot loads in the bxm_regs
       bench, took 16.6 minutes and 128.3 CPU-minutes with nothing else
       running, so about 65 minutes are expected on two cores. The added
       tests take well under one CPU-minute of the increase, and the rest
       (its testbench builds alone took 555 and 297 CPU-s) was not traced
       to a cause.
   * - Gate-level case of bxm_ntt runs with one netlist per leaf
     - The requirement is one passing top-level case per unit netlist.
       bxm_ntt passes its case with one instance of each lane leaf as a
       netlist and the other lanes as RTL (``make gl-case GL_UNIT=ntt
       GL_LANES=1 BUILD=reduced``), and the RTL lanes rely on the
       equivalence proof of each leaf netlist. That build peaked at 5.64
       GiB of the 6 GiB that one gate-level build may take. bxm_mmul,
       bxm_ksw and bxm_sksc pass with every lane as a netlist at 5.35,
       5.46 and 4.32 GiB (``make gl-case GL_UNIT=<unit> BUILD=reduced
       GL_JOBS=2``, commit 8092eec), and bxm_bconv with all 8 lane
       netlists at 3.6 GiB. ``make gl-all`` still runs bxm_mmul, bxm_ksw
       and bxm_sksc with one lane per leaf, because the full builds fit
       only a 6 GiB limit with little margin. The block form of bxm_ntt,
       with its parent and block netlists and one netlist per leaf,
       passes its case and the reset check on commit b103c0c at a largest
       process of 3.85 GiB (``make gl GL_UNIT=ntt GL_BLOCKS=1 GL_LANES=1
       BUILD=reduced``).
   * - Gate-level reset check of bxm_ntt with one netlist per leaf
     - bxm_ntt passes ``make gl-reset GL_UNIT=ntt GL_LANES=1
       BUILD=reduced``. With all 36 leaf netlists it has about 1.05
       million cells, 2.4 times bxm_ksw, whose reset check took 4.0 GB
       (``make gl-reset GL_UNIT=ksw BUILD=reduced``), so it was not tried
       within 6 GiB. Every other unit passes the reset
       check with every leaf as a netlist.
   * - Gate-level bxm_spad runs the multiply only
     - The 200-job stream flips scratchpad bits through the RTL bank
       wrappers, which the bxm_spad netlist flattens, so the netlist runs
       ``ctmul_n4096_l2_t257`` alone (``make gl-case GL_UNIT=spad
       BUILD=reduced``).
   * - Scratchpad commands read a copy under the macro models
     - With ``RAM=macro`` the commands ``spad_snapshot``,
       ``spad_flip_written`` and ``spad_expect_scrubbed`` read each word
       through ``peek_word``, which returns a simulation copy of every
       word written through the wrapper, because the macro tiles cannot
       be indexed by a variable. A fault that changed a macro's contents
       without a write through the wrapper would not be seen. ``make unit
       T=ram`` checks the copy against its reference array, and the job's
       reads still come from the macros.
   * - Completion bounds proved on a model of the jobs and of bxm_dma
     - ``make formal`` proves the control-write bounds of the interface
       specification (section 3.5) with bxm_cmd_job and bxm_cmd_issue
       modelled by their kill and write-back sequence and bxm_dma by a
       queue that answers in issue order (Brixham-FHE Verification,
       section 6.3). No bound from a kill to the end of the job's DMA
       traffic is proved, and the completion rules at the ports are
       derived from the proved count and the structure of bxm_dma.
   * - Completion rules at the ports not reached at eight other control
       writes
     - The figures below are from ``make case C=<case> BUILD=<build>``,
       seed 1, at commit f14d37b. The most other control writes between a
       result header and its completion is 6, reached by ``cpl_rule_crowd``
       on both builds with four rejected completions, the other job's
       invalidating header and one rejected completion taken after t_H.
       Reaching 8 would need more writes than the sources can have open at
       once. The reject queue holds four commands with one verdict waiting
       behind them, and the other job has one write open at a time. Its
       result header cannot fall in the interval, because its body cannot
       all be issued while bxm_dma holds 32 writes that retire in order.
       Intervals with body bursts now have counted cycles. The most is 31
       bursts with 3 counted cycles and 4 other control writes
       (``cpl_rule_bodies`` and ``cpl_rule_crowd`` on the large build, 30
       bursts on the small build), against 1,120 to 1,152 cycles allowed.
       ``cpl_rule_busy`` still holds the most bursts in one interval (41 on
       the large build at commit a69db60), with no counted cycle. No
       completion of these cases had more than 8 counted cycles, so
       neither the allowance of 8 cycles per write nor that of 32 per body
       burst is approached. No case checks the rules beside an aborted job
       or a software reset, under which they do not hold.
   * - Block grids and paths between blocks of the split units not checked
       in layout
     - ``make synth-blocks BUILD=reduced`` puts every block and parent
       under 40,000 cells (largest bxm_sksc_const with 38,803 at commit
       3c78bfc, bxm_ntt_table with 36,452, the bxm_cmd parent with 34,201
       and bxm_dma_ingest with 33,170). The parent power grid has run only in
       bxm_mmul and bxm_ksw, whose databases after global routing have
       every macro supply pin joined (``make pnr-supply``, Brixham-FHE
       Implementation, section 3.2). Paths between blocks are timed
       only in a parent run, and no parent of a split unit has run. In
       bxm_bconv and bxm_sksc every signal that crosses a block pin, the
       resets included, now leaves a register (Brixham-FHE Unit
       Interfaces and Micro-ops, sections 2.3 and 2.4, commit 1b475e4).
       The same now holds in bxm_ntt (commit b103c0c), bxm_dma and
       bxm_spad (1078c13), and bxm_cmd and bxm_auto (724b976), except for
       the pins listed in the unit descriptions with their reasons: the
       grant of bxm_spad_arb, which the interface gives in the cycle of
       the request, the pins of bxm_cmd_ctl, whose control-write bounds
       have no spare cycle, the ``out_ready`` of bxm_cmd_fetch and the
       ``req`` of bxm_cmd_prog. No parent layout confirms these paths.
   * - Checkers of bxm_regs, bxm_cmd and bxm_ntt run only in their unit
       benches
     - The bound checkers in ``bxm_regs_sva.sv``, ``bxm_cmd_sva.sv`` and
       ``bxm_ntt_sva.sv`` are compiled only by ``make unit T=regs``,
       ``T=cmd`` and ``T=ntt``. Among them are the AXI4-Lite write-order
       assertions, the HEAD and TAIL bounds after a resize and the two
       assertions of the bxm_ntt batch buffers that no butterfly writes
       a row after its store has read it and that no operand is read
       before its row is loaded. The top-level cases check the register
       reads and every result against the reference model but do not
       evaluate these assertions. ``bxm_ntt_sva.sv`` and
       ``bxm_top_sva.sv`` both bind the micro-op port checker into
       bxm_ntt, so the unit file cannot be added to the top-level list
       until that bind is kept in one place. The ring-fetch proof
       (``make formal``) fixes the ring sizes, so a resize is checked only
       by ``make unit T=cmd`` and the ``ring_resize`` case.
   * - Cycle counts of cases with random stalls depend on the build
     - The read and write channels of the AXI4 memory model draw their
       stalls from one generator in two processes on the same clock edge,
       so the order in which a Verilator build runs those processes
       decides which channel gets which number. The bxm_dma netlists ran
       the reduced stream in 1,344,138 cycles against 1,343,222 for the
       RTL (``make gl GL_UNIT=dma GL_BLOCKS=1 BUILD=reduced``, commit
       bac0af6), with every result, status and noise estimate equal, and
       a trace showed the first difference in the memory model's stalls.
       Results are not affected, but a cycle figure of such a case holds
       for one build of the testbench only. A generator per channel would
       remove the dependence.
   * - Exhaustive Shenoy-Kumaresan sweep outside CI
     - ``make unit T=sksc`` checks every integer of the exact range and a
       pair sweep at 10 bits. The sweep over all 147,413,303 residue
       tuples of three primes below 2^10 takes about 18 minutes and runs
       only with ``make sksc_full``.
   * - Oversized programs reachable only in the unit bench
     - The slot load limits the size of B to L + 2, so no loaded slot
       yields a program larger than the scratchpad, and the limb-count
       rule for such jobs is tested only by ``make unit T=cmd``.
