Registers, controller sequences and mailbox
===========================================

Three units face software. ``okn_bar_regs`` is the BAR0 slave with the NVMe
controller registers and the doorbell array. ``okn_ctrl_fsm`` runs the enable,
shutdown and controller reset sequences, owns CSTS and sends the queue
configuration broadcast. ``okn_fw_mailbox`` is the firmware slave with the
forwarded tags, completion posts, events and every setting that admin
commands change. The register maps themselves are in the interface
specification (BAR0 registers, Mailbox registers) and are not repeated here.
The offsets, fields and event kinds are also in the C header
``sw/okn_regs.h``.

BAR0 slave
----------

We take one write per cycle. One AW and one W are each held in a register
of their own, and each ready is high while its register is empty, so
neither ready depends on an input. A write takes effect in the cycle where
its AW and its W are both present, held or arriving, and is decoded in that
cycle. This gives the doorbell path its fixed latency:

- AW and W taken together in cycle 0, ``bar_arb_db_valid`` with
  ``{is_cq, qid, value}`` in cycle 1.
- ``bar_ctrl_cc_write`` pulses in cycle 1 of a CC write, with the new value
  already on ``bar_ctrl_cc``.

A doorbell write takes effect only in a cycle where ``arb_bar_db_ready``
from ``okn_queue_arb`` is high. That flop is low only while the queue
arbitration has no room left for the invalid doorbell events its doorbells
may raise, so events are never dropped. A write that cannot take effect
stays in the two registers, which drops both readies from the next cycle,
so every later write waits behind it. The readies rise in the cycle after
it takes effect. The next write then takes effect no later than it would
with readies that follow the hold in the same cycle, because its W can only
arrive once the held W has been taken.

Every BAR0 write answers OKAY, so the slave keeps only a count of the B
responses owed (up to three) instead of a response queue. Writes stop while
three are owed.

Byte strobes are honoured on INTMS, INTMC, CC, AQA, ASQ and ACQ. Reserved
CC and AQA bits and the low twelve bits of ASQ and ACQ are never stored, so
they read as zero. Doorbells take ``wdata[15:0]`` whatever the strobes. The
doorbell index is address bits 11:3, which reaches 511, while ``qid_t`` is
eight bits. Indices above 255 are sent as qid 255, which is never a queue,
so ``okn_queue_arb`` answers them with an invalid doorbell register event
rather than ringing an aliased queue. Elaboration fails if ``NUM_QUEUES``
would make qid 255 real.

Reads are served one at a time. Register reads answer in the cycle after AR.
The read select uses address bits 5:2 alone, and a read above the register
block is blanked at the output by a flop set with the read data.
Reads of 0x2000 to 0x3FFF go to ``okn_intr`` and wait for
``intr_bar_rdata_valid``.

MSI-X table and PBA accesses share one request register towards
``okn_intr``, with writes ahead of a waiting read. A table write is answered
once it sits in that register, before ``okn_intr`` takes it. A later read of
the table follows it through the same register, so the host still reads
what it wrote.

Controller sequences
--------------------

``okn_ctrl_fsm`` follows CC through ``bar_ctrl_cc_write`` and keeps its own
copy of CC.EN to see edges.

.. list-table:: States
   :header-rows: 1

   * - State
     - CSTS.RDY
     - Outputs
     - Left when
   * - DISABLED
     - 0
     - none
     - CC.EN rises
   * - LOAD_CQ
     - 0
     - CREATE of CQ0 into the broadcast register
     - next cycle
   * - LOAD_SQ
     - 0
     - CREATE of SQ0 into the broadcast register
     - next cycle
   * - READY
     - 1
     - ``ctrl_all_run`` unless CFS or a shutdown
     - CC.EN falls
   * - FAILED
     - 0
     - CFS set
     - CC.EN falls
   * - DRAIN
     - as before
     - ``ctrl_all_quiesce``, ``nvme_ftl_abort_req``
     - both ports idle and both acknowledges seen
   * - CLEAR
     - 0
     - ``ctrl_all_clear`` for one cycle
     - next cycle, to LOAD_CQ, FAILED or DISABLED

