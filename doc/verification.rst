==========================
Brixham-FHE Verification
==========================

1 Testbench
===========

The top-level testbench ``bxm_tb`` places ``bxm_top`` as ``dut`` between
an AXI4 slave memory model, which stands for card memory, and an
AXI4-Lite master, which stands for the host. The reference model writes
each test case as a folder of memory images and a host script. The
testbench loads the image, releases reset and runs the script line by
line. A case passes when the script reaches its end with no failed
check, and the run then prints ``TEST PASSED``. Every failure stops the
run through ``$fatal`` with the script line and a short reason, except
the lane-use check of section 1.5, which prints a verdict line of its
own.

The clock runs at 400 MHz (2.5 ns), and the pin reset is held for 16
cycles at the start of a run. The memory model and the AXI4-Lite master
are reset with the block, as AXI requires, so a pin reset drops every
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
dv/sva/bxm_uop_port_sva.sv bxm_uop_port_sva   micro-op port checker of the datapath units
dv/sva/bxm_top_sva.sv      (bind statements)  protocol checkers bound to ``bxm_top`` and the
                                              micro-op port checker bound to each datapath unit
dv/tb/bxm_tb.sv            bxm_tb             top level and case script runner
========================== ================== ==========================================

1.1 Run options
---------------

The testbench takes the plusargs below. The models draw their random
choices from their own generators, seeded from ``+seed``, so a run
repeats exactly.

====================== ============ ================================================
Plusarg                Default      Meaning
====================== ============ ================================================
``+case=DIR``          (required)   case folder holding mem.hex and script.txt
``+seed=N``            1            seed of the memory model and the lite master
``+max_cycles=N``      5,000,000    watchdog, the run fails at this cycle
``+max_job_cycles=N``  0 (off)      fail if a timed job exceeds N cycles
``+min_lane_use=P``    (none)       lane-use floor, fail if NTT_CYCLES is zero or
                                    NTT_BUSY / NTT_CYCLES is below P percent
``+no_ntt_cycles``     off          fail if NTT_CYCLES is not zero
``+axi_trace``         off          print every AR, AW and B handshake, each last or
                                    failed R beat and each edge of the units' reset,
                                    and every cycle of the register port with a
                                    valid high
====================== ============ ================================================

1.2 Memory model
----------------

``bxm_axi_mem`` holds card memory as sparse 64-bit words, and a word
never written reads as zero. Its parameters are DW (512 or 256), IW (5)
and AW (40), and its ports carry the AMBA names with the ``s_`` prefix.
It accepts up to 32 read bursts and 32 write bursts at a time.

Read latency runs from the AR handshake to the cycle in which the first
R beat is valid. Write-response latency runs from the later of the AW
handshake and the last W beat to the cycle in which B is valid. Each
burst draws its latency uniformly from the set range, and the
write-response range can be set apart from the read range. A latency
window gives every write burst that starts inside its address range its
own write-response range, so that one result header or one completion
queue can be answered late while the rest of memory answers at once.

With reordering off, read bursts are answered in AR order and write
responses in AW order, each burst without a break. With reordering on,
any burst whose latency has elapsed and that is the oldest of its ID may
answer, and R beats of different IDs interleave beat by beat. Order
within one ID is always kept. Backpressure is a percentage applied each
cycle to each channel, with which AWREADY, WREADY and ARREADY drop and
BVALID and RVALID gaps appear. It is set for all five channels at once
or for one channel alone. W beats are taken ahead of their AW, up to 16
beats.

Memory is seen through the bus as follows:

* read data is sampled at the AR handshake,
* write data becomes visible at its B handshake, with WSTRB applied byte
  by byte,
* a burst that touches an error window gets that window's response on
  every beat, its read data is zero and its write data is dropped.

A master therefore sees its own write only after the write response,
which is the strictest ordering that AXI allows for device memory.

The model stops the run on each error below, or only counts it in
``error_count`` when ``fatal_on_error`` is cleared:

* a burst type other than INCR,
* a burst longer than 16 beats, the engine's own limit,
* a burst that crosses a 4 KiB boundary,
* a beat size wider than the bus,
* WLAST on any beat but the last of the burst,
* a body write under a valid header (section 1.5).

While ``rst`` is high every ready and valid output of the model is low,
and outstanding bursts are dropped. Memory contents survive a reset.

The testbench reaches the model's settings and backdoor calls as
``u_mem.<name>``, and the script commands of section 2 map onto them.

The counters ``reorder_seen``, ``interleave_seen`` and ``w_lead_seen``
count bursts answered out of order, R beats taken from another burst
while one was unfinished, and W beats taken ahead of their AW.

1.3 AXI4-Lite master
--------------------

``bxm_axil_master`` runs one transaction at a time. The tasks
``write(addr, data)`` and ``read(addr, data)`` stop the run on a response
other than OKAY, and ``write_resp`` and ``read_resp`` return the
response. Each valid and ready is delayed by a random 0 to ``max_delay``
cycles, and with skew on AW and W get separate delays, so either can
lead. The testbench uses a maximum delay of 2 with skew on. The master
records the cycle in which both AW and W of the last write were accepted
(``write_accept_cycle``).

The task ``held_response`` drives exact cycles instead. It offers a
write and, from the cycle after both its AW and W are accepted (step 0),
holds BREADY low until a given step, offers a second write's AW and W
and a read each at its own step, and keeps RREADY high. It returns the
steps in which the second AW, W and the AR were accepted and the read
data.

1.4 Protocol checkers
---------------------

The checkers are modules of concurrent assertions and cover points with
a little bookkeeping logic. ``dv/sva/bxm_top_sva.sv`` binds
``bxm_axi4_checker`` to the memory port of ``bxm_top`` as
``u_axi4_checker`` and ``bxm_axil_checker`` to the register port as
``u_axil_checker``. The AXI4 checker keeps, per ID, the lengths of the
read bursts outstanding and, in AW order, the lengths of the writes, so
W data may lead its address. The bxm_dma checker of the dma unit bench
is bound to ``bxm_dma`` inside ``bxm_top`` as well, so every top-level
case also runs its ID, share, kill and CRC-order properties
(``a_done_after_crc`` among them).

The AXI4 checker asserts the properties below. The AXI4-Lite checker
asserts the same for its five channels, with responses checked against
the count of accepted requests and at most four transactions of each
kind outstanding.

====================== ===================================================================
Assertion              Property
====================== ===================================================================
a_reset_quiet          no ready or valid is high from the second cycle of reset on
a_reset_quiet_master   the engine's valids and readies are low in every reset cycle,
                       the first included (a_reset_quiet_slave in the AXI4-Lite checker)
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

A reset property cannot cover the first reset cycle, because
synchronous flops hold arbitrary values until the first edge with
``rst`` high. A request in the first cycle after reset is legal and is
exercised on purpose.

``bxm_uop_port_sva`` is bound to the micro-op port of bxm_ntt, bxm_mmul,
bxm_bconv, bxm_sksc, bxm_ksw and bxm_auto as ``u_bxm_uop_port_sva``, by
``dv/sva/bxm_top_sva.sv`` in the top-level testbench and by the unit's
own checker file in each unit bench. It keeps the jobs of the accepted
micro-ops that are not yet done, oldest first. A ``uop_done`` removes
the oldest, and a kill removes every micro-op of its job, one taken in
the kill cycle included. The parameter OPEN_MAX is 3 for bxm_ntt (two
held and one in its input register) and 1 for the other units. The
checker asserts the properties below.

====================== ===================================================================
Assertion              Property
====================== ===================================================================
a_no_accept_in_reset   ``uop_ready`` is low in every reset cycle, the first included
a_uop_stable           a micro-op not taken stays unchanged unless it is withdrawn
a_done_open            a ``uop_done`` only while an accepted micro-op is open
a_open_bound           at most OPEN_MAX micro-ops open
a_kill_ack             ``kill_ack`` within 100 cycles of ``kill_valid``
====================== ===================================================================

1.5 Measurements and guards
---------------------------

Each write to a ring's TAIL register stamps the commands that it posts
with the cycle in which the write was accepted. When ``wait_cpl`` sees a
completion, the bench matches it to the oldest open command of that
queue entry and prints the tag, status, noise estimate, T_DETECT, T_DONE
and the doorbell-to-completion time, measured to the cycle of the
completion's W beat. The longest such time is printed at the end of the
case, with the butterfly lane use read from NTT_BUSY and NTT_CYCLES.

The lane use is then checked by the rule that the run was given, and the
bench prints ``LANE PASSED``, ``LANE FAILED`` with the reason, or
``LANE UNCHECKED`` when neither plusarg was given. The check does not
stop the run, so the cycle target and ``TEST PASSED`` follow it. The
counters are read once, after the script, so a case of several jobs is
measured over all of them. The lane-use floor of the interface
specification (section 3.5) holds for every job that runs NTT phases,
at every N and limb count, so ``make case`` gives every case
``+min_lane_use=75``. A case whose jobs run no NTT phase gets
``+no_ntt_cycles`` instead. These are listed by name, with the reason
for each group, in ``LANE_NONE`` of the Makefile. Add, subtract,
plaintext add and modulus drop run no transform, and a plaintext
multiply, multiply or rotation that is refused at its command or header
checks or for its noise budget runs no compute. Cases of register
traffic alone run no job at all. A case listed there
whose counters show an NTT cycle fails, and so does a case under the
floor that counts none, so the list cannot go stale without a failure.

``watch`` and ``bound`` measure detection to completion, from the bus
beat at which the engine can first know the fault to the completion's W
beat, as in the timing guarantees of the interface specification.
``watch`` records the first R beat that carries the byte, and
``watch_b`` the first B response, with any code, of a write burst that
covers it. The event of each class is listed below.

===================================== ==================================================
Class                                 Event
===================================== ==================================================
coefficient range                     R beat of the offending word
CRC mismatch                          last R beat of the body
read bus error                        R beat of the first word inside the error window
write bus error                       B response of the burst holding the first word
                                      inside the error window (``watch_b``)
header classes, header key overlap    last beat of each header that the operation reads
classes of the command check          last beat of the command fetch
command check after a slot load       last R beat of the parameter body of that load
scratchpad ECC                        last R beat of each operand body
flip ahead of a watched read          return of that read's data (``spad_read_flip``)
===================================== ==================================================

The classes of the command check are SLOT, MALFORMED except a key
overlap that only the header lengths show, GALOIS for an even g or a g
of at least 2N, and LIMBS for MODDROP on a slot with L = 1. The order of
the header reads is free, so a header class gets one bound per header
and the latest header is the event. An ECC flip is not on the bus, and
the bodies are in before the add reads the flipped row, so the measured
time is an upper bound of the true one. In the stream cases an ECC job
can be aborted before its bodies are in, so its event is the first body
beat of operand A, which again gives an upper bound.

On each doorbell the bench reads the posted command and, when operand A
has a valid header, guards the result body, whose length follows from
the limb count and N of operand A (one limb fewer for MODDROP). A write
into a guarded body while the result header still holds the magic stops
the run. The guard is removed when the job's completion is seen and at
any reset, and put back at once when another open command writes the
same result. Every case therefore checks that the result header is
invalidated before the body is written.

