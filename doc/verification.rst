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
- SQHD has passed the entry itself, has not passed the last entry rung so
  far, and never moves backwards,
- status and DW0 match the prediction.

The SQHD check counts entries from the creation of the SQ rather than
comparing ring positions. Each rung entry gets its count when the doorbell
covers it, and the model keeps the count that the last SQHD stands for. A
new SQHD is read as the nearest count at or after that one with the same
ring position. The host never has more than size minus one entries rung past
the last SQHD it saw, so exactly one count fits, and the check stays exact
when the host has refilled a slot whose earlier command is still in flight.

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

Top-level testbench
-------------------

The top-level testbench (``okn_tb_top``) instantiates ``okn_top`` at release
sizes with four bus-functional models and the reference model. It is built
once by Verilator with assertions on, and each test is a run of the same
binary chosen by ``+TEST=<name>``. Random initial state comes from
``--x-initial unique`` and ``+verilator+seed``, and ``+SEED`` seeds the
models. A cycle watchdog (``+MAX_CYCLES``, one million by default) fails a
hung test, and every wait inside a test has its own timeout.

.. code-block:: sh

   make -f dv/top/run.mk BUILD=build run       # build, then every test
   make -f dv/top/run.mk BUILD=build top_prp_list

Each run prints ``TEST PASS top_<name>`` or ``TEST FAIL top_<name>: reason``,
and the measurement tests also print ``MEASURE <name> <value> <unit> limit
<limit>``. An assertion failure does not stop the run, but the test is
reported as failed with the first failing assertion.

``make test`` builds this binary with line coverage added, into
``$BUILD/coverage/top``, where the coverage run finds it, and allows each
test twice the time limit of ``dv/top/run.mk`` because coverage counting
slows the run.

Models
~~~~~~

.. list-table::
   :header-rows: 1

   * - Model
     - Module
     - What it does
   * - Host memory and bridge
     - ``okn_tb_host_mem``
     - Sparse memory of 32-byte lines. Reads return after a random latency
       per burst, in order per ID, reordered and interleaved by beat between
       IDs, with AR, R, AW, W and B backpressure. A fixed mode returns every
       read's first beat a set number of cycles after AR with no
       interleaving. SLVERR or DECERR is injected by address range.
   * - Host driver
     - ``okn_tb_host_drv``
     - BAR0 master with random timing, controller enable, admin pair, I/O
       queues created through the firmware model, SQE and PRP building,
       doorbells, CQE consumption by phase and CQ head doorbells
   * - FTL
     - ``okn_tb_ftl``
     - Takes commands with random ready, fills granted slots with the data
       pattern and posts chunks in order, reads back and checks posted Write
       chunks, releases slots, completes after the last chunk, injects
       error completions (after a chosen chunk is read back, or a set number
       of cycles after the post of a chosen Write chunk) and answers the
       abort handshake. At an abort it
       drops every media request not yet taken and waits only for read data
       already owed to it.
   * - Firmware
     - ``okn_tb_fw``
     - Services the mailbox interrupt, reads forwarded SQEs through the
       window, completes them with random latency and retries refused
       posts, keeps every event, and acknowledges reset and shutdown

Tests reach the driver and the firmware model through a request queue
served by one process in each model. This keeps each bus sequence compiled
once, which holds the C++ build to a few minutes.

Data is a pattern of namespace, LBA and dword within the block. The driver
fills Write buffers with it and checks Read buffers against it, and the FTL
model fills Read slots and checks Write slots with the same function.

By default the driver keeps at most size minus one commands outstanding on
an SQ, as many host drivers do. A test can put an SQ in reuse mode
(``sq_reuse``), in which only the SQHD seen in consumed CQEs limits the
host. A slot is then written again as soon as SQHD has passed it, even while
the command it held is still in flight, so an SQ can have more commands in
flight than entries. Because the host learns SQHD only from CQEs of the same
SQ, one CQE can free at most size minus one slots. On an SQ of two entries
the only rung entry is the one whose CQE the host is waiting for, so reuse
cannot get past one command in flight there, and three entries is the
smallest SQ on which commands pile up.

Checks
~~~~~~

- Host memory: no burst crosses 4 KB, data reads stay within 512 bytes,
  WLAST sits on beat AWLEN, strobes never lie below the AW address, ARID is
  not reused while outstanding and AWID[7:4] is zero. The one exception is
  the second read of a split SQE fetch, which must start at the 4 KB page
  end of the outstanding read on its ID. Reads of one ID return in order.
- Ordering: the driver lists the host byte ranges of every Read. When a CQE
  with success status lands in a CQ, each of those bytes must already have
  been written, on the CQE's own AWID.
- CQEs and MSI-X: a CQE is one beat with 16 strobes on the CQ's vector
  modulo 16, lands at the next slot with the right phase and never on a
  full CQ. An MSI-X message is one beat with 4 strobes at its vector's
  address.
- Completions: every CQE names an outstanding CID of an SQ on that CQ, with
  the expected status and an SQHD between the entry and the tail, counted
  as in the reference model, exactly once. The reference model checks the
  same stream independently.
- FTL: each tag is completed exactly once, Write chunks arrive in order with
  the right byte count, and a post first offered after the FTL has completed
  the tag is an error. The FTL model still releases the slot of such a post.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``top_smoke_read``
     - one PRP1-only 4 KB Read with its MSI-X message
   * - ``top_read_write_flush``
     - Reads, Writes and Flushes on both block sizes, Flush to all
       namespaces
   * - ``top_prp2_two_page``
     - transfers of exactly two pages, PRP1 aligned and not
   * - ``top_unaligned_prp1``
     - PRP1 offsets 0x4, 0x100 and 0xFFC with 512 B, 4 KB and 12 KB
   * - ``top_chunk_in_beat``
     - PRP1 offsets that put a chunk boundary inside a host beat
   * - ``top_prp_list``
     - 3 to 64 pages, lists starting two entries before their page end with
       PRP1 off its page start, chained 1 MB lists
   * - ``top_parse_errors``
     - one command per row of the check table, the priority between rows,
       limits that pass and a list entry with an offset
   * - ``top_admin_forward``
     - admin and other commands through firmware, refused posts to a full
       admin CQ
   * - ``top_many_queues``
     - 128 SQs in weighted round robin, random commands and backpressure
   * - ``top_tail_beyond_size``
     - invalid doorbell values and registers, then traffic
   * - ``top_event_hold``
     - 45 doorbells of missing queues while firmware pops no event, then
       firmware popping again: writes held, all 45 events in order, then
       traffic
   * - ``top_queue_size_two_wrap``
     - two queues of two entries under load
   * - ``top_cq_full_one_at_a_time``
     - CQ of 8 entries held full, then released one entry at a time
   * - ``top_data_read_tags``
     - 128 KB Writes at 1,200 to 1,500 cycles host read latency, 64 data
       reads outstanding
   * - ``top_axi_errors``
     - data read and write errors, late write error event, PRP list read
       error, SQE fetch error to CSTS.CFS and recovery
   * - ``top_ftl_error_read``
     - FTL error completions mid-Read, before any chunk and mid-Write
   * - ``top_reset_first_cycle``
     - BAR0 and mailbox reads waiting when ``rst_n`` rises, reset values
   * - ``top_reset_mid_traffic``
     - ``rst_n`` asserted with host reads and writes outstanding, then
       traffic from reset values
   * - ``top_cc_en_toggle``
     - CC.EN cleared with 64 data reads outstanding, re-enable without
       rewriting AQA, ASQ and ACQ
   * - ``top_shutdown``
     - normal shutdown under traffic, no admission afterwards
   * - ``top_two_tenants``
     - Flush latency of an open tenant while a regulated tenant floods
   * - ``top_msix_mask_coalesce``
     - entry mask and PBA, function mask, one message per threshold + 1 CQEs
   * - ``top_axi_decerr``
     - DECERR on a data read, a data write and an SQE fetch
   * - ``top_admit_single_entry``
     - one doorbell of one entry, then four in consecutive cycles
   * - ``top_cq_room_consecutive_doorbells``
     - CQ of three entries held by the host, SQ rung twice in a row
   * - ``top_cq_room_shared_cq``
     - two SQs on one CQ of three entries, rung close together
   * - ``top_cqe_back_to_back``
     - completions in consecutive cycles across the CQ wrap
   * - ``top_reset_admitted_unfetched``
     - CC.EN cleared with an entry admitted but not fetched and a fetch
       read held back, then all command tags and the full CQ room
   * - ``top_sq2_cq2_wrap``
     - 200 Reads on an SQ and CQ of two entries, CC.EN cleared midway
   * - ``top_shutdown_aer``
     - shutdown while firmware holds an Asynchronous Event Request
   * - ``top_cq_stall_isolation``
     - one tenant stops consuming its CQ, the other's latency is kept
   * - ``top_single_queue_contract``
     - one queue of 1024 entries at one command per 575 cycles, then another
       at one per 150 cycles, with 2 us host latency
   * - ``top_single_queue_contract_144``
     - one queue of 1024 entries at one command per 144 cycles with 2 us
       host latency
   * - ``top_write_fairness``
     - sixteen 1 MB Writes of one tenant, 4 KB Writes of another
   * - ``top_stop_delete_race``
     - firmware stops, polls and deletes an SQ the host keeps ringing
   * - ``top_sq_reuse_size2``
     - SQ of two entries in reuse mode, 60 commands with slow FTL replies
   * - ``top_sq_reuse_held``
     - SQ of three entries in reuse mode, the FTL holding 30 Reads while
       Reads of an inactive namespace free the slots, then Q_INFLIGHT
   * - ``top_sq_reuse_cq_backpressure``
     - SQ of 16 entries in reuse mode on a CQ of 64, host taking one CQE
       every 40 cycles with pauses of 2,000 cycles, more than 16 commands
       in flight
   * - ``top_inflight_first_admit``
     - Q_INFLIGHT read of a recreated SQ swept from 4 cycles before to 16
       cycles after the SQ tail doorbell (QS-03)
   * - ``top_split_fetch_cc_en``
     - CC.EN cleared 2 to 16 cycles after a doorbell whose batch crosses the
       SQ page end (QS-05), then every fetch tag in use at once
   * - ``top_delete_tag_release``
     - firmware deletes an urgent SQ without waiting for Q_INFLIGHT, swept
       around the CQE B of its only command, then all 1,024 command tags
   * - ``top_mix_stress``
     - six tenants, firmware data tasks, an I/O queue pair created and
       deleted through admin commands, and a CC.EN clear, a shutdown and an
       ``rst_n`` between epochs of traffic (see below)
   * - ``top_fw_delete_admit_race``
     - firmware deletes urgent SQ 2 with commands in flight and no STOP,
       swept around the doorbell that admits three more entries, then all
       1,024 command tags
   * - ``top_fw_create_enabled``
     - CREATE of a stopped idle SQ as urgent and as high priority, with a
       new ring and size, then all 1,024 command tags
   * - ``top_fw_create_urgent_full``
     - urgent CREATE while SQ 1 and the admin SQ hold every command tag
   * - ``top_write_error_no_post``
     - a 24 KB Write whose FTL error completion is offered 0 to 2 cycles
       after the post of chunk 1 to 4, twelve runs; no post of the tag may be
       offered after the cycle the completion was accepted
   * - ``top_byte_rate_fraction``
     - four groups with GRP_T_BYTE 384, 896, 128 and 576 (1.5 to 3.5 cycles
       per 512-byte unit), twelve Reads and Writes of 1, 16 and 239 units on
       each SQ, each SQ admitted within its byte budget plus a parse delay per
       command (its measured SQE round trip and 60 cycles)
   * - ``top_coalesce_time_zero``
     - threshold 3 with aggregation time 0, a message within 4 cycles of each
       CQE AW
   * - ``top_write_limit_lowered``
     - the write slot limit lowered from 16 to 2 under six Writes with PRP1
       offset 0x100, and from 16 to 4 under five, 200 to 1,500 cycles after the
       doorbells; every Write completes
   * - ``top_unmask_disarm``
     - a coalesced vector unmasked with its PBA bit set and its timer armed;
       one message at the unmask and none after, and a CQE 0 to 60 cycles
       later counted and timed from scratch
   * - ``top_invalid_doorbell_events``
     - 45 doorbells to queues that do not exist while firmware does not pop
       EVT_POP, then pops until its valid bit is clear; all 45 events in order
   * - ``top_urgent_ninth``
     - nine urgent SQ CREATEs; the ninth SQ is served after urgent SQ 2 on a
       shared CQ, takes no tags of its own while SQ 10 holds every shared tag,
       and its commands complete
   * - ``top_cc_write_disabled``
     - CC writes of 0 and of a supported CC with CC.EN at 0, after ``rst_n``
       and after a controller reset, each followed by an SQ 0 tail doorbell;
       CSTS stays clear, no host read and no enabled event, one invalid
       doorbell register event each, and the enables after them work. A
       CC.SHN of 01b while disabled gives SHST 01b, the shutdown event and
       SHST 10b after the acknowledge
   * - ``top_shutdown_in_reset``
     - a normal shutdown started during a controller reset, by a CC write
       about 26 cycles after the one that clears CC.EN, by one after the
       reset event reached firmware, and by the write that clears CC.EN,
       each with the shutdown acknowledge before and after the reset
       acknowledge and with traffic before the reset. SHST reads 01b after
       the write and 10b after both acknowledges, also 400 cycles after the
       clear, with RDY and CFS clear, exactly one shutdown event after the
       clear, and no host read or FTL command while disabled. The enable
       from disabled then gives SHST 00b and RDY, and traffic completes.
       The shutdown write is also swept from 4 cycles before to 24 cycles
       after the reset acknowledge, across the clear, with the same
       outcome. A shutdown complete when CC.EN is cleared ends at the
       clear, and an acknowledge after that clear is ignored. An enable
       written in the drain gives RDY with the shutdown in force, its event
       ahead of the enabled event and nothing admitted, and the next
       controller reset ends it
   * - ``top_lat_*``, ``top_bw_*``
     - the latency and bandwidth targets, host memory in fixed mode

