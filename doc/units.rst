=========================================
Brixham-FHE Unit Interfaces and Micro-ops
=========================================

The eleven units of Brixham-FHE exchange micro-ops, scratchpad rows,
slot constants and DMA transfers over the signals given here. Field
positions are held in ``rtl/include/bxm_defs.vh`` and the units' own
include files. The ports, registers, memory formats and status codes
seen from outside are given in the interface specification.

1 Conventions
=============

Every unit runs on ``clk`` and takes one active-high synchronous reset,
``rst``. The top drives the units' ``rst`` with the pin reset ORed with
``soft_clear``, a register of bxm_regs that is high for the one cycle of
the clear step of a software reset, so a software reset returns every
unit to its reset state after the engine has quiesced. bxm_regs itself
takes the pin reset alone. Handshakes are valid and ready. A transfer happens in a cycle
in which both are high, valid never waits for ready, and the payload is
stable while valid is high and ready is low. Pulses are one cycle wide.

Two jobs can be in flight. Inside the engine a job is named by its
in-flight index ``job`` (one bit), which bxm_cmd assigns at dispatch and
frees only after the job's abort or completion has drained. The host's
tag appears only in the completion entry. Kills, flushes, DMA ownership
and scoreboard entries all use the in-flight index.

The build parameters seen by every unit are listed below.

========== ===== ===== =============================================
Parameter  Large Small Meaning
========== ===== ===== =============================================
LANES      64    16    butterfly lanes, scratchpad banks, row width
AXI_DW     512   256   AXI4 data width
LOGN_MAX   14    13    largest log2 N
LMAX       8     4     largest q limb count
MAC_LANES  64    32    bconv and sksc multiply-accumulate lanes
========== ===== ===== =============================================

2 Datapath unit port
====================

bxm_ntt, bxm_mmul, bxm_bconv, bxm_sksc, bxm_ksw and bxm_auto share the
port shape below. bxm_cmd issues a micro-op only when its scoreboard
counts are reached, so a unit never checks data dependencies itself.

=============== === ============ ==========================================
Signal          Dir Width        Meaning
=============== === ============ ==========================================
uop_valid       in  1            micro-op offered
uop_ready       out 1            unit accepts it
uop             in  BXM_UOP_W    micro-op
uop_done        out 1            oldest accepted micro-op finished
kill_valid      in  1            drop every micro-op of ``kill_job``
kill_job        in  1            in-flight index to drop
kill_ack        out 1            pulse once ``kill_job`` has no state left
=============== === ============ ==========================================

``uop_ready`` is low in every cycle in which ``rst`` is high, the first
reset cycle included, because it is decoded from ``rst`` as well as from
the unit's state. A micro-op offered in the first cycle after reset can
be taken in that cycle. The path from ``rst`` to ``uop_ready`` stays in
the unit's parent and crosses no block pin. The micro-op port checker
``bxm_uop_port_sva`` is bound to each of these units and asserts this
rule, the stable payload of section 1 and the rules on ``uop_done`` and
``kill_ack`` below (Brixham-FHE Verification, section 1.4).

A unit may accept a new micro-op while earlier ones are still in its
pipeline, and ``uop_done`` pulses once per accepted micro-op, in
acceptance order. A micro-op is finished when its last scratchpad write
has been granted. The scratchpad applies requests in grant order, so a
read granted after that write sees the new data.

On ``kill_valid`` the unit stops the killed job's micro-ops at the next row
boundary, discards their results, sends no ``uop_done`` for them and
pulses ``kill_ack`` within 100 cycles. A unit never waits for DMA data
after a kill. A kill of a job the unit holds nothing of is acknowledged
as well.

The micro-op fields are the job, the unit's operation, up to two source
LPs and a destination LP (physical LP indices), the modulus index into
the slot, the log2 N code, the slot, the job's limb count, a limb index,
an LP count and a 32-bit auxiliary field. All units use JOB, OP,
LOGN and SLOT. The other fields and the operation codes of each unit
are given below, and a field not named for a unit is ignored by it.
LP ranges are consecutive physical LPs.

2.1 bxm_ntt
-----------

bxm_ntt transforms LP SRC0 into LP DST, which may be the same LP,
modulo the slot modulus with index MI. Its operations are listed below.

==== ======== ==============================================================
Code Name     Operation
==== ======== ==============================================================
0    FWD      forward NTT, natural-order input, bit-reversed output
1    INV      inverse NTT, bit-reversed input, natural output, scaled by N^-1
2    FWD_RED  one conditional subtraction of the modulus, then FWD
3    FWD_LIFT plaintext coefficient m below t lifted to m or m - t, then FWD
==== ======== ==============================================================

FWD_RED takes key-switch digits, which are below 2^36 but not yet
reduced modulo the target prime. FWD_LIFT reads t from the slot. The
load transforms need only p and t, the first constants fetched, so the
loads of these micro-ops start before the other constants arrive.

bxm_ntt takes every micro-op into an input register, and ``uop_ready``
is high in each cycle in which that register is empty and ``rst`` is
low. It therefore depends on no other unit input, neither ``uop_valid``,
nor the offered micro-op, nor ``kill_valid``. The unit holds up to two
micro-ops, both of one job, each in its own context. The input register hands
its micro-op to a free context when no kill is draining and the
micro-op's job is that of the held micro-ops, or nothing is held. A
micro-op of the other job waits there until every held micro-op has
retired. ``uop_ready`` is low in the cycle after each acceptance, so
the unit takes at most one micro-op every two cycles and has at most
three open, two held and one waiting. A micro-op reaches its context
one cycle after its acceptance.

``ntt_active`` leaves a register that is loaded from the next state of
the contexts and of the kill flush. It is high in exactly the cycles in
which a micro-op is held or a kill drains.

Each pass moves batches of 32 rows from the scratchpad into a local
buffer, runs its stages there and writes the batch back. There are two
buffers, one for the butterflies and one for the scratchpad port, and
each holds two copies of a batch. A stage reads one copy and writes the
other. The two rows of a butterfly beat always fall in different banks,
so every buffer is built from two ``bxm_ram_tp`` register files of 32
words, and each bank sees at most one read and one write per cycle.

Passes go to the port in the order of a pass list. The first pass of the
younger micro-op is listed between the two passes of the older one, so
that a second pass does not wait for the stores of its own first pass.
A second pass that directly follows its own first pass is listed once
the last batch store of that first pass has started, and the port loads
it only after the last row of that store has gone to the request
registers.

An inverse transform starts with the contiguous pass, which needs both
twiddle tables complete. Its first pass is listed only once the base
build is in its last three rounds and the group-scale build in its last
two, which is about as long before they complete as a batch load takes,
or longer. Until then a younger first pass that can start is listed
ahead of it. A younger inverse first pass whose tables are not that far
goes behind the older second pass, if that pass can be listed. Second passes keep acceptance order, so the
micro-ops retire in order. The base table holds 2^(e-1) entries for the
largest group of 2^e elements of the transform, because no stage reads
beyond them, and the group-scale build waits for its multiplier results
only after its first and its last round.

A batch starts on the butterflies in the cycle after the port has been
granted its last load row. Reads have a fixed latency and the rows are
granted in order, so every row is in the buffer before the first stage
reads it. The store of a batch starts once the butterflies have read the
operands of its last beat, while its final stage is still being written
back. The final stage writes its rows from the front of the batch, at
least as fast as the store reads them and at least three cycles ahead,
so each row is written before the store reads it, and the port never
reads a buffer in a cycle in which the butterflies read it.

Every stage reads the pair (k, k + E/2) of its group and writes the pair
(2k, 2k + 1), for groups of E elements. Operands and results therefore
move between lanes by one of the fixed patterns below, chosen per beat,
and no crossbar is needed.

======================== ============================ ==========================
Beat                     Operands of lane j           Result slot j of rows a, b
======================== ============================ ==========================
Forward, E >= 2 LANES    a[j], b[j]                   pairs
Forward, E = LANES       split                        pairs
Inverse, E >= 2 LANES    pairs                        u[j], v[j]
Inverse, E = LANES       pairs                        split
N^-1 scaling             a[j]                         u[j]
======================== ============================ ==========================

In a pairs pattern, lane j of the lower half uses slots 2j and 2j + 1 of
row a and lane j of the upper half those of row b. In a split pattern
the lower half of the lanes works on row a and the upper half on row b,
each half with its own group of LANES elements. E = LANES occurs only in
the large build at N = 4,096.

The twiddle of lane j in stage s uses base-table entry k mod 2^s. Up to
stage log2 LANES this is a fixed entry of each lane, and above it the
beat selects one of at most four, so a twiddle lane picks its entry by
stage and never from the whole table.