Enable checks CC in the cycle of the write (CSS 0, MPS 0, AMS 0 or 1,
IOSQES 6, IOCQES 4). A good CC sends the admin CQ and then the admin SQ on
two back-to-back broadcasts and sets CSTS.RDY in the cycle of the second.
The CQ takes its base from ACQ and its size from AQA.ACQS, with vector 0 and
interrupts enabled. The SQ takes ASQ and AQA.ASQS, with CQ 0, group 0 and
priority field 0. A bad CC goes to FAILED, sets CFS and sends a fatal event
with cause 3. ``ctrl_arb_wrr`` is latched from CC.AMS when an enable starts.

Clearing CC.EN moves any enabled state to DRAIN and sends the reset event.
The drain ends in the cycle after all of these hold together:

- ``rd_ctrl_idle`` and ``wr_ctrl_idle``.
- ``ftl_nvme_abort_ack``, which only counts once it has been seen low after
  the previous drain or ``rst_n``. The FTL lowers it some time after the
  request falls, so an acknowledge left over from a quick earlier reset
  cannot end a new drain.
- A ``mbx_ctrl_reset_ack`` pulse seen during this drain. It is kept in a
  flop, and pulses outside DRAIN are ignored.

RDY and CFS keep their values through the drain and fall together as it
ends, so a host that waits for RDY to clear sees the reset finished and CFS
already clear. CLEAR then pulses ``ctrl_all_clear`` and clears SHST, unless
the shutdown was started during this reset (see below). If CC.EN
is set by then, the enable check runs on the CC value of that cycle and the
admin pair is loaded right after the clear, never in the same cycle.

Fatal pulses (fetch read, CQE write, MSI-X write) set CFS and drop
``ctrl_all_run`` in any state. Shutdown is tracked beside the states,
because CC.SHN can be written at any time. A CC write with SHN not zero
while no shutdown is running sets SHST to 01b, drops run and sends the
shutdown event. SHST becomes 10b once a shutdown acknowledge has been seen,
``wr_ctrl_idle`` holds and ``arb_ctrl_inflight`` equals
``mbx_ctrl_fw_held``. A shutdown stays in force until an enable from
DISABLED, and one that is in force when CC.EN is cleared also ends at the
next CLEAR. A flop marks a shutdown requested in DRAIN or by the write that
moves the controller to DRAIN. The mark is kept through DRAIN and dropped
after CLEAR, and a marked shutdown survives CLEAR. The event of a marked
shutdown is not offered to the unit's event FIFO while the mark is set,
because ``ctrl_all_clear`` empties the mailbox event FIFO, and the event of a
shutdown that outlives the clear must reach firmware. The event of an
unmarked shutdown is offered at once.

``bar_ctrl_cc_write`` comes one cycle after the CC write takes effect in
``okn_bar_regs``, and CLEAR is the cycle C of the interface specification.
A write seen in CLEAR has therefore taken effect in C - 1 and counts as
written during the reset. A write that sets CC.EN there starts the enable
check in CLEAR but leaves a marked shutdown in force, and one seen in the
following DISABLED cycle is an enable from DISABLED.

Queue commands from the mailbox go out on the same broadcast register. They
wait while the admin pair is loaded, are forwarded in READY and are taken
and dropped in every other state, so firmware is never stuck on a disabled
controller.

A CREATE of an SQ is checked in READY before it is forwarded. The queue
arbitration answers ``arb_ctrl_stat_busy`` for the SQ on
``mbx_arb_stat_qid``, which the mailbox drives from Q_QID like the qid of
``mbx_ctrl_qcfg``. The bit is high when that SQ is enabled and not stopped,
or has commands in flight, and it reflects the queue state of the cycle
before. A CREATE of an SQ with the bit high is taken from the mailbox but
not broadcast, so no unit sees it, and ``ctrl_mbx_qcfg_refused`` is set
from the cycle after the handshake until the next one.

Because the bit is a cycle old, a broadcast in the handshake cycle or the
cycle before would be missed. ``ctrl_mbx_qcfg_ready`` is therefore low in
LOAD_CQ, LOAD_SQ and the two cycles after a broadcast. Only the admin SQ
load can be affected, because firmware commands are one at a time and
answered after the broadcast has settled.

.. list-table:: Queue command in READY
   :header-rows: 1

   * - Command
     - ``arb_ctrl_stat_busy``
     - Broadcast
     - ``ctrl_mbx_qcfg_refused``
   * - CREATE of an SQ
     - 0
     - yes
     - 0
   * - CREATE of an SQ
     - 1
     - no
     - 1
   * - any other
     - any
     - yes
     - 0