Results
~~~~~~~

Measured on seed 1 with the host memory in fixed mode (100 cycles for the
latency tests, 1,150 cycles for the bandwidth tests). A latency is the worst
of eight commands (four for the urgent queue), and a bandwidth is the lower
of the two PRP1 offsets, each over twelve 128 KB commands on four SQs.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured
   * - doorbell to first SQE AR, idle
     - 8 cycles
     - 8
   * - doorbell to first SQE AR, urgent queue, the other 127 queues backlogged
     - 64 cycles
     - 29
   * - last SQE beat to FTL command, PRP1-only Read
     - 12 cycles
     - 8
   * - FTL completion to CQE AW
     - 10 cycles
     - 7
   * - CQE AW to MSI-X AW, coalescing off
     - 4 cycles
     - 2
   * - 128 KB Reads, PRP1 offsets 0 and 0x100
     - 27.4 bytes/cycle
     - 31.4
   * - 128 KB Writes, PRP1 offsets 0 and 0x100
     - 27.4 bytes/cycle
     - 27.6

The slot reuse tests print how many commands of the SQ were written and
without a CQE in host memory at once. On seed 1 this was 1 on the SQ of two
entries, 31 on the SQ of three entries (30 held Reads and the Read of an
inactive namespace just written), and 70 on the SQ of 16 entries.
Q_INFLIGHT read 30 while the FTL held the 30 Reads, once the B response of
the last CQE had arrived.

Cases where the design and the specification disagree are kept in
``dv/tests/cases/failures.txt`` with their stimulus, expected and seen
behaviour, and the failing tests stay in the suite.

Offset sweeps
~~~~~~~~~~~~~

Two cases of the design review (QS-03 and QS-05) and the tag release against
the DELETE of a reserved SQ happen only when two requests meet in one cycle,
which random traffic rarely reaches. Each of these tests moves one request
against the other one cycle at a time, over a window wide enough to hold the
cycle where they meet, and checks the outcome of every point.

The unit ports that the bound checkers see show where each point landed:
``arb_fetch_admit`` of ``okn_queue_arb_chk``, ``cpl_all_release`` and
``ctrl_all_qcfg`` of ``okn_top_chk``, and ``ctrl_all_quiesce`` of
``okn_sqe_fetch_chk``. The tests print these cycles beside each point and
never use them as expected values. ``+CLOSURE_TRACE`` also prints every BAR0
and fetch handshake of a point.

- ``top_inflight_first_admit`` (QS-03). SQ 1 is created again after a
  controller reset that dropped 20 of its commands in flight, so its count
  word last held 20. Three Flushes are written, and the AR of a Q_INFLIGHT
  read is accepted from 4 cycles before to 16 cycles after the W of the
  doorbell that rings them. Each read must lie between zero and the number
  of commands that the reference model has rung and not completed. Once the
  FTL holds the three, Q_INFLIGHT must read 3, and after the next CREATE it
  must read 0.
- ``top_split_fetch_cc_en`` (QS-05). SQ 1 of 128 entries is moved on to entry
  60, and eight entries are rung, so the batch goes out as entries 60 to 63
  and 64 to 67 on one ID. CC.EN is cleared 2 to 16 cycles after the doorbell.
  Each point is classed by the fetch ARs on the host port as no fetch, the
  first read only, or both reads, and the controller reset must end with no
  read outstanding. A doorbell that meets the verdict write of a background
  operation applying the last Flush charges is admitted with an allowance of
  1 (see the rate regulator note), so entry 60 can also be fetched alone.
  Such a point is reported but not counted as a split, and any other set of
  reads fails. Afterwards the queue must run 76 random commands past
  its page end, and with 64 I/O SQs and the admin SQ rung and their fetch
  reads held by the host, 64 reads must be outstanding.
- ``top_delete_tag_release``. Firmware stops urgent SQ 2 and deletes it
  without waiting for Q_INFLIGHT to read zero, with the mailbox W of the
  DELETE 0 to 26 cycles after the AW of the CQE of its only command. B
  responses take exactly 12 cycles. The sweep must cover at least 4 cycles
  on either side of the release on the checker ports. Afterwards SQ 1 must
  have 1,016 Flushes in the FTL and firmware 8 AERs, all 1,024 command tags.
  ``+DELETE_DELAY=<n>`` runs one point of the sweep.

The results below come from ``make -f dv/top/run.mk top_<name>`` on seed 1.

.. list-table:: Offset sweeps, seed 1
   :header-rows: 1

   * - Test
     - Points
     - Where the requests met
     - Result
   * - ``top_inflight_first_admit``
     - 21
     - Q_INFLIGHT read 0 with its AR in the cycle of the first admission
       and 3 with its AR one cycle later, so one of the two reads was made in
       the cycle of the first count write
     - pass
   * - ``top_split_fetch_cc_en``
     - 15
     - at a gap of 6 cycles ``ctrl_all_quiesce`` rose in the cycle of the
       first read, and the second read was never issued. Gaps 2 to 5 gave
       no fetch and gaps 7 to 16 both reads.
     - pass, 64 fetch reads outstanding afterwards
   * - ``top_delete_tag_release``
     - 27
     - DELETE from 10 cycles before to 15 cycles after the release on the
       checker ports
     - pass, 1,024 of 1,024 tags (1,023 before the release in the DELETE
       cycle was counted)

The QS-03 test can only fail if the word still holds the old count when the
read meets the first write, and the ports do not show that. Run alone, the
DELETE point at ``+DELETE_DELAY=12`` loses the tag. There the mailbox W
comes in the cycle of the CQE's B, and ``ctrl_all_qcfg`` carries the DELETE
one cycle after ``cpl_all_release``. The points at 10 and 11 lose none. That was before the fix, and seed 1
now loses no tag at any point.

Mixed traffic and resets
~~~~~~~~~~~~~~~~~~~~~~~~

``top_mix_stress`` runs every kind of traffic of the block at once, and
between epochs of it clears CC.EN, shuts the controller down or asserts
``rst_n``. Each run makes all three once, in an order drawn from the seed,
over four epochs. An epoch has 2,000 to 4,000 cycles of traffic, the
admin queue cycle below with the traffic still running, and 1,000 to 4,000
more cycles, which came to 40,000 to 100,000 cycles in the runs below.

- Six I/O SQs, one group each and SQ 1 urgent, of 16 to 1,024 entries, on
  CQs that the host takes in batches or one entry at a time. Each tenant
  keeps up to six commands outstanding: Flushes, PRP1-only transfers from
  random dword offsets, two-page transfers, and lists of 2 to 16 pages
  that start up to two entries before their page end, so that they chain.
  One command in 24 has an LBA out of range, and one in 24 meets an
  injected error: SLVERR or DECERR on the data read of a 4 KB Write, or
  SLVERR on the list read of a 12 KB Read.
- Firmware runs Identify, Get Log Page, Firmware Image Download and the
  two vendor commands with data, up to three at once at FW_SLOT_LIMIT 3,
  with one of the three slots held as a spare, so the workers meet the
  limit. Every fourth command meets an error: SLVERR on a PRP2 page write,
  on the list read of the first task or on a data read, DECERR on a data
  write, a list entry with an offset, or a PRP1 that is not dword aligned.
- In each epoch the host creates I/O CQ and SQ 9 with Create I/O CQ and
  Create I/O SQ on the admin SQ, runs eight commands on it and deletes
  both. Firmware serves these through Q_CMD, and stops the SQ and polls
  Q_INFLIGHT before it deletes it.
- Host reads return after 20 to 800 cycles, reordered and interleaved,
  with AR and AW ready 70% and W ready 75% of the time, and B responses
  after 2 to 200 cycles.

Each reset is followed by an access in the first cycle after it ends:

.. list-table::
   :header-rows: 1

   * - Event
     - Access
     - Expected
   * - CC.EN cleared
     - SQ 1 tail doorbell with the tail the block already holds, and a
       SLOT_DATA read of the spare slot, both on the first edge after
       ``nvme_ftl_abort_req`` falls
     - an invalid doorbell register event for SQ 1, and SLVERR with zero
       data
   * - shutdown (CC.SHN 01b), then CC.EN cleared
     - as for CC.EN
     - SHST 10b with no fast-path command in the FTL and no write response
       outstanding, then as for CC.EN
   * - ``rst_n``
     - a BAR0 read of AQA and a mailbox read of FW_SLOT_LIMIT, both waiting
       when ``rst_n`` rises
     - no ready in the first three cycles, then AQA 0 and FW_SLOT_LIMIT 4

The reference model, the ordering and CQ checks of the host memory model
and the firmware model's checks stay on throughout. A watchdog of 1.2
million cycles ends a hung run, and ``+MAX_CYCLES`` overrides it.

Seeds 1 to 3 of the first version of the test were run on the same
earlier RTL with
``make -f dv/top/run.mk seeds SEEDS="1 2 3 4 5 6" TOP_TESTS=mix_stress``,
three runs at a time on the shared machine at a load of about 40. None
passed, and none of the failures is shown to be a design fault.

.. list-table::
   :header-rows: 1

   * - Seed
     - Events
     - Result
   * - 1
     - CC.EN, shutdown, rst_n
     - stopped by the 1,200 s wall-clock limit in the last epoch, at cycle
       354,000, with no error
   * - 2
     - shutdown, CC.EN, rst_n
     - ``a_free_held`` of ``okn_stage_buf_chk`` at cycle 339,470, 60,000
       cycles after ``rst_n``, then ``a_wr_count`` three times; stopped by
       the wall-clock limit in the final drain
   * - 3
     - CC.EN, rst_n, shutdown
     - the testbench counted two tasks lost at ``rst_n`` as missing done
       events after the later CC.EN clear; every other check passed, 624
       commands, 49 tasks, 138 s of CPU time

Both failures of the testbench are fixed. The tasks in flight at ``rst_n``
are now left out of the count. In seed 2 a firmware worker of the epoch
before ``rst_n`` could post its task, after the reset, on a slot number
that firmware had taken again, and so start a task on a stale tag. Workers
now check the epoch after taking the data lock, and a slot of an earlier
epoch is not freed. The fixed version has not been run, and seeds 4 to 6
of the first version were stopped unfinished. The fixed version passes
seeds 1 and 2 (``make -f dv/top/run.mk top_mix_stress`` and
``seed_2_mix_stress``), and seed 1 also in the CI build, which adds line
coverage and so runs the testbench processes in another order. That build
once met a device-to-host task dropped for a PRP error, whose slot the
data mover returned after firmware had freed it. The data mover no longer
returns a task's slot (Data path, Firmware data tasks). Seeds 3 to 6
of the fixed version have not been run.

Queue commands against admissions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three tests follow the outcomes that the Queues paragraph of the mailbox
registers and the table of requests that meet give for a DELETE or CREATE
of an SQ that firmware makes at the wrong time.

- ``top_fw_delete_admit_race`` holds two Flushes of urgent SQ 2 in the FTL,
  writes three more entries, and puts the mailbox W of a DELETE without
  STOP from 4 cycles before to 14 cycles after the W of the doorbell that
  rings them. A second sweep lets the two held Flushes complete first and
  rings at the AW of their first CQE, so the tag releases meet the DELETE
  as well. At every point one more entry is rung after the DELETE's write
  response and must never be fetched, and every fetched command must
  complete on CQ 2. Each sweep must contain a point with no fetch and one with all
  three fetched. Then SQ 1 and the admin SQ must again reach 1,024
  commands in flight, as in ``top_delete_tag_release``.
- ``top_fw_create_enabled`` runs ten commands on urgent SQ 2, stops it,
  waits for Q_INFLIGHT to read zero and creates it again with a new ring
  of eight entries, as urgent and in a second pass as high priority, and
  runs 20 more from tail zero.
  Afterwards all 1,024 command tags must be usable again.
- ``top_fw_create_urgent_full`` fills every command tag with 1,016
  Flushes of SQ 1 and 8 AERs, then creates urgent SQ 2 and rings eight
  entries. SQ 2 must fetch nothing for 3,000 cycles, and all eight once
  the FTL has completed eight Flushes of SQ 1. The FTL and firmware may
  never hold more than 1,024 commands between them.

These outcomes come from a change of the queue arbitration. The tests
were run with ``make -f dv/top/run.mk top_<name>`` on seed 1 against the
RTL from before that change was merged, and have not been run since:

.. list-table::
   :header-rows: 1

   * - Test
     - Seen on main
   * - ``top_fw_create_urgent_full``
     - the eight entries of SQ 2 are fetched at once, ``a_tags_bound`` of
       ``okn_queue_arb_chk`` fires, all eight Flushes reach the FTL with
       tag 700, which SQ 1 already holds, and CQ 2 gets eight CQEs for one
       CID
   * - ``top_fw_create_enabled``
     - 1,000 Flushes of SQ 1 in the FTL instead of 1,016, eight tags lost
       for each CREATE of the urgent SQ
   * - ``top_fw_delete_admit_race``
     - both sweeps covered points with no fetch (DELETE W up to the
       doorbell W) and with all three entries fetched (from one cycle
       after it), and every fetched command completed. When SQ 1 then
       fills the tags, ``a_tags_bound`` fires, the command tag free list
       underflows (``a_free_list_no_underflow``, ``a_pop_free_tag``) and
       ``a_take_free`` and ``a_dispatch_once`` fire. The first version
       also failed at one cycle from the doorbell W to the DELETE W, where
       the three entries were fetched after the DELETE response. Because
       the specification lets an admission made before the DELETE reaches
       the arbiter go ahead, the test now only requires that an entry rung
       after the response is never fetched. This version has not been run.

``top_fw_create_enabled`` now stops the SQ and waits for Q_INFLIGHT to
read zero before the CREATE, since the specification defines an idle SQ
that way. On the RTL with the queue arbitration tag change and the refusal
of a CREATE of a busy SQ, all three tests pass on seeds 1 and 2
(``make -f dv/top/run.mk top_<name>`` and ``seed_2_<name>``).

Seeds
~~~~~

``+SEED`` seeds the models and ``+verilator+seed`` the random initial state
of the design, and a seed sweep sets both to the same value. ``make test``
runs seed 1 and then the other seeds of ``CI_SEEDS`` on the same binary. The sweep runs every top-level test on each seed of ``SEEDS``
(1 to 10 by default), with a log per run under ``$BUILD/top/seed<N>``, and
ends with the counts.

.. code-block:: sh

   make seeds SEEDS="1 2 3 4 5 6 7 8 9 10"
   make -f dv/top/run.mk BUILD=build ci_seeds    # the CI set, CI_SEEDS

Each verdict names its seed (``TEST FAIL top_<name> seed <N>: reason``). A
failure that cannot be fixed at once is listed in ``dv/known_issues.txt``
as the test, the seed, a text of its failure line and the reason, split by
tabs. The runner counts a failure as known only when an entry has its test
and seed and the failure line contains the entry's text. A line without
``seed <N>`` has the seed of its suite's makefile (``SEED``), or ``-`` when
the makefile sets none. Any other failure fails the run, and the runner
prints each entry of that test that it missed and why.

``CI_SEEDS`` in ``dv/top/run.mk`` holds seed 1 only. The top-level tests
have grown to about 20 minutes of CPU time per seed (60.9 minutes for seeds
1 to 3 in the CI logs of ``make test``, on a loaded machine). A whole
``.ci/run`` with seeds 1 and 2 took 227 minutes of CPU time (user and
system) on the shared 8-core machine, which would be close to the two hours
a CI run may take on a 2-core machine. Seeds 2 and up run in
``make seeds``. The sweeps below ran three tests at a
time on a shared machine. At a load of 30 to 55 a seed took 10 to 25 minutes
of wall time, and seed 11 through ``make seeds`` with ``JOBS=3`` took 3
minutes at a load of about 20.

.. list-table:: Seed sweeps
   :header-rows: 1

   * - Testbench
     - Seeds
     - Runs
     - Passed
   * - before slot reuse (SQHD by ring position)
     - 1 and 2, all 40 tests
     - 80
     - 80
   * - before slot reuse
     - 3, 25 of the 40 tests, then stopped
     - 25
     - 25
   * - with slot reuse, the 40 earlier tests
     - 1 and 2
     - 80
     - 80
   * - with slot reuse, the 3 reuse tests
     - 1 and 2
     - 6
     - 6
   * - with slot reuse, all 43 tests
     - 3 to 10
     - 344
     - 344
   * - with slot reuse, all 43 tests, ``make seeds``
     - 11
     - 43
     - 43

No run had an assertion failure. The runs of the 40 earlier tests on seeds 1
and 2 used a build whose host driver lacked the count of CQEs per SQ that the
reuse tests report and no other test reads. Every other run used one build
of the committed testbench. The measured latencies and bandwidths of seed 1
were the same with both testbenches.

Seeds 1 to 10 were run by calling the binary directly with the plusargs of
the sweep, three at a time, and seed 11 through ``make seeds``.

The sweeps above ran before the queue state, regulator, completion and
firmware data task changes were merged. On the merged sources, with the
firmware data tests and the top-level checker in, ``make test`` ran seeds 1
to 3 and ``make seeds SEEDS="4 5 6 7 8 9 10"`` was started with two runs at
a time. Seeds 4, 5 and 6 finished, 51 tests each, and every test passed but
``top_single_queue_contract_144``, which is a listed known issue on every
seed. Seed 7 had run 34 tests, all passing, when the sweep was stopped to
free the machine for CI.

Seeds 7 to 12 were then run on the same sources with ``make seeds`` and
``JOBS=3`` at a load of 27 to 31, 51 tests each. Two runs were stopped by
the 300 s wall-clock limit of ``dv/top/run.mk`` (``top_fw_slot_limit_ftl``
on seed 7 took 103 s of CPU time and 636 s of wall time alone), so the rest
of the sweep and those two ran again with ``TEST_TIMEOUT=1800``. On every
seed 50 tests passed and ``top_single_queue_contract_144`` failed as listed,
and no assertion fired. A run stopped by the limit is now reported as such
rather than as a run without a verdict, and the limit is now 1,200 s so
that a loaded or 2-core machine does not stop a passing run. The three offset sweeps were added
after this sweep and ran on seeds 1 to 3 and 7 to 12 on their own:
``top_inflight_first_admit`` and ``top_split_fetch_cc_en`` passed on all
nine seeds, with the same meeting points as on seed 1, and
``top_delete_tag_release`` failed on all nine with 1,023 of 1,024 tags.
After the release in the DELETE cycle was added to the returned count, it
passes on seed 1 with all 1,024 tags.