The unit is laid out as four blocks (two twiddle tables, the compute
stage and the scratchpad port) in a parent that keeps the constants and
the batch buffers. Every signal between two blocks, or from the parent
into a block, leaves a register with no logic between the register and
the pin. Register-file reads are registered after their bank or slot
select on the sending side. Every field of the scratchpad request
leaves a register of bxm_ntt_port and passes through the parent to the
unit's ports with no logic. The inputs from bxm_spad also end at
registers of bxm_ntt_port. ``req_ready`` drives only the take of the
request registers and the next state of the port, ``rd_valid`` is
gated into ``load_valid_reg``, and ``rd_data`` goes through the load
transform into ``load_data_reg``. The registers that carry controls,
rows, group scales and the request across block pins are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 16 36 18

   * - Signal
     - Sent by
     - Register
     - Added latency
   * - store_fetch, store_row, store_copy, store_logc
     - bxm_ntt_port
     - fetch_reg, fetch_row_reg, fetch_copy_reg, fetch_logc_reg
     - none
   * - req_valid, req_write, req_mode, req_job, req_lp, req_row,
       req_logn, req_wdata
     - bxm_ntt_port
     - req_valid_reg, req_write_reg, req_mode_reg, req_job_reg,
       req_lp_reg, req_row_reg, req_logn_reg, req_wdata_reg
     - 1 cycle per batch
   * - load_granted
     - bxm_ntt_port
     - load_granted_reg
     - 1 cycle per batch
   * - compute_read
     - bxm_ntt_compute
     - compute_read_reg, counted one stage ahead of the last operand read
     - none
   * - table_done, table_near
     - bxm_ntt_table
     - table_done_reg, table_near_reg
     - 1 cycle per micro-op
   * - retire, first_storing, storing_ctx, port_ctx
     - bxm_ntt_port
     - retire_reg, first_storing_reg, storing_ctx_reg, stored_ctx_reg
     - 1 cycle per pass
   * - pass_push, push_ctx, push_second, push_wait
     - parent
     - pass_push_reg, push_ctx_reg, push_second_reg, push_wait_reg
     - 1 cycle per pass
   * - table_init
     - parent
     - table_init_reg
     - 1 cycle per micro-op
   * - clear
     - parent
     - clear_reg
     - 1 cycle per kill
   * - write_data_a, write_data_b
     - bxm_ntt_compute
     - write_data_a_reg, write_data_b_reg
     - 1 cycle per batch
   * - read_data_a, read_data_b
     - parent (bxm_ntt_buffer)
     - read_data_a_reg, read_data_b_reg
     - 1 cycle per batch, with the group scales
   * - group_scale_low, group_scale_high
     - bxm_ntt_table
     - scale_low_reg, scale_high_reg
     - 1 cycle per batch, with the operand rows
   * - store_data
     - parent (bxm_ntt_buffer)
     - store_data_reg, loaded on store_advance
     - 1 cycle per batch
   * - store_advance
     - bxm_ntt_port
     - advance_reg
     - none

A table reads the group scales of a contiguous operation in the cycle
before the operation issues, steps them on in the issue cycle and sends
them from its scale registers in the next cycle. The sequencer decides
the read and the step a cycle early from its own next state, and a
table ignores reads until both of its builds are complete. The compute
block delays the twiddle controls of each operation by one register to
meet its scales. The butterflies take their operands in the same cycle
from the parent's operand registers, which the buffer read reaches two
cycles ahead. An operation is therefore written back 20 cycles after
its issue, and the buffer read stays 7 cycles after the issue. With
E = 128 on 16 lanes a stage reads its first row in the cycle after the
stage before it wrote that row, so this pipeline has no cycle to spare.

The port offers one row at a time to its request registers, which take
it in a cycle where they are empty or granted. The port's row counter,
its store rows and ``store_done`` step on the take, while the read tags,
``load_granted`` and the end of a micro-op (``retire``) follow the grant
of the row in the registers. At full grant a run of rows therefore goes
out one per cycle, one cycle later than the port's own state, and the
gap between two batches stays at one cycle. A kill stops the offer at once,
and a row already taken waits in the registers for its grant.

A store reads each buffer row two cycles ahead of its take, one cycle
to the buffer output and one to the store register in the parent. The
port decides each read and each load of the store register from its
own state, including the take of that cycle, and issues both from
registers in the next cycle. At most three rows are owed to the port
besides the one in the request registers, one at the buffer output, one
in the store register and one in a skid row. The store register is
loaded only when its row is taken in that cycle or moves to a free skid
row, and the buffer is read only when its output row moves to the store
register in that cycle. A store therefore moves one row per cycle under
any grant pattern, and a stalled request keeps its data. Its first row
is requested four cycles after the store starts, and the first row of a
load two cycles after the load starts.

The cycles that the pin registers add are listed below, on seed 1, with
the selects at the pins (commit b57423f, or c71a124 where named, whose
RTL is the same) and with the registers (commit d31fcde). Every run was
bit-exact with the reference model.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Run
     - Selects at the pins
     - With registers
   * - ``make unit T=ntt BUILD=small``, back-to-back N = 8,192 at full
       grant
     - 58,320 cycles, 98.3% lane use
     - 58,341 cycles, 98.2% lane use
   * - ``make unit T=ntt BUILD=large``, back-to-back N = 16,384 at full
       grant
     - 31,440 cycles, 97.7% lane use
     - 31,461 cycles, 97.6% lane use
   * - ``make case C=ctmul_n8192_l4 BUILD=small``
     - 437,035 cycles, 97.7% lane use
     - 437,130 cycles, 97.6% lane use
   * - ``make case C=rotate_n8192_l4 BUILD=small``
     - 163,866 cycles, 98.5% lane use
     - 163,875 cycles, 98.5% lane use
   * - ``make case C=ctmul_n16384_l8 BUILD=large``
     - 673,546 cycles, 96.7% lane use, commit c71a124
     - 673,770 cycles, 96.6% lane use

The scratchpad request registers of bxm_ntt_port (commit fdc8b9b) cost
the cycles listed below against commit c8138e4, seed 1, bit-exact in
every run.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Run
     - Request from logic
     - Request from registers
   * - ``make unit T=ntt BUILD=small``, back-to-back N = 8,192 at full
       grant
     - 58,341 cycles, 98.2% lane use
     - 58,403 cycles, 98.1% lane use
   * - ``make case C=ctmul_n8192_l4 BUILD=small``
     - 437,137 cycles, 97.6% lane use
     - 437,508 cycles, 97.5% lane use
   * - ``make case C=rotate_n8192_l4 BUILD=small``
     - 163,882 cycles, 98.5% lane use
     - 164,013 cycles, 98.3% lane use
   * - ``make case C=ctmul_n16384_l8 BUILD=large``
     - 673,770 cycles, 96.6% lane use
     - 673,774 cycles, 96.6% lane use

A micro-op counts as loaded only from the cycle its table has taken the
start. Loaded rows are registered after the load transform. The buffer
enables are held off in reset.

A kill empties the input register when it holds a micro-op of the
killed job, and a micro-op taken in the cycle of a kill of its own job
is dropped there as well. Unlike the other units, bxm_ntt can take a
micro-op in a kill cycle. bxm_cmd withdraws the offer of a killed job's
micro-op in that cycle, so only a micro-op of the other job is taken. A
pass whose last row is granted in the kill cycle or while the kill
drains ends without ``uop_done``. bxm_cmd has already dropped that
micro-op from its count, and a late ``uop_done`` would be credited to a
micro-op of the other job waiting in the input register.

The input register and the registered ``ntt_active`` change the cycle
counts as listed below, on seed 1, before (commit 3c78bfc) and after
(commit 4cca50c) the change. Every run was bit-exact with the reference
model. The multiply and the rotation finish a little earlier. The cause
was not traced, but bxm_cmd can now hand bxm_ntt a third micro-op while
two are held, which frees a place in its micro-op queue sooner.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Run
     - Before
     - After
   * - ``make unit T=ntt BUILD=small``, back-to-back N = 8,192 at full
       grant
     - 58,403 cycles, 98.1% lane use
     - 58,404 cycles, 98.1% lane use
   * - ``make unit T=ntt BUILD=large``, back-to-back N = 16,384 at full
       grant
     - 31,463 cycles, 97.6% lane use
     - 31,464 cycles, 97.6% lane use
   * - ``make case C=ctmul_n8192_l4 BUILD=small``
     - 437,508 cycles, 97.5% lane use
     - 436,693 cycles, 97.5% lane use
   * - ``make case C=rotate_n8192_l4 BUILD=small``
     - 164,013 cycles, 98.3% lane use
     - 163,991 cycles, 98.3% lane use
   * - ``make case C=ctmul_n16384_l8 BUILD=large``
     - 673,774 cycles, 96.6% lane use
     - 673,368 cycles, 96.6% lane use

2.2 bxm_mmul
------------

bxm_mmul works row by row modulo the slot modulus with index MI. Its
operations and the LPs each one reads and writes are listed below.

==== ======= ================================ ===============================
Code Name    Reads                            Writes
==== ======= ================================ ===============================
0    ADD     SRC0, SRC1                       DST = SRC0 + SRC1
1    SUB     SRC0, SRC1                       DST = SRC0 - SRC1
2    PTADD   SRC0, SRC1 (plaintext)           DST = SRC0 + Delta_IDX SRC1
3    COPY    SRC0                             DST = SRC0
4    MUL     SRC0, SRC1                       DST = SRC0 SRC1
5    TENSOR  SRC0, SRC0 + COUNT, SRC1,        DST, DST + COUNT,
             SRC1 + COUNT                     DST + 2 COUNT
6    KEYMAC  SRC0 to SRC0 + COUNT - 1 and     DST, DST + 1
             key rows from bxm_ksw
==== ======= ================================ ===============================

PTADD takes Delta_IDX = [floor(q/t)]_{q_IDX} from the per-level record
of LIMBS.

In TENSOR, COUNT is the LP stride between the two polynomials of an
operand. The operands are c (c0 at SRC0, c1 at SRC0 + COUNT) and d (d0
at SRC1, d1 at SRC1 + COUNT). The unit writes e0 = c0 d0 at DST,
e1 = c0 d1 + c1 d0 at DST + COUNT and e2 = c1 d1 at DST + 2 COUNT. All
four source rows are read before the three result rows are written, so
the multiply program runs it in place with DST = SRC0 and
SRC1 = SRC0 + 2 COUNT, and e0, e1 and e2 replace c0, c1 and d0.

