===================================
Brixham-FHE Interface Specification
===================================

1 Design
========

Brixham-FHE evaluates BFV operations on ciphertexts held in card memory.
The host builds 64-byte commands in four submission rings in card memory
and rings a doorbell for each ring through a 32-bit AXI4-Lite slave. The
engine fetches each command, reads the headers of its operands and key,
checks them, streams the bodies in through an AXI4 master, runs the
operation and writes the result body, then the result header, then a
16-byte completion entry. Each ring has its own interrupt.

The block has one clock domain (``clk``, 400 MHz) and one synchronous
active-high reset (``rst``). Both AXI ports are in that domain. Up to two
jobs are in flight at a time. The younger job's fetch, checks and ingest
overlap the older job's compute and write-back.

Two builds are made from the same RTL and differ only in the top-level
parameters below. A third parameter set, the reduced build, is used
only for layout and gate-level runs (Brixham-FHE Implementation).

============================== ================ ================
Parameter or derived value     Large            Small
============================== ================ ================
LANES                          64               16
AXI_DW                         512              256
LOGN_MAX                       14               13
LMAX                           8                4
MAC_LANES                      64               32
Ring dimension N               4,096 to 16,384  4,096 to 8,192
q limbs L of a slot            1 to 8           1 to 4
Bsk limbs                      up to 11         up to 7
Coefficients per AXI4 beat     8                4
Scratchpad banks               64               16
Bank depth, 43-bit words       24,576           24,576
Scratchpad size                8.06 MiB         2.02 MiB
============================== ================ ================

The moduli used by the datapath (each q_i, the special prime P, each
prime of B and m_sk) must be primes between 2^35 and 2^36 with
p = 1 mod 2N for the slot's N, and the slot load checks the range and
the congruence (section 6.4). The plaintext modulus t is below 2^32.
The constraints on the moduli, the noise constants and the
base-conversion tables are derived in the arithmetic specification
(Brixham-FHE Arithmetic).

2 Ports
=======

2.1 Port list
-------------

``bxm_top`` takes the parameters of section 1 and has the ports below.
AXI4-Lite and AXI4 signals follow the AMBA names with the ``s_`` and
``m_`` prefixes.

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

All ready and valid outputs are low while ``rst`` is high.

2.2 AXI4-Lite slave
-------------------

The slave decodes ``s_awaddr`` and ``s_araddr`` bits 15:2 and ignores
bits 1:0. The write address and write data may arrive in either order or
in the same cycle, and the write takes effect once both have been
accepted. ``s_awready`` and ``s_wready`` are low while ``s_bvalid`` is
high, so no write address or data is accepted while a write response is
held. Responses are returned in request order, and ``s_bresp`` and
``s_rresp`` are always OKAY. A read of an unmapped or reserved offset
returns 0, and a write to one has no effect.

A write changes only the bytes whose ``s_wstrb`` bit is set, and W1C,
W1S and W1P bits act only in those bytes. A write to a counter clears
it whatever its strobes.

When a write and a read are accepted in the same cycle, the write is
applied first, so a read of the same register returns the new value, as
does a read accepted after the write. A read accepted before a write and
answered after it may return the old or the new value.

2.3 AXI4 master
---------------

The master issues INCR bursts of full-width beats (``m_arsize`` and
``m_awsize`` equal log2(AXI_DW / 8)). A burst is at most 16 beats long
and does not cross a 4 KiB boundary. Up to 32 reads and 32 writes can be
outstanding. Read data may return out of order between IDs and
interleaved between bursts, as AXI4 allows. ``m_rready`` and
``m_bready`` are high whenever ``rst`` is low, except in the first cycle
after ``rst`` falls and in the cycle of a software reset's clear and the
cycle after it, when no transaction is outstanding, so the engine does
not hold up the memory.

Read IDs are used as follows. IDs 0 to 27 carry headers, bodies and
keys, IDs 28 and 29 command fetches, and IDs 30 and 31 slot loads. No
two outstanding reads share an ID. A key body is read in bursts of 16
beats aligned to 16 beats, except the first and last burst of each key
polynomial of a target limb, which cover the beats up to that grid and
the beats after it.

Memory is little-endian. Byte b of a beat is on data bits 8b + 7 to 8b,
so 64-bit word w of a beat is on bits 64w + 63 to 64w. All transfers
except the completion write start on a 64-byte boundary and use all
byte strobes. A completion is written as one beat whose strobes select
exactly the 16 bytes of the entry. Its ``m_awaddr`` is either the entry
address or that address rounded down to the data width, which are both
legal AXI4.

SLVERR and DECERR are treated alike. Either one, on any read beat or
write response of a job, aborts the job with status BUS (section 7).

3 Job flow
==========

3.1 Rings and doorbells
-----------------------

Each ring r is a circular array of 2^SIZE_LOG2 commands of 64 bytes at
the ring base. Command k of the ring is at ring base + 64 (k mod size),
and its completion is at CQ base + 16 (k mod size). HEAD and TAIL are
indices modulo the size, and the ring is empty when HEAD equals TAIL, so
a ring holds at most size - 1 pending commands. The host writes the
commands, then writes the new TAIL, which is the doorbell. The engine
fetches each index from HEAD up to TAIL and trusts TAIL without further
check.

A SIZE_LOG2 of 0 gives a ring of one entry, which is always empty. This
is the reset value, so a ring stays idle until the host sizes it.

Commands of a ring are counted from 0 after a pin or software reset.
The phase bit of completion k is 1 on the first pass over the ring
(k below the size), 0 on the second, 1 on the third and so on. The host
zeroes the completion queue before first use and recognises a new entry
by its phase bit. Completions k and k + size share one entry, so the
host reads completion k before it posts command k + size. This
numbering holds while SIZE_LOG2 is unchanged. After a resize of an idle
ring, fetch continues at HEAD with the phase bit given in section 6.5,
and the completion of a command at index i of the ring is written at
CQ base + 16 i.

3.2 Fetch, command check and dispatch
-------------------------------------

While CTRL.ENABLE is set, the engine fetches from rings that are not
empty in round-robin order (section 8). HEAD advances once the command
has been read, and the host may then reuse that ring entry. The engine
fetches one command at a time and starts a fetch only when no earlier
command is waiting for its check.

Each command is checked as soon as its last read beat has arrived,
whatever the in-flight jobs are doing. The check reads the slot state
and the slot's N and L and applies the command rules of section 7.3.
A command that fails the check is rejected. A rejected command takes no
in-flight index, reads no object and writes nothing but its own
completion, which carries its status, its tag, noise 0 and the phase
bit of its ring index (section 7.5). A read error on the fetch itself
rejects the command with status BUS and tag 0, without further checks.