Events wait in one pending bit per kind and enter a 4-entry FIFO one per
cycle. Pending kinds go in the fixed order fatal (by cause), reset,
shutdown, enabled, which only matters when several are raised in one cycle
or the FIFO is full. A kind raised again while still pending is sent once.

Firmware mailbox
----------------

The mailbox serves one write and one read at a time. Firmware accesses are
rare next to the host's, and this keeps the slow answers simple. The read
address is registered at AR and decoded in the next cycle, so a register
read has R valid two cycles after AR and reads follow each other every
third cycle. The decode and the register read mux then start from a flop
instead of the AR input.

``okn_fw_mailbox`` holds the forwarded-tag FIFO, FW_HELD, the status
read-back and the interrupt, and places these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``okn_mbx_write``
     - AW, W and B, the write states, completion posts and queue commands
   * - ``okn_mbx_read``
     - AR and R, the read states and the SQE window port
   * - ``okn_mbx_config``
     - settings, namespace table, configuration pulses and their read-back
   * - ``okn_mbx_slot_window``
     - the staging buffer request of SLOT_DATA accesses
   * - ``okn_fw_task``
     - firmware slot bits and the data task engine
   * - ``okn_event_fifo``
     - the event FIFO

The register indices are in the package ``okn_mbx_pkg``.

.. list-table:: Accesses that wait
   :header-rows: 1

   * - Access
     - Answer
   * - CPL_POST write
     - ``mbx_cpl_fw`` is held until ``okn_cpl`` takes it, and B waits for
       ``cpl_mbx_fw_result_valid``. SLVERR when refused.
   * - Q_CMD write
     - ``mbx_ctrl_qcfg`` is held until ``okn_ctrl_fsm`` takes it, and B
       comes four cycles after the handshake. By then the broadcast has
       reached ``okn_queue_arb`` and every pick of a stopped SQ still in its
       pipeline has been counted, so the first Q_INFLIGHT poll sees it.
       B is SLVERR if ``ctrl_mbx_qcfg_refused`` is high in its last
       cycle of the four.
   * - Q_INFLIGHT read
     - one wait cycle for ``okn_queue_arb`` to answer for Q_QID
   * - WIN_DATA read
     - ``mbx_parse_win_valid`` two cycles after AR, data two cycles later

Forwarded tags are pulled from parse into an 8-entry FIFO. Parse keeps its
own queue for every tag, so a full FIFO never blocks the read channel, and
FWD_COUNT reports only the tags held here. Firmware must pop FWD_POP until
its valid bit is clear rather than trust FWD_COUNT for the total. A pop
increments FW_HELD. An accepted completion post decrements it, and a refused
one leaves it, because firmware still owns the tag.

Events from ``okn_queue_arb``, ``okn_ctrl_fsm``, ``okn_cpl`` and the task
engine each enter a one-entry register of their own, and from there a
32-entry FIFO in a two-port RAM, one per cycle. A source is ready while its
register is empty or is emptied in that cycle, so no ready depends on any
source's valid, and an event reaches the FIFO one cycle after its
handshake. A register that was passed over in the previous cycle goes ahead
of newly loaded ones, and round robin settles ties. Events that arrive in
different cycles while the FIFO has room therefore keep their order of
arrival, and events of one cycle take the round robin order. A full FIFO
stalls each source once its register is full, so nothing is lost, but the
order between sources that waited on a full FIFO is then the round robin
order. EVT_COUNT counts the FIFO alone, and the clear empties the registers
with it.

``mbx_fw_irq`` is registered from IRQ_STATUS and IRQ_ENABLE. Status bit 0
follows a tag at the FIFO head and bit 1 an event at the FIFO head.

GRP_* writes, VEC_COAL writes and CTRL_ACK bits become one-cycle pulses.
The namespace table and every other setting sit in flops. A write slot
limit below 2 is stored as 2.

Slots, window and tasks
~~~~~~~~~~~~~~~~~~~~~~~

The data tasks sit in ``okn_fw_task`` and the slot window in
``okn_mbx_slot_window``. Their waits are:

.. list-table::
   :header-rows: 1

   * - Access
     - Answer
   * - SLOT_ALLOC read
     - one cycle of ``mbx_buf_fw_alloc_valid``; the data is the slot if
       ``buf_mbx_fw_alloc_ready`` was high, else zero
   * - SLOT_FREE write
     - checked against the held and task bits in the cycle the write is
       decoded, then ``mbx_buf_fw_free_valid`` for one cycle
   * - SLOT_DATA read or write
     - ``mbx_buf_win_req_valid`` until the buffer takes it, then three
       cycles for read data
   * - TASK_POST write
     - B after ``okn_fw_task`` answers, about ten cycles

The read and write channels share the media request through one request
register, which holds the access stable until the buffer takes it. The
channel that asks first is loaded first, and the write when both ask in one
cycle. The task engine shares the SQE window port to
``okn_parse`` with WIN_DATA reads. A WIN_DATA read has the port in the cycle
after its decode, and the engine sends a dword request only in a cycle the read
channel leaves free. A two-stage shift of owner bits routes each answer,
which comes back two cycles after its request.

``mbx_parse_win_tag`` drives the read address of all 64 command-table
macros, so it comes straight from a flop (``table_tag_q``) with no mux or
hold loop behind it. The flop is loaded every cycle with the tag of the next
cycle's request, which is the next value of WIN_TAG when a WIN_DATA read is
decoded and the next tag of the posting task otherwise. Its value differs
from the WIN_TAG register, so synthesis keeps both flops. The buffer tree on
the net to the macros is left to placement.

``okn_fw_task`` keeps the firmware slot bits and the task table in flops:

- ``slot_held_q`` (one bit per slot), set by a SLOT_ALLOC that was served
  and cleared by an accepted SLOT_FREE or ``ctrl_all_clear``.
- Eight task entries, each with busy, discard, state (PREP, WAIT, READY,
  RUN), tag, slot, direction, done, result, a 4-bit count of data writes
  without their B response, and the task's ``fw_task_t`` for the two
  dispatch registers. A task of at most 4096 bytes has at most nine writes.
- Eight list positions, each a tag, its TASK_XFER and the chunk of its last
  task, one per tag, replaced round robin. A CPL_POST write that is not
  refused for a task in flight, or ``ctrl_all_clear``, forgets the
  position of its tag.
- ``cq_awid_q``, the low four bits of each CQ's vector, written from the
  queue broadcast when a CQ is created, and a RAM of one AWID per tag
  written from ``parse_cpl_ctx`` at every dispatch.

A post runs through these steps, one per cycle unless it waits:

#. CHECK registers TASK_OFFSET + TASK_LEN, the length and offset tests,
   whether a live entry holds the tag or the slot, a free entry, the held
   bit of the slot and a matching list position. Entries waiting to report
   a discard are not live. The AWID RAM is read at the tag.
#. DECIDE compares the sum with TASK_XFER and 1 MB. A refusal answers
   SLVERR here.
#. SQE sends four requests (dwords 6 to 9) through the window port, and
   WAIT collects PRP1 and PRP2.
#. PRP computes PRP1 offset plus TASK_XFER and tests PRP1[1:0].
#. ALIGN tests PRP2 against the one-page and list cases.
#. ENTER writes the entry in state PREP and the list position, and the
   post is answered OKAY. A bad PRP writes the entry done with result 2,
   and ``ctrl_all_quiesce`` writes it discarded.

The prep register then offers a PREP entry to ``okn_prp``, and the
dispatch register a READY entry to the data mover, each taking the next
live entry in its state after the one it loaded last. Each moves its entry
on at the handshake (to WAIT and RUN), and ``prp_mbx_window_valid`` moves
the live WAIT entry of its tag to READY. Neither register loads while
``ctrl_all_quiesce`` is high, and ``ctrl_all_clear`` drops both, with both
valids low in its cycle.

A CPL_POST whose tag is held by a live entry is answered SLVERR without
reaching ``okn_cpl``.

Each cycle the engine applies to the table, all together:

- ``dm_mbx_task_done``, matched by tag among live RUN entries, sets done and
  the result from the status (Data Transfer Error 1, Invalid PRP Offset 2).
- A data write request accepted on the data mover's port
  (``dm_mbx_aw_valid``) adds one to the count of the entry with its tag.
- A data B response (``wr_mbx_data_rsp``) subtracts one. SLVERR or DECERR
  sets result 1 unless a result is already set. Both in one cycle leave the
  count unchanged.

An entry is ready when it is done and its count is zero. While the event
register is empty and ``ctrl_all_quiesce`` is low, the lowest ready entry
is loaded into it, so the order between tasks is free. The event is offered to the event FIFO as a fourth
source, and the entry is freed in the cycle the FIFO takes it.
``ctrl_all_clear`` empties the event register, sets done, discard and
result 3 in every busy entry, zeroes their counts and clears every held
bit. Those entries then leave one per cycle once quiesce is low. A post
that sees quiesce high in any of its steps writes its entry already
discarded, so a post that meets the clear halfway still reports once.