In KEYMAC, COUNT is the number of digits (the job's l), SRC0 is the
first digit LP, MI is the target modulus and IDX the target limb (0 for
P). For each row the unit forms sum_d digit_d key(d, 0) into DST and
sum_d digit_d key(d, 1) into DST + 1, with the products added unreduced
and one reduction per output.

Every lane input is driven straight from a register. The operands come
from two registers of each lane, and the modulus, p - 1, Delta, the
Barrett constant and the term flags come from one copy per group of
four lanes, so that no register reaches across the spread of lane
macros. A term gives its result ten cycles after it is issued, nine in
the lane and one in the registers in front of it. Throughput is one
row per cycle.

2.3 bxm_bconv
-------------

bxm_bconv has one operation, MAP (code 0). It reads the l = LIMBS input
limbs q_0 to q_(l-1) at SRC0 to SRC0 + l - 1 and writes NB + 1 output
limbs at DST to DST + NB, in the order B_0 to B_(NB-1) and then m_sk.
NB is read from slot word 0, and the m~ residue stays inside the unit.
The constants come from the per-level record of LIMBS.

Each MAC lane sits in a slice block with its operand register, and
every signal that the parent drives into a slice leaves a register with
no logic after it. The slices are served in groups of four, and each
group has its own copy of every broadcast register. A lane result
appears 12 cycles after the issue. A MAP of l = 4 and NB + 1 = 6 at
N = 4,096 takes 6,544 cycles at full grant (``make unit T=bconv
BUILD=small``).

Each group also copies ``rst`` into a register of its own, which drives
the reset pins of its slices, so the slices leave reset one cycle after
the rest of the unit. No transfer can meet that cycle. The pin reset and
the clear step of a software reset reset the whole unit, and no port
accepts a transfer while the logic behind it is in reset (Brixham-FHE
Interface Specification, sections 9.1 and 9.2). No port of the unit feeds a
slice directly, and in the unit's first cycle out of reset every group
strobe is still at its reset value. A micro-op accepted in that cycle
reaches the slices only after its constants and its first input rows
are in. A reset of one cycle, as the clear step gives, resets the slices
in the cycle after it, when they still hold their state from before the
reset, but nothing reads their results then, because the pipeline
records that time every read are reset with the unit. The bound checker
``bxm_block_reset_sva`` asserts that no group strobe is set while the
slices are in reset.

2.4 bxm_sksc
------------

bxm_sksc has one operation, SCALE (code 0). The fields are used as
follows.

======= ==================================================================
Field   Use
======= ==================================================================
SRC0    first of the l = LIMBS q-part LPs, q_0 to q_(l-1)
SRC1    first of the NB + 1 Bsk-part LPs, B_0 to B_(NB-1) and then m_sk
DST     first of the l output LPs, q_0 to q_(l-1)
LIMBS   l, which also selects the per-level record
======= ==================================================================

The unit reads a row of each source LP before it writes that row, so
it can run in place with DST = SRC0.

The slices of bxm_sksc are served in groups of four in the same way, and
each group drives the reset pins of its slices from its own register, as
in bxm_bconv. The working buffers and the input buffer are read a cycle
after the issue, and the slice registers both operands and the lane
result that feeds the centred gamma step, so a lane result appears 13
cycles after the issue. A SCALE of l = 4 and NB + 1 = 6 at N = 4,096
takes 10,392 cycles at full grant (``make unit T=sksc BUILD=small``).

The constant block (bxm_sksc_const) holds the slot constants of the
micro-op, folds the Bsk factors and selects the operands of each issue.
The slot loader and its segment table stay in the parent beside the
micro-op control, so the kill ports and the constant port reach the
loader without crossing a block pin. The signals that cross the pins of
the constant block are listed below with the register that drives each.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - Signal
     - Sent by
     - Register
   * - rst
     - parent
     - const_rst_reg
   * - start
     - parent
     - const_start_reg
   * - aborted
     - parent (loader)
     - abort_reg
   * - rsp_valid, rsp_data
     - parent
     - c_rsp_valid_reg, c_rsp_data_reg
   * - rsp_segment, rsp_offset
     - parent (loader)
     - cr_seg_reg, cr_off_reg
   * - phase, term, block
     - parent
     - phase_reg, term_reg, block_reg
   * - red_mu_index, red_p_index
     - parent
     - the MI field of stage 6 of the record pipeline, red_p_mi_reg
   * - ready, busy
     - bxm_sksc_const
     - ready_reg, fold_busy_reg
   * - nb
     - bxm_sksc_const
     - nb_reg
   * - operand_b, operand_alt, addend
     - bxm_sksc_const
     - operand_b_reg, operand_alt_reg, addend_reg
   * - red_mu, red_p, msk
     - bxm_sksc_const
     - red_mu_reg, red_p_reg, the m_sk entry of mod_p_reg

The block selects each operand from the walk registers of the issue
cycle, with up to 96 matrix entries behind one select, and sends it from
its own register in the next cycle, the stage at which the parent's
operand registers stood, so the pipeline is unchanged. The p index of
the reducer is formed a cycle early, from stages 7 and 8 of the record
pipeline, for the same reason. The loader and the block start from
const_start_reg, the slot words reach both through c_rsp_valid_reg, and
the block's ready leaves a register, which adds three cycles before each
micro-op runs, as before the move. The ready is ignored while the start
is in its register. The block
leaves reset one cycle after the unit, like the slices, and in that
cycle its start and its registered response are still at their reset
values.

A kill of the held job aborts the loader in the cycle of the kill, so
no constant request starts in the cycle after it. The loader counts a
request taken in the cycle of the kill among those outstanding, which
keeps the unit in its flush until the answer has come. The block takes
the abort from the loader's register, so its fold starts nothing from
the cycle after the kill, and the flush also waits for the fold's busy
register. Registering the kill and the handshake at the block pins with
a one-cycle guard does not keep these rules. With the kill a cycle late
the loader would offer a new request in the cycle after a kill, which
the bound checker forbids at the unit's port
(``a_no_const_after_kill``). A registered ``c_req_ready`` needs a
request buffer in the parent, whose entries that the port does not yet
offer would have to be dropped at a kill for the same reason, and the
loader's count of outstanding requests would then be wrong. The bound checker ``bxm_sksc_const_sva``
asserts that the unit flushes only with the loader aborted, that the
fold issues nothing once aborted, and that a flush ends with no request
offered or outstanding and the fold idle.

The pin registers and the move of the loader left every cycle count
unchanged. The runs below were made
before it (commit cfddffd, or d31fcde where named, whose RTL is the
same) and after it (commit 1b475e4), on seed 1, and every run was
bit-exact with the reference model.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Run
     - Before
     - After
   * - ``make unit T=bconv BUILD=small``, l = 4, NB + 1 = 6,
       N = 4,096 at full grant
     - 6,544 cycles
     - 6,544 cycles
   * - ``make unit T=bconv BUILD=large``, l = 8, NB + 1 = 10,
       N = 4,096 at full grant
     - 8,085 cycles
     - 8,085 cycles
   * - ``make unit T=sksc BUILD=small``, l = 4, NB + 1 = 6,
       N = 4,096 at full grant
     - 10,392 cycles
     - 10,392 cycles
   * - ``make unit T=sksc BUILD=large``, l = 8, NB + 1 = 10,
       N = 4,096 at full grant
     - 14,050 cycles
     - 14,050 cycles
   * - ``make case C=ctmul_n8192_l4 BUILD=small``
     - 437,130 cycles, 97.6% lane use, commit d31fcde
     - 437,130 cycles, 97.6% lane use
   * - ``make case C=ctmul_n16384_l8 BUILD=large``
     - 673,770 cycles, 96.6% lane use, commit d31fcde
     - 673,770 cycles, 96.6% lane use

Every other line that the two unit benches print, the toy sweeps of
bxm_sksc included, is the same before and after. The small-build cases
that kill or abort a job beside or inside a multiply (mal_class_ops,
ecc_double_relin, ecc_double_relin_nmax, kill_beside_key and
stream_mix) pass at commit 1b475e4 (``make case C=<case>
BUILD=small``).

2.5 bxm_ksw
-----------

The codes and fields of bxm_ksw are in ``rtl/include/bxm_ksw_defs.vh``.
Its operations are listed below. The mod-downs follow the arithmetic
specification.

==== =========== ===========================================================
Code Name        Operation
==== =========== ===========================================================
0    KSTREAM     stream the key rows of target limb IDX to bxm_mmul
1    MODDOWN     DST = mod-down of the q_i row SRC0 by P
2    MODDOWN_ADD DST = mod-down of SRC0 by P, plus the joined term SRC1
3    MODDROP     DST = mod-down of limb i (SRC0) by q_(l-1) (SRC1)
==== =========== ===========================================================

KSTREAM uses IDX as the target limb (0 for P, 1 to l for q_0 to
q_(l-1)) and LIMBS as l. The key header address is split over AUX, which
holds address bits 37:6, and FLAGS bits 1:0, which hold bits 39:38.
SRC0 names the first digit LP, so the scoreboard holds the micro-op
until the target limb's digits are written, but the unit itself does
not read it. KSTREAM has no destination.

The three mod-downs use MI and IDX as the output limb i and LIMBS as l.
MODDOWN and MODDOWN_ADD take the P accumulator LP from AUX bits 8:0.
The programs run MODDOWN_ADD in place over the joined term
(DST = SRC1), MODDOWN in place over its accumulator (DST = SRC0) and
MODDROP in place over limb i (DST = SRC0).

The lanes take every input from a register. The source rows come from
the staged-row registers, the joined term from one register per lane,
and the modulus and mod-down constants from one copy per group of four
lanes. Each lane registers every input again before any logic, so no
path runs from a lane pin into its multiplier. A mod-down row gives its
result 14 cycles after its last source row arrives, 13 in the lane
(one of them in its input stage) and one in the registers in front of
it.

2.6 bxm_auto
------------

bxm_auto has one operation, MAP (code 0), whose fields are in
``rtl/include/bxm_auto_defs.vh``. It applies X to X^g to LP SRC0 and
writes LP DST, which must differ from SRC0, modulo the slot modulus
with index MI.
AUX bits 14:0 hold g, which is odd and below 2N.

The unit is laid out as a parent with two bxm_auto_sign blocks, each
holding half the positions of a stride group, and four bxm_auto_net
blocks, each carrying nine bits of every position. Every signal between
two blocks, or from the parent into a block, leaves a register with no
logic between the register and the pin. The parent registers an
assembled group and its wrap flags, each sign block registers its
signed values, and each network block runs all its levels and registers
the permuted group. The registers that carry a group across the block
pins are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 16 36 18

   * - Signal
     - Sent by
     - Register
     - Added latency
   * - group data, wrap flags
     - parent
     - group_reg, wraps_reg
     - none
   * - sign load, image indices, network load, ``full``
     - parent
     - s1_valid_reg, s2_v_reg, s2_valid_reg, full_reg
     - none
   * - signed group
     - bxm_auto_sign
     - data_reg
     - none
   * - permuted group
     - bxm_auto_net
     - out_reg
     - none

A group enters the image queue three cycles after its last row arrives,
one cycle in each of the group, sign and network registers, so the
registers at the block pins add no latency. ``make unit T=auto`` on seed 1
gave the same
cycle count for each of its micro-ops before the change (commit 3c78bfc)
and after it (commit fc60a45), 12 on the small build and 18 on the large
build, and every result was bit-exact.

3 Scratchpad port
=================

Each requester has its own port on bxm_spad. bxm_spad grants one
requester per cycle, bxm_ntt first and the rest round-robin. A granted
request uses every bank. The requesters and their indices on the
flattened port buses of ``bxm_spad`` are listed below.

===== ============ ===============================================
Index Requester    Use
===== ============ ===============================================
0     bxm_ntt      fixed priority
1     bxm_dma      ingest row writes (``spw_`` port)
2     bxm_dma      write-back row reads (``spr_`` port)
3     bxm_mmul
4     bxm_bconv
5     bxm_sksc
6     bxm_ksw
7     bxm_auto
===== ============ ===============================================

The signals of one requester port are listed below, with directions
seen from the requester.

=============== === ============== =======================================
Signal          Dir Width          Meaning
=============== === ============== =======================================
req_valid       out 1              request
req_ready       in  1              grant, the request is taken this cycle
req_write       out 1              write (else read)
req_mode        out 1              row or stride group
req_job         out 1              job charged for an ECC error
req_lp          out BXM_LP_W       physical LP index
req_row         out 10             row index inside the LP, see below
req_logn        out 2              log2 N code
req_wdata       out LANES x 36     lane j at bits 36 j + 35 to 36 j
rd_valid        in  1              read data for this requester
rd_data         in  LANES x 36     corrected residues, lane order, shared
=============== === ============== =======================================

In row mode, row r holds coefficients r LANES + j for lane j. In stride
mode the group size G is 128 (64 at N = 4,096) and A = N / G. Row k
holds coefficients (a0 + j) G + b for lane j, with b = k / (A / LANES)
and a0 = (k mod (A / LANES)) LANES. bxm_spad maps lanes to banks and
back, so requesters never see the skew.

The placement is needed only to read or corrupt a word from outside, as
the testbench and the error log of the interface specification (section
6.7) do. With BANKS equal to LANES, G as above, a = floor(i / G) and
b = i mod G, coefficient i of physical LP lp is held in bank
(a + b) mod BANKS at word lp N / BANKS + floor(i / BANKS).

Read data arrives exactly ``BXM_SPAD_RD_LAT`` (9) cycles after the
grant. The grant depends only on the ``req_valid`` bits. Every port's
request fields are registered in the cycle of the grant and the granted
one is selected in the next cycle, so the wide write buses never wait on
the arbitration. One ``rd_data`` bus is shared by all requesters, and
the data belongs to the requester whose ``rd_valid`` bit is high. There
is no back-pressure on read data, so a requester issues a read only when
it has room for the data. A double-bit error in any lane of a read is
reported by bxm_spad to bxm_cmd as ``ecc_err_valid`` with the request's
``req_job``. Single-bit errors are corrected and counted.

Scrub and ECC counters use the signals below.

=============== === ========= ==========================================
Signal          Dir Width     Meaning
=============== === ========= ==========================================
scrub_valid     in  1         zero LPs ``scrub_lp`` onward
scrub_ready     out 1         scrub request taken
scrub_lp        in  9         first LP
scrub_count     in  9         number of LPs
scrub_logn      in  2         log2 N code of the rows
scrub_done      out 1         pulse after the last row write is granted
ecc_corr        out 1         pulse per read with a corrected lane
ecc_uncorr      out 1         pulse per read with an uncorrectable lane
ecc_log_bank    out 6         lowest failing bank of that read
ecc_log_word    out 15        word address in that bank
ecc_log_req     out 3         requester index of the read
ecc_log_job     out 1         ``req_job`` of the read
ecc_err_valid   out 1         uncorrectable error charged to a job
ecc_err_job     out 1         that job
=============== === ========= ==========================================

``ecc_err_valid`` is high with the ``rd_valid`` of the read. ``ecc_corr``
and ``ecc_uncorr`` follow ``BXM_SPAD_LOG_LAT`` (2) cycles later, and the
``ecc_log_`` fields are valid while either is high. The failing bank is
searched in those two cycles, which keeps the search and the word
address off the read data path. If the read has an uncorrectable lane,
the fields name the lowest bank with one, else the lowest bank with a
corrected lane. Banks are numbered by the placement above, and the bank
index is zero-extended in the small build. bxm_regs counts and logs the
read in the cycle in which the pulses reach it.

Scrub writes zero residues with valid check bits and takes the cycles
that no other requester asks for.

3.1 Banks and RAM macros
------------------------

Each bank holds 24,576 words of 43 bits, a 36-bit residue and its seven
SECDED check bits, behind one ``bxm_ram_sp``. In synthesis the wrapper
builds the bank from ``fakeram7_2048x39`` macros, 12 deep and 2 wide. A
word's low 39 bits are in the first macro of its row and the top 4 bits
in the second, whose other 35 data inputs are tied to zero. The
one-port macros have no write mask, so two words cannot share a macro
row without a read-modify-write, and the second column stays mostly
empty. The upper address bits select the macro row, and a register of
them steers the read data one cycle later.

The banks of each build are listed below.

===== ===== ============ ================ ============== ===============
Build Banks Words x bits Macros per bank  Bank macros    Macro area
===== ===== ============ ================ ============== ===============
large 64    24,576 x 43  24 (12 x 2)      1,536          5.15 mm2
small 16    24,576 x 43  24 (12 x 2)      384            1.29 mm2
===== ===== ============ ================ ============== ===============

Narrower macros fill the bits better but multiply the count. Pairs of
``fakeram7_256x32`` would need 192 macros per bank for 18% less macro
area, which the floorplan cannot carry.

bxm_spad is laid out as a parent with bxm_spad_arb and one bxm_ram_sp
block per bank. Each bank is built with its output register
(``OUT_REG``, section 9), which holds the read data of stage 5 in place
of the parent's former return register, so ``BXM_SPAD_RD_LAT`` stays 9
and every bank pin leaves a register. The parent decodes the scrub grant
from the same terms as the arbiter, so no arbiter output reaches the
scrub logic.

The ``grant`` pins of bxm_spad_arb are left with logic. The grant must
follow the ``req_valid`` bits of its own cycle and stay low in every
reset cycle (section 3), so the path from ``req_valid`` and ``rst`` to
``req_ready`` is placed whole in the arbiter, and the parent passes
both ends to its ports with no logic. The parent's run times this path
through the block's timing arcs.

4 Constant port
===============

Units read slot words through bxm_regs. Each client has its own port
with a two-entry request queue, so ``c_req_ready`` depends only on that
queue and never on ``c_req_valid`` in the same cycle. bxm_regs serves
one queued request per cycle, round-robin over the clients in index
order. A cycle in which the slot load uses the slot RAM serves no
client. The response comes at least 4 cycles after the request is taken
(``BXM_CP_LATENCY``), exactly 4 when no other client is waiting and the
slot load is idle, and always in request order. A client may have
several requests in flight. A unit loads the constants it needs into its
own registers when it takes a micro-op.

The clients and their indices on the flattened ports of ``bxm_regs``
are listed below.

===== ============ ===================================================
Index Client       Words read
===== ============ ===================================================
0     bxm_check    moduli and level constants of the job
1     bxm_ntt      modulus record, twiddle seeds, N^-1, t
2     bxm_mmul     modulus, Barrett constant, Delta
3     bxm_bconv    base-conversion constants of the level
4     bxm_sksc     scale-and-round and Shenoy-Kumaresan constants
5     bxm_ksw      mod-down and modulus-drop constants
6     bxm_auto     modulus
7     bxm_cmd      slot word 0 at the command check
===== ============ ===================================================

bxm_cmd reads slot word 0 (PSID, LOGN, L and NB) of each command's slot
in the command check, once the slot has passed its loaded test. The
check takes N and L for its own rules from it, and dispatch takes the
conservative object lengths for the waits between jobs from LOGN and L,
and the Bsk size NB + 1 for the peak LP count of a multiply.

The signals of one client port are listed below, with directions seen
from the client.

=============== === ====== ================================================
Signal          Dir Width  Meaning
=============== === ====== ================================================
c_req_valid     out 1      read request
c_req_ready     in  1      request taken
c_req_addr      out 15     slot (14:12) and word (11:0)
c_rsp_valid     in  1      data for this client, in request order
c_rsp_data      in  64     slot word
=============== === ====== ================================================

4.1 Slot RAM
------------

The slot RAM holds the eight slots of ``BXM_SLOT_WORDS`` (4,096) words
of 64 bits. It is split into WPB banks, one for each word position of a
load beat (WPB is AXI_DW / 64), and each bank is one ``bxm_ram_sp`` of
64 bits by 8 x 4,096 / WPB words. Constant word a is held in bank
a mod WPB at row a / WPB, where a is the 15-bit ``c_req_addr``. A load
beat writes all WPB banks at one row in one cycle. A client read and a
read of the slot load enable only the bank that holds the word, and a
register of the bank index selects its read data one cycle later, so
the port keeps the latency given above.

Banking keeps the read path narrow. A single RAM of AXI_DW bits would be
tiled from 32 ``fakeram7_256x256`` macros, and every read would bring
all their outputs to one row select before the word select. With one
bank per word, only the rows of one 64-bit bank meet at its row select.

In synthesis the wrapper builds each bank from ``fakeram7_2048x39``
macros, two wide. A word's low 39 bits are in the first macro of its
row and the top 25 bits in the second. The slot RAM of each build is
listed below.

===== ===== ============ ================ ============== ===============
Build Banks Words x bits Macros per bank  Slot macros    Macro area
===== ===== ============ ================ ============== ===============
large 8     4,096 x 64   4 (2 x 2)        32             107,328 um2
small 4     8,192 x 64   8 (4 x 2)        32             107,328 um2
===== ===== ============ ================ ============== ===============

The banks take 22% more macro area than the 88,064 um2 of the single
RAM, because 14 bits of every two-macro row are unused.

5 bxm_dma
=========

bxm_dma serves the read clients and the two write queues below. Every
read client is handed its data in address order, and RREADY stays high.

Ingest and the key stream share a pool of 28 read IDs (0 to 27) and one
reorder buffer of 16 beats per ID. The command fetch has IDs 28 and 29
and the slot load IDs 30 and 31, each with a small reorder buffer of its
own in a register file, drained one beat per cycle. A pool ID is taken
for one burst and returns when the burst has arrived and drained, so an
ID always has its buffer space. The number of pool IDs a client may hold
is listed below.

================================== ============== ==================
Other client                       Ingest holds   Key stream holds
================================== ============== ==================
has a burst waiting                up to 14       up to 14
quiet                              up to 22       up to 22
================================== ============== ==================

A client above 14 takes no new ID while the other has a burst waiting,
and the IDs it returns go to the other. Neither client can take the
last 6 IDs, so the ingest of the other job in flight, which a key
stream may depend on, always finds IDs and buffer space. The buffer has
one write and one read port. It takes a beat every cycle whatever the
order and interleaving of IDs and clients, and reads one beat per cycle
for a client whose next beat has arrived and whose 4-beat output queue
has room, alternating when both clients qualify.

5.1 Simple read clients
-----------------------

The command fetch of bxm_cmd (prefix ``f_``) and the slot load of
bxm_regs (prefix ``sl_``) use the same port, whose signals are listed
below.

=============== === ========= =========================================
Signal          Dir Width     Meaning
=============== === ========= =========================================
req_valid       in  1         read request
req_ready       out 1         taken
req_addr        in  40        64-byte aligned byte address
req_bytes       in  24        length, a multiple of 64
rsp_valid       out 1         one beat, in address order
rsp_data        out AXI_DW    beat
rsp_last        out 1         last beat of the request
rsp_err         out 1         SLVERR or DECERR on this beat
=============== === ========= =========================================

5.2 Ingest queue
----------------

bxm_cmd pushes DMA-in micro-ops (``din_valid``, ``din_ready``, ``din_uop``)
for headers and LP bodies. Read data leaves bxm_dma in address order on
the ingest bus, which bxm_check watches without back-pressure, and LP
bodies are also written to the scratchpad as whole rows through
bxm_dma's own scratchpad port. ``din_done`` pulses in micro-op order once
a micro-op's last beat is on the ingest bus and its last row write has
been granted. The signals of the ingest bus are listed below.

=============== === ========= =============================================
Signal          Dir Width     Meaning
=============== === ========= =============================================
ing_valid       out 1         one beat
ing_data        out AXI_DW    beat, coefficient c at bits 64 c + 63 to 64 c
ing_hdr         out 1         beat belongs to a header read
ing_job         out 1         in-flight index
ing_body        out 2         object of the job
ing_mi          out 5         modulus for the range check
ing_first       out 1         first beat of the micro-op
ing_last        out 1         last beat of the micro-op
=============== === ========= =============================================

5.3 Body write queue
--------------------

bxm_cmd pushes DMA-out micro-ops for LP bodies (``dout_valid``,
``dout_ready``, ``dout_uop``). Each LP is read from the scratchpad through
bxm_dma's second scratchpad port. ``dout_done`` pulses in micro-op order
once every write response of a micro-op has arrived and every CRC report
of its job has left the x^(8n) shifter (section 5.6), because bxm_cmd
builds the result header from bxm_check's result CRC on the last
``dout_done``. Write responses retire in issue order, so the wait of up
to about 25 cycles also holds back the dones of the other job. bxm_dma
would also take a header or completion here with its inline data on
``dout_data``, but bxm_cmd sends those on the control queue and drives
``dout_data`` with zero.

5.4 Control write queue
-----------------------

bxm_cmd pushes result headers, the all-zero header that precedes a body,
and completions on the control queue, whose signals are listed below.
The micro-op has the DMA-out format, and only its JOB, KIND, ADDR and
FREE fields are used. FREE marks the completion of a command rejected at
its check, which belongs to no job. Its JOB bit is 0 and means nothing,
no kill drops it, and its write does not count towards either job's
outstanding transactions.

=============== === ============ ============================================
Signal          Dir Width        Meaning
=============== === ============ ============================================
dctl_valid      in  1            control write offered
dctl_ready      out 1            taken
dctl_uop        in  BXM_DOUT_W   DMA-out micro-op of kind HEADER or CPL
dctl_data       in  512          header image, or the completion in 127:0
dctl_done       out 1            write response of the oldest control write
dctl_err        out 1            with ``dctl_done``, the response was SLVERR
                                 or DECERR
=============== === ============ ============================================

bxm_dma holds one control write at a time and issues it at the next
burst boundary, ahead of any body burst not yet issued. At most one body
burst is queued behind the one on the W channel, so a control write
waits for the W beats of no more than two body bursts. A header is one
64-byte burst, and a completion is one beat whose strobes select its 16
bytes. Write responses are retired in issue order, and ``dctl_done``
pulses once per control write. Neither done pulse is given for a job
from the cycle of its kill on, while a FREE write always gets its pulse.
The error of a FREE write is reported only on ``dctl_err``, never on
``dma_err_valid``, so no job is charged with it.

5.5 Key stream
--------------

bxm_ksw requests key rows (``ks_req_valid``, ``ks_req_ready``,
``ks_req_job``, ``ks_req_addr``, ``ks_req_bytes``, ``ks_req_after``,
``ks_req_first``, ``ks_req_mi``). Data is handed out in request order
(``ks_valid``, ``ks_ready``, ``ks_data``, ``ks_last``) and is also placed
on the ingest bus with ``ing_body`` set to the key and ``ing_mi`` set to
``ks_req_mi``, so bxm_check range-checks each key word against the
modulus of its target limb (P, or q_(j-1) for target limb j).

Key data reaches bxm_mmul through bxm_ksw, which reads a target limb in
rounds of one request to each of its 2l key polynomials. The 64-byte
header puts every polynomial body off the grid of 16 beats. Round 0
reads the beats up to the grid, rounds 1 to S - 1 read 16 aligned beats
each, and the last round reads the rest, where S = N / (16 AXI_DW / 64)
is the number of steps of 16 beats in a polynomial. No request crosses 4
KiB, and only the first and last request of each polynomial are short
(none when the body starts on the grid). A round ends one step and
starts the next, so the reorder buffer holds three steps. One fills its
tail, the next its head, and the third drains. It drains in the order in
which bxm_mmul forms its terms, by row, then digit, then component, then
beat. bxm_mmul takes the rows on the port below, and each row is LANES /
(AXI_DW / 64) beats, with one residue in the low 36 bits of each 64-bit
word.

=============== === ========= ==============================================
Signal          Dir Width     Meaning
=============== === ========= ==============================================
key_valid       out 1         key beat from bxm_ksw (``ks_valid`` at bxm_mmul)
key_ready       in  1         taken (``ks_ready`` at bxm_mmul)
key_data        out AXI_DW    beat (``ks_data`` at bxm_mmul)
=============== === ========= ==============================================

bxm_ksw requests key rows only while it holds a KSTREAM micro-op, and
the scoreboard issues that micro-op only after the digits of its target
limb are written. A kill of the job withdraws a waiting key request in
the kill cycle. From that cycle on bxm_ksw takes no key beat and offers
no key row, and it acknowledges the kill without waiting for the data of
requests already taken.

5.6 CRC, errors and kill
------------------------

Every body transfer's raw CRC-32C (reflected, polynomial 0x82F63B78,
seed 0, or seed 0xFFFFFFFF when the micro-op's first flag is set, no
final inversion) is multiplied by x^(8 bytes_after) and reported on
``crc_valid``, ``crc_job``, ``crc_body`` and ``crc_value``. The XOR of a
body's reports, inverted, is the body's CRC-32C. Result-body writes are
reported with the result object code.

