Oakham-NVMe interface specification
===================================

Oakham-NVMe is the host-side NVMe command and data path of a PCIe Gen5 x4
SSD controller. The host rings doorbells through an AXI4-Lite slave (BAR0).
The block fetches submission queue entries (SQEs) over a 256-bit AXI4 master,
executes Read, Write and Flush in hardware, moves data through a 128 KB
staging buffer that the flash translation layer (FTL) also reaches, and
writes completion queue entries (CQEs) and MSI-X messages over the same
master. Every other command is forwarded to firmware through a second
AXI4-Lite slave, the mailbox.

This document specifies what is seen at the ports and registers. Where two
requests can meet on one address or resource, the outcome is given in
`Where requests meet`_.

Clock, reset and sizes
----------------------

There is one clock, ``clk`` (575 MHz target), and one active-low
asynchronous reset, ``rst_n``. Its release is synchronized inside the block,
so the logic leaves reset on the second rising edge after ``rst_n`` rises.
While ``rst_n`` is low, and in the first cycle after the internal reset ends,
every valid and ready output of the block is low and no input transfer is
accepted. ``rst_n`` resets everything, the MSI-X table included.

The controller reset (CC.EN cleared) and shutdown are sequences in the same
clock domain, described in `Enable, shutdown and reset`_.

.. list-table:: Top-level parameters
   :header-rows: 1

   * - Parameter
     - Release value
     - Meaning
   * - NUM_IO_QUEUES
     - 128
     - I/O queue pairs; the admin pair (qid 0) comes in addition
   * - NUM_CMD_TAGS
     - 1024
     - commands in flight
   * - NUM_FETCH_TAGS
     - 64
     - outstanding SQE fetch reads
   * - NUM_DATA_READ_TAGS
     - 64
     - outstanding host data reads of up to 512 bytes
   * - NUM_GROUPS
     - 64
     - rate regulator groups (tenants)
   * - NUM_SLOTS
     - 32
     - 4 KB staging buffer slots
   * - NUM_NAMESPACES
     - 16
     - namespaces known to the fast path (NSID 1 to 16)

Pages are 4 KB only. Queues are physically contiguous and page aligned, up to
4096 entries, with 64-byte SQEs and 16-byte CQEs. The maximum data transfer
size (MDTS) is 1 MB.

Ports
-----

Every channel uses valid/ready: a transfer happens in a cycle where both are
high, and a valid, once high, holds with a stable payload until it is
accepted. The packed types are defined in ``okn_pkg``.

BAR0 slave
~~~~~~~~~~

An AXI4-Lite slave with a 16-bit byte address and 32-bit data. It faces the
PCIe controller's AXI bridge.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
     - Meaning
   * - host_bar_awvalid / bar_host_awready / host_bar_aw
     - in / out / in
     - axil_ax_t {addr[15:0], prot}
     - write address
   * - host_bar_wvalid / bar_host_wready / host_bar_w
     - in / out / in
     - axil_w_t {data[31:0], strb[3:0]}
     - write data
   * - bar_host_bvalid / host_bar_bready / bar_host_bresp
     - out / in / out
     - 2 bits
     - write response, always OKAY
   * - host_bar_arvalid / bar_host_arready / host_bar_ar
     - in / out / in
     - axil_ax_t
     - read address
   * - bar_host_rvalid / host_bar_rready / bar_host_r
     - out / in / out
     - axil_r_t {data[31:0], resp}
     - read data, always OKAY

Accesses are 32-bit and dword aligned; address bits 1:0 are ignored. A 64-bit
register is accessed as two dwords, low dword first for writes. One write can
take effect per cycle, and writes take effect in order. The slave takes one AW
and one W ahead of their write, each whenever its own holding register is
empty, so AWREADY and WREADY never depend on the other channel. A write takes
effect in the cycle where both its AW and its W have been taken, or later if
it is held. While a write is held (a doorbell as given under Doorbells, three
B responses owed, or an MSI-X table access waiting for the table), its AW
and W stay in the slave, AWREADY and WREADY are low from the next cycle, and
every later write waits behind it. Its B follows once it has taken effect.
Reads are still served. Undefined offsets read as zero, ignore writes and
respond OKAY.

Host memory master
~~~~~~~~~~~~~~~~~~

An AXI4 master with a 64-bit address, 256-bit data and 8-bit IDs. Every
burst is INCR with 32-byte beats (AxSIZE 5), AxCACHE 0011 and AxPROT 000.
No burst crosses a 4 KB boundary. BREADY and RREADY are normally high;
RREADY can drop for a few cycles while the staging buffer is busy.

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Type
   * - dma_host_awvalid / host_dma_awready / dma_host_aw
     - out / in / out
     - axi_ax_t {id, addr, len, size, burst, cache, prot}
   * - dma_host_wvalid / host_dma_wready / dma_host_w
     - out / in / out
     - axi_w_t {data, strb, last}
   * - host_dma_bvalid / dma_host_bready / host_dma_b
     - in / out / in
     - axi_b_t {id, resp}
   * - dma_host_arvalid / host_dma_arready / dma_host_ar
     - out / in / out
     - axi_ax_t
   * - host_dma_rvalid / dma_host_rready / host_dma_r
     - in / out / in
     - axi_r_t {id, data, resp, last}

Read IDs name their source in ARID[7:6] and carry that source's tag in
ARID[5:0]. Every outstanding read has its own ID, except that an SQE fetch
that crosses a 4 KB page end is issued as two reads on one ID, the second
accepted after the first and starting at the page end.

.. list-table:: Read sources
   :header-rows: 1

   * - ARID[7:6]
     - Source
     - Reads
   * - 0
     - SQE fetch
     - 1 to 8 entries of one SQ, 2 to 16 beats, within one 4 KB page
   * - 1
     - PRP list
     - one aligned 64-byte window of a PRP list, 2 beats
   * - 2
     - data
     - Write data, up to 512 bytes, never crossing a 512-byte boundary

Read data may return in any order between IDs and interleaved at beat
granularity. Reads of one ID return in order.

Writes are posted. A command's data writes, its CQE and the MSI-X message
of its CQ's vector carry the same AWID, the vector number modulo 16
(AWID[7:4] is zero). The host memory system must keep writes of one ID in
order, as AXI requires. No CQE is issued before the AW of the last data
write of its command, and no MSI-X message before the AW of the last CQE it
signals. Data writes are split at 512-byte host address boundaries and at
4 KB boundaries of the command's transfer, and use WSTRB for partial beats.
A CQE is one beat with 16 strobe bits. An MSI-X message is one beat with 4
strobe bits.