On the RTL from before the staging buffer request register and the queue
arbitration tag change were merged, seeds 4 to 6 of the ten firmware tests and of
``top_many_queues``, ``top_read_write_flush``, ``top_prp_list``,
``top_reset_mid_traffic``, ``top_cc_en_toggle`` and
``top_stop_delete_race`` were run with ``make -f dv/top/run.mk seeds
SEEDS="4 5 6" TOP_TESTS="..."``, two at a time, on a build with the
testbench of the first version of ``top_mix_stress``, and have not been
run on the merged RTL. 44 of the 48 runs
passed and no assertion fired. ``top_fw_slot_limit_tasks`` failed on all
three seeds as listed (0.67, 0.66 and 0.64 of the Read rate alone).
``top_fw_ft01_read_stream`` failed on seed 6, where two Reads of SQ 2 (a
16 KB and a 4 KB) finished 905 and 948 cycles over their worst time alone,
against 575, while a continuing task waited for three list reads. On
seeds 4 and 5 the worst Read was 125 and 38 cycles over its worst alone.

Firmware data tasks
-------------------

These tests drive the slot window, data tasks and task done events of the
mailbox at the top level. Firmware decodes the forwarded SQE itself and moves
the command's data in tasks of at most 4 KB, one slot each, so the block's
PRP walk for a task is checked against the model's own walk of the same list.

Firmware model
~~~~~~~~~~~~~~

With ``data_on`` set, the firmware model serves five admin opcodes with data.
Every other opcode keeps the behaviour described above, and the existing tests
leave ``data_on`` clear.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Command
     - Direction
     - Transfer length
   * - 02h
     - Get Log Page
     - device to host
     - (NUMD + 1) x 4 bytes
   * - 06h
     - Identify
     - device to host
     - 4096 bytes
   * - 11h
     - Firmware Image Download
     - host to device
     - (NUMD + 1) x 4 bytes
   * - C5h
     - vendor command
     - host to device
     - CDW10 dwords
   * - C6h
     - vendor command
     - device to host
     - CDW10 dwords

Each command is a job for one of up to eight workers (``data_workers``). For
every 4 KB of the transfer a worker reads SLOT_ALLOC until it gets a slot,
fills the slot through SLOT_ROW and SLOT_DATA for device-to-host data, writes
TASK_XFER, TASK_OFFSET and TASK_LEN, posts TASK_POST and waits for the task's
done event. Host-to-device data is then read back through the window and
compared with the bytes the reference model took from host memory. The slot
is freed after each task. The first task with a nonzero result ends the
command, with Data Transfer Error (04h) for result 1 and Invalid PRP Offset
(13h) for result 2. Firmware posts the completion with its usual random
latency once every task has reported done.

Timing is random and seeded. Every mailbox access waits 0 to ``gap_max``
cycles, BREADY and RREADY follow ``bready_pct``, a done event is acted on
``event_lat_min`` to ``event_lat_max`` cycles after it is popped (0 to 40 by
default), and SLOT_ALLOC is read again 1 to ``alloc_retry`` cycles after it
returns zero. Workers share one mailbox master, so SLOT_ROW and the TASK_*
registers are written under a lock held for a whole row or post.

The tests of FT-01, of host-to-device tasks and of busy slots shape the tasks
with the knobs below. A command takes the knobs that are set when firmware
pops its tag, and the earlier tests leave them at their defaults.

.. list-table::
   :header-rows: 1

   * - Knob
     - Default
     - Effect
   * - ``back_step``
     - 0
     - the last ``back_step`` chunks run ahead of the ``back_step`` chunks
       before them. A 32-chunk command with a step of 4 runs chunks 0 to
       23, 28 to 31 and then 24 to 27, so its 29th task goes back in the
       list
   * - ``task_gap_min``, ``task_gap_max``
     - 0, 0
     - random wait in cycles before each TASK_POST
   * - ``keep_slot``
     - off
     - one slot for the whole command, filled once with the data of chunk 0
       and sent again by every task
   * - ``slot_pair``
     - off
     - with ``keep_slot``, a second slot is taken and filled the same way
       before the first task, and the tasks use the two slots in turn
   * - ``check_rows``
     - 64
     - rows of a host-to-device slot read back after each task, the last
       row always among them
   * - ``post_cache``
     - off
     - TASK_XFER and TASK_LEN are written only when their value changes

With ``keep_slot`` every page of a device-to-host command gets the same 4 KB.
A task written to the wrong page still leaves the canary in its own page, so
the reference model catches it as before.

The model logs every task it posts with its tag, offset, direction, post
cycle and the cycle its done event was popped. A task counts as reloading
when it is the first of its command or its offset is not above that of the
command's previous task, which is the rule of the specification for a task
that does not continue the list position.

The model counts the slots it holds under the mailbox lock, so each SLOT_ALLOC
read knows whether it was made at FW_SLOT_LIMIT. A slot taken at the limit is
always an error. A zero below the limit is an error once ``alloc_strict`` is
set. The FTL model takes all 16 grants right after reset, before firmware can
write FW_SLOT_LIMIT, and an idle FTL never returns a grant, so SLOT_ALLOC
reads zero until Reads have used up the excess. Every firmware data test
therefore starts with 64 KB of Reads on I/O queue 1 and sets
``alloc_strict`` after them.

After a controller reset event the workers give up their commands. A task
still in flight must then end with result 3, and the slots are not freed by
firmware, because the clear returns them.

Reference model
~~~~~~~~~~~~~~~

The task block of ``okn_ref_model`` is separate from the command block and
keeps its own table, keyed by command tag.

.. list-table::
   :header-rows: 1

   * - Task
     - Called by
     - When
   * - ``ref_task_posted(tag, cid, slot, to_host, xfer, offset, length, prp1, prp2, data)``
     - firmware model
     - TASK_POST answered OKAY, with the slot dwords of a device-to-host task
   * - ``ref_task_done(tag, slot, to_host, result)``
     - firmware model
     - task done event popped
   * - ``ref_task_ctrl_reset()``
     - firmware model
     - controller reset event popped
   * - ``ref_task_slot_dword(tag, index)``
     - firmware model
     - host-to-device dword expected in the slot
   * - ``ref_task_expect(cid, offset, result)``
     - test
     - result set by an injected error response
   * - ``ref_task_final_check()``
     - test
     - end of a firmware data test

At the post the model maps every dword of the task to its host address. Page
0 is PRP1's page, page 1 is PRP2 when the transfer (TASK_XFER from PRP1's
offset) needs two pages, and later pages come from the list in host memory,
following a chain pointer in the last entry of a list page while more than one
entry remains. The result is predicted as 2 when PRP1 is not dword aligned,
PRP2 breaks its alignment rule, or a list entry the task uses has a nonzero
offset, and as 0 otherwise, unless the test declared the result.

At the done event the model checks the tag, slot and direction, and the
result against the prediction. Result 3 is accepted only for a task that was
in flight when firmware saw the controller reset event. For a device-to-host
task with result 0 every dword at its host address must equal the dword
firmware wrote into the slot, because the event comes after the B responses
of all the task's writes. ``ref_task_final_check`` reports every task with no
done event.

Ordering is checked by the host memory model as for Reads. Before ringing a
device-to-host command that should succeed, the test lists its host ranges
with ``ord_register``, so its CQE must find every byte already written on its
own AWID. ``ord_passed`` counts the CQEs that passed this check, and each
test compares it with the number of commands it listed.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checks beyond the common ones
   * - ``top_fw_identify``
     - Identify with PRP1 offsets 0, 0x4, 0x100, 0x800 and 0xFFC, so four
       of them use PRP2
     - five tasks, five CQEs behind their data
   * - ``top_fw_log_page_list``
     - Get Log Page of 8, 12, 16, 20 and 64 KB and a C6h command of 10,000
       bytes, lists starting one or two entries before their page end
       and PRP1 offsets up to 0xFFC
     - 33 tasks, each CQE behind its data
   * - ``top_fw_to_device``
     - Firmware Image Download of 4, 8 and 16 KB and C5h commands of 12,000
       and 3,000 bytes, one of them from PRP1 offset 0xFFC
     - 10,918 dwords read back through the window match host memory
   * - ``top_fw_task_errors``
     - SLVERR on a PRP2 page write, on the list read the first task needs
       and on a data read, DECERR on a data write, a list entry with an
       offset and a PRP1 that is not dword aligned, then two clean commands
     - results 1 and 2 where predicted, six failed tasks, statuses 04h and
       13h
   * - ``top_fw_cc_en_tasks``
     - five workers and a spare slot at FW_SLOT_LIMIT 6, CC.EN cleared with
       at least three tasks in flight (host read latency 2,000 to 4,000
       cycles, B latency 500 to 1,500). Firmware acknowledges the reset
       itself and reads a held slot with no task before its acknowledge and
       again on the first edge after ``nvme_ftl_abort_req`` falls. Then the
       controller is enabled again and new tasks run
     - abort request high at the acknowledge, OKAY before the acknowledge,
       SLVERR with zero data after the clear,
       SLOT_HELD zero, TASK_BUSY back to zero, one done event per task and
       at least one result 3
   * - ``top_fw_slot_limit_ftl``
     - twelve 128 KB Reads on four SQs alone, then again while five workers
       keep 16 KB Get Log Page and Firmware Image Download commands running
       against FW_SLOT_LIMIT 4
     - SLOT_ALLOC reads zero at the limit, and the FTL keeps at least 8/9 of
       its Read rate and of its media acceptance rate
   * - ``top_fw_dr07``
     - eight Identify and eight 8 KB Get Log Page commands, each completed
       as soon as its last done event is popped, beside 16 Reads on an I/O
       CQ with vector 16 (AWID 0, as the admin CQ), with AW and W
       backpressure and B latency up to 200 cycles
     - 32 CQEs, each behind every byte of its data on its AWID
   * - ``top_fw_ft01_read_stream``
     - SQ 2 (group 1) sends 24 Reads, one every 800 cycles, alternating
       4 KB from PRP1 alone and 16 KB from PRP1 offset 0x100 with a list
       from a random entry of its page, every second one from the last
       entry of an eight-entry window. The stream runs alone, then again
       with the same list positions from the first task of a 128 KB Get Log
       Page from PRP1 offset 0 whose list starts at a random entry from 480
       to 511 of its page. One worker serves it as 32 tasks in order on two
       slots (FW_SLOT_LIMIT 2, ``slot_pair``, ``pair_refill``), each slot
       filled through the window before its task. Host memory is in fixed
       mode at 1,150 cycles with B responses after 40 cycles, and the FTL
       answers at once
     - 32 tasks, at least 12 Reads beside the tasks, no Read of SQ 2 more
       than 575 cycles over the worst time alone of a Read of its size, and
       no command reading one of its 64-byte list windows twice
   * - ``top_fw_h2d_write_backlog``
     - SQ 1 (group 0) keeps four 128 KB Writes queued, SQs 2 and 3 (groups
       1 and 2) two each, and SQ 4 (group 3) sends one 4 KB Write at a
       time. After 40,000 cycles of Writes alone, firmware runs 8 KB
       Firmware Image Download commands from a page start (PRP1 and PRP2)
       one at a time for 60,000 cycles and reads back eight rows of each
       task. Host memory is in fixed
       mode at 1,150 cycles
     - every host-to-device task done within the worst 4 KB Write of group
       3 in the same phase, group 0's share of the host data reads at most
       one member's share (1/5) below its share alone, and at least eight
       tasks
   * - ``top_fw_slot_limit_tasks``
     - the twelve 128 KB Reads of ``top_fw_slot_limit_ftl`` alone, then
       beside two C6h and two Firmware Image Download commands of 1 MB that
       keep one slot each at FW_SLOT_LIMIT 4 (``keep_slot``), read back one
       row per host-to-device task and post the next task as soon as the
       done event is popped. Host reads and write responses take 300 to
       600 cycles in both phases
     - FW_SLOT_LIMIT slots held in every cycle of the Reads and a task on
       them at least 3/4 of the time, and the FTL keeps at least 8/9 of its
       Read rate and of its media acceptance rate

