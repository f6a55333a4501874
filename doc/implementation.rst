==========================
Brixham-FHE Implementation
==========================

Brixham-FHE is synthesized, laid out and checked at gate level with the
OpenROAD flow for ASAP7 at 400 MHz. Synthesis and layout read one flow
configuration, ``syn/config.mk``, and one constraint file,
``syn/bxm.sdc``. Both corners are used, the slow corner WC (SS, 0.63 V,
100 C) and the fast corner BC. Times are in picoseconds and the clock
period is 2,500 ps. Every figure below names the make target that
measured it and the commit it was measured or recorded on. The open
misses are kept in Brixham-FHE Known Issues.

1 Synthesis
===========

``make synth BUILD=large|small`` synthesizes each unit of one build at
full size and times it at the slow corner. The units run one at a time,
so the peak memory is that of the largest unit. bxm_top holds only
wiring between the units, so each unit is timed at its own ports with
the port budgets of section 3.3. Before timing, high-fanout nets are
buffered as placement would buffer them, and wire delay is not
estimated.

The lane leaves (bxm_ntt_bfly, bxm_mmul_lane, bxm_bconv_lane,
bxm_ksw_lane and bxm_mulred) have no build parameter. They are
synthesized and timed first, once for both builds, in
``build/syn/leaves``. Each leaf then writes an OpenSTA timing model of
its buffered netlist and a footprint abstract, and every unit keeps its
lanes as black boxes and is timed against those models. A path into a
lane is timed to the lane's first register, with a setup time that
includes the lane's own logic, and a path out of a lane starts at its
last register, so every path that crosses a lane boundary is timed.
A unit's cell count and area include one leaf netlist per lane.
``SYN_LEAF_VIEW=netlist`` links one copy of each leaf netlist per lane
instead, which fits the machine only for the small build. The two views
agree within a few tens of picoseconds (bxm_mmul on the small build
meets by +825 ps against the models and by +820 ps with the netlists
linked).

``syn/report.py`` prints the cells, area, worst setup slack, run time
and peak memory of each unit, and every path group that meets by less
than 300 ps, which is about what wire delay is expected to take after
placement. It fails on a missing or unreadable report or a failed step.
``make synth-all`` runs both builds, and
``make synth BUILD=<build> SYN_UNITS=<unit>`` reruns one unit with the
leaves already built.

1.1 Results
-----------

