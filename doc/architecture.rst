Architecture
============

Oakham-NVMe is split into units that each own their state and talk over
valid/ready channels of packed structs from ``okn_pkg``. ``okn_top`` only
wires them together, synchronizes the reset and closes every top-level port
in the first cycle after reset. The unit notes in this folder describe each
unit. This note shows how they fit together.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Owns
   * - Registers and doorbells
     - ``okn_bar_regs``
     - BAR0 slave, CC, AQA, ASQ, ACQ, doorbell decode
   * - Controller sequences
     - ``okn_ctrl_fsm``
     - enable, shutdown, the controller reset drain, CSTS, the queue
       configuration broadcast
   * - Firmware mailbox
     - ``okn_fw_mailbox``
     - forwarded tags, firmware completions, events, every setting firmware
       writes
   * - Queue state and arbitration
     - ``okn_queue_arb``
     - SQ tails, CQ heads, admitted counts, CQ room, tag pools, the pick
   * - Rate regulators
     - ``okn_regulator``, ``okn_gcra``
     - group state, verdict and allowance flops, the time base
   * - SQE fetch
     - ``okn_sqe_fetch``
     - fetch pointers, fetch tags, half-SQE pairing, the command tag free list
   * - Parse and dispatch
     - ``okn_parse``
     - command table, checks, SQ heads, tag queues to the FTL, firmware and
       completion
   * - PRP engine
     - ``okn_prp``
     - per-command list cursor, window cache and prefetch
   * - Data mover
     - ``okn_data_mover``
     - chunk tasks in both directions, read tags, write scheduler
   * - Staging buffer
     - ``okn_stage_buf``
     - 16 lane RAMs, host and media ports, slot pool
   * - Completion
     - ``okn_cpl``
     - the data-done join, CQ tails and phases, CQE writes, tag release
   * - Interrupts
     - ``okn_intr``
     - MSI-X table, PBA, aggregation, message writes
   * - Host memory port
     - ``okn_axi_rd_mux``, ``okn_axi_wr_mux``
     - AR priority and R routing, AW order, W steering, write records

Every dynamic pointer has one writer. Settings reach the units through one
broadcast of queue configuration from ``okn_ctrl_fsm`` and through static
registers in the mailbox, so no unit reads another unit's RAM.

Main path
---------

A PRP1-only Read takes this path, with the cycles measured at the top level
(``make test``):

.. list-table::
   :header-rows: 1

   * - Step
     - Units
     - Cycles
   * - doorbell W accepted to the admission
     - ``okn_bar_regs`` (decode 1), ``okn_queue_arb`` (tail, eligibility,
       two-stage pick)
     - 5
   * - admission to the SQE read on the AR channel
     - ``okn_sqe_fetch`` (list, base and address), ``okn_axi_rd_mux``
     - 3
   * - last SQE beat to the FTL command
     - ``okn_sqe_fetch`` (pairing), ``okn_parse`` (four check stages,
       command table and queue)
     - 7
   * - FTL completion to the CQE AW
     - ``okn_cpl`` (join, context, CQ state, address), ``okn_axi_wr_mux``
     - 8
   * - CQE AW to the MSI-X AW
     - ``okn_intr``, ``okn_axi_wr_mux``
     - 3

Between the FTL command and its completion the FTL fills granted slots
through the media port and posts them. ``okn_data_mover`` asks ``okn_prp``
for the page addresses, reads each slot through the host port of the
buffer and writes it to the host in bursts split at 512-byte boundaries.
It reports data-done to ``okn_cpl`` once the last data AW is accepted.

Ordering
--------

The write port is the ordering point. It issues AWs in the order it accepts
them, and a command's data writes, its CQE and its MSI-X message all carry
the CQ's vector modulo 16 as AWID. Data-done follows the last data AW,
the CQE follows the join of data-done and FTL-done, and the message follows
the CQE AW. AXI keeps same-ID writes in order, so the host sees data, CQE
and message in that order without any wait for a B response. A tag returns
to the free list on the B of its own CQE, which arrives after every data B
of the command.

Flow control
------------

Admission is the only place where the block says no to the host. It admits
an SQ only while command tags, fetch room, CQ room and its group's verdict
allow, so every later stage has a place for what arrives. Parse never stalls
the R channel, because every tag queue is as deep as the tag count. The
staging buffer keeps one write slot in reserve for reads that cross a chunk
boundary, and the write scheduler gives tenants turns of one chunk.

Reset
-----

``rst_n`` resets everything through one synchronizer. A controller reset
stops admission and new requests, delivers every outstanding response to
its owner marked as discarded, waits for the FTL and firmware handshakes
and then pulses one clear that returns the control state of every unit to
its reset value. The settings listed in ``doc/interface.rst`` survive it.