The FTL share comes from the mailbox specification, where a waiting window
access takes an unused media cycle and goes ahead of the FTL only after 8 FTL
accesses. ``top_fw_slot_limit_ftl`` measures the share twice. The Read rate is
the bytes of the twelve Reads over the cycles from the first doorbell to the
twelfth CQE. The media rate is the fraction of cycles with
``ftl_buf_req_valid`` high in which ``buf_ftl_req_ready`` was also high. Both
phases run with FW_SLOT_LIMIT 4, so the reserved slots do not enter the
comparison.

Tasks beside other tenants
~~~~~~~~~~~~~~~~~~~~~~~~~~

Three tests check that firmware's tasks add no more latency to another
tenant than the specification allows, and they time everything at the ports.
A command is timed from its submission, which the host driver makes just
ahead of the doorbell, to the cycle the driver consumes its CQE. Host data
reads are counted per owner from the AR address, because the test knows
which command owns each data page.

- ``top_fw_ft01_read_stream`` checks that the tasks of a firmware command
  do not hold another tenant's Reads. Every Read is held to the worst time
  alone of a Read of its size plus half a host round trip (575 cycles in
  fixed mode), and the test fails on any Read past that. The host memory
  model logs the address and cycle of every PRP list read, and each read
  is given to the command that held that list page at the time. A command
  that reads one of its own 64-byte list windows twice fails the test, in
  the run alone as well as beside the tasks.
- ``top_fw_h2d_write_backlog`` follows the turn rule of the Write path for
  tasks. Firmware runs one command at a time, so a task never finds another
  task waiting, and its turn comes after at most one turn of each group
  with Writes waiting. A 4 KB Write of group 3 waits at least as long, so no
  task may take longer from post to done event than the worst such Write
  in the same phase. A round has one turn for each busy group and one for
  firmware, so group 0's share of the host data reads may fall by at most
  one member's share, 1/5 with four groups and firmware. The Write is timed
  from its doorbell and includes its SQE fetch and CQE, so this bound is
  about one host round trip looser than the turn rule itself.
- ``top_fw_slot_limit_tasks`` takes the 8/9 of ``top_fw_slot_limit_ftl`` as
  the FTL's share, with every firmware slot busy with tasks instead of with
  window accesses.

Results
~~~~~~~

Seed 1 was run with ``make -f dv/top/run.mk top_fw_<name>`` and seeds 2 and 3
by running the same binary with ``+SEED`` and ``+verilator+seed``. No
assertion fired in any run. The last changes to the firmware model and to
``top_fw_cc_en_tasks`` only touched the reset probe, so seeds 2 and 3 of
``top_fw_identify``, ``top_fw_log_page_list``, ``top_fw_to_device``,
``top_fw_task_errors`` and ``top_fw_dr07`` come from a binary built before
them. The other top-level tests were not run again, except
``top_smoke_read``, ``top_admin_forward``, ``top_cc_en_toggle`` and
``top_reset_first_cycle`` on seed 1, which pass.

.. list-table::
   :header-rows: 1

   * - Test
     - Seeds 1, 2, 3
     - Tasks (seed 1)
     - Host bytes checked by the model (seed 1)
   * - ``top_fw_identify``
     - pass, pass, pass
     - 5
     - 20,480
   * - ``top_fw_log_page_list``
     - pass, pass, pass
     - 33
     - 132,880
   * - ``top_fw_to_device``
     - pass, pass, pass
     - 11
     - 43,672 read back through the window by firmware
   * - ``top_fw_task_errors``
     - pass, pass, pass
     - 13, of which 6 failed as predicted
     - 16,384
   * - ``top_fw_cc_en_tasks``
     - pass, pass, pass
     - 8, of which 4 discarded with result 3 (5 on seeds 2 and 3)
     - 4,096, and 8,192 read back
   * - ``top_fw_slot_limit_ftl``
     - pass, pass, pass
     - 32
     - 65,536, and 65,536 read back
   * - ``top_fw_dr07``
     - pass, pass, pass
     - 24
     - 98,304, and 32 CQEs behind their data

.. list-table:: FTL share with firmware at FW_SLOT_LIMIT 4 (``top_fw_slot_limit_ftl``, seed 1)
   :header-rows: 1

   * - Figure
     - Limit
     - Alone
     - With firmware
     - Ratio
   * - 128 KB Read rate
     - 8/9 of alone
     - 31.89 bytes/cycle
     - 30.33 bytes/cycle
     - 0.95
   * - FTL media requests accepted per cycle waiting
     - 8/9 of alone
     - 0.501
     - 0.476
     - 0.95

The firmware model moves little data in this test. Every window access is
one AXI4-Lite transfer of the shared mailbox master, so firmware finished
only 4 or 5 tasks during the 52,000 cycles of the Reads, and its fifth
worker met the limit once or twice. Seeds 2 and 3 gave the same ratios to two
digits. The share is therefore measured with the window as busy as one
mailbox master can keep it, not with a window access waiting in every media
cycle. ``top_fw_slot_limit_tasks`` covers the other case, with a task on
every firmware slot.

The three tests of tasks beside other tenants were run on seeds 1 and 2,
and the first two also on seed 3, by calling the top-level binary with the
plusargs of ``dv/top/run.mk``. They take 45 to 105 seconds of CPU time each,
so they fit the 300-second limit of ``dv/top/run.mk`` on an idle machine.
The seven earlier firmware tests pass on the changed firmware model, on
seed 1. The reference model found no mismatch and no assertion fired in any
run.

.. list-table:: Tasks beside other tenants
   :header-rows: 1

   * - Test
     - Figure
     - Limit
     - Measured
     - Verdict
   * - ``top_fw_ft01_read_stream``
     - Read of SQ 2 over the worst time alone of its size
     - 575 cycles
     - 0 cycles on seed 1 in the CI build, and 1 on seed 1 and 0 on
       seeds 2 to 8 without coverage (``make seeds``)
     - pass
   * - same
     - list windows read twice by one command
     - none
     - none on seeds 1 to 8
     - pass
   * - ``top_fw_h2d_write_backlog``
     - worst task from post to done event
     - worst 4 KB Write of group 3 in the phase
     - 2,848, 2,698 and 2,861 cycles against 3,639, 3,906 and 3,653 on
       seeds 1 to 3
     - pass
   * - same
     - group 0 share of the host data reads, alone and with tasks
     - share alone minus 1/5
     - 0.317 alone, 0.302 with tasks on seed 1
     - pass
   * - ``top_fw_slot_limit_tasks``
     - FTL Read rate with a task on every firmware slot
     - 8/9 of alone
     - 0.67 and 0.69 on seeds 1 and 2 (21.04 against 31.58 bytes/cycle on
       seed 1)
     - fail
   * - same
     - FTL media requests accepted per cycle waiting
     - 8/9 of alone
     - 0.99 (0.498 against 0.503) on seed 1
     - pass
   * - same
     - share of slot cycles with a task in flight (stimulus)
     - 3/4
     - 0.89 on seed 1, 201 tasks during the Reads
     - pass

The first two tests failed before two design changes. With a task's
lookups in the PRP engine's own pipeline, the worst Read of
``top_fw_ft01_read_stream`` was 11,619 cycles over its worst alone on seed 1,
and 44 of 198 Reads were held over 575 cycles. The host saw 27 reads of the
Get Log Page's list pages for its 32 tasks, and the long holds fell on two
continuing tasks as well as on the task that goes back, so the hold was
neither limited to the first and the reloading task nor to one list read.
Tasks now wait for their list windows in ``okn_prp`` before the data mover
takes them. With host-to-device tasks on the list of group 0, a task of a
16 KB command took 67,739 cycles from post to done against 5,580 for the
4 KB Write. Tasks now have a member of their own in the Write round robin.

With slots filled once, so that tasks follow each other at once, the worst
Read of ``top_fw_ft01_read_stream`` is a 4 KB Read whose chunk reaches the
Read ring just after a task's chunk, which goes in ahead of the FTL's
posts. It waits for the 128 write beats of that chunk, which is the 126 to
129 cycles measured with ``+FT01_REFILL=0`` on seeds 1 to 4. Before the
list windows were marked done only once a command has moved past them, a
16 KB Read whose list starts at the last entry of a window had that window
read a second time. The test failed on seeds 1 to 8 of that RTL, with Reads
1,022 to 1,038 cycles over their worst alone on six seeds.

In ``top_fw_slot_limit_tasks`` the media port keeps its share, but the Read
rate does not. A device-to-host task goes ahead of the FTL's Read posts
into the Read ring, and the specification gives firmware no share of the
host write path beyond FW_SLOT_LIMIT. Before the two changes above the rate
was 0.30 of alone on seeds 1 to 3.

Regulator behind the arbiter
----------------------------

The testbench in ``dv/unit/reg_arb`` runs ``okn_regulator`` behind the real
``okn_queue_arb`` at release sizes (129 queues, 1024 tags, 64 groups), wired
to each other as in ``okn_top``, with ``okn_queue_arb_chk``,
``okn_regulator_chk`` and ``okn_gcra_chk`` bound in. Models stand for the
rest of ``okn_top``:

- The host creates one CQ of 4096 entries for each SQ through
  ``ctrl_all_qcfg`` and writes the group parameters through
  ``mbx_reg_cfg``. A backlogged queue is rung up to 64 entries past its
  admitted count, and never more than 4095 past its SQ head. Other tests
  submit bursts.
- Fetch takes each admission and issues one read a cycle, three cycles after
  the admission, for a queue with no read outstanding. A read covers the
  pending entries up to 8 and up to the end of the 4 KB page, and it is
  reported on ``fetch_arb_fetched`` in its issue cycle. Data comes back
  after the queue's host latency, two cycles an SQE.
- Parse finishes each SQE 6 cycles after its beats and charges its length.
  Lengths are fixed per queue, or drawn from 0, 1, 8, 16, 64, 256, 1024 and
  2048 units by a hash of queue and entry index. The read stays outstanding
  until its last SQE is parsed.
- Completion posts the CQE 20 cycles after parse, advances the CQ tail and
  releases the tag. The host consumes every CQE at once and rings the CQ
  head, so CQ room never limits.

Checks
~~~~~~