``wb_watch`` follows the write-back of one result on the AW and B
channels and stops the run at the first request that breaks the order of
the interface specification (section 3.4). A request and a response in
the same cycle count as request first. The rules are:

* a body write is issued only while no header write is unanswered and
  the committed header lacks the magic,
* a header write is issued only while no body write is unanswered,
* the completion write is issued only while no header or body write of
  the result is unanswered.

``cpl_after_header`` applies the completion rules at the ports of the
interface specification (section 3.5) to the job of a ``wb_watch``, with
t_H, n, m and the waits as defined there. A control write is an AW to a
completion queue or to the result header of a posted command. The
watched completion is the AW whose W beat has strobes on the entry,
because a completion beat of the entry below may start at the same
address, and every count is taken as it stood at that AW. A cycle in
which a write response arrives counts as answered for that burst.

The run stops when n exceeds WRITES or the cycles from t_H to the
completion's AW handshake that are not waits exceed BASE + PW n + PB m.
``cpl_measured`` stops the run when fewer than MIN of the completions
checked so far had a counted cycle, so a case that means to measure the
rule on cycles cannot pass on a write channel that was never idle. The
rule on cycles holds only while the other job is not aborted, so a case
shows with ``wb_idle`` that every job it expects to abort has completed
before the write-back began. ``cpl_reached`` prints the largest n and m of
the completions checked so far and stops the run unless one of them had at
least WRITES other control writes and BODIES body bursts, so a case that
means to exercise the allowances at larger counts cannot pass at small
ones. With a third count it also needs that many counted cycles on the
same completion, and it prints the most counted cycles of any completion
that had body bursts.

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
request. The run also stops when the time from the last R or B response
to the clear exceeds the bound of the interface specification
(section 9.2), counted from the request when no response came after it.
The check prints the time from the request and from the last response
and the count of bursts let through.

In every cycle in which the units' reset is high while the pin reset is
low, the run stops when the block offers an address or write data on the
memory port or when a burst is still open, because a transfer in that
cycle would meet logic in reset. In the first cycle after a pin reset no
valid of either port may be high. A fall of the units' reset more than
two cycles after a pin reset counts as the end of a software reset
clear. ``clear_then_write`` and ``expect_soft_clears`` both count these
falls. A second SOFT_RESET write while the drain check is armed keeps
the check of the first request.

``expect_reads`` counts read bursts from AR to the RLAST beat on the
port. The units' reset is seen through a probe bound to ``bxm_cmd``,
whose ``rst`` input is driven by the top's reset register, so
``soft_reset_then_write`` finds the end of a software reset without
relying on an instance name.

2 Case format
=============

The reference model writes each case into a folder under ``build/``,
which is never committed. The files of a case folder are listed below.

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
``latency_window LO HI MIN MAX``               write-response latency range of bursts starting in [LO, HI),
                                               MIN and MAX decimal cycles
``latency_clear``                              removes every latency window
``ecc_flip BANK WORD BIT``                     flips one stored bit of a scratchpad bank, decimal
``ecc_flip_span BANK FIRST COUNT BIT``         flips one bit in COUNT words of a bank from FIRST, decimal
``watch NAME ADDR``                            records the R beat that carries byte ADDR
``watch_b NAME ADDR``                          records the B response of the write burst that covers ADDR
``bound NAME CPLADDR CYCLES``                  completion W beat at most CYCLES after event NAME, decimal
``cycles N``                                   waits N cycles, decimal
``reset N``                                    asserts the pin reset for N cycles, decimal
``reset_then_write N ADDR DATA [R D M]``       pin reset for N cycles, then the write, and the read of R
                                               compared with D under M, in the first cycle after it
``soft_reset_then_write T ADDR DATA [R D M]``  software reset, then the same accesses in the first cycle
                                               after the units' reset falls, within T decimal cycles
``clear_then_write T ADDR DATA [R D M]``       the same accesses in the first cycle after the clear of the
                                               software reset already requested, within T decimal cycles
``expect_soft_clears N``                       exactly N software reset clears since the start, decimal
``expect_reads MIN``                           at least MIN read bursts outstanding, decimal
``expect_reset_reads MIN``                     at least MIN read bursts outstanding at the last reset, decimal
``wait_reads MIN TIMEOUT``                     waits until at least MIN read bursts are outstanding, decimal
``wb_watch NAME HDR END CPL``                  follows the write-back of the result at HDR with its body
                                               up to END and its completion at CPL (0 for none)
``wb_expect NAME COUNT``                       COUNT write-backs seen by NAME, decimal, 0 for none
``wb_idle NAME``                               no header or body write of ``wb_watch`` NAME seen yet
``wait_wb_body NAME TIMEOUT``                  waits until a body write followed by ``wb_watch`` NAME is
                                               unanswered, decimal
``cpl_after_header NAME WRITES BASE PW PB``    completion of ``wb_watch`` NAME against the rules at the ports
                                               (section 1.5), all decimal
``cpl_measured MIN``                           at least MIN completions checked with counted cycles, decimal
``cpl_reached WRITES BODIES [COUNTED]``        one completion checked with at least WRITES other control writes,
                                               BODIES body bursts and COUNTED counted cycles, decimal
``order NAME1 NAME2``                          watched read NAME2 seen after watched read NAME1
``wait_watch NAME TIMEOUT``                    waits until the event of watch NAME is seen, decimal cycles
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
``cpl_near CPL CYCLES CPL1 [CPL2 ...]``        a listed completion W beat within CYCLES (decimal) of CPL's
``cpl_order CPL1 CPL2 [CPL3 ...]``             completion W beats in the order listed
``max_cycles N``                               moves the run watchdog of ``+max_cycles`` to N, decimal
``during FIRST LAST EVENT [EVENT ...]``        reports whether the latest EVENT watch falls before, inside or
                                               after the span from watch FIRST to watch LAST
``during_count MIN``                           at least MIN events of ``during`` inside their spans, decimal
``cpl_compare NAME CPL1 CPL2``                 prints T_DETECT and T_DONE of the completions at CPL1 and
                                               CPL2 and their differences
``srst_cpl NAME CPL TAG ST NOISE B A``         completion at CPL against the last software reset request and
                                               the beat of watch NAME, B and A decimal (below)
``srst_cpl_count BEFORE BETWEEN AFTER``        at least that many ``srst_cpl`` requests in each place, decimal
``watch_span NAME LO HI``                      watches every beat from LO up to HI
``wait_span NAME TIMEOUT``                     waits until every beat of span NAME has been read, decimal
``within NAME MAX``                            at most MAX cycles since the event of watch NAME, decimal
``held_write ADDR V1 V2 BITS H AW W AR``       ``held_response`` with writes of V1 and V2 to ADDR and a read of
                                               ADDR, BREADY at step H and the rest at steps AW, W and AR,
                                               all four decimal. BITS are the bits that read back (below).
``held_write_count MIN``                       at least MIN ``held_write`` reads accepted with or after the
                                               second write, decimal
``wait_cpl_entry ADDR MARKER PHASE TIMEOUT``   waits until the tag at ADDR is no longer MARKER, then compares
                                               the phase bit, TIMEOUT decimal cycles
``end``                                        ends the case
============================================== ==============================================================

``during`` fails only when a watch that it names was never seen, so a
case can report where an event fell without checking it.
``during_count`` turns the report into a check.

``held_write`` applies the write order of the interface specification
(section 2.2). A write takes effect once both its AW and W are
accepted, so a read accepted in that step or later must return V2 under
BITS with the other bits 0. A read accepted earlier may return V1 or V2.
The check holds whether the slave refuses AW and W while a response is
held or takes them and queues the write. ``wait_cpl_entry`` is used
where an earlier completion in the entry already holds the expected
phase, so the case first loads a marker tag into the entry.

``srst_cpl`` places the last software reset request against the watched
last beat of a rejected command. A request accepted B or more cycles
before that beat, or with the command never fetched, must leave the
entry unwritten. A request A or more cycles after it must find the entry
written. Between the two either is allowed, because the ports do not
show the cycles of the slot test and the verdict. Any entry written must
hold the tag, status and noise given and phase 1. ``srst_cpl_count``
makes sure that a sweep placed requests in all three places.
meet_soft_reset_verdict uses B = 3, because fetch has stopped by the
third cycle after the accepted write (interface specification, section
9.2) and STATUS.SRST is taken to be set by then. It uses A = 8, which is
the command verdict bound of section 3.5 at C = 0 with one cycle added
for the path from the port to bxm_cmd, because no other command or job
uses the slot constant port during the sweep.

``load`` writes card memory through the backdoor, so a case loads the
commands and objects of its next jobs only after the completions that
share their ring entries or memory have been read. A case can thus post
more commands than a ring holds and reuse object memory in a long
stream. ``cpl_near`` and ``cpl_order`` compare the cycles of the last W
beat written to each completion entry.

``ecc_flip`` calls ``flip_bit(word, bit)`` of the RAM model of bank b
(``dut.u_spad.g_bank[b].u_ram``), and the scratchpad commands read its
words with ``peek_word(word)``. A scrubbed word holds a zero residue with
its check bits. The bench computes the check bits of the (43,36) code
from the check matrix in ``rtl/include/bxm_spad_defs.vh``, with the seven
check bits above the 36-bit residue, and ``spad_expect_scrubbed`` fails
for every changed word that does not equal that code word. It also
reports how many changed words have a nonzero syndrome. The wrapper
keeps both calls with the macro models (``make case C=<case>
RAM=macro``). There ``flip_bit`` reaches the macro that holds the word,
while ``peek_word`` reads a simulation copy of every word written,
because the tiles cannot be indexed by a variable.

After ``reset`` the next command starts in the first cycle after reset,
but the lite master can delay its request by up to two cycles.
``reset_then_write`` and ``soft_reset_then_write`` turn the delay off,
so the write and the read are both presented in that cycle.
``expect_reset_reads`` checks the read bursts outstanding in the cycle
in which a pin reset is asserted, or in which a software reset request
is accepted (the lesser of that cycle and the next).

``spad_read_flip`` samples the request nets of one requester in
``bxm_top`` (``sp_req_valid``, ``sp_req_write``, ``sp_req_lp``,
``sp_req_row``, ``sp_req_mode``, ``sp_req_logn`` and ``sp_req_job``)
between clock edges. At the first read request it computes the bank and
word of the given lane from the placement rule of the unit interfaces
(Brixham-FHE Unit Interfaces and Micro-ops, section 3) and flips the
bits at once, before the grant. The read data returns
``BXM_SPAD_RD_LAT`` (9) cycles after the grant, and that cycle is the
event of ``bound`` and ``abort_watch`` for the flip's name.
``expect_log`` expects VALID set, the flipped bank and word, the
requester and the job bit of the request.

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

``tb_axi_bfm`` checks the memory model, the lite master and both
checkers without the engine. A traffic generator drives random reads and
writes of 1 to 16 beats on random IDs, keeps its own copy of memory and
checks every beat and response. It never reads a beat that a write in
flight covers, so every expected value is defined. The bench runs the
phases below in order with the checkers bound throughout.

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

``dv/unit/axi_bfm/faults.sh <build folder>`` runs the same binary once
per injected fault and passes when every run stops on the named
assertion. The faults are listed below.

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