PCIe configuration inputs
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - pcie_intr_msix_enable
     - MSI-X Enable from the MSI-X capability. While it is low a message
       sets its PBA bit instead, and raising it writes the pending messages
       of unmasked vectors.
   * - pcie_intr_function_mask
     - Function Mask from the MSI-X capability; masks every vector

Firmware mailbox slave
~~~~~~~~~~~~~~~~~~~~~~

An AXI4-Lite slave with the same signals and types as BAR0, prefixed
``fw_mbx_`` (inputs) and ``mbx_fw_`` (outputs), and a level interrupt
``mbx_fw_irq``. Its registers are in `Mailbox registers`_. Unlike BAR0, a
completion post, SLOT_FREE, TASK_POST and SLOT_DATA accesses can answer
SLVERR.

FTL channels
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Dir
     - Payload
     - Meaning
   * - nvme_ftl_cmd
     - out
     - ftl_cmd_t {tag, opcode, nsid, slba, nlb}
     - a fast-path Read, Write or Flush that passed its checks
   * - nvme_ftl_grant
     - out
     - slot_t
     - a staging slot granted to the FTL for Read data
   * - ftl_nvme_rd_post
     - in
     - ftl_rd_post_t {tag, chunk, slot, bytes}
     - Read data of one chunk is in a granted slot
   * - nvme_ftl_wr_post
     - out
     - ftl_wr_post_t {tag, chunk, slot, bytes, error}
     - Write data of one chunk is in a slot
   * - ftl_nvme_release
     - in
     - slot_t
     - the FTL is done with a slot posted to it
   * - ftl_nvme_cpl
     - in
     - ftl_cpl_t {tag, status}
     - the FTL completes a command
   * - nvme_ftl_abort_req / ftl_nvme_abort_ack
     - out / in
     - level
     - controller reset handshake

Staging buffer media port
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ftl_buf_req_valid / buf_ftl_req_ready / ftl_buf_req
     - in / out / in
     - media_req_t {write, slot, row, dword_en[15:0], data[511:0]}
   * - buf_ftl_rdata_valid / buf_ftl_rdata
     - out / out
     - read data, 512 bits, no ready

Each request reads or writes one 64-byte row (row 0 to 63) of a slot.
Dword k of the row is data[32k+31:32k] and is written when dword_en[k] is
set. Read data returns exactly three cycles after the request is accepted,
in request order. The FTL must accept it. ``buf_ftl_req_ready`` does not
depend on ``ftl_buf_req_valid`` in the same cycle.

The buffer makes one access per cycle for the FTL, the slot window and the
block's own data path together, in the order it accepts them. A read
returns the row with every write accepted in an earlier cycle, from any of
them, and with no write accepted later. A write accepted in the last cycle
before ``rst_n`` falls may be lost, which does not matter because the FTL
forgets every slot at the reset.

Firmware's slot window (`Firmware data`_) makes its accesses on the same
media side. The FTL goes first. A window access that is waiting takes a
media cycle that the FTL leaves unused, and after the FTL has been given 8
media accesses while it waited, it is made ahead of the FTL's next request.
``buf_ftl_req_ready`` is low in that cycle. While firmware keeps the window
busy the FTL therefore gets at least 8 of every 9 media accesses it asks
for.

FTL protocol
------------

The FTL sees command tags, not NVMe command identifiers. A tag is in use
from its command's ``nvme_ftl_cmd`` transfer until its completion.

A command's data is handled in chunks of 4 KB of its transfer. Chunk k
covers transfer bytes 4096k to 4096k + 4095 and fills one slot from row 0.
Its byte count is 4096, except for the last chunk, which holds the rest.
The transfer length is (NLB + 1) blocks of 512 or 4096 bytes, as the
namespace is formatted.

Read
  The FTL fills granted slots through the media port and posts each chunk
  on ``ftl_nvme_rd_post``, in increasing chunk order for one command,
  starting at chunk 0. After the post the slot belongs to the block, which
  returns it to its pool once the data has gone to the host. The FTL
  completes the command on ``ftl_nvme_cpl`` after the post of its last
  chunk has been accepted. A completion with an error status ends the
  transfer: chunks not yet posted are never posted, and the block completes
  the command once the posted chunks have been written.

Write
  The block posts each chunk on ``nvme_ftl_wr_post`` in increasing chunk
  order. The FTL reads the slot through the media port and then returns it
  on ``ftl_nvme_release``. A post with ``error`` set carries no valid data
  (the host read failed); the FTL still releases its slot. The FTL completes
  the command after it has taken the post of the last chunk, or earlier with
  an error status. After the cycle in which an error completion is accepted
  the block offers no post of that command. A post already valid in that
  cycle stays valid until the FTL takes it, and the FTL still releases every
  slot posted to it.

Flush
  No data. The FTL completes it when its write cache is flushed. NSID
  FFFFFFFFh means all namespaces.

Slots
  The block grants slots while fewer than the FTL grant limit are
  outstanding (16 at reset). Write data uses at most the write slot limit
  (16 at reset, never less than 2) while the limit is not lowered. One write
  slot is held in reserve for reads that cross a chunk boundary. A new chunk
  gets a slot while the write slots held plus one are below the write slot
  limit. A read that crosses into a Write's next chunk gets that slot while
  the write slots held are below the crossing limit. The crossing limit
  takes the write slot limit one cycle later whenever fewer write slots
  than that limit are held, and otherwise keeps its value, so the Writes
  under way drain after the limit is lowered. A SLOT_LIMITS or FW_SLOT_LIMIT
  write takes effect one cycle after its B can first be valid, and a slot
  released on ``ftl_nvme_release`` can be granted again from the second
  cycle after the release. While the crossing limit is
  above the write slot limit, the FTL grant limit is taken as lower by the
  difference, for grants and for SLOT_ALLOC, and grants the FTL already
  holds stay with it.
  Firmware's slots come out of the FTL's
  share: the FTL holds at most the FTL grant limit minus the larger of
  FW_SLOT_LIMIT and the number of slots firmware holds (12 at reset,
  because FW_SLOT_LIMIT resets to 4). A slot that
  firmware holds is never granted to the FTL or posted to it, and the FTL
  must not access it.

Abort
  During a controller reset the block raises ``nvme_ftl_abort_req``. The FTL
  stops posting and completing, forgets every command and slot it holds, and
  raises ``ftl_nvme_abort_ack``. The block lowers the request at the end of
  the reset and the FTL then lowers the acknowledge. While
  ``nvme_ftl_abort_req`` is high the FTL may withdraw its own offers and
  need not accept the block's, which the clear withdraws.