The admission time of an entry is ``reg_all_time`` in the cycle
``arb_reg_admit_valid`` is high. Every entry of every admission is checked
against our own model of its group's three GCRAs in the virtual scheduling
form ("Verkehrslastregelung in ATM-Netzen", section 6.2.3.2), in exact fixed
point of 1/256 cycle. The byte model counts an uncharged command as 2048
units and applies each charge at the time it reaches the regulator's port,
ahead of an admission in the same cycle. That is the earliest the design can
apply it, so the model never refuses an admission the specification allows.

- Window bound: with x_k = t_k - k T, a GCRA(T, tau) holds in every window
  exactly when x_j >= max over i < j of x_i - tau for every j. We check this
  for the peak and sustained contracts. For bytes, k T becomes the units
  admitted before entry k times T_b, and the whole window, last entry
  included, must stay within the byte bound plus one maximum transfer per
  queue of the group.
- Rate: the least-squares slope of admitted entries against time, from
  entry 1,000 (20 or 100 in the short runs) to the last, within 0.5% of the
  rate that a source on whole cycles gets from the model. That is 1/T,
  except for a zero limit with a fractional T, where it is 1/ceil(T). The
  rate cases measure 20,000 commands per group under ``make test`` and
  101,000 under ``make rate`` (``+COMMANDS=<n>``).
- Delays: each rate line gives the cycles by which the port opened later
  than the earliest admission the command contracts allow (the regulator's
  share) and the cycles by which admissions landed later than the open port
  allowed (the arbiter's share).
- Burst: the longest run at the peak spacing, rounded up to a whole cycle,
  is at most MBS = 1 + floor(tau_s / (T_s - T_p)) (same text, section 6.1,
  equation (5)). The longest run with gaps below the midpoint of T_p and
  T_s is held to 1 + (w + tau_s) / T_s over its own span w, which is MBS
  when the run keeps the peak spacing exactly.
- Ports: the regulator sees the same admission as fetch, for I/O queues
  only, and every charge one cycle after parse with its queue's group.
- Deferred, never dropped: every test ends by draining, and every rung entry
  must have been admitted, fetched, parsed, charged once and completed, with
  ``arb_ctrl_inflight`` at zero.

.. code-block:: sh

   make -f dv/unit/reg_arb/run.mk BUILD=build run

Each test is a run of one binary chosen by ``+TEST=<name>`` and prints
``TEST PASS reg_arb_<name>`` or ``TEST FAIL reg_arb_<name>: reason``, with
its figures on ``MEASURE`` lines. ``+TRACE_GROUP=<g>`` prints every
admission of one group with its model TATs.

Tests
~~~~~

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``rate``
     - three backlogged groups for 100,000 commands each, with (T_p, tau_p,
       T_s, tau_s) of (12, 24, 20.5, 400) on one queue, (8, 64, 25.75, 2000)
       on four queues and (0, 0, 22.25, 100) on two queues
   * - ``rate_tau0``
     - zero limit, T_s 47, 40.5 and 33.3 at once, one queue each
   * - ``rate_tau0_short``
     - zero limit, one group at a time: T_s 16 and 13 at 20 to 60 cycles
       host latency and T_s 20 and 24 at 40 to 120, with a byte contract
       that never binds (T_b 0.01, tau_b 4000) at T_s 13, 16 and 20, mixed
       lengths at T_s 20
   * - ``rate_many``
     - zero limit, eight groups at T_s 20 at once with the same byte
       contract
   * - ``limit_sweep``
     - T_s 16 to 48 with tau_s 0 and with tau_s one cycle, one group at a
       time, 1,500 commands each, measured only
   * - ``burst``
     - on/off sources, 12 rounds of two to three MBS after an idle gap:
       (T_p, T_s, tau_s) of (50, 200, 1500), (60, 150, 900), (48, 120, 1000)
       on two queues, and (50, 200, 1500) with tau_p one cycle
   * - ``window``
     - random bursts of 1 to 200 entries on eight queues of four groups,
       host latency 50 to 1,500 cycles, one group with a byte contract
   * - ``dr13``
     - one queue at 1,150 cycles host latency with T_s 575 and tau_s 0,
       another with (T_p, tau_p, T_s, tau_s) of (150, 50, 200, 400), and an
       open queue for reference
   * - ``bytes``
     - mixed lengths on four queues (T_b 0.25, tau_b 5000), 1 MB commands
       (T_b 0.5, tau_b 300), and sixteen 1 MB commands on two queues of a
       group idle for a million cycles (T_b 1, tau_b 1000, strict bound)
   * - ``idle``
     - three groups idle past 2^39 cycles by two forced jumps of 2^38 in
       ``reg_all_time`` with a full scrub sweep after the first, one with
       tau_s 0, one with (T_p 40, T_s 100, tau_s 600) and one with tau_s
       one cycle
   * - ``deferred``
     - 24 queues in six groups offered a third more than their contracts in
       random bursts, then drained

Results
~~~~~~~

Measured on seed 3 at the CI length of 20,000 commands per group. Rates are
given as a fraction of the model rate, which is the contract rate unless
noted.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Verdict
   * - ``rate``
     - 1.00000 in all three groups, smallest window margin 0 cycles
     - pass
   * - ``rate_tau0``
     - 0.99688 of the model at T_s 47, 0.99750 at T_s 40.5 (model 1/41)
       and 0.99688 at T_s 33.3 (model 1/34), no regulator delay, the
       shortfall all arbiter delay
     - pass
   * - ``rate_tau0_short``
     - 1.00000 at T_s 16, 0.99710 at T_s 20 (mixed lengths), 0.99972 at
       T_s 24 and 0.99996 at T_s 14, no regulator delay
     - pass
   * - ``rate_many``
     - 0.99189 to 0.99326 in the eight groups, no regulator delay, 2,636 to
       3,746 cycles of arbiter delay per group
     - fail
   * - ``limit_sweep``
     - 1.00000 at every T from 16 to 48, with tau_s 0 and with tau_s one
       cycle
     - measured
   * - ``burst``
     - longest runs 11, 11, 15 and 11 entries, each within the bound for
       its span. With tau_p one cycle, 11 entries in 500 cycles, equal to
       MBS
     - pass
   * - ``window``
     - 43,633 entries, every window within its bound
     - pass
   * - ``dr13``
     - 1.00000 at T_s 575, 0.99433 at T_s 200 (0.99470 between the first
       and last admission, and 1.00000 in an earlier run where a read may
       cross a page, ``+NO_PAGE_SPLIT``), open queue 7.85 commands per
       1,150 cycles
     - fail
   * - ``bytes``
     - mixed lengths 0.725 of the byte contract with a margin of 2,042
       cycles, 1 MB commands 0.987. After the idle stretch at most two 1 MB
       commands in any 2,048 cycles, the second 1,420 cycles after the
       first
     - pass
   * - ``idle``
     - first admission 4 cycles after the doorbell in all three groups,
       zero limit, dual contract and one-cycle limit each 1.00000, dual
       contract run of 11
     - pass
   * - ``deferred``
     - 20,663 entries on 24 queues, all admitted and completed
     - pass

Every admission conformed to the reference GCRAs and no window bound was
broken in any test. The failures are rate shortfalls:

- A zero-limit group cannot make up an admission that lands after its
  release. With several such groups on the arbiter, one often takes the
  cycle another could have used, and with eight groups at T_s 20 the loss
  passes 0.5%. The regulator reopened every group on time in every rate
  case. The T_s 20 case of ``rate_tau0_short`` shows the same effect alone,
  when its queue reaches eight unfetched entries.
- A single queue at 1,150 cycles host latency is held up every 64 entries.
  The read at a page end covers only the entries up to it, the rest wait a
  round trip, and admission stops at 8 unfetched entries. The delay grows
  from page to page until it exceeds tau_s and the credit is lost. The
  contract of one command per 575 cycles is met exactly.

An earlier version admitted every command of a zero-limit group one cycle
late, because the pick stage masked groups with a verdict that looked two
cycles ahead while its admission landed three cycles later. The verdict now
looks three cycles ahead (``REG_VERDICT_LEAD``), and the verdict used for
the pick is also the one used for the count.

The tests run side by side. The longest CI case, ``rate_tau0_short``,
simulates 1.5 million cycles, a fifth of what it takes under ``make rate``.

Formal
------

We use SymbiYosys for the rules that random simulation is least likely to
break: exactly one CQE per command, a CQE behind its data on the host port,
tags and write records that are neither lost nor duplicated, a bounded
release, and no CQE written into an entry the host has not consumed. Each
proof is a wrapper under ``dv/formal`` that instantiates the design with an
environment driven only by free choice inputs. The
environment turns every choice into a legal move, so the only assumption is
``rst_n`` low in the first cycle and high after it. The properties are
immediate assertions over registered history, because the Yosys front end
takes no implications or sequences.

.. list-table::
   :header-rows: 1

   * - Task
     - Design
     - Sizes
     - Engine
     - Result
   * - ``tag_free_list_prove``
     - ``okn_cmd_tag_free_list``
     - 4 tags
     - abc pdr
     - unbounded proof
   * - ``tag_free_list_bmc``
     - ``okn_cmd_tag_free_list``
     - 8 tags
     - abc bmc3
     - bounded, depth 16
   * - ``cpl_join_bmc``
     - ``okn_cpl``
     - 2 queues, 8 tags
     - abc bmc3
     - bounded, depth 16
   * - ``cpl_order_bmc``
     - ``okn_cpl`` and ``okn_axi_wr_mux``
     - 2 queues, 8 tags
     - smtbmc bitwuzla
     - bounded, depth 17
   * - ``wr_order_bmc``
     - ``okn_axi_wr_mux``
     - three sources, two AWIDs
     - smtbmc bitwuzla
     - bounded, depth 11
   * - ``cq_room_bmc``
     - ``okn_queue_arb``
     - two I/O SQs, 8 tags, 2 groups
     - abc bmc3
     - bounded, depth 16
   * - ``cpl_join_cover``, ``cpl_order_cover``, ``wr_order_cover``,
       ``cq_room_cover``
     - as above
     - as above
     - smtbmc bitwuzla
     - reachability of the events the bounded proofs rely on

``bash dv/formal/run_formal.sh`` runs the tasks side by side, as many at
once as ``nproc`` reports (``FORMAL_JOBS`` overrides it, and
``FORMAL_ONLY=cq_room,wr_order`` picks proofs). Each task runs into
``$BUILD/formal`` with a limit of 1,800 seconds, because the load of a
shared machine sets the time more than the task does
(``cpl_order_cover`` has taken 282 seconds in one run and over 900 in
another). The script prints ``FORMAL PASS <task> (proof, T s)``,
``(bmc depth N, T s)`` or ``(cover depth N, T s)``, or ``FORMAL FAIL
<task>``, and ends with the counts. A task that times out, errors or gives
no verdict is a failure.

Environment
~~~~~~~~~~~

Both completion proofs create the admin CQ and one I/O CQ of 2 to 5 entries
in the first cycles, the I/O CQ on vector 0 or 1 so that its AWID may equal
the admin CQ's. Parse then writes the context of any free tag as one of
four kinds:

- a Read with one or two single-beat data writes, completed by the FTL and
  by data-done,
- a command without data, completed by the FTL,
- a direct error from parse,
- a firmware command on the admin queue, completed by firmware.

The first three go to the I/O CQ, and only while its entries in use plus the
completions owed to it stay below its size field, which is the admission
rule. FTL, parse and firmware completions hold valid until ready, the FTL
status may be an error, and firmware keeps one completion outstanding and
posts it again after a refusal. The host advances each CQ head toward the
committed tail at random, so the admin CQ fills and refuses.

In ``wr_order`` each of the three sources holds a request with a random
tag, AWID 0 or 1 and one to four beats until it is taken, and sends the
beats of its accepted requests in order when it chooses to. Every beat
carries its source, tag and index in the low data bits. The host is the
one described below.

In ``cq_room`` the arbiter runs at three queues, so qid 1 and 2 are the
I/O pairs and the admin pair is never created. The environment creates CQ
1, SQ 1 on CQ 1, CQ 2 and SQ 2 on CQ 1 or CQ 2 in the first four cycles,
each of 2, 4, 6 or 8 entries, with ``ctrl_all_run`` high from the start.
The two SQs are in different groups whose verdicts open and close at
random, with an allowance of 1 or 8. Then, at random in every cycle:

- a doorbell on qid 0 to 3 with a value of 0 to 15, for an SQ tail or a CQ
  head
- fetch reports up to the admitted and unfetched entries of one SQ
- one CQE of a fetched command is posted, moving its CQ tail, and later
  a release names its SQ (with tag 0, as the arbiter counts releases per
  SQ)
- ``ctrl_all_clear``, after which the environment forgets every count and
  creates the queues again

The environment predicts the CQ head from the rule of the specification (a
value within the size field and in the posted region, tail included), and
counts per CQ the entries admitted on its SQs that have no CQE yet.

In ``cpl_order`` the data mover issues a Read's data writes on the I/O CQ's
AWID and raises data-done at least one cycle after its last AW was accepted.
The host takes AW and W at random, and returns B in AW order per ID, only
after that AW's W burst, with OKAY or SLVERR. In ``cpl_join`` the write port
is reduced to random readies and B responses that respect one rule per tag:
data B responses come before the CQE's B, because both carry one AWID.

Properties
~~~~~~~~~~

``tag_free_list``:

- a popped tag is below ``NUM_CMD_TAGS`` and is not held by anyone
- a tag released at least three cycles ago and not popped since keeps
  ``available`` high, so no tag is lost

``cpl_join`` and ``cpl_order``:

- a CQE AW is accepted only for a dispatched tag whose completion halves
  have all arrived, once per dispatch, on the AWID of its CQ
- ``cpl_all_release`` names an active tag whose CQE B has arrived and
  carries its SQ, which also makes it once per dispatch
- the release follows the CQE's B within 2 cycles of the response reaching
  ``okn_cpl``, or 3 cycles of the B on the host port
- every firmware result answers an outstanding firmware completion
- ``cpl_join`` only: no CQE beat is taken ahead of its AW

``cpl_order`` and ``wr_order``:

- at most one request is accepted per cycle, and every AW on the host port
  is the oldest accepted one, with the same ID, address and length
- every B reaches the source that issued the write one cycle later, with
  its tag and response, and no response appears without a B, so no write
  record is lost or duplicated

``cpl_order`` only:

- a Read's CQE AW reaches the host port only after all its data AWs did,
  and only once

``wr_order`` only:

- W beats on the port follow the order of the accepted requests, each
  burst whole, with WLAST on its last beat
- ``wr_ctrl_idle`` is high only when no request waits for the port, no
  beat is owed and no B is outstanding

``cq_room``:

- for every CQ, the entries between the host's head and the tail plus the
  completions owed to it never exceed its size field, so a CQE never lands
  in an entry the host has not consumed
- a posted CQE finds its slot free (the tail plus one is not the head)
- an admission names a created I/O SQ and at least one entry

Depth
~~~~~

The cover tasks show what the bounds reach. A Read's CQE is on the host
port at step 14 in ``cpl_order``, a Read is released at step 14 and a
firmware completion is refused at step 16 in ``cpl_join``, and in
``wr_order`` one AWID has three writes outstanding with three bursts
waiting for W at step 7. The bounded proofs therefore follow the first
commands from dispatch to release in ``cpl_join`` and up to the CQE on the
host port in ``cpl_order``, including same-cycle halves and errors. They do
not reach the reuse of a tag or long interleavings of many commands, which
only the SVA twins see.

In ``cq_room`` an SQ doorbell can be presented in cycle 3, the first cycle
after ``arb_bar_db_ready`` has been high, and is admitted four cycles
later. The cover task, at depth 18, reaches a CQ shared by both SQs full
with completions owed at step 9, a controller reset with completions owed
on both CQs at step 10, and an admission to CQ 1 after it was full and a
head doorbell returned room at step 17. Depth 16 (steps 0 to 15) therefore
follows a CQ from empty to full and through a head doorbell that meets an
admission to the same CQ, with both SQs active and a controller reset
possible in any cycle. It stops two steps short of the admission that uses
the returned room, which only the twin reaches. A deeper run reached its
600-second limit while solving step 16, on a shared machine where the task
at depth 16 took 376 seconds.

Each further step roughly triples the solver time. abc pdr did not close
``cpl_join`` within the limit, and we did not try k-induction, which would
need invariants that tie the environment to the join bits inside
``okn_cpl``. ``wr_order`` is the shallowest because its sources issue from
the first cycle, so the solver meets many writes early. The free list
proof is unbounded at four tags and bounded at eight. For ``cq_room``, abc
pdr did not close within ten minutes. An induction proof would need
invariants on the room counts inside ``okn_queue_state``, whose storage
moves between flops and RAM as the unit is reworked, so we kept the proof at
the ports. It was run again after the per-queue state moved to RAM, and
passed at depth 16 in 193 seconds.

As a check that the environments do not hide faults, we ran two one-line
faults in scratch copies of the RTL. An FTL completion that joins with any
tag's data-done in the same cycle fails the CQE acceptance property of
``cpl_join`` at step 12, and WLAST forced on every beat fails the W order
property of ``wr_order`` at step 5. A created CQ given one entry of room
more than its size fails the room property of ``cq_room`` at step 8, and a
head doorbell that adds its room without taking off an admission committed
to the same CQ in that cycle fails it at step 15, so depth 15 would have
missed it. The twin finds that fault within 6,000 cycles. These two faults
were run on the queue state before its per-queue state moved to RAM.

SVA twins
~~~~~~~~~

Every property is also written as concurrent SVA inside the wrapper under
``ifdef VERILATOR``, with the bounds written as ``##[1:N]`` sequences. A
small testbench per wrapper drives the choice inputs at random for 200,000
cycles, with the host alternating between full speed and long stalls, and
prints ``TEST PASS formal_<proof>`` when no assertion fired and enough
commands, pops or responses went through. A completion or write run that
makes no progress for 2,000 cycles while work is outstanding fails as hung.

.. code-block:: sh

   make -f dv/formal/run.mk BUILD=build run

.. list-table:: Twins at seed 7
   :header-rows: 1

   * - Testbench
     - Result
   * - ``formal_tag_free_list``
     - 56,193 pops, 56 clears
   * - ``formal_cpl_join``
     - 13,189 releases, 4,359 refused firmware completions
   * - ``formal_cpl_order``
     - 14,975 releases, 6,243 refused firmware completions
   * - ``formal_wr_order``
     - 35,835 responses
   * - ``formal_cq_room``
     - 5,420 CQEs, 46,567 cycles with a CQ full, 58 controller resets

Left out
~~~~~~~~

- the controller reset (quiesce, clear and discarded responses) and
  ``rst_n`` in mid-traffic in the completion proofs (``cq_room`` has the
  clear)
- exactly-once completion across the whole command path, from the free
  list through parse to ``okn_cpl``, which only the top-level checker
  below sees in simulation
- interrupt writes and data bursts longer than one beat in the
  completion proofs (``wr_order`` has both)
- the limit of 64 write records per AWID, which only the ``wr_order``
  twin reaches
- the data mover's reaction to ``cpl_dm_cancel`` (the environment finishes
  the data anyway)
