==========================
Brixham-FHE Verification
==========================

1 Testbench
===========

The top-level testbench ``bxm_tb`` places ``bxm_top`` as ``dut`` between
two bus-functional models. An AXI4 slave memory model stands for card
memory on the master port, and an AXI4-Lite master stands for the host on
the register port. Both protocol checkers are bound to ``bxm_top``, and
the bxm_dma checker to ``bxm_dma``. The reference model writes each test
case as a folder of memory images and a host script, and the testbench
loads the image, releases reset and runs the script line by line. A case passes when the script reaches its end
with no failed check, and the run then prints ``TEST PASSED``. Every
failure stops the run through ``$fatal`` with the script line and a short
reason.

The clock runs at 400 MHz (2.5 ns). The pin reset is held for 16 cycles
at the start of a run. The memory model and the AXI4-Lite master are
reset with the block, as AXI requires, so a pin reset drops every
transaction in flight. Every cycle count in this document is a count of
``clk`` rising edges since time zero.

The bench files are listed below. ``dv/tb/files.f`` names them in
compile order, after the RTL list.

========================== ================== ==========================================
File                       Module             Role
========================== ================== ==========================================
dv/tb/bxm_axi_mem.sv       bxm_axi_mem        AXI4 slave memory model
dv/tb/bxm_axil_master.sv   bxm_axil_master    AXI4-Lite master
dv/sva/bxm_axi4_checker.sv bxm_axi4_checker   AXI4 protocol checker
dv/sva/bxm_axil_checker.sv bxm_axil_checker   AXI4-Lite protocol checker
dv/sva/bxm_cmd_cpl_sva.sv  bxm_cmd_cpl_sva    bxm_cmd completion and queue checkers
dv/sva/bxm_dma_sva.sv      bxm_dma_sva        bxm_dma checker, bound in the same file
dv/sva/bxm_top_sva.sv      (bind statements)  both checkers bound to ``bxm_top``
dv/tb/bxm_tb.sv            bxm_tb             top level and case script runner
========================== ================== ==========================================

1.1 Run options
---------------

The testbench takes the plusargs below. Random choices in the models
come from their own generators, seeded from ``+seed``, so a run repeats
exactly.

====================== ============ ================================================
Plusarg                Default      Meaning
====================== ============ ================================================
``+case=DIR``          (required)   case folder holding mem.hex and script.txt
``+seed=N``            1            seed of the memory model and the lite master
``+max_cycles=N``      5,000,000    watchdog, the run fails at this cycle
``+max_job_cycles=N``  0 (off)      fail if a timed job exceeds N cycles
``+min_lane_use=P``    0 (off)      fail if NTT_BUSY / NTT_CYCLES is below P percent
``+axi_trace``         off          print every AR, AW and B handshake, each last or
                                    failed R beat and each edge of the units' reset
====================== ============ ================================================

1.2 Memory model
----------------

``bxm_axi_mem`` holds card memory as sparse 64-bit words, and words never
written read as zero. It has the parameters DW (512 or 256), IW (5) and
AW (40), and its ports carry the AMBA names with the ``s_`` prefix. It
accepts up to 32 read bursts and 32 write bursts at a time.

Read latency is counted from the AR handshake to the cycle in which the
first R beat is valid. Write-response latency is counted from the later
of the AW handshake and the last W beat to the cycle in which B is valid.
Each burst draws its latency uniformly from the set range, and the
write-response range can be set apart from the read range.

With reordering off, read bursts are answered in AR order and write
responses in AW order, each burst without a break. With reordering on,
any burst whose latency has elapsed and that is the oldest of its ID may
answer, and R beats of different IDs interleave beat by beat. Order
within one ID is always kept. Backpressure is a percentage applied each
cycle to each channel: AWREADY, WREADY and ARREADY drop, and BVALID and
RVALID gaps appear, with that probability. It is set for all five
channels at once or for one channel alone. W beats are taken ahead of
their AW, up to 16 beats.

Memory is seen through the bus as follows:

* read data is sampled when the AR handshake happens,
* write data becomes visible when its B handshake happens, with WSTRB
  applied byte by byte,
* a burst that touches an error window gets that window's response on
  every beat, read data is zero and write data is dropped.

A master therefore sees its own write only after the write response,
which is the strictest ordering AXI allows for device memory.

The model flags the errors below and stops the run, unless
``fatal_on_error`` is cleared, in which case it only counts them in
``error_count``.

* a burst type other than INCR,
* a burst longer than 16 beats, which is the engine's own limit,
* a burst that crosses a 4 KiB boundary,
* a beat size wider than the bus,
* WLAST on any beat but the last of the burst,
* a body write under a valid header, described in section 1.5.

While ``rst`` is high every ready and valid output of the model is low,
and outstanding bursts are dropped. Memory contents survive a reset.

The settings and backdoor calls of the model are listed below. The
testbench reaches them as ``u_mem.<name>``.

=========================================== ==================================================
Call                                        Effect
=========================================== ==================================================
``set_seed(seed)``                          seeds the model's generator
``set_latency(min, max)``                   read and write-response latency, default 200, 200
``set_write_latency(min, max)``             write-response latency alone
``set_reorder(on)``                         reordering and interleaving by ID, default off
``set_backpressure(pct)``                   stall percentage on every channel, default 0
``set_stall(channel, pct)``                 stall percentage on ar, r, aw, w or b alone
``add_error_window(lo, hi, kind, dir)``     SLVERR or DECERR for bursts touching [lo, hi)
``clear_error_windows()``                   removes every window
``load_hex(path)``                          stores an image file
``compare_hex(path, mismatches)``           counts words that differ from an image file
``peek(addr)``, ``poke(addr, data)``        reads or writes one 64-bit word
``watch_read(addr)``                        starts recording the first R beat with that byte
``read_seen(addr)``                         cycle of that beat, or -1
``write_seen(addr)``                        cycle of the last W beat to that byte, or -1
``watch_b(addr)``                           records the first B of a burst over that byte
``b_seen(addr)``                            cycle of that response, or -1
``guard_body(hdr, lo, hi, magic)``          flags writes to [lo, hi) while hdr holds magic
``unguard_body(hdr)``                       removes that guard
``inject_fault(name)``                      ``rlast`` or ``bid``, for checker tests only
=========================================== ==================================================

The counters ``reorder_seen``, ``interleave_seen`` and ``w_lead_seen``
count bursts answered out of order, R beats taken from another burst
while one was unfinished, and W beats taken ahead of their AW.

1.3 AXI4-Lite master
--------------------

``bxm_axil_master`` runs one transaction at a time through the tasks
``write(addr, data)`` and ``read(addr, data)``, which stop the run on a
response other than OKAY, and ``write_resp`` and ``read_resp``, which
return the response. Each valid and ready is delayed by a random 0 to
``max_delay`` cycles. With skew on, AW and W get separate delays, so
either can lead. The testbench uses a maximum delay of 2 with skew on.
The master records the cycle in which both AW and W of the last write
were accepted (``write_accept_cycle``).

1.4 Protocol checkers
---------------------

The checkers are modules of concurrent assertions and cover points with
a little bookkeeping logic. ``dv/sva/bxm_top_sva.sv`` binds
``bxm_axi4_checker`` to the memory port of ``bxm_top`` as
``u_axi4_checker`` and ``bxm_axil_checker`` to the register port as
``u_axil_checker``. The AXI4 checker keeps, per ID, the lengths of the
read bursts outstanding and, in AW order, the lengths of the writes, so
W data may lead its address. The bxm_dma checker of ``unit_dma`` is
bound to ``bxm_dma`` inside ``bxm_top`` as well, so every top-level case
also runs its ID, share, kill and CRC-order properties
(``a_done_after_crc`` among them).

The AXI4 checker asserts the properties below. The AXI4-Lite checker
asserts the same for its five channels, with responses checked against
the count of accepted requests and at most four transactions of each
kind outstanding.

====================== ===================================================================
Assertion              Property
====================== ===================================================================
a_reset_quiet          no ready or valid is high from the second cycle of reset on
a_reset_no_transfer    no handshake in any reset cycle
a_known                no valid or ready is unknown outside reset
a_<ch>_hold            a valid stays high until its ready (AW, W, B, AR, R)
a_<ch>_stable          the payload is stable while valid waits for ready
a_aw_incr, a_ar_incr   INCR bursts of at most 16 beats
a_aw_4k, a_ar_4k       no burst crosses a 4 KiB boundary
a_wlast                WLAST on exactly the beat given by AWLEN
a_wlast_early_data     a W burst sent ahead of its AW has AWLEN + 1 beats
a_w_length             no W burst runs past 16 beats
a_r_requested          an R beat only for an ID with a read outstanding
a_rlast                RLAST on exactly the beat given by ARLEN of that ID
a_b_requested          a B only for an ID with a write whose data is complete
a_read_limit           at most 32 read bursts outstanding
a_write_limit          at most 32 write bursts outstanding
====================== ===================================================================

Note that a reset property cannot cover the first reset cycle, because
synchronous flops hold arbitrary values until the first edge with
``rst`` high. A request in the first cycle after reset is legal and is
exercised on purpose.

1.5 Measurements and guards
---------------------------

The testbench records the ring registers that the host writes. Each
write to a ring's TAIL register stamps the commands it posts with the
cycle in which the write was accepted. When ``wait_cpl`` sees a
completion, the bench matches it to the oldest open command of that
queue entry and prints the tag, status, noise estimate, T_DETECT, T_DONE
and the doorbell-to-completion time, measured to the cycle of the
completion's W beat. The longest such time is printed at the end of the
case, with the butterfly lane use read from NTT_BUSY and NTT_CYCLES.

``watch`` and ``bound`` measure detection to completion. The event is
the bus beat at which the engine can first know the fault, and the
completion is its W beat, as in the timing guarantees of the interface
specification. ``watch`` records the first R beat that carries the
byte, and ``watch_b`` records the first B response of a write burst that
covers it, with any response code. The event of each class is listed
below.

===================================== ==================================================
Class                                 Event
===================================== ==================================================
coefficient range                     R beat of the offending word
CRC mismatch                          last R beat of the body
read bus error                        R beat of the first word inside the error window
write bus error                       B response of the burst holding the first word
                                      inside the error window (``watch_b``)
header classes, header key overlap    last beat of each header the operation reads
classes of the command check          last beat of the command fetch
command check after a slot load       last R beat of the parameter body of that load
scratchpad ECC                        last R beat of each operand body
flip ahead of a watched read          return of that read's data (``spad_read_flip``)
===================================== ==================================================

The classes of the command check are SLOT, MALFORMED except a key
overlap that only the header lengths show, GALOIS for an even g or a g
of at least 2N, and LIMBS for MODDROP on a slot with L = 1.

The order of the header reads is not fixed, so a header class gets one
bound per header and the latest header is the event. The flip of an ECC
case is not on the bus. The bodies are in before the add reads the
flipped row, so the measured time is an upper bound of the true one. In
the stream cases an ECC job can be aborted before its bodies are in,
so its event is the first body beat of operand A, which comes before
the flip and again gives an upper bound.

On each doorbell the bench also reads the posted command and, when
operand A has a valid header, guards the result body, whose length follows
from the limb count and N of operand A (one limb fewer for MODDROP). Any
write that lands in a guarded body while the result header still holds
the magic stops the run. The guard is removed when the job's completion is
seen and at any reset, so every case checks that the result header is
invalidated before the body is written. When another open command writes
the same result, its guard is put back at once.

``wb_watch`` follows the write-back of one result on the AW and B
channels, and stops the run at the first request that breaks the order
of the interface specification (section 3.4). The rules are listed
below. A request and a response in the same cycle count as request
first, because the request was issued before the response arrived.

* A body write is issued only while no header write is unanswered and
  the committed header lacks the magic.
* A header write is issued only while no body write is unanswered.
* The completion write is issued only while no header or body write of
  the result is unanswered.

``cpl_after_header`` applies the completion rules at the ports of the
interface specification (section 3.5) to the job of a ``wb_watch``. An
AW counts as a control write when it goes to a completion queue or to
the result header of a posted command. The watched completion is the AW
whose W beat has strobes on the entry, because a completion beat of the
entry below may start at the same address, and every count is taken as
it stood at that AW. t_H is the first cycle by which the job's last
header write and every write whose AW was taken before it have their
responses. From t_H up to the completion's AW handshake the bench counts
the cycles in which AWVALID and WVALID are low and no write burst waits
for its response. The run stops when more than WRITES control writes
were taken between the AW of the header and that of the completion, or
when the counted cycles exceed BASE + PW n + PB m, where n is the number
of those control writes and m the number of AW handshakes in the same
interval that are not control writes. A cycle in which a write response
arrives counts as answered for that burst, as t_H does for the header.
``cpl_measured`` stops the run when fewer than MIN of the completions
checked so far had a counted cycle, so a case that means to measure the
rule on cycles cannot pass on a write channel that was never idle. The
rule on cycles holds only while the other job is not aborted, so a case
shows with ``wb_idle`` that every job it expects to abort has completed
before the write-back began.

``wb_expect`` then checks the counts. A job that aborts before
write-back issues no header or body write, and n write-backs of one
result issue 2n header writes, at least n body writes and, before the
watched completion, 2n header responses.