``dma_err_valid`` and ``dma_err_job`` report SLVERR or DECERR on a job's
read or write. On ``kill_valid`` bxm_dma issues no more bursts for
``kill_job``, flushes its queued micro-ops, drains its outstanding reads,
discards their data, lets started write bursts finish, and pulses
``kill_ack`` when none of the job's transactions is outstanding.
``dma_idle`` is high when no AXI transaction is outstanding.

5.7 Block pins
--------------

bxm_dma is laid out as a parent with three blocks: bxm_dma_ingest,
bxm_dma_pool and bxm_dma_wr. Every signal from one block to another, and
every signal between a block and the parent's own logic, leaves a
register with no logic between the register and the pin. A unit port
that passes through the parent to a block has logic on the block side
only, and the AXI4 channels of bxm_dma_wr are such ports. The kill and
software reset requests go to bxm_dma_wr as they arrive, and it forms
its own kill mask from them and the parent's ``kill_pending_reg``.
bxm_dma_ingest receives ``kill_pending_reg`` and the software reset
request, so a done that it registers in the cycle of its job's kill
leaves the block. The parent drops such a ``din_done`` by the job that
comes with it (``din_done_job``), as it does for the dones of
bxm_dma_wr. The AXI4 valid and ready outputs leave their registers
through an AND with ``rst`` in the parent, so they are low in every
reset cycle (Brixham-FHE Interface Specification, section 9.1). The
registers that carry signals across block pins are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 16 36 18

   * - Signal
     - Sent by
     - Register
     - Added latency
   * - dout_ready, dctl_ready
     - bxm_dma_wr
     - dout_ready, dctl_ready, loaded from the next state of the body and
       control fronts
     - none
   * - dout_done, dctl_done, dctl_err, done_job, done_free
     - bxm_dma_wr
     - same names
     - 1 cycle per done
   * - crc_push, crc_push_job, crc_push_value, crc_push_after
     - bxm_dma_wr, bxm_dma_ingest
     - same names (and crc_push_body of bxm_dma_ingest)
     - 1 cycle per CRC report
   * - err_valid, err_job
     - bxm_dma_wr, bxm_dma_ingest
     - same names
     - 1 cycle per error report
   * - job_busy, idle
     - all three blocks
     - same names
     - 1 cycle per kill acknowledge
   * - din_done, din_done_job
     - bxm_dma_ingest
     - same names
     - 1 cycle per micro-op
   * - din_uop_ready, ks_request_ready
     - bxm_dma_ingest
     - same names, from the next queue counts
     - none
   * - din_beat_ready, ks_beat_ready
     - bxm_dma_ingest
     - one two-entry beat buffer per stream
     - 1 cycle per beat
   * - ks_valid, ks_data, ks_last
     - bxm_dma_ingest
     - key register
     - 1 cycle per key beat
   * - alloc_ready
     - bxm_dma_pool
     - alloc_ready, from the next ID state
     - none
   * - ing_*, key_*
     - bxm_dma_pool
     - one output register per client
     - 1 cycle per beat
   * - din_uop_push, din_uop_in
     - parent
     - din_push_reg, din_push_uop_reg
     - 1 cycle per micro-op
   * - ks_request_push, ks_request_job, ks_request_after, ks_request_first,
       ks_request_mi
     - parent
     - ks_push_reg, ks_push_job_reg, ks_push_after_reg, ks_push_first_reg,
       ks_push_mi_reg
     - 1 cycle per key request
   * - alloc_valid, alloc_granted_id, alloc_len, alloc_job, alloc_user
     - parent
     - pool_alloc_reg, pool_alloc_id_reg, pool_alloc_len_reg,
       pool_alloc_job_reg, pool_alloc_user_reg
     - 1 cycle per pool ID
   * - pending
     - parent
     - pool_pending_reg
     - 1 cycle per share change
   * - wr_valid
     - parent
     - r_pool_reg
     - none
   * - crc_busy
     - parent
     - crc_busy_reg, from the next CRC item counts
     - none