- CQE contents (status, phase, SQHD, DW0) and late error events, which the
  completion unit test checks
- progress from the second completion half to the CQE AW, which depends on
  host backpressure
- CQ deletion and SQ stop in ``cq_room``, and the admin CQ, whose room is
  checked by ``okn_cpl`` instead

Top-level checker
~~~~~~~~~~~~~~~~~

``okn_top_chk`` is bound into ``okn_top`` and runs in every top-level test.
It watches only the unit ports, so it follows the rules of the
specification across units rather than inside one. Per command tag it keeps
the SQ and CID of the entry that took the tag, whether the tag was
dispatched, routed, wrote data, finished its data and sent its CQE, how many
firmware data tasks of the tag are in flight, and the AWID of its data
writes. A release forgets the tag, and ``ctrl_all_clear``
forgets every tag, because a controller reset drops the commands in flight
without a CQE.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_take_free``, ``a_release_taken``, ``a_take_not_released``
     - an SQE that parse keeps carries a tag nobody holds, and only a held
       tag is released
   * - ``a_release_sq``
     - the release names the SQ the entry came from
   * - ``a_dispatch_once``, ``a_dispatch_sq``, ``a_dispatch_cid``,
       ``a_dispatch_cq``
     - one completion context per tag, with the SQ and CID of its entry and
       the CQ its SQ was created on
   * - ``a_route_ftl``, ``a_route_firmware``, ``a_route_error``,
       ``a_route_apart``
     - the tag reaches exactly one of the FTL command port, the firmware
       forward and the parse error path
   * - ``a_cqe_once``, ``a_release_after_cqe``
     - one CQE write request per dispatch, after routing, and the tag is
       released only after it
   * - ``a_data_before_done``, ``a_data_done_once``, ``a_data_one_awid``
     - a tag's data writes are requested before its data-done and its CQE,
       all on one AWID
   * - ``a_cqe_after_data``, ``a_cqe_not_with_data``
     - the CQE of a tag that wrote data follows its data-done, or for a
       forwarded command every firmware data task of the tag, and uses the
       AWID of its data
   * - ``a_task_done_taken``, ``a_task_data_open``
     - a task done event names a tag with a task in flight, and a tag that
       ran a firmware data task writes data only while one is in flight
   * - ``a_tail_not_on_head``
     - a CQ tail that moves never lands on the CQ head, outside the cycles of
       a create or a controller reset

Together with ``wr_order``, which proves that the write port keeps the
requests of one AWID in order on the host port, the data and CQE rules give
the CQE-after-data order at the host port. ``a_tail_not_on_head`` uses the
head of ``okn_queue_arb``, which lags the host's doorbell, so it can only
be stricter than the host's view.

Coverage
--------

We measure line and branch coverage of the RTL with Verilator's own
coverage. ``--coverage-line`` counts every statement block and also every
arm of an ``if``, ``case`` and ``?:`` inside a procedural block, and these
arms are the branches we report. A condition in a continuous ``assign`` is
neither a line nor a branch to Verilator, so a corner that lives only in an
``assign`` is checked as a cover point instead.