Every write of CTRL.SOFT_RESET arms a drain check, which runs when the
units' reset next falls and is dropped by a pin reset. The bench stamps
each AR and AW burst with the first cycle in which its address was
offered. A burst offered from the third cycle after the write was
accepted up to the clear stops the run, unless it is one read on ID 28
or 29 or a write into a completion queue that was set up before the
request. The run also stops if the time from the last R or B response
to the clear exceeds the bound of the interface specification (section
9.2). When no response came after the request, the time is counted from
the request. The check prints the time from the request and from the
last response, and the count of bursts that were let through.

``expect_reads`` counts read bursts from AR to the RLAST beat on the
port. The units' reset is seen through a probe bound to ``bxm_cmd``,
whose ``rst`` input is driven by the top's reset register, so
``soft_reset_then_write`` finds the end of a software reset without
relying on an instance name.

2 Case format
=============

The reference model writes each case into a folder under ``build/``, never
committed. The files of a case folder are listed below.

================== =============================================================
File               Contents
================== =============================================================
mem.hex            initial card memory
expect_*.hex       words that memory must hold after the case
load_*.hex         memory written by ``load`` while the case runs
script.txt         host actions, one per line
================== =============================================================

An image line is either ``@`` followed by a hex byte address, which sets
the current address and must be a multiple of 8, or a 64-bit word of 16
hex digits, stored little-endian at the current address, after which the
address advances by 8. A line starting with ``#`` is a comment.

Script numbers are hex unless the table says decimal, and ``#`` starts a
comment line. The script commands are listed below.

============================================== ==============================================================
Command                                        Action
============================================== ==============================================================
``write ADDR DATA``                            AXI4-Lite write, response must be OKAY
``read ADDR DATA MASK``                        AXI4-Lite read, compared under MASK
``poll ADDR DATA MASK TIMEOUT``                read until (value & MASK) == DATA, TIMEOUT decimal cycles
``wait_cpl ADDR PHASE TIMEOUT``                wait until the completion at ADDR holds PHASE, decimal cycles
``expect_cpl ADDR TAG STATUS NOISE``           compare completion fields, ``-`` for don't care
``expect_mem FILE``                            compare memory against an image in the case folder
``expect_irq MASK VALUE``                      compare the irq pins under MASK
``latency MIN MAX``                            response latency range, decimal cycles
``reorder 0|1``                                out-of-order and interleaved responses by ID
``backpressure PCT``                           stall percentage on every channel, decimal
``stall CH PCT``                               stall percentage on channel ar, r, aw, w or b alone, decimal
``write_latency MIN MAX``                      write-response latency range alone, decimal cycles
``error_window LO HI KIND DIR``                KIND slverr or decerr, DIR read, write or both
``error_clear``                                removes every error window
``ecc_flip BANK WORD BIT``                     flips one stored bit of a scratchpad bank, decimal
``watch NAME ADDR``                            records the R beat that carries byte ADDR
``watch_b NAME ADDR``                          records the B response of the write burst that covers ADDR
``bound NAME CPLADDR CYCLES``                  completion W beat at most CYCLES after event NAME, decimal
``cycles N``                                   waits N cycles, decimal
``reset N``                                    asserts the pin reset for N cycles, decimal
``reset_then_write N ADDR DATA [R D M]``       pin reset for N cycles, then the write, and the read of R
                                               compared with D under M, in the first cycle after it
``soft_reset_then_write T ADDR DATA [R D M]``  software reset, then the same accesses in the first cycle
                                               after the units' reset falls, within T decimal cycles
``expect_reads MIN``                           at least MIN read bursts outstanding, decimal
``wb_watch NAME HDR END CPL``                  follows the write-back of the result at HDR with its body
                                               up to END and its completion at CPL (0 for none)
``wb_expect NAME COUNT``                       COUNT write-backs seen by NAME, decimal, 0 for none
``wb_idle NAME``                               no header or body write of ``wb_watch`` NAME seen yet
``cpl_after_header NAME WRITES BASE PW PB``    completion of ``wb_watch`` NAME against the rules at the ports
                                               (section 1.5), all decimal
``cpl_measured MIN``                           at least MIN completions checked with counted cycles, decimal
``order NAME1 NAME2``                          watched read NAME2 seen after watched read NAME1
``wait_watch NAME TIMEOUT``                    waits until the event of watch NAME is seen, decimal cycles
``wait_reads MIN TIMEOUT``                     waits until at least MIN read bursts are outstanding, decimal
``wait_wb_body NAME TIMEOUT``                  waits until a body write followed by ``wb_watch`` NAME is
                                               unanswered, decimal
``expect_reset_reads MIN``                     at least MIN read bursts outstanding at the last reset, decimal
``abort_watch NAME``                           records the bursts outstanding at the event of watch NAME
                                               and every write after it
``abort_expect NAME CPL MIN``                  at least MIN read bursts outstanding at that event, checked
                                               first, then none outstanding now and no write after the
                                               event but one beat at CPL
``spad_snapshot``                              copies every scratchpad word
``spad_flip_written BANK BIT1 BIT2``           flips two bits of every word of BANK changed since the
                                               snapshot, decimal
``spad_expect_scrubbed``                       every word changed since the snapshot decodes as a zero
                                               residue with its check bits
``spad_read_flip NAME REQ LANE T BIT [BIT]``   flips BIT of the word that LANE of the next read of
                                               scratchpad requester REQ fetches, within T cycles, decimal
``expect_log ADDR NAME``                       compares the error log at ADDR with the read of flip NAME
``load FILE``                                  stores an image file of the case folder in card memory
``ecc_flip_span BANK FIRST COUNT BIT``         flips one bit in COUNT words of a bank from FIRST, decimal
``cpl_near CPL CYCLES CPL1 [CPL2 ...]``        a listed completion W beat within CYCLES (decimal) of CPL's
``cpl_order CPL1 CPL2 [CPL3 ...]``             completion W beats in the order listed
``max_cycles N``                               moves the run watchdog of ``+max_cycles`` to N, decimal
``end``                                        ends the case
============================================== ==============================================================

``load`` writes card memory through the backdoor, so a case loads the
commands and objects of its next jobs only after the completions that
share their ring entries or memory have been read. This is how a case
posts more commands than a ring holds and reuses object memory in a
long stream. ``cpl_near`` and ``cpl_order`` compare the cycles of the
last W beat written to each completion entry.

``ecc_flip`` calls ``flip_bit(word, bit)`` of the RAM model of bank b,
which is reached as ``dut.u_spad.g_bank[b].u_ram``, and the scratchpad
commands read its words with that model's ``peek_word(word)`` function.
A scrubbed word holds a zero residue with its check bits. The bench
computes the check bits of the (43,36) code itself from the check matrix
in ``rtl/include/bxm_spad_defs.vh``, with the seven check bits above the
36-bit residue, and ``spad_expect_scrubbed`` fails for every changed
word that does not equal that code word. It also reports how many
changed words have a nonzero syndrome. The wrapper keeps ``flip_bit``
and ``peek_word`` with the macro models too
(``make case C=<case> RAM=macro``). There ``flip_bit`` reaches the macro
that holds the word, and ``unit_ram`` checks it, while ``peek_word``
reads a simulation copy of every word written, because the tiles cannot
be indexed by a variable. After ``reset`` the
next command starts in the first cycle after reset, but the lite master
can delay its request by up to two cycles. ``reset_then_write`` and
``soft_reset_then_write`` turn the delay off for their accesses, so the
write and the read are both presented in that cycle.

``spad_read_flip`` samples the request nets of one requester in
``bxm_top`` (``sp_req_valid``, ``sp_req_write``, ``sp_req_lp``,
``sp_req_row``, ``sp_req_mode``, ``sp_req_logn`` and ``sp_req_job``)
between clock edges. At the first read request it computes the bank and
word of the given lane from the placement rule of the unit interfaces
(section 3) and flips the bits at once, so they are in place before the
grant. The data of that read returns ``BXM_SPAD_RD_LAT`` (9) cycles
after the grant, and that cycle is the event of ``bound`` and
``abort_watch`` for the flip's name. ``expect_log`` expects VALID set,
the flipped bank and word, the requester and the job bit of the request.

``expect_reset_reads`` checks the read bursts outstanding in the cycle
in which a pin reset is asserted, or in which a software reset request
is accepted (the lesser of that cycle and the next).
``soft_reset_then_write`` presents that request with no master delay.

3 Unit benches
==============

Unit benches live in ``dv/unit/<name>/`` with a ``files.f`` and a top
module ``tb_<name>``. ``make unit T=<name>`` builds one with the
parameters of the chosen build and runs it, and it passes when it prints
``TEST PASSED``. Each bench has a cycle watchdog and fixed seeds.

The datapath benches (ntt, mmul, bconv, sksc, ksw and auto) share one
responder, ``bxm_unit_resp`` in ``dv/unit/common``. It holds the
scratchpad contents in coefficient order, maps row and stride requests
as the port specifies, returns read data exactly ``BXM_SPAD_RD_LAT``
cycles after the grant and grants in a random share of cycles. Its
constant port answers in order after ``BXM_CP_LATENCY`` cycles. Each
bench sets the allowed access modes, the logn code, the LPs that may be
read and written, the slot and, for bxm_auto, the one constant address,
and any other access stops the run. The spad bench drives the real
scratchpad and keeps its own reference image.

3.1 Bus models bench
--------------------

``tb_axi_bfm`` proves the memory model, the lite master and both checkers
without the engine. A traffic generator in the bench drives random
reads and writes of 1 to 16 beats on random IDs, keeps its own copy of
memory and checks every beat and response. It never reads a beat that a
write in flight covers, so every expected value is defined. The bench
runs the phases below in order, and the checkers are bound throughout.

======================== ====================================================================
Phase                    Checks
======================== ====================================================================
Image                    load and compare of an image file, one changed word found
Fixed latency            exactly 200 cycles for a lone read and a lone write, watch and
                         write-log cycles
Guard                    body write under a valid header flagged, under a zero header not
In order                 300 reads and 300 writes at 200 cycles, no burst out of order
Random                   1,500 of each at 1 to 300 cycles with reordering, 30% backpressure
                         on all channels and W ahead of AW, reordering, interleaving and
                         early W data all seen
Errors                   600 of each with a SLVERR read window and a DECERR write window
Reset                    pin reset with 20 reads and 8 writes outstanding, read in the
                         first cycle after reset, no stale response, then 200 more of each
Lite                     600 register accesses, then the same with random delays and skew
======================== ====================================================================

``dv/unit/axi_bfm/faults.sh <build folder>`` runs the same binary once per
injected fault and passes when every run stops on the named assertion. The
faults and the assertions that must fire are listed below.

================ ====================================================== ======================
Fault            Injection                                              Assertion
================ ====================================================== ======================
aw_hold          AWVALID dropped while AWREADY is low                   a_aw_hold
ar_stable        ARADDR changed while ARREADY is low                    a_ar_stable
wlast            WLAST on beat 1 of a 4-beat write                      a_wlast
rlast            RLAST flipped on one beat by the memory model          a_rlast
bid              a B with no write outstanding                          a_b_requested
read_limit       33 reads outstanding                                   a_read_limit
cross4k          a 2-beat read across a 4 KiB boundary                  a_ar_4k
valid_in_reset   ARVALID high during reset                              a_reset_quiet
lite_b           register BVALID dropped before BREADY                  a_b_hold (lite)
================ ====================================================== ======================

4 Test plan
===========

A test is existing when its bench, or for a top-level test its case
generator in the reference model, is in the repository, and planned
otherwise. Top-level tests run as ``make case C=<case>`` and are reported
as ``top_<case>``. Where the plan name differs from the generator's name,
the case column gives the generator's name. Every top-level case checks
the result body and header bit-exactly against the reference model
through ``expect_mem``, runs the protocol checkers and the result guard,
and starts from random register state. Every expected result that a
case generator writes is also decrypted there with the test secret key.
Each ciphertext that the model encrypts carries its plaintext, every
operation carries the plaintext operation mod t along (the negacyclic
product through NTTs over three primes of B), and the generator fails
unless the decrypted result equals that plaintext and the estimate in
the result header is not below the measured noise. A result without a
plaintext fails the generator too, unless its generator states why it
cannot decrypt (only ``ctmul_max_residue_key``, whose key is not a key
of the test secret).

4.1 Operations, limits and targets
----------------------------------

