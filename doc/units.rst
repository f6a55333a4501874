=========================================
Brixham-FHE Unit Interfaces and Micro-ops
=========================================

This document fixes the signals between the eleven units, the micro-op
formats and the handshakes. Field positions and codes live in
``rtl/include/bxm_defs.vh`` and are not repeated here. The external view
(ports, registers, memory formats, status codes) is in the interface
specification.

1 Conventions
=============

Every unit runs on ``clk`` and takes one active-high synchronous reset,
``rst``. The top drives the units' ``rst`` from a register that is set by
the pin reset and by the clear step of a software reset, so a software
reset returns every unit to its reset state after the engine has
quiesced. Handshakes are valid/ready: a transfer happens on a cycle in
which both are high, valid never waits for ready, and the payload is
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
an LP count and a 32-bit auxiliary field. bxm_mmul's and bxm_ntt's
operation codes are in the include file; the other units add theirs
there.

3 Scratchpad port
=================

Each requester has its own port on bxm_spad. bxm_spad grants one
requester per cycle, bxm_ntt first and the rest round-robin. A granted
request uses every bank.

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
rd_data         in  LANES x 36     corrected residues, lane order
=============== === ============== =======================================

In row mode, row r holds coefficients r LANES + j for lane j. In stride
mode the group size G is 128 (64 at N = 4,096) and A = N / G. Row k
holds coefficients (a0 + j) G + b for lane j, with b = k / (A / LANES)
and a0 = (k mod (A / LANES)) LANES. bxm_spad maps lanes to banks and
back, so requesters never see the skew.

Read data arrives exactly ``BXM_SPAD_RD_LAT`` cycles after the grant.
There is no back-pressure on read data, so a requester issues a read
only when it has room for the data. A double-bit error in any lane of a
read is reported by bxm_spad to bxm_cmd as ``ecc_err_valid`` with the
request's ``req_job``. Single-bit errors are corrected and counted.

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
ecc_err_valid   out 1         uncorrectable error charged to a job
ecc_err_job     out 1         that job
=============== === ========= ==========================================

Scrub writes zero residues with valid check bits and takes the cycles
that no other requester asks for.

4 Constant port
===============

Units read slot words through bxm_regs. Each client has its own port,
and bxm_regs serves one client per cycle, round-robin. A unit loads the
constants it needs into its own registers when it takes a micro-op.

=============== === ====== ================================================
Signal          Dir Width  Meaning
=============== === ====== ================================================
c_req_valid     out 1      read request
c_req_ready     in  1      request taken
c_req_addr      out 15     slot (14:12) and word (11:0)
c_rsp_valid     in  1      data for this client, in request order
c_rsp_data      in  64     slot word
=============== === ====== ================================================

5 bxm_dma
=========

bxm_dma serves the read clients and the one write queue below. Each read
client has its own share of the 32 read IDs and its own reorder buffer
and is handed data in address order, so RREADY stays high.

5.1 Simple read clients
-----------------------

The command fetch of bxm_cmd (prefix ``f_``) and the slot load of
bxm_regs (prefix ``sl_``) use the same shape.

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
been granted.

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

5.3 Write queue
---------------

bxm_cmd pushes DMA-out micro-ops (``dout_valid``, ``dout_ready``,
``dout_uop``, ``dout_data``, 512 bits of inline data for headers and
completions). An LP body is read from the scratchpad through bxm_dma's
second scratchpad port. ``dout_done`` pulses in micro-op order once every
write response of a micro-op has arrived.

5.4 Key stream
--------------

bxm_ksw requests key rows (``ks_req_valid``, ``ks_req_ready``,
``ks_req_job``, ``ks_req_addr``, ``ks_req_bytes``, ``ks_req_after``,
``ks_req_first``). Data is handed out in request order (``ks_valid``,
``ks_ready``, ``ks_data``, ``ks_last``) and is also placed on the ingest
bus with ``ing_body`` set to the key, so bxm_check range-checks it.

5.5 CRC, errors and kill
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

6 bxm_check
===========

bxm_cmd announces each job with ``chk_start_valid``, ``chk_start_job``,
``chk_start_op``, ``chk_start_slot`` and ``chk_start_galois``. bxm_check
then loads the slot's moduli and level constants through its constant
port, parses the job's headers from the ingest bus, checks them, runs
the noise update and the budget test, and answers once with the signals
below.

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
bxm_cmd pulses ``cpl_valid`` with ``cpl_ring`` after a completion's write
response, and bxm_regs sets that ring's interrupt status. ``err_count_valid``
with ``err_count_code`` bumps an error counter.

Slot ownership follows a two-sided rule. bxm_regs raises
``slot_block[s]`` as soon as a load of slot s is started, and bxm_cmd
dispatches no job naming a blocked slot. bxm_cmd drives
``slot_busy[s]`` for every in-flight job that passed the slot check, and
bxm_regs starts the load once ``slot_busy[s]`` is low. A waiting job
therefore never counts as a user, and a stream of jobs cannot postpone a
load. ``slot_loaded`` gives the loaded slots.

A software reset raises ``srst_req``. bxm_cmd stops fetch, kills its jobs
without writing completions, waits for ``dma_idle`` and pulses
``srst_quiet``. bxm_regs then pulses ``soft_clear`` for one cycle, and the
top turns it into the units' reset.

8 Top level
===========

``bxm_top`` takes the build parameters of section 1 and has the ports
below. AXI4-Lite and AXI4 signals follow the AMBA names with the ``s_``
and ``m_`` prefixes. Every ready and valid output is low while ``rst`` is
high.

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