Top-level tests run as ``make case C=<case>`` and are reported as two
checks from the one run, ``top_<case>`` for the data and cycle checks
and ``lane_<case>`` for the lane-use rule of section 1.5. ``make case``
exits non-zero if either fails. Where the plan name differs from the
generator's name, the case column gives the generator's name. Every test
of the plan exists, as a bench or as a case generator of the reference
model.

Every top-level case checks the result body and header bit-exactly
against the reference model through ``expect_mem``, runs the protocol
checkers and the result guard, and starts from random register state.
Every expected result is also decrypted by its generator with the test
secret key. Each ciphertext that the model encrypts carries its
plaintext, and every operation carries the plaintext operation mod t
along (the negacyclic product through NTTs over three primes of B). The
generator fails unless the decrypted result equals that plaintext and
the estimate in the result header is not below the measured noise. A
result without a plaintext fails the generator too, except in
``ctmul_max_residue_key``, whose key is not a key of the test secret.

4.1 Operations, limits and targets
----------------------------------

The tests of results, corner cases and targets are listed below. Unless
a row says otherwise, every result is exact and every bound is the
20,000 cycles from detection to completion.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - Test
     - Case
     - Covers
   * - top_<op>_n<N>_l<l>
     - e.g. add_n4096_l1
     - every operation at every N and limb count of the build
   * - top_ctmul_max, top_rotate_max
     - ctmul_n16384_l8, ctmul_n8192_l4, rotate_n16384_l8, rotate_n8192_l4
     - multiply and rotation at the build's maximum size
   * - top_ctmul_target_large, top_ctmul_target_small
     - ctmul_n16384_l8, ctmul_n8192_l4
     - 750,000 and 500,000 cycles from doorbell to completion
       (``+max_job_cycles``), with the lane use of 75%
       (``+min_lane_use=75``) in the lane check of the same run
   * - top_ctmul_target_reorder
     - ctmul_n<N>_l<l>_reorder_seed<k>, k = 1, 2, 3
     - the target multiply with ``reorder 1`` on the seed in its name,
       same cycle bound and lane-use floor
   * - top_max_disorder
     - ctmul_n<N>_l<l>_rb, rotate_n<N>_l<l>_rb
     - multiply and rotation at the maximum size with ``reorder 1`` and
       ``backpressure 20``
   * - top_ctmul_max_residue
     - ctmul_max_residue, ctmul_max_residue_key, ctmul_max_residue_nmax
     - every residue of both operands at q_i - 1 (the worst fast-conversion
       overflow and lazy sums) at N = 4,096 and at the largest size, and
       with the key at p - 1
   * - top_rotate_galois, top_galois_edges
     - rotate_n<N>_l<l>_g<g>, mal_galois_even, mal_galois_range,
       mal_galois_key
     - g = 3, 5, 5^k mod 2N, a drawn odd g and 2N - 1 give a result, and
       2N + 1, an even g and a g that is not the key's report GALOIS
   * - top_galois_after_reload, top_galois_after_grow,
       top_galois_bad_reload, top_slot_and_galois
     - galois_after_reload, galois_after_grow, galois_bad_reload,
       slot_and_galois
     - the same g before and after a reload to a smaller or larger N,
       checked against the new N (a command waiting for the load is bound
       from the load's last beat), SLOT after a failed reload and on an
       unloaded slot, GALOIS for an even g on a loaded slot
   * - top_reject_limbs_l1
     - reject_limbs_l1
     - MODDROP and g = 0 on a one-limb slot report LIMBS and GALOIS at the
       command check, and an add behind them runs
   * - top_abort_key
     - abort_key_slverr, abort_key_range
     - rotation aborted during key streaming by SLVERR on a key beat or a
       key word equal to P, with at least 16 reads outstanding at detection
       on the large build, all drained, nothing written after detection but
       the completion, then a rotation with a good key
   * - top_ecc_double_relin
     - ecc_double_relin, ecc_double_relin_nmax
     - a multiply with bits 3 and 17 flipped in the word that lane
       LANES / 2 + 3 of a bxm_ksw read fetches. ECC within the bound of that
       read's data, no result header, ECC_ULOG naming bank, word, requester
       6 and job and cleared by W1C, every changed word scrubbed, then the
       same multiply exact
   * - top_ecc_single
     - ecc_single
     - an add at the largest size with bit 3 flipped in a word of a bxm_mmul
       read. Exact result, ECC_CORR 1, ECC_UNCORR and ECC_ULOG 0, ECC_CLOG
       naming bank, word, requester 3 and job and cleared by W1C
   * - top_chain_equality, top_chain_sum
     - chain_equality, chain_sum and their _nmax forms
     - (a - b)^(t - 1) with t = 40,961 by squarings and products, where the
       first multiply without budget reports NOISE, and SUM by log2 N
       rotate-and-add steps and a modulus drop, each job reading earlier
       results
   * - top_stream, top_stream_mixed, top_stream2000
     - stream, stream_all, stream_mix, stream2000
     - 200 and 2,000 jobs on four rings, 30% malformed, every malformed
       job reporting its class within the bound (section 4.6)
   * - top_ring_wrap_min, top_ring_wrap_max
     - ring_wrap_min, ring_wrap_max
     - rings of two entries wrapped three times and of 32,768 entries
       wrapped twice, both phases seen, valid jobs on both sides of each
       wrap and a malformed job on the wrap entry. A ring of one entry stays
       idle after a TAIL write.
   * - top_reject_behind_wait, top_reject_two_rings
     - reject_behind_wait, reject_two_rings
     - rejected commands behind a command waiting for an in-flight index,
       and on three rings at once, complete within the bound of their
       fetch and in fetch order, and the valid jobs complete OK
   * - top_reject_near_completion, top_reject_beside_job
     - reject_near_completion, reject_beside_job
     - a train of rejected commands across the completions of jobs on the
       other rings, and one beside an ADD, at 4 to 16 cycles of latency. A
       rejected completion lands within 48 cycles of each job's, in fetch
       order.
   * - top_reject_cpl_bus
     - reject_cpl_bus
     - SLVERR on a rejected completion while a job runs. ERR[0x03] counts
       it instead of SLOT, INT_STATUS.CPL is set, the ring goes on and the
       job ends OK.
   * - top_cpl_behind_rejects
     - cpl_behind_rejects
     - a CTMUL on ring 0 while rings 1 to 3 post malformed commands of
       every command-check kind, one fetch error and, in the first wave,
       11 header kinds, with write responses of 400 to 800 cycles and 25%
       stalls on AW, W and B. The completion meets the rules at the ports
       (``cpl_after_header``), and every command reports its own status,
       tag and phase at its own entry within the bound of its fetch.
   * - top_cpl_rule_idle
     - cpl_rule_idle
     - nine one- and two-limb ADD, SUB and PTADD jobs on ring 0, each run
       alone after a wave of 96 commands on rings 1 to 3 that the command
       check rejects, with write responses of 1 to 8 cycles. Every
       completion meets both rules at the ports, and all nine are measured
       with counted cycles.
   * - top_cpl_rule_overlap, top_cpl_rule_pause
     - cpl_rule_overlap, cpl_rule_pause
     - the same nine jobs in groups of up to two among rejected commands
       that never run dry, so that write-backs and rejected completions can
       meet, without and with 25% stalls. Every completion meets both
       rules, and one with no counted cycle meets the rule on cycles
       trivially. At least one completion is measured with counted cycles
       in the pause case, and none need be in the overlap case.
   * - top_cpl_rule_busy
     - cpl_rule_busy
     - four pairs of ADD, SUB and PTADD jobs at the build's largest limb
       count among rejected commands, with write responses of 300 to 1,500
       cycles, so that rejected completions and the younger job's body
       bursts are issued while the older job's header awaits its response.
       Every completion meets both rules, and one has at least 4 other
       control writes and 8 body bursts (``cpl_reached 4 8``).
   * - top_cpl_rule_crowd
     - cpl_rule_crowd
     - eight pairs of a one-limb ADD, SUB or PTADD and a two-limb PTMUL
       among rejected commands whose completions answer after 200 cycles.
       The older result header answers after 2,000 to 16,000 cycles, without
       and with 50% AW stalls, so that the PTMUL's invalidating header joins
       the rejected completions queued behind the older header. Every
       completion meets both rules, and one has at least 6 other control
       writes (``cpl_reached 6 0``).
   * - top_cpl_rule_bodies
     - cpl_rule_bodies
     - three pairs among rejected commands, whose older result header
       answers after 3,000 cycles while every other write answers within 8,
       so that the younger job's body bursts follow that header and are
       answered before t_H. Every completion meets both rules, the three
       older ones are measured with counted cycles, and one has at least 4
       other control writes, 16 body bursts and 1 counted cycle
       (``cpl_reached 4 16 1``).
   * - top_ctmul_back_to_back
     - ctmul_back_to_back
     - two maximum-size multiplies in flight, scratchpad peaks
   * - top_kill_ntt_batch
     - kill_ntt_batch
     - a PTMUL killed by a double-bit error on a bxm_ntt read at five
       points from its first NTT read on, each reporting ECC with ECC_ULOG
       naming the read, while the job posted with it on another slot is
       exact
   * - top_kill_key_switch, top_kill_key_sweep
     - kill_key_switch, kill_key_sweep
     - rotations aborted by SLVERR on a key beat of each target limb in
       turn, and on key words stepping through the key in sixteenths, each
       reporting BUS, while the job behind each abort starts its transforms
       on other primes at once and is exact
   * - top_kill_beside_ntt
     - kill_beside_ntt
     - six one-limb adds on ring 1 aborted in ingest by RANGE or CRC while
       an older PTMUL, rotation or CTMUL transforms, so bxm_ntt gets kills
       for a job it holds nothing of. Every add reports its class, the
       older job completes after the first two adds and is exact.
   * - top_kill_beside_key
     - kill_beside_key
     - a rotation and then a CTMUL of L limbs at N = 4,096 on ring 0, each
       with four one-limb adds on ring 1 posted as the key stream reaches
       target limbs 0, L/4, L/2 and 3L/4. The adds are aborted by PARAM or
       NOISE at their headers or by RANGE, BUS or CRC in their bodies, on
       the older job's slot or a slot with other primes. Every add reports
       its class within 20,000 cycles, all eight detections fall inside
       the older job's key stream (``during_count``), and the older job's
       result is exact.
   * - top_add_behind_ctmul
     - add_behind_ctmul
     - a one-limb add at N = 4,096 alone, then the same add on ring 1
       posted 20 cycles after a CTMUL of L limbs on ring 0, with its
       objects 8 MiB from the multiply's and no barrier. Both results are
       exact, and T_DETECT and T_DONE of the two runs are printed side by
       side (``cpl_compare``). The specification gives no bound on the
       wait, so it is measured, not checked.
   * - top_ring_switch_chain
     - ring_switch_chain
     - eight transform jobs on four rings over three slots, so consecutive
       jobs change slot, then one job on each slot after 30,000 idle cycles
   * - top_four_rings_irq, top_two_in_flight
     - four_rings_irq, two_in_flight
     - one job per ring with each ring's interrupt set and cleared, and two
       jobs in flight at once
   * - top_barrier, top_barrier_both_busy
     - barrier, barrier_both_busy
     - the barrier flag makes a job wait for all older jobs, also when it
       is accepted while both in-flight indices are busy. Each barrier
       job's first header read comes after the last body word of every
       older job.
   * - top_watchdog_expiry
     - watchdog_expiry
     - WATCHDOG at 0 ends an add as its compute starts, and at 1,000 ends a
       rotation within 21,000 cycles of its last operand beat, with no
       result written and ERR[0x0B] at 2
   * - top_slot_load
     - slot_load_good, slot_load_bad_crc, slot_load_bad_field,
       slot_load_bad_field_l, slot_load_bad_barrett, slot_load_upper_bits
     - slot load and its verification by CRC, field ranges and Barrett
       constants. In slot_load_upper_bits the P and MU words carry bits
       above their 36-bit and 41-bit values, which fail the load in a used
       record (FIELD for P, BARRETT for MU) and are ignored in an unused
       one.
   * - top_reset_mid_traffic, top_access_after_reset, top_reset_idle
     - reset_mid_traffic, soft_reset_mid_traffic, r7_reset_first_access,
       r7_soft_reset_first_access, reset_idle
     - each reset with jobs in flight and when idle, a register write and
       read in the first cycle after it, reset values read back, then the
       same jobs again
   * - top_reset_key_stream, top_reset_ids_full, top_reset_write_back
     - reset_key_stream, reset_ids_full, reset_write_back and their
       software-reset forms
     - each reset while a key streams, with 31 read bursts outstanding (the
       most that the ID use allows), and while a body write waits for its
       response. A ring base write and an ID read in the first cycle after
       it, no completion and no valid result header for the killed jobs,
       then jobs on other data exact.
   * - top_reset_in_soft_reset, top_reset_slot_load
     - reset_in_soft_reset, reset_slot_load
     - a pin reset while a software reset drains (STATUS.SRST 1, CTRL 0 in
       the first cycle after it), and each reset during a slot load, after
       which SLOT_STATUS reads 0 and the slot loads again
   * - top_meet_fetch_order
     - meet_fetch_order
     - rejected commands and one fetch read error on the four rings, made
       ready in one cycle by setting ENABLE, in three rounds. Nothing is
       fetched while ENABLE is clear, and the completions follow the
       round-robin order from ring 0, from the ring after the one served
       last, and from ring 0 again after a software reset
   * - top_meet_doorbell_sweep
     - meet_doorbell_sweep
     - 72 pairs of rejected commands on one ring, the second doorbell 0 to
       245 cycles after the first, one cycle apart across the first
       command's fetch. Both complete in order at their own entries, ERR
       counts 144 and HEAD ends at TAIL.
   * - top_meet_enable_clear
     - meet_enable_clear
     - ENABLE cleared with two jobs running and a third accepted. All three
       are exact, commands posted meanwhile on two rings stay unfetched
       (HEAD held, entries zero) and are exact once ENABLE is set
   * - top_meet_overlap_partial
     - meet_overlap_partial
     - a younger job whose operand header, or a younger rotation whose key
       header, lies in the last 64 bytes of an older job's result body
       reports PARAM, because it reads the older result, and a younger
       one-limb result inside the older result body is written over it
   * - top_meet_result_in_operands
     - meet_result_in_operands
     - a result header inside the body of A with the result running into
       B, a result starting 128 bytes ahead of A, and a result over B, each
       exact
   * - top_meet_reject_overlap_barrier
     - meet_reject_overlap_barrier
     - rejected commands with BARRIER set (SLOT and MALFORMED) that name a
       running job's operands and result complete within the bound of
       their fetch while the job runs. The job's operand A is untouched,
       and its result and that of a valid job writing a range they name
       are exact.
   * - top_meet_reload_queued
     - meet_reload_queued
     - a reload of slot 3 started with two of its jobs running and a third
       accepted and waiting for an index. The three are exact on the old
       contents, a job posted after the start is exact on the new ones,
       and the command behind it is fetched after the last beat of the load
       (``order``)
   * - top_meet_load_other_slot
     - meet_load_other_slot
     - a load of slot 3 while a PTMUL on slot 0 transforms ends within
       20,000 cycles with the PTMUL's entry still zero, then jobs on both
       slots are exact
   * - top_meet_load_during_load
     - meet_load_during_load
     - a start, SLOT_INDEX and SLOT_ADDR written during a load at 1,000
       cycles of latency. The start is ignored, so slot 4 stays unloaded
       and a command on it reports SLOT at its check, the registers read
       the new values, and the next start loads slot 4 from that address
   * - top_meet_two_accepted
     - meet_two_accepted
     - a short add and a long PTMUL hold both indices, two adds are
       accepted behind them, and the rejected command after those
       completes only after the short add (``cpl_order``), because it is
       fetched once the first waiting add has an index
   * - top_meet_shared_objects
     - meet_shared_objects
     - pairs of rotations, PTMULs and CTMULs at N = 4,096 with t = 257 on
       two rings, in flight together, each pair reading one Galois key,
       one plaintext or one relinearization key and operand B. Every
       result is exact.
   * - top_meet_body_stream_order
     - meet_body_stream_order
     - an add of L limbs and an independent one-limb subtract on another
       ring 20 cycles later, with in-order responses. The first body words
       of the younger job arrive after the last words of both older bodies
       (``order``), and both results are exact.
   * - top_meet_reload_limbs
     - meet_reload_limbs
     - a MODDROP on a two-limb slot fetched while the slot reloads to
       L = 1 reports LIMBS within the bound of the load's last beat, and
       ten adds on two rings behind it run on the new contents, with the
       load done within 20,000 cycles
   * - top_meet_start_sweep
     - meet_start_sweep
     - a one-limb add on slot 0 with a reload of slot 0 from its own image
       started 180 to 240 cycles after the doorbell, in steps of 2. Each add
       is exact on either contents and each load ends OK.
   * - top_meet_soft_reset_queue
     - meet_soft_reset_queue
     - a software reset with two jobs running, one accepted and waiting
       for an index and three rejected commands whose completion writes
       wait 3,000 cycles for their responses. The rejected completions are
       written, the jobs leave no completion and no result header, register
       writes and a load start during the reset are cleared or ignored, and
       a job after the new set-up is exact.
   * - top_meet_ring_rebase
     - meet_ring_rebase
     - BASE and CQ of ring 1 moved to empty memory and SIZE_LOG2 of ring 2
       lowered while both hold pending commands. The jobs of ring 0 are
       exact, every job ends (STATUS) and two later jobs of ring 0 are
       exact.
   * - top_meet_write_read_same_cycle
     - meet_write_read_same_cycle
     - a write and a read of one register (a ring's BASE_LO, then
       WATCHDOG) presented in the first cycle after a software reset and
       after a pin reset, each with jobs in flight. Both reads return the
       written value, and a job after the new set-up is exact.
   * - top_write_held_response
     - write_held_response
     - 200 trials on a fixed draw, each a write whose response is held 0
       to 24 cycles, then a second write to the same register offered 0 to
       6 cycles and a read of it 0 to 32 cycles after the first write is
       accepted, same cycles included. The registers are WATCHDOG,
       SLOT_ADDR_LO and each ring's BASE_LO, BASE_HI and CQ_LO. Every read
       accepted with or after both halves of the second write returns its
       value, and at least 40 reads are of that kind.
   * - top_ring_resize
     - ring_resize
     - ring 0 of 8 entries idle with HEAD and TAIL at 5, shrunk to 4
       entries, grown and shrunk again (HEAD and TAIL read 1 each time),
       then one-limb adds at entries 1 to 3 with phase 1 and at entry 0
       with phase 0, grown to 8 entries (HEAD and TAIL still 1) and adds
       at entries 1 to 7 with phase 0 and at entry 0 with phase 1. Each
       add is fetched from its entry and exact, its completion lands at
       the entry of the same index, no completion lands past the 4-entry
       queue, and the ring reads idle after each batch.
   * - top_meet_soft_reset_verdict
     - meet_soft_reset_verdict
     - 31 software resets, each after a fresh set-up of ring 0 with a
       ROTATE of g = 4 on the loaded slot (GALOIS at the check) and a
       one-limb add behind it. The requests are placed 0 to 220 cycles
       after the doorbell and 0 to 80 cycles after the rotation's last
       beat. Each is judged by ``srst_cpl`` with B = 3 and A = 8, the add
       leaves no entry and neither command a result header, exactly one
       clear follows each request, and a rotation and an add after the
       sweep are exact.
   * - top_meet_watchdog_write
     - meet_watchdog_write
     - WATCHDOG written while jobs at N = 4,096 with two limbs and t = 257
       compute. Lowered to 1,000 at the middle word of a CTMUL's key, it
       ends the CTMUL with WATCHDOG and no result header within 20,000
       cycles of the write's response, and ERR[0x0B] reads 1. Set to the
       Galois key's beat count before a rotation and raised to its reset
       value once every beat of operand A is in, it lets the rotation
       complete exactly. An add afterwards is exact. The key streams during
       compute, so the count at the key's middle word is at least half the
       key's beats and compute lasts longer than the key's beat count. The
       raise is checked (``within``) to come at least 500 cycles before
       that count has passed since the header of A. A rotation is used for
       the raise because its key has three times the beats of its operand,
       which leaves that margin on both builds.
   * - top_reset_one_cycle
     - reset_one_cycle
     - a pin reset held for a single rising edge while a rotation streams
       its key and three jobs wait behind it, a ring base write and an ID
       read in the first cycle after it, no completion and no valid result
       header for the killed jobs, then a rotation and an add exact
   * - top_soft_reset_twice, top_soft_reset_after_reset
     - soft_reset_twice, soft_reset_after_reset
     - a second SOFT_RESET write while the first reset drains, and a
       software reset written in the first cycle after a pin reset. Each
       gives exactly one clear (``expect_soft_clears``), CTRL reads 0 in the
       first cycle after it, a ring base written in that cycle survives
       5,000 more cycles, and the jobs after it are exact.
   * - top_soft_reset_stalled
     - soft_reset_stalled
     - a software reset while a key streams, with 80% stalls on AR, AW and
       W and write responses of 300 to 600 cycles, so that addresses wait
       for their ready across the request. The checks of section 1.5 at the
       clear, then jobs on other data exact.
   * - top_class_pairs
     - class_pairs
     - 17 jobs on four rings, each with two classes that are adjacent in
       the priority of the interface specification (section 7.2), as listed
       in section 4.2. Each reports the class that the priority names, with
       no result header, within 20,000 cycles of that class's event, ERR of
       each status counts its jobs, and an add afterwards is exact.
   * - top_class_pairs_late
     - class_pairs_late
     - an add at the build's largest size with q_(l-1) in the last word of
       B and bits 3 and 17 flipped in every word of bank 5 during ingest.
       It expects RANGE, not ECC, and an add afterwards exact. It fails
       and is listed in the known issues.
   * - top_class_pairs_order
     - class_pairs_order
     - the add of class_pairs_late with the flips of bank 5 made 16 cycles
       after the R beat that carries q_(l-1), so RANGE is the first class
       found whatever the compute schedule. It reports RANGE within 20,000
       cycles of that beat, with no result header, and an add afterwards
       is exact.
   * - unit_axi_bfm
     - faults.sh
     - memory model, lite master and both checkers, nine injected protocol
       faults (section 3.1)
   * - unit_barrett, unit_secded
     -
     - Barrett multiply and reduce against Python integers with 10-term
       sums of (p - 1)^2 at the smallest and largest legal primes, and
       every single and double SECDED error
   * - unit_spad, unit_regs
     -
     - the scratchpad with bxm_regs behind it. ECC_ULOG and ECC_CLOG for
       single and double flips in row and stride reads, two failing lanes
       in one read (the lower bank wins), a double above a single, W1C and
       a clear in the cycle of a logged read, counters and resets, each read
       checked against the bank, word, requester and job of the placement
       rule. The bxm_regs bench also loads a parameter image for every
       slot-load rule of the interface specification (section 6.4), each
       breaking that rule alone where the rules allow, with moduli near both
       ends of their range and bits set above the P and MU fields of used
       and unused records
   * - unit_dma
     -
     - ingest, key stream, writes, bus errors, kill with 32 reads
       outstanding, read rate at 200 cycles, no new burst under a software
       reset, and CRC-32C over random transfer orders, LP orders and 4 KiB
       splits
   * - unit_cmd
     -
     - the command check at fetch, with SLOT over MALFORMED over LIMBS and
       GALOIS and a command waiting for a slot load. Rejected completions
       beside two jobs, in fetch order, with a write error counted as BUS
       for that command alone, and one offered in the same cycle as a job's
       control write. A reject flood while bxm_dma takes one
       control write in eight, with at most 8 control writes between a
       job's header and its completion. A CTMUL and an independent
       one-limb add on two rings, whose first body read comes before the
       CTMUL's first key stream (test_overlap).
   * - unit_ntt, unit_mmul, unit_check, unit_ksw, unit_auto
     -
     - unit benches of those units, unit_ntt against the reference model at
       every N
   * - unit_ram
     -
     - both RAM wrappers on the macro models against a reference array, for
       every macro shape, with ``flip_bit``
   * - unit_bconv, unit_sksc
     -
     - fast conversion with the m~ step at residues q_i - 1, scale-and-round
       and Shenoy-Kumaresan over the exact range and a pair sweep at 10
       bits, with ``bxm_conv_sva``, ``bxm_uop_port_sva`` and
       ``bxm_block_reset_sva`` bound, and ``bxm_sksc_const_sva`` on
       bxm_sksc. The sksc bench kills a micro-op
       in its constant load, in its run and while the Bsk factors are
       folded, and the bconv bench in its constant load and in its run.
       Both benches reset the unit for one cycle while slot words stream
       in and while the lanes issue, each reset followed by a micro-op
       taken in the first cycle after it and checked against the reference
       model, so ``c_block_reset_in_traffic`` is hit on both units. Every
       residue tuple of three primes below 2^10 runs only with ``make
       sksc_full``.
   * - model
     -
     - reference model against galois NTTs over each prime, a schoolbook
       negacyclic product over the full q and CRT with NumPy object arrays
   * - formal_cmd, formal_spad
     -
     - no ring command lost or duplicated, and at most one writer reaches a
       bank per cycle (section 6)

The jobs of cpl_rule_idle are spaced so that each completion is measured
whatever the timing of the design. Ring 0 is rung only after every
command posted before it, the rejected wave included, has its completion,
and the next wave is posted only after the job's completion. A completion
is visible in memory only at its write response, so the write channel is
idle at each doorbell, and the job's own writes are the only ones until
its completion. The body's responses precede the header write, and the
completion is issued only after the header's response (Brixham-FHE
Interface Specification, section 3.4), so in the cycle of that response
no write is offered or unanswered, and at least that cycle is counted.

