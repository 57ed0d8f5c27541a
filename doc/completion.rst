Completion
==========

``okn_cpl`` turns finished commands into completion queue entries. It joins
the FTL's completion with the data mover's data-done for each command tag,
keeps the first error a command meets, writes the CQE through the write
port, tells the interrupt unit, and frees the tag when the CQE's B response
comes back. ``okn_cpl_cq`` inside it holds the CQ state and builds the
writes.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``parse_cpl_ctx_valid``, ``parse_cpl_ctx``
     - in
     - ``cpl_dispatch_t``
     - context of a tag, before any completion of it, no ready
   * - ``ftl_nvme_cpl_*``
     - in
     - ``ftl_cpl_t``
     - FTL completion, valid/ready
   * - ``dm_cpl_done_valid``, ``dm_cpl_done``
     - in
     - ``tag_status_t``
     - data-done with the data mover's status, no ready
   * - ``parse_cpl_err_*``
     - in
     - ``tag_status_t``
     - direct error completion, valid/ready
   * - ``mbx_cpl_fw_*``
     - in
     - ``fw_cpl_t``
     - firmware completion, valid/ready
   * - ``cpl_mbx_fw_result_valid``, ``cpl_mbx_fw_refused``
     - out
     - logic
     - one result per firmware completion, in order
   * - ``cpl_dm_cancel_valid``, ``cpl_dm_cancel``
     - out
     - ``cmd_tag_t``
     - FTL error before data-done, no ready
   * - ``cpl_wr_req_*``, ``cpl_wr_beat_*``
     - out
     - ``wr_req_t``, ``wr_beat_t``
     - CQE write, valid/ready
   * - ``wr_cpl_data_rsp_*``, ``wr_cpl_cqe_rsp_*``
     - in
     - ``wr_rsp_t``
     - B of data writes and of CQEs, no ready
   * - ``cpl_intr_cqe_valid``, ``cpl_intr_cqe_vector``
     - out
     - ``vec_t``
     - CQE AW accepted on a CQ with interrupts enabled
   * - ``cpl_all_release_valid``, ``cpl_all_release``
     - out
     - ``tag_release_t``
     - tag freed on its CQE's B
   * - ``cpl_mbx_event_*``
     - out
     - ``fw_event_t``
     - late data-write error events, valid/ready
   * - ``cpl_arb_cq_tail``
     - out
     - ``qptr_t`` per CQ
     - tail after the last accepted CQE AW
   * - ``cpl_ctrl_fatal``
     - out
     - logic
     - one-cycle pulse per CQE B with SLVERR or DECERR

Pipeline
--------

A completion passes these stages. The cycle numbers count from the FTL
completion handshake.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - 0
     - input
     - one of FTL, firmware or parse completion is accepted (FTL first),
       join bits of the arriving tags read ahead
   * - 1
     - join
     - join bits and first-error source updated, entry chosen, context and
       status RAMs read
   * - 2
     - status
     - status picked from the carried value or a status RAM, built bit set,
       CQ size and allocation tail read
   * - 3
     - slot
     - CQ slot taken and tail written back, full check, firmware refusal,
       SQHD sampled, CQ setup RAM read
   * - 4
     - address low
     - base + tail × 16, low 32 bits and carry
   * - 5
     - address high
     - upper bits plus carry, CQE into the output queue
   * - 6
     - output
     - AW offered to the write port, which copies it
   * - 7
     - take
     - AW taken by the write port
   * - 8
     - port
     - AW valid on the host port

The stated limit is 10 cycles. We measure 8 (``top_lat_cpl``).

Timing
~~~~~~

The unit synthesized alone at release sizes with the area script and timed
at the slow corner before placement meets the 1739 ps clock with 147 ps of
slack (``ABC_AREA=1 syn/run_flow.sh unit okn_cpl``). The worst path runs
from the join FIFO's output pointer through the entry tag into the
read-ahead of the built bit. None of the five worst paths passes through
the size and tail RAMs of the CQ state. Before placement the entry tag nets, which drive
the address pins of 24 RAM macros, exceed the maximum slew, and we leave
them to the buffering done during placement.

Join
~~~~

Each tag has in flops an FTL-done bit, a data-done bit, a two-bit
first-error source (none, FTL, data mover, data-write B), a built bit and a
late-reported bit. The context write at dispatch clears them and sets
data-done from ``data_done_preset``. All events are registered once and
applied in the join stage, so an FTL completion and data-done of one tag in
the same cycle see each other there and produce exactly one entry.