The results of ``make synth`` are listed below, with ``SYN_UNITS`` set
to the five leaves in one run and then to each unit alone. The commit is
the one that recorded the figures, the small build's first where the two
builds were recorded apart. The last column says whether the RTL of the
unit (its folder, or the leaf's own file) has changed since then, in
which case the row is the last measured state rather than that of the
present RTL. A leaf has the same netlist in both builds.

===================== ========= ========= ======== ========= ========= ======== ======== =========
Unit                  Small     Small     Small    Large     Large     Large    Commit   Unit RTL
                      cells     area um2  slack ps cells     area um2  slack ps          since
===================== ========= ========= ======== ========= ========= ======== ======== =========
bxm_ntt_bfly (leaf)   27,383    3,497     +432     same      same      same     c8138e4  unchanged
bxm_mmul_lane (leaf)  25,377    3,187     +489     same      same      same     c8138e4  unchanged
bxm_bconv_lane (leaf) 25,433    3,195     +670     same      same      same     c8138e4  unchanged
bxm_ksw_lane (leaf)   26,247    3,356     +773     same      same      same     c8138e4  unchanged
bxm_mulred (leaf)     24,292    2,980     +353     same      same      same     c8138e4  unchanged
bxm_regs              34,576    93,376    +1,339   37,261    93,953    +1,401   c8138e4  changed
bxm_cmd               150,612   18,492    +439     149,894   18,454    +338     c8138e4  changed
bxm_dma               86,439    24,015    +972     129,569   50,524    +1,069   c8138e4  changed
bxm_check             14,923    2,199     +1,452   19,136    2,841     +1,475   c8138e4  unchanged
bxm_spad              57,607    1,308,624 +1,150   251,733   5,236,083 +1,081   c8138e4  changed
bxm_ntt               1,064,383 141,131   +683     3,658,579 478,379   +423     c8138e4  changed
bxm_mmul              424,039   58,247    +847     1,690,518 225,709   +847     c8138e4  changed
bxm_bconv             1,050,350 156,744   +1,000   2,088,239 305,878   +1,000   c8138e4  changed
bxm_sksc              1,073,642 164,849   +751     2,088,072 330,568   +751     c8138e4  changed
bxm_ksw               433,432   63,410    +1,324   1,714,095 240,947   +1,312   c8138e4  changed
bxm_auto              87,738    16,128    +1,343   185,878   32,199    +1,097   c8138e4  changed
===================== ========= ========= ======== ========= ========= ======== ======== =========

Every unit meets the clock at the slow corner. The large bxm_mmul took
4.3 minutes at a peak of 4.1 GB, above the 3 GiB limit of the first
run, and was rerun alone (``make synth BUILD=large SYN_UNITS=mmul``).
Its worst path runs from a group's ``lane_mu`` register into a lane.
The RTL of every unit other than bxm_check differs from c8138e4. In
bxm_cmd, bxm_dma, bxm_spad and bxm_auto the block pins leave registers,
and in bxm_ntt the request of ``bxm_ntt_port`` and the micro-op input do.
bxm_dma also gates its AXI4 valids and readies with ``rst`` and its
ingest logic differs, and bxm_regs gates its AXI4-Lite valids and
readies in the same way. The micro-op ready of bxm_mmul, bxm_bconv,
bxm_sksc, bxm_ksw and bxm_auto is held low in reset, one gate each.
Four leaves have their worst path from the
modulus or accumulate input (``p``, ``acc_first``), which inside a unit
comes from a register. bxm_ksw_lane registers every input at its pin,
and its worst path now starts at ``q_reg``.

The large bxm_ntt took 6.6 minutes at a peak of 1.6 GB against the leaf
models, and its worst path runs from ``rd_data`` to ``load_data_reg``
in ``bxm_ntt_port``. Its 3,658,579 cells include the 64 bxm_ntt_bfly
and 68 bxm_mulred leaves at their leaf counts, which leaves about
254,000 of its own. The reduced bxm_ntt has 1,054,028 cells and
139,219 um2 and meets by +651 ps (``make synth BUILD=reduced
SYN_UNITS=ntt``, commit 3be0119).

The bxm_regs row was measured with the slot RAM as one RAM of AXI_DW
bits. With the slot RAM in banks (section 1.2), the small bxm_regs has
18,637 cells, 32 of them fakeram7_2048x39 macros, and 111,077 um2, and
it meets by +1,334 ps with its worst path from ``err_count_valid`` to
``err_reg`` (``make synth BUILD=small SYN_UNITS=regs``, commit 53b7630).
The large build has not been synthesized since the change.

1.2 Memories and arrays kept in flops
-------------------------------------

Every register array above 4,096 bits sits behind ``bxm_ram_sp`` or
``bxm_ram_tp``, which tile the platform's RAM macros, unless it is read
in many places in the same cycle. Each scratchpad bank of 24,576 words
of 43 bits is built from 24 fakeram7_2048x39 macros, 12 deep and 2
wide, because the one-port macros have no write mask. That makes 1,536
macros (5.15 mm2) in the large build and 384 (1.29 mm2) in the small
one. The slot RAM of bxm_regs is split into one bank per word of a load
beat, which takes 32 fakeram7_2048x39 macros (107,328 um2) in either
build. The composition and the macro shapes that the wrappers support
are given in Brixham-FHE Unit Interfaces and Micro-ops, sections 3.1,
4.1 and 9.

The arrays that stay in flops are listed below, with sizes at the large
build's parameters.

=================== ======================================= ============== ===================================
Unit                Array                                   Bits           Reason
=================== ======================================= ============== ===================================
bxm_auto            ``data_reg`` of both ``bxm_auto_sign``  3 x 4,608      every switch of the permutation
                    slices, ``upper_reg`` and ``lower_reg``                network reads its pair of words in
                    of the four ``bxm_auto_net`` slices                    one cycle
bxm_mmul            ``stage0_reg`` to ``stage3_reg``,       5 x 2,304      every lane's operand select reads
                    ``key_row_reg``                                        all five rows in one cycle
bxm_ksw             ``stage_a_reg``, ``stage_top_reg``      2 x 2,304      all lanes read both rows in the
                                                                           cycle the joined row arrives
bxm_spad            request registers of ``bxm_spad_arb``   8 x 2,304      all eight requesters are registered
                                                                           in every cycle
bxm_bconv, bxm_sksc base-conversion matrix ``mat_reg``      4,608 each     every MAC lane reads its entries in
                                                                           one cycle
bxm_ntt             ``base_reg`` of each ``bxm_ntt_table``  2,304 per held all 64 entries feed the twiddle
                                                            micro-op       lanes in every cycle
=================== ======================================= ============== ===================================

``SYNTH_MEMORY_MAX_BITS`` is raised to 4,608 for bxm_bconv and bxm_sksc
only, because the flow otherwise refuses their matrices.

2 Reduced build
===============

A unit of more than about 40,000 standard cells is laid out at the
reduced size, and split into blocks where its own logic stays above
that size (section 3.1). ``BUILD=reduced`` is a third parameter set of
the same RTL. It keeps every mechanism of the full-size design with
fewer lanes, limbs and queue entries, so each unit is small enough to
lay out and to run at gate level on the project's machines. Its values
are listed below, with the rule that keeps three of them from going
lower.

========== ====== ====== ======= =============================================
Parameter  Large  Small  Reduced Lower limit of the reduced value
========== ====== ====== ======= =============================================
LANES      64     16     16      the twiddle base table of bxm_ntt needs 16
AXI_DW     512    256    256
LOGN_MAX   14     13     12
LMAX       8      4      2
MAC_LANES  64     32     8
SPAD_DEPTH 24,576 24,576 12,288  48 LPs at N = 4,096 hold the 28 of a multiply
CMD_LPS    128    128    32      a power of two of at least the 30 LPs of a
                                 multiply at two limbs
UOP_DEPTH  4      4      2
UOP_TRACK  8      8      2
========== ====== ====== ======= =============================================

The values are ``PARAMS_reduced`` in ``syn/config.mk`` and in the
Makefile. ``make test BUILD=reduced`` runs lint, elaboration and the
cases of the reduced build, which are every operation at N = 4,096 with
one and two limbs, a multiply with t = 257 and the 200-job stream
(Brixham-FHE Verification, section 5.6). It is not part of
``make ci``. Its results on commit bdc86af are listed below, and all 17
checks passed.

==================== ===================================== =================
Check                Result                                CPU time
==================== ===================================== =================
Lint and elaboration pass                                  36 and 24 CPU-s
Testbench build      pass                                  498 CPU-s
13 operation cases   pass                                  2 to 5 CPU-s each
ctmul_n4096_l2_t257  exact, 141,374 cycles, lane use 95.3% 18 CPU-s
stream               pass, 86 bounds of at most 801 cycles 144 CPU-s
==================== ===================================== =================

3 Layout flow
=============

``make pnr UNIT=<unit> BUILD=small|large|reduced`` takes one unit or
block from RTL to a routed layout and writes the run to
``build/pnr/<size>_<unit>``. The flow is called twice in one timed
command, first for synthesis and then from floorplan to the final
report. Between the two, ``syn/layout_netlist.py`` removes the parameter
lists of black-box block instances, which the OpenROAD Verilog reader
rejects. Timing after routing is taken on extracted parasitics at WC and
BC. ``PNR_WRAP`` goes in front of the flow for a memory cap, and
``PNR_CORES`` sets the flow's cores. ``make pnr-all`` runs the list in
``PNR_RUNS`` one after another.

The false path on ``rst`` in ``syn/bxm.sdc`` holds through synthesis,
floorplan and placement only, where the reset is still one unbuffered
net. From clock tree synthesis on, ``syn/reset_timed.tcl`` removes it,
so the buffered reset tree is timed like any other input. A block
without a reset port has no exception to remove. Hold repair is left to
the flow.

3.1 Blocks and leaves
---------------------

A unit of fewer than about 40,000 cells is laid out whole, from the
small build. A larger unit is laid out at the reduced size, and a unit
whose own logic stays above the limit there is split into blocks. The
submodules named in its ``LAYOUT_BLOCKS_<unit>`` line of
``syn/config.mk`` (module names without the ``bxm_`` prefix) are laid out
first, each by its own ``make pnr UNIT=<block> BUILD=reduced``. A block
may name blocks of its own in the same way. Each block run also writes
a LEF abstract and a Liberty model per corner, and the parent's run
keeps its blocks as black boxes in synthesis and places them as hard
macros from those views, so only the parent's own logic is placed and
routed. The lane leaves (``LAYOUT_LEAVES``) are blocks too, but they
have no build parameter and are laid out at full size in
``build/pnr/full_<leaf>``.

A block other than a leaf is laid out with the parameters that its
instances have in the unit at that build. ``syn/block_params.py``
elaborates the unit with slang and reads them from the instances, and
the run stops if two instances differ, because one macro serves every
instance. A layout run of a submodule that no list names also stops, so
that nothing is laid out at its RTL defaults.

``make synth-blocks UNIT=<unit> BUILD=reduced`` runs the flow's
synthesis step as ``make pnr`` would, for each block of the unit and
then for the unit with its blocks as black boxes, in
``build/syn/blocks``. ``params.txt`` in each run folder keeps the
parameters it was synthesized with. ``syn/block_report.py`` prints the
standard cells and RAM macros of each run and fails on a missing
report, a failed step or more than ``BLOCK_CELLS`` (40,000) standard
cells.

The layout form of each unit is listed below. Own cells are the
standard cells that a run keeps after the flow's synthesis, without its
blocks and RAM macros, and a block's count is that of one instance.

=========== ======= ================ ========= ========= ====== ======== ==============================
Unit        Size    Run              Instances Own cells RAM    Commit   Measured by
                                                         macros
=========== ======= ================ ========= ========= ====== ======== ==============================
bxm_check   small   whole            1         15,099    0      ad3e0d3  ``make synth BUILD=small``
bxm_regs    small   whole            1         18,605    32     53b7630  ``make synth BUILD=small
                                                                         SYN_UNITS=regs``
lane leaves full    whole, one run             24,292 to 0      740be54, ``make synth``
                    each                       27,383           316dc82
bxm_mmul    reduced parent           1         15,539    18     035b1ab  ``make synth BUILD=reduced
                                                                         SYN_UNITS=mmul``
bxm_mmul    reduced bxm_mmul_lane    16        25,377    0      740be54  leaf
bxm_ksw     reduced parent           1         13,426    21     035b1ab  ``make synth BUILD=reduced
                                                                         SYN_UNITS=ksw``
bxm_ksw     reduced bxm_ksw_lane     16        26,035    0      740be54  leaf
bxm_cmd     reduced parent           1         34,201    0      724b976  ``make synth-blocks UNIT=cmd
                                                                         BUILD=reduced``
bxm_cmd     reduced bxm_cmd_sb       1         18,677    0      724b976  same run
bxm_cmd     reduced bxm_cmd_prog     1         8,983     0      724b976  same run
bxm_cmd     reduced bxm_cmd_dispatch 1         5,841     0      724b976  same run
bxm_cmd     reduced bxm_cmd_ctl      1         4,184     0      724b976  same run
bxm_cmd     reduced bxm_cmd_fetch    1         3,893     0      724b976  same run
bxm_cmd     reduced bxm_cmd_reject   1         2,907     0      724b976  same run
bxm_dma     reduced parent           1         25,692    12     1078c13  ``make synth-blocks UNIT=dma
                                                                         BUILD=reduced``
bxm_dma     reduced bxm_dma_ingest   1         33,170    0      1078c13  same run
bxm_dma     reduced bxm_dma_pool     1         19,489    20     1078c13  same run
bxm_dma     reduced bxm_dma_wr       1         18,310    3      1078c13  same run
bxm_auto    reduced parent           1         20,898    51     fc60a45  ``make synth-blocks UNIT=auto
                                                                         BUILD=reduced``
bxm_auto    reduced bxm_auto_sign    2         14,966    0      fc60a45  same run
bxm_auto    reduced bxm_auto_net     4         6,408     0      fc60a45  same run
bxm_spad    reduced parent           1         29,128    0      1078c13  ``make synth-blocks UNIT=spad
                                                                         BUILD=reduced``
bxm_spad    reduced bxm_spad_arb     1         9,076     0      1078c13  same run
bxm_spad    reduced bxm_ram_sp       16        412       12     1078c13  same run
bxm_bconv   reduced parent           1         18,901    28     3c78bfc  ``make synth-blocks UNIT=bconv
                                                                         BUILD=reduced``
bxm_bconv   reduced bxm_bconv_slice  8         6,248     0      3c78bfc  same run
bxm_sksc    reduced parent           1         5,055     33     3c78bfc  ``make synth-blocks UNIT=sksc
                                                                         BUILD=reduced``
bxm_sksc    reduced bxm_sksc_const   1         38,803    0      3c78bfc  same run
bxm_sksc    reduced bxm_sksc_slice   8         5,904     0      3c78bfc  same run
bxm_ntt     reduced parent           1         27,577    36     b103c0c  ``make synth-blocks UNIT=ntt
                                                                         BUILD=reduced``
bxm_ntt     reduced bxm_ntt_table    2         36,452    0      b103c0c  same run
bxm_ntt     reduced bxm_ntt_compute  1         25,063    0      b103c0c  same run
bxm_ntt     reduced bxm_ntt_port     1         20,619    0      b103c0c  same run
=========== ======= ================ ========= ========= ====== ======== ==============================

The slices of bxm_bconv and bxm_sksc place one bxm_bconv_lane each,
bxm_sksc_const places the fold multiplier (bxm_mulred), bxm_ntt_table
places two bxm_mulred, and bxm_ntt_compute places 16 bxm_ntt_bfly and
16 bxm_mulred. The two job controllers of bxm_cmd (bxm_cmd_job) stay in
the parent, because their parameters differ and one macro cannot serve
both. A block keeps the logic that its parent's constant inputs and
unread outputs would have removed, so a split unit has more cells than
the same unit synthesized whole (bxm_cmd 77,409 against 66,296).
bxm_sksc_const also selects the operands of each issue from its tables,
which took its ports from 4,522 to 330 bits at the reduced size and its
own cells to 38,803 (commit 1b475e4).
In bxm_cmd and bxm_auto every block output, and every output of the
parent's own logic toward a block, leaves a register with no logic
between the register and the pin, except the pins of bxm_cmd_ctl and
the inputs ``out_ready`` of bxm_cmd_fetch and ``req`` of bxm_cmd_prog
(Brixham-FHE Unit Interfaces and Micro-ops, sections 2.6 and 7.3, commit
724b976).

3.2 Power grid
--------------

The power grids are nested as listed below. A block keeps its signals
at or below its top strap layer, so the parent's straps above it reach
its supply pins. ``syn/pdn.tcl`` joins each macro from the strap layer
just above its highest supply pin, which is M4 for the RAM macros, and
stops the run when a macro's supply pins reach the top strap layer.

============================== ============================= =============== ==============
Run                            Grid                          Top strap layer Highest signal
                                                             and supply pins layer
============================== ============================= =============== ==============
Lane leaf                      platform block grid           M5              M5
                               (``BLOCK_grid_strategy.tcl``)
Block                          ``syn/pdn.tcl``               M5              M5
Block that places blocks       ``syn/pdn.tcl``               M6              M6
Unit that places blocks        ``syn/pdn.tcl``               M6              M7
Unit whose blocks place blocks ``syn/pdn.tcl``               M7              M7
============================== ============================= =============== ==============

The grid of a block or parent has followpin rails on M1 and M2, a ring
and straps on its top layers, and one macro grid for each group of
macros that share a supply pin layer. A parent's ring sits outside its
core, so the core is set 2 um inside the die (``CORE_MARGIN``).

The flow does not check that the grid reaches the supply pins of every
macro, so the final summary of every run checks each of them
(``syn/supply_pins.tcl``). A power or ground pin of a RAM or block macro
is joined when a special wire of the pin's own net on the pin's layer,
or a special via of that net with the pin's layer as its bottom or top
layer, touches or overlaps one of the pin's shapes. A via is taken at its
outline. The summary gives the macros, the supply pins checked and the
pins not joined, and lists each pin not joined by instance, pin and net.
``syn/layout_report.py`` fails the run on a pin not joined, on a macro
without supply pins, and on a missing count or one that disagrees with
the pins listed. ``make pnr-supply ODB=<database>`` runs the same check
on one database of a run from its power grid on, so the grid of a parent
can be checked before placement, and fails on a pin not joined.

The check was run with ``make pnr-supply`` on commit 67b02d5, on copies
of the databases of the section 4 runs listed below. Two copies had the
special wires and vias of one supply net removed inside one macro, on
the layers that touch its pins, to open one pin.

=============================== =============== ====== =========== ========== ======
Database                        Copy            Macros Supply pins Not joined Result
=============================== =============== ====== =========== ========== ======
bxm_ksw, ``5_1_grt.odb``        as run          37     74          0          pass
bxm_ksw, ``5_1_grt.odb``        VDD removed at  37     74          1          fail
                                one RAM macro
bxm_mmul, ``5_1_grt.odb``       as run          34     68          0          pass
bxm_mmul, ``5_1_grt.odb``       VSS removed at  34     68          1          fail
                                one lane macro
bxm_mmul_lane, ``6_final.odb``  as run          0      0           0          pass
=============================== =============== ====== =========== ========== ======

Each failing copy listed only the pin whose wires were removed. The
whole summary step, ``syn/layout_summary.tcl`` with the check, was also
run again on a copy of the bxm_mmul_lane run through the flow's ``run``
target, and ``syn/layout_report.py`` passed it. A copy of that run whose summary
carried the macro count and check lines of the broken bxm_ksw database
was failed with the open pin listed, and so were copies with the check
lines left out or with a count of one and no pin listed. The parent
runs themselves have not been repeated with the check in place.

3.3 Port budgets
----------------

Every unit's ports meet other units' registers, so ``syn/bxm.sdc``
gives a fifth of the cycle to the far side in each direction. The port
delays are listed below.

========================== ================== ==================
Ports                      Maximum delay (ps) Minimum delay (ps)
========================== ================== ==================
Every input except ``clk`` 500                50
Every output               500                0
========================== ================== ==================

The far register is clocked like the run's own flops, so every run,
whether leaf, block, whole unit or parent, gives these delays from the
clock arrival at one of its own standard-cell flops
(``set_input_delay -reference_pin``, ``syn/port_budget.tcl``). The
timer works that arrival out at each corner on the clock tree the run
has at that step, so the slow and fast corners each get their own
latency. Before clock tree synthesis every arrival is ideal and the
first flop in name order serves. Once the tree is built,
``syn/cts_budget.tcl`` moves the reference to the flop with the median
slow-corner arrival before the flow repairs hold and setup, and the
SDC that each later step writes keeps it. The clock latency at both
corners and one port path per corner are written to
``6_clock_latency.rpt`` in the run's reports. A run with no flop of
its own gives its delays from the clock port.

The AXI ports of Brixham-FHE are ports of bxm_dma and bxm_regs, so the
runs of those two units are where their delays are checked. Both groups
get the delays above, as listed below, relative to ``clk`` at the
reference flop of the run that checks them.

=================== ======== ======== ======== ======== ======== =======================================
Port group          Unit     Input    Input    Output   Output   Checked by
                             min (ps) max (ps) min (ps) max (ps)
=================== ======== ======== ======== ======== ======== =======================================
AXI4 master         bxm_dma  50       500      0        500      ``make pnr UNIT=dma BUILD=reduced``,
(``m_aw*``,                                                      parent with its three blocks
``m_w*``, ``m_b*``,
``m_ar*``,
``m_r*``)
AXI4-Lite slave     bxm_regs 50       500      0        500      ``make pnr UNIT=regs BUILD=small``,
(``s_aw*``,                                                      whole
``s_w*``, ``s_b*``,
``s_ar*``,
``s_r*``)
=================== ======== ======== ======== ======== ======== =======================================

In bxm_dma the write address, write data and write response channels
run straight into bxm_dma_wr, so the parent's run times those pins
through the block's model and the block's own run checks the logic
behind them against the same delays. The read address and read data
channels are registered in the parent. Neither run has been made yet
(section 4), so these delays have not been checked on a layout.

A parent and its blocks agree on one rule: the parent's clock tree
reaches every flop inside a block at the time it reaches the parent's
own flops. A block's clock pin therefore receives the clock earlier than
the parent's flops by the block's insertion delay, the delay of the
block's own tree from its clock pin to its flops. That delay is carried
in the block's Liberty model as ``min_clock_tree_path`` (used at BC) and
``max_clock_tree_path`` (used at WC), which the flow's abstract step
writes from the block's routed tree. Clock tree synthesis in the parent
reads it, builds one tree for the block and RAM macros and one for the
parent's flops, and balances the two with the insertion delay added to
each block pin, which is the flow's default (no ``-no_insertion_delay``
in ``CTS_ARGS``). A block's inputs are then held for the 50 ps its run
assumed, plus the parent's wire and clock-to-output delay, and its
outputs have the setup time its run assumed. The RAM macros have no
tree of their own and are balanced to their clock pins.