cpl_rule_crowd and cpl_rule_bodies depend on two rules of the
specifications. A younger job whose objects lie within the slot-size
range of an older result waits for that result's header response
(interface specification, section 3.3), so both cases place the younger
job's objects past the older result at the slot's full size. Write
responses retire in issue order (Brixham-FHE Unit Interfaces and
Micro-ops, section 5.4), so control writes and body bursts issued behind
a late header are held until it retires, while the ports already show
them answered. In cpl_rule_crowd the PTMUL must end its compute while
the older header awaits its response, and its compute time differs
between the builds, so the header latency is swept. The pairs with the
16,000-cycle header reach n = 6 on the small build, and those with the
4,000-cycle header on the large one. Brixham-FHE Known Issues explains
why 8 is not reached.

The counts of the two cases at seed 1 are listed below, as printed by
``make case C=<case> BUILD=<build>`` at commit f14d37b. The counted
cycles are given for the completion with the largest n and for the
completion with the most body bursts.

=============== ====== ======== ======== ================= =================
Case            Build  Largest  Largest  Counted cycles at Counted cycles at
                       n        m        the largest n     the largest m
=============== ====== ======== ======== ================= =================
cpl_rule_crowd  small  6        0        4                 none
cpl_rule_crowd  large  6        31       4                 3
cpl_rule_bodies small  4        30       3                 3
cpl_rule_bodies large  4        31       3                 3
=============== ====== ======== ======== ================= =================