``dout_ready`` and ``dctl_ready`` are unit ports, and the parent ANDs
each with ``!rst`` next to the port, so both are low in every reset
cycle, the first included. bxm_dma_wr sends a done one cycle after the
write response retires, and the parent drops it when its job is killed
or under a software reset in that cycle, so no done is given from the
cycle of a kill on (section 5.4).

The parent sends a pool grant to bxm_dma_pool one cycle after it is
made, together with the ID it used, and the pool marks that ID busy
only then. The parent therefore takes no pool grant in the cycle after
one, so ingest and the key stream together get at most one read burst
every two cycles. A burst carries up to 16 beats, so this leaves the
read data bus the rate it needs. The pool forms ``alloc_ready`` from its
next ID state and the registered pending bits, so a share change takes
effect two cycles after the splitter state that caused it, while the
floor of 6 IDs holds in every cycle.

The ingest queue and the key-request queue receive a push one cycle
after the parent takes it. Their readies fall while fewer than two
entries are free, which covers the push in flight, and both queues keep
their full depth. Beats from the pool enter a two-entry buffer per
stream. A key beat moves from its buffer into the key register when
that is empty or taken in the same cycle, and reserves its CRC slot
then. It goes onto the ingest bus when bxm_ksw takes it. Ingest and key
beats alternate while both wait. A key register whose job is
killed or under a software reset is emptied, and a take of it in that
cycle is ignored.