The tests for correct results, the corner cases and the targets are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 24 36 14

   * - Test
     - Case
     - Covers
     - Status
   * - top_<op>_n<N>_l<l>
     - e.g. add_n4096_l1
     - every operation at every N and limb count of the build, bit-exact
       result, header and completion
     - existing
   * - top_ctmul_max
     - ctmul_n16384_l8, ctmul_n8192_l4
     - multiply at the build's maximum size
     - existing
   * - top_rotate_max
     - rotate_n16384_l8, rotate_n8192_l4
     - rotation at the build's maximum size
     - existing
   * - top_ctmul_target_large
     - ctmul_n16384_l8
     - 750,000 cycles from doorbell to completion with
       ``+max_job_cycles=750000`` and ``+min_lane_use=75``
     - existing
   * - top_ctmul_target_small
     - ctmul_n8192_l4
     - 500,000 cycles with ``+max_job_cycles=500000`` and
       ``+min_lane_use=75``, lane use reported
     - existing
   * - top_ctmul_target_reorder
     - ctmul_n16384_l8_reorder_seed<k>, ctmul_n8192_l4_reorder_seed<k>,
       k = 1, 2, 3
     - the target multiply with ``reorder 1`` and no backpressure, on the
       seed in its name, with the same cycle bound and lane-use floor
     - existing
   * - top_ctmul_max_residue
     - ctmul_max_residue, ctmul_max_residue_key, ctmul_max_residue_nmax
     - multiply with every residue of both operands at q_i - 1, the worst
       fast-conversion overflow and lazy sums, at N = 4,096 and at the
       build's largest N with L limbs, and with the key at p - 1 as well
     - existing
   * - top_rotate_galois
     - rotate_n<N>_l2_g<g>
     - rotation at every N of the build with g = 3, 5, 5^k mod 2N for a
       drawn k, a drawn odd g and 2N - 1, two limbs
     - existing
   * - top_abort_key
     - abort_key_slverr, abort_key_range
     - rotation at N = 4,096 with L limbs aborted during key streaming by a
       SLVERR on a key beat in the first third of the key, or by a word
       equal to P in the first key limb. Read bursts outstanding at
       detection (at least 16 on the large build), all drained before the
       completion, no write after detection but the completion, 20,000
       cycles bound, then a rotation with a good key is exact
     - existing
   * - top_ecc_double_relin
     - ecc_double_relin, ecc_double_relin_nmax
     - multiply with L limbs at N = 4,096 and at the largest N. After the
       first key beat, bits 3 and 17 of the word that lane LANES / 2 + 3
       of the next bxm_ksw read fetches are flipped before its grant. ECC
       within 20,000 cycles of that read's data, no result header, no write
       after it but the completion, ECC_ULOG names that bank and word,
       requester 6 and the request's job, and reads 0 after a write of 1
       to VALID. Every changed word is scrubbed, then the same multiply
       is exact
     - existing
   * - top_chain_equality
     - chain_equality, chain_equality_nmax
     - (a - b)^(t - 1) with t = 40,961 by squarings and products, each job
       reading the previous result, all posted at once. The first
       multiply that leaves no budget reports NOISE without a result
     - existing
   * - top_chain_sum
     - chain_sum, chain_sum_nmax
     - SUM by log2 N rotate-and-add steps (g = 5^(2^k), then 2N - 1) and a
       modulus drop, each job reading earlier results, two limbs
     - existing
   * - top_galois_edges
     - rotate_n<N>_l<l>_g<g>, mal_galois_even, mal_galois_range,
       mal_galois_key
     - g = 2N - 1 gives a result, g = 2N + 1, an even g and a g that is
       not the key's report GALOIS
     - existing
   * - top_galois_after_reload
     - galois_after_reload
     - a rotation by g = 9,001 runs OK on the build's largest N, the slot
       is then reloaded to N = 4,096 under it, and the same g (waiting in
       its check for the load, bound from the load's last beat),
       g = 2N + 1 and g = 2N - 1 on the new contents report GALOIS,
       GALOIS and OK
     - existing
   * - top_slot_and_galois
     - slot_and_galois
     - rotations on an unloaded slot with an even g, with g = 2N + 1 and
       with a g that is not the key's report SLOT, the even g on a loaded
       slot reports GALOIS
     - existing
   * - top_reject_limbs_l1
     - reject_limbs_l1
     - MODDROP and a rotation with g = 0 on a one-limb slot report LIMBS
       and GALOIS from the command check, and an add behind them runs
     - existing
   * - top_stream
     - stream, stream_all
     - 200 jobs on four rings, linear operations and then all but multiply
     - existing
   * - top_stream2000
     - stream2000
     - 2,000 jobs on fixed seeds (section 4.6), 30% malformed, every
       valid result exact, every malformed job reports its class within
       the bound
     - existing
   * - top_stream_mixed
     - stream_mix
     - the same stream with 200 jobs, multiplies and rotations in flight
       next to the ingest of other jobs
     - existing
   * - top_ring_wrap_min
     - ring_wrap_min
     - four rings of two entries, eight commands each, so every ring
       wraps three times and both phase values are seen. Entry 0 holds a
       malformed job on every pass after the first. A ring of one entry
       stays idle after a TAIL write.
     - existing
   * - top_ring_wrap_max
     - ring_wrap_max
     - four rings of 32,768 entries, 65,792 commands each, so every ring
       wraps twice. Commands rejected at the check fill the rings, valid
       jobs sit on both sides of each wrap and a malformed job on each
       wrap entry.
     - existing
   * - top_reject_behind_wait
     - reject_behind_wait
     - both in-flight indices held by ring 1, a valid command waiting on
       ring 0 with three rejected commands behind it, then a second valid
       command and a rejected one. Each rejected command completes within
       20,000 cycles of its fetch, the first three in fetch order, and
       the valid ones complete OK.
     - existing
   * - top_reject_two_rings
     - reject_two_rings
     - rejected commands on rings 0, 1 and 2 posted together, once with
       both indices busy and once idle, complete within the bound and in
       fetch order, and each ring then runs a valid job
     - existing
   * - top_reject_near_completion
     - reject_near_completion
     - a train of 700 rejected commands (800 on the small build) on
       ring 1, one every 30 cycles at a memory latency of 4 to 16 cycles,
       across the completions of jobs on rings 0, 2 and 3. A rejected
       completion lands within 48 cycles of each job's, the rejected ones
       complete in fetch order and the results are exact.
     - existing
   * - top_reject_beside_job
     - reject_beside_job
     - one rejected command posted next to an ADD at a random memory
       latency of 4 to 16 cycles, both completions and the ADD's result
       and header exact
     - existing
   * - top_reject_cpl_bus
     - reject_cpl_bus
     - SLVERR on a rejected command's completion write while a long job
       runs. ERR[0x03] counts it instead of SLOT, INT_STATUS.CPL is set,
       the next command of the ring completes and the job ends OK.
     - existing
   * - top_cpl_behind_rejects
     - cpl_behind_rejects
     - a CTMUL of two limbs at N = 4,096 and t = 257 on ring 0 while
       rings 1, 2 and 3 of 128 entries post only malformed commands, in
       waves of 32 per ring that keep at least 64 pending on each ring
       until the last wave, 14 waves on the small build and 7 on the
       large one, which outlast the multiply. They are rejected at the
       command check (an unloaded slot, each MALFORMED rule, MODDROP on
       a one-limb slot, an even, zero or too large g), and entry 5 of
       ring 2 meets SLVERR on its fetch. In the first wave every eighth
       command carries one of 11 header kinds instead (PARAM, LIMBS,
       GALOIS for a g that is not the key's, NOISE and the key overlap
       seen with the header lengths) and takes the second in-flight
       index, and ``wb_idle`` shows that all of them ended before the
       multiply's write-back. Body classes are left out, because such a
       job can hold that index until the multiply's compute ends and
       fetch then stops behind it. Reads take 8 to 24 cycles with
       reordering, write responses 400 to 800, and AW, W and B stall 25%
       of cycles. The product is exact, the completion meets the
       specification's rules at the ports (``cpl_after_header``), every
       command reports its own status and tag at its own entry with the
       phase of its pass, each check-stage rejection completes within
       20,000 cycles of its fetch, and the last command of each ring
       completes after the job.
     - existing
   * - top_cpl_rule_idle, top_cpl_rule_pause
     - cpl_rule_idle, cpl_rule_pause
     - nine ADD, SUB and PTADD jobs of one or two limbs at N = 4,096 on
       ring 0, posted in six groups of one or two, while rings 1, 2 and
       3 of 128 entries post only commands that the command check
       rejects, 21 waves of 32 per ring of the kinds of
       top_cpl_behind_rejects without the fetch error. The next group is
       posted before the last one is checked, and no job is aborted.
       Reads take 8 to 24 cycles with reordering and write responses 1
       to 8, so the write channel idles after t_H. cpl_rule_idle has no
       backpressure, and every completion must have counted cycles
       (``cpl_measured``). cpl_rule_pause stalls every channel 25% of
       cycles, and at least one completion must have counted cycles.
       Every result is exact, every completion meets both rules at the
       ports (``cpl_after_header``), and every rejected command reports
       its own status at its own entry within 20,000 cycles of its
       fetch.
     - existing
   * - top_ctmul_back_to_back
     - ctmul_back_to_back
     - two maximum-size multiplies in flight, scratchpad peaks
     - existing
   * - top_kill_ntt_batch
     - kill_ntt_batch
     - a PTMUL at N = 4,096 with L limbs, killed by bits 3 and 17 of the
       word of the next bxm_ntt read 0, 3,000, 9,000, 18,000 and 30,000
       cycles after the doorbell (0, 1,500, 4,500, 9,000 and 15,000 on
       the large build, whose transforms are four times as fast). The
       first kill falls on the job's first NTT read and the others later
       in the job. Each reports ECC within 20,000 cycles with ECC_ULOG
       naming the read, and the job posted with it (CTMUL, rotation or
       PTMUL on a slot with other primes, every other time at the
       build's largest N) is exact. A PTMUL on the first slot is exact
       afterwards.
     - existing
   * - top_kill_key_switch
     - kill_key_switch
     - rotations at N = 4,096 with L limbs aborted by a SLVERR on a key
       beat of each target limb in turn, among the digit transforms. Each
       reports BUS within 20,000 cycles, and the CTMUL or rotation posted
       with it, on a slot with other primes and t = 257, is exact.
     - existing
   * - top_kill_key_sweep
     - kill_key_sweep
     - sixteen rotations of two limbs at N = 4,096, each aborted by a
       SLVERR on one key word, the words stepping through the key in
       sixteenths. The rotations alternate between two slots with other
       primes and are posted in pairs, so the job behind each abort
       starts its transforms on the other primes at once. Each reports
       BUS within 20,000 cycles, and one rotation on each slot afterwards
       is exact.
     - existing
   * - top_kill_beside_ntt
     - kill_beside_ntt
     - six one-limb adds on ring 1, aborted in ingest by a coefficient at
       q_0 at points spread over the body or by a CRC mismatch, while the
       older job on ring 0 transforms, so bxm_ntt gets kills for a job it
       holds nothing of. The older job is a PTMUL and a rotation of L
       limbs at the build's largest N, then a PTMUL and a CTMUL of L
       limbs at N = 4,096 on another slot. The adds alternate between the
       older job's slot and a slot with other primes. They read nothing
       until the older job's checks have passed, so their kills fall in
       its transforms after its last operand or key word. Every add
       reports its class, the older job has not completed when the first
       two adds have, and its result is exact.
     - existing
   * - top_ring_switch_chain
     - ring_switch_chain
     - eight rotations, CTMULs and PTMULs of two limbs posted together on
       four rings over three slots (N = 4,096 with t = 65,537, N = 4,096
       with other primes and t = 257, and the build's largest N), so
       consecutive jobs change slot, then after 30,000 idle cycles one
       transform job on each slot. Every result is exact.
     - existing
   * - top_max_disorder
     - ctmul_n16384_l8_rb, rotate_n16384_l8_rb, ctmul_n8192_l4_rb,
       rotate_n8192_l4_rb
     - multiply and rotation at the build's maximum size with
       ``reorder 1`` and ``backpressure 20`` at 200 cycles
     - existing
   * - top_four_rings_irq
     - four_rings_irq
     - one job per ring, each ring's interrupt set and cleared
     - existing
   * - top_two_in_flight
     - two_in_flight
     - two jobs in flight at once, both complete
     - existing
   * - top_barrier
     - barrier
     - barrier flag makes a job wait for all older jobs
     - existing
   * - top_barrier_both_busy
     - barrier_both_busy
     - three adds of two limbs at N = 4,096 posted together, the second
       and third with the barrier flag, so the third is accepted while
       both in-flight indices are busy. Each barrier job's first operand
       header is read after the last body word of every older job, and
       all three results are exact.
     - existing
   * - top_watchdog_expiry
     - watchdog_expiry
     - WATCHDOG at 0 ends an add with WATCHDOG as its compute starts, and
       WATCHDOG at 1,000 ends a rotation at N = 4,096 with WATCHDOG within
       21,000 cycles of the last beat of its operand. Neither writes a
       result header or body, ERR[0x0B] reads 2, and the rotation is
       exact once WATCHDOG holds its reset value again.
     - existing
   * - top_slot_load
     - slot_load_good, slot_load_bad_crc, slot_load_bad_field,
       slot_load_bad_field_l, slot_load_bad_barrett
     - slot load results and verification by CRC, field ranges and
       Barrett constants
     - existing
   * - top_reset_mid_traffic
     - reset_mid_traffic
     - pin reset with jobs in flight, register reads in the first cycle
       after reset, the same jobs again afterwards
     - existing
   * - top_soft_reset_mid_traffic
     - soft_reset_mid_traffic
     - software reset with jobs in flight, then the same jobs again
     - existing
   * - top_access_after_reset
     - r7_reset_first_access, r7_soft_reset_first_access
     - register access in the first cycle after each reset
     - existing
   * - top_reset_idle
     - reset_idle
     - pin reset and then software reset of an idle engine, each with a
       ring base write and a SLOT_STATUS read in the first cycle after
       it, reset values read back, then an add on the ring set up by
       that write is exact
     - existing
   * - top_reset_key_stream
     - reset_key_stream, soft_reset_key_stream
     - each reset while a rotation at N = 4,096 with L limbs streams its
       key, with responses reordered at 200 to 300 cycles. A ring base
       write and an ID read in the first cycle after the reset, reset
       values read back, then a rotation with another operand and key is
       exact, and the killed job has no completion and no result header.
     - existing
   * - top_reset_ids_full
     - reset_ids_full, soft_reset_ids_full
     - each reset with 31 read bursts outstanding, at a memory latency of
       2,000 cycles with reordering: 28 pool IDs held by the key stream
       of a two-limb rotation at N = 4,096 and the ingest of a one-limb
       add, the command fetch of rejected commands on rings 2 and 3, and
       both IDs of a load of slot 3. A ring base write and an ID read in
       the first cycle after the reset, reset values read back, then the
       same two operations on other operands and keys are exact, and the
       killed jobs have no completion and no result header.
     - existing
   * - top_reset_in_soft_reset
     - reset_in_soft_reset
     - pin reset while a software reset waits for six jobs' reads to
       drain (STATUS.SRST read as 1), CTRL read as 0 in the first cycle
       after it, then the same jobs again are exact
     - existing
   * - top_reset_slot_load
     - reset_slot_load
     - a pin reset while a slot load reads its object, with a SLOT_INDEX
       write and a SLOT_STATUS read in the first cycle after it, then a
       software reset while a load reads, during which a second load is
       started. SLOT_STATUS reads 0 after each reset, the registers
       written during the software reset read 0, and the slot then loads
       and runs an add that is exact.
     - existing
   * - top_reset_write_back
     - reset_write_back, soft_reset_write_back
     - each reset while a body write of an add's result waits for its
       response (``wait_wb_body``), with a valid older header in the
       result buffer. A ring base write and an ID read in the first cycle
       after the reset, reset values read back, no completion and an
       all-zero result header, then the same add into the same buffer is
       exact.
     - existing
   * - top_galois_after_grow
     - galois_after_grow
     - g = 8,193 reports GALOIS on a slot at N = 4,096, and after a reload
       of that slot to the build's largest N the same g runs OK and exact,
       while g = 2N + 1 (waiting in its check for the load, bound from the
       load's last beat) and an even g report GALOIS
     - existing
   * - top_galois_bad_reload
     - galois_bad_reload
     - a rotation runs OK on slot 2, a reload of slot 2 fails its CRC, and
       rotations on it with an even g (waiting in its check for the load),
       g = 2N + 1 and g = 2N - 1 all report SLOT. A good reload then
       brings the slot back for a rotation by 2N - 1.
     - existing
   * - top_ecc_single
     - ecc_single
     - an add at the build's largest N and limb count, with bit 3 of the
       word that lane 5 of the first bxm_mmul read after 12,000 cycles
       fetches flipped before its grant. The result is exact, ECC_CORR
       reads 1, ECC_UNCORR and ECC_ULOG read 0, ECC_CLOG names that bank
       and word, requester 3 and the request's job, and reads 0 after a
       write of 1 to VALID.
     - existing
   * - unit_axi_bfm
     - faults.sh
     - memory model, lite master and both checkers, nine injected
       protocol faults
     - existing
   * - unit_barrett
     -
     - Barrett multiply and reduce against Python integers
     - existing
   * - unit_barrett_lazy10
     - unit_barrett
     - 10-term sums of (p - 1)^2 over the smallest and largest legal primes
     - existing
   * - unit_secded
     -
     - SECDED encode and decode, every single and double error
     - existing
   * - unit_spad_error_log
     - unit_spad
     - the scratchpad with bxm_regs behind it: ECC_ULOG and ECC_CLOG
       fields for single and double flips at chosen banks and words in
       row and stride reads, two failing lanes in one read (the lower
       bank wins, also where it is served by the higher lane), a double
       above a single, first read held, W1C with and without the VALID
       byte, a clear in the cycle of a logged read, counters against the
       logged reads, and the pin reset. Every read's event is checked
       against the bank, word, requester and job computed from the
       placement rule
     - existing
   * - unit_regs_error_log
     - unit_regs
     - ECC_ULOG and ECC_CLOG from driven events: reset values after pin
       and software reset, field positions, a read with both kinds, hold,
       W1C with strobes and a clear in the cycle of an event
     - existing
   * - unit_dma
     -
     - ingest, key stream, writes, bus errors, kill with 32 reads
       outstanding, throughput at 200 cycles, read rate inside streams
       with interleaved returns, no new burst under a software reset
       with ingest, key stream, write-back and slot load in flight
     - existing
   * - unit_dma_crc_order
     - unit_dma
     - CRC-32C over random transfer orders and 4 KiB splits
     - existing
   * - unit_spad, unit_mmul, unit_check, unit_cmd, unit_regs, unit_ksw,
       unit_auto
     -
     - unit benches of those units
     - existing
   * - unit_cmd_fetch_verdicts
     - unit_cmd
     - command check at fetch: even, zero and too large Galois elements,
       MODDROP on a one-limb slot, key overlap at one limb, SLOT over
       MALFORMED over LIMBS and GALOIS, and a command that waits for a
       slot load and is then checked against the new N
     - existing
   * - unit_cmd_reject_order
     - unit_cmd
     - with two jobs in flight, a rejected command behind a waiting
       accepted one on its ring completes while both jobs still run;
       rejected commands of rings made ready in one cycle and a fetch
       read error complete in fetch order; a write error on a rejected
       completion is counted as BUS for that command while the job in
       flight ends OK
     - existing
   * - unit_cmd_reject_meets_job
     - unit_cmd
     - a rejected completion and a job's control write offered in the
       same cycle, both completions correct
     - existing
   * - unit_cmd_reject_flood
     - unit_cmd
     - malformed commands on two rings, fetched one cycle after each
       request, while bxm_dma takes one control write in eight, answers
       each after 20 to 120 cycles and holds all of them for 120 of every
       160 cycles, and eight one-limb jobs write back. Rejected
       completions leave in verdict order, at most 8 control writes are
       issued between a job's header and its completion and at most 5
       rejected completions after the header's response, a job's
       completion waits behind a rejected one, and a rejected completion
       is passed by a job's write
     - existing
   * - unit_ntt
     -
     - forward and inverse NTT against the reference model at every N
     - existing
   * - unit_ram
     -
     - both RAM wrappers on the macro models against a reference array,
       for the scratchpad bank, wide, shallow, odd-depth and register
       shapes, with ``flip_bit``
     - existing
   * - unit_bconv
     -
     - q to Bsk fast conversion with the m~ step, residues at q_i - 1,
       with the conversion checker ``bxm_conv_sva`` bound
     - existing
   * - unit_sksc
     -
     - scale-and-round and Shenoy-Kumaresan against the model, and a sweep
       of residue tuples of three primes below 2^10, with the conversion
       checker ``bxm_conv_sva`` bound. The sweep over every tuple runs
       only with ``+toy_full`` (about 20 minutes) and is not part of
       ``make test``.
     - existing
   * - model
     -
     - reference model against galois NTTs over each prime, a schoolbook
       negacyclic product over the full q and CRT with NumPy object
       arrays, decrypted results and the estimate against measured noise
     - existing
   * - formal_ring
     -
     - no ring command lost or duplicated
     - planned
   * - formal_bank_writer
     -
     - at most one writer reaches a bank per cycle
     - planned

4.2 Malformed input
-------------------

Each malformed case ``mal_<kind>`` places one malformed job, which must
end with its class's status and without a result header. The classes and
their cases are listed below, and all of them are existing. Every
``mal_<kind>`` case, every malformed job of the stream cases and the job
on an unloaded slot in the slot load cases check the bound of 20,000
cycles from detection to completion with the events of section 1.5.

============================= ========================================================= ==========
Class                         Cases                                                     Status
============================= ========================================================= ==========
coefficient at or above q_i   mal_range, mal_range_last (last beat of the last limb),   RANGE
                              mal_range_pt, mal_range_last_nmax and
                              mal_range_last_a_nmax (the same word in operand B or A
                              at the build's largest N and limb count),
                              mal_range_key_last and mal_range_key_last_nmax (the
                              last word of a Galois key equal to q_(l-1), at
                              N = 4,096 and at the largest size),
                              mal_range_pt_last_nmax (the last plaintext word of a
                              PTMUL equal to t at the largest size)
parameter or level mismatch   mal_param_psid, mal_param_logn, mal_param_level,          PARAM
                              mal_param_limbs_mix, mal_param_type
unloaded slot                 mal_slot                                                  SLOT
CRC mismatch                  mal_crc                                                   CRC
SLVERR or DECERR              mal_bus_read_slverr, mal_bus_read_decerr_last,            BUS
                              mal_bus_write_slverr, mal_bus_write_decerr_last
limb count out of range       mal_limbs_zero, mal_limbs_high, mal_limbs_pt,             LIMBS
                              mal_limbs_moddrop
Galois element                mal_galois_even, mal_galois_range, mal_galois_key         GALOIS
noise budget                  mal_noise, mal_noise_edge                                 NOISE
uncorrectable scratchpad      mal_ecc                                                   ECC
malformed command             mal_cmd_opcode, mal_cmd_reserved, mal_cmd_word5,          MALFORMED
                              mal_cmd_align, mal_cmd_high, mal_cmd_unused_key,
                              mal_cmd_galois, mal_cmd_key_overlap
============================= ========================================================= ==========

``mal_class_ops`` raises every class of the table except GALOIS once with
each of the seven operations, and GALOIS once with ROTATE. It runs at
N = 4,096 on a slot of two limbs with t = 257, so a multiply of two limbs
keeps its budget and reaches the body checks, and its NOISE job is a
multiply of one limb. Operand A carries the fault of every class that is
found in a header or a body (a wrong PSID, zero limbs in every
ciphertext and key, a noise estimate of 0xFF00, a wrong CRC, a word at
q_0 + 5 and a read error on its first body beat). The 57 jobs of the command, header and body
classes are posted together on four rings. The ECC jobs then run one at a
time, each with bits 3 and 17 flipped in the word that lane LANES / 2 + 3
of the first read of its program's first scratchpad reader fetches. That
reader is bxm_mmul for ADD, SUB and PTADD, bxm_ntt for PTMUL, bxm_bconv
for CTMUL, bxm_auto for ROTATE and bxm_ksw for MODDROP. ECC_ULOG must
name each flipped word, ERR of each class must count its jobs, and an add
afterwards must be exact.

4.3 Review findings
-------------------

The tests that cover the findings of the design review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 6 44 36 14

   * - ID
     - Test
     - Check
     - Status
   * - R1
     - unit_barrett
     - lazy sums of up to ten (p - 1)^2 terms at the smallest and largest
       legal primes reduce exactly
     - existing
   * - R1
     - top_ctmul_max_residue
     - multiply with every residue at q_i - 1
     - existing
   * - R2
     - unit_cmd
     - no source LP changes before its micro-op ends
     - existing
   * - R2
     - top_ctmul_n8192_l4, top_ctmul_n16384_l8, top_rotate_n8192_l4,
       top_rotate_n16384_l8
     - reused LP slots keep program order, bit-exact result
     - existing
   * - R3
     - unit_ksw, unit_cmd
     - no key request without a key-stream micro-op, and no key stream
       before the digits of its target limb
     - existing
   * - R3
     - top_rotate_n4096_l1, top_rotate_n8192_l4, top_rotate_n4096_l2,
       top_rotate_n16384_l8
     - key stream and ingest share the read port without a hang
     - existing
   * - R3
     - top_max_disorder (ctmul_n16384_l8_rb, rotate_n16384_l8_rb,
       ctmul_n8192_l4_rb, rotate_n8192_l4_rb)
     - the same with responses reordered and backpressure
     - existing
   * - R4
     - top_two_in_flight, unit_cmd
     - two jobs in flight, every LP write inside its job's region, LIMBS
       for a program over the capacity
     - existing
   * - R4
     - top_ctmul_back_to_back
     - two maximum-size multiplies in flight
     - existing
   * - R4
     - top_stream_mixed
     - multiplies next to the ingest of other jobs
     - planned
   * - R5
     - top_malformed_behind_long_job (malformed_behind_long_job)
     - a malformed job behind a long one completes within 20,000 cycles
       of detection
     - existing
   * - R6
     - unit_dma, top_mal_ecc, top_mal_range_key, top_mal_crc_key
     - kill with 32 reads outstanding, during ingest, during writes and
       at random points, aborts on a scratchpad error and during key
       streaming
     - existing
   * - R6
     - top_ecc_double_relin, top_abort_key
     - double-bit error on a read of the key switch during
       relinearization and aborts during key streaming, bound,
       outstanding reads and writes after detection measured
     - existing
   * - R7
     - top_reset_mid_traffic, top_soft_reset_mid_traffic
     - no stale ID or response after a reset, the same jobs again
     - existing
   * - R7
     - top_r7_reset_first_access, top_r7_soft_reset_first_access
     - each reset with read bursts outstanding, then a write of ring 2's
       base and a read of ID in the first cycle after it. The write
       holds, and a job posted on ring 2 completes OK.
     - existing
   * - R7
     - top_reset_key_stream, top_reset_in_soft_reset
     - each reset during key streaming with reordered responses, and a
       pin reset inside a software reset, then jobs reading other data
       are exact
     - existing
   * - R7
     - top_reset_ids_full
     - each reset with 31 read bursts outstanding, the most that the ID
       use of the interface specification allows at once, then an
       access in the first cycle after it and the jobs again on other
       data
     - existing
   * - R8
     - top_mal_galois_even, top_mal_galois_range, top_mal_galois_key,
       top_c4_slot_reload, the top_rotate cases (g = 2N - 1)
     - g checked against N of the verified slot and against the key, a
       reload that changes N
     - existing
   * - R8
     - top_galois_after_reload, top_slot_and_galois,
       top_galois_after_grow, top_galois_bad_reload
     - rotation on a slot reloaded to a smaller and to a larger N,
       priority of SLOT over GALOIS, also after a failed reload
     - existing
   * - R9
     - top_r9_dependent_ring (dependent_other_ring)
     - a job on another ring reading a result waits for its header
       response, with write responses reordered
     - existing
   * - R9
     - top_r9_reordered_writes
     - the same jobs with 10% backpressure, and ``wb_watch`` on both
       results. Each completion is issued only after its header's
       write response.
     - existing
   * - R10
     - top_ctmul_n8192_l4, small build
     - 500,000 cycles from doorbell to completion with
       ``+max_job_cycles=500000`` and ``+min_lane_use=75``, lane use
       reported
     - existing
   * - R11
     - unit_dma
     - CRC combined in any transfer order, over 4 KiB splits and LP
       orders
     - existing
   * - R11
     - top_mal_crc_key
     - a key body CRC mismatch reports CRC
     - existing

4.4 Second-review cases
-----------------------

The tests for the cases found by the second review are listed below. The
result guard of section 1.5 runs in every case, so each of them also
checks that no body is written under a valid header.

.. list-table::
   :header-rows: 1
   :widths: 6 30 50 14

   * - ID
     - Test
     - Check
     - Status
   * - C1
     - top_c1_result_is_operand
     - ADD naming operand A as its result, with a coefficient equal to
       q_i in the last word of B. The job reports RANGE, A is unchanged
       and no write reaches A's range. The same ADD with a good B then
       writes A + B over A.
     - existing
   * - C1
     - top_c1_reused_result
     - a valid result overwritten by a second job, posted after the first
       ends and then with both in flight. ``wb_watch`` sees the header
       invalidated before every body write, and the memory ends with the
       later job's result.
     - existing
   * - C2
     - top_c2_shared_tag
     - two jobs in flight on rings 0 and 1 with one tag. The older is an
       ADD at the build's largest N and L, and the younger has a range
       error. The younger reports RANGE within 20,000 cycles while the
       older still runs, and the older completes OK with its result.
     - existing
   * - C3
     - top_c3_wait_on_abort_barrier, top_c3_wait_on_abort_overlap
     - job A aborts on a CRC mismatch, and job B waits on it by its
       barrier flag or by reading A's result range. B's first read comes
       after A's last body beat, B completes OK with its result, and A's
       result range is not written.
     - existing
   * - C4
     - top_c4_slot_reload
     - J1 on slot 3 computing, a load of slot 3 with another parameter
       set started, J2 on slot 3 built for the new set. J1 completes OK
       on the old contents, the load completes OK and J2 completes OK on
       the new contents.
     - existing
   * - C5
     - top_c5_moddrop_one_limb (mal_limbs_moddrop)
     - MODDROP of a one-limb ciphertext reports LIMBS
     - existing

4.5 Cover points
----------------

The cover points are ``cover property`` statements and covergroup bins in
the checkers of ``dv/sva``. Every simulation is built with
``--coverage-user``, so each one is counted in the run's coverage data,
and ``make coverage`` (section 5.4) fails a checker file in which any
point was never hit, summed over every unit bench and case of both builds.
The checkers bound in the unit benches carry their own points (kills while
running, FIFO full, the DMA ID shares and others), and the AXI4 checker and
``bxm_top_cover`` carry those of the test plan, which are listed below.
``bxm_top_cover`` is bound to ``bxm_top`` by ``dv/sva/bxm_top_cover.sv``
and watches the command fetch, the control write queue of bxm_dma, the
check results and the memory port.

============================ =============== ===================================================
Cover point                  Where           Event
============================ =============== ===================================================
c_reads_full                 AXI4 checker    32nd read burst outstanding
c_writes_full                AXI4 checker    32nd write burst outstanding
c_read_error                 AXI4 checker    SLVERR or DECERR on an R beat
c_write_error                AXI4 checker    SLVERR or DECERR on a B
c_read_stall                 AXI4 checker    RVALID held against RREADY low
c_data_before_address        AXI4 checker    W beat accepted ahead of its AW
c_reset_with_reads           AXI4 checker    reset with reads outstanding
c_reset_with_writes          AXI4 checker    reset with writes outstanding
cg_sizes (28 bins)           bxm_top_cover   each operation completing OK or NOISE at
                                             N = 4,096, at the build's largest N, at one limb
                                             (two for MODDROP) and at LMAX limbs
cg_classes, cp_class_op      bxm_top_cover   each malformed class with each of the seven
(65 bins)                                    operations, except GALOIS, which only ROTATE can
                                             raise, and MALFORMED also with an opcode that
                                             names no operation
cg_classes, cp_end (1 bin)   bxm_top_cover   a completion with WATCHDOG
cg_rings (8 bins)            bxm_top_cover   a completion on each ring with phase 1 and with
                                             phase 0, the latter only after the ring wrapped
c_read_reordered             bxm_top_cover   first R beat of a burst that overtakes an older one
c_read_interleaved           bxm_top_cover   R beat of another ID inside a burst
c_read_ids_all               bxm_top_cover   31 read bursts outstanding at the AXI4 read port
                                             (AR handshakes less last R beats), the most
                                             that one command fetch at a time allows
c_read_split_4k,             bxm_top_cover   a burst shorter than 16 beats that ends on a 4 KiB
c_write_split_4k                             boundary
c_read_slverr, _decerr       bxm_top_cover   each error response on an R beat
c_write_slverr, _decerr      bxm_top_cover   each error response on a B
c_jobs_both_barrier          bxm_top_cover   both job slots busy while a command with the
                                             barrier flag waits in dispatch
c_scrub_after_abort          bxm_top_cover   scrub of a job slot whose job was killed
c_ecc_single, c_ecc_double   bxm_top_cover   a corrected and an uncorrectable scratchpad read
c_pin_reset_<phase>,         bxm_top_cover   the pin reset or a software reset starting while
c_soft_reset_<phase>                         key reads are open (key_stream), a slot load is
                                             busy (slot_load) or a body or write burst is
                                             open (write_back)
============================ =============== ===================================================

The operation of a job's completion is taken from its job slot and the
size from its first header. A rejected command has no job slot, so its
operation is taken from the command fetch by its tag, and a case that
reuses a tag for another operation may count one rejection under the
wrong operation. A job of one limb that ends with NOISE counts for its
size, because a multiply of one limb has no budget with the test moduli.

4.6 Long streams
----------------

The cases stream2000 and stream_mix post 2,000 and 200 jobs over four
rings of 64 entries, so the rings of stream2000 wrap seven times. They run on the fixed seed of
``make`` (``SEED``, default 1), which fixes the job order, the operands
and the memory model. Slot 0 holds N = 4,096, L = 2 and t = 257, where
a multiply of two-limb operands still has budget. Reads and write
responses take 200 to 300 cycles, with reordering and 10% backpressure.
The jobs of each kind are listed below.

============================= ============ ===========
Kind                          stream2000   stream_mix
============================= ============ ===========
ADD                           360          36
SUB                           310          31
PTADD                         290          29
PTMUL, two limbs              150          15
MODDROP, two limbs            150          15
ROTATE, random odd g          75           8
CTMUL, two limbs              65           6
Malformed, classes in turn    588          58
Double-bit scratchpad error   12           2
============================= ============ ===========

The malformed jobs take the nine classes of the requirements and the
malformed command in turn, and each class its kinds of section 4.2 in
turn, with write-response errors among the bus errors. Operand limb
counts are 1 or 2.

Jobs are posted in steps of 16. The commands, operands, keys and zeroed
result headers of a step come from a load file into one of four memory
windows, and a step is loaded only after the jobs that used its window
four steps earlier have completed and been checked. At most 64 jobs are
posted at a time, and the entries of a ring are rewritten only after
their previous completions have been read. Valid jobs read a pool of
six ciphertexts of each limb count, four plaintexts and one
relinearization key, loaded once. Each rotation has its own g and key.
Objects under an error window lie in memory that is never reused.

A job with a double-bit error runs alone. The jobs posted before it
complete, the job is posted, and 2,500 cycles later bits 3 and 17 are
flipped in every word of bank 5. Rows that the job wrote before the
flip are read back with an uncorrectable error wherever its region
lies, and the rows it writes later get fresh check bits.

Every valid result and header is compared bit-exactly, so a job after
a malformed one is checked like any other, and every malformed job is
checked for its status and for the bound from its events of section
1.5.

The costs measured so far are listed below, as CPU time on one core of
the project's machines. Generation is the reference model writing the
case folder, and simulation is the Verilator run.

============ ====== ============ ============= ============== =====================
Case         Build  Generation   Simulation    Cycles         Run
============ ====== ============ ============= ============== =====================
stream_mix   small  3.2 s        309 s         2,637,262      to its end
stream_mix   large  3.2 s        252 s         1,188,694      to its end
stream2000   small  46 s         3,038 s       24,743,237     to its end
stream2000   large  24 s         2,017 s       12,210,683     to its end
============ ====== ============ ============= ============== =====================

stream2000 writes about 600 MB of image files. The other stream runs
above had the 20,000-cycle limit of their ``bound`` lines raised so that
they ran past the bound misses of an earlier bxm_cmd. In the large
build's stream2000 all 1,400 valid results were exact, all 600 malformed
jobs reported their own class, and 16 of 808 bounds were missed, all by
classes of the command check. The small build's run
(``make stream2000``) kept the limit of 20,000 cycles. All 1,400 valid
results were exact, all 600 malformed jobs reported their own class,
and all 808 bounds were met, the longest at 3,107 cycles.

5 Runs
======

5.1 Checks of one build
-----------------------

``make test`` runs, for the build chosen by ``BUILD``, lint, elaboration,
the testbench build and the per-landing top-level cases of
``dv/tb/cases_<build>.txt``. With ``BUILD=small`` it also runs the unit
benches in ``dv/unit`` and the reference model's self-test, which covers
both builds. ``make test_full`` adds the cases of
``dv/tb/cases_<build>_full.txt`` and, on the large build, the unit
benches, and a release runs it on both builds. A failure listed in
``dv/known_fail.txt`` is reported as known and does not fail the run. The
fault runs of ``dv/unit/axi_bfm/faults.sh`` are not part of ``make test``.

``PAR`` checks run at a time, by default one per core (``nproc``). The
testbench is built first with one compile job per core, and the cases
then run longest first. Each unit bench builds with two compile jobs.
A unit bench spends most of its time in the C++ compiler, so every bench
except ``sksc`` and ``barrett``, whose runs are longer, is compiled at
``-O0`` (Verilator's ``OPT_FAST`` and ``OPT_GLOBAL``). Where ccache is
installed, every Verilator build compiles through it, and the Verilator
runtime is then compiled once per run rather than once per bench. The
wall-clock and CPU seconds of every check are written to
``build/<build>/times.txt``, costliest first.

stream2000 is in no case list, because one run takes about 35
CPU-minutes on the large build and 50 on the small one (section 4.6).
A release runs it with ``make stream2000``, which runs both builds, one
after the other (``STREAM_BUILDS`` names fewer). ring_wrap_max is the
slowest case of the lists.

Every Verilator build of ``make test``, the unit benches and the
testbench alike, carries line, branch and cover-point counters, and every
run writes its ``coverage.dat`` into its own folder, which
``make coverage`` merges (section 5.4). ``COVERAGE=0`` builds without
them.

``make mutants`` runs the mutant table ``dv/mutants/table.tsv`` on the
small build. Each row is a deliberate one-line RTL fault, given as old
and new text with the test that must catch it. The fault is applied to
a copy of the repository and that test is run there, and a mutant
counts as killed only when the copy builds and its test fails. The rows
run are those of the units named by ``MUTANT_UNITS`` in the Makefile.

5.2 Case lists
--------------

Each top-level case is named in exactly one of the two lists of its
build. A line holds the case name and, after ``#``, the CPU seconds of
its generation and simulation, measured one case at a time with the
testbench already built. The times were taken on a shared machine and
vary with its load by up to a factor of three, so they serve to order
and choose cases rather than to predict a run. The run order is taken
from them, and a case without a time runs first.

The per-landing list keeps every operation at the smallest and the
largest N and limb count of the build, so each operation runs on both
builds in every landing. It also holds the multiply cycle targets, the
lane-use floors, every malformed class on the small build and the
malformed cases of the large build that its list names, the slot loads
and the reset cases. Every case of the review tables of sections 4.3
and 4.4 runs in each landing on at least the small build, and the runs
of the same cases at the large build's maximum size are in its full
list. The 200-job stream with every operation and every malformed class
(stream_mix) runs in each landing on both builds. The other 200-job
streams (stream and stream_all) and the query chains are in the full
lists, and the 2,000-job stream runs only in ``make stream2000``. The full list holds
the rest, including these cases on both builds: mal_range_last_nmax,
mal_range_last_a_nmax, mal_range_key_last, mal_range_key_last_nmax,
mal_range_pt_last_nmax, reset_idle, reset_in_soft_reset,
reset_slot_load, galois_after_grow, galois_bad_reload and stream_all.
ring_wrap_min, ecc_single, reset_key_stream and soft_reset_key_stream
run in each landing on the small build, for the cover points of section
4.5, and are in the full list of the large build. So do mal_class_ops,
watchdog_expiry, barrier_both_busy, reset_write_back and
soft_reset_write_back, which hit the points that no other per-landing
case reaches. reset_ids_full, which hits ``c_read_ids_all``,
cpl_behind_rejects, cpl_rule_idle and cpl_rule_pause run in each
landing on both builds. The split is given below.

============================== ============================================= =====================================
Cases                          Per-landing list                              Full list
============================== ============================================= =====================================
add, sub, ptadd, large         once at every N and once at 1, 4 and 8 limbs  the rest of N 4,096 to 16,384 by
                               (nine cases)                                  1 to 8 limbs
add, sub, ptadd, small         N = 4,096 with one limb, N = 8,192 with four  N = 4,096 with 2 to 4 limbs,
                               limbs                                         N = 8,192 with 1 to 3 limbs
ptmul                          N = 4,096 with one limb, the build's largest  the rest of the cross
                               N and limb count
moddrop                        N = 4,096 with two limbs, the build's         the rest of the cross
                               largest N and limb count
rotate, ctmul                  every listed size                             the rest of the cross
malformed, slot, reset, small  all but the cases named above                 the cases named above
malformed, slot, reset, large  the cases its list names                      the rest of the classes and
                                                                             c1_reused_result, so that every
                                                                             class runs on both builds
four_rings_irq, barrier,       none                                          both builds
rejected
commands beside other jobs,
rotations by g other than
2N - 1 at N = 4,096
review cases, large            N = 4,096 forms                               ctmul_max_residue_key and _nmax,
                                                                             ecc_double_relin_nmax, the _rb
                                                                             cases, ctmul_back_to_back
review cases, small            all                                           none
stream2000                     none                                          neither, both builds run through
                                                                             ``make stream2000``
stream_mix                     both builds                                   none
kill cases around the NTT      none                                          small build, and on the large build
                                                                             kill_ntt_batch, kill_key_switch and
                                                                             kill_key_sweep
stream, chain_sum,             none                                          both builds
chain_equality
target multiply with           none                                          both builds, seeds 1, 2 and 3
reordering only
============================== ============================================= =====================================

Rotation and multiply run in every landing at the sizes that the
per-landing list names (N = 4,096 and the build's largest N), and the
rest of their size cross runs from the full list. With t = 65,537 a
multiply of one or two limbs leaves no budget, so those cases check the
NOISE status rather than a product.

5.3 Mutants
-----------

``make mutants`` runs the mutant table ``dv/mutants/table.tsv`` on the
small build. Each row is a deliberate one-line RTL fault, given as file,
line, old and new text with the test that must catch it. The table is
committed before any run. A row leaves it only when its mutant does not
build or its line is gone, and is then kept in ``dv/mutants/dropped.tsv``
with the reason. Later draws only add rows. The rows run are those of
the units named by ``MUTANT_UNITS`` in the Makefile.

Each row names the quickest test known to kill it, which is the unit
bench of its own unit on the small build unless the row names another
build. A row is moved to a quicker test only after that test has been
seen to kill it.

Every row is placed before any build. The line is taken from the named
file when that file still holds the old text, at the match nearest the
row's line number. When the named file is gone or lacks the text, as
after a file split, the other files of the same unit folder are
searched, and the match nearest the row's line number is used. The run
fails for a row whose text is found nowhere, or whose nearest match is
not unique or lies in more than one file.

The fault is applied to its own copy of the repository and the row's
test runs there. A mutant counts as killed only when the copy builds
and its test fails, and a stop by the bench's cycle watchdog counts as
a failure. A build error or the wall-clock limit of 900 s is never a
kill. A survivor is accepted only through its equivalence proof in
``dv/mutants/proofs`` or a waiver in ``dv/mutants/waived.tsv``. Each
process of a proof may use 600 s of CPU time, and the proof 1,800 s of
wall-clock time, so that load on the machine does not decide the
outcome. A proof that runs out of either counts as unproved.

A mutant copy is built without coverage counters (``COVERAGE=0``),
because no report reads its data and the counters slow both its
compile and its run. It keeps the optimization that ``make test`` uses
for the same bench. Every copy compiles through the ccache folder of
the repository, so the C++ of each unit bench is compiled in full once,
by the first row of that bench, and a later mutant build compiles only
the files that its fault changes. One row of each bench runs ahead of
the others to fill the cache. ``MUTANT_WORKERS`` rows run at a time, by
default half of ``PAR`` rounded up, each with two compile jobs. The
verdict line of each row gives its wall-clock seconds, build and test
together, and the CPU seconds of its build and test.

5.4 Coverage
------------

``make coverage`` merges the ``coverage.dat`` of every unit bench and
case that the last ``make test`` of each build ran, with
``verilator_coverage``, and writes its lcov form. ``dv/coverage.py``
reads both and writes ``build/coverage/report.txt`` with the line and
branch figures of every file of ``rtl/``, of every unit folder and of the
whole, the exclusions and every cover point with its count, and
``build/coverage/results.txt`` with one verdict line per figure. A line
that it cannot parse, a passed check that left no coverage data, or an
exclusion that matches no point fails ``coverage_data``. A check that
failed stops in ``$fatal`` without data and is reported by ``make test``.

The goals are listed below. A unit folder or the whole with either
figure under its goal fails, and so does a checker file with a cover
point that no run hit, or a ``cover property`` that no run compiled.

============================== ======================= =====================
Figure                         Goal                    Result line
============================== ======================= =====================
lines of rtl/ as a whole       90%                     coverage_total
branches of rtl/ as a whole    90%                     coverage_total
lines and branches of a unit   90% each                coverage_<folder>
cover points of a checker file every point hit once    cover_<file>
============================== ======================= =====================

Branches are the arms of every ``if``, ``else`` and ``case`` item that
Verilator counts, and a line counts as covered when any of its points
was hit in any instance.

In the testbench build, ``dv/tb/coverage.vlt`` turns the counters off in
the lane leaves (bxm_barrett, bxm_mul, bxm_modadd, bxm_modsub,
bxm_mulred, the NTT butterfly and the lanes of bxm_bconv, bxm_mmul and
bxm_ksw), in bxm_ntt_lanes and ``bxm_ntt_defs.vh`` and in bxm_cmd_set,
whose loop bodies run in every cycle. With them counted, a top-level
case took twice the CPU time. The figures of these files come from the
unit benches, which instantiate them. Note that the functions of
``bxm_ntt_defs.vh`` are counted in the module that includes them,
whatever the exclusion of the include says. Excluding the include alone
left 70 counters in the NTT lanes of the small build, so bxm_ntt_lanes
is excluded as a whole. The include's 56 counters in bxm_ntt_port,
bxm_ntt_table and bxm_ntt_twiddle remain. The testbench files
that hold no cover point (``bxm_tb``, the memory model, the AXI4-Lite
master and the checkers ``bxm_axil_checker`` and ``bxm_top_sva``) carry
no counters either, because no report reads their lines.

An exclusion is allowed only for code that no input can reach, such as
the default arm of a complete case. Each one is a line of
``dv/coverage_exclude.txt`` with the file, a line or a range of lines,
``line``, ``branch`` or ``all``, and the reason, and the report counts
them. The present entries are the constant functions of the CRC and RAM
leaves, which Verilator counts but which run only while the design is
elaborated, because only localparams call them.

5.5 CI
------

``make ci`` runs five stages: the per-landing checks of the large
build, those of the small build, ``make formal``, ``make mutants`` and
``make coverage``. The first four run side by side and draw on one pool
of ``PAR`` jobs, so the two testbench builds overlap and a core left
idle by one stage is taken by another. Coverage reads the data of both
builds and runs after them. Each stage is timed on its own sub-make,
which waits for every check of that stage, so its line gives the
stage's own wall-clock span and CPU seconds, children included, even
though the spans overlap. A ``checks`` line gives the four together.
The run then prints the five costliest checks of each build from
``times.txt``, each failure and the totals. ``.ci/run`` prints the same
line for its package installation. The measured results are kept in
the README.

Every make and Verilator build below ``make ci`` takes its compile jobs
from that pool, the testbench builds included, so ``JOBS`` sets only
Verilator's own threads there. Only the first job of each mutant worker
runs beside the pool, which puts about ``MUTANT_WORKERS`` - 1 jobs more
than ``PAR`` on the machine while the mutant stage runs. Each check of
``times.txt`` also gives its peak memory, that of its largest process.
``TB_WRAP_<build>`` and ``ELAB_WRAP_<build>`` are put in front of the
testbench build and of Yosys in ``make elab``, to pass a build through
a job queue or a memory cap, because the elaboration of the large build
can pass 2 GB.

The testbench build passes ``--output-groups 0`` to Verilator. By
default Verilator joins its C++ files into one file per compile job,
and GCC then compiles each joined file of per-cycle code at ``-Os`` as
one process. With three compile jobs such a file held about 9 MB of
C++ on the small build and 22 MB on the large one, took more CPU time
than its parts compiled one by one, and could not be spread over more
than one core. The files of constructors and coverage registration
compile at ``-O0`` and cost little, so the per-cycle code at ``-Os`` is
nearly all of a testbench build. The case measured on both testbenches
ran at the same speed. The figures are in the README.

Each stage leaves a results file of ``PASS name build`` and
``FAIL name build`` lines, which ``dv/summary.py`` reads with the
known-failure list. The coverage lines carry ``coverage`` and the formal
lines ``formal`` in place of a build, so a known failure of either is
listed with that word. A stage that ends without its results file, or
exits non-zero without a FAIL line, gets one (``coverage_data`` or
``formal``), so a missing target or a crash fails the run.

A new case joins a list as one line, its name and, after ``#``, its CPU
seconds of generation and simulation on one core. A listed time orders
the run and nothing else, and a case without one runs first. A case
adds its own CPU time to its build's stage and about a second of
coverage merging, and it adds no testbench build. A third build joins
``make ci`` as one more entry of ``CI_STAGES`` and one more results file
given to ``dv/summary.py`` and ``COV_BUILDS``, and it adds a testbench
build of its own.


5.6 Reduced build
-----------------

The reduced build is a third parameter set of the same RTL. It is used
to lay out the units that are too large to place whole, with their
lanes as hard macros, and to run those units at gate level. Only sizes
differ from the other builds, as listed below.

============================== ================ ================ ================
Parameter or derived value     Large            Small            Reduced
============================== ================ ================ ================
LANES                          64               16               16
AXI_DW                         512              256              256
LOGN_MAX                       14               13               12
LMAX                           8                4                2
MAC_LANES                      64               32               8
SPAD_DEPTH (words per bank)    24,576           24,576           12,288
CMD_LPS (LP slots per job)     128              128              32
UOP_DEPTH (queued micro-ops)   4                4                2
UOP_TRACK (issued micro-ops)   8                8                2
LPs at the largest N           96               48               48
============================== ================ ================ ================

LANES is 16 rather than 8 because the twiddle base table of bxm_ntt is
written through a group index of log2(LANES) + 2 bits and needs all 64
of its entries, so the NTT is wrong below 16 lanes (``make unit T=ntt``
with 8 lanes fails on its first transform). SPAD_DEPTH is a parameter of
bxm_top, bxm_regs, bxm_cmd and bxm_spad, and it defaults to the 24,576
words of the other builds. At 12,288 words the scratchpad holds 48 LPs
at N = 4,096, which covers the 28 LPs of a multiply at two limbs. In
the reduced build BUILD reads 0x20082C10 and BANK_DEPTH 0x00003000.

CMD_LPS, UOP_DEPTH and UOP_TRACK are parameters of bxm_top and bxm_cmd,
and their defaults are the values of the large and small builds.
CMD_LPS sets the scoreboard entries and expansion counts that bxm_cmd
keeps for each job. It must be a power of two and at least the LP count
of the largest program at LMAX limbs, which is the multiply with 84 LPs
at eight limbs, 48 at four and 30 at two. The bound checker of the
program generator fails a case whose LP sets reach past CMD_LPS.
UOP_DEPTH and UOP_TRACK are the pending and issued entries of each
micro-op queue. bxm_dma takes LOGN_MAX and LMAX for the byte counts of
its CRC shift, which reach 25, 22 and 19 bits in the three builds.

The cases of ``dv/tb/cases_reduced.txt`` run every operation at
N = 4,096 with one and two limbs, a multiply with budget, rotations by
2N - 1 and the 200-job stream with 30% malformed jobs. With t = 65,537
no multiply at one or two limbs has noise budget, so those cases check
the NOISE status, and ``ctmul_n4096_l2_t257`` runs the multiply with
t = 257, which leaves budget at two limbs. ``make test BUILD=reduced``
runs lint, elaboration, the testbench build and the list, and the
reduced build is not part of ``make ci``. The unit benches run only on
the large and small builds.

5.7 Gate level
--------------

``make gl GL_UNIT=<units> BUILD=<build>`` puts the netlists of one or
more units into the top level in place of their RTL. The netlists are
taken from ``make synth`` by default, and ``GL_NETLIST`` names others in
the order of ``GL_UNIT``, such as the final netlists of a layout. The
lane leaves of bxm_ntt, bxm_mmul, bxm_bconv, bxm_sksc and bxm_ksw are
black boxes in their units' netlists, and their own netlists are read
with them, once for all the units that place them. A netlist has no
parameters, so the target declares each unit's parameter names in a copy
of it, which the top level's overrides then find.

With ``GL_BLOCKS=1`` a unit that is laid out in blocks runs in the form
that ``make synth-blocks`` gives it. The parent netlist, synthesized
with its blocks as black boxes, takes the place of the unit, and every
block of the unit's tree in ``syn/config.mk`` is read from its own
netlist, nested blocks included, with all instances of a block bound to
that one netlist. Each block run records the parameters it was
synthesized with in ``params.txt``. The target fails when a block
instance in the netlist that places it has other parameter values, or
when a module is defined twice among the netlists and the RTL that is
read.

By default every leaf instance takes its leaf's netlist. With
``GL_LANES=<n>`` only the first n instances of each leaf in each unit's
netlist take it, in netlist order, and the others keep the leaf's RTL
with the parameters that the leaf module declares. The instances that
take the netlist with ``GL_LANES=1`` are listed below, and ``lanes.txt``
in the run folder gives the form of every leaf instance.

========= ============== ===========================================
Unit      Leaf           Instance with the leaf netlist
========= ============== ===========================================
bxm_mmul  bxm_mmul_lane  ``g_lane[0].u_lane``
bxm_ksw   bxm_ksw_lane   ``g_lane[0].u_lane``
bxm_bconv bxm_bconv_lane ``g_lane[0].u_lane``
bxm_sksc  bxm_bconv_lane ``g_lane[0].u_lane``
bxm_sksc  bxm_mulred     ``u_const.u_fold``, the only one
bxm_ntt   bxm_ntt_bfly   ``u_compute.u_lanes.g_lane[0].u_bfly``
bxm_ntt   bxm_mulred     ``g_table[0].u_table.g_scalar[0].u_scalar``
========= ============== ===========================================

The bxm_mulred of bxm_ntt that takes the netlist is the first scalar
multiplier of the twiddle base table, which builds the table of every
transform, and the 16 twiddle lanes keep their RTL. The leaf instances
that keep their RTL rely on the equivalence check of each leaf netlist
against its RTL.

Two runs follow.

- ``gl-reset`` builds the top level with Icarus, the platform's ASAP7
  cell models and the macro models of ``dv/macro``, holds ``rst`` for 16
  cycles from time zero with every input idle and every register at X,
  and reads the control outputs of the pins and of all eleven units on
  each of the following 64 cycles. Any X or Z fails the run. The log
  names every output read. The qualifiers that only have meaning with
  their valid (``m_wlast``, ``f_rsp_err`` and ``sl_rsp_err`` of bxm_dma)
  are not read, because they are not reset in the RTL either.
- ``gl-case`` builds the top-level testbench with Verilator and runs each
  case of ``GL_CASE``, with its result checked against the reference
  model as in ``make case``. The platform's flip-flop models are
  sequential UDPs, which Verilator cannot compile, so the combinational
  cell models are read with their UDPs defined away and the flip-flops
  come from ``dv/gl/bxm_gl_cells.v``. Their specify blocks are ignored.

The gate-level testbench is built without coverage counters and without
the top-level cover points, which read internal state of bxm_cmd. The
generated C++ is split into files of about 20,000 statements and
compiled at ``-O1`` (``GL_OPT``) with two jobs (``GL_JOBS``). The
compile is a separate make that starts after Verilator has exited, so
the memory of Verilator and of the compile jobs does not add up.
``--x-assign unique`` and ``--x-initial unique`` stay set and every case
runs with ``+verilator+rand+reset+2``, so every flop of a netlist starts
at a random value and only reset clears it. The bound checkers of the
units that keep their RTL stay in, and those of the units in
``GL_UNIT`` are left out. The CPU seconds, wall-clock time and largest
process of the Verilator build, of each case and of the Icarus compile
and run of ``gl-reset`` are written to ``times.txt`` in the run folder.

The testbench commands that reach into the scratchpad bank wrappers
(``ecc_flip``, ``ecc_flip_span``, ``spad_snapshot``,
``spad_flip_written``, ``spad_expect_scrubbed`` and ``spad_read_flip``)
fail the case in a build with the bxm_spad netlist, because its banks
are flattened. The 200-job stream uses ``ecc_flip_span``, so bxm_spad
runs only the multiply.

``make gl-all`` runs every group of ``GL_RUNS`` in turn, and the units
of a group share one build and run the cases of all of them. The groups,
their builds, their ``GL_LANES``, their form and their cases are listed
below. A group in block form takes its netlists from
``make synth-blocks``, and the others from ``make synth``.

==================== ======= ======== ====== ===================
Units                Build   GL_LANES Form   Case
==================== ======= ======== ====== ===================
bxm_check, bxm_regs  small            whole  stream
bxm_spad             reduced          blocks ctmul_n4096_l2_t257
bxm_mmul             reduced 1        whole  ctmul_n4096_l2_t257
bxm_ksw              reduced 1        whole  rotate_n4096_l2
bxm_auto             reduced          blocks rotate_n4096_l2
bxm_bconv            reduced          whole  ctmul_n4096_l2_t257
bxm_sksc             reduced 1        whole  ctmul_n4096_l2_t257
bxm_cmd              reduced          blocks stream
bxm_dma              reduced          blocks stream
bxm_ntt              reduced 1        whole  ctmul_n4096_l2_t257
==================== ======= ======== ====== ===================

Verilator gives every cell instance of a netlist its own scope, so the
memory of a build grows with the cell instances rather than with the
distinct cells, and the reduced units are built one at a time. The
build with the bxm_spad netlist peaked at 2.4 GiB. The builds with every
lane as a netlist did not fit in 5 GiB. bxm_mmul with its 16 lanes (about
421,600 cell instances) and bxm_mmul with bxm_ksw (about 852,000) passed
that limit during verilation and were stopped. With ``GL_LANES=1`` the
lane units fit in 6 GiB, and the bxm_ntt build (about 181,700 cell
instances as netlists) peaked at 5.64 GiB while Verilator and the
compile jobs still ran together. With the separate compile, bxm_bconv
with its 8 lane netlists (about 273,400 cell instances) peaked at
3.6 GiB. Verilating each lane leaf
once as a hierarchical block (``--hierarchical``) did not help, because
the first Verilator process kept about 3 GB while the leaves and the
top level were verilated again beside it. The Icarus reset check of
bxm_mmul and bxm_ksw together grew past 6.5 GB while compiling and was
stopped as well.

The multiply at two limbs with t = 257 runs bxm_bconv, bxm_sksc,
bxm_mmul, bxm_ksw and bxm_ntt, and the rotation runs bxm_auto and
bxm_ksw. Neither run is part of ``make ci``. The results are kept in the
README.

``make gl-equiv`` proves that each lane leaf netlist (bxm_ntt_bfly,
bxm_mmul_lane, bxm_bconv_lane, bxm_ksw_lane and bxm_mulred) implements
its RTL. The netlists are those of the synthesis step of ``make synth``,
and ``EQUIV_NETLISTS`` names a folder of others. With
``EQUIV_UNIT=<units>`` the target proves instead every block and the
parent of each unit named, from the netlists of
``make synth-blocks`` at ``BUILD``. Each block is read at the parameters
recorded in ``params.txt`` of its synthesis run, and the blocks and lane
leaves that it places are black boxes on both sides, as in the flow.

For each proof the flow's own first synthesis step reads the RTL into a
run folder of the proof, and ``syn/equiv.sh`` takes the result through
the flow's Yosys script up to the cell mapping in a new process, as the
flow's second step does, so that the 36x36 multipliers of both sides
share their adder structure. Its flip-flops are mapped with the same
Liberty file and dont-use list as the flow. The netlist's combinational
cells take their functions from the platform's Liberty files. Fill, tap
and decap cells, which only a placed netlist holds, are deleted.

The flow names every flip-flop after the register bit that it drives,
and the RTL side repeats that step. Which name survives when two equal
registers are merged depends on the state of the Yosys process, so the
RTL side is read by the flow's steps in a process of its own rather than
by the proof's own Yosys run. On both sides each flip-flop, RAM
macro and placed block is then cut into inputs and outputs that carry
its instance name and port, and ABC's ``cec`` compares the two
combinational networks with inputs and outputs paired by name. A
register or instance that is missing or renamed on either side leaves a
name without a partner, and the check fails. A pass therefore shows
that the netlist holds the RTL's registers with the same next-state and
output functions, which implies sequential equivalence from any common
start state. A flip-flop that drives no named wire (the read register
of a memory kept in flops) gets a number in place of its name when the
netlist is written, so it cannot be paired. Such flip-flops stay
registers on both sides, starting at zero, and ABC's ``dsec`` proves
the two sequential networks equal with the other cut points still paired
by name. A proof that is undecided or runs past ``EQUIV_SECONDS`` (900 s
by default) fails. Each module writes one PASS or FAIL line to
``build/equiv/results.txt``, or to ``results-<build>-<units>.txt`` for
blocks, and the target fails unless every module passes. Both sides are
read by the same slang front end and coarse Yosys steps, so the proof
covers the cell mapping, the flip-flop mapping and the cell functions,
and a misreading of the RTL shared by both sides would not be found by
it. Such a misreading is left to the gate-level cases, which check the
netlists against the reference model.

6 Formal proofs
===============

``make formal`` runs the SymbiYosys proofs of ``dv/formal``. Each proof
is a ``.sby`` file and a harness module that places one part of the
design at small sizes, drives every other port from free inputs that
are constrained only by their handshakes, and follows one symbolic item
through the part. Yosys reads the RTL through ``read_slang`` with
``SYNTHESIS`` undefined, so the RAM wrappers keep their behavioural
arrays. Each property is a clocked ``assert property`` of one expression,
and each is also written as a concurrent assertion in the bound
checkers, which the unit benches and the top-level cases run in
Verilator.

Every proof is unbounded. The cmd, dma and cpl proofs use k-induction
(smtbmc with yices) at depth 4. Their harnesses hold helper assertions,
named ``a_state_*``, that tie the registers of the design to the model
of the harness by hierarchical reference, which makes the properties
inductive at that depth. A helper assertion is proved like any other.
The spad proof uses abc pdr.

6.1 Runs
--------

Each ``.sby`` file has a prove task and a cover task, and the cmd proof
has a second prove task for its verdict bound. A proof passes only when
all its tasks report PASS within ``FORMAL_LIMIT`` seconds of
wall-clock time (600 by default). An error, a failed base case, a failed
or undecided induction step, an unreached cover point, a missing tool or
a time-out is a FAIL. ``FORMAL_PAR`` proofs run at a time (3 by
default). Each proof prints one line with its verdict and its wall-clock
and CPU seconds, and ``build/formal/results.txt`` holds one line per
proof in the form ``PASS formal_<name> formal``, which
``dv/summary.py`` reads with the other results. ``make formal`` exits
non-zero when any proof fails.

The proofs are listed below with their model sizes. The CPU times are
the process times that SymbiYosys reports for all tasks of each proof,
measured by ``make formal`` on the shared machine, where the four
proofs took 6 s to 35 s of wall-clock time side by side.

========= ================================== ================================ ================ ===== ===============
Proof     Design under proof                 Model size                       Engine           Depth CPU time
========= ================================== ================================ ================ ===== ===============
cmd       bxm_cmd_fetch, bxm_cmd_decode,     four rings of 4, 2, 1 and 4      smtbmc yices     4     75 s
          bxm_cmd_check, bxm_cmd_reject,     entries, AXI_DW 256, reject
          bxm_cmd_queue, bxm_cmd_ctl         queue DEPTH 2, two job indices
dma       bxm_dma_pool, beat RAM cut         IDS 4, SHARE 2, FLOOR 1, bursts  smtbmc yices     4     21 s
                                             of 1 to 16 beats, two jobs
spad      bxm_spad_arb                       NREQ 8, LANES 2                  abc pdr          none  7 s
cpl       bxm_cmd_reject, bxm_cmd_ctl with   reject queue DEPTH 4, two jobs   smtbmc yices     4     36 s
          bxm_cmd_queue, two bxm_cmd_wb      of one limb, a verdict possible
                                             in every cycle
========= ================================== ================================ ================ ===== ===============

6.2 Properties
--------------

The properties of each proof are listed below with the concurrent
assertion that checks the same rule in simulation.

============================ ===== ================================================ ===========================
Property                     Proof Rule                                             Assertion in simulation
============================ ===== ================================================ ===========================
a_fetch_posted               cmd   the watched ring entry is fetched only while it  a_ring_fetch_posted
                                   is posted and not yet fetched
a_pending_posted             cmd   the entry lies between HEAD and TAIL exactly     a_ring_head_posted
                                   while it is posted or being fetched, so HEAD
                                   never passes a command that was not fetched
a_cpl_once                   cmd   a completion write to the entry's address is     a_ring_cpl_once
                                   issued only while its command is fetched and
                                   not yet completed, whether it was rejected or
                                   ran as a job
a_cpl_phase                  cmd   the completion carries the phase bit of the      a_ring_cpl_phase
                                   pass in which its command was posted
a_cpl_tag                    cmd   the completion carries the tag of its command,   a_ring_cpl_tag
                                   or 0 after a fetch error
a_cpl_noise                  cmd   a rejected command's completion has noise 0      a_ring_cpl_noise
a_verdict_bound              cmd   a fetched command has its verdict at most        a_verdict_bound
                                   6 + 2C cycles after it leaves the fetch, with
                                   C = 2 waiting cycles allowed for the request
                                   and for the answer of the constant port
a_verdict_gap                cmd   a verdict comes at least 6 cycles after the      a_verdict_gap
                                   previous verdict was taken
a_reject_cpl_bound           cpl   a rejected command's completion write is issued  a_reject_cpl_bound
                                   within 8 + 2A own cycles of the reject queue's
                                   take
a_reject_ahead               cpl   a rejected command has A of at most 11           a_reject_ahead
a_reject_cpl_fixed           cpl   its completion write is issued within 30 own     a_reject_cpl_fixed
                                   cycles of the take
a_body_hdr_bound             cpl   a job's result header write is issued within     a_body_hdr_bound
                                   8 + 2A own cycles of its last body response
a_body_ahead                 cpl   the result header has A of at most 2             a_body_ahead
a_body_hdr_fixed             cpl   it is issued within 12 own cycles of the last    a_body_hdr_fixed
                                   body response
a_header_cpl_bound           cpl   a job's completion write is issued within        a_header_cpl_bound
                                   9 + 2A own cycles of the header's write response
a_header_ahead               cpl   a job's completion after write-back has A of at  a_header_ahead
                                   most 3
a_header_cpl_fixed           cpl   its completion write is issued within 15 own     a_header_cpl_fixed
                                   cycles of the header's write response
a_header_taken               cpl   at most 8 control writes are issued to bxm_dma   a_header_taken
                                   after a job's result header and before its
                                   completion
a_kill_cpl_bound             cpl   an aborted job's completion write is issued      a_kill_cpl_bound
                                   within 8 + 2A own cycles of its kill acknowledge
a_kill_ahead                 cpl   an aborted job's completion has A of at most 2   a_kill_ahead
a_kill_cpl_fixed             cpl   its completion write is issued within 12 own     a_kill_cpl_fixed
                                   cycles of the kill acknowledge
a_id_free                    dma   a read ID is granted only when no burst on it    a_pool_id_free, a_ar_unique
                                   is open on the bus and none of its beats is
                                   still unread
a_beat_stored                dma   each returned beat is stored at its ID and beat  a_pool_beat_stored
                                   number
a_read_owner, a_one_read     dma   each read of the beat store takes the next       a_pool_read_owner
                                   arrived beat of the oldest burst of the client
                                   that requested it, one client per cycle
a_skip_discarded,            dma   a burst is skipped unread only when its job is   a_pool_skip_ing,
a_skip_discarded_key               being discarded                                  a_pool_skip_key
a_one_owner                  spad  at most one requester or the scrub owns the      a_one_grant
                                   banks in a cycle
a_grant_requested            spad  a grant goes only to a requester that is valid   a_grant_valid
a_scrub_idle                 spad  the scrub is granted only when no requester is   a_scrub_last
                                   valid
a_ntt_first                  spad  bxm_ntt is granted whenever it requests          a_ntt_first
a_work_conserving            spad  some requester is granted whenever one is valid  a_work_conserving
a_no_grant_in_reset          spad  nothing is granted in reset                      a_no_grant_in_reset
a_select_in_order,           spad  two cycles after each grant the selected         a_bank_in_order,
a_select_owner                     request is that of the granted requester, with   a_bank_write,
                                   its write flag, LP and write data                a_bank_address
============================ ===== ================================================ ===========================

Together the cmd properties say that every command that a doorbell
publishes is fetched exactly once and gets exactly one completion entry,
at the index and with the phase that the interface specification fixes
(sections 3.1, 3.2, 5.5 and 7.5), across ring wrap and for rejected
commands. The spad properties say that at most one writer reaches the
banks in any cycle. In simulation the bank-stage assertions check the
same owner four cycles after the grant, at the bank inputs. The cpl
properties bound the own cycles from a rejected command's verdict or a
job's end to its completion write, and the fixed limits on A that the
round-robin control queue gives.

The ring checker ``bxm_cmd_ring_sva`` is bound to ``bxm_cmd`` and runs
in the cmd unit bench only, because the top-level testbench does not
read ``dv/sva/bxm_cmd_sva.sv``. It follows every entry of every ring,
and stops following a ring whose TAIL is written backwards, which the
unit bench does ahead of a reset, until that reset. The completion
checker ``bxm_cmd_cpl_sva`` is bound to ``bxm_cmd`` from its own file,
``dv/sva/bxm_cmd_cpl_sva.sv``, which the cmd unit bench and the
top-level testbench both read. It follows every rejected command and
both job indices, and holds the helper assertions of the cpl proof that
concern the design alone (a_state_track_model and
a_state_reject_pending). ``bxm_cmd_queue_sva`` in the same file holds
those on every instance of bxm_cmd_queue (a_state_queue_count,
a_state_queue_seen, a_state_track_count and a_state_free_live). The
helpers on the job model, the kill sequence and the credits concern the
harness's own state and have no counterpart in simulation, where the
counters of the checker test the bounds directly. A gate-level run of
bxm_cmd leaves both checkers out with the unit's own checker file. The
pool checker ``bxm_dma_pool_sva`` is bound to ``bxm_dma_pool`` and runs
in the dma unit bench and in every top-level case.

6.3 Models and limits
---------------------

The harnesses drive the ports of the design as listed below.

========= ===================================================================
Proof     Inputs and their constraints
========= ===================================================================
cmd       Ring bases and queue addresses are fixed, each ring and each
          completion queue in its own quarter of the address space. The
          watched ring and index are chosen freely at reset. A doorbell moves
          TAIL forward by up to three entries and never leaves more than
          size - 1 commands pending, and the watched entry is posted again
          only after its completion write has been issued. Command words are
          free, except tag bits 15:2, which are zero. Fetch beats, the slot
          state, the constant port and the control write queue of bxm_dma
          answer at any time after their requests. bxm_dma answers control
          writes in issue order and gives no answer for a write of a killed
          job. An accepted command goes straight to a free job index, and the
          job pushes one completion write with the queue address, phase and
          tag it was given. A kill names a running job that has not pushed its
          completion. In the progress task the constant port takes a request
          within two waiting cycles and answers within two more.
dma       Grants come one at a time to a client whose share has room, with
          free lengths, jobs and discard flags. Beats arrive only for an open
          burst, in order within each ID, with the pending flags and both
          output readies free.
spad      Every request, the scrub and the reset are free in every cycle.
cpl       Verdicts of rejected commands are free in every cycle and held
          until the reject queue takes them. One of them, chosen freely, is
          watched from the take. Each job starts a write-back
          or fails at any time until its header is released, and an aborted
          job gets one kill pulse, sent only after the previous kill was
          acknowledged, and an acknowledge at any time after it. Body writes
          and their answers are free. bxm_dma takes control writes and
          answers them in issue order after any number of cycles, and gives
          no answer for a write of a killed job.
========= ===================================================================

The limits of the proofs are these. The cmd proof covers the hand-off of
an accepted command to its job index, but not bxm_cmd_dispatch or
bxm_cmd_job, whose completion writes are modelled by the harness. The
pin reset is applied only in the first cycle and the software reset is
not driven, so the drop of commands by a software reset (section 9.2 of
the interface specification) is not proved. The dma proof covers where
each beat is written and read in the beat store, with the store itself
cut, and covers the shared pool of ingest and the key stream. The read
IDs of the command fetch and the slot load (bxm_dma_rob) are not in a
proof, and are checked in simulation by a_share_fetch, a_share_slot and
a_ar_unique. The spad proof stops at the request select, and the bank
stage is checked in simulation only.

The progress task proves the command verdict bound of the interface
specification (section 3.5) for C = 2, with cycles in which the
command's slot is being loaded left out. In simulation a_verdict_bound
counts the cycles of the check that are not waits, and allows five of
them before the verdict. a_verdict_gap is proved at AXI_DW 256, where a
command takes two fetch beats, and its bound of 6 cycles allows for the
single beat of the large build.

The cpl proof checks the control-write bounds of the interface
specification (section 3.5), from the reject queue's take of a rejected
command, from a job's last body response to the issue of its result
header, and from a job's header response or an aborted job's kill
acknowledge to the issue of its completion write. Verdicts may come in
every cycle, which is harder than the 6 cycles between verdicts that the
fetch guarantees. Each watch holds a credit that starts at
the base of its bound less one, loses one in each own cycle and gains
two for each control write that passes the completion, and a bound is
broken when the credit reaches zero. The control-queue waits are read
from the tracker count of bxm_cmd_ctl. The helper assertions tie the
bxm_dma model to the live entries of the control-queue tracker, the
pointers of the reject queue to the rejected completions pending and
tracked in the control queue, and the job model to the state and the
queued writes of its write-back unit. The auxiliary invariant that makes
the bounds inductive keeps each credit above the own cycles that its completion can
still need from where it stands. These are two for each write ahead of
it in the control queue, one less once the head has been seen, and the
header's settling cycles or the start cycle of an aborted job. A second
counter of own cycles equals the base plus 2A less the credit, which
turns the bounds into the fixed numbers. The result header's watch
starts at the body response that brings the answered count of the
write-back to its total.

The limits on A rest on the turn register of bxm_cmd_ctl. While a
completion waits, auxiliary invariants bound A plus the sources that the turn
still asks before its own. For a rejected command each unsent
completion ahead of it counts three. For a job's result header or completion
they also follow the cycles in which a write may be taken before
it is offered: the cycle after the last body response, the two settling
cycles of the header, or the start cycle after an abort. The
count of writes issued after a job's header equals the writes tracked
behind the header until its response, and after it stays within the
queue count plus the A still allowed.

With the header base lowered to 8, or the body, kill or reject base to
7, the proof still passes, so these bounds carry at least one cycle of
margin. With the header base at 7, A limits of 10, 2 or 1, or the count
after the header at 7, an auxiliary invariant is no longer inductive, which leaves
those cases undecided. The cover task reaches A of 2 for a result
header, 3 for a job's completion after write-back and 2 after an abort,
so those three limits are exact. With the control queue of the earlier fixed priority, a
bounded run of the same harness breaks both limits within 20 cycles. The harness models bxm_cmd_job and
bxm_cmd_issue by their kill and write-back sequence, uses one limb for
the body, and does not drive the software reset. The bound from a kill
to the end of the job's DMA traffic, which bxm_dma signals with its kill
acknowledge, is not proved. In simulation the same bounds are checked by
``bxm_cmd_cpl_sva``, which counts the own cycles in the cmd unit bench
and in the top-level cases.

6.4 Cover points
----------------

The cover task of each proof must reach every cover point below within
its depth (18 cycles for cmd, 16 for dma, 8 for spad and 24 for cpl).

================== ===== ======================================================
Cover point        Proof Event
================== ===== ======================================================
c_reject_done      cmd   completion write of the watched entry, rejected
c_job_done         cmd   completion write of the watched entry, run as a job
c_ring_wrap        cmd   the watched ring has wrapped while the entry is posted
c_ids_full         dma   every ID of the pool held at once
c_reuse            dma   an ID granted again, to the other client
c_both_read        dma   a key read while an ingest burst is part read
c_skip             dma   a key burst skipped while beats of it are still due
c_all_requesting   spad  every requester valid and a write selected
c_scrub_write      spad  a scrub row selected
c_reject_behind    cpl   completion write of the watched rejected command with
                         another write taken into the queue ahead of it
c_header_response  cpl   write response of a job's result header
c_kill_behind      cpl   completion write of an aborted job with another write
                         taken into the queue ahead of it
c_body_most        cpl   result header write of a job with A of 2
c_header_most      cpl   completion write of a job after write-back with A of 3
c_kill_most        cpl   completion write of an aborted job with A of 2
================== ===== ======================================================

The checkers gain the cover points c_ring_reject_cpl, c_ring_job_cpl and
c_ring_second_pass (bxm_cmd ring checker) and c_pool_skip_open (bxm_dma
pool checker). They count under ``--coverage``, which has not been run
with them. The completion checker adds c_reject_cpl_behind (a rejected
completion passed by another write) and c_kill_cpl (an aborted job's
completion). In the coverage data of one ``make unit T=cmd BUILD=small``
run, c_kill_cpl was reached 20 times and c_reject_cpl_behind 15 times,
all of the latter in the reject flood. With the checker bound in the
top-level testbench, the small-build cases malformed_behind_long_job,
mal_bus_write_slverr, abort_key_slverr, stream_mix and ctmul_n8192_l4
passed, and c_kill_cpl was reached once in each of mal_bus_write_slverr
and abort_key_slverr and 21 times in stream_mix. The other top-level
cases have not been run with the present checker.