4.2 Malformed input
-------------------

Each malformed case ``mal_<kind>`` places one malformed job, which must
end with its class's status and without a result header. Every
``mal_<kind>`` case, every malformed job of the stream cases and the job
on an unloaded slot in the slot load cases check the bound of 20,000
cycles from detection to completion with the events of section 1.5. The
classes and their cases are listed below.

============================= ========================================================= ==========
Class                         Cases                                                     Status
============================= ========================================================= ==========
coefficient at or above q_i   mal_range, mal_range_last (last beat of the last limb),   RANGE
                              mal_range_pt, mal_range_last_nmax and
                              mal_range_last_a_nmax (the same word in operand B or A
                              at the largest N and limb count),
                              mal_range_key_last and mal_range_key_last_nmax (the
                              last word of a Galois key equal to q_(l-1), at
                              N = 4,096 and at the largest size),
                              mal_range_pt_last_nmax (the last plaintext word of a
                              PTMUL equal to t at the largest size),
                              mal_range_key
parameter or level mismatch   mal_param_psid, mal_param_logn, mal_param_level,          PARAM
                              mal_param_limbs_mix, mal_param_type
unloaded slot                 mal_slot                                                  SLOT
CRC mismatch                  mal_crc, mal_crc_key                                      CRC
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

``class_pairs`` gives each job two faults whose classes are adjacent in
the priority order, and ``class_pairs_late`` adds RANGE with ECC.
``class_pairs_order`` makes the same pair with the flips placed after the
RANGE beat, so its outcome does not depend on when compute reads a limb
polynomial. The pairs and the status that each must report are listed
below. No case pairs ECC with WATCHDOG, because the words of an operand
can be flipped only after ingest has written them.

============================= ============================================= ==========
Case and job                  Faults                                        Status
============================= ============================================= ==========
class_pairs fetch_bus_slot    SLVERR on the command fetch, unloaded slot    BUS, tag 0
class_pairs slot_galois       unloaded slot, ROTATE with g = 4              SLOT
class_pairs slot_malformed    unloaded slot, reserved bit 12 of word 0      SLOT
class_pairs malformed_limbs   word 5 set, MODDROP on a slot with L = 1      MALFORMED
class_pairs malformed_galois  word 6 set, ROTATE with g = 4                 MALFORMED
class_pairs limbs_param       MODDROP on a slot with L = 1, A of another    LIMBS
                              PSID
class_pairs galois_param      g = 2N + 1, A of another PSID                 GALOIS
class_pairs overlap_param     result inside the key body at the header      MALFORMED
                              lengths, A of another PSID
class_pairs bus_param         SLVERR on the header of B, A of another PSID  BUS
class_pairs param_limbs       A of another PSID, A and B of zero limbs      PARAM
class_pairs level_limbs       A and B of zero limbs at level 0              LIMBS
class_pairs limbs_galois      A and key of zero limbs, key GALOIS 5 for     LIMBS
                              g = 2N - 1
class_pairs galois_noise      key GALOIS 5 for g = 2N - 1, A noise 0xFF00   GALOIS
class_pairs noise_crc         A noise 0xFF00 and a wrong CRC                NOISE
class_pairs bus_crc           DECERR on the last beat of A, wrong CRC       BUS
class_pairs crc_range         q_(l-1) in the last word of A, wrong CRC      CRC
class_pairs range_crc         q_0 + 5 in word 3 of A, wrong CRC             RANGE
class_pairs_late              q_(l-1) in the last word of B, bank 5         RANGE
                              flipped during ingest
class_pairs_order             q_(l-1) in the last word of B, bank 5         RANGE
                              flipped after that word's beat
============================= ============================================= ==========

The slot of the command-check pairs at L = 1 is slot 1, loaded with a
one-limb parameter set, and the unloaded slot is slot 7. Reads return in
order at 200 cycles in class_pairs, so the last beat of a body is also
the last to arrive.

``mal_class_ops`` raises every class of the table except GALOIS once with
each of the seven operations, and GALOIS once with ROTATE. It runs at
N = 4,096 on a slot of two limbs with t = 257, so a multiply of two limbs
keeps its budget and reaches the body checks, and its NOISE job is a
multiply of one limb. Operand A carries the fault of every class found
in a header or a body (a wrong PSID, zero limbs in every ciphertext and
key, a noise estimate of 0xFF00, a wrong CRC, a word at q_0 + 5 and a
read error on its first body beat). The 57 jobs of the command, header
and body classes are posted together on four rings. The ECC jobs then
run one at a time, each with bits 3 and 17 flipped in the word that lane
LANES / 2 + 3 of the first read of its program's first scratchpad reader
fetches. That reader is bxm_mmul for ADD, SUB and PTADD, bxm_ntt for
PTMUL, bxm_bconv for CTMUL, bxm_auto for ROTATE and bxm_ksw for MODDROP.
ECC_ULOG must name each flipped word, ERR of each class must count its
jobs, and an add afterwards must be exact.

4.3 Review findings
-------------------

The tests that cover the findings of the design review are listed below.
The names are those of section 4.1, and the Brixham-FHE Design Review
gives each failing case.

==== ============================================ ==========================================
ID   Tests                                        Check
==== ============================================ ==========================================
R1   unit_barrett, top_ctmul_max_residue          lazy sums of ten (p - 1)^2 terms reduce
                                                  exactly, every residue at q_i - 1
R2   unit_cmd, top_ctmul_n8192_l4,                no source LP changes before its micro-op
     top_ctmul_n16384_l8, top_rotate_n8192_l4,    ends, reused LP slots keep program order
     top_rotate_n16384_l8
R3   unit_ksw, unit_cmd, top_rotate_n4096_l1,     no key request without a key-stream
     top_rotate_n4096_l2, top_rotate_n8192_l4,    micro-op or before the digits of its
     top_rotate_n16384_l8, top_max_disorder       limb, key stream and ingest share the
                                                  read port without a hang
R4   top_two_in_flight, unit_cmd,                 every LP write inside its job's region,
     top_ctmul_back_to_back, top_stream_mixed     LIMBS for a program over the capacity
R5   top_malformed_behind_long_job                a malformed job behind a long one
     (malformed_behind_long_job)                  completes within the bound
R6   unit_dma, top_mal_ecc, top_mal_range_key,    kills at every point and aborts on a
     top_mal_crc_key, top_ecc_double_relin,       scratchpad error and during key
     top_abort_key                                streaming, with reads and writes after
                                                  detection measured
R7   top_reset_mid_traffic,                       no stale ID or response after a reset,
     top_soft_reset_mid_traffic,                  an access in the first cycle after it,
     top_r7_reset_first_access,                   then a job on ring 2 completes OK
     top_r7_soft_reset_first_access,
     top_reset_key_stream,
     top_reset_in_soft_reset, top_reset_ids_full
R8   top_mal_galois_even, top_mal_galois_range,   g checked against N of the verified slot
     top_mal_galois_key, top_c4_slot_reload,      and against the key, across reloads, and
     top_galois_after_reload,                     SLOT ahead of GALOIS
     top_galois_after_grow,
     top_galois_bad_reload, top_slot_and_galois
R9   top_r9_dependent_ring                        a job on another ring reading a result
     (dependent_other_ring),                      waits for its header response, and each
     top_r9_reordered_writes                      completion follows its header's response
                                                  (``wb_watch``, 10% backpressure)
R10  top_ctmul_n8192_l4 and lane_ctmul_n8192_l4,  500,000 cycles and 75% lane use
     small build
R11  unit_dma, top_mal_crc_key                    CRC in any transfer order, over 4 KiB
                                                  splits and LP orders, key CRC mismatch
==== ============================================ ==========================================

4.4 Second-review cases
-----------------------

The tests for the cases found by the second review are listed below. The
result guard of section 1.5 runs in each of them, so each also checks
that no body is written under a valid header.

==== ================================ ==================================================
ID   Test                             Check
==== ================================ ==================================================
C1   top_c1_result_is_operand         an ADD naming operand A as its result, with q_i in
                                      the last word of B, reports RANGE and leaves A
                                      unwritten, and with a good B writes A + B over A
C1   top_c1_reused_result             a result overwritten by a second job, after the
                                      first and in flight with it, header invalidated
                                      before every body write (``wb_watch``)
C2   top_c2_shared_tag                two jobs with one tag, the younger reports RANGE
                                      while the older runs on and completes OK
C3   top_c3_wait_on_abort_barrier,    a job waiting on an aborted job by its barrier
     top_c3_wait_on_abort_overlap     flag or by overlap reads after the aborted job's
                                      last body beat and completes OK
C4   top_c4_slot_reload               a job on the old contents, the reload and a job on
                                      the new contents all complete OK
C5   top_c5_moddrop_one_limb          MODDROP of a one-limb ciphertext reports LIMBS
     (mal_limbs_moddrop)
==== ================================ ==================================================

4.5 Cover points
----------------

The cover points are ``cover property`` statements and covergroup bins
in the checkers of ``dv/sva``. Every simulation is built with
``--coverage-user``, and ``make coverage`` (section 5.4) fails a checker
file in which any point was never hit, summed over every unit bench and
case of both builds. The checkers bound in the unit benches carry their
own points (kills while running, FIFO full, the DMA ID shares and
others). The AXI4 checker and ``bxm_top_cover`` carry the points of the
test plan. ``bxm_top_cover`` is bound to ``bxm_top`` by
``dv/sva/bxm_top_cover.sv`` and watches the command fetch, the control
write queue of bxm_dma, the check results and the memory port. The
points of the test plan are listed below.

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

stream2000 and stream_mix post 2,000 and 200 jobs over four rings of 64
entries, so the rings of stream2000 wrap seven times. They run on the
fixed seed of ``make`` (``SEED``, default 1), which fixes the job order,
the operands and the memory model. Slot 0 holds N = 4,096, L = 2 and
t = 257, where a multiply of two-limb operands still has budget. Reads
and write responses take 200 to 300 cycles, with reordering and 10%
backpressure. The jobs of each kind are listed below.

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

The malformed jobs take the ten classes of section 4.2 in turn, and
each class its kinds in turn, with write-response errors among the bus
errors. Operand limb
counts are 1 or 2.

Jobs are posted in steps of 16. The commands, operands, keys and zeroed
result headers of a step come from a load file into one of four memory
windows, and a step is loaded only after the jobs that used its window
four steps earlier have completed and been checked. At most 64 jobs are
posted at a time, and a ring entry is rewritten only after its previous
completion has been read. Valid jobs read a pool of six ciphertexts of
each limb count, four plaintexts and one relinearization key, loaded
once. Each rotation has its own g and key. Objects under an error window
lie in memory that is never reused.

A job with a double-bit error runs alone. The jobs posted before it
complete, the job is posted, and 2,500 cycles later bits 3 and 17 are
flipped in every word of bank 5. Rows that the job wrote before the flip
are read back with an uncorrectable error wherever its region lies, and
the rows it writes later get fresh check bits.

Every valid result and header is compared bit-exactly, so a job after a
malformed one is checked like any other, and every malformed job is
checked for its status and for its bound from the events of section 1.5.

The runs are listed below. CPU time is on one core of the shared
machine. Generation is the reference model writing the case folder, and
simulation is the Verilator run. stream2000 writes about 600 MB of image
files.

============ ====== ========== =========== ========== ================================ ======================================
Case         Build  Generation Simulation  Cycles     Result                           Measured by
============ ====== ========== =========== ========== ================================ ======================================
stream_mix   small  3.2 s      309 s       2,637,262  pass                             ``make case C=stream_mix BUILD=small``
stream_mix   large  3.2 s      252 s       1,188,694  pass                             ``make case C=stream_mix BUILD=large``
stream2000   small  36 s       1,890 s     24,378,236 pass, all 808 bounds met, the    ``make case C=stream2000 BUILD=small``
                                                      longest at 3,046 cycles          on commit 3c78bfc
stream2000   large  34 s       1,872 s     10,597,162 pass, all 808 bounds met, the    ``make case C=stream2000 BUILD=large``
                                                      longest at 3,129 cycles          on commit 3c78bfc
============ ====== ========== =========== ========== ================================ ======================================

In each passing run all 1,400 valid results of stream2000 (140 of
stream_mix) were exact and every malformed job reported its own class.
The two stream2000 runs of commit 3c78bfc ran at the same time beside
other jobs and took 2,972 s (small) and 2,833 s (large) of wall time in
simulation. Verilator reported 390 MB and 417 MB allocated, and the
testbench build before each run peaked at 1.07 GB and 1.65 GB. Their
generation times come from a separate run of the model on the same
commit, which wrote identical script and memory files.

4.7 Requests that meet
----------------------

Every statement of the Brixham-FHE Interface Specification on requests
that meet on one address or resource is listed below with the tests that
check it at the ports. Section numbers are those of the interface
specification. The rows of its section 8 come in its order, with related
statements of other sections beside them and the rest at the end. A unit
bench checks at the ports of its unit only.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Statement (section)
     - Checked by
   * - Doorbell during a fetch of the same ring, no command lost or
       fetched twice (8)
     - top_meet_doorbell_sweep, formal_cmd
   * - Two or more rings ready in one cycle, round-robin, ring 0 first
       after reset (8)
     - top_meet_fetch_order, top_reject_two_rings, unit_cmd
   * - TAIL written in the cycle HEAD advances (8)
     - top_meet_doorbell_sweep, which steps the doorbell across the fetch
       one cycle at a time but cannot see the cycle of the HEAD update
   * - Doorbell while CTRL.ENABLE is 0 (8)
     - top_meet_fetch_order, top_meet_enable_clear
   * - Clearing ENABLE lets fetched commands and jobs in flight complete
       (6.3)
     - top_meet_enable_clear
   * - Slot load started while commands or jobs on that slot are in
       flight (8, 6.4)
     - top_c4_slot_reload, top_meet_reload_queued, top_meet_load_other_slot,
       unit_regs, unit_cmd
   * - Command naming a slot whose load has started waits and is checked
       against the new contents (8, 3.2)
     - top_galois_after_reload, top_galois_after_grow,
       top_galois_bad_reload, top_meet_reload_limbs, unit_cmd
   * - A stream of commands on a slot under load does not postpone the
       load (8)
     - top_meet_reload_limbs
   * - Command fetched around the cycle of the start write, free (8)
     - top_meet_start_sweep
   * - Commands behind a command waiting for a slot load are not fetched
       until its verdict (8, 3.2)
     - top_meet_reload_queued
   * - Load start while a load runs is ignored, and SLOT_INDEX and
       SLOT_ADDR written during a load apply to the next one (8, 6.4)
     - top_meet_load_during_load
   * - Rejected command behind an accepted command waiting for an
       in-flight index (8, 3.2)
     - top_reject_behind_wait, unit_cmd
   * - Command behind two accepted commands waiting for in-flight
       indices is fetched only once the first has an index (8, 3.2)
     - top_meet_two_accepted. top_reject_behind_wait posts the same
       pattern and checks the statuses only.
   * - Two rejected commands complete in fetch order (8)
     - top_reject_two_rings, top_reject_near_completion,
       top_meet_fetch_order, unit_cmd
   * - Fetch read error beside rejected commands, BUS in fetch order (8)
     - top_meet_fetch_order, unit_cmd
   * - Rejected command and a job completion ready in one cycle (8)
     - top_reject_near_completion, top_reject_beside_job, unit_cmd
   * - Rejected command with BARRIER set (8, 7.5)
     - top_meet_reject_overlap_barrier, unit_cmd
   * - Rejected command whose ranges overlap a job's ranges (8, 7.5)
     - top_meet_reject_overlap_barrier
   * - Bus error on a rejected command's completion while jobs run
       (8, 7.5)
     - top_reject_cpl_bus, unit_cmd
   * - Two jobs whose ranges overlap, the younger waits before its first
       read (8, 3.3)
     - top_dependent_other_ring, top_r9_reordered_writes,
       top_c3_wait_on_abort_overlap, top_meet_overlap_partial, unit_cmd
   * - Two jobs with the same result range, memory ends with the younger
       result (8)
     - top_c1_reused_result, top_meet_overlap_partial
   * - Job waiting on an older job that aborts (8, 3.3)
     - top_c3_wait_on_abort_barrier, top_c3_wait_on_abort_overlap, unit_cmd
   * - Completion order between jobs and rejected commands, free (8)
     - every case with two or more jobs, each completion at its own entry,
       among them top_two_in_flight on one ring and top_c1_reused_result
       on two
   * - Two in-flight jobs with one tag (8, 5.4)
     - top_c2_shared_tag, unit_cmd
   * - W1C of INT_STATUS.CPL in the cycle a completion sets it (8)
     - unit_regs
   * - Counter write in the cycle of an event (8, 6.6)
     - unit_regs
   * - Write to BASE, SIZE_LOG2 or CQ while the ring is not idle (8, 6.5)
     - top_meet_ring_rebase
   * - AXI4-Lite write and read in one cycle (8, 2.2)
     - top_meet_write_read_same_cycle, top_write_held_response, unit_regs
   * - Write and read behind a held write response (2.2)
     - top_write_held_response
   * - SIZE_LOG2 written while the ring is idle, HEAD, TAIL and phase kept
       (6.5, 3.1)
     - top_ring_resize
   * - AW and W in one cycle, or either first (8, 2.2)
     - every case, through the skew of the AXI4-Lite master, and
       unit_axi_bfm
   * - Register write during a software reset, load start ignored (8, 9.2)
     - top_meet_soft_reset_queue, unit_regs
   * - Register read in the cycle the engine updates that register, free
       (8)
     - every ``poll`` of HEAD, STATUS and SLOT_STATUS
   * - Software reset in mid-traffic (8, 9.2)
     - top_soft_reset_mid_traffic, top_soft_reset_key_stream,
       top_soft_reset_ids_full, top_soft_reset_write_back,
       top_meet_soft_reset_queue, top_meet_soft_reset_verdict, unit_cmd
   * - Pin reset during a software reset (9.2)
     - top_reset_in_soft_reset
   * - Access in the first cycle after a reset (9.1, 9.2)
     - top_r7_reset_first_access, top_r7_soft_reset_first_access,
       top_reset_idle
   * - Result range overlapping operand ranges of the same job (3.4, 7.3)
     - top_c1_result_is_operand, top_meet_result_in_operands
   * - Result range overlapping the key range, MALFORMED (7.3)
     - top_mal_cmd_key_overlap, top_mal_cmd_key_overlap_hdr, unit_cmd
   * - Error in the younger job aborts it while the older runs on (3.3,
       7.4)
     - top_c2_shared_tag, top_kill_beside_ntt, top_kill_beside_key
   * - Body reads of two jobs in one stream, key stream beside it (3.3)
     - top_meet_body_stream_order, and unit_cmd (test_overlap) and
       top_kill_beside_key for the key stream. top_add_behind_ctmul
       measures the younger job's wait without a bound.
   * - Scratchpad room for both jobs, the older counted until its scrub
       (3.3)
     - top_ctmul_back_to_back, top_two_in_flight, unit_cmd
   * - Completions k and k + size share one entry (3.1)
     - top_ring_wrap_min, top_ring_wrap_max
   * - INT_STATUS.CPL set only after the completion's write response (6.5)
     - top_four_rings_irq, top_reject_cpl_bus
   * - Error log cleared in the cycle of a logged read (6.7)
     - unit_spad, unit_regs

The specification states no rule for a key, plaintext or operand read by
two jobs in flight, and no overlap wait of its section 3.3 applies to
ranges that both jobs only read. top_meet_shared_objects checks that
case, and stream_mix and stream2000 share one relinearization key and a
pool of plaintexts between their jobs.

5 Runs
======

5.1 Checks of one build
-----------------------

``make test`` runs lint, elaboration, the testbench build and the
per-landing top-level cases of ``dv/tb/cases_<build>.txt`` for the build
chosen by ``BUILD``. With ``BUILD=small`` it also runs the unit benches
in ``dv/unit`` and the reference model's self-test, which covers both
builds. ``make test_full`` adds the cases of
``dv/tb/cases_<build>_full.txt`` and, on the large build, the unit
benches, and a release runs it on both builds. stream2000 is in no list
and a release runs it with ``make stream2000``, which runs both builds
one after the other (``STREAM_BUILDS`` names fewer). A failure listed in
``dv/known_fail.txt`` is reported as known and does not fail the run.
The fault runs of ``dv/unit/axi_bfm/faults.sh`` are not part of
``make test``.

``PAR`` checks run at a time, by default one per core (``nproc``). The
testbench is built first with one compile job per core, and the cases
then run longest first. A unit bench is compiled as one C++ file
(Verilator's ``VM_PARALLEL_BUILDS=0``), because a unit bench spends most
of its time in the C++ compiler and one file costs about a third less
CPU time than one file per class. It builds at ``-O0`` (``OPT_FAST`` and
``OPT_GLOBAL``), except ``sksc``, ``barrett`` and ``ksw``, which build at
``-O1`` because their runs, or the runs of their mutants, are long. The
``unit`` target passes these options to Verilator's own make, so
``make test``, ``make mutants`` and ``make unit`` build a bench alike.
Where ccache is installed every Verilator build compiles through it, so
the Verilator runtime is compiled once per run for each set of options.
The wall-clock and CPU seconds and the peak memory of every check are
written to ``build/<build>/times.txt``, costliest first.

Every Verilator build of ``make test`` carries line, branch and
cover-point counters, and every run writes its ``coverage.dat`` into its
own folder for ``make coverage`` (section 5.4). ``COVERAGE=0`` builds
without them.

5.2 Case lists
--------------

Each top-level case is named in exactly one of the two lists of its
build. A line holds the case name and, after ``#``, the CPU seconds of
its generation and simulation, measured one case at a time with the
testbench already built. The times vary with the load of the shared
machine by up to a factor of three, so they order the run and nothing
else, and a case without a time runs first. A new case adds its own CPU
time to its build's stage and about a second of coverage merging, and
no testbench build.

The per-landing list keeps every operation at the smallest and the
largest N and limb count of the build, the cycle targets, the lane use
of one job at N = 4,096 on the large build, the slot loads, the reset
cases and every case of the review tables of sections 4.3 and 4.4 on at
least the small build. The small build's list also holds the cases that
reach cover points that no other per-landing case reaches
(ring_wrap_min, ecc_single, reset_key_stream, soft_reset_key_stream,
mal_class_ops, watchdog_expiry, barrier_both_busy, reset_write_back and
soft_reset_write_back). The full list holds the rest. The split is given
below.

============================== ============================================= =====================================
Cases                          Per-landing list                              Full list
============================== ============================================= =====================================
add, sub, ptadd, large         once at every N and once at 1, 4 and 8 limbs  the rest of N 4,096 to 16,384 by
                               (nine cases)                                  1 to 8 limbs
add, sub, ptadd, small         N = 4,096 with one limb, N = 8,192 with four  N = 4,096 with 2 to 4 limbs,
                               limbs                                         N = 8,192 with 1 to 3 limbs
ptmul                          N = 4,096 with one limb, the build's largest  the rest of the cross
                               N and limb count, and on the large build
                               N = 4,096 with one limb at t = 17 and with
                               two and four limbs
moddrop                        N = 4,096 with two limbs, the build's         the rest of the cross
                               largest N and limb count
rotate, ctmul                  N = 4,096 and the build's largest N, at the   the rest of the cross
                               sizes the list names
malformed, slot, reset, small  all but the cases named below                 mal_range_last_nmax,
                                                                             mal_range_last_a_nmax,
                                                                             mal_range_key_last,
                                                                             mal_range_key_last_nmax,
                                                                             mal_range_pt_last_nmax, reset_idle,
                                                                             reset_in_soft_reset,
                                                                             reset_slot_load, galois_after_grow,
                                                                             galois_bad_reload
malformed, slot, reset, large  the cases its list names                      the rest of the classes, the cases
                                                                             named above and c1_reused_result, so
                                                                             that every class runs on both builds
review cases, small            all                                           none
review cases, large            N = 4,096 forms                               ctmul_max_residue_key and _nmax,
                                                                             ecc_double_relin_nmax, the _rb
                                                                             cases, ctmul_back_to_back
cover-point cases named above  small build                                   large build
four_rings_irq, barrier,       none                                          both builds
rejected commands beside
other jobs, rotations by g
other than 2N - 1 at N = 4,096
kill cases around the NTT      none                                          small build, and on the large build
                                                                             kill_ntt_batch, kill_key_switch and
                                                                             kill_key_sweep
stream, stream_all,            none                                          both builds
chain_sum, chain_equality
target multiply with           none                                          both builds, seeds 1, 2 and 3
reordering only
class_pairs, reset_one_cycle,  both builds                                   none
soft_reset_twice,
soft_reset_after_reset,
soft_reset_stalled,
class_pairs_late,
class_pairs_order,
meet_soft_reset_verdict,
meet_watchdog_write
stream_mix, reset_ids_full,    both builds                                   none
cpl_behind_rejects,
cpl_rule_idle, cpl_rule_pause,
cpl_rule_overlap,
cpl_rule_busy,
cpl_rule_crowd,
cpl_rule_bodies
meet cases of section 4.7      small build, except meet_start_sweep          large build, and meet_start_sweep on
                                                                             the small build
stream2000                     none                                          neither, ``make stream2000``
============================== ============================================= =====================================

With t = 65,537 a multiply of one or two limbs leaves no budget, so those
cases check the NOISE status rather than a product. ring_wrap_max is the
slowest case of the lists.

5.3 Mutants
-----------

``make mutants`` runs the mutant table ``dv/mutants/table.tsv`` on the
small build. Each row is a deliberate one-line RTL fault, given as file,
line, old and new text with the test that must catch it. The table is
committed before any run. A row leaves it only when its mutant does not
build or its line is gone, and is then kept in ``dv/mutants/dropped.tsv``
with the reason. Later draws only add rows. The rows run are those of the
units named by ``MUTANT_UNITS`` in the Makefile.

Each row names the quickest test known to kill it, which is the unit
bench of its own unit on the small build unless the row names another
build. A row is moved to a quicker test only after that test has been
seen to kill it.

Every row is placed before any build. The line is taken from the named
file when that file still holds the old text, at the match nearest the
row's line number. When the named file is gone or lacks the text, the
other files of the same unit folder are searched in the same way. The
run fails for a row whose text is found nowhere, or whose nearest match
is not unique or lies in more than one file.

The fault is applied to its own copy of the repository and the row's
test runs there. A mutant counts as killed only when the copy builds and
its test fails, and a stop by the bench's cycle watchdog counts as a
failure. A build error or the wall-clock limit of 2,400 s is never a kill.
A survivor is accepted only through its equivalence proof in
``dv/mutants/proofs`` or a waiver in ``dv/mutants/waived.tsv``. Each
process of a proof may use 600 s of CPU time, and the proof 3,600 s of
wall-clock time, so that load on the machine does not decide the
outcome. A proof that runs out of either counts as unproved.

A mutant copy is built without coverage counters (``COVERAGE=0``) and
with the optimization and the single C++ file that ``make test`` uses for
the same bench (section 5.1). Every copy compiles through the ccache
folder of the repository, so the Verilator runtime is compiled once for
all copies, and the bench itself is compiled in full for every row.
Rows whose test names another build run first, because their benches
are longer. ``MUTANT_WORKERS`` rows run at a time, by default half of
``PAR`` rounded up. The verdict line of each row gives its wall-clock
seconds and the CPU seconds of its build and test.

5.4 Coverage
------------

``make coverage`` merges, with ``verilator_coverage``, the
``coverage.dat`` of every unit bench and case that the last ``make test``
of each build ran, and writes its lcov form. ``dv/coverage.py`` reads
both and writes ``build/coverage/report.txt`` with the line and branch
figures of every file of ``rtl/``, of every unit folder and of the whole,
the exclusions and every cover point with its count, and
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
whose loop bodies run in every cycle and would double the CPU time of a
top-level case. The figures of these files come from the unit benches,
which instantiate them. The functions of ``bxm_ntt_defs.vh`` are counted
in the module that includes them, whatever the exclusion of the include
says, so bxm_ntt_lanes is excluded as a whole, and the include's 56
counters in bxm_ntt_port, bxm_ntt_table and bxm_ntt_twiddle remain
(``make coverage``). The
testbench files that hold no cover point (``bxm_tb``, the memory model,
the AXI4-Lite master, ``bxm_axil_checker`` and ``bxm_top_sva``) carry no
counters either.

An exclusion is allowed only for code that no input can reach, such as
the default arm of a complete case. Each one is a line of
``dv/coverage_exclude.txt`` with the file, a line or a range of lines,
``line``, ``branch`` or ``all``, and the reason, and the report counts
them. The present entries are the constant functions of the CRC and RAM
leaves, which Verilator counts but which run only during elaboration,
because only localparams call them.

5.5 CI
------

``make ci`` runs five stages: ``make mutants``, the per-landing checks
of the large build, those of the small build, ``make formal`` and
``make coverage``. The first four run side by side and draw on one pool
of ``PAR`` jobs, so the two testbench builds overlap and a core left idle
by one stage is taken by another. Each stage holds one job of the pool,
so with ``PAR=2`` two stages run at a time and the next starts when one
ends. The mutant stage is listed first because with ``PAR=2`` it has one
worker and its rows run one after another, while a build that is left
to run alone at the end spreads its cases over both cores. Coverage
reads the data of both builds and runs after them. Each stage runs in its own sub-make, which waits
for every check of that stage, so its line gives the stage's own
wall-clock span and CPU seconds, children included, even though the
spans overlap. A ``checks`` line gives the four together. The run then
prints the five costliest checks of each build from ``times.txt``, each
failure and the totals. ``.ci/run`` prints the same line for its package
installation. The measured results are kept in the README.

Every make and Verilator build below ``make ci`` takes its compile jobs
from that pool, so ``JOBS`` sets only Verilator's own threads there. The
proofs of ``make formal`` take their jobs from the pool too (``make ci``
clears ``FORMAL_JOBS``). Only the first job of each mutant worker runs
beside the pool, which puts about ``MUTANT_WORKERS`` - 1 jobs more than
``PAR`` on the machine while the mutant stage runs. ``TB_WRAP_<build>`` and ``ELAB_WRAP_<build>`` are
put in front of the testbench build and of Yosys in ``make elab``, to
pass a build through a job queue or a memory cap, because the
elaboration of the large build can pass 2 GB (``make elab
BUILD=large``).

The testbench build passes ``--output-groups 0`` to Verilator, so that
GCC compiles the per-cycle code at ``-Os`` file by file across the pool
rather than as one joined file per compile job, which costs more CPU
time and runs on one core. It also turns off GCC's partial redundancy
elimination and code hoisting (``-fno-tree-pre -fno-code-hoisting``),
which spent minutes on a few large evaluation functions. In two
``.ci/run`` rehearsals on clean clones, before and after this change
(commits 74bfc6a and 7f8930f), the testbench build took 916 and 407
CPU-s on the large build and 391 and 230 CPU-s on the small one, and the
longest case, ``stream_mix``, took 182 and 161 CPU-s on the large build.

Each stage leaves a results file of ``PASS name build`` and
``FAIL name build`` lines, which ``dv/summary.py`` reads with the
known-failure list. The coverage lines carry ``coverage`` and the formal
lines ``formal`` in place of a build, so a known failure of either is
listed with that word. A stage that ends without its results file, or
exits non-zero without a FAIL line, gets one (``coverage_data`` or
``formal``), so a missing target or a crash fails the run. A third build
joins ``make ci`` as one more entry of ``CI_STAGES`` and one more results
file given to ``dv/summary.py`` and ``COV_BUILDS``, and it adds a
testbench build of its own.

5.6 Reduced build cases
-----------------------

The reduced build, a third parameter set used for layout and gate-level
runs, is described in the implementation document. Its case list
``dv/tb/cases_reduced.txt`` runs every operation at N = 4,096 with one
and two limbs, ``ctmul_n4096_l2_t257`` (a multiply with t = 257, which
leaves budget at two limbs) and the 200-job stream with 30% malformed
jobs. ``make test BUILD=reduced`` runs lint, elaboration, the testbench
build and that list. It is not part of ``make ci``, and the unit benches
run only on the large and small builds.

CMD_LPS, the LP slots that bxm_cmd keeps for each job, must be a power of
two and at least the LP count of the largest program at LMAX limbs,
which is the multiply with 84 LPs at eight limbs, 48 at four and 30 at
two. The bound checker of the program generator fails a case whose LP
sets reach past CMD_LPS.

5.7 Gate level
--------------

The gate-level checks run a unit's netlist through one top-level case
(``make gl-case``) and, started from X in Icarus, check that it leaves
reset with every control output known (``make gl-reset``), both under
``make gl``. ``make gl-equiv`` compares the netlist of each lane leaf, and
of each block of the units that it names, with its RTL. These
runs, their groups and their results are described in the implementation
document, and their open items are in the known-issues list. None of
them is part of ``make ci``.

6 Formal proofs
===============

``make formal`` runs the SymbiYosys proofs of ``dv/formal``. Each proof
is a ``.sby`` file and a harness module that places one part of the
design at small sizes, drives every other port from free inputs that are
constrained only by their handshakes, and follows one symbolic item
through the part. Yosys reads the RTL through ``read_slang`` with
``SYNTHESIS`` undefined, so the RAM wrappers keep their behavioural
arrays. Each property is a clocked ``assert property`` of one expression
and is also written as a concurrent assertion in the bound checkers,
which the unit benches and the top-level cases run in Verilator.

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
all its tasks report PASS within ``FORMAL_LIMIT`` seconds of wall-clock
time (600 by default). An error, a failed base case, a failed or
undecided induction step, an unreached cover point, a missing tool or a
time-out is a FAIL. ``FORMAL_PAR`` proofs run at a time (3 by default),
or under ``make ci`` as many as its pool has free.
Each proof prints one line with its verdict and its wall-clock and CPU
seconds, and ``build/formal/results.txt`` holds one line per proof in
the form ``PASS formal_<name> formal``. ``make formal`` exits non-zero
when any proof fails.

The proofs are listed below with their model sizes. The CPU time is the
process time that SymbiYosys reports for all tasks of each proof,
measured by ``make formal`` on the shared machine, where the four proofs
took 6 s to 35 s of wall-clock time side by side.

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
assertion that checks the same rule in simulation. In the cpl rules, A
and own cycles are as defined by the interface specification
(section 3.5).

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
banks in any cycle, and in simulation the bank-stage assertions check the
same owner four cycles after the grant, at the bank inputs. The cpl
properties bound the own cycles from a rejected command's verdict or a
job's end to its completion write, with the fixed limits on A that the
round-robin control queue gives.

The ring checker ``bxm_cmd_ring_sva`` is bound to ``bxm_cmd`` and runs in
the cmd unit bench only, because the top-level testbench does not read
``dv/sva/bxm_cmd_sva.sv``. It follows every entry of every ring, and
stops following a ring whose TAIL is written backwards, which the unit
bench does ahead of a reset, or whose SIZE_LOG2 changes while it is not
idle, until the next reset. A SIZE_LOG2 change on an idle ring keeps the
phase of the pass in progress, from HEAD taken modulo the new size. The completion checker
``bxm_cmd_cpl_sva`` is bound to ``bxm_cmd`` from
``dv/sva/bxm_cmd_cpl_sva.sv``, which the cmd unit bench and the top-level
testbench both read. It follows every rejected command and both job
indices and holds the helper assertions of the cpl proof that concern
the design alone (a_state_track_model and a_state_reject_pending).
``bxm_cmd_queue_sva`` in the same file holds those on every instance of
bxm_cmd_queue (a_state_queue_count, a_state_queue_seen,
a_state_track_count and a_state_free_live). The helpers on the job
model, the kill sequence and the credits concern the harness's own state
and have no counterpart in simulation, where the checker's counters test
the bounds directly. A gate-level run of bxm_cmd leaves both checkers
out with the unit's own checker file. The pool checker
``bxm_dma_pool_sva`` is bound to ``bxm_dma_pool`` and runs in the dma
unit bench and in every top-level case.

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
          watched from the take. Each job starts a write-back or fails at any
          time until its header is released, and an aborted job gets one
          kill pulse, sent only after the previous kill was acknowledged, and
          an acknowledge at any time after it. Body writes and their answers
          are free. bxm_dma takes control writes and answers them in issue
          order after any number of cycles, and gives no answer for a write
          of a killed job.
========= ===================================================================

The proofs leave the following out:

* The cmd proof covers the hand-off of an accepted command to its job
  index, but not bxm_cmd_dispatch or bxm_cmd_job, whose completion
  writes the harness models.
* The pin reset is applied only in the first cycle and the software
  reset is not driven in any proof, so the drop of commands by a
  software reset (interface specification, section 9.2) is not proved.
* The dma proof covers where each beat is written and read in the beat
  store, with the store itself cut, and covers the shared pool of ingest
  and the key stream. The read IDs of the command fetch and the slot load
  (bxm_dma_rob) are checked in simulation only, by a_share_fetch,
  a_share_slot and a_ar_unique.
* The spad proof stops at the request select, and the bank stage is
  checked in simulation only.
* The cpl proof models bxm_cmd_job and bxm_cmd_issue by their kill and
  write-back sequence and uses one limb for the body. The bound from a
  kill to the end of the job's DMA traffic, which bxm_dma signals with
  its kill acknowledge, is not proved.

The progress task proves the command verdict bound of the interface
specification (section 3.5) for C = 2, with the cycles in which the
command's slot is being loaded left out. In simulation a_verdict_bound
counts the cycles of the check that are not waits and allows five of
them before the verdict. a_verdict_gap is proved at AXI_DW 256, where a
command takes two fetch beats, and its bound of 6 cycles allows for the
single beat of the large build.

The cpl proof checks the control-write bounds of the interface
specification (section 3.5). Verdicts may come in every cycle, which is
harder than the 6 cycles between verdicts that the fetch guarantees.
Each watch holds a credit that starts at the base of its bound less one,
loses one in each own cycle and gains two for each control write that
passes the completion, and a bound is broken when the credit reaches
zero. The control-queue waits are read from the tracker count of
bxm_cmd_ctl. The result header's watch starts at the body response that
brings the answered count of the write-back to its total.

Helper assertions tie the harness models to the control-queue tracker,
the reject queue and the write-back units. An auxiliary invariant keeps
each credit above the own cycles that its completion can still need,
and a second counter of own cycles equals the base plus 2A less the
credit, which turns the bounds into fixed numbers. The limits on A rest
on the turn register of bxm_cmd_ctl, which auxiliary invariants follow
while a completion waits.

With the header base lowered to 8, or the body, kill or reject base to
7, the proof still passes (``make formal``), so these bounds carry at
least one cycle of margin. With the header base at 7, A limits of 10, 2
or 1, or the count after the header at 7, an auxiliary invariant is no
longer inductive, which leaves those cases undecided. The cover task
reaches A of 2 for a result header, 3 for a job's completion after
write-back and 2 after an abort, so those three limits are exact. In
simulation ``bxm_cmd_cpl_sva`` checks the same bounds by counting own
cycles in the cmd unit bench and in the top-level cases.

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

The simulation checkers carry matching cover points, which
``make coverage`` counts with the others. The ring checker has
c_ring_reject_cpl, c_ring_job_cpl and c_ring_second_pass, the pool
checker c_pool_skip_open, and the completion checker c_reject_cpl_behind
(a rejected completion passed by another write) and c_kill_cpl (an
aborted job's completion). In one ``make unit T=cmd BUILD=small`` run,
c_kill_cpl was reached 20 times and c_reject_cpl_behind 15 times, all of
the latter in the reject flood.