The two sides of a block pin are checked in different runs. The
block's run checks the logic from its input pins to its registers and
from its registers to its output pins against the delays above. The
parent's run times every block pin in full at both corners through the
block's Liberty model, whose setup and hold values at each pin include
the block's own tree, so it checks the parent's logic and wires on the
other side and the arrival of its tree at the block's clock pin. The
parent's ``6_clock_latency.rpt`` ends with the worst hold path from one
of its registers into a block input at each corner and one line that
gives the clock arrival at that register, at the block's clock pin and
at the block flop that captures, which is the pin arrival plus the
block's insertion delay (``syn/block_clock.tcl``). The rule holds where
the register and the block flop are clocked within the tree's skew of
each other.

The two checks agree only where a block pin has logic on one side at
most. The rule for a pin between a block and its parent is therefore
that a block output leaves a register with no logic between the
register and the pin, and so does an output of the parent's own logic
toward a block input. The pins of bxm_dma and bxm_spad were checked
against it one by one on the elaborated design, and their registers and
the one group of pins left with logic (the grant of bxm_spad_arb) are
given in Brixham-FHE Unit Interfaces and Micro-ops, sections 3.1 and
5.7. Sections 2.1, 2.3 and 2.4 of that document give the pin registers
of bxm_ntt, bxm_bconv and bxm_sksc.

The platform's wire estimate for clock nets (51 ohm per um) is higher
than that of every routing layer from M2 up, while clock nets are
routed from M4 up. On a parent of about 580 um this made clock tree
synthesis see 350 to 450 ps of skew and repair hold against it, so a
parent estimates its clock wires on M5 (``syn/parasitics.tcl``,
``CLOCK_RC_LAYER``). Timing after routing is taken on extracted
parasitics, as for every run.

3.4 Floorplan
-------------

A leaf or block is floorplanned at ``CORE_UTILIZATION`` 35, and a unit
laid out whole or a parent at 40, with ``PLACE_DENSITY`` 0.50. bxm_cmd_sb
is floorplanned at 25 (``BLOCK_UTILIZATION_cmd_sb``), because its run at
35 was stopped in detailed routing with 784 router violations. The pin
placer keeps two tracks between pins on M4 and M5, so a block with many
ports and few cells can have more pins than its edges hold (PPL-0024).
``syn/block_floorplan.tcl`` runs before the floorplan of every block
other than a leaf and lowers the utilization until the edges of a
square die hold 1.25 pin slots per port plus the 64 slots lost at the
corners. ``syn/config.mk`` passes the pin layers to it again in
``BLOCK_PIN_LAYERS``, because the floorplan step does not keep
``IO_PLACER_H`` and ``IO_PLACER_V``. The macro placer stops with
MPL-0045 on a block that holds a single macro (the slices of bxm_bconv
and bxm_sksc, and bxm_sksc_const), because one cluster has no balanced
partition, so ``syn/macro_single.tcl`` places such a macro at the
centre of the core and fixes it before the placer runs, and the placer
then skips the step.