The join bits are read one cycle ahead, in the input stage. An arriving FTL
completion reads its tag's data-done bit, a data-done reads the FTL-done
bit, and a data-write B reads the built and late-reported bits. Each read
also takes in the write that the join stage makes to the same tag in that
cycle, so the registered bit equals the flop as the join stage sees it. The
tags of an FTL completion and a data-done that arrive together are compared
there as well. This keeps the 1024-way read and the tag compare off the path
from the join decision to the RAM addresses and the built bits. A context write never meets a completion event
of its own tag in one cycle, and the checker asserts this because the
read-ahead does not merge the context write.

An FTL completion closes the join when data-done is already set or arrives
in the same cycle, and enters the pipeline at once. Data-done closes it when
FTL-done is set. Direct errors and firmware completions are complete on
arrival. Data-done joins have no ready, so when the entry slot is taken
they wait in a tag FIFO of ``NUM_CMD_TAGS`` entries, which cannot overflow
because a tag is in it at most once.

Nothing enters the pipeline unless the output queue (8 entries) has room for
it and everything ahead of it. The FTL input is ready only with room for
two, because one completion may already be in the join stage. A CQE that
is sent or dropped leaves the count one cycle late, so for that cycle the
count is high by one and can only hold an entry back.

The firmware and parse inputs each have a one-entry holding register, and
each is ready while its register is empty, whatever the other sources
offer. A completion goes straight on to the input stage when no FTL
completion arrives and there is room for two, and otherwise waits in its
register. The firmware input goes ahead of the parse input, as before. A
completion taken in the cycle of ``ctrl_all_clear`` is dropped, like one in
the input stage.

Status
~~~~~~

The first non-success status wins. The FTL and data mover statuses are kept
in two tag-indexed RAMs, and only the source of the first error is kept in
flops. Same-cycle arrivals rank FTL, then data mover, then data-write B.
Each tag tests its own source bits when an error arrives, so no 1024-way
read sits in front of the write. Statuses that arrive in the cycle a command enters the pipeline travel with
it instead of through the RAM. A data-write B with SLVERR or DECERR gives
Data Transfer Error (04h, SCT 0).

The status is sampled when the command enters the pipeline. The built bit
is written one cycle later from the registered tag, and the read-ahead of a
data-write B counts a command in either of those two cycles as built. A
data-write B error after the sampling point is a late error. The
first one per command reads ``{sqid, cid}`` from a copy of the context RAM
and queues an ``EVT_LATE_ERROR`` event with data ``{sqid[23:16],
cid[15:0]}``. The late FIFO has ``NUM_CMD_TAGS`` entries. It cannot fill
unless the mailbox leaves events untaken while more than that many commands
complete with late errors.

An FTL completion with an error status before data-done is set sends
``cpl_dm_cancel`` one cycle later.

CQ state
~~~~~~~~

Per CQ, flops hold the enable, a fresh bit and the committed tail. Three
RAMs of ``NUM_QUEUES`` entries hold the rest.

.. list-table::
   :header-rows: 1

   * - RAM
     - Contents
     - Written
     - Read
   * - size
     - queue size
     - CREATE
     - status stage
   * - tail
     - allocation tail and phase
     - slot stage, when it takes a slot
     - status stage
   * - setup
     - base page, vector, interrupt enable
     - CREATE
     - slot stage, for the address stage

CQ CREATE on the queue configuration broadcast writes the size and setup
RAMs, sets the enable and the fresh bit and clears the committed tail.
DELETE clears the enable. A fresh CQ counts as tail 0 and phase 1 whatever
its tail RAM holds, and the slot stage clears the fresh bit when it takes a
slot on that CQ, so CREATE never writes the tail RAM. When CREATE and a
slot meet on one CQ in one cycle, CREATE wins and the fresh bit stays set.

The status stage reads size and tail at the CQ that the context RAM returns
(``okn_cpl_cq`` takes it as ``join_cq_early_cqid``), one cycle before the
slot stage uses them. The slot stage takes the tail in this order:

- the fresh bit of the CQ, as it stands in the slot stage: tail 0, phase 1
- the CQE one ahead took a slot on the same CQ: its next tail and phase,
  from a register loaded in the cycle of the read
- otherwise the tail RAM

Only the CQE one ahead can write between the read and the use, because the
slot stage takes at most one CQE per cycle. The size is taken from a
register in the same way when CREATE writes the CQ's size in the cycle of
the read. A CREATE in the cycle the CQE is in the slot stage is not seen by
that CQE.

The slot stage takes the slot and writes the next tail and phase back to
the tail RAM. The phase flips when the tail wraps. The committed tail
(``cpl_arb_cq_tail``) advances only when the write port accepts the CQE AW,
so the arbiter never counts a slot as used before its write is on its way.