``ctrl_all_clear`` empties the forwarded tag FIFO and the event FIFO and
zeroes FW_HELD. Every register that firmware writes keeps its value. A
completion post still offered or waiting for its result when the clear
comes is answered OKAY, because ``okn_cpl`` drops it, a handshake in the
clear cycle included. A flag set by ``ctrl_all_quiesce`` and cleared when
the broadcast loads the admin SQ keeps later posts away from ``okn_cpl``
until the next enable, so a post written between the clear and that load
cannot reach a new admin CQ. A Q_CMD in the clear cycle is answered OKAY
and not offered. The clear also empties the slot window request register,
and the SLOT_DATA access it held is answered SLVERR.

Verification
------------

The testbenches in ``dv/unit/front`` drive each unit alone through
AXI4-Lite master tasks with random valid and ready timing, AW and W in
either order, and random BREADY and RREADY. Expected values come from
register models written from the interface specification. Bound checkers
(``okn_bar_regs_chk``, ``okn_ctrl_fsm_chk``, ``okn_fw_mailbox_chk``) hold
every valid/ready port stable, the slot window request and the task
dispatch included, keep the doorbell one cycle behind its W,
keep clear a single pulse after a drain and keep run, quiesce and RDY
consistent.

.. list-table:: Unit tests
   :header-rows: 1

   * - Test
     - Covers
   * - ``bar_regs``
     - reset values, CAP and VS, 3000 random accesses against the model
       (registers, strobes, undefined offsets, doorbells, MSI-X table and
       PBA with a random-latency stub), doorbell qid 255 saturation, 64
       back-to-back doorbell writes one per cycle, each valid one cycle after
       its W, a doorbell W held while ``arb_bar_db_ready`` is low with a read
       served beside it, random doorbell ready during the random accesses,
       AW and W as separate streams with random gaps, overlapped
       reads and writes through the shared MSI-X request register, outputs
       during ``rst_n``, and ``rst_n`` alone
   * - ``ctrl_fsm``
     - good and bad CC (each field), admin load contents and order, all 24
       orders of the drain conditions with idle glitches, re-enable during
       the drain, a stale FTL acknowledge (after a drain and across
       ``rst_n``), stale firmware acknowledge, each
       fatal cause alone and together, normal and abrupt shutdown in all
       orders of its conditions, queue commands while disabled, enabled and
       during the admin load, SQ CREATEs refused on the busy bit, a CREATE
       of the admin SQ waiting behind its load and refused, events under backpressure and against a
       stopped mailbox (FIFO full, kinds held in pending bits), outputs during
       ``rst_n``, ``rst_n`` inside a drain, CC.SHN written around the clear
       and during a controller reset (with the CC.EN clear or in the drain,
       acknowledged before the reset acknowledge or after the clear, with an
       enable in the drain and a second reset), its event only after the
       clear and ahead of the enabled event, and a shutdown in force when
       CC.EN is cleared, with its event sent or still pending behind a full
       FIFO
   * - ``fw_mailbox``
     - reset values, 350 random setting writes with read-back and output
       checks, ignored writes, forwarded tag order and FW_HELD, completion
       posts with OKAY and SLVERR, queue commands and Q_INFLIGHT, refused
       CREATEs answered SLVERR, group and
       vector pulses, CTRL_ACK, window reads, events from three sources with
       a full FIFO, spaced events in arrival order, a waiting source ahead
       of a newer one, IRQ_STATUS and the interrupt, pops overlapped with
       completion posts, controller clear, slot allocation to the limit and
       frees, slot window reads and writes against a buffer model with
       refusals and a read waiting beside a write, every TASK_POST refusal,
       PRP alignment faults, task AWIDs from the queue broadcast, done
       events held for B responses, write and read errors, eight tasks in
       flight, list positions, a completion refused while its task runs,
       task SQE reads beside WIN_DATA reads, tasks across a controller
       reset, completion posts waiting at the clear, taken in the clear
       cycle and written during the reset, window accesses waiting at the
       clear, ``rst_n`` alone

Run them with ``make -f dv/unit/front/run.mk run``. Each prints
``TEST PASS <name>`` or ``TEST FAIL <name>``. The suite runs on fixed seeds
(21, 22 and 23), and all three tests also pass on seeds 1 to 40.