A parent's die is about 630 um on a side, so three more rules apply to
it. ``syn/clock_pin.tcl`` fixes ``clk`` at the middle of the bottom edge
before pin placement, so the tree does not spend its first few hundred
microns reaching the middle. Blocks are kept 20 um apart
(``MACRO_PLACE_HALO`` 10 10, against 2 2 elsewhere), because narrower
channels lose their rows to the macro grid halo and trap the cells
placed in them (DPL-0036). Clock tree synthesis runs with the flow's
sink clustering and its default macro clustering. The earlier setting of
eight macros over at most 400 um per cluster gave no better hold slack
once the clock wires were estimated on M5 (section 3.3).

3.5 Pass criteria
-----------------

A run passes when every signal net of two or more pins has wires, every
supply pin of every macro is joined to the grid (section 3.2), the
detailed router reports no DRC violation, and the worst setup and hold
slack are 0 ps or more at both WC and BC. ``syn/layout_summary.tcl``
writes the slack per corner, the cells, macros, areas, unrouted nets and
macro supply pins after the final report. ``syn/layout_report.py`` reads
that summary, the router's metrics, the hold buffers that the flow's
logs report and the ``/usr/bin/time`` record of the run, prints one row
per run and fails the run on a violation, a missing file or section, a
line it cannot parse, a flow exit status other than 0, or a run ended by
the out-of-memory killer or the memory limit.

4 Layout results
================