A status pin (``job_busy``, ``idle``) gives the block's state of the
previous cycle, with the work the block took in that cycle added, so a
job never reads as idle while a block holds part of it. The parent adds
the work held in its own registers toward the blocks, so ``kill_ack``
never comes while any part of the job is held.

The pin registers cost the cycles listed below, measured on seed 1 at
commit 3c78bfc (before) and commit 1078c13 (after). Every run passed
its checks, and the results of both cases were bit-exact with the
reference model.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Run
     - Logic at the pins
     - Registers at the pins
   * - ``make case C=ctmul_n8192_l4 BUILD=small``
     - 437,508 cycles, 97.5% lane use
     - 437,542 cycles, 97.5% lane use
   * - ``make case C=ctmul_n16384_l8 BUILD=large``
     - 673,774 cycles, 96.6% lane use
     - 673,855 cycles, 96.6% lane use
   * - ``make case C=stream_mix BUILD=small``, longest job
     - 934,501 cycles
     - 932,613 cycles
   * - ``make unit T=dma BUILD=small``, read rate of 4-LP streams and of
       one LP with interleaved returns
     - 1.000 and 0.88 to 0.89 beats per cycle
     - 1.000 and 0.86 to 0.87 beats per cycle
   * - ``make unit T=dma BUILD=large``, the same rates
     - 1.000 and 0.86 to 0.88 beats per cycle
     - 1.000 and 0.88 to 0.89 beats per cycle

6 bxm_check
===========

bxm_cmd announces each job with ``chk_start_valid``, ``chk_start_job``,
``chk_start_op``, ``chk_start_slot`` and ``chk_start_galois``. bxm_check
then loads the slot's moduli and level constants through its constant
port, parses the job's headers from the ingest bus, checks them, runs
the noise update and the budget test, and answers once with the signals
listed below.

=============== === ====== ==============================================
Signal          Dir Width  Meaning
=============== === ====== ==============================================
chk_hdr_valid   out 1      header verdict
chk_hdr_job     out 1      in-flight index
chk_hdr_status  out 8      OK or the highest-priority header class
chk_hdr_limbs   out 4      operand limb count l
chk_hdr_logn    out 2      log2 N code
chk_hdr_level   out 8      operand level
chk_hdr_noise   out 16     result noise estimate
chk_err_valid   out 1      body class found (range, CRC)
chk_err_job     out 1      in-flight index
chk_err_status  out 8      class
chk_pass_valid  out 1      every body of the job arrived with a good CRC
chk_pass_job    out 1      in-flight index
chk_res_crc0    out 32     result CRC-32C of job 0 so far
chk_res_crc1    out 32     result CRC-32C of job 1 so far
=============== === ====== ==============================================

bxm_check follows the kill bus and forgets a killed job.

7 bxm_regs and bxm_cmd
======================

bxm_regs hands bxm_cmd each ring's base, size, tail and completion-queue
base, the watchdog limit and the enable bit, and takes each ring's head.
bxm_cmd drives ``job_busy`` (``job_active`` at bxm_cmd), one bit per
in-flight index, which bxm_regs shows as STATUS.JOB0 and STATUS.JOB1.

The AXI4-Lite slave of bxm_regs holds one write address, one write data
and one read address. It takes AW and W only while no write response is
held, so a write executes in the cycle after both halves are held. A
read is answered one cycle later when a write executes in its cycle, so
a read accepted with or after a write returns the written value. The
readies depend only on registers and on ``rst``. With ``s_bready`` held
high and AW and W offered together, the slave takes one write every
three cycles.

A SIZE_LOG2 write cuts that ring's TAIL to the new size in the same
cycle. bxm_cmd_fetch masks every ring's head with its present size in
every cycle, and an advance of the ring being fetched takes precedence,
so HEAD is below the new size one cycle after the write and a later
increase of the size brings no old bits back. The phase bit of the ring
is not changed and toggles at the next wrap under the new size. The HEAD
read of bxm_regs is masked with the present size as well, which covers
a read answered in the cycle between the two.

bxm_cmd pulses ``cpl_valid`` with ``cpl_ring`` two cycles after the
``dctl_done`` of a completion write, and bxm_regs then sets that ring's
interrupt status. The delay lets a bus error on the completion write,
which bxm_dma reports up to two cycles after the response, be counted
as BUS. A rejected command's completion takes its error from
``dctl_err`` and the same delay, so the events of jobs and of rejected
commands leave in response order, at most one per cycle.
``err_count_valid`` with ``err_count_code`` bumps an error counter in
the same cycle as ``cpl_valid``.

Slot ownership follows a two-sided rule. bxm_regs raises
``slot_block[s]`` as soon as a load of slot s is started, and the
command check of bxm_cmd passes no command naming a blocked slot.
bxm_cmd drives ``slot_busy[s]`` from the cycle after a command passes
its slot test, through its wait for an in-flight index, to the end of
its job, and bxm_regs starts the load once ``slot_busy[s]`` is low. A
command waiting on a blocked slot therefore never counts as a user, and
a stream of commands cannot postpone a load. ``slot_loaded`` gives the
loaded slots.

A software reset raises ``srst_req``. bxm_cmd stops fetch, drops the
command in its check unless it was rejected, drops an accepted command
waiting for an index, kills its jobs without writing completions,
writes the completions of rejected commands already queued, waits for
``dma_idle`` and pulses ``srst_quiet``. bxm_regs then pulses
``soft_clear`` for one cycle, and the top turns it into the units'
reset. bxm_dma also takes ``srst_req``. From the cycle in which it
rises, bxm_dma starts no read burst of ingest, the key stream or the
slot load and no write of a job, and its ingest queue drops the
micro-ops, key requests and read data of both jobs. Both jobs are thus
treated as killed at once, because bxm_cmd sends the two kills one
after the other and the second job must not read on, or hold the
ingest queue, while the first kill drains. Only a command fetch already
requested and FREE control writes still start. The slot load keeps its
state until the clear.

7.1 Command path inside bxm_cmd
-------------------------------

A command passes the modules of bxm_cmd listed below. Fetch starts only
while decode and check are empty, so a fetched command reaches its
verdict without waiting behind another command.

================= ============================================================
Module            Role
================= ============================================================
bxm_cmd_fetch     ring arbitration, command read, HEAD and phase bits
bxm_cmd_decode    field rules of the command, registered
bxm_cmd_check     slot test, slot word 0 read, key overlap at one limb,
                  Galois element and one-limb slot rules, registered verdict
bxm_cmd_reject    queue of rejected commands and their completions, no job
bxm_cmd_dispatch  one accepted command parked until an in-flight index frees,
                  conservative ranges and the hazard test
bxm_cmd_job       one in-flight job, header verdict to completion
bxm_cmd_ingest    body reads of each job from its region claim, with its own
                  bxm_cmd_plan
bxm_cmd_prog      compute micro-ops with bxm_cmd_plan and the LP versions
bxm_cmd_issue     micro-op queues, scoreboard and kill sequence
bxm_cmd_ctl       control write queue shared by jobs and rejected commands,
                  completion events and error counts
bxm_cmd_wb        write-back of one job
================= ============================================================

The control queue of bxm_cmd_ctl is filled in round-robin order from
three sources, which are the completions of bxm_cmd_reject, the
write-back of job 0 and that of job 1. A one-hot turn register names the
source that is asked first, and it moves to the source after the one
whose write is taken, so the select is a three-way priority with no wide
compare. The write-back of a job holds its offer until it is taken, and
so does bxm_cmd_reject, which offers its completions in verdict order. A
source that is not offering is skipped. The limits on A that follow from
this are given in the interface specification (section 3.5).

Each program is walked twice. bxm_cmd_ingest walks it once the job has
claimed its scratchpad region and pushes only the body reads into the
DMA-in queue, one job at a time in claim order. bxm_cmd_prog walks it
again, counts each body read into the LP versions without pushing it,
and pushes the compute micro-ops, one job at a time in dispatch order.
A body read is the first access to its LP in every program, so
bxm_cmd_ingest tags it with zero counts to reach, and the bound checker
of bxm_cmd_prog asserts that the counts it computes for the same step
are zero.

A younger job claims its region once the older job has claimed its own,
is being aborted or has ended, and both peaks fit. Its body reads
therefore run beside the older job's compute. Its compute micro-ops are
pushed only after the older job's last one has been pushed, because the
compute queues are in order and a younger micro-op at a queue head would
block the older job. They issue only after the older job's last compute
micro-op has completed, so each datapath unit holds one job's constants.
In the DMA-in queue, header reads go ahead of body reads that wait to be
pushed, and at most UOP_DEPTH + UOP_TRACK (12) body transfers are queued
ahead of a header read.

7.2 Scoreboard
--------------

The scoreboard holds a write count and a read count for each of the
CMD_LPS job-local LP slots of each in-flight index (128 in both the
large and the small build). The counts are six bits
wide, and a count has reached a version when their difference modulo 64
is below 32, so counts may wrap inside one program. A micro-op carries
up to four LP sets (S0, S1, S2 and D), each given as first LP, member
count and stride, with the version that its members must reach.

Each queue holds UOP_DEPTH pending micro-ops and tracks UOP_TRACK issued
ones (4 and 8 in both the large and the small build). It keeps a
completed micro-op in its tracker until the scoreboard takes its tag.
The scoreboard takes one completed micro-op per cycle, DMA-in first,
then DMA-out and the compute queues in target order. It decodes the four
sets into member masks and adds the increments to the counts two cycles
later. Completions that meet in one cycle therefore wait their turn, and
a tracker that fills holds the issue of its queue.

The head of each queue is checked one member per cycle, in the order S0,
S1, S2, D. The walk moves on when the member's write count, and for D
also its read count, has reached the micro-op's version, and the head is
released after its last member. A member once reached is not checked
again, because every later version of that LP depends on the waiting
micro-op. A head with no sets is released in the cycle after it reaches
the head, and each member adds one cycle to that.

7.3 Block pins
--------------

bxm_cmd is laid out as a parent with six blocks, which are bxm_cmd_fetch,
bxm_cmd_reject, bxm_cmd_dispatch, bxm_cmd_prog, bxm_cmd_sb and
bxm_cmd_ctl. Decode, the command check, the two job controllers, ingest
and the queues of bxm_cmd_issue stay in the parent. Every output of the
first five blocks leaves a register with no logic between the register
and the pin, and so does every output of the parent's own logic toward
them, except the inputs listed at the end of this section. Each flag
that decodes a state is a register of its own, loaded from the next
state, and each field that a pointer selects from an entry is read one
cycle ahead from the entry that the pointer will select. The registers
that serve the block pins are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 16 36 18

   * - Signal
     - Sent by
     - Register
     - Added latency
   * - f_req_valid, out_valid, idle
     - bxm_cmd_fetch
     - req_valid_reg, out_valid_reg, idle_reg
     - none
   * - push_ready, ctl_push_valid, idle
     - bxm_cmd_reject
     - ready_reg, offer_reg, idle_reg
     - none
   * - ctl_push_uop (completion address)
     - bxm_cmd_reject
     - send_addr_reg, which takes a push to the same entry directly
     - none
   * - cpl_image, done_ring, done_status
     - bxm_cmd_reject
     - image_phase_reg, image_status_reg, image_tag_reg, done_ring_reg,
       done_status_reg
     - none
   * - in_ready, hold_valid, assign_valid, idle
     - bxm_cmd_dispatch
     - idle_reg, hold_reg, assign_valid_reg
     - none
   * - push_valid, push_target, push_data, push_sbt
     - bxm_cmd_prog
     - out_valid_reg, out_target_reg, out_data_reg, out_sbt_reg
     - 1 cycle per micro-op, 2 cycles at the end of a program
   * - comp_push
     - bxm_cmd_prog
     - comp_push_reg
     - 1 cycle
   * - reject_valid, pass_valid
     - parent (bxm_cmd_check)
     - reject_valid_reg, pass_valid_reg
     - none
   * - check_idle, decode_valid
     - parent (bxm_cmd_check, bxm_cmd_decode)
     - idle_reg, out_valid
     - none
   * - job_idle, job_active
     - parent (bxm_cmd_job)
     - idle_reg, active_reg
     - none
   * - push_ready toward bxm_cmd_prog, one bit per compute queue
     - parent (bxm_cmd_queue)
     - room_reg
     - none
   * - chk_job, chk_sbt
     - parent (bxm_cmd_queue)
     - check_job_reg, check_tag_reg
     - none
   * - pick_valid, pick_job, pick_sbt
     - parent (bxm_cmd_issue)
     - pick_valid_reg, pick_job_reg, pick_sbt_reg
     - none, moved out of bxm_cmd_sb
   * - clear_valid, clear_job
     - parent (bxm_cmd_issue)
     - clear_valid_reg, clear_job_reg
     - 1 cycle per region claim

