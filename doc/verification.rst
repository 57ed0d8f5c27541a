Verification
============

Reference model
---------------

The reference model (``okn_ref_model``) is a testbench module without ports
that sits beside the bus-functional models in the top-level testbench. It is
written from the interface specification alone. The models call its tasks as
they see traffic, and it predicts every completion and checks every CQE that
lands in host memory. It does not look at the design's internal state.

The model keeps its own copy of the queues (size, CQ of each SQ, SQ tail,
CQ head, CQ tail and phase) and of the namespace table, and one record per
command keyed by SQ and CID. A command is written when the host puts its SQE
in the ring and rung when a tail doorbell covers its slot. Doorbells that the
block must ignore (queue not enabled, value beyond the size, CQ head beyond
the tail) are ignored by the model as well.

.. list-table:: Tasks
   :header-rows: 1

   * - Task
     - Called by
     - When
   * - ``ref_reset()``
     - testbench top
     - ``rst_n`` asserted
   * - ``ref_admin_enabled(sq_entries, cq_entries)``
     - host driver
     - CSTS.RDY set after CC.EN
   * - ``ref_ctrl_reset()``
     - host driver
     - CSTS.RDY cleared after CC.EN was cleared
   * - ``ref_namespace(nsid, active, lba_4k, blocks)``
     - firmware model
     - namespace entry written
   * - ``ref_cq_created(qid, entries)``
     - firmware model
     - Q_CMD create of a CQ accepted
   * - ``ref_sq_created(qid, entries, cqid)``
     - firmware model
     - Q_CMD create of an SQ accepted
   * - ``ref_sq_deleted(qid)``, ``ref_cq_deleted(qid)``
     - firmware model
     - Q_CMD delete accepted
   * - ``ref_submit(qid, sq_index, sqe)``
     - host driver
     - SQE written to host memory, all 512 bits
   * - ``ref_sq_doorbell(qid, value)``
     - host driver
     - SQ tail doorbell write accepted on BAR0
   * - ``ref_cq_doorbell(qid, value)``
     - host driver
     - CQ head doorbell write accepted on BAR0
   * - ``ref_data_error(qid, cid, kind)``
     - test
     - error injected on the data of a command (1 host read, 2 host write,
       3 PRP list read)
   * - ``ref_expect_error(qid, cid, status)``
     - test
     - status the test knows in advance (FTL error, bad PRP list entry)
   * - ``ref_fw_cpl(qid, cid, status, dw0)``
     - firmware model
     - completion posted, qid -1 when firmware does not know it
   * - ``ref_cqe_seen(cqid, slot, cqe)``
     - host memory model
     - CQE write with OKAY response lands in a registered CQ
   * - ``ref_final_check()``
     - test
     - end of test, before the verdict
   * - ``ref_error_count()``
     - test
     - mismatches so far, added to the test's own error count

Predicted status
~~~~~~~~~~~~~~~~

A Read, Write or Flush with FUSE 0 on an I/O queue takes the fast-path
checks in the order of the specification, and the first failing check gives
the status with DNR set. Everything else is forwarded, and its status and
DW0 are those firmware posted. The CQE can land before firmware sees the
write response of its post, so the model compares whichever of the two
arrives second. A report without a qid is matched to the oldest forwarded
CQE with that CID, so a test should not keep one CID forwarded on two queues
at once. A forwarded CQE that firmware never reported is counted as
unchecked, and a firmware report that no CQE follows is a mismatch.

Errors that only show up while data moves cannot be predicted from the SQE,
so the test declares them.

- ``ref_data_error`` turns a command that passed its checks into Data
  Transfer Error (04h). For a host write error on a Read the model also
  accepts success, because the error may arrive after the CQE is built and
  then becomes a late error event.
- ``ref_expect_error`` sets the status outright. Declared statuses are
  compared on SCT and SC only.
- Fast-path DW0 must be zero, and CQE dword 1 must be zero.

Checks
~~~~~~

Every CQE is checked on landing:

- its CQ exists, the slot is the model's CQ tail and the phase is the model's
  phase,
- the slot is not one the host has not released with a head doorbell,
- its SQ exists and completes on this CQ,
- the command was written and rung, and has not completed before,
- SQHD is at least the entry's own index plus one, not beyond the tail rung
  so far, and never moves backwards,
- status and DW0 match the prediction.

``ref_final_check`` reports every command that was rung and never completed.
Commands dropped by a controller reset or by deleting their SQ are counted,
not reported.

Output
~~~~~~

Each mismatch prints one line starting ``REF MISMATCH`` with the time, the
CQE as seen (CQ, slot, SQ, CID, SQHD, phase, status, DW0) and the stimulus of
the command (SQ, CID, index, opcode, NSID, SLBA, NLB, PSDT, FUSE, PRP1, PRP2),
which is enough to write a directed case. The first 50 are printed and the
rest counted. The summary gives commands submitted, rung, completed,
forwarded and dropped by reset, missing completions, unchecked statuses,
mismatches, and a count per status seen.

The reference model does not check data contents or the order of CQEs
against data writes. The host memory model does both, because it sees every
write.