A completion status is the 15-bit NVMe status field (DNR, More, CRD, SCT,
SC). Every tag the block issued is completed exactly once by the FTL, except
across an abort.

BAR0 registers
--------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x00
     - CAP
     - RO, 64 bit
     - 0x0000_0020_1403_0FFF: MQES 4095, CQR 1, AMS weighted round robin
       with urgent class, TO 20 (10 s), DSTRD 0, NSSRS 0, CSS NVM command
       set, MPSMIN 0, MPSMAX 0
   * - 0x08
     - VS
     - RO
     - 0x0001_0400 (NVMe 1.4)
   * - 0x0C
     - INTMS
     - RW1S
     - interrupt mask set; kept for software, no effect with MSI-X
   * - 0x10
     - INTMC
     - RW1C
     - interrupt mask clear; reads the same mask as INTMS
   * - 0x14
     - CC
     - RW
     - EN [0], CSS [6:4], MPS [10:7], AMS [13:11], SHN [15:14],
       IOSQES [19:16], IOCQES [23:20]
   * - 0x1C
     - CSTS
     - RO
     - RDY [0], CFS [1], SHST [3:2], NSSRO [4] = 0, PP [5] = 0
   * - 0x20
     - NSSR
     - RO
     - reads zero, writes ignored (subsystem reset is not supported)
   * - 0x24
     - AQA
     - RW
     - ASQS [11:0], ACQS [27:16], entries minus one
   * - 0x28
     - ASQ
     - RW, 64 bit
     - admin SQ base, bits 11:0 read as zero
   * - 0x30
     - ACQ
     - RW, 64 bit
     - admin CQ base, bits 11:0 read as zero
   * - 0x1000 + 8y
     - SQyTDBL
     - WO
     - SQ y tail [15:0]; reads zero
   * - 0x1004 + 8y
     - CQyHDBL
     - WO
     - CQ y head [15:0]; reads zero
   * - 0x2000 + 16v
     - MSI-X entry v
     - RW
     - message address low, high, message data, vector control (mask [0])
   * - 0x3000
     - PBA
     - RO
     - pending bit v at bit v mod 32 of dword v / 32

CC, AQA, ASQ, ACQ and the INTMS mask reset to zero under ``rst_n`` and keep
their values through a controller reset. Every MSI-X entry resets to masked with zero
address and data.

The MSI-X table has NUM_IO_QUEUES + 1 entries. Entries and PBA bits beyond
it read as zero and ignore writes.

Setting CC.EN
  The controller checks CC: CSS 0, MPS 0, AMS 0 (round robin) or 1
  (weighted round robin with urgent class), IOSQES 6 and IOCQES 4. If CC is
  supported, the admin pair is loaded from AQA, ASQ and ACQ and CSTS.RDY is
  set. Otherwise CSTS.CFS is set and RDY stays clear.

  Only a CC write that changes CC.EN from 0 to 1 starts this. The
  controller is disabled after ``rst_n``, and from the cycle in which CSTS
  reads RDY 0 and CFS 0 at the end of a controller reset. A CC write that
  leaves CC.EN at 0 while the controller is disabled checks nothing and
  loads nothing, whatever its other fields. CSTS.RDY and CSTS.CFS keep their
  values, firmware gets no controller enabled event, and a doorbell is still
  ignored with an invalid doorbell register event. CC.SHN is taken as in any
  other state (see Enable, shutdown and reset).

  CSTS.CFS can already be set when CC.EN is set, by an MSI-X write error
  while the controller was disabled. The enable then loads the admin pair
  and sets RDY as usual, but nothing is admitted until a controller reset
  clears CFS.

Doorbells
  A doorbell write is checked against the queue it names. If the queue does
  not exist (an offset beyond the last queue included) or is not enabled, the write is ignored and firmware gets an
  invalid doorbell register event. If the value is larger than the queue's
  last index (size minus one), or a CQ head lies outside the entries the
  block has posted and the host has not yet consumed, the write is ignored
  and firmware gets an invalid doorbell value event. A tail equal to the
  current tail is legal and changes nothing.

  No event is lost. While firmware does not pop EVT_POP and the mailbox
  event FIFO is full, further invalid doorbell events wait in the block, and
  a doorbell write is held in the BAR0 slave until there is room. A doorbell
  write is held only while four or more invalid doorbell events wait in the
  block for the mailbox event FIFO.

  Because BAR0 writes are taken in order, invalid doorbells from one tenant
  while firmware is slow to pop events hold up the doorbells of every other
  tenant, and every later BAR0 write, until firmware pops. A PCIe bridge
  that keeps the PCIe ordering rules, under which a completion does not pass
  a posted write, can also hold the block's host read data (SQE fetches, PRP
  lists and Write data) behind the held write, so the commands of every
  tenant then wait as well. Firmware that keeps EVT_POP serviced avoids
  this.

Mailbox registers
-----------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Contents
   * - 0x000
     - MBX_VERSION
     - RO
     - 0x0001_0000
   * - 0x004
     - IRQ_STATUS
     - RO
     - [0] a forwarded tag is waiting, [1] an event is waiting
   * - 0x008
     - IRQ_ENABLE
     - RW
     - enables for the IRQ_STATUS bits; ``mbx_fw_irq`` is the OR of the
       enabled status bits
   * - 0x010
     - FWD_POP
     - RO, pops
     - [31] valid, [9:0] command tag of the oldest forwarded command
   * - 0x014
     - FWD_COUNT
     - RO
     - forwarded tags waiting in the mailbox's own queue of eight; further
       tags wait behind it inside the block
   * - 0x018
     - FW_HELD
     - RO
     - forwarded tags popped by firmware and not yet completed
   * - 0x020
     - EVT_POP
     - RO, pops
     - [31] valid, [27:24] kind, [23:0] data of the oldest event
   * - 0x024
     - EVT_COUNT
     - RO
     - events waiting
   * - 0x030
     - CPL_DW0
     - RW
     - DW0 of the next firmware completion
   * - 0x034
     - CPL_POST
     - WO
     - [9:0] tag, [30:16] status; posts a completion (see below)
   * - 0x040
     - CTRL_ACK
     - WO
     - [0] controller reset acknowledge, [1] shutdown acknowledge
   * - 0x050
     - Q_QID
     - RW
     - [7:0] queue identifier for Q_CMD and Q_INFLIGHT
   * - 0x054
     - Q_BASE_LO
     - RW
     - base address [31:12]; bits 11:0 read as zero
   * - 0x058
     - Q_BASE_HI
     - RW
     - base address [63:32]
   * - 0x05C
     - Q_SIZE
     - RW
     - [11:0] entries minus one
   * - 0x060
     - Q_ATTR
     - RW
     - [1:0] SQ priority (0 urgent, 1 high, 2 medium, 3 low), [2] CQ
       interrupts enabled, [15:8] CQ of an SQ, [21:16] group of an SQ,
       [31:24] interrupt vector of a CQ, below NUM_IO_QUEUES + 1
   * - 0x064
     - Q_CMD
     - WO
     - [1:0] operation (0 create, 1 delete, 2 stop, 3 start), [8] 1 for a
       CQ, 0 for an SQ; SLVERR for a refused SQ CREATE (see Queues)
   * - 0x068
     - Q_INFLIGHT
     - RO
     - commands in flight on SQ Q_QID, admitted but unfetched entries
       included
   * - 0x070
     - ARB_CFG
     - RW
     - [7:0] high, [15:8] medium, [23:16] low priority weight (0-based),
       [26:24] arbitration burst (2^AB, 7 means no limit)
   * - 0x080
     - GRP_SEL
     - RW
     - [5:0] group for the GRP_* writes
   * - 0x084 to 0x098
     - GRP_T_PEAK, GRP_TAU_PEAK, GRP_T_SUST, GRP_TAU_SUST, GRP_T_BYTE,
       GRP_TAU_BYTE
     - WO
     - regulator parameters of group GRP_SEL; reads zero
   * - 0x0A0
     - NS_SEL
     - RW
     - [3:0] namespace entry (NSID minus one)
   * - 0x0A4
     - NS_SIZE_LO
     - RW
     - namespace size in blocks [31:0] of entry NS_SEL
   * - 0x0A8
     - NS_SIZE_HI
     - RW
     - namespace size in blocks [47:32] of entry NS_SEL
   * - 0x0AC
     - NS_ATTR
     - RW
     - [0] active, [1] 4096-byte blocks (else 512) of entry NS_SEL
   * - 0x0B0
     - VEC_SEL
     - RW
     - [7:0] vector for VEC_COAL
   * - 0x0B4
     - VEC_COAL
     - WO
     - [7:0] aggregation threshold (0-based), [15:8] aggregation time in
       ticks, of vector VEC_SEL
   * - 0x0B8
     - INTR_TICK
     - RW
     - aggregation tick in cycles, 57,500 (100 us) at reset
   * - 0x0C0
     - SLOT_LIMITS
     - RW
     - [5:0] write slot limit, [13:8] FTL grant limit, 16 each at reset
   * - 0x0C4
     - FW_SLOT_LIMIT
     - RW
     - [5:0] most slots firmware may hold, 4 at reset
   * - 0x100
     - WIN_TAG
     - RW
     - [9:0] command tag shown in the window
   * - 0x140 + 4k
     - WIN_DATA k
     - RO
     - dword k (0 to 15) of the SQE of command WIN_TAG
   * - 0x180
     - SLOT_ALLOC
     - RO, allocates
     - [31] valid, [4:0] a slot now held by firmware
   * - 0x184
     - SLOT_FREE
     - WO
     - [4:0] slot to return to the pool; SLVERR if refused
   * - 0x188
     - SLOT_HELD
     - RO
     - bit s set while firmware holds slot s
   * - 0x18C
     - SLOT_ROW
     - RW
     - [4:0] slot and [13:8] row (0 to 63) shown in SLOT_DATA
   * - 0x190
     - TASK_XFER
     - RW
     - [20:0] transfer length of the command in bytes
   * - 0x194
     - TASK_OFFSET
     - RW
     - [20:0] byte offset of the task within the transfer
   * - 0x198
     - TASK_LEN
     - RW
     - [12:0] task length in bytes
   * - 0x19C
     - TASK_POST
     - WO
     - [9:0] command tag, [20:16] slot, [24] 1 device to host, 0 host to
       device; posts a task; SLVERR if refused
   * - 0x1A0
     - TASK_BUSY
     - RO
     - [3:0] tasks in flight
   * - 0x1C0 + 4k
     - SLOT_DATA k
     - RW
     - dword k (0 to 15) of row SLOT_ROW of the slot; SLVERR if refused

Undefined offsets read as zero, ignore writes and respond OKAY. Write-only
registers read as zero. Registers
that firmware sets (queue attributes, arbitration, groups, namespaces,
coalescing, tick, slot limits, SLOT_ROW and the TASK_* fields) reset to zero
under ``rst_n``, except INTR_TICK, SLOT_LIMITS and FW_SLOT_LIMIT, and keep
their values through a controller reset.

Queues
  Firmware creates an I/O queue by writing Q_QID, Q_BASE_LO, Q_BASE_HI,
  Q_SIZE and Q_ATTR, then Q_CMD. The write response of Q_CMD comes after the
  change has reached every unit. A CQ must exist before an SQ names it. To
  delete an SQ, firmware writes stop, polls Q_INFLIGHT until it reads zero,
  then writes delete. Stop blocks further admission, so no command of the
  queue can start between the poll and the delete. The write response of a
  stop comes only once no admission of that SQ is left in the admission
  pipeline, so the first poll already counts every admitted entry. At most
  eight I/O SQs can be urgent. An urgent CREATE while eight I/O SQs are
  urgent, the named SQ included, makes a high priority SQ.

  Every admin and urgent SQ holds back eight command tags of its own, and
  the other SQs share the rest. The commands in flight never exceed
  ``NUM_CMD_TAGS``. The tag count also stays exact when firmware gets the
  order above wrong:

  - A DELETE of an SQ with commands in flight removes it at once. No entry
    is admitted after the cycle in which the DELETE reaches the queue
    arbitration, and an admission output in that cycle goes ahead. The
    commands admitted up to then complete on their CQ as usual, and each
    returns its tag to the shared tags when it completes. The own tags
    that the SQ does not use return at the DELETE.
  - A CREATE of an SQ that is idle replaces it, as a DELETE followed by a
    CREATE would. The new base, size, priority, group and CQ apply, the
    pointers and Q_INFLIGHT start at zero, the old own tags return and the
    new SQ holds eight if it is urgent.
  - A CREATE of an SQ that is not idle is refused. The Q_CMD write is
    answered SLVERR and nothing changes in any unit.
  - A DELETE of an SQ that is not enabled changes nothing.

  An SQ is idle when it is not enabled, or enabled and stopped, and its
  Q_INFLIGHT reads zero. An enabled SQ that is not stopped is never idle,
  whatever its count, because it can be admitted in any cycle. A stopped
  or deleted SQ gets no new admission, so its count can only fall, and
  a Q_INFLIGHT read of zero stays true. A CREATE of a stopped or deleted
  SQ is therefore taken whenever a Q_INFLIGHT read of that SQ answered
  before the Q_CMD write began has read zero. Without such a read, a
  release in the last few cycles before the Q_CMD write may not be seen,
  and the CREATE is refused. Firmware then writes Q_CMD again. A refused
  CREATE is answered as late as an accepted one.

  A queue command written while the controller is not ready (CSTS.RDY
  clear, or a controller reset under way) is dropped and answered OKAY,
  refused or not. A queue command taken in the four cycles before CSTS.RDY
  first reads 1 is applied once the controller is ready. Firmware learns of it from the reset event and creates
  its queues again after the next enable.

  A CQ gets no such check. A DELETE or CREATE of a CQ with completions
  still owed to it forgets the room reserved for them, and those
  completions can then overwrite entries the host has not consumed.
  Firmware must therefore delete or create a CQ only when every SQ that
  names it is idle.

Firmware completions
  Firmware completes a forwarded command by writing CPL_DW0 and then
  CPL_POST with the tag and the 15-bit status. The write response is OKAY
  if the completion was taken and SLVERR if it was refused, in which case
  firmware posts it again later. A post is refused when the admin CQ is
  full, and when a data task of the same tag is in flight. A completion
  posted during a controller reset is never written, and firmware does not
  post it again. From the cycle the reset starts until the admin SQ is
  loaded at the next enable, a post is answered OKAY at once and is not
  passed on. A post passed on before the reset started and still waiting at
  the clear is answered OKAY at the clear. The refusal for a task in flight
  is made when the write is taken, as at any other time. Completions for
  I/O queues are never refused, because admission reserved their CQ entry.
  A firmware completion carries no data. For a command with data it is
  posted after the done events of the command's tasks (`Firmware data`_).

Events
  Events queue in order of arrival. Event data depends on the kind:

  .. list-table::
     :header-rows: 1

     * - Kind
       - Event
       - Data
     * - 1
       - invalid doorbell value
       - [7:0] qid, [8] 1 for a CQ head doorbell
     * - 2
       - invalid doorbell register
       - [7:0] qid, [8] 1 for a CQ head doorbell
     * - 3
       - controller fatal status
       - [1:0] cause: 0 SQE fetch read error, 1 CQE write error, 2 MSI-X
         write error, 3 unsupported CC
     * - 4
       - late data write error
       - [23:16] SQ id, [15:0] CID
     * - 5
       - firmware data task done
       - [9:0] command tag, [14:10] slot, [15] 1 device to host, [17:16]
         result: 0 done, 1 data transfer error, 2 invalid PRP offset,
         3 discarded by a controller reset
     * - 6
       - controller reset requested
       - none
     * - 7
       - shutdown requested
       - [0] 1 for abrupt shutdown
     * - 8
       - controller enabled
       - none

Firmware data
~~~~~~~~~~~~~

Firmware moves the data of a forwarded command through staging slots of
its own. It allocates a slot, fills or reads it through the slot window,
and posts data tasks that move a slot's contents to or from host memory at
the command's PRPs. A task ends with a task done event (kind 5). Firmware
posts the command's completion only after the done events of all its
tasks, and the CQE then follows the data.

Slots
  The FW_SLOT_LIMIT slots are reserved out of the FTL grant limit, so the
  limit must be below the FTL grant limit, and the FTL grant limit plus the
  write slot limit must not exceed NUM_SLOTS. The reset values of the three
  limits (16, 16 and 4) are for NUM_SLOTS 32 and stay the same at other
  sizes, so with fewer slots firmware sets SLOT_LIMITS and FW_SLOT_LIMIT
  before the FTL is started. FW_SLOT_LIMIT resets to 4, so
  firmware has slots for admin data commands (such as Identify) from reset,
  even when the FTL takes every grant it is offered before firmware runs and
  returns none. Firmware that needs more raises the limit, and the extra
  slots come free as the FTL returns grants.

  A read of SLOT_ALLOC takes a slot from the staging pool and returns it
  with bit 31 set. It returns zero, and takes nothing, when firmware
  already holds FW_SLOT_LIMIT slots, when the FTL holds more grants than
  the FTL grant limit minus FW_SLOT_LIMIT, or when no slot is free in that
  cycle. With the limits set as above a slot is always free for firmware
  below its limit, so SLOT_ALLOC reads zero below the limit only after
  FW_SLOT_LIMIT was raised while the FTL held more grants than its new
  share, until the FTL has returned them. Firmware then reads again later.
  The read never waits for a slot. SLOT_FREE returns a slot. It answers SLVERR, and
  changes nothing, when firmware does not hold the slot or a task on it is
  in flight. Lowering FW_SLOT_LIMIT below the number held takes no slot
  back.

Slot window
  SLOT_ROW selects a slot and a row. A read of SLOT_DATA k reads dword k of
  that row from the staging buffer, and a write of SLOT_DATA k writes that
  dword alone, whatever the write strobes. Each access is one media access
  of the buffer. A write is answered after the buffer has accepted it, and
  a read after its data has returned, so a read issued after a write's B
  response sees the written value. While a write waits, a read whose AR is
  accepted in or after the cycle in which the later of that write's AW and
  W was accepted returns the new value, and one accepted earlier returns the
  old value. An access
  answers SLVERR, reads as zero and makes no media access when firmware
  does not hold the selected slot or a task on it is in flight. Slot
  contents are not cleared between uses.

Tasks
  Firmware writes TASK_XFER, TASK_OFFSET and TASK_LEN, then TASK_POST with
  the command tag, the slot and the direction. A device-to-host task moves
  bytes 0 to TASK_LEN - 1 of the slot to transfer bytes TASK_OFFSET to
  TASK_OFFSET + TASK_LEN - 1 of the command. A host-to-device task moves
  them the other way. The host addresses come from PRP1 and PRP2 of the
  command's SQE and from its PRP lists, by the rules of `Command
  processing`_, with TASK_XFER as the transfer length. The block reads PRP1
  and PRP2 from the command table itself. A task is split at 512-byte host
  address boundaries exactly as a chunk of a fast-path command at the same
  offset would be. Device-to-host writes carry the AWID of the command's
  CQ, the vector number modulo 16, as the data writes of a fast-path Read
  do.

  A task that is taken first has the PRP list entries of its pages
  fetched, and moves data only once they are present. A task whose entries
  must be read from the host waits for up to three list reads in a row,
  each one host round trip, by itself. Fast-path commands and other tasks
  go on meanwhile, and TASK_POST is answered without waiting. At most two
  tasks hold list entries at a time, and the others wait their turn. A
  list read that fails ends the task with result 1, as for a data read.

  Host-to-device tasks share the Write path with fast-path Writes. The
  path gives turns of one 4 KB chunk, round robin over 65 members: the 64
  regulator groups, each with its Writes in arrival order, and firmware,
  whose member comes after group 63 and serves one task per turn in the
  order the tasks were taken. A turn given up for lack of a staging slot
  counts as a turn. The turn of a task that finds no other task waiting
  comes after at most one turn of each group with Writes waiting, besides
  the turn in progress, and each task waiting ahead of it adds at most one
  turn per group. While firmware has a task waiting, a round has one turn
  for each busy group and one for firmware. A task's reads then wait for
  free read tags like those of any Write.

  The block keeps the PRP list position of the last eight commands that
  had tasks. A task whose tag, TASK_XFER and offset continue one of them
  (same tag and TASK_XFER, offset above that of the previous task)
  goes on from that position, and its list entries may already be
  present, because every lookup fetches the next two windows of its list
  ahead. They may also have been replaced by other commands' windows
  while the task was not yet posted. Any other task reloads the command's
  PRP state. A completion post
  for the tag, unless it is refused because a task of the tag is in
  flight, forgets the position.

  A task is refused with SLVERR, and nothing is started and no event is
  sent, when any of these holds:

  - TASK_LEN is zero, above 4096 or not a multiple of 4
  - TASK_OFFSET is not a multiple of 4096
  - TASK_OFFSET + TASK_LEN is above TASK_XFER, or TASK_XFER is above
    1 MB (100000h)
  - firmware does not hold the slot, or a task on the slot is in flight
  - a task of the same command tag is in flight
  - eight tasks are in flight

  A task that is taken answers OKAY. The tag must be that of a forwarded
  command that firmware has popped and not yet completed. The block does
  not check this, and a task on any other tag moves data at that tag's
  PRPs. A task with PRP1 not dword aligned, with PRP2 not page aligned when
  PRP1's offset plus TASK_XFER needs exactly two pages, or with PRP2 not
  qword aligned when it points to a list, moves no data and ends at once
  with result 2.

Task done
  A device-to-host task is done when the write request of its last data
  write has been accepted and the B responses of all its data writes have
  returned. Waiting for the B responses lets the event report write
  errors. A host-to-device task is done when
  the last R beat of its reads has been written into the slot. The done
  event is then sent. Its slot
  stays with firmware. TASK_BUSY counts the tasks taken and not yet
  reported by a done event.

  The result is 1 when a data write or read of the task returned SLVERR or
  DECERR, or when a PRP list read for it failed, and 2 when a PRP list entry
  it used has a nonzero offset. The first error decides. A PRP error moves
  no data. After a read error the slot holds undefined data at the bytes of
  that read. Either way the task ends and its command is not held up.
  Firmware chooses the completion status, normally Data Transfer Error
  (04h) for result 1 and Invalid PRP Offset (13h) for result 2.

  The order of done events between tasks is free.

Command processing
------------------

The host writes SQEs and rings the SQ tail doorbell. The block admits up to
eight entries of a queue at a time, fetches them in one read, checks each
SQE, and either issues it to the FTL, completes it directly with an error,
or forwards it to firmware.

The fast path takes Read (02h), Write (01h) and Flush (00h) on an I/O queue
with FUSE 0. Everything else, including every admin command, other opcodes
and fused commands, is forwarded to firmware as its tag. Firmware reads the
SQE through the mailbox window and completes it with CPL_POST.

Fast-path commands are checked in this order, and the first failing check
gives the status (status code type 0, DNR set):

.. list-table:: Fast-path checks
   :header-rows: 1

   * - Order
     - Condition
     - Status
   * - 1
     - PSDT not zero
     - Invalid Field in Command (02h)
   * - 2
     - NSID not an active namespace; Flush also accepts FFFFFFFFh
     - Invalid Namespace or Format (0Bh)
   * - 3
     - Read or Write with SLBA + NLB + 1 beyond the namespace size
     - LBA Out of Range (80h)
   * - 4
     - Read or Write transfer larger than 1 MB
     - Invalid Field in Command (02h)
   * - 5
     - PRP1 not dword aligned; PRP2 with a nonzero offset when the transfer
       needs exactly two pages; PRP2 not qword aligned when it points to a
       list
     - Invalid PRP Offset (13h)

A command keeps the transfer length and the range check that its parse
found. NS_* writes apply to commands parsed after them.

Errors found while data moves complete the command with the first error
that occurred. Data Transfer Error (04h) and Invalid PRP Offset (13h) are
given here with DNR clear:

.. list-table:: Data errors
   :header-rows: 1

   * - Event
     - Status or outcome
   * - host data read error (SLVERR, DECERR) on a Write
     - Data Transfer Error (04h); later chunks go to the FTL flagged and
       unread
   * - host data write error on a Read, before the CQE is built
     - Data Transfer Error (04h)
   * - host data write error on a Read, after the CQE is built
     - late data write error event to firmware
   * - PRP list read error
     - Data Transfer Error (04h)
   * - PRP list entry with a nonzero offset
     - Invalid PRP Offset (13h)
   * - FTL completion with an error status
     - that status
   * - SQE fetch read error
     - CSTS.CFS set, admission stops, fatal event; the entries of that read
       are not executed
   * - CQE or MSI-X write error
     - CSTS.CFS set, fatal event

PRP1 is the first page, with its offset. PRP2 is the second page when the
transfer needs two pages, and otherwise points to a PRP list. The list may
start anywhere in its page at a qword boundary. The last entry of each list
page points to the next list page while more than one entry remains.

Completion entries
~~~~~~~~~~~~~~~~~~

A CQE is written to CQ base + 16 × tail, and the tail then advances. The
phase tag starts at 1 and inverts each time the tail wraps. The CQE carries
DW0 (firmware's value, zero on the fast path), SQHD, the SQ identifier, the
CID, the phase tag and the status. SQHD is the SQ head after the block
finished with the last SQE it fetched from that queue, so it is at least
one past the completed entry's own index. The status is taken when the CQE
is built.

A command's tag is freed when the B response of its CQE arrives.

Admission and arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~

An SQ is eligible when it is enabled and not stopped, the controller is
ready, it has entries the block has not admitted, fewer than eight of its
admitted entries are still unfetched, its CQ has room, command tags are
available to its class, and its group's regulators conform. CQ room is the
CQ's free entries minus the completions already owed to it, so a completion
never waits for a full CQ. The admin SQ ignores CQ room, which is why
firmware completions to the admin CQ can be refused.

With CC.AMS 0 every SQ, the admin SQ included, shares one round robin. With
CC.AMS 1 the admin SQ goes first, urgent SQs next, and the high, medium and
low classes share by their weights, counted in commands. One admission
covers at most 2^AB entries and never more than eight. A fetch read
carries every entry of the SQ admitted since its previous read, up to
eight, so it can be larger than one admission of 2^AB entries.

Each enabled admin or urgent SQ holds one fetch tag and eight command tags
of its own, so a busy block never delays them for lack of tags.

Rate regulators
~~~~~~~~~~~~~~~

Every I/O SQ belongs to a group. A group has a peak and a sustained GCRA on
commands and a GCRA on bytes, in the virtual scheduling form of
"Verkehrslastregelung in ATM-Netzen", section 6.2.3.2. A command arriving
at time t conforms to GCRA(T, tau) when t is not earlier than TAT - tau, and
then TAT becomes max(TAT, t) + T. Increments and limits are written in
clock cycles with 8 fraction bits. A zero increment turns that GCRA off, and
all parameters are zero at reset.

A queue whose group does not conform is deferred, never dropped. The
sustained pair admits bursts of at most MBS = 1 + floor(tau_s / (T_s - T_p))
commands at the peak rate (section 6.1 of the same text), and in any window
of w cycles at most 1 + (w + tau) / T commands per GCRA.

Admissions fall on whole cycles. With a zero limit a backlogged group is
therefore admitted every ceil(T) cycles, and a limit of at least one cycle
gives the rate 1/T.

The byte GCRA counts transfer length in 512-byte units and is charged when
the SQE has been parsed: TAT_b becomes max(TAT_b, t) + units × T_b, so idle
time is never credited. Until its charge arrives, an admitted command counts
as a 1 MB transfer in the byte test. Commands without data count as zero.

The lead of a TAT over the counter is bounded at L = 2^38 cycles. An update
that would take a TAT past t + L sets it to t + L, so a group's debt beyond
L is not kept. Only the byte GCRA can reach the bound, because a command
TAT moves only with admissions that conform. The byte test still counts
every uncharged command in full, so a group whose uncharged commands alone
reach past t + L stays deferred until their charges arrive. Every TAT
therefore stays within half the range of the 40-bit counter, and no
compare wraps.

A GRP_* write applies to conformance tests made after it. Each GCRA keeps
its TAT across the write, also while its increment is zero, so a group
first serves the debt it built up under the old contract.

Interrupts
~~~~~~~~~~

Each CQ with interrupts enabled signals its vector. A message covers every
CQE of its vector whose AW came before the message's AW, also when the
message is written from the PBA bit. Such a CQE is not counted and does not
start the timer. With coalescing off (threshold 0 and time 0) the message is
written right behind the CQE, and the AW of the message covering a CQE
follows that CQE's AW by at most 4 cycles. Otherwise it is written when
threshold + 1 CQEs have been counted or when the aggregation time has passed
since the first unsignalled CQE. A time of 0 has passed at once, so every
CQE is signalled right behind it whatever the threshold. Vector 0 is never
coalesced. A message for a masked vector sets its PBA bit instead, and
unmasking a vector whose PBA bit is set writes the message and clears the
bit.

Enable, shutdown and reset
--------------------------

Clearing CC.EN starts the controller reset, and firmware gets a reset event.
Admission stops and no new read or write is started, for firmware's tasks as
for fast-path commands. Write data owed to
accepted writes is sent, and every outstanding read and write response is
received and dropped. The block raises the FTL abort request and waits for
the FTL's acknowledge and for firmware's reset acknowledge (CTRL_ACK[0]).
Then every queue, tag, counter and pending completion is cleared, and
CSTS.RDY and CSTS.CFS clear. Entries that were admitted but never fetched
hold command tags until this point, so the tag pools are whole again only
after the clear. CC, AQA, ASQ, ACQ, the mailbox settings, the
regulator parameters and the MSI-X table and PBA keep their values, so the
host can set CC.EN again without rewriting AQA, ASQ or ACQ. Setting CC.EN
while the reset is still running takes effect once it has finished.

From the cycle the reset event is raised, no task done event is sent and
no new task starts. A task posted during the reset is checked and taken as
usual but moves no data. At the clear every slot firmware holds returns to
the pool, and SLOT_HELD reads zero. Each task not reported
before the reset started then gets a done event with result 3, one per
cycle after the clear. Such a task may have moved part of its data,
except one that was still waiting for its list entries, which has moved
none. A done
event offered just before the reset can still enter the event FIFO after the
reset event, so firmware pops EVT_POP until its valid bit is clear before it
writes CTRL_ACK[0], or the clear empties the FIFO under it.

The slot window keeps working during the reset. An access to a slot that
firmware holds is made until the clear, and refused after it. An access
that the buffer has not accepted by the end of the clear cycle is refused
too (SLVERR, and a read returns zero), and is never made. A SLOT_ALLOC read
whose AR is accepted two cycles before the clear returns zero, because the
slot it would take is returned by the clear. A task taken
during the reset does not hold its slot against window accesses or
SLOT_FREE.

A shutdown does not stop tasks. They run and report done as usual, and
firmware acknowledges the shutdown once the tasks of the commands it
completes are done.

A CC write after which CC.SHN is not 00b starts a shutdown, unless one is
already in force. The shutdown stops admission, sets CSTS.SHST to 01b and
sends firmware the shutdown event, marked abrupt for 10b. The reserved
value 11b is taken as a normal shutdown. CC.SHN is read after the byte
strobes of the write are merged, so a write to the low byte of CC alone
starts a shutdown when CC.SHN still holds 01b. SHST becomes 10b when no
fast-path command is in flight, every write has its response, and firmware
has acknowledged (CTRL_ACK[1]). Firmware's acknowledge covers the commands
it holds, and an outstanding Asynchronous Event Request may stay.

A shutdown stays in force, through SHST 10b, until a CC write sets CC.EN
while the controller is disabled, which returns SHST to 00b. A shutdown that
is already in force when CC.EN is cleared also ends at the clear of that
controller reset. One started during the reset, by the CC write that clears
CC.EN or by a later one, is not ended by the clear. It reaches SHST 10b as
above, whether firmware's shutdown acknowledge comes before or after its
reset acknowledge and the clear, and keeps it after the clear. An enable
written during the reset takes effect at the clear and does not end such a
shutdown, so the controller becomes ready with the shutdown in force and
admits nothing, as after a CC write that sets CC.EN and CC.SHN together
while the controller is disabled.

The event of a shutdown started during a controller reset is sent to
firmware only after the clear, because the clear empties the mailbox event
FIFO. It comes ahead of the enabled event of an enable that takes effect at
the clear. The event of a shutdown that ends at the clear is sent at once,
as in any other state. It can reach firmware after the clear, or be emptied
by the clear if firmware has not popped it by then. CTRL_ACK[1] counts for
the shutdown in force when it arrives and is ignored while none is. An
acknowledge written during a reset before firmware has seen the event of a
shutdown started in that reset therefore counts for that shutdown.

A CC.SHN write while a shutdown is in force changes nothing and sends no
event, so an abrupt shutdown written after a normal one is not reported.
While the controller is disabled, a CC write that sets CC.EN ends the
shutdown in force and starts none, whatever its CC.SHN.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - SQ tail doorbell in the cycle an admission is made on that SQ
     - the admission uses the old tail; the new tail is seen one cycle
       later; no entry is lost or admitted twice
   * - CQ head doorbell and a CQE on the same CQ in one cycle
     - the head check uses the tail before that CQE; both take effect
   * - CQ head doorbell and an admission reserving room on the same CQ
     - both take effect; room is never negative
   * - FTL completion and data-done of one tag in one cycle
     - one CQE
   * - an FTL error completion of a Write accepted while a post of that
       command is valid
     - the post stays valid until the FTL takes it, and no later post of
       that command is offered
   * - two completions to one CQ in back-to-back cycles
     - consecutive entries in the order they left the completion pipeline
   * - firmware completion and a fast-path completion to one CQ
     - the order between them is free
   * - a table write unmasking a vector and a message decision for it
     - exactly one message is written
   * - a VEC_COAL write and a CQE of the vector it names, a few cycles apart
     - the order is free, and the CQE is counted and signalled under
       either the old or the new settings
   * - byte charge and admission for one group in one cycle
     - both are applied, one after the other
   * - a doorbell after CC.EN is set and before CSTS.RDY
     - a doorbell that takes effect earlier than two cycles before
       CSTS.RDY first reads 1 is ignored with an invalid doorbell register
       event. One that takes effect in those two cycles is checked after the
       admin SQ has been created and rings it. With the CC write taking
       effect in cycle 0 and RDY reading 1 from cycle 4, SQ 0 tail doorbells
       taking effect in cycle 2 or 3 ring the admin SQ, while a CSTS read in
       those cycles returns 0. A write whose AW and W arrive together and is
       not held takes effect in the cycle of its W handshake.
   * - invalid doorbells while the mailbox event FIFO is full, and a later
       doorbell of any queue
     - the later doorbell waits behind the held write and takes effect in
       order once firmware pops events; no event is lost
   * - a BAR0 or mailbox access in the first cycle after ``rst_n``
     - not accepted in that cycle (ready is low); it is accepted later and
       sees reset values
   * - a BAR0 access in the cycle after CC.EN changes
     - accepted; CSTS reads the state before the sequence has progressed
   * - a CC write that starts a shutdown during a controller reset
     - with the write taking effect in cycle t and the clear in cycle C
       (the cycle in which the end of the drain has cleared CSTS.RDY and
       CSTS.CFS, so after a reset from ready the first cycle in which CSTS
       reads RDY 0), a shutdown started with t at most C - 1 stays in force after the clear, and its
       event reaches the mailbox after C, ahead of any enabled event. SHST reaches 10b once firmware
       has acknowledged and nothing is in flight, with the shutdown
       acknowledge before or after the reset acknowledge. If a shutdown is
       already in force when CC.EN is cleared, a write with t at most C - 1
       changes nothing, and that shutdown ends at the clear. SHST then reads
       00b from C + 1, and an acknowledge from C on is ignored. From C on
       the write is taken as while disabled
   * - firmware's stop and an admission of the same SQ in one cycle
     - the admission goes ahead and is counted in Q_INFLIGHT
   * - a queue command and the CC write that sets CC.EN
     - a queue command taken in the four cycles before CSTS.RDY first
       reads 1 is applied once the controller is ready, and one taken
       earlier is dropped and answered OKAY
   * - firmware's DELETE of an SQ and an admission of it in one cycle
     - the admission output in that cycle goes ahead, its commands
       complete and return their tags; no admission is made later
   * - firmware's CREATE of an SQ that is enabled and not stopped, and an
       admission of it in any cycle
     - the CREATE is refused with SLVERR and the admission goes ahead
   * - firmware's CREATE of a stopped or deleted SQ and the release of its
       last command in flight
     - the CREATE is taken if a Q_INFLIGHT read answered before the Q_CMD
       write began saw the release, and may be refused otherwise
   * - a tag release of an urgent or admin SQ and its DELETE in one cycle
     - the tag is returned with the own tags not in use
   * - an urgent CREATE while fewer than eight shared tags are free
     - the new SQ waits for releases until the tags it holds back are free;
       admin and other urgent SQs keep their own tags, and the commands in
       flight never exceed ``NUM_CMD_TAGS``
   * - a slot window access and an FTL media request in one cycle
     - the FTL's request is made first, unless the window access has
       already waited through 8 FTL accesses; one access per cycle, so the
       two never mix within a dword, and a read returns the row as it was
       when that read was accepted
   * - an FTL write and a data path read of the same row (a Read chunk
       filled and posted), or a data path write and an FTL read (a Write
       chunk landed and posted), accepted in adjacent cycles
     - the access accepted first is made first; a read accepted a cycle
       after a write returns the new data, and a read accepted a cycle
       before it the old data
   * - a slot window access and an FTL access to the same row
     - cannot happen in correct use, because the FTL never holds a
       firmware slot; the buffer does not check slot ownership on the media
       port, and the two accesses are made one after the other in the
       order above
   * - SLOT_ALLOC and a data mover or FTL grant allocation in one cycle
     - firmware's allocation goes first and the FTL grant waits a cycle;
       the data mover is served in the same cycle, and SLOT_ALLOC takes a
       slot only if a second one is free
   * - a completion post for a command whose task is still in flight
     - refused with SLVERR; firmware posts it again after the done event
   * - TASK_POST and a fast-path dispatch in one cycle
     - the dispatch goes first and the task starts a cycle later
   * - a host-to-device task and fast-path Writes of any groups waiting
       for the Write path at once
     - turns go round robin over the groups and firmware, firmware after
       group 63; with no other task waiting, the task's turn comes after at
       most one turn of each group with Writes waiting, besides the turn in
       progress
   * - a controller reset and a TASK_POST write
     - the task is taken if it passes its checks and is discarded with
       result 3 after the clear
