Parse and dispatch
==================

``okn_parse`` takes every SQE that ``okn_sqe_fetch`` delivers, in the cycle
it is delivered, and never stalls. It writes the SQE whole into the command
table, classifies it, runs the fast-path checks and dispatches the command
by its tag: to the FTL, to firmware or to a direct error completion. Those
three destinations and the data mover's Write queue are queues of command
tags of depth ``NUM_CMD_TAGS``. A tag is in at most one of them, so none can
fill, and nothing downstream can hold up the read channel.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``ctrl_all_clear``
     - in
     - logic
     - end of the controller reset drain
   * - ``ctrl_all_qcfg_valid``, ``ctrl_all_qcfg``
     - in
     - ``queue_cfg_t``
     - SQ size, CQ number and group, CQ vector
   * - ``mbx_parse_ns``
     - in
     - ``ns_entry_t`` x ``NUM_NAMESPACES``
     - namespace table
   * - ``fetch_parse_sqe_valid``, ``fetch_parse_sqe``
     - in
     - ``fetched_sqe_t``
     - one SQE per cycle at most, no ready
   * - ``parse_fetch_done_valid``, ``parse_fetch_done``
     - out
     - ``fetch_tag_t``
     - the SQE with ``last`` set is finished
   * - ``parse_cpl_sq_head``
     - out
     - ``qptr_t`` x ``NUM_QUEUES``
     - SQ head of every queue
   * - ``parse_arb_charge_valid``, ``parse_arb_charge``
     - out
     - ``charge_t``
     - byte charge of every SQE on an I/O queue
   * - ``mbx_parse_win_*``, ``parse_mbx_win_*``
     - in, out
     - tag, dword index, 32-bit data
     - mailbox window onto the command table
   * - ``parse_cpl_ctx_valid``, ``parse_cpl_ctx``
     - out
     - ``cpl_dispatch_t``
     - completion context, no ready
   * - ``parse_all_xfer_valid``, ``parse_all_xfer``
     - out
     - ``xfer_dispatch_t``
     - transfer context of a Read or Write, no ready
   * - ``nvme_ftl_cmd_*``
     - out
     - ``ftl_cmd_t``
     - FTL command channel, valid/ready
   * - ``parse_mbx_fwd_*``
     - out
     - ``cmd_tag_t``
     - forwarded commands, valid/ready
   * - ``parse_cpl_err_*``
     - out
     - ``tag_status_t``
     - direct error completions, valid/ready
   * - ``parse_dm_write_*``
     - out
     - ``cmd_tag_t``
     - Writes for the data mover, valid/ready

Pipeline
--------

The SQE is written into the command table (1024 x 512 bits) in the cycle it
arrives, at its command tag. Only the fields the checks and the contexts
need travel down the pipeline.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - input
     - command table write, opcode and queue decode, NSID range
   * - 1
     - namespace lookup, SLBA[31:0] + NLB, NLB + 1, MDTS test, SQ size, CQ
       number and group
   * - 2
     - SLBA[63:32] + carry, low-half compare with the namespace size, last
       byte offset for the PRP page count, transfer length and 512-byte
       units, CQ vector, next SQ head
   * - 3
     - high-half compare, PRP offset tests, status by priority
   * - 4
     - contexts, charge, done and SQ head registered, pushes into the queues

The LBA test is SLBA + NLB >= size, which is the same as SLBA + NLB + 1 >
size. It is carried out over 65 bits in two 32-bit halves, so no stage holds
more than one 32-bit add or compare and an SLBA near 2^64 cannot wrap. The
MDTS test compares NLB with a constant for each block size. The page count
comes from ``prp1[11:0] + length - 1``, where ``length - 1`` is NLB with nine
or twelve ones appended, so no subtract is needed.

Classification and checks
-------------------------

Read, Write and Flush with FUSE 0 on an I/O queue take the fast path. The
admin queue, every other opcode and fused commands are forwarded, which
includes PSDT not zero on an opcode outside the fast path. Fast-path
commands are checked in the order and with the status codes given in the
fast-path checks table of the interface specification (Command processing).
Flush is checked for PSDT and namespace only. Error completions are queued
as the tag and a 2-bit code and turned into the status on the way out, with
status code type 0 and DNR set.

Dispatch
--------

Stage 4 registers every output of one SQE together:

- ``parse_cpl_ctx`` for every SQE that is not dropped, with
  ``data_done_preset`` clear only for a Read or Write that passed.
- ``parse_all_xfer`` for a passing Read or Write, with the direction, the
  length in bytes, PRP1, PRP2, the AWID (the CQ's vector modulo 16) and the
  group.
- A push into exactly one of the FTL, forward and error queues, and for a
  passing Write also into the data mover queue.

The contexts are valid in the cycle the tag enters a queue, so every
consumer holds the context before the tag can reach it.

The FTL queue keeps a registered output stage in front of its RAM FIFO and
writes straight into that stage when the FIFO is empty, so an idle Read
reaches ``nvme_ftl_cmd_valid`` one cycle after dispatch. The RAM write enable
is formed as the complement of that bypass, so ``ftl_nvme_cmd_ready`` passes
two gates before it. Alone at release sizes (``syn/run_flow.sh unit
okn_parse``) the path from ``ftl_nvme_cmd_ready`` to the RAM macro meets the
port budget by 13.0 ps.

SQ head, fetch done and charge
------------------------------

Every SQE, dropped or not, moves its queue's head to ``sq_index + 1``
modulo the queue size and, when ``last`` is set, reports its fetch tag on
``parse_fetch_done``. Every SQE on an I/O queue gives one charge. The units
are the transfer length in 512-byte units for a Read or Write that passed,
and zero otherwise. Dropped entries are charged zero so that a byte-limited
queue is not left waiting for a charge that would never come.

Entries with ``error`` or ``discard`` set are dropped. They are not written
into the command table and have no context and no queue entry.

Mailbox window
--------------

A window request (tag and dword index) reads the command table row, and the
dword is returned on ``parse_mbx_win_data`` with ``parse_mbx_win_valid``
exactly two cycles later. The read port serves nothing else, so the window
never waits.

Reset
-----

``ctrl_all_clear`` empties the pipeline and the four queues and returns the
SQ heads and the queue settings to zero. The command table contents are not
relied on afterwards, because a tag is written before it is dispatched.

Verification
------------

The unit testbench in ``dv/unit/fetch_parse`` runs parse behind
``okn_sqe_fetch``. A reference classification written from the interface
specification predicts the outcome, status, contexts, charge and FTL
descriptor of every SQE. A directed table covers each check, the boundaries
of the LBA, MDTS and PRP tests and the priority between them. Random traffic
adds forwards of admin, other and fused commands, random consumer
backpressure, mailbox window reads of every forwarded SQE, fetch read errors
and a controller reset under traffic. The checker module ``okn_parse_chk``
asserts the valid/ready rules of the four queues, that no queue push finds
its queue full, and that every tag leaves a queue only after its context.

.. list-table:: Measured, including one cycle for the read mux register
   :header-rows: 1

   * - Path
     - Limit
     - Measured
   * - last SQE beat at the R port to ``nvme_ftl_cmd_valid``, PRP1-only Read
     - 12 cycles
     - 8 cycles

Timing
------

We synthesized ``okn_parse`` alone at release sizes with the stock ASAP7 flow
(RAMs mapped to macros) and timed the netlist before placement at the slow
corner with the project constraints. It has about 50,000 cells and a worst
register-to-register slack of 434 ps at 1739 ps. Placement and routing
were not run for the unit alone, so wire delay is not in this figure.