A command naming a slot whose load has started waits in the check until
the load ends, and the check then uses the slot as the load left it. No
further command is fetched while it waits.

A command that passes the check is accepted. The engine holds at most
one accepted command that waits for an in-flight index. While it waits,
the next command is fetched and checked, so a rejected command behind
it completes without waiting for a job. A second accepted command stays
in the check until the first one has an in-flight index, and fetch
stops meanwhile. An accepted command takes one of the two in-flight
indices as soon as one is free.

3.3 Headers, ingest and compute
-------------------------------

Before its first read, headers included, a job waits for each older
in-flight job whose result range overlaps any of its ranges, and for
each older job whose operand or key ranges overlap its result range. A
job with the barrier flag set waits for all older jobs. Here an object
range is the header address up to the end of its body. An older job
counts as done once its result header has its write response, or, if it
was aborted, once its reads have drained and all its started write
bursts have their responses. The engine may use conservative lengths for
ranges whose headers it has not yet read, so a job may wait for an older
job that does not in fact overlap it. This changes timing only.

The job then reads the headers of the objects the operation uses
(table in section 4.1) and decides all header classes of section 7 from
the headers before any body read is issued. The noise update and the
budget test of section 4.3 are part of this step.

Bodies are then streamed in. A job starts its body reads once all of
the following hold:

* its header verdict has passed;
* the older job in flight, if any, has passed its header verdict, has
  been aborted or counts as done;
* the limb polynomials that the two jobs need (section 4.2), counted in
  residues at each job's own N, fit in LANES x 24,576 residues. The
  older job's need counts until its scratchpad region has been zeroed
  after its completion.

No other wait comes between a job's header verdict and its first body
read. A younger job does not wait for the older job's checks, compute
or key stream.

The body reads of the jobs in flight form one stream in order. Every
body read of the older job is issued before the first body read of the
younger job, and each job's bodies are read in program order. A header
read joins this stream ahead of the body reads not yet queued, so it
follows at most 12 queued body transfers of one limb polynomial each.
The key of a multiply or rotation is a separate stream, and its beats
share the read channel with the body reads.

Each coefficient word is compared with its modulus as it arrives, and
the CRC-32C of each body is compared with its header once the body has
arrived. A compute micro-op starts once the limb polynomials it reads
are in, so compute can overlap the ingest of later limbs, and the key of
a multiply or rotation is streamed during compute. The younger job starts
compute only after the older job's last compute micro-op has completed,
or, if the older job was aborted, once it counts as done. The younger
job's reads and checks therefore overlap the older job's compute and
write-back, and an error found in them aborts the younger job while the
older job runs on.

3.4 Write-back and completion
-----------------------------

Write-back starts only after compute has ended and all operand and key
checks of the job have passed. Its steps run strictly in this order,
each waiting for the previous one:

1. The result header is overwritten with an invalid header (64 zero
   bytes), and its write response is awaited.
2. The result body is written in any order, and all its write responses
   are awaited.
3. The new result header is written, and its write response is awaited.
4. The completion entry is written, and its write response is awaited.
5. The ring's interrupt status bit is set.

From the first body write until the new header's write response, the
result header reads as all zero, so no reader can see a valid header
over a partly written body. The result may overlap the operand ranges
of the same job in any way, because all operand reads have completed
before the first body write.

3.5 Timing guarantees
---------------------

The cycle bounds that verification checks are listed below. They assume
that the memory answers all transactions, at the 200-cycle read latency
of the memory model unless stated otherwise.

=============================== ================== ==========================================
Bound                           Value              Measured
=============================== ================== ==========================================
Error detection to completion   20,000 cycles      from the event of section 7.1 to the
                                                   completion's W beat, for rejected
                                                   commands and aborted jobs alike
Job watchdog                    WATCHDOG register  from the job's first compute micro-op to
                                                   its completion write
CTMUL, large, N = 16,384, l = 8 750,000 cycles     from the accepted doorbell write to the
                                                   completion's W beat
CTMUL, small, N = 8,192, l = 4  500,000 cycles     as above
Butterfly lane use              at least 75%       NTT_BUSY / NTT_CYCLES during NTT phases
Command verdict                 7 + 2C cycles      from the cycle in which the last beat of a
                                                   fetched command reaches bxm_cmd, or the
                                                   end of a load of its slot, to its verdict
                                                   (accepted or rejected)
Verdict spacing                 at least 6 cycles  from a verdict taken by the reject queue or
                                                   by dispatch to the next verdict
Rejected command completion     30 own cycles      from the cycle in which the reject queue
                                                   takes the verdict of a rejected command to
                                                   the issue of its completion write to
                                                   bxm_dma
Job result header after body    12 own cycles      from the write response of the job's last
                                                   body write to the issue of its result
                                                   header write
Job completion after write-back 15 own cycles      from the write response of the result
                                                   header to the issue of the completion write
Job completion after abort      12 own cycles      from the kill acknowledge of an aborted job
                                                   to the issue of its completion write
=============================== ================== ==========================================

The CTMUL targets are measured with 32 reads outstanding.

The command verdict bound counts the cycle of the beat and one cycle
each for the fetch output, the decode register, the slot test, the
request for slot word 0, its answer and the command rules, plus the
waits of the slot constant port. C is the longest of these waits, for
the request to be taken and for its answer. A rejected command is then
held only by the completion writes ahead of it, within the 20,000-cycle
bound above.

The bounds on control writes count own cycles, which include the cycles
of both events and leave out the cycles in which the control write queue
of bxm_cmd waits. These are the cycles in which an offered control write
is not taken by bxm_dma, those in which four control writes are tracked,
and those in which an aborted job waits for its kill to be sent. A
control write is tracked from its issue until its write response, and a
write of a killed job until every write issued before it has left. A
kill is sent only after the previous kill has been acknowledged, and
bxm_dma acknowledges a kill once none of the job's transactions is
outstanding (Brixham-FHE Unit Interfaces and Micro-ops, section 5.6). A
is the number of other control writes taken into the queue after the
event and before the write itself.

The control queue takes its writes in round-robin order from three
sources, which are the completions of rejected commands, job 0 and
job 1. A source that has just had a write taken goes last, so a write
that is offered is passed by at most one write of each other source. A job
offers one control write at a time and waits for its response before the
next, and rejected completions are offered in verdict order. The order
rules of section 3.4 are kept.

A write is offered in the cycle after it reaches the head of the queue,
so each write that leaves ahead of another costs at most two own cycles
and a write of a killed job one. The queue holds two writes, which
account for four cycles, and the write's own offer and issue take two
more. A rejected command needs at most two cycles to pass the reject
queue, a result header two cycles to start after the last body
response, a job's completion after write-back three cycles for the
header's settling time, and a job's completion after an abort two cycles
to start. The bases are therefore 8, 8, 9 and 8 own cycles in the order
of the table, and each bound adds two cycles for every write that A
allows.

A is limited as follows:

* A rejected command has A of at most 3u + 2, where u is the number of
  rejected commands ahead of it whose completions are not yet in the
  control queue when the reject queue takes it. Each of these
  completions, and its own, can be preceded by one write of each job.
  The reject queue holds four commands, so u is at most 3 and A at most
  11.
* A job's result header is offered two cycles after the write response
  of its last body write. At most one write is taken in the cycle
  between, and its source then goes behind the header, so A is at most
  2.
* A job's completion after write-back is offered three cycles after the
  header's write response. At most two writes are taken in the two
  cycles between, and the source of the later one then goes behind the
  completion, so A is at most 3.
* A job's completion after an abort is offered two cycles after the
  kill acknowledge, and by the same rule as for the header A is at most
  2.

The reject queue holds a command from its verdict until the write
response of its completion. A verdict that finds the queue full waits in
the check and is taken in the cycle after the oldest queued completion
has its response, and no further command is fetched meanwhile. A
rejected command whose verdict finds room has its completion write
issued within 36 + 2C cycles of its last fetch beat, with the waits of
both bounds left out.

At the ports the bounds of a job that completes normally are seen as
follows. Let t_H be the first cycle by which the write response of the
job's result header has arrived, together with the responses of all
write bursts whose AW was accepted before the header's. The other
control writes are the completions of rejected commands and the headers
and completion of the other job. The rules below hold while no software
reset is requested, and the cycle rule also needs the other job not to
be aborted in the interval.

=============================== ================== ==========================================
Rule                            Value              Measured
=============================== ================== ==========================================
Other control writes            at most 8          AW accepted after the AW of the job's
                                                   result header and before the AW of its
                                                   completion
Completion AW after the header  128 + 8n + 32m     from t_H to the accepted AW of the
                                cycles             completion, counting only cycles that
                                                   are not waits
=============================== ================== ==========================================

Here n is the number of other control writes and m the number of body
write bursts whose AW is accepted after the AW of the result header and
before that of the completion. A wait is a cycle in which AWVALID or
WVALID is high, or in which a write burst whose AW has been accepted has
no response yet. The count of 8 is made of three control writes that
bxm_dma can take while the header awaits its response, two that wait in
the control queue, and A. The allowance of 128 cycles covers the
in-order retirement of up to 32 write responses ahead of the header's,
the CRC reports of the bodies written before it, the settling time of
the header and the completion's own issue. Each other write adds at most
8 cycles and each body burst at most 32 for its response and CRC report.

The watchdog starts at the job's first compute micro-op, so a job that
waits behind another job is not aborted for waiting. A job whose
watchdog count reaches the limit before its completion write is aborted
with status WATCHDOG. A limit of 0 makes each job expire as it starts
compute.

4 Operations
============

4.1 Opcodes
-----------

The seven operations and the objects each one uses are listed below. A
is always a ciphertext. "-" marks an address or Galois field that must
be zero.

====== ======= ========== ========== ====== ============= ======== ========
Opcode Name    A          B          Key    Galois        l        Result l
====== ======= ========== ========== ====== ============= ======== ========
0x01   ADD     ciphertext ciphertext -      -             1 to L   l
0x02   SUB     ciphertext ciphertext -      -             1 to L   l
0x03   PTADD   ciphertext plaintext  -      -             1 to L   l
0x04   PTMUL   ciphertext plaintext  -      -             1 to L   l
0x05   CTMUL   ciphertext ciphertext RLK    -             1 to L   l
0x06   ROTATE  ciphertext -          GLK    g             1 to L   l
0x07   MODDROP ciphertext -          -      -             2 to L   l - 1
====== ======= ========== ========== ====== ============= ======== ========

The result is always a ciphertext at the result address. Here l is the
limb count of operand A, and L is the limb count of the slot. The
operations compute the following, with all residues bit-exact with the
reference model:

- ADD and SUB give A + B and A - B, limb by limb.
- PTADD adds [floor(q/t)]_{q_i} m to c0 of A and copies c1.
- PTMUL multiplies both polynomials of A by the plaintext, lifted to the
  centred range, in the NTT domain.
- CTMUL forms the tensor product of A and B, scales it by t/q with exact
  base conversion through Bsk, and relinearizes with the key.
- ROTATE applies X to X^g to both polynomials of A and key-switches the
  rotated c1 with the Galois key.
- MODDROP removes the last limb q_(l-1) with rounding.

The arithmetic of each operation, the centred lift, the key switch and
the rounding are defined in the arithmetic specification.

4.2 Limb counts and levels
--------------------------

A ciphertext with l limbs has level L - l. Both ciphertext operands of a
job must have the same limb count. A key serves exactly one operand
level, so its limb count and level equal those of operand A. A
plaintext has one limb and level 0. The result of MODDROP has l - 1
limbs and level L - l + 1, and the other results keep l and the level
of A.

A job also needs room in the scratchpad for its program. The scratchpad
holds LANES x 24,576 / N limb polynomials of N residues, which is 48 at
N = 8,192 in the small build and 96 at N = 16,384 in the large build.
The number that each operation needs is listed below, with l the limb
count of A and b = NB + 1 the number of Bsk limbs of the slot.

========= ===================================================
Operation Limb polynomials needed
========= ===================================================
ADD, SUB  4l
PTADD     2l + 1
PTMUL     3l + 1
CTMUL     max(4(l + b), 3(l + b) + 3l + 2 + (b mod 2))
ROTATE    6l + 2
MODDROP   2l
========= ===================================================

A job that needs more than the scratchpad holds at its N ends with
status LIMBS after its header verdict, and no result header is written.

4.3 Noise estimate
------------------

A ciphertext header carries a 16-bit noise estimate in UQ10.6, the
log2 of an upper bound of its decryption error in steps of 1/64 bit.
Plaintexts and keys carry none. For each operation the engine computes
the result estimate below in signed arithmetic. Here est_b is the
estimate of a ciphertext B and is left out when B is a plaintext or
absent. ::

   est_out = min(max(max(est_a, est_b) + K1, K2), 0xFFFF)

K1 is a signed and K2 an unsigned 16-bit constant of the operation, both
read from the per-level record of the operand limb count l. The job fails
with status NOISE unless est_out is below NOISE_LIMIT of the result's
limb count (l, or l - 1 for MODDROP). The host computes the constants
from worst-case bounds, so that the estimate is not below the noise
measured with the secret key.

The constants of each operation are placed in the per-level record as
follows. SUB uses the constants of ADD.

========= ================= ========== ==========
Operation Record word       K1 bits    K2 bits
========= ================= ========== ==========
ADD, SUB  1 (NOISE_K0)      15:0       31:16
PTADD     1 (NOISE_K0)      47:32      63:48
PTMUL     2 (NOISE_K1)      15:0       31:16
CTMUL     2 (NOISE_K1)      47:32      63:48
ROTATE    3 (NOISE_K2)      15:0       31:16
MODDROP   3 (NOISE_K2)      47:32      63:48
========= ================= ========== ==========

5 Memory formats
================

Objects, commands and completions are sequences of little-endian
64-bit words. Addresses are 40-bit card byte addresses.

5.1 Object header
-----------------

An object starts with a 64-byte header of eight words. Its fields are
listed below. Reserved fields must be zero.

==== ====== ========== =====================================================
Word Bits   Field      Content
==== ====== ========== =====================================================
0    31:0   MAGIC      0x4F4D5842 ("BXMO" in memory order)
0    39:32  TYPE       object type, table below
0    47:40  PSID       parameter-set ID, equal to the slot's
0    55:48  LOGN       log2 N (12, 13 or 14), equal to the slot's
0    63:56  reserved
1    7:0    LIMBS      limb count
1    15:8   LEVEL      level
1    31:16  reserved
1    63:32  GALOIS     Galois element of a Galois key, else zero
2    15:0   NOISE      noise estimate of a ciphertext, zero in a parameter
                       object, ignored for others
2    63:16  reserved
3    31:0   CRC        CRC-32C of the body
3    63:32  reserved
4    63:0   LENGTH     body length in bytes
5-7         reserved
==== ====== ========== =====================================================

The CRC is the standard CRC-32C (Castagnoli) over the body bytes in
address order. An all-zero header is invalid, because its magic is
wrong.

The object types and their bodies are listed below.

==== ===== ===================== ===== ============== ==============================
Type Name  Object                LIMBS LEVEL          LENGTH, bytes
==== ===== ===================== ===== ============== ==============================
0x01 CT    ciphertext            l     L - l          2 x l x N x 8
0x02 PT    plaintext             1     0              N x 8
0x03 RLK   relinearization key   l     L - l          (l + 1) x l x 2 x N x 8
0x04 GLK   Galois key            l     L - l          (l + 1) x l x 2 x N x 8
0x05 PARAM parameter object      L     0              32,768
==== ===== ===================== ===== ============== ==============================

5.2 Object bodies
-----------------

A body holds one coefficient per 64-bit word. A residue word must be
below its modulus as a 64-bit value, so its bits 63:36 are zero.

A ciphertext body holds c0 limbs 0 to l - 1, then c1 limbs 0 to l - 1,
each as N coefficients in natural order. Coefficient k of c_c modulo q_i
is word (c l + i) N + k.

A plaintext body holds N coefficients below t in natural order.

A key body holds, for each target limb j, each digit d and each
component c, N words in NTT order. Target limb j = 0 is the special
prime P and j = 1 to l are q_0 to q_(l-1). Digit d runs from 0 to l - 1
and component c from 0 to 1. The block for (j, d, c) starts at word
((j l + d) 2 + c) N, and its residues are below the modulus of target
limb j.

NTT order is the engine's forward-transform output order. The forward
NTT is the in-place negacyclic Cooley-Tukey transform of a natural-order
input, so position k holds the evaluation at psi^(2 brv(k) + 1), where
psi is the primitive 2N-th root of unity of that modulus held in the
slot and brv reverses the log2 N bits of k.

5.3 Parameter object and slot layout
------------------------------------

A parameter object has a PARAM header and a body of 4,096 words, which
are loaded into one of eight slots. Word offsets below are from the
start of the body. Words not listed are reserved, are covered by the CRC
and are otherwise ignored. Bits outside the fields of body words 0 and 1,
and word 3 of each modulus record, are ignored too, except that T is word 1
taken whole, so a bit set in 63:32 fails the field check. P and MU of
each used modulus are taken whole as well, so a bit set above bit 35 of
P fails the field check and a bit set above bit 40 of MU fails the
Barrett check (section 6.4).

========= ======= =========== ==============================================
Word      Bits    Field       Content
========= ======= =========== ==============================================
0         7:0     PSID        parameter-set ID
0         15:8    LOGN        log2 N
0         23:16   L           q limb count
0         31:24   NB          size of B
0         39:32   LOG_MTILDE  log2 m~
1         31:0    T           plaintext modulus t
16-655            MOD         modulus records, 32 words each
1024-4095         LVL         per-level records, 384 words each
========= ======= =========== ==============================================

The modulus record of modulus index mi starts at word 16 + 32 mi. Its
words are listed below.

======= =========== ==================================================
Word    Field       Content
======= =========== ==================================================
0       P           the modulus p
1       MU          floor(2^76 / p), 41 bits
2       NINV        [N^-1]_p
3       reserved
4-17    PSI_FWD     psi^(2^k) for k = 0 to 13
18-31   PSI_INV     psi^-(2^k) for k = 0 to 13
======= =========== ==================================================

The modulus indices are assigned as follows. A slot uses the records of
q_0 to q_(L-1), P, B_0 to B_(NB-1) and m_sk, and ignores the rest.

======== ===================
Index    Modulus
======== ===================
0-7      q_0 to q_7
8        P
9-18     B_0 to B_9
19       m_sk
======== ===================

The per-level record for limb count l starts at word 1024 + 384 (l - 1)
and holds the constants of a job whose operand A has l limbs. In it,
q is the product of q_0 to q_(l-1), and Bsk limb k is B_k for k below 10
and m_sk for k = 10. Its words are listed below.

========= ============== =====================================================
Word      Field          Content
========= ============== =====================================================
0         NOISE_LIMIT    budget limit, bits 15:0
1         NOISE_K0       ADD and PTADD constants (section 4.3)
2         NOISE_K1       PTMUL and CTMUL constants
3         NOISE_K2       ROTATE and MODDROP constants
4-11      DELTA          [floor(q/t)]_{q_i}, i = 0 to 7
12-19     BCONV_Y        [m~ (q/q_i)^-1]_{q_i}
20-115    BCONV_MAT      [q/q_i]_{m_k}, row i of 12 columns, k = 0 to 10 for
                         Bsk and 11 for m~
116       NEG_QINV_MT    [-q^-1]_{m~}
117-127   Q_MOD_BSK      [q]_{m_k}, k = 0 to 10
128-138   MTINV_BSK      [m~^-1]_{m_k}, k = 0 to 10
139-146   DROP_INV       [q_(l-1)^-1]_{q_i}
147-154   P_INV          [P^-1]_{q_i}
160-383   SKSC           scale-and-round and Shenoy-Kumaresan constants
========= ============== =====================================================