The latest run of every leaf, block and parent that has been laid out
is listed below. Cells are the standard cells of the final netlist
without fill and tap cells, and slack is in picoseconds. A run that did
not finish gives its cells after synthesis and the best figures it
reached, with the step in the result column. Each run was made by
``make pnr`` under a memory limit of 5 to 21.2 GiB with ``PNR_CORES`` 3 to
5, on a machine shared with other jobs, so wall times are long for the
cell counts.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Result
     - Cells
     - Die um2
     - Utilization
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Hold buffers
     - Wall time
     - Peak memory
     - Commit
     - Command
   * - bxm_check
     - small
     - pass
     - 17,779
     - 5,855
     - 45.2%
     - +1,123.6
     - +39.9
     - +1,613.1
     - +28.8
     - 0
     - 2,592
     - 45.0 min
     - 6.5 GB
     - 16cd543
     - ``make pnr UNIT=check BUILD=small``
   * - bxm_mulred (leaf)
     - full
     - pass
     - 23,742
     - 8,888
     - 35.0%
     - +258.4
     - +70.2
     - +1,195.2
     - +49.9
     - 0
     - 0
     - 62.6 min
     - 7.4 GB
     - 3c78bfc
     - ``make pnr UNIT=mulred``
   * - bxm_ntt_bfly (leaf)
     - full
     - pass
     - 26,896
     - 10,396
     - 35.2%
     - +299.3
     - +29.0
     - +1,200.2
     - +21.7
     - 0
     - 0
     - 64.9 min
     - 8.4 GB
     - 7dd1fec
     - ``make pnr UNIT=ntt_bfly``
   * - bxm_mmul_lane (leaf)
     - full
     - pass
     - 24,879
     - 9,490
     - 35.1%
     - +280.4
     - +37.4
     - +1,190.7
     - +26.2
     - 0
     - 0
     - 32.8 min
     - 8.1 GB
     - b57423f
     - ``make pnr UNIT=mmul_lane``
   * - bxm_ksw_lane (leaf)
     - full
     - pass
     - 25,897
     - 9,985
     - 35.3%
     - +616.4
     - +23.5
     - +1,627.9
     - +27.9
     - 0
     - 0
     - 28.7 min
     - 8.2 GB
     - c8138e4
     - ``make pnr UNIT=ksw_lane``
   * - bxm_bconv_lane (leaf)
     - full
     - pass
     - 25,016
     - 9,515
     - 35.2%
     - +565.3
     - +27.9
     - +1,328.5
     - +31.2
     - 0
     - 0
     - 20.4 min
     - 7.8 GB
     - c8138e4, settings of 00bc1b1
     - ``make pnr UNIT=bconv_lane``
   * - bxm_regs
     - small
     - ended by the memory cap in the first pass of detailed routing, twice: at 7 GiB and, restarted from global routing, at 13 GiB before 10% of the pass (the first attempt, before the slot RAM was banked, was stopped in global routing with 2.65% of its tiles overflowed)
     - 18,637 after synthesis, 18,906 instances at floorplan
     - 279,799 (529 um square)
     - 40% at floorplan
     - +58.5 after global routing
     - -12.4 after global routing, 5 endpoints at RAM data pins
     - 
     - 
     - 
     - 5,792 (5,517 in clock tree synthesis, 275 after global routing)
     - 32.5 min to detailed routing, 6.8 min in it
     - 13.7 GB in detailed routing
     - 2826dbf
     - ``make pnr UNIT=regs BUILD=small``
   * - bxm_cmd_reject
     - reduced
     - pass
     - 3,113
     - 1,242
     - 37.5%
     - +1,272.6
     - +10.8
     - +1,500.0
     - +25.8
     - 0
     - 217
     - 10.6 min
     - 2.2 GB
     - d2a99a6
     - ``make pnr UNIT=cmd_reject BUILD=reduced``
   * - bxm_cmd_fetch
     - reduced
     - pass
     - 5,967
     - 1,760
     - 45.6%
     - +789.9
     - +13.2
     - +1,434.7
     - +28.1
     - 0
     - 977
     - 21.8 min
     - 3.5 GB
     - d2a99a6
     - ``make pnr UNIT=cmd_fetch BUILD=reduced``
   * - bxm_cmd_ctl
     - reduced
     - pass
     - 6,630
     - 6,495
     - 11.0%
     - +900.4
     - +10.3
     - +1,308.4
     - +19.7
     - 0
     - 55
     - 28.0 min
     - 4.9 GB
     - 46b2d5a
     - ``make pnr UNIT=cmd_ctl BUILD=reduced``
   * - bxm_cmd_dispatch
     - reduced
     - pass
     - 7,668
     - 2,280
     - 42.3%
     - +957.8
     - +10.4
     - +1,431.3
     - +20.4
     - 0
     - 774
     - 25.3 min
     - 4.3 GB
     - 46b2d5a
     - ``make pnr UNIT=cmd_dispatch BUILD=reduced``
   * - bxm_cmd_prog
     - reduced
     - pass
     - 9,049
     - 3,188
     - 35.4%
     - +668.9
     - +40.2
     - +1,114.2
     - +35.0
     - 0
     - 3
     - 36.7 min
     - 3.9 GB
     - 46b2d5a
     - ``make pnr UNIT=cmd_prog BUILD=reduced``
   * - bxm_cmd_sb
     - reduced
     - ended by the run's 7 GiB memory cap in the second pass of
       detailed routing, 5,036 router violations after the first
     - 19,186 after synthesis
     -
     - 25% at floorplan
     - +800.7 after global routing
     - no violation in clock tree synthesis
     -
     -
     - 5,036
     - 0
     - 22.3 min
     - 7.4 GB
     - 8042411
     - ``make pnr UNIT=cmd_sb BUILD=reduced``
   * - bxm_auto_net
     - reduced
     - pass
     - 10,533
     - 4,140
     - 35.7%
     - +700.1
     - +89.5
     - +1,113.4
     - +51.3
     - 0
     - 0
     - 89.9 min
     - 4.5 GB
     - e8b1c90
     - ``make pnr UNIT=auto_net BUILD=reduced``
   * - bxm_auto_sign
     - reduced
     - pass
     - 15,700
     - 5,395
     - 38.6%
     - +252.8
     - +84.3
     - +873.9
     - +52.4
     - 0
     - 0
     - 93.0 min
     - 5.5 GB
     - e8b1c90
     - ``make pnr UNIT=auto_sign BUILD=reduced``
   * - bxm_sksc_slice (one bxm_bconv_lane)
     - reduced
     - pass
     - 6,017
     - 30,866
     - 35.2%
     - +546.4
     - +48.2
     - +1,327.3
     - +11.9
     - 0
     - 28
     - 18.4 min
     - 6.1 GB
     - 2826dbf
     - ``make pnr UNIT=sksc_slice BUILD=reduced``
   * - bxm_bconv_slice (one bxm_bconv_lane)
     - reduced
     - pass
     - 6,287
     - 31,066
     - 35.2%
     - +513.9
     - +60.2
     - +1,315.7
     - +34.8
     - 0
     - 0
     - 26.2 min
     - 6.5 GB
     - 2826dbf
     - ``make pnr UNIT=bconv_slice BUILD=reduced``
   * - bxm_ram_sp (scratchpad bank, 12 RAM macros)
     - reduced
     - ended by the memory cap in the first pass of detailed routing, at 6 GiB and, restarted from global routing, at 12 GiB at 60% of the pass (362 violations); a first start at 35% and 2 um halos stopped in clock tree synthesis (DPL-0036)
     - 412 after synthesis
     - 137,130 (370 um square)
     - 30% at floorplan, 8 um halos
     - +84.8 after global routing
     - no violation after global routing
     - 
     - 
     - 362 at 60% of the first pass
     - 256 (242 in clock tree synthesis, 14 after global routing)
     - 8 min to detailed routing, 7.1 min in it
     - 12.6 GB
     - dca3965
     - ``make pnr UNIT=ram_sp BUILD=reduced``
   * - bxm_spad_arb
     - reduced
     - ended by its 8 GiB memory cap at 10% of the first pass of detailed routing
     - 9,076 after synthesis
     - 27,203 (165 um square, sized for its 5,445 pins)
     - 9.07% at floorplan
     - +855.7 after global routing
     - no violation after global routing
     - 
     - 
     - 
     - 596 in clock tree synthesis
     - about 20 min
     - 8.4 GB
     - 7033162
     - ``make pnr UNIT=spad_arb BUILD=reduced``
   * - bxm_dma_wr
     - reduced
     - failed global routing with congestion (GRT-0116), 42,208 overflow
     - 18,310 after synthesis
     - 21,621 (147 um square)
     - 35% at floorplan
     - 
     - 
     - 
     - 
     - 
     - 
     - 25 min
     - 1.0 GB
     - 7033162
     - ``make pnr UNIT=dma_wr BUILD=reduced``
   * - bxm_sksc_const (one bxm_mulred)
     - reduced
     - ended by the run's 16 GiB memory cap at 70% of the first pass of detailed routing, with 4,158 router violations at that point (a first start under 12 GiB was ended at 20% of the same pass)
     - 38,803 after synthesis
     - about 39,300 core (14,138 um2 of cells and macro at 36%)
     - 35% at floorplan
     - +520.4 after global routing
     - +0.5 after global routing (repair's own figure)
     - 
     - 
     - 4,158 at 70% of the first pass
     - 135 (111 in clock tree synthesis, 24 after global routing)
     - 15.4 min of detailed routing
     - 16.8 GB
     - 2826dbf
     - ``make pnr UNIT=sksc_const BUILD=reduced``
   * - bxm_mmul (parent, 16 bxm_mmul_lane)
     - reduced
     - not routed: restarted from global routing under a 21.2 GiB limit,
       the first pass of detailed routing ended with 8,862 violations
       after 75.7 min, and the second pass had 7,412 at 10% after
       9.9 min, when the run was stopped by hand because it held the
       machine's memory (earlier starts were ended by limits of 12 and
       16 GiB, and one at 18 GiB was stopped at 10% of the first pass)
     - after synthesis, not recorded
     - 337,558 (581 um square)
     - 47.8% at floorplan
     - +405.3 after global routing
     - -0.6 after global routing
     -
     -
     - 8,862 after the first pass
     - 5,723 (4,869 in clock tree synthesis, 854 after global routing)
     - 86 min of detailed routing in the last start, three threads
     - 20.7 GB in the first pass, 21.5 GB resident in the second
     - c43650a
     - ``make pnr UNIT=mmul BUILD=reduced``
   * - bxm_ksw (parent, 16 bxm_ksw_lane)
     - reduced
     - stopped by hand at the start of detailed routing, which needs more
       memory than the run was given (bxm_mmul, above); clean after
       global routing
     - 31,796 instances at the last detailed placement
     - 383,454 core (623 um square)
     - 44.6% at floorplan, 70% macro packing
     - +35.8 after global routing
     - +0.1 after global routing (repair's own figure)
     -
     -
     -
     - 2,962 (2,353 in clock tree synthesis, 609 after global routing)
     - 50 min to global routing
     - 4.8 GB
     - c8138e4 with 70% macro packing (00bc1b1)
     - ``make pnr UNIT=ksw BUILD=reduced``
   * - bxm_bconv (parent, 8 bxm_bconv_slice)
     - reduced
     - stopped by hand in the hold repair after global routing, which had fixed 10 ps of 396 in 50 iterations; clock tree synthesis had closed hold on its own estimate
     - 20,254 instances at floorplan
     - 474,928 (689 um square)
     - 55% at floorplan, 75% macro packing
     - met after global routing (no setup violation)
     - -396.3 after global routing, 1,098 endpoints at slice ``x_data`` and ``y_data`` inputs, TNS -125.9 ns
     - 
     - 
     - 
     - 5,144 (4,989 in clock tree synthesis, 155 after global routing)
     - 30 min to the stop
     - 6.1 GB
     - 2826dbf with the power grid of 9b15f0c
     - ``make pnr UNIT=bconv BUILD=reduced``

The lane leaves are laid out on the platform's block grid, all five of
them now. The bxm_mulred and bxm_ntt_bfly rows are from runs with the
leaf RTL of commit 3c78bfc, on a machine whose eight cores were shared
with four to six other jobs, so their wall times are about twice those
of earlier leaf runs. The bxm_mmul_lane row comes from
a run on commit b57423f, whose leaf settings and lane RTL are those of
c43650a, and it repeats the figures of the earlier runs of that leaf.
The bxm_ksw_lane and bxm_bconv_lane rows are from runs on c8138e4 with
the settings of 00bc1b1, whose leaf settings are the same. The bxm_mmul parent ran on the settings
of c43650a (section 3.3) with the bxm_mmul RTL of b57423f, which is
unchanged there. Its worst hold slack after global routing, -0.6 ps at
BC, is on a lane's ``in_x`` input, and the flow repairs no hold after
detailed routing.

With its slot RAM banked by word, bxm_regs now clears global routing in
12 of the 30 extra iterations, where its first attempt was still at 16
after an hour. The die is 529 um on a side at 40%, almost all of it the
32 RAM macros, while the unit's own cells cover 2,707 um2. Its worst
hold path after global routing runs from ``acc_wdata_reg`` to a RAM data
pin, whose clock pin is reached through 596 ps of wire at a slew of
1.4 ns, because the clock tree of a whole unit is built without the
macro clustering and wire estimate of a parent. Detailed routing of
this die needs more than the 13 GiB the run was given. A die sized from
the macros at the parents' packing (section 3.4) would be about 425 um
on a side.

The bxm_bconv parent is the first parent of nested blocks, whose slices
place a lane, and needed the power grid fix of commit 9b15f0c for its
M6/M7 ring. Clock tree synthesis closed hold with 4,989 buffers on its
own wire estimate, but after global routing 1,098 slice data inputs
missed hold by up to 396.3 ps. The slice captures these inputs in its
own ``operand_a_reg`` ahead of the lane. The cause has not been traced.
One lead is the slice's Liberty views, which give a
``min_clock_tree_path`` of 139.6 ps and a ``max_clock_tree_path`` of
55.2 ps at BC, against 83.0 ps and 274.8 ps at WC, and which the
parent's clock tree synthesis balances against. Repair after global
routing gained about 10 ps in 50 iterations, and the run was stopped
there.

The sksc_const block held 4.9 GB at 10% and 10.0 GB at 20% of its first
detailed routing pass with three threads. The same database routed
with one thread held 4.5 GB at 10% and reached its 8 GiB cap (8.4 GB)
before 20%, so the router's memory grows with the part of the die
already routed and hardly with the thread count.

The clock of a parent register and of the block flop it feeds was read
with ``syn/block_clock.tcl`` on the bxm_mmul database after clock tree
synthesis (``4_cts.odb`` of the run above). On the worst hold path into
a lane, the group register was clocked at 785.5 ps and the lane flop at
930.3 ps at WC (lane clock pin 749.1 ps plus 181.2 ps of insertion
delay), and at 551.0 ps and 701.2 ps at BC (pin 606.5 ps plus 94.7 ps).
Clock tree synthesis balances the macro tree against the register tree
at their roots, so a lane flop and the group register next to it still
differ by the skew of the two trees, about 150 ps here, which hold repair
made up with the buffers in the table.

The bxm_ksw parent ran with the same settings and a memory cap of
18 GiB. Its worst setup path after global routing runs from the ``mu``
copy register of lane group 0 to the ``mu`` input of lane 0, where the
lane's model asks for 1,369 ps of setup, because ``mu`` enters the
first multiply of the lane's mod-down with no register at the lane's
pin. The lane's clock pin was reached 450 ps before the copy register
at WC, which is the lane's insertion delay of about 190 ps and 260 ps of
skew between the two trees. The worst hold path, -1.8 ps at BC, runs
from the ``rd_data`` input to a RAM macro of the join delay.

The BC setup slack of bxm_cmd_reject, +1,500.0 ps, is that of its path
from the ``t_done`` input to the ``cpl_image`` output, which the block
run times against both port budgets. Commit a181a03 removed the input,
and bxm_cmd_ctl places T_DONE itself. The pins of every block of bxm_cmd
and bxm_auto changed in commits a181a03 to 724b976, and none of these
blocks has been laid out again, so the rows above describe the earlier
RTL. The same holds for bxm_regs and bxm_cmd_fetch, whose AXI4-Lite
readies and ring-size masking changed after their runs (commits d2c5f1d
and 8a50750), and for their synthesis rows in section 1.1.

The blocks of bxm_dma, bxm_ntt and bxm_spad and every parent other than
bxm_mmul, bxm_ksw and bxm_bconv have not been laid out. The blocks of
bxm_cmd and bxm_auto were laid out before their pins were registered
(commits a181a03 and fc60a45) and have not run since.

5 Gate level
============

``make gl GL_UNIT=<units> BUILD=<build>`` puts the netlists of one or
more units into the top level in place of their RTL. It runs
``make gl-reset``, which starts the top level from X in Icarus with the
platform's ASAP7 cell models and checks that 120 named control outputs
of the pins and of every unit are known on each of the 64 cycles after
reset, and then ``make gl-case``, which runs the units' top-level cases
in Verilator against the reference model. bxm_check and bxm_regs run on
the small build, where they are laid out whole, and the other units on
the reduced build. The netlists come from the synthesis step of
``make synth`` by default, and ``GL_NETLIST`` and ``GL_LEAF_NETLISTS``
name others, such as the final netlists of a layout.

With ``GL_BLOCKS=1`` a split unit runs as ``make synth-blocks`` leaves
it, with the parent netlist in place of the unit and one netlist per
block serving every instance of that block. ``make gl-prep`` fails when
a block instance has parameters other than those its block run
recorded. With ``GL_LANES=<n>`` only the first n instances of each lane
leaf in each netlist take the leaf's netlist, and the others keep the
leaf's RTL, which the equivalence check of section 6 covers. The method,
the cases and the memory of these builds are described in Brixham-FHE
Verification, section 5.7. ``make gl-all`` runs the groups of
``GL_RUNS``. No gate-level target is part of ``make ci``.

5.1 Cases
---------

The latest top-level case of each unit netlist is listed below, with
the reset check of the same netlists. Standard cells (macros) are given
per netlist, the parent first, and a block's netlist serves all its
instances. A passing case is bit-exact with the reference model, and in
the stream every malformed job reports its own status. Build memory is
the peak of the Verilator build (the memory cgroup sampled every two
seconds, or the largest process where marked).

.. list-table::
   :header-rows: 1

   * - Unit and form
     - Build
     - Standard cells (macros)
     - Reset from X
     - Case
     - Build CPU time
     - Build memory
     - Case CPU time
     - Commit
     - Command
   * - bxm_check and bxm_regs, whole
     - small
     - 14,923, and 34,544 (32)
     - pass (3ece56d)
     - stream: pass
     - 393 CPU-s
     - 2.7 GiB
     - 204 CPU-s
     - 8680ee5
     - ``make gl GL_UNIT="check regs" BUILD=small``
   * - bxm_mmul, whole, all 16 lanes as netlists
     - reduced
     - 17,989 (18), plus 16 x 25,377
     - pass (8092eec)
     - ctmul_n4096_l2_t257: pass, 142,169 cycles
     - 998 CPU-s, 11.0 min wall
     - 5.35 GiB, largest process
     - 55 CPU-s
     - 8092eec
     - ``make gl-case GL_UNIT=mmul BUILD=reduced GL_JOBS=2``
   * - bxm_ksw, whole, lane 0 as netlist
     - reduced
     - 13,398 (21), plus 26,247 for one lane
     - pass with all 16 lanes (8092eec)
     - rotate_n4096_l2: pass, 34,797 cycles
     - 191 CPU-s, 2.2 min wall
     - 1.04 GiB, largest process
     - 3 CPU-s
     - 8092eec
     - ``make gl-case GL_UNIT=ksw GL_LANES=1 BUILD=reduced``
   * - bxm_ksw, whole, all 16 lanes as netlists
     - reduced
     - 13,398 (21), plus 16 x 26,247
     - pass (8092eec)
     - rotate_n4096_l2: pass, 34,797 cycles
     - 1,096 CPU-s, 11.7 min wall
     - 5.46 GiB, largest process
     - 18 CPU-s
     - 8092eec
     - ``make gl-case GL_UNIT=ksw BUILD=reduced GL_JOBS=2``
   * - bxm_bconv, whole, lane 0 as netlist
     - reduced
     - 69,524 (28), plus 25,433 for one lane
     - pass (407ef07)
     - ctmul_n4096_l2_t257: pass
     - 496 CPU-s
     - 1.9 GB, largest process
     - 27 CPU-s
     - 407ef07
     - ``make gl GL_UNIT=bconv GL_LANES=1 BUILD=reduced``
   * - bxm_bconv, blocks, every slice and lane as netlist
     - reduced
     - 18,901 (28), 8 x 6,248, 8 x 25,433
     - pass (3c78bfc)
     - ctmul_n4096_l2_t257: pass, 142,472 cycles
     - 785 CPU-s, 13.1 min wall
     - 3.44 GiB, largest process
     - 44 CPU-s
     - 3c78bfc
     - ``make gl GL_UNIT=bconv GL_BLOCKS=1 BUILD=reduced``
   * - bxm_sksc, whole, one bxm_bconv_lane and the bxm_mulred as
       netlists
     - reduced
     - 85,381 (33), plus 25,433 and 24,292
     - pass (407ef07)
     - ctmul_n4096_l2_t257: pass
     - 771 CPU-s
     - 2.6 GB, largest process
     - 45 CPU-s
     - 407ef07
     - ``make gl GL_UNIT=sksc GL_LANES=1 BUILD=reduced``
   * - bxm_sksc, whole, all 8 bxm_bconv_lane and the bxm_mulred as
       netlists
     - reduced
     - 87,884 (33), plus 8 x 25,433 and 24,292
     - pass (8092eec)
     - ctmul_n4096_l2_t257: pass, 142,169 cycles
     - 915 CPU-s, 10.4 min wall
     - 4.32 GiB, largest process
     - 45 CPU-s
     - 8092eec
     - ``make gl-case GL_UNIT=sksc BUILD=reduced GL_JOBS=2``
   * - bxm_sksc, blocks, every block and leaf as netlist
     - reduced
     - 5,055 (33), 38,803, 8 x 5,904, 8 x 25,433, 24,292
     - pass (3c78bfc)
     - ctmul_n4096_l2_t257: pass, 142,472 cycles
     - 973 CPU-s, 13.4 min wall
     - 4.16 GiB, largest process
     - 58 CPU-s
     - 3c78bfc
     - ``make gl GL_UNIT=sksc GL_BLOCKS=1 BUILD=reduced``
   * - bxm_ntt, whole, one bxm_ntt_bfly and one bxm_mulred as netlists
     - reduced
     - 130,024 (36), plus 27,383 and 24,292
     - pass (3ece56d)
     - ctmul_n4096_l2_t257: pass, 141,374 cycles
     - 1,100 CPU-s
     - 5.64 GiB
     - 39 CPU-s
     - 717e4fd
     - ``make gl-case GL_UNIT=ntt GL_LANES=1 BUILD=reduced``
   * - bxm_ntt, blocks, one bxm_ntt_bfly and one bxm_mulred per block
       netlist
     - reduced
     - 27,577 (36), 2 x 36,452, 25,063, 20,619, plus 27,383 and
       3 x 24,292
     - pass (b103c0c)
     - ctmul_n4096_l2_t257: pass, 142,439 cycles
     - 735 CPU-s, 9.4 min wall
     - 3.85 GiB, largest process
     - 29 CPU-s
     - b103c0c
     - ``make gl GL_UNIT=ntt GL_BLOCKS=1 GL_LANES=1 BUILD=reduced``
   * - bxm_cmd, blocks
     - reduced
     - 32,249, 19,186, 9,198, 5,788, 4,238, 3,893, 2,857
     - pass (8b5ad9d)
     - stream: pass
     - 392 CPU-s
     - 1.61 GiB
     - 213 CPU-s
     - 8b5ad9d
     - ``make gl GL_UNIT=cmd GL_BLOCKS=1 BUILD=reduced``
   * - bxm_dma, blocks
     - reduced
     - 25,692 (12), 33,170, 19,489 (20), 18,310 (3)
     - pass (bac0af6)
     - stream: pass, 1,344,138 cycles
     - 345 CPU-s, 4.5 min wall
     - 1.81 GiB, largest process
     - 104 CPU-s
     - bac0af6
     - ``make gl GL_UNIT=dma GL_BLOCKS=1 BUILD=reduced``
   * - bxm_auto, blocks
     - reduced
     - 17,681 (51), 13,906, 10,728
     - pass (8b5ad9d)
     - rotate_n4096_l2: pass, 34,813 cycles
     - 398 CPU-s
     - 1.37 GiB
     - 7 CPU-s
     - 8b5ad9d
     - ``make gl GL_UNIT=auto GL_BLOCKS=1 BUILD=reduced``
   * - bxm_spad, blocks
     - reduced
     - 29,128, 9,076, 412 (12)
     - pass (bac0af6)
     - ctmul_n4096_l2_t257: pass, 142,434 cycles
     - 168 CPU-s, 2.0 min wall
     - 1.09 GiB, largest process
     - 8 CPU-s
     - bac0af6
     - ``make gl GL_UNIT=spad GL_BLOCKS=1 BUILD=reduced``

The builds of bxm_mmul, bxm_ksw and bxm_sksc with every lane as a
netlist ran in a 6 GiB memory cgroup with ``GL_JOBS=2``. Those of
bxm_mmul and bxm_ksw reached that limit only with page cache counted,
which the kernel reclaimed without ending a process, so the largest
process is given for all three. The resident memory of the whole
cgroup, sampled every two seconds, peaked at 5.35 GiB, 5.45 GiB and
4.27 GiB.

The block forms of bxm_bconv and bxm_sksc on commit 3c78bfc also ran in
a 6 GiB memory cgroup with ``GL_JOBS=2``. Their block and parent
netlists come from ``make synth-blocks UNIT=<unit> BUILD=reduced`` and
their leaf netlists from ``make synth SYN_UNITS="bconv_lane mulred"
BUILD=reduced``, both on the same commit. With page cache counted, the
cgroup peaked at 3.62 GiB and 4.39 GiB. Both cases took 142,472 cycles
from doorbell to completion, as the RTL does in ``make case
C=ctmul_n4096_l2_t257 BUILD=reduced`` on that commit.

The block form of bxm_ntt on commit b103c0c ran in a 6 GiB memory
cgroup with ``GL_JOBS=2`` and peaked at 4.01 GiB with page cache
counted. Its block and parent netlists come from ``make synth-blocks
UNIT=ntt BUILD=reduced`` and its leaf netlists from ``make synth
SYN_UNITS="ntt_bfly mulred" BUILD=reduced``, both on that commit. The
reset check compiled in 37 CPU-s at 2.45 GiB and ran in 17 CPU-s, and
the whole ``make gl`` took 10.8 minutes of wall time. The case took
142,439 cycles from doorbell to completion, as the RTL does in ``make
case C=ctmul_n4096_l2_t257 BUILD=reduced`` on that commit. The micro-op port checker is bound to the ports of bxm_ntt, so
it ran on the parent netlist's ports with no assertion failing. The case
aborts no job, so the kill checks of that checker were not exercised.

The block forms of bxm_dma and bxm_spad on commit bac0af6, whose block
pins leave registers, ran in the same way. Their block and parent
netlists come from ``make synth-blocks UNIT=<unit> BUILD=reduced
SYN_CORES=2`` on that commit, which took 159 CPU-s and 2.7 min of wall
time for bxm_dma and 53 CPU-s and 0.9 min for bxm_spad in a 4 GiB
cgroup, with a largest process of 0.38 GiB and 0.20 GiB. The resident
memory of the 6 GiB cgroup over the whole of ``make gl`` peaked at 1.78
GiB and 1.18 GiB. With the bxm_spad netlists the multiply took 142,434
cycles from doorbell to completion, as the RTL does in ``make case
C=ctmul_n4096_l2_t257 BUILD=reduced`` on that commit. With the bxm_dma
netlists the stream took 1,344,138 cycles in all, against 1,343,222 in
``make case C=stream BUILD=reduced``, with the RAM arrays and with the
macro models (``RAM=macro``) alike, while every result, status and noise
estimate is the same. A trace of the AXI valid and ready signals, added
to the testbench for this comparison only, shows the two runs equal up
to cycle 8,552. There the memory model makes its first random stall
decisions, and they differ while the engine's outputs are still equal.
The read and write channels of the memory model draw from one generator
in two processes on the same clock edge, so the order in which a
Verilator build runs those processes decides which channel gets which
number. The first difference therefore arises in the testbench, not in
the netlists.

The bxm_spad netlist runs the multiply rather than the stream, because
the stream's scratchpad bit flips reach into the RTL bank wrappers that
its netlist has flattened. A copy of the bxm_auto_net netlist with one
NAND2 cell of its level 3 data path changed to AND2, named with
``GL_BLOCK_NETLISTS``, fails rotate_n4096_l2 with 16,385 result words
differing, so the block netlists are on the checked path.

5.2 Reset from X
----------------

The reset checks with every lane leaf of a unit as a netlist are listed
below. Compile memory is the peak resident memory of iverilog from
``times.txt`` of the run folder. bxm_ntt with all 36 leaf netlists has
about 1.05 million cells, so it runs with one instance of each leaf as
a netlist.

=================== ======= ============== ====================== ====== ========= ======== ======= =============================================
Unit                Build   Standard cells Leaf netlists          Result Compile   Run      Commit  Command
                            (macros)
=================== ======= ============== ====================== ====== ========= ======== ======= =============================================
bxm_check, bxm_regs small   14,923 and     none                   pass   16 CPU-s, 10 CPU-s 3ece56d ``make gl-reset GL_UNIT="check regs"
                            34,544 (32)                                  0.7 GB                     BUILD=small``
bxm_cmd             reduced 66,296         none                   pass   20 CPU-s, 8 CPU-s  08dff18 ``make gl-reset GL_UNIT=cmd BUILD=reduced``
                                                                         0.8 GB
bxm_auto            reduced 86,674 (51)    none                   pass   21 CPU-s, 11 CPU-s 08dff18 ``make gl-reset GL_UNIT=auto BUILD=reduced``
                                                                         1.0 GB
bxm_dma             reduced 84,947 (35)    none                   pass   22 CPU-s, 9 CPU-s  08dff18 ``make gl-reset GL_UNIT=dma BUILD=reduced``
                                                                         0.9 GB
bxm_spad            reduced 48,100 (192)   none                   pass   25 CPU-s, 8 CPU-s  08dff18 ``make gl-reset GL_UNIT=spad BUILD=reduced``
                                                                         0.7 GB
bxm_bconv           reduced 69,953 (28)    8 of 8 bxm_bconv_lane  pass   54 CPU-s, 39 CPU-s 700713c ``make gl-reset GL_UNIT=bconv BUILD=reduced``
                                                                         2.6 GB
bxm_sksc            reduced 87,884 (33)    8 of 8 bxm_bconv_lane, pass   36 CPU-s, 22 CPU-s 8092eec ``make gl-reset GL_UNIT=sksc BUILD=reduced``
                                           1 of 1 bxm_mulred             3.0 GB
bxm_mmul            reduced 17,989 (18)    16 of 16 bxm_mmul_lane pass   45 CPU-s, 26 CPU-s 8092eec ``make gl-reset GL_UNIT=mmul BUILD=reduced``
                                                                         3.9 GB
bxm_ksw             reduced 13,398 (21)    16 of 16 bxm_ksw_lane  pass   39 CPU-s, 30 CPU-s 8092eec ``make gl-reset GL_UNIT=ksw BUILD=reduced``
                                                                         4.0 GB
bxm_ntt             reduced 130,024 (36)   1 of 16 bxm_ntt_bfly,  pass   48 CPU-s, 26 CPU-s 3ece56d ``make gl-reset GL_UNIT=ntt BUILD=reduced
                                           1 of 20 bxm_mulred            1.9 GB                     GL_LANES=1``
=================== ======= ============== ====================== ====== ========= ======== ======= =============================================

The checks of commit 8092eec took 70 s (bxm_ksw), 72 s (bxm_mmul) and
59 s (bxm_sksc) of wall time, compile and run together. The reset checks
of the block forms are the Reset from X column of section 5.1.

6 Netlist equivalence
=====================

``make gl-equiv`` proves each lane leaf netlist of ``make synth`` equal
to its RTL with ABC's ``cec``, the flip-flops of both sides paired by
name. ``make gl-equiv EQUIV_UNIT=<units> BUILD=reduced`` proves the
block and parent netlists of ``make synth-blocks`` in the same way, each
at the parameters that its synthesis run recorded and with the blocks
and RAM macros that it places as black boxes on both sides. Each
netlist writes a PASS or FAIL line to ``build/equiv/results.txt``
(``results-<build>-<units>.txt`` for blocks), and the target fails on
any FAIL, an undecided proof included. The method is described in
Brixham-FHE Verification, section 5.7.

Only the flip-flops whose name both sides hold are cut and paired. A
flip-flop that one side names differently, or lacks, stays a register
with a zero start on both sides, and ``dsec`` then decides the proof.
Two cases arise. A flip-flop that drives no named wire, such as the
read register of a memory kept in flops, keeps an internal name that
the netlist writer renumbers. Two registers that hold equal bits are
merged by synthesis into one flip-flop, which either side may name
after the other register. Where ``dsec`` leaves a part of the miter
with no register in it undecided, that part is collapsed into BDDs.
The CRC-32C steps of bxm_dma_ingest and bxm_dma_wr, which are trees of
XOR gates that the netlist groups differently from the RTL, are decided
this way in under a second, while SAT sweeping did not decide them in
400 s.

The latest proof of each netlist is listed below. The proof time is
that of the ``cec`` or ``dsec`` step, followed by that of the BDD step
where there is one. A count of kept flip-flops holds for each side, and
``unpaired_flops.txt`` in the proof's folder names them.

================ ================ ======== ========== ==================== ==================== ============== ======= ========================================
Netlist          Parameters       Standard Flip-flops Black boxes          Result               Proof          Commit  Command
                                  cells                                                         time
================ ================ ======== ========== ==================== ==================== ============== ======= ========================================
bxm_ntt_bfly     none             27,383   1,355      none                 pass                 32.3 s         0d9757f ``make gl-equiv EQUIV_LEAVES="bconv_lane
                                                                                                                       mulred ntt_bfly"``
bxm_mmul_lane    none             25,377   979        none                 pass                 15.0 s         8092eec ``make gl-equiv EQUIV_LEAVES=mmul_lane``
bxm_bconv_lane   none             25,433   960        none                 pass                 15.6 s         3c78bfc ``make gl-equiv EQUIV_LEAVES="bconv_lane
                                                                                                                       mulred" BUILD=reduced``
bxm_ksw_lane     none             26,247   1,211      none                 pass                 19.5 s         8092eec ``make gl-equiv EQUIV_LEAVES=ksw_lane``
bxm_mulred       none             24,292   731        none                 pass                 17.0 s         3c78bfc as bxm_bconv_lane
bxm_bconv_slice  MW=36            6,248    1,188      1 bxm_bconv_lane     pass                 0.83 s         3c78bfc ``make gl-equiv EQUIV_UNIT=bconv
                                                                                                                       BUILD=reduced``
bxm_bconv        LANES=16,        18,901   3,898      8 bxm_bconv_slice,   pass                 2.95 s         3c78bfc as bxm_bconv_slice
                 MAC_LANES=8,                         28 RAM macros
                 LMAX=2
bxm_sksc_slice   MW=36            5,904    984        1 bxm_bconv_lane     pass                 0.85 s         3c78bfc ``make gl-equiv EQUIV_UNIT=sksc
                                                                                                                       BUILD=reduced``
bxm_sksc_const   LMAX=2, MW=36    38,803   5,940      1 bxm_mulred         pass with ``dsec``,  4.2 s          3c78bfc as bxm_sksc_slice
                                                                           4 flip-flops kept
bxm_sksc         LANES=16,        5,055    1,530      1 bxm_sksc_const, 8  pass                 0.41 s         3c78bfc as bxm_sksc_slice
                 MAC_LANES=8,                         bxm_sksc_slice, 33
                 LMAX=2                               RAM macros
bxm_ntt_table    LANES=16         36,452   5,079      2 bxm_mulred         pass                 9.7 s          b103c0c ``make gl-equiv EQUIV_UNIT=ntt
                                                                                                                       BUILD=reduced``
bxm_ntt_compute  LANES=16, BW=4   25,063   1,572      16 bxm_ntt_bfly, 16  pass with ``dsec``,  5.6 s          b103c0c as bxm_ntt_table
                                                      bxm_mulred           1 flip-flop kept
bxm_ntt_port     LANES=16, BW=4   20,619   1,947      none                 pass                 9.3 s          b103c0c as bxm_ntt_table
bxm_ntt          LANES=16,        27,577   3,186      2 bxm_ntt_table,     pass with ``dsec``,  0.57 s         b103c0c as bxm_ntt_table
                 LOGN_MAX=12                          bxm_ntt_compute,     1 flip-flop kept
                                                      bxm_ntt_port, 36 RAM
                                                      macros
bxm_cmd_sb       NQ=8, LLPS=32    19,186   1,159      none                 pass                 3.5 s          1ca3d66 ``make gl-equiv EQUIV_UNIT=cmd
                                                                                                                       BUILD=reduced``
bxm_cmd_prog     LLPS=32          8,561    505        none                 pass with ``dsec``,  9.8 s          1ca3d66 as bxm_cmd_sb
                                                                           24 flip-flops kept
bxm_cmd_dispatch none             5,788    457        none                 pass                 1.9 s          1ca3d66 as bxm_cmd_sb
bxm_cmd_ctl      none             4,238    360        none                 pass with ``dsec``,  0.05 s         1ca3d66 as bxm_cmd_sb
                                                                           1 flip-flop kept
bxm_cmd_fetch    AXI_DW=256       3,893    669        none                 pass with ``dsec``,  0.21 s         1ca3d66 as bxm_cmd_sb
                                                                           2 flip-flops kept
bxm_cmd_reject   DEPTH=4          2,857    477        none                 pass with ``dsec``,  0.03 s         1ca3d66 as bxm_cmd_sb
                                                                           6 flip-flops kept
bxm_cmd          the nine of the  32,808   5,877      bxm_cmd_sb,          pass with ``dsec``,  8.2 s          1ca3d66 as bxm_cmd_sb
                 reduced build                        bxm_cmd_prog,        8 flip-flops kept
                                                      bxm_cmd_dispatch,
                                                      bxm_cmd_ctl,
                                                      bxm_cmd_fetch,
                                                      bxm_cmd_reject
bxm_dma_ingest   LANES=16,        33,170   6,841      none                 pass with ``dsec``   18.5 s + 0.5 s bac0af6 ``make gl-equiv EQUIV_UNIT=dma
                 AXI_DW=256                                                and BDDs, 9                                 BUILD=reduced``
                                                                           flip-flops kept
bxm_dma_wr       LANES=16,        18,310   3,320      3 RAM macros         pass with ``dsec``   15.6 s + 0.3 s bac0af6 as bxm_dma_ingest
                 AXI_DW=256                                                and BDDs, 2
                                                                           flip-flops kept
bxm_dma_pool     DW=256, IDS=28,  19,489   3,406      20 RAM macros        pass                 4.2 s          bac0af6 as bxm_dma_ingest
                 SHARE=14,
                 FLOOR=6
bxm_dma          LANES=16,        25,692   4,093      bxm_dma_ingest,      pass with ``dsec``,  6.3 s          bac0af6 as bxm_dma_ingest
                 AXI_DW=256,                          bxm_dma_wr,          7 flip-flops kept
                 LOGN_MAX=12,                         bxm_dma_pool, 12 RAM
                 LMAX=2                               macros
bxm_auto_sign    POSITIONS=32,    13,906   1,152      none                 pass                 4.3 s          1ca3d66 ``make gl-equiv EQUIV_UNIT=auto
                 MW=36                                                                                                 BUILD=reduced``
bxm_auto_net     LOG_A=6, WIDTH=9 10,728   1,152      none                 pass                 1.4 s          1ca3d66 as bxm_auto_sign
bxm_auto         LANES=16,        17,681   2,348      2 bxm_auto_sign, 4   pass                 2.8 s          1ca3d66 as bxm_auto_sign
                 LOGN_MAX=12                          bxm_auto_net, 51 RAM
                                                      macros
bxm_spad_arb     LANES=16,        9,076    5,438      none                 pass                 0.50 s         bac0af6 ``make gl-equiv EQUIV_UNIT=spad
                 NREQ=8, IW=3,                                                                                         BUILD=reduced``
                 CLW=4
bxm_ram_sp       WIDTH=43,        412      46         12 RAM macros        pass                 0.01 s         bac0af6 as bxm_spad_arb
                 DEPTH=12288,
                 OUT_REG=1, AW=14
bxm_spad         LANES=16,        29,128   3,598      16 bxm_ram_sp,       pass                 10.5 s         bac0af6 as bxm_spad_arb
                 SPAD_DEPTH=12288                     bxm_spad_arb
================ ================ ======== ========== ==================== ==================== ============== ======= ========================================

The bxm_ksw_lane and bxm_mmul_lane netlists of the 8092eec proofs come
from the run of section 1.1 on that commit, and the bxm_ntt_bfly netlist
of the 0d9757f proof from ``make synth SYN_UNITS="bconv_lane mulred
ntt_bfly" BUILD=reduced`` on commit d2a99a6, with the same cell and
flip-flop counts. The bxm_bconv_lane and bxm_mulred netlists of the
3c78bfc proofs come from ``make synth SYN_UNITS="bconv_lane mulred"
BUILD=reduced`` on that commit. Each block and parent netlist comes from
``make synth-blocks UNIT=<unit> BUILD=reduced`` on a commit whose RTL of
that unit is unchanged at the commit of the proof, which for the 1ca3d66
proofs is b57423f and for the 3c78bfc, b103c0c and bac0af6 proofs is the commit
itself. Every flip-flop kept in those proofs drives no named wire, except
in two netlists. In bxm_cmd_prog synthesis merged bit 4 of
``count_reg`` and of ``d_st_reg``, named after ``d_st_reg`` on the RTL
side and after ``count_reg`` in the netlist. With every flip-flop paired
by name, as before commit 1ca3d66, ABC could not build the miter of that
netlist. In the b103c0c netlist of bxm_ntt_compute, synthesis merged bit 0 of
``op_index_pipe_reg[0]`` and of ``twiddle_index_reg``, which both load
``compute_op_reg``, named after ``op_index_pipe_reg`` on the RTL side and
after ``twiddle_index_reg`` in the netlist.

The proofs of commit bac0af6 ran in a 6 GiB memory cgroup. The four
bxm_dma proofs took 138 CPU-s and 2.2 min of wall time together, and
the three bxm_spad proofs 45 CPU-s and 0.7 min, each with a largest
process of 0.42 GiB. With the block pin registers of commit 1078c13,
bxm_dma_ingest went from 5,418 to 6,841 flip-flops and bxm_ram_sp from
3 to 46 (the 43-bit output register of ``OUT_REG``). The flip-flops
kept as registers are again only those that drive no named wire, and
every pin register was paired by name.

The netlists of bxm_ntt and bxm_ntt_compute synthesized from commit
6e52002 hold merged flip-flops (two bits of ``ctx_logn_reg`` and
``ctx_logn_code_reg`` in the parent, and two stages of
``op_loge_pipe_reg`` in bxm_ntt_compute) that are named after the other
register than on the RTL side. With every flip-flop paired by name,
ABC could not build their miters. With the flip-flops kept as registers, bxm_ntt passes with
3 kept in 0.75 s and bxm_ntt_compute with 1 kept in 5.1 s
(``make gl-equiv EQUIV_UNIT=ntt BUILD=reduced`` on a copy of 6e52002
with the ``syn/equiv.sh`` of 1ca3d66). The RTL of b103c0c no longer
holds those register pairs.

Copies of netlists with one cell changed fail as not equivalent. The
bxm_ntt_port and bxm_dma_wr copies were run on commit 1ca3d66, with
``EQUIV_NETLISTS`` naming a folder with the changed copy and the unit's
other netlists. A bxm_mulred netlist with one XNOR2 changed to XOR2
fails ``cec``. A bxm_ntt_port netlist with one XNOR2 changed to XOR2
fails ``cec``, which names the D inputs of 36 ``load_data`` flip-flops.
A bxm_dma_wr netlist with one XOR2 changed to XNOR2 four gates before
the D input of ``crc_run_reg[5]`` fails ``dsec`` in its simulation. The
6e52002 bxm_ntt netlist with the AO21 that drives the merged flip-flop
``ctx_logn_code_reg[1][0]`` changed to OA21 fails ``dsec``, with that
flip-flop kept as a register. ``dsec`` does not name the output that
differs.