T_DONE is written into a completion by bxm_cmd_ctl, which takes it in the
first cycle the completion is offered to bxm_dma. bxm_cmd_reject and
bxm_cmd_wb send the other 96 bits of the completion, so no path leaves
bxm_cmd_ctl and returns to it through another block.

bxm_cmd_prog moves a pushed step into its output registers and counts it
into the LP versions in the same cycle, so the versions that a micro-op
carries are those of the steps ahead of it. The output registers take a
step in a cycle in which they are empty or their micro-op is taken, so
one micro-op can leave in every cycle. A kill clears them. A
micro-op offered in the cycle of its job's kill may be taken, and its
queue marks it killed and drops it, as it does with any push in that
cycle. ``comp_push`` follows the take by one cycle and is not raised for
a killed job. A program ends only once the output registers are empty,
so its job has counted every push before the done pulse.

The scoreboard clears a claimed region one cycle after the claim is
granted. A job pushes its first body read three cycles after the grant
at the earliest, so no head check of the new job reads a count that the
clear has not reached. The completion pick of section 7.2 and its
registers sit in bxm_cmd_issue, in front of the scoreboard's pins.

The pass offer of bxm_cmd_check is not gated by the software reset
request. While ``srst_req`` is high the check drops its command in
ST_PASS and bxm_cmd_dispatch ignores the offer, so no command passes.

The pins that have logic on both sides are listed below. Each is timed
in full only in the parent's run.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Pins
     - Reason
   * - bxm_cmd_ctl outputs job_push_ready and reject_push_ready
     - The round-robin grant of section 7.1 answers the three offers in
       the cycle they arrive. A registered ready needs an input stage,
       which adds a cycle to every control-write bound of the interface
       specification (section 3.5), and those bounds have no cycle to
       spare.
   * - bxm_cmd_ctl outputs dctl_valid and reject_issued
     - An offered control write is withdrawn in the cycle that kills its
       job, so the kill inputs reach both outputs in that cycle.
   * - bxm_cmd_ctl outputs done_valid, done_job, done_cls and
       reject_done
     - The write response (``dctl_done``) is passed on in its own cycle.
       A register would add a cycle to the header and completion bounds.
   * - bxm_cmd_ctl outputs dctl_uop, dctl_data, head_job, head_cls and
       head_free
     - The inline data is selected from the images by the queue head and
       carries T_DONE, which is taken in the first cycle of the offer.
   * - bxm_cmd_ctl outputs err_count_valid and err_count_code
     - A bus error on a completion write arrives up to two cycles after
       its response and is counted in the cycle of ``cpl_valid``. A
       register would move ``cpl_valid`` to three cycles after
       ``dctl_done`` (section 7).
   * - bxm_cmd_ctl inputs job_push_valid, job_push_uop, job_push_cls,
       job_hdr_image, job_cpl_image and job_killing
     - These are decodes and fields of bxm_cmd_job and bxm_cmd_wb in the
       parent, and they meet the grant and data select of bxm_cmd_ctl
       above.
   * - bxm_cmd_fetch input out_ready
     - It is the ready of the decode register, which bxm_cmd_check
       releases. It is high whenever fetch offers, because fetch starts
       only while the decode register is empty.
   * - bxm_cmd_prog input req
     - The program request of a job drops in the cycle its job fails or
       a software reset is requested, and bxm_cmd_prog ignores it for
       one cycle after its done pulse. A registered request needs a
       second ignored cycle and starts every program one cycle later. It
       has not been registered.

The cycles of the cases before the change (commit 3c78bfc) and after it
(commit 724b976) are listed below, on seed 1. The added latencies are
hidden behind the compute of each job, and no count moved. Every run was
bit-exact with the reference model and met the completion rules that
its case checks.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Run
     - Cycles, before and after
   * - ``make case C=ctmul_n8192_l4 BUILD=small``
     - 437,508 from doorbell to completion, 97.5% lane use
   * - ``make case C=ctmul_n16384_l8 BUILD=large``
     - 673,774 from doorbell to completion, 96.6% lane use
   * - ``make case C=rotate_n8192_l4 BUILD=small``
     - 164,013 from doorbell to completion, 98.3% lane use
   * - ``make case C=rotate_n16384_l8 BUILD=large``
     - 401,772 from doorbell to completion, 97.9% lane use
   * - ``make case C=stream_mix BUILD=small``
     - 2,365,253 in all, longest job 934,501
   * - ``make case C=cpl_rule_idle BUILD=small``
     - 116,580 in all, 9 of 9 completions with counted cycles
   * - ``make case C=cpl_rule_busy BUILD=small``
     - 381,348 in all, 8 completions checked, at most 4 other control
       writes and 30 body bursts
   * - ``make case C=cpl_rule_overlap BUILD=small``
     - 88,663 in all, 9 of 9 completions with counted cycles
   * - ``make case C=cpl_rule_pause BUILD=small``
     - 105,231 in all, 9 of 9 completions with counted cycles

8 Top level
===========

``bxm_top`` takes the build parameters of section 1 and has the ports
listed below. AXI4-Lite and AXI4 signals follow the AMBA names with the
``s_`` and ``m_`` prefixes. Every ready and valid output is low while
``rst`` is high.

================ === ============= ==========================================
Port             Dir Width         Meaning
================ === ============= ==========================================
clk              in  1             400 MHz clock
rst              in  1             synchronous reset, active high
s_awvalid        in  1             AXI4-Lite write address
s_awready        out 1
s_awaddr         in  16
s_wvalid         in  1             AXI4-Lite write data
s_wready         out 1
s_wdata          in  32
s_wstrb          in  4
s_bvalid         out 1             AXI4-Lite write response
s_bready         in  1
s_bresp          out 2
s_arvalid        in  1             AXI4-Lite read address
s_arready        out 1
s_araddr         in  16
s_rvalid         out 1             AXI4-Lite read data
s_rready         in  1
s_rdata          out 32
s_rresp          out 2
m_awvalid        out 1             AXI4 write address
m_awready        in  1
m_awid           out 5
m_awaddr         out 40
m_awlen          out 8
m_awsize         out 3
m_awburst        out 2             always INCR
m_wvalid         out 1             AXI4 write data
m_wready         in  1
m_wdata          out AXI_DW
m_wstrb          out AXI_DW / 8
m_wlast          out 1
m_bvalid         in  1             AXI4 write response
m_bready         out 1
m_bid            in  5
m_bresp          in  2
m_arvalid        out 1             AXI4 read address
m_arready        in  1
m_arid           out 5
m_araddr         out 40
m_arlen          out 8
m_arsize         out 3
m_arburst        out 2             always INCR
m_rvalid         in  1             AXI4 read data
m_rready         out 1
m_rid            in  5
m_rdata          in  AXI_DW
m_rresp          in  2
m_rlast          in  1
irq              out 4             one level interrupt per ring
================ === ============= ==========================================

9 RAM wrappers
==============

Every RAM sits behind one of two wrappers in rtl/common. ``bxm_ram_sp``
has one port that reads or writes per cycle, and ``bxm_ram_tp`` has one
write port and one read port. Both return read data one cycle after the
read is enabled and hold it while the port is idle. After a write,
``bxm_ram_sp`` read data is undefined, and a ``bxm_ram_tp`` read of the
address written in the same cycle is undefined, so clients must not
rely on either.

In synthesis, and in simulation with ``BXM_RAM_MACROS`` defined, an array
of at most 4,096 bits stays a register array, because the flow refuses
an inferred memory over 4,096 bits. A larger array is tiled from one
kind of ASAP7 macro, as many rows deep and columns wide as its shape
needs. The kind chosen has the least macro area plus 250 um2 per macro,
a charge for the halo and pin access of each macro. Both wrappers make
this choice with the same constant functions, held in
``rtl/include/bxm_ram_tiling.vh``, each over its own table of macros.
The upper address bits pick the row, and unused data bits of the last
column are tied to zero. The macros each wrapper can use are listed below.

============== ======================================================
Wrapper        Macros
============== ======================================================
bxm_ram_sp     fakeram7_2048x39, fakeram7_256x256, fakeram7_64x256,
               fakeram7_256x34, fakeram7_256x32, fakeram7_128x64,
               fakeram7_64x28, fakeram7_64x25, fakeram7_64x21
bxm_ram_tp     fakeregfile_128x64, fakeregfile_64x64, fakeregfile_32x46
============== ======================================================

Any width and depth is supported. The write mask of the register files
is held at all ones.

``bxm_ram_sp`` takes ``OUT_REG`` (default 0). With ``OUT_REG`` set, the
read data leaves a register after the macro row select and arrives two
cycles after the read is enabled. The register loads in every cycle, so
it holds the data while the port is idle. bxm_spad sets it for its banks.

Simulation uses the behavioural array unless ``BXM_RAM_MACROS`` is
defined (``make case C=<case> RAM=macro``). The macro models in
dv/macro are written from the pin lists of the platform's LEF and
Liberty files. They drive X on a one-port read after a write and on a
register-file read of the address being written, so a client that
relies on either fails. The testbench's ``flip_bit`` task works with
both models.