.. code-block:: sh

   make coverage                                  # bash scripts/coverage.sh
   BUILD=/tmp/okn COV_JOBS=2 bash scripts/coverage.sh
   COV_REPORT_ONLY=1 bash scripts/coverage.sh     # report the last run again

The script builds the top-level testbench through the rule in
``dv/top/run.mk`` with the coverage flags added, into
``$BUILD/coverage/top``, and runs every top-level test once on seed 1, each
writing its own coverage file. ``make test`` builds and runs the top level
the same way into the same folder. It also runs every unit suite but
``reg_arb`` with coverage, through ``scripts/unit_coverage.sh``, into
``$BUILD/coverage/unit``. In CI the coverage stage sets ``COV_FROM_TESTS=1``
and takes the builds, logs and coverage files of the test stage instead of
making them again. A unit suite runs from the commands of its own makefile
with the same flags plus ``--coverage-toggle``. Each recipe line runs in a
shell of its own and the first one that fails ends the suite, as under
make. Toggle counting is left out of the top level because it slows the
release-size build severalfold. The files are merged with ``verilator_coverage`` and
written as lcov data (``merged.info``). Points are counted per source line,
so a branch in ``okn_fifo`` is hit when any instance or parameter set of it
takes the branch.

The figures cover ``rtl/units`` and ``rtl/common`` only. Checkers and
testbenches are left out.

.. list-table:: Settings
   :header-rows: 1

   * - Variable
     - Default
     - Meaning
   * - ``BUILD``
     - ``build``
     - outputs go to ``$BUILD/coverage``
   * - ``SEED``
     - 1
     - seed of the top-level tests
   * - ``COV_JOBS``
     - ``nproc``
     - tests and unit suites run side by side
   * - ``COV_TEST_TIMEOUT``
     - 1200
     - seconds before a top-level test is stopped
   * - ``COV_REPORT_ONLY``
     - 0
     - 1 merges and reports the data already on disk
   * - ``COV_FROM_TESTS``
     - 0
     - 1 takes the top-level and unit builds, logs and data of ``make test``

The run ends with ``COVERAGE PASS`` when lines and branches are each at
least 90% over all files, every cover point is hit and every test run wrote
its coverage data. Otherwise it ends with ``COVERAGE FAIL``. A failing test
is listed but still adds its coverage. Lines and branches never run are
written to ``$BUILD/coverage/missed.txt``.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one exclusion a line: the file, a line
or range of lines (``*`` for the whole file) and the reason. Excluded
points are left out of both counts and shown per file in the report. The
list is empty, as no file needed one to reach the target.

Cover points
~~~~~~~~~~~~

``dv/coverage/cover_points.txt`` holds one cover point a line, its name
followed by terms that must all hold:

- ``test=<name>``, the top-level test passed,
- ``line=<file>:<pattern>``, the first source line matching the pattern ran,
  in that test's own data when the point names a test and in the merged
  data otherwise,
- ``toggle=<file>:<signal>``, the signal rose in a unit run.

Source lines are found by pattern, so a point follows the RTL when lines
move. A pattern that no longer matches is reported as a miss.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit by
   * - ``prp_list_two_before_page_end_unaligned_prp1``
     - ``top_prp_list``, and a PRP list page hop in that run
   * - ``prp_chain_entry_off_page_start``
     - chain entry with a nonzero offset in the PRP engine
   * - ``tail_doorbell_beyond_size``
     - ``top_tail_beyond_size``, and a doorbell error event in that run
   * - ``queue_size_two_wrap_under_load``
     - ``top_queue_size_two_wrap``, and CQ room returned by a head doorbell
   * - ``cq_full_head_one_at_a_time``
     - ``top_cq_full_one_at_a_time``, and CQ room returned by a head doorbell
   * - ``ftl_done_and_data_done_same_cycle``
     - ``dm_same_ftl`` rises in ``okn_cpl``
   * - ``admin_cq_full_refuses_firmware``
     - ``cq_join_drop`` rises in ``okn_cpl_cq``
   * - ``cc_en_cleared_with_64_read_tags``
     - ``top_cc_en_toggle``, and the reset acknowledge taken during drain
   * - ``rst_n_mid_traffic``
     - ``top_reset_mid_traffic``
   * - ``unmask_with_pba_set``
     - ``top_msix_mask_coalesce``, and a pending bit set in that run
   * - ``data_read_error_to_status``
     - ``top_axi_errors``
   * - ``ftl_error_mid_read``
     - ``top_ftl_error_read``

The tests named here check the corner themselves (64 data reads out when
CC.EN clears, seven CQEs held in a CQ of eight), so a pass together with
the line in the same run is taken as a hit.

Results
~~~~~~~

Measured on seed 1 with all 28 top-level tests and all unit suites passing.
The run took about seven minutes with the top-level binary already built.
A fresh build of that binary takes about eight minutes more.

.. list-table::
   :header-rows: 1

   * - Data
     - Lines
     - Branches
   * - top level and units
     - 3,886 of 3,904 (99.5%)
     - 1,805 of 1,832 (98.5%)
   * - top level alone
     - 3,808 of 3,904 (97.5%)
     - 1,751 of 1,832 (95.6%)

All 12 cover points are hit. The lowest file is
``okn_regulator_verdict`` at 91.5% of branches, where six arms of the
verdict pipeline never run. No file is below 95% of lines.

Not measured: expression and FSM coverage, toggle coverage at the top
level, and cover properties, as the checkers hold none yet.

Mutants
-------

The 30 one-line faults live in ``dv/mutants/mutants.tsv`` as old text, new
text and the test that must catch them. The test is a unit suite (``cpl``),
or one make target of its makefile (``front/fw_mailbox_run``) where the
suite holds several testbenches and the one that kills the mutant is not
first. ``python3 scripts/mutants.py run`` copies the tree for each row into
``$BUILD/mutants/<id>``, applies the row and runs the test there. A mutant
is killed by the first failing test that is not in ``dv/known_issues.txt``,
or by an assertion, and the suite is stopped at that point, as the rest of
it cannot change the verdict. A suite that runs past 900 seconds counts as
a survivor.

A row with an eqy script under ``dv/mutants/eqy`` is proved first, and its
test runs only when the proof fails, because a mutant proved equivalent
cannot be killed. The proofs are the longest mutant jobs and start first.
``MUTANT_JOBS`` mutants and proofs run side by side, ``nproc`` by default,
and ``EQY_JOBS`` sets the jobs of each proof.

Builds are not shared between mutants, because every mutant changes the
RTL that its build compiles.

Continuous integration
----------------------

``bash .ci/run`` runs ``scripts/ci.sh``, which runs the stages one after
the other and prints ``CI STAGE <name> took N s`` after each. Every stage
sizes its parallel jobs from ``nproc``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Runs
   * - lint
     - Verilator ``-Wall`` and slang, with and without the checkers
   * - test
     - every unit suite (all but ``reg_arb`` built with coverage), the
       formal twins, and the top-level tests on the binary built with line
       coverage
   * - elab
     - Yosys elaboration checks
   * - mutants
     - every row of the mutant table, proved by eqy or run against its test
   * - formal
     - every SymbiYosys task
   * - coverage
     - the merge and the report over the data of the test stage

The top-level binary is the longest single build. Verilator splits its C++
into as many files as it has build jobs (``JOBS`` of ``dv/top/run.mk``),
and the largest of them compiles on one core. The test stage builds the top
level once with line coverage, and every unit suite but ``reg_arb`` with
coverage, so the coverage stage only merges and reports. A mutant runs
against the testbench of its suite that kills it, and a mutant with an eqy
script is proved instead of simulated.

We measured CPU time (user plus system) piece by piece with
``/usr/bin/time``, on the shared eight-core machine at a load of 30 to 40,
with two or three jobs. A whole CI run was not made after the change. The
simulation CPU of the top-level tests and of ``reg_arb`` is Verilator's own
report in the logs of the last whole CI run, and the eqy figures are eqy's
own summary.

.. list-table:: CPU time of the CI pieces
   :header-rows: 1

   * - Piece
     - CPU before
     - CPU after
     - Measured by
   * - top-level build with line coverage, ``JOBS=2``
     - 15.4 min
     - 15.4 min
     - ``make -f dv/top/run.mk build``
   * - top-level tests, seeds 1 to 3
     - 60.9 min
     - 60.9 min
     - CI logs of ``make test``
   * - longest top-level tests (``fw_slot_limit_ftl``,
       ``single_queue_contract``, ``fw_slot_limit_tasks``,
       ``fw_log_page_list``), each seed
     - 118, 114, 106 and 81 s
     - same
     - CI logs of ``make test``
   * - ``reg_arb`` simulations
     - 9.5 min
     - 9.5 min
     - CI logs of ``make test``
   * - unit suites without coverage, test stage
     - 18.1 min for the nine in the table below
     - none
     - ``make -f dv/unit/NAME/run.mk run``
   * - unit suites with coverage, coverage stage before and test stage
       after
     - 15.5 min for the five in the table below
     - same
     - ``scripts/unit_coverage.sh``
   * - eqy proofs of M12, M19, M24 and M29
     - 41.8 min
     - 41.1 min
     - ``make mutants``
   * - whole mutant stage, ``MUTANT_JOBS=3``, 26 killed and 4 proved
       equivalent
     - not measured
     - 78.9 min
     - ``make mutants``
   * - coverage stage on the data of the test stage
     - not measured
     - 0.5 min
     - ``make coverage``

.. list-table:: CPU time of single unit suites
   :header-rows: 1

   * - Suite
     - Without coverage
     - With coverage
   * - ``axi_mux``
     - 0.7 min
     - 1.6 min
   * - ``common``
     - 0.3 min
     - 0.5 min
   * - ``cpl``
     - 1.6 min
     - 2.6 min
   * - ``data_mover``
     - 4.9 min
     - 6.4 min
   * - ``fetch_parse``
     - 2.4 min
     - 4.4 min
   * - ``front``
     - 5.4 min
     - not measured
   * - ``gcra``
     - 0.4 min
     - not measured
   * - ``intr``
     - 0.9 min
     - not measured
   * - ``prp``
     - 1.5 min
     - not measured

The suites not in this table (``queue_arb``, ``regulator``, ``stage_buf``,
``reg_arb``) and the formal twins were not measured. In the five suites
measured both ways, building and running once with coverage instead of
twice saves 9.9 min of CPU time, which is the plain run. Most of every
unit figure is the C++ compile, because the simulations are short.

Before the change the suites of the four proved mutants were also run in
full ahead of their proofs. M08 and M32 built the read port testbench
before their own, M25 and M26 the ``bar_regs`` one, and M27 and M28 both
``bar_regs`` and ``ctrl_fsm``.

The pieces measured after the change add up to 181 min of CPU time, so a
CI run needs at least 90 minutes on a 2-core machine before lint, elab,
formal, the ``reg_arb`` build, the formal twins and the unmeasured unit
suites are added. The top-level build also holds one core alone for most
of its length.