Words 160 to 383 are defined in the arithmetic specification
(section 8, Slot layout).

5.4 Command
-----------

A command is 64 bytes in eight words. Its fields are listed below.

==== ====== ========= =======================================================
Word Bits   Field     Content
==== ====== ========= =======================================================
0    7:0    OPCODE    operation (section 4.1)
0    10:8   SLOT      parameter slot
0    11     BARRIER   wait for all older jobs before the first read
0    15:12  reserved
0    31:16  TAG       host tag, echoed in the completion
0    63:32  GALOIS    Galois element g of a rotation
1    63:0   ADDR_A    header address of operand A
2    63:0   ADDR_B    header address of operand B or the plaintext
3    63:0   ADDR_KEY  header address of the key
4    63:0   ADDR_RES  header address of the result
5-7         reserved
==== ====== ========= =======================================================

The tag is not interpreted by the engine, and two jobs in flight may
share one.

5.5 Completion
--------------

A completion entry is 16 bytes in two words. Its fields are listed
below.

==== ====== ========= =======================================================
Word Bits   Field     Content
==== ====== ========= =======================================================
0    15:0   TAG       tag of the command, 0 after a fetch error
0    23:16  STATUS    status code (section 7.1)
0    24     PHASE     phase bit of the ring pass (section 3.1)
0    31:25  reserved
0    47:32  NOISE     result estimate for OK and NOISE, else 0
0    63:48  reserved
1    31:0   T_DETECT  cycles from dispatch to detection, or to the checks
                      passing for a job that ends OK
1    63:32  T_DONE    cycles from dispatch to the cycle in which the
                      completion is first offered to the AXI4 write path
==== ====== ========= =======================================================

Both cycle counts of a job saturate at 0xFFFFFFFF. A rejected command has
no dispatch, so its counts start at its check verdict, T_DETECT is 0 and
T_DONE counts to the first offer of its completion. The reference model
cannot predict the counts, so verification checks only that T_DETECT is
at most T_DONE.

6 Registers
===========

6.1 Access types
----------------

The access types used in the register tables are defined below.

====== =====================================================================
Access Meaning
====== =====================================================================
RO     read only, a write has no effect
RW     read and write
W1C    a 1 written to a bit clears it, a 0 has no effect
W1S    a 1 written to a bit sets it, and the engine clears it
W1P    a 1 written to a bit starts an action, the bit reads 0
WC     read-only count, a write of any value clears it
====== =====================================================================

Reserved bits read 0 and ignore writes.

6.2 Register map
----------------

The registers are listed below with byte offsets and reset values.

======= ============= ====== ============ =====================================
Offset  Name          Access Reset        Content
======= ============= ====== ============ =====================================
0x0000  ID            RO     0x42584D31   "BXM1"
0x0004  VERSION       RO     0x00010000   major 31:16, minor 15:0
0x0008  BUILD         RO     see 6.3      build parameters
0x000C  BANK_DEPTH    RO     0x00006000   words per scratchpad bank
0x0010  CTRL          RW     0x00000000   enable and software reset
0x0014  STATUS        RO     0x00000000   engine state
0x0018  WATCHDOG      RW     0x01000000   job watchdog limit in cycles
0x0020  NTT_CYCLES    WC     0x00000000   cycles with NTT work
0x0024  NTT_BUSY      WC     0x00000000   cycles with the butterflies busy
0x0030  ECC_CORR      WC     0x00000000   reads with a corrected lane
0x0034  ECC_UNCORR    WC     0x00000000   reads with an uncorrectable lane
0x0044  ERR[c]        WC     0x00000000   jobs ended with status c, at
                                          0x0040 + 4c for c = 0x01 to 0x0C
0x0080  SLOT_INDEX    RW     0x00000000   slot to load, bits 2:0
0x0084  SLOT_ADDR_LO  RW     0x00000000   object address bits 31:6
0x0088  SLOT_ADDR_HI  RW     0x00000000   object address bits 39:32 in 7:0
0x008C  SLOT_CTRL     W1P    0x00000000   load start
0x0090  SLOT_STATUS   RO     0x00000000   loaded slots and load result
0x00A0  ECC_ULOG      W1C    0x00000000   first uncorrectable read (6.7)
0x00A4  ECC_CLOG      W1C    0x00000000   first corrected read (6.7)
0x0100  RING[r]       n/a    n/a          ring r block at 0x0100 + 0x40 r,
                                          r = 0 to 3 (section 6.5)
======= ============= ====== ============ =====================================

Offsets 0x0040, 0x0074 to 0x007C and all offsets not listed are
reserved.

6.3 Control and status
----------------------

BUILD reads the build parameters in the fields below. It reads
0x40408E40 in the large build and 0x20204D10 in the small build.
BANK_DEPTH reads the SPAD_DEPTH parameter, 0x00006000 in both. In the
reduced build BUILD reads 0x20082C10 and BANK_DEPTH 0x00003000.

======= ============ ==============================================
Bits    Field        Content
======= ============ ==============================================
7:0     LANES        butterfly lanes and scratchpad banks
11:8    LOGN_MAX     largest log2 N
15:12   LMAX         largest q limb count
23:16   MAC_LANES    bconv and sksc multiply-accumulate lanes
31:24   AXI_BYTES    AXI4 data width in bytes
======= ============ ==============================================

CTRL holds the bits below.

==== ============ ====== ===================================================
Bit  Field        Access Content
==== ============ ====== ===================================================
0    ENABLE       RW     1 lets the engine fetch commands
1    SOFT_RESET   W1S    starts a software reset and reads 1 until it
                         ends (section 9.2)
==== ============ ====== ===================================================

Clearing ENABLE stops further fetches. Commands already fetched and jobs
in flight run to completion.

STATUS holds the bits below.

==== ============ ==========================================================
Bit  Field        Content
==== ============ ==========================================================
0    JOB0         in-flight index 0 holds a job
1    JOB1         in-flight index 1 holds a job
2    SRST         a software reset is in progress
3    LOADING      a slot load is in progress, equal to SLOT_STATUS.BUSY
==== ============ ==========================================================

WATCHDOG holds the job limit of section 3.5. Its reset value of
0x01000000 cycles is about 42 ms. Each job compares its count with the
present value of the register, so a write also applies to jobs whose
watchdog is already running.

6.4 Slot load
-------------

The host writes SLOT_INDEX and the object address (SLOT_ADDR_LO bits 5:0
read 0, so the address is 64-byte aligned), then writes 1 to
SLOT_CTRL.START (bit 0). The load reads the object header and body,
checks them, and writes the body into the slot. SLOT_STATUS holds the
fields below.

====== ========== =========================================================
Bits   Field      Content
====== ========== =========================================================
7:0    LOADED     bit s is set while slot s holds a verified parameter set
8      BUSY       a load is in progress
15:12  RESULT     result of the last load, table below
====== ========== =========================================================

On the start write, BUSY is set and commands naming slot s stop passing
the command check. The load waits until no command or job that passed
its check on slot s remains (section 8), then clears LOADED[s] and reads
the object. When it ends, BUSY is cleared, RESULT is written and LOADED[s]
is set only if all checks passed. The index and address are taken at
the start write, so writes to SLOT_INDEX and SLOT_ADDR during a load
apply to the next load. A start written while BUSY is set is ignored.

The load results are listed below. When several apply, the first in the
table is reported.

====== ========= ==========================================================
RESULT Name      Condition
====== ========= ==========================================================
4      BUS       SLVERR or DECERR on any read of the load
5      HEADER    wrong magic, type not PARAM, level not 0, nonzero
                 reserved, Galois or noise field, or length not 32,768
1      CRC       body CRC-32C differs from the header's
2      FIELD     a field out of range (below)
3      BARRETT   MU of a used modulus differs from floor(2^76 / p)
0      OK        all checks passed
====== ========= ==========================================================

The field checks cover LOGN from 12 to LOGN_MAX, L from 1 to LMAX, NB
from 1 to L + 2, LOG_MTILDE within the range of the arithmetic
specification (section 1, Moduli), T of at least 2, each used modulus
equal to 1 mod 2N and between 2^35 and 2^36, and PSID, LOGN and L equal
to the header's PSID, LOGN and LIMBS. Primality and the other constants
are not checked.

6.5 Ring registers
------------------

Each ring has a block of registers at 0x0100 + 0x40 r. Its registers
are listed below with their offsets in the block.

====== ============ ====== ===== ============================================
Offset Name         Access Reset Content
====== ============ ====== ===== ============================================
0x00   BASE_LO      RW     0     ring address bits 31:6, bits 5:0 read 0
0x04   BASE_HI      RW     0     ring address bits 39:32 in 7:0
0x08   SIZE_LOG2    RW     0     log2 of the ring size in 3:0
0x0C   TAIL         RW     0     producer index in 15:0, the doorbell
0x10   HEAD         RO     0     consumer index in 15:0
0x14   CQ_LO        RW     0     completion queue address bits 31:4
0x18   CQ_HI        RW     0     completion queue address bits 39:32 in 7:0
0x1C   INT_STATUS   W1C    0     bit 0 CPL, a completion was written
0x20   INT_ENABLE   RW     0     bit 0 CPL, enables ``irq[r]``
====== ============ ====== ===== ============================================

TAIL keeps only its bits below SIZE_LOG2, and the bits above read 0.
HEAD reads an index below the ring size. CQ_LO bits 3:0 read 0, so the
completion queue is 16-byte aligned. ``irq[r]`` is high while
INT_STATUS.CPL and INT_ENABLE.CPL of ring r are both set.
INT_STATUS.CPL is set only after the write response of each completion
of the ring has arrived, whatever its status, so the entry is in memory
when ``irq[r]`` rises.

BASE, SIZE_LOG2 and CQ of a ring must be written only while the ring is
idle, that is, HEAD equals TAIL and all commands fetched from it have
their completions. A write to SIZE_LOG2 keeps HEAD modulo the new size
and the phase bit of the pass in progress, which changes at the next
wrap. The entries of the completion queue still hold phase bits of the
old size, so before it posts the next command the host writes every
entry from HEAD to the end of the resized queue with the opposite of the
phase bit of the pass in progress, and every entry below HEAD with that
phase bit. The rule for other writes is given in section 8.

6.6 Counters
------------

The counters are 32 bits wide and saturate at 0xFFFFFFFF. A write of
any value clears the counter written. The host clears both NTT counters
before a measurement.

NTT_CYCLES counts the cycles in which the NTT unit holds work, and
NTT_BUSY the cycles in which its butterfly lanes process a row. Their
ratio is the lane use of section 3.5. ECC_CORR and ECC_UNCORR count
scratchpad row reads with at least one corrected lane and with at least
one uncorrectable lane. ERR[c] counts the completions written with
status c, including those after a fetch error. A completion whose own
write fails is counted as BUS (section 7.4). Jobs killed by a software
reset are not counted.

6.7 Scratchpad error log
------------------------

ECC_ULOG holds the first scratchpad read with an uncorrectable lane
since the register was last cleared, and ECC_CLOG the first read with a
corrected lane and no uncorrectable one. A read reaches ECC_CORR,
ECC_UNCORR and both log registers in the same cycle. A read with both
kinds of lane is counted by both counters but logged only in ECC_ULOG.
Each log register is loaded only while its VALID bit is 0 and
then holds until software writes 1 to VALID. A write of 1 to VALID
clears the whole register, and a read that reaches the register in the
cycle of that write is logged. Both registers read 0 after a pin or
software reset. The fields are listed below.

=====  ======  =========================================================
Bits   Field   Content
=====  ======  =========================================================
14:0   WORD    word address inside the bank
21:16  BANK    lowest bank with the logged kind of error
26:24  REQ     requester index of the read (Brixham-FHE Unit Interfaces
               and Micro-ops, section 3)
27     JOB     in-flight index charged for the read
31     VALID   W1C, the fields hold a logged read
=====  ======  =========================================================

Bits 15, 23:22 and 30:28 read 0. In ECC_ULOG, BANK names the lowest
bank with an uncorrectable word, and a corrected word in a lower bank
of the same read is not reported. In ECC_CLOG it names the lowest bank
with a corrected word. Banks and words are those of the coefficient
placement in Brixham-FHE Unit Interfaces and Micro-ops (section 3), so
the word that holds coefficient i of an LP is the LP base word plus
floor(i / BANKS).

7 Status and errors
===================

7.1 Status codes
----------------

A completion carries one status code. The codes, when each is
detected, and the event from which the 20,000-cycle bound is measured
are listed below.

==== ========= ====================================== =========== ===============================
Code Name      Meaning                                Detected    Bound measured from
==== ========= ====================================== =========== ===============================
0x00 OK        result written
0x01 SLOT      the command names an unloaded slot     command     R beat of the command
                                                      check
0x02 MALFORMED the command breaks a rule of 7.3       command     R beat of the command, or the
                                                      check or    last header beat for the key
                                                      header      overlap found at the header
                                                      stage       stage
0x03 BUS       SLVERR or DECERR                       response    the R beat or B response
0x04 PARAM     header does not match the slot, the    header      last header beat of the job
               operation or the other operands        stage
0x05 LIMBS     limb count out of range                command     R beat of the command, or the
                                                      check or    last header beat of the job
                                                      header
                                                      stage
0x06 GALOIS    Galois element even, out of range or   command     R beat of the command, or the
               not the key's                          check or    last header beat of the job
                                                      header
                                                      stage
0x07 NOISE     est_out not below NOISE_LIMIT          header      last header beat of the job
                                                      stage
0x08 CRC       body CRC-32C differs from its header   end of body last R beat of the body
0x09 RANGE     a coefficient word at or above its     on arrival  R beat of the word
               modulus
0x0A ECC       uncorrectable scratchpad error         on read     the scratchpad read
0x0B WATCHDOG  job watchdog expired                   at expiry   expiry
0x0C RESET     reserved for a software-reset abort    never
==== ========= ====================================== =========== ===============================

A job killed by a software reset gets no completion, so code 0x0C is
never written.

A command check finds the classes below from the command, the slot
state and slot word 0 alone (section 3.2). Here N and L are those of the
named slot.

========= ===================================================================
Status    Findings of the command check
========= ===================================================================
SLOT      the slot is not loaded
MALFORMED a rule of section 7.3 decided at the check
LIMBS     MODDROP on a slot with L = 1, which leaves no legal limb count
GALOIS    for ROTATE, g even (g = 0 included) or g at least 2N
========= ===================================================================

The findings behind each header class are listed below.

========= ===================================================================
Status    Findings of the header stage
========= ===================================================================
MALFORMED the result range overlaps the key range with the lengths of the
          headers (section 7.3)
PARAM     wrong magic, wrong object type for the role (section 4.1), a
          nonzero reserved field, a nonzero Galois field in an object other
          than a Galois key, PSID or LOGN different from the slot's, a level
          different from L - l, operands of different limb counts, a
          plaintext level other than 0, a key limb count or level different
          from operand A's, a LENGTH different from section 5.1
LIMBS     a limb count of A or B outside the range of section 4.1, a
          plaintext limb count other than 1, a program that does not fit
          the scratchpad (section 4.2)
GALOIS    for ROTATE, g different from the key's GALOIS field
NOISE     the budget test of section 4.3 failed
========= ===================================================================

The level comparisons of PARAM are made only for limb counts in range,
so a limb count out of range reports LIMBS.

Every class of the command check is held to the 20,000-cycle bound from
the command's R beat, whatever the in-flight jobs are doing. For a
command that waited for a slot load (section 3.2), the bound runs from
the end of the load.

7.2 Priority
------------

One job reports one status. When several classes apply, it is chosen in
three stages, each of which ends the job before the next begins:

1. Command check. A read error on the fetch reports BUS and ends the
   check. Otherwise SLOT is decided first, so a command naming an
   unloaded slot reports SLOT whatever else is wrong with it. Among the
   other classes of the check (MALFORMED, LIMBS and GALOIS) the lowest
   code is reported.
2. Header stage. All classes found in the headers (MALFORMED for a
   result range overlapping the key range, BUS on a header read, PARAM,
   LIMBS, GALOIS and NOISE) are decided before any body read is issued,
   and the lowest code is reported.
3. Body stage. BUS, CRC, RANGE, ECC and WATCHDOG report the first class
   found. Classes found in the same cycle report the lowest code.

For example, ROTATE with an even g and a reserved bit set reports
MALFORMED, and the same command on an unloaded slot reports SLOT. MODDROP
of a one-limb ciphertext on a slot with L = 2 and an exhausted budget
reports LIMBS at the header stage. A range error in the first limb of a
body whose CRC is also wrong reports RANGE, because it is found before
the body ends. A
CRC mismatch counts as found on the last beat of its body, so a range
error on that beat, or on any later beat of the job, reports CRC.
Because compute reads a limb polynomial as soon as it is in
(section 3.3), an uncorrectable scratchpad error in a limb read early
can be found before a range error in a later limb of the same job, and
is then the class reported.

7.3 Malformed commands
----------------------

A command reports MALFORMED when any of the following holds:

- The opcode is not one of section 4.1.
- A reserved bit of word 0 or any bit of words 5 to 7 is set.
- An address field or the Galois field that the opcode does not use is
  not zero.
- A used address is not a multiple of 64 or has a bit of 63:40 set.
- The result range overlaps the key range. The key range is the key
  header and a body of (l + 1) x l x 2 x N x 8 bytes, and the result
  range is the result header and a body of 2 x l x N x 8 bytes.

The last rule is tested twice. The command check tests it with l = 1
and N of the slot, that is a key range of 64 + 32 N bytes and a result
range of 64 + 16 N bytes. Both ranges grow with l, so a command that
overlaps here overlaps for every limb count a header can pass with, and
it is rejected. A command that passes is tested again at the header
stage with l and N taken from the headers, and an overlap found there
ranks as MALFORMED among the header classes (section 7.2). Where A's limb
count or LOGN fails its own check, whether this test finds an overlap is
free, so the job reports that check's class or MALFORMED. The other
rules depend on the command alone and are all decided at the check.

The result range may overlap the operand ranges. The host must keep
all object ranges below 2^40, because the engine does not check where
a range ends. The engine does not check object ranges against the rings
and completion queues either.

7.4 Abort
---------

A job that reports any status other than OK is aborted. The engine stops
issuing its work, lets its outstanding reads drain and discards their
data, lets its started write bursts finish, and then writes the
completion with the status and no result header. The other job in
flight is not affected.

The state of the result memory after an abort is listed below.

=============================== =============================================
Abort point                     Result memory
=============================== =============================================
Before write-back               untouched
During write-back               all-zero header, body possibly part written
BUS on the invalid header write body untouched, header undefined
BUS on the new header write     body written, header undefined
BUS on the completion write     result written, entry undefined
=============================== =============================================

A bus error on the completion write is counted in ERR[0x03] instead of
the job's own status, and INT_STATUS.CPL is still set.

7.5 Rejected commands
---------------------

A command rejected by the command check (section 3.2) does not become a
job. It reads no object, writes no result header and no result body,
and touches neither in-flight index nor the state of a job in flight.
Its completion is written at its own ring index with its status, the
tag of the command (0 after a fetch error), noise 0 and the phase bit
of that index, and then INT_STATUS.CPL of its ring is set and ERR of
its status is counted, as for a job. The BARRIER flag of a rejected
command has no effect, and no later command waits for it.

A bus error on the write of a rejected command's completion is charged
to that command alone. It is counted in ERR[0x03] instead of the
command's own status, INT_STATUS.CPL of its ring is still set, and the
entry in memory is undefined. No job in flight is aborted or counted for
it.

Units, buffers and constant registers are reloaded before use, and the
scratchpad region of a job is zeroed after its completion, so no data
of one job reaches another.

8 Concurrency and ordering
==========================

The outcome of each case in which requests meet on one address or
resource is listed below. "Free" means that either order can occur and
the host must not depend on it.

================================= ===========================================
Case                              Outcome
================================= ===========================================
Doorbell during a fetch of the    The fetch completes normally. Commands
same ring                         added by the new TAIL are fetched later.
                                  No command is lost or fetched twice.
Two or more rings ready in one    Round-robin. The first ready ring after
cycle                             the ring served last, in index order, is
                                  served next. Ring 0 is first after reset.
TAIL written in the cycle HEAD    Both take effect.
advances
Doorbell while CTRL.ENABLE is 0   The commands wait until ENABLE is set.
Slot load started while commands  Commands that passed their check on the
or jobs naming that slot are in   slot before the start, waiting for an
flight                            in-flight index or running, finish on the
                                  old contents, and the load waits for them
                                  only.
Command naming a slot whose load  The command waits in its check and is
has started                       then checked against the new contents, so
                                  it reports SLOT if the load failed, and
                                  GALOIS and LIMBS use the new N and L.
                                  A stream of such commands does not
                                  postpone the load.
Command fetched around the cycle  Free. It is checked and runs either on
of the start write                the old contents or on the new contents.
Commands behind a command waiting Fixed. No later command is fetched until
for a slot load                   the waiting command has its verdict.
Load start while a load runs      Ignored.
Rejected command behind an        The rejected command is checked and
accepted command that waits for   completed without waiting for an
an in-flight index, on the same   in-flight index. The order of the two
ring or another                   completions is free.
Command behind two accepted       The second accepted command holds the
commands waiting for in-flight    check, so the next command is fetched
indices                           only once the first of them has an
                                  in-flight index.
Two rejected commands, on one     Fixed. They are checked one at a time in
ring or on rings made ready in    fetch order (round-robin between rings),
one cycle                         and their completions are written and
                                  signalled in that order.
Fetch read error beside rejected  As for two rejected commands. The failed
commands                          fetch completes with BUS in fetch order.
Rejected command and a job        Free. Both completions are written at
completion ready in the same      their own indices with their own status,
cycle                             and each sets INT_STATUS.CPL of its ring.
Rejected command with BARRIER     The flag has no effect. The command waits
set                               for no job, and no later job waits for it.
Rejected command whose ranges     No wait on either side. A rejected command
overlap a job's ranges            reads and writes no object range.
Bus error on a rejected command's Charged to that command alone (section
completion while jobs run         7.5). No job is aborted or counted for it.
Two jobs whose ranges overlap     The younger waits before its first read
(section 3.3)                     until the older counts as done.
Two jobs with the same result     The younger waits, so the memory ends
range                             with the younger job's result.
Job waiting on an older job that  The older counts as done once its reads
aborts                            have drained and all its started write
                                  bursts have their responses. The younger then
                                  proceeds.
Completion order between jobs     Free. Each completion is written at its
and rejected commands             own index as soon as its job ends or its
                                  command is rejected.
Two in-flight jobs with one tag   Each job is handled alone. An abort of
                                  one does not end the other, and each
                                  completion carries the tag of its
                                  command.
W1C of INT_STATUS.CPL in the      The set wins, so the bit stays 1 and
cycle a completion sets it        ``irq`` stays high if enabled.
Counter write in the cycle of an  The counter restarts from the event, so
event                             it reads 1.
Write to BASE, SIZE_LOG2 or CQ    The write takes effect at once. Where the
while the ring is not idle        pending commands of that ring are fetched
                                  from and where their completions go is
                                  undefined. The engine does not hang and
                                  other rings are not affected.
AXI4-Lite write and read in one   The write is applied first.
cycle
AXI4-Lite read accepted before a  Free. The read returns the old or the
write and answered after it       new value.
AW and W in one cycle             Both are accepted together. Either may
                                  also arrive first.
AW or W while a write response is Not accepted until the response has
held                              been taken.
Register write during a software  Accepted and then cleared at the end of
reset                             the reset. A slot load start is ignored.
Register read in the cycle the    Returns either the old or the new value.
engine updates that register
Software reset in mid-traffic     Jobs in flight end without completions,
                                  and the engine is cleared once no AXI4
                                  transaction is outstanding (section 9.2).
                                  A command that has passed its slot test
                                  when STATUS.SRST is set finishes its
                                  check, and if it is rejected it gets its
                                  completion before the clear, also where
                                  its verdict waits for room in the reject
                                  queue. A command before its slot test,
                                  accepted, or waiting for an in-flight
                                  index gets none.
================================= ===========================================

9 Reset
=======

9.1 Pin reset
-------------

``rst`` resets the whole block, which is one clock domain, so no part of
the block is reset alone. All registers and units return to their reset
values and all ready and valid outputs are low while ``rst`` is high, so
no port accepts a transfer while the logic behind it is in reset. As
AXI requires, the memory interconnect and the AXI4-Lite master are reset
with the block, so no transaction is outstanding across a pin reset.
Card memory is not changed by a reset.

``rst`` must be high for at least one rising edge of ``clk``. The block
leaves reset in the first cycle in which ``rst`` is low, and an AXI4-Lite
request made in that cycle is served with the reset values.

9.2 Software reset
------------------

A 1 written to CTRL.SOFT_RESET quiesces the engine and then clears it,
in the steps below:

1. STATUS.SRST is set, fetch stops and slot load starts are ignored.
2. Jobs in flight are killed without completions and without counting,
   and a slot load in progress is abandoned. Neither starts another
   burst.
3. The engine waits until no AXI4 transaction is outstanding.
4. For one cycle all registers and units are cleared to their reset
   values.

From the third cycle after the cycle in which the SOFT_RESET write is
accepted, the master offers no new address on AR or AW except for the
bursts below. An address offered earlier may still wait for its ready.

* The read of a command whose fetch was already requested, which is at
  most one burst on ID 28 or 29.
* The completion writes of rejected commands whose verdict is in, or
  comes from a check that had passed its slot test when STATUS.SRST was
  set (section 8).

The clear comes at most 500 cycles after the last R or B response to a
transaction that was outstanding at the request or was started under
these rules, or 500 cycles after the request if there is none. The time
from request to clear is thus set by how fast the memory answers the
transactions already in flight.

The AXI4-Lite channel logic is reset by ``rst`` only, so the slave keeps
serving requests throughout and does not drop a response. A value written
before STATUS.SRST reads 0 may be cleared, so the host waits for that
before it writes.

After the clear, all rings are unsized, no slot is loaded and
CTRL.ENABLE is 0, so the host sets the engine up again. A job
killed during write-back leaves its result as in section 7.4. A pin
reset during a software reset takes effect at once.