The full check is (tail + 1) mod (size + 1) == head, against
``arb_cpl_cq_head``. Admission reserved room for every I/O completion, so on
I/O CQs it is an assertion. A firmware completion is refused when it goes
to the admin CQ and that CQ is full, or to a CQ that is not enabled. A
refused completion changes nothing and is dropped from the pipeline.
Firmware gets ``cpl_mbx_fw_result_valid`` one cycle after the slot stage for
every firmware completion, refused or not.

CQE write
~~~~~~~~~

The CQE is ``nvme_cqe_t`` with DW0 from firmware (0 otherwise), SQHD from
``parse_cpl_sq_head`` in the slot stage, SQID, CID, phase and status. It is
written as one 32-byte beat with the CQE in the half chosen by address
bit 4 and 16 strobe bits, length 0, AWID = vector mod 16 and the command tag
as the write tag.

While quiesce is high no CQE AW is newly offered. One already offered stays
valid until the port takes it. The beat follows through a two-entry queue
whose head is a register of its own, and an AW is offered only when that
queue has room, so an offered AW never waits on its own beat.

In the cycle the AW is accepted the committed tail advances. When the CQ's
interrupt enable is set, ``cpl_intr_cqe_valid`` carries the vector in the
next cycle, from a register, so neither quiesce nor the AW ready reaches
``okn_intr``.

Release
~~~~~~~

A CQE's B reads the tag's SQ from a third copy of the context and presents
``cpl_all_release`` one cycle later. A CQE B with SLVERR or DECERR also
pulses ``cpl_ctrl_fatal`` unless it is marked discard. Discarded data-write
B responses are ignored.

Controller reset
----------------

``ctrl_all_clear`` returns the join bits, the pipeline, both FIFOs, the CQ
enables and the committed tails to reset and sets every fresh bit, so every
CQ starts again from tail 0 and phase 1. RAM contents are left as they are.
The context, status, size and setup RAMs are never read before a new
dispatch or CREATE writes them, and the tail RAM is not used while the
fresh bit is set. Firmware has acknowledged the reset before the clear and posts no
completion during it, so no firmware result is owed at that point. A late
error event not yet taken by the mailbox is dropped.

Verification
------------

``dv/unit/cpl`` runs the unit behind ``okn_axi_wr_mux`` with a host memory
model that places each CQE by its address, a host that consumes every CQ
by phase and moves the head, and a model that predicts each command's
status from the cycle each event was driven. It runs as ``cpl`` (9 queues,
64 tags) and ``cpl_full`` (129 queues, 1024 tags) with
``make -f dv/unit/cpl/run.mk run``.

Directed parts:

- latency: data-done, then the FTL completion on an idle CQ, eight times
- status priority: data mover error before FTL error, FTL error first with
  the cancel, data-write B error before both halves, FTL and data mover
  errors in one cycle, and a late B error after the CQE
- sampling point: a data-write B error from one cycle before to three cycles
  after the FTL completion that closes the join, with a second error right
  behind the one at one cycle after
- back-to-back completions on a five-entry CQ across several wraps
- admin CQ full: the host stops reading CQ0 and firmware completions past
  its room are refused and retried
- CQ 4 created again, over cleared host memory, while a Flush on it is in
  the join stage or in the cycle of its size and tail read, six times with
  changing sizes
- quiesce holding new CQEs back, then clear, a recreated CQ and one more
  completion in slot 0
- ``rst_n`` with six completions in the pipeline and their CQE responses
  held back, then eight completions filling the recreated CQ from slot 0

The random part runs Reads with the two halves in either order or one
cycle, Flushes, direct errors and firmware completions on nine CQs of sizes
2 to 4096, one of them crossing a 4 GB address boundary, with write-port
backpressure, B delays and injected CQE write errors. The host checks every
CQE's CID, SQID, status, DW0, phase and that SQHD lies within the values
the SQ head had while the command was in flight. It also checks that no
CQE overwrites an entry the host has not consumed and that every tag is
released only after its CQE's B. The bound checker keeps the size, tail and
phase of every CQ in flops and compares them with what the slot stage uses.

.. list-table:: Measured (seed 11)
   :header-rows: 1

   * - Test
     - FTL completion to CQE AW
     - Commands
     - Refused
     - Late events
     - Same-cycle joins
   * - cpl
     - 7 cycles
     - 2241
     - 157
     - 94
     - 225
   * - cpl_full
     - 7 cycles
     - 2168
     - 159
     - 95
     - 222

``cpl`` also passes at seeds 1 to 5.