Design review
=============

The plan was reviewed twice by reviewers who had no part in it, and the
firmware data tasks once more before their RTL. They worked concrete cases
through it and reported only faults they could show. Each fault below was
fixed in the plan before the RTL was written, except where its row says
otherwise. The last
column names the test or model run that covers the case, or says open where
none does yet.

Test names follow the suites: ``top_<name>`` for a top-level test,
``unit_<name>`` for a unit testbench and ``model_<name>`` for a Murphi run.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - The FTL keeps its command channel not ready until queued Write data
       arrives. Parse stalls on the next SQE, drops RREADY, and the Write
       data behind it on the R channel never arrives.
     - high
     - Parse never stalls R. SQEs go whole into a command table indexed by
       tag, and FTL issue, forwards and direct errors pass through tag queues
       that cannot overflow.
     - unit_fetch_parse (every consumer backpressured at random while R
       stays ready), top_many_queues
   * - DR-02
     - A completion finds its CQ full and parks. A head doorbell in the
       cycle between the check and the park re-checks an empty list, and the
       parked completion is never woken.
     - high
     - Parking removed. Admission reserves CQ room, counting completions
       already owed, so an I/O completion never meets a full CQ.
     - model_pipe_cycle, model_queue_msg_sq3, top_cq_full_one_at_a_time
   * - DR-03
     - CC.EN cleared with 64 read tags and fetches out. Responses dropped at
       the port leave tags, fetch bits and write records busy, and the
       controller is dead after re-enable.
     - high
     - Drained R and B responses reach their owners marked discarded and
       retire normally. The reset then clears every control flop except the
       listed persistent settings.
     - model_queue_msg_sq2, top_cc_en_toggle
   * - DR-04
     - The host holds an Asynchronous Event Request, deletes its I/O queues
       and sets CC.SHN. Shutdown waits for the AER and never completes.
     - high
     - Firmware gets the shutdown request at once. SHST waits only for
       fast-path commands, write responses and firmware's acknowledge.
     - top_shutdown, top_shutdown_aer
   * - DR-05
     - A byte-limited group with slack for eight maximum transfers admits
       eight entries on each of 16 queues before any charge lands, 128 MB
       against 24 MB allowed.
     - medium
     - Slack extension removed. The uncharged-admission rule is now the one
       of second-review case 5.
     - unit_regulator
   * - DR-06
     - Read A's tag is freed at its CQE AW and reused by Write B. A's last
       data write then returns SLVERR, which is charged to B, and A was
       reported as a success.
     - high
     - A tag is freed by the B response of its own CQE, which follows every
       data B of the command on one ID. A data error after the CQE status is
       taken becomes a late-error event.
     - model_queue_msg_sq2, top_axi_errors, unit_cpl
   * - DR-07
     - Firmware posts a device-to-host data task and then the completion of
       Identify. With data-done preset the CQE passes the data, and with it
       clear a command without data never completes.
     - high
     - Data tasks report done by event after their last AW. Firmware posts
       the completion after that, and firmware completions start with
       data-done set.
     - top_fw_dr07, top_fw_identify, unit_data_mover (tasks),
       unit_fw_mailbox
   * - DR-08
     - One tenant stops consuming its CQ. Its SQs keep being fetched and the
       parked completions hold every unreserved tag, starving other tenants.
     - high
     - As DR-02. CQ room limits admission, so a stalled CQ stops only its
       own SQs.
     - model_queue_msg_sq3, top_cq_stall_isolation
   * - DR-09
     - The forwarded SQE RAM is nearly full. An I/O fetch of Dataset
       Management commands fills it, and the admin SQEs of a later fetch find
       no room and no way out.
     - high
     - Forwarded SQE RAM removed. Forwarded commands stay in the command
       table and reach firmware as tags.
     - top_admin_forward, unit_fetch_parse
   * - DR-10
     - A group idle for 10^6 cycles has a stale TAT_b, so several 1 MB
       writes pass at line rate. Two charges to one group two cycles apart
       also lose an update.
     - medium
     - A charge sets TAT_b to max(TAT_b, t) plus the charge. Admissions,
       charges and the sweep to one group are serialized in the regulator
       pipeline.
     - unit_regulator, model_pipe_regulated
   * - DR-11
     - Idle doorbell to AR counts about 12 cycles against 8, from RAM reads
       of queue and group state and the 40-bit allowance arithmetic.
     - high
     - Queue size, class, group and CQ number in flops. Group verdict and
       allowance kept in flops ahead of time. SQ address from a page base
       and a small index in one stage.
     - top_lat_doorbell_idle
   * - DR-12
     - Each interleaved R beat took its own buffer access, so a sustained
       Write reaches 12.3 GB/s against 15.75 GB/s.
     - high
     - R beats paired per read tag, so every host-side access moves 64
       bytes. The 18.4 GB/s total for mixed traffic is stated as a limit.
     - top_bw_write
   * - DR-13
     - With tau_p below T_p and one fetch per queue, a single-queue tenant is
       admitted once per host round trip, about half of a 1M commands/s
       contract.
     - high
     - Admission separated from fetch. A queue is admitted at its contract
       spacing while its fetch is outstanding, and one fetch reads every
       admitted entry.
     - unit_regulator, reg_arb_dr13 (one command per 575 cycles),
       top_single_queue_contract
   * - DR-14
     - Shared reserved fetch and command tags run out when the admin queue
       and some urgent queues are busy, and other grants wait ahead of the
       urgent one, breaking the 64-cycle target.
     - high
     - Each enabled admin or urgent queue holds one fetch tag and eight
       command tags. At most eight urgent SQs. A class with an empty pool is
       masked from admission.
     - top_lat_doorbell_urgent, unit_fetch_parse (shared fetch tags
       exhausted)
   * - DR-15
     - Reads split at 512-byte host boundaries and at chunk boundaries
       average 455 bytes with an unaligned PRP1, so 64 tags reach only
       14.4 GB/s.
     - medium
     - Reads split only at 512-byte host boundaries. A read that crosses a
       chunk boundary lands in two slots.
     - top_unaligned_prp1, top_data_read_tags
   * - DR-16
     - The fetch-outstanding flag clears when the read returns. The next
       fetch starts from a head parse has not yet advanced and fetches SQEs
       twice.
     - medium
     - The fetch stays outstanding until parse has finished its last SQE.
     - model_queue_msg_sq2, top_queue_size_two_wrap
   * - DR-17
     - A Read whose PRP list read fails has no rule for its other chunks, so
       its slots leak and data-done never comes.
     - medium
     - The remaining chunks are dropped, their slots return, and data-done
       follows the last one with Data Transfer Error.
     - top_axi_errors
   * - DR-18
     - The MSI-X entry is read ahead of the message. A table write that
       unmasks the vector in between leaves the PBA bit set and no message.
     - medium
     - Mask, PBA and message decisions for a vector are made at one point.
     - top_msix_mask_coalesce, unit_intr

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-01
     - Sixteen unaligned 8 KB Writes take all 16 write slots for their
       first chunks. Each needs the next chunk's slot for its
       chunk-crossing read, and none can finish.
     - high
     - One write slot is kept for chunk-crossing reads. A Write takes a slot
       for a new first chunk only if another write slot stays free. The
       write slot limit is at least two.
     - unit_data_mover
   * - R2-02
     - A Read fails in the FTL before all chunks are posted. Data-done waits
       for chunks that never come, and the command never completes.
     - high
     - The FTL error completion follows its last posted chunk and ends the
       transfer. The data mover cancels the missing chunks and sets
       data-done once the posted chunks' AWs are accepted.
     - top_ftl_error_read, unit_data_mover
   * - R2-03
     - A controller reset clears AQA, ASQ and ACQ, so a host that sets CC.EN
       again without rewriting them gets an admin pair at address zero.
     - medium
     - AQA, ASQ and ACQ keep their values through a controller reset.
     - top_cc_en_toggle, model_queue_msg_sq2
   * - R2-04
     - One tenant's sixteen 1 MB Writes hold every active place, and another
       tenant's 4 KB Write waits more than 1 ms for one.
     - high
     - The write scheduler gives turns by group, one chunk per turn, and a
       Write can give up its active place after a chunk.
     - unit_data_mover with eight 256 KB Writes, top_write_fairness
   * - R2-05
     - A byte-regulated queue may hold only one uncharged command, so it is
       admitted once per fetch round trip whatever its contract.
     - medium
     - More uncharged admissions are allowed while the byte GCRA would still
       conform with a maximum transfer counted for each uncharged command.
       The charge at parse corrects it.
     - unit_regulator
   * - R2-06
     - Firmware finds an SQ idle and deletes it, and the SQ is admitted in
       between.
     - high
     - A per-SQ stop blocks admission. Firmware stops the queue, waits for
       its in-flight count (admitted but unfetched entries included) to read
       zero, then deletes it.
     - model_pipe_stop, unit_queue_arb, unit_queue_arb_stop_race,
       top_stop_delete_race

Completion queue state in RAM
-----------------------------

The move of CQ size, allocation tail and phase from flops into RAMs read by
the status stage (``doc/completion.rst``, CQ state) was reviewed before its
RTL was written. The reviewer worked back-to-back CQEs on one CQ across a
wrap, a refused firmware completion between two CQEs, the admin CQ full
check with a forwarded tail, CREATE at every offset from two cycles before
to one cycle after the status-stage read, DELETE then CREATE, and
``ctrl_all_clear`` with CQEs in the status and slot stages, and found no
fault. One case was reported as a note.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CQ-01
     - CREATE of a CQ in the cycle a CQE of the old queue is in the slot
       stage clears the committed tail, and that CQE's AW then advances the
       new queue's committed tail to 1.
     - low
     - None in the RTL, because firmware deletes a CQ only after its SQs are
       deleted with nothing in flight. The checker asserts that no CQE is
       owed on a CQ when it is created (``a_create_on_idle_cq``).
     - unit_cpl and unit_cpl_full (a CQ created again while a Flush on it
       is in the join and status stages), every top-level test, with the
       checker bound

Firmware data tasks
-------------------

The slot window and the data tasks were reviewed before their RTL. The
faults below were fixed in the specification first.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FT-01
     - Every task dispatched ``okn_prp`` again, which dropped the list
       position and offered the list's first windows. A 128 KB Get Log Page
       sent as 32 tasks missed the window cache on nearly every task, and
       each miss held the PRP engine, and with it the fast-path lookups of
       every tenant, for a host round trip. The unused offers stayed marked
       as fetched ahead and closed the cache to dispatch offers.
     - high
     - A task that continues its command's list position keeps it, and
       task dispatches offer no windows. Every task now goes to ``okn_prp``
       before the data mover, which fetches and holds the windows of its
       pages without holding stage B, and the data mover takes the task
       only once they are present (`Firmware task windows`_).
     - unit_prp_tasks, unit_fw_mailbox (list positions, tasks wait for the
       window report), unit_data_mover (tasks), top_fw_ft01_read_stream
   * - FT-02
     - Device-to-host task writes carried AWID 0. A vendor command on an
       I/O queue whose CQ has another vector has its CQE on a different ID
       from its data, and the bridge model's ordering check fails it. The
       B-response wait alone relies on a visibility rule the host port does
       not state.
     - medium
     - Task writes carry the AWID of the command's CQ, taken from a per-tag
       AWID RAM written at dispatch. The wait for B responses stays, for
       the error report.
     - unit_fw_mailbox (AWID in the dispatch), unit_data_mover (tasks)
   * - FT-03
     - A change of FW_SLOT_LIMIT broke the 32-slot sum that keeps a slot
       free for chunk-crossing reads. Lowered while firmware held slots,
       the FTL took its old share back on top of them. Raised while the FTL
       held all its grants, firmware took the last free slot.
     - medium
     - The FTL is capped at its limit minus the larger of FW_SLOT_LIMIT and
       the slots firmware holds, and SLOT_ALLOC is served only while the
       FTL holds no more than its share.
     - unit_stage_buf (FW_SLOT_LIMIT raised while the FTL holds grants,
       FTL cap and SLOT_ALLOC checked against a model); the lowered case
       under a Write load is not run
   * - FT-04
     - A completion posted while a task of its tag was in flight let the
       tag be freed and dispatched again under the running task, which then
       cleared the new command's data mover state.
     - low
     - CPL_POST answers SLVERR while a task of its tag is in flight.
     - unit_fw_mailbox
   * - FT-05
     - The event register takes the lowest ready task entry, so done events
       did not leave in the order the tasks finished, as the specification
       said.
     - low
     - The specification now leaves the order between tasks free.
     - no test needed (the order is free)
   * - FT-06
     - FW_SLOT_LIMIT reset to 0. Right after ``rst_n`` the FTL took all 16
       grants before firmware could write the limit, and an idle FTL never
       returns one, so SLOT_ALLOC read zero and an Identify sent before any
       I/O queue existed never completed.
     - high
     - FW_SLOT_LIMIT resets to 4, so the FTL is capped at 12 grants from
       reset and firmware always has its reserve. Firmware that raises the
       limit gets the extra slots as the FTL returns grants.
     - unit_slot_boot (the FTL takes every grant and holds it, firmware
       writes FW_SLOT_LIMIT 4 and allocates four slots)

Firmware task windows
---------------------

The change that makes a firmware task wait for its PRP list windows in
``okn_prp``, instead of missing in the engine's pipeline, was reviewed
before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - TW-01
     - Tasks in PREP and READY at a controller reset keep their state. The
       registers load them after the clear, so ``okn_prp`` holds an entry
       that is never released, and the data mover runs a discarded task on
       a slot the clear returned to the pool.
     - high
     - Discarded entries are not live, and the registers and the window
       report consider live entries only. Both valids are low in the clear
       cycle.
     - unit_fw_mailbox (one task in each of PREP, WAIT and READY at the
       clear, a new task right after it), unit_prp_tasks (clear with two
       tasks waiting, new tasks at once)
   * - TW-02
     - A task whose pages are in two windows, or behind a chain, waits two
       or three host round trips, not the one stated.
     - medium
     - None in the RTL. Other tenants are not held, so we state the bound
       of three list reads in a row and measure it.
     - unit_prp_tasks (946 cycles at a 300-cycle host latency)
   * - TW-03
     - The chain window a probe parks on is not held. After an ages sweep
       it is the next victim when it fills, and under a steady miss load
       the probe can lose it every time.
     - medium
     - The chain window is held as well. An entry holds at most three
       windows and ten stay with the fast path.
     - unit_prp_tasks (tasks beside a paced fast-path list, with
       ``a_held_windows_bounded``)
   * - TW-04
     - The registers take the lowest entry in their state, so a task in a
       high entry can wait as long as lower entries keep filling.
     - medium
     - Both registers pick round the table from the entry after the one
       loaded last. A task waits for at most seven loads of each.
     - unit_fw_mailbox (every task case, with random ready on both
       ports). No test forces a long run of lower entries.
   * - TW-05
     - If the entry were released at the hop of the data mover's request
       for the last page, the window behind the hop could be taken in the
       cycle before its lookup.
     - low
     - The release is made at ``b_done`` of that request only. The checker
       asserts that a lookup of a task between its window report and its
       done never misses (``a_task_lookup_never_misses``), whichever pages
       the data mover asks for.
     - unit_prp_tasks (pages on both sides of a chain), unit_prp
   * - TW-06
     - If ``okn_prp`` and the data mover disagree on the page k + 1 test at
       the page end, a page is held and never looked up, or looked up
       unheld.
     - low
     - The test is stated once as PRP1 offset + bytes > 4096.
     - unit_prp_tasks (offset 200h with E00h and E04h bytes)
   * - TW-07
     - A probe can wait in stage B for the cursor write port, and behind a
       fast-path miss in stage B, which the note did not say.
     - low
     - The note says so.
     - unit_prp_tasks (tasks beside fast-path traffic and hops)
   * - TW-08
     - ``prp_mbx_task_ready`` could be high in the first cycle after reset.
     - low
     - The ready includes the unit's live flop
       (``a_task_ready_after_reset``).
     - unit_prp, unit_prp_tasks
   * - TW-09
     - A reload dispatch clears the started bit of its tag, so offers of
       the tag's previous fast-path command that still wait in the ahead
       queue can allocate windows that no lookup reads.
     - low
     - A probe sets the started bit after the reload clears it, so a
       task's probes make the old offers stale. The same case with a
       fast-path command reusing the tag is a known limit of the data
       path note.
     - none forces the case
   * - TW-10
     - In top_fw_cc_en_tasks the drain is over before firmware acknowledges
       the reset, so the abort request falls 5 cycles after the acknowledge
       write starts, while its B response takes 3 to 5 cycles with random
       BREADY. The testbench looked for the request only after the B
       response, so on seed 3 it missed the fall and held the mailbox for
       400,000 cycles, and the done events of the discarded tasks timed out.
     - low
     - Testbench only. The fall is watched from the start of the write and
       the slot is read on the read channel meanwhile. The RTL is unchanged.
     - top_fw_cc_en_tasks (seeds 1 to 5)

Regulator reopening
-------------------

The regulator was changed so that an admission reaches the pipeline in its
own cycle and its release reaches the port soon after. The change was
reviewed before its RTL was written, with the verdict write at stage 8.
Synthesis later moved the byte release count into a stage of its own, so
the verdict is written at stage 9 and a group can be admitted every 14
cycles.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-01
     - A group admitted every 16 cycles has a background operation issued
       a cycle after each verdict write, and the next admission cancels it
       at stage 6. Its charges go back to the sums every time, so u only
       grows, the byte contract blocks after about 20 admissions and the
       rate falls to about 0.90 of contract. With the byte contract off
       the charge sums saturate.
     - high
     - An admission takes the group's charge sums, and also the charges of
       a background operation it cancels, and applies them with the byte
       GCRA. A cancelled operation's parameter and sweep refresh flags are
       raised again.
     - unit_reg_arb_rate_tau0_short (T_s 14, 16 and 20 with byte
       contracts), unit_reg_arb_rate_many (eight groups at T_s 20)
   * - R3-02
     - A refresh after tau_s was tightened has its verdict write in the
       cycle where the equality test matches the old release. If the set
       won, the group would open under the new contract at once.
     - low
     - The verdict write has priority over the equality set in its own
       cycle.
     - unit_regulator (tightened limit at offsets around that cycle)

Queue state RAMs and page-crossing fetch
----------------------------------------

The change that moved the per-queue pointers and counts into RAMs and let a
fetch cross the SQ page end was reviewed before its RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - QS-01
     - CREATE did not write the level flops. After a reset every CQ room
       level is zero, so the first I/O SQ on a new CQ is never eligible. An
       SQ deleted with rung entries keeps its entries level through a new
       CREATE and admits entries the host never wrote.
     - high
     - SQ CREATE writes the entries level, unfetched and own tag counts to
       zero. CQ CREATE writes the head to zero and the room level to
       min(8, size).
     - model_queue_ram, unit_queue_arb_recreate
   * - QS-02
     - One queue at 2 us host latency gets at most eight commands per fetch
       round trip, which is longer than 8 x 144 cycles, so a contract of
       one command per 144 cycles is not carried within 0.5%.
     - medium
     - None in this change. A second fetch per queue on the same fetch tag
       would remove the limit but changes the tracker and the done report.
       The round trip and the contract it carries are stated in the fetch
       note, and the case is a known issue.
     - top_single_queue_contract_144 (known issue)
   * - QS-03
     - Q_INFLIGHT reads the count RAMs without a bypass. A first write in
       the read cycle set the written bit before the data was used, so the
       read showed the old word of an earlier queue.
     - low
     - A word counts as zero when its written bit was clear in the read
       cycle or is clear in the use cycle.
     - unit_queue_arb_recreate (Q_INFLIGHT after CREATE),
       top_inflight_first_admit (the read swept across the first admission
       of a recreated SQ; the ports do not show whether the old word is
       still in the RAM when the read meets the write)
   * - QS-04
     - The bridge model failed every split fetch as an ARID reused while
       outstanding, and the reg_arb fetch model still issued the rest of a
       page-crossing batch a round trip later.
     - low
     - The bridge model accepts a second read on an SQE fetch ID that starts
       at the 4 KB page end of the outstanding one and checks same-ID order.
       The one-queue regulator case models the split fetch.
     - top_single_queue_contract, top_many_queues, reg_arb_dr13
   * - QS-05
     - CC.EN cleared between the two reads of a split fetch. The second
       read is never accepted and the tracker never sees its last entry.
     - low
     - Stated in the fetch note. The tracker and its tag are freed by the
       final clear, and the queue fetches normally after re-enable.
     - model_queue_msg_split, top_split_fetch_cc_en (CC.EN cleared 2 to 16
       cycles after a batch that crosses the page end; at 6 cycles only the
       first read went out)

Regulator background pick
-------------------------

The background pick of the regulator was restructured to meet timing under
the area script, and the new pick was reviewed before its RTL was written.
The reviewer found the pick equivalent to the one before in every cycle
without a controller clear, with the same outcome in a clear cycle, and
reported the points below.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - BP-01
     - A held pick in a clear cycle. The note said both that the held pick
       does not issue and that the pipeline drops the issue, which are
       different designs. The row for a clear with operations in flight
       said nothing is written, but a state word can be written in the
       clear cycle.
     - low
     - The note says that ``issue_valid`` is gated by the clear, and that a
       state word written in the clear cycle is never used because the
       clear marks every group's state as cleared.
     - unit_regulator (controller reset), top_cc_en_toggle,
       top_reset_mid_traffic
   * - BP-02
     - The exclusion of the held pick from the candidates waited for the
       reduce of its ready flag and the admission valid, ahead of the
       seven-level search.
     - low
     - The candidates leave out the held pick bit by bit (ready, one-hot,
       valid and no admission), and the reduce is used only for the
       issue.
     - ``ABC_AREA=1 syn/run_flow.sh unit okn_regulator`` and the speed
       script run (see the implementation note)
   * - BP-03
     - An admission of another group in the cycle the held pick would
       issue. Leaving the held pick out of the candidates in that cycle
       would cost its operation a cycle.
     - low
     - The held pick stays a candidate in that cycle, as stated in the
       note.
     - unit_regulator (held pick case: an admission forced in each cycle
       from a parameter write to six cycles after it delays the refresh
       by exactly one cycle once)
   * - BP-04
     - Reset values of the new flops and the rotation after group 63 were
       not given.
     - low
     - The start mask resets to all ones and is kept through the clear,
       the held pick resets to invalid, and an empty mask after group 63
       starts the search at group 0.
     - unit_regulator (64 groups, background operations wrap past group
       63), make gate (reset check)

Write turns for tasks and registered dispatch
---------------------------------------------

Two changes to the data mover were reviewed together before their RTL was
written. Host-to-device tasks got a member of their own in the Write round
robin, where they had been queued as group 0, and the dispatch into the
per-tag bits and context RAMs was registered to meet 1739 ps. The reviewer
checked every row of the readers table against the surrounding units and
found the stated cycles correct. The faults below were fixed in the notes
first.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DM-01
     - The note did not say what the dispatch register holds. A context
       write in D+1 that took the task fields from the port would see no
       task, so a host-to-device task of chunk 3 would run as chunk 0 of a
       fast-path Write, fill no part of its slot and still report success.
     - high
     - The register holds every field of the dispatch, the task bit, first
       chunk and slot included, and every write in D+1 takes them from it.
     - unit_data_mover (tasks, and dispatch_next with a task taken right
       before and right after a parse dispatch)
   * - DM-02
     - The active-bit clear and the cancel bypass named the done output
       register's tag without its valid. That tag stays after the valid
       drops, so a cancel of a later command on the same tag would be
       ignored and the command would never complete.
     - medium
     - Both rules apply only while the output register is valid.
     - unit_data_mover (dispatch_next, cancel of a reused tag whose done
       was the last one loaded, and cancels in the cycles a done is loaded
       and sent)
   * - DM-03
     - The D+1 write needs ``nvme_ftl_cmd`` and ``parse_dm_write`` of a tag
       to leave parse at least a cycle after its dispatch, which nothing
       stated. An FTL post in the dispatch cycle would be planned with the
       previous command's context.
     - medium
     - The rule is stated as a requirement on ``okn_parse``, and the bound
       checker asserts that no context or group read meets the write of
       the dispatch register, except the bypassed group read.
     - unit_data_mover (dispatch_next, Read posts and Write enqueues in
       D+1), and the checker's a_rd_post_after_dispatch,
       a_write_enq_after_dispatch, a_ctx_read_after_dispatch and
       a_dev_ctx_read_after_dispatch in every data mover and top-level run
   * - DM-04
     - The first-error rule did not say when the test is made. Tested as a
       report is raised, a second report a cycle after the first would set
       both bits, and the later Invalid PRP Offset would win.
     - low
     - The test is made in the write cycle against the bits then.
     - unit_data_mover (error_order, two reports of one Write forced onto
       the report nets in consecutive cycles)
   * - DM-05
     - The note did not say whether the new registers are cleared. A
       dispatch register loaded in the clear cycle could start a turn
       after the clear in a slot the clear had returned.
     - low
     - The dispatch, error and enqueue registers are reset by ``rst_n``,
       cleared by ``ctrl_all_clear``, and write nothing from the clear
       cycle.
     - unit_data_mover (quiesce, reset). A dispatch in the clear cycle is
       not forced, since none is sent under quiesce.
   * - DM-06
     - The task member is number 64, and a group is six bits wide. Passed
       on as group 0, a task turn would compare equal to group 0 in the
       claim logic.
     - low
     - The member index is seven bits, the scheduler returns a task flag
       with every pop, and the group of a task turn is used nowhere.
     - unit_data_mover (task_turns, every pop checked against the
       dispatched group), a_turn_order over 65 members
   * - DM-07
     - The specification bounded a task's reads by chunks of other groups,
       while the scheduler bounds turns. Reads also wait for read tags.
     - low
     - The rule is stated in turns, a given-up turn counts as one, and a
       round with a task waiting has one turn per busy group and one for
       firmware.
     - unit_data_mover (task_turns, turns ahead of each task and task
       turns between two turns of a group)

Regulator allowance after a charge
----------------------------------

A background operation used to cancel the allowance write of the older
operation of its group, so a group whose charge followed each admission
showed an allowance of 1 for 28 cycles after the admission instead of 17.
Only an admission now cancels. The reviewer worked the ordering of the
older allowance write against the newer verdict write, two background
operations of one group, a parameter write in flight, the sweep, an
admission behind the newer operation at every stage, ``ctrl_all_clear``,
the byte overshoot bound and MBS, and found no fault. Two points of
wording were fixed in the note.

Staging buffer request register
-------------------------------

A request register was put between the ports of ``okn_stage_buf`` and its
lane RAM macros, so that every macro input comes from a flop, and the media
return lost one of its two registers to keep the FTL latency at three
cycles. The reviewer worked the landing, FTL post, slot reuse, window,
clear and reset cases through the note and found the ordering argument
sound, since every access is made exactly one cycle after its acceptance.
The faults below concern the layout goal and rules held in other units,
and were fixed in the notes first.

Tag pools at DELETE and CREATE
------------------------------

Two firmware errors upset the shared tag count. A DELETE of a reserved SQ in
the cycle its admission was output returned the admission's own tags twice,
and a DELETE in the cycle of its pick let an admission out to the deleted SQ,
whose commands then returned their own tags as shared tags. A CREATE of an
enabled reserved SQ took 8 tags from the pool a second time and returned
none. While working these cases we also found that an urgent CREATE with
fewer than 8 free tags left the pool below zero while the new SQ could still
use its own tags, so up to 8 commands per such CREATE went past
``NUM_CMD_TAGS``. The fix (``doc/queue_arb.rst``, Tag pools) was reviewed
before its RTL was written. The reviewer confirmed the return arithmetic for
DELETE and CREATE against P3, P4, P5 and R1 in the same and adjacent cycles,
and reported the faults below.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RA-01
     - An admission sampled from the older allowance, written after a
       charge was taken but before that charge's verdict write. The note
       did not say why the older allowance is still safe.
     - low
     - The note says that a charge can only raise the byte allowance at a
       given time of use, that the sweep changes no verdict, and that a
       parameter refresh gates the group until its own verdict write.
     - unit_regulator (allowance after a charge, burst and rate checks of
       every other case)
   * - RA-02
     - The cancel table still read as if a background issue cancelled.
     - low
     - The note says above the table that only an admission cancels, and
       when a background operation can issue.
     - unit_regulator (allowance after a charge: a charge 0 to 14 cycles
       after an admission leaves the allowance return at 17 cycles)

   * - SB-01
     - After clock tree synthesis the 720 macro inputs each see one clock
       to Q of a flop against the 50 ps macro hold time. If the macro
       clock pins are reached later than the flops, every pin needs hold
       buffers, and hold repair gave up on these pins before.
     - medium
     - The note states that hold at the macro pins is left to the layout,
       which must report the worst hold slack at the lane RAM pins on its
       own, and names the flow change (flops placed with their macro) if
       it fails.
     - ``make unitpnr UNIT=okn_stage_buf``, not yet run on the register.
       Before clock tree synthesis, OpenSTA at BC on the unit netlist finds
       705 of the 720 pins failing by at most 7.2 ps.
   * - SB-02
     - The host latency of three is required by the data mover's return
       FIFO, which is pushed without a room test. A later added cycle
       would be caught only by the data mover tests, not where the latency
       is made.
     - low
     - The buffer checker asserts the read latency of each port, and the
       note names both properties beside the rule.
     - unit_stage_buf (``a_host_read_due``, ``a_ftl_read_due``,
       ``a_win_read_due``), and ``a_meta_room`` in unit_data_mover and
       every top-level run
   * - SB-03
     - The readies that depend on the other side's valids make a path from
       ``ftl_buf_req_valid`` through ``buf_dm_req_ready`` into the data
       mover. The unit SDC gives it the feedthrough budget in the staging
       buffer and 35 % of the period in the data mover, so no unit run
       times it whole.
     - low
     - The note states that these paths cross two units and are timed only
       by ``make synth``. They are not changed by the register.
     - ``make synth`` (last run before the register, no failing
       endpoint), not run again on the register
   * - SB-04
     - The slot window text said a response comes after the buffer accepts
       the access, which reads as if a read could be answered before its
       data returns.
     - low
     - A write is answered after acceptance and a read after its data has
       returned.
     - top_fw_cc_en_tasks (a window read of a row written through the
       window before the clear), top_fw_identify and top_fw_to_device
       (slots filled through one port and read through the other)

   * - QT-01
     - A CREATE meets an SQE read of the SQ that waits for AR or is in
       flight. The CREATE clears the unfetched count, the later fetched
       report wraps it, and the new SQ is never admitted again. The SQEs
       are parsed under the new SQ and complete on its CQ, which reserved no
       room for them.
     - high
     - A CREATE of an SQ that is enabled and not stopped, or has commands
       in flight, is refused with SLVERR by ``okn_ctrl_fsm`` before the
       broadcast, so no unit sees it (see Refused CREATE of a busy SQ).
     - unit_queue_arb_create_busy, unit_queue_arb_tag_accounting, the
       ctrl_fsm and fw_mailbox unit tests, a_create_idle
   * - QT-02
     - Entries admitted and not yet issued when a CREATE arrives are
       dropped by the fetch unit. Their tags and CQ room never return, so
       another SQ on that CQ can stop for good. An SQ on a fetch ready list
       at the CREATE issues a read of zero entries.
     - high
     - As QT-01.
     - unit_queue_arb_tag_accounting (every CREATE of the running SQ is
       refused, none drops an entry, and the pool is whole after each
       case), a_create_idle
   * - QT-03
     - Taking own tags only while the pool is at zero or above stopped the
       admin SQ and every urgent SQ after one urgent CREATE found the pool
       short, against the 64-cycle urgent target.
     - high
     - Each reserved CREATE marks its SQ owed, an owed SQ takes no own
       tags, and every mark is cleared a cycle after the count stage sees
       the pool at zero or above in a cycle without a reserved CREATE.
       SQs created while the pool was whole keep their own tags.
     - unit_queue_arb_tag_accounting (negative pool: an older urgent SQ is
       admitted 4 cycles after its doorbell, the new one only once the
       pool is back at zero), a_owed_no_own
   * - QT-04
     - A CREATE after a DELETE that left commands in flight forgets the
       count RAMs, so Q_INFLIGHT of the new SQ reads the new commands less
       the old ones released after it, wrapped in 11 bits, and may never
       read zero again.
     - medium
     - A CREATE is now refused while Q_INFLIGHT is not zero, so the count
       RAMs are forgotten only when they hold equal counts.
     - unit_queue_arb_create_busy (DELETE with three in flight, CREATE
       refused, then taken with Q_INFLIGHT zero)
   * - QT-05
     - The Queues paragraph said no entry is admitted from the DELETE
       cycle, and the table of requests that meet said an admission in
       that cycle goes ahead.
     - low
     - No entry is admitted after the DELETE cycle, and an admission output
       in it goes ahead.
     - unit_queue_arb_tag_accounting (an admission in P4 in the command
       cycle is kept, none later)
   * - QT-06
     - An urgent SQ created again while eight are urgent is demoted to
       high priority, and firmware gets no sign of it.
     - low
     - None. ``okn_sqe_fetch`` counts its reserved fetch tags the same way,
       and the two units must agree. The interface states the demotion.
     - none
   * - QT-07
     - The pick drop on a CREATE or DELETE of its SQ compares
       ``ctrl_all_qcfg`` with the count stage pick, ahead of the endpoint
       of the worst path of the block.
     - low
     - None in the RTL. The compare starts at a port and is a few levels
       deep, while the worst path runs through the count. The unit is
       synthesized to check that the worst path did not grow.
     - ``syn/run_flow.sh unit okn_queue_arb pnr`` (see the unit note)

Refused CREATE of a busy SQ
---------------------------

A CREATE of an SQ that was running or had commands in flight dropped its
admitted entries without their tags and CQ room, and let a read in
progress complete on a CQ with no room reserved. We now refuse such a
CREATE in ``okn_ctrl_fsm``, on a busy bit that ``okn_queue_state`` forms
on the Q_INFLIGHT port (``doc/queue_arb.rst``, DELETE and CREATE of an
enabled SQ, and ``doc/registers.rst``). The change was reviewed before its
RTL was written. The reviewer worked the last release against the busy
read, Q_QID right before Q_CMD, STOP then CREATE, DELETE with commands in
flight, CC.EN rising with a CREATE of the admin SQ waiting, and a
controller reset around the handshake, and found no way for a busy SQ to
be created. The points below were reported.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - QC-01
     - A CQ with completions owed is deleted and created again, or created
       while enabled. The reserve RAM of the CQ is forgotten and the
       completion unit restarts its tail and phase, so the owed CQEs land
       on the new CQ with no room reserved and can overwrite entries the
       host has not consumed.
     - medium
     - Not fixed in the RTL. The interface states the outcome and that
       firmware deletes or creates a CQ only when every SQ that names it
       is idle. A refusal on the reserve pointer against the CQ tail, like
       the SQ check, is listed as a known issue.
     - none (known issue)
   * - QC-02
     - A queue command while the controller is not ready is dropped and
       answered OKAY, while a refused CREATE is answered SLVERR, and the
       interface did not say so.
     - low
     - The interface states that such a command is dropped with OKAY and
       that firmware learns of it from the reset event.
     - ctrl_fsm unit test (commands while disabled are neither broadcast
       nor refused)

Write slot limit lowered under load
-----------------------------------

Crossing allocations in ``okn_stage_pool`` now run against a crossing
limit that follows the write slot limit only once fewer write slots than it
are held, and the FTL cap shrinks by the difference meanwhile
(``doc/interface.rst``, FTL protocol, Slots). The change was reviewed
before its RTL was written. The reviewer worked six carried Writes at a
limit lowered from 16 to 2, a lowering followed by a raise, a raise below
the slots held, a lowering and an FTL limit raise in one SLOT_LIMITS write,
a new chunk in the cycle the count first falls below the new limit, a
clear, ``rst_n``, limit 1 and a constant limit, and found that the Writes
under way drain and that no Write started after the lowering is carried at
the old limit. The point below was reported.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WL-01
     - With limits 16/16/4, the FTL holding 12 grants and Writes holding
       14 slots, firmware writes a write limit of 2 with an FTL limit of
       30, then FW_SLOT_LIMIT 18. The firmware share test still passes, so
       firmware takes the slots the FTL releases until none is free, and
       the next crossing read waits for good.
     - medium
     - The firmware share test also takes off the crossing limit's excess
       over the write limit, so writes, FTL grants and firmware slots
       never exceed the two limits together.
     - stage_buf unit test (pool model with the excess in the share test)

Doorbell writes held for invalid doorbell events
------------------------------------------------

The doorbell path used to push invalid doorbell events into a small FIFO
that never stalled, so a mailbox FIFO left full by slow firmware lost
events. BAR0 now holds a doorbell W off while the queue arbitration has no
room for the events its doorbells may raise, through a ready flop that
counts every doorbell in flight against an eight-entry FIFO (Queue state
and arbitration, Doorbells). The change was reviewed before its RTL was
written. The reviewer worked the bound cycle by cycle with the FIFO full
and nearly full, 45 invalid doorbells with no pops, a controller reset
with the stages full and a W in the clear cycle, the first cycle after
``rst_n``, an AW alone while ready is low, and CC.EN cleared behind a held
W, and found no lost event and no hold with an empty FIFO. The points below
were reported.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DB-01
     - Four events wait in the doorbell FIFO with the mailbox not taking
       them, and valid doorbells are offered every cycle. One W in five is
       held although half of the FIFO is free, so the proposed rule that a
       valid doorbell is never held while there is room was false.
     - low
     - The interface now states an observable rule: a doorbell write is
       held only while four or more invalid doorbell events wait in the
       block. The ready flop takes the pop of its own cycle into account,
       so the FIFO level alone gives that bound.
     - unit_queue_arb (event hold phase, and the bound checker on every
       doorbell)
   * - DB-02
     - Tenant A rings 45 invalid doorbells while firmware is busy. A bridge
       that keeps PCIe ordering holds the read completions of the block
       behind the held W, so SQE fetches and Write data of every tenant
       stop, not only their doorbells.
     - medium
     - Not avoidable under the rule that no event is lost. The interface
       states the cost, with the bridge ordering, and that firmware which
       keeps EVT_POP serviced avoids it.
     - none (stated in the interface)

Write posts after an FTL error completion
-----------------------------------------

The Write post pick read only the cancel bit, which lands three cycles
after ``okn_cpl`` takes the FTL's completion, so a chunk picked in those
cycles was posted after an error completion. The pick now also holds a
record whose tag is at the FTL completion port or was taken there in the
two cycles before (Data path, Write direction). The change was
reviewed before its RTL was written. The reviewer worked the cancel's trip
against the RTL, a pick on the next chunk in the completion cycle and one
cycle later, a post waiting through the completion, a final post racing
the cancel, turns started during the trip, back-to-back completions of two
tags, a success completion, both resets and tag reuse, and found no post
after the completion. The points below were reported.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WP-01
     - The port term of the hold used ``nvme_ftl_cpl_ready``, so a path
       ran from the occupancy compare of ``okn_cpl`` through the tag
       compare into ``retire_post`` and the record flops of the data
       mover. Each unit layout times it only against its own port budget.
     - low
     - The port term uses ``ftl_nvme_cpl_valid`` alone and only the
       registered terms use the handshake. A completion that waits for its
       ready also holds the pick.
     - data_mover unit test (cpl_after_post)
   * - WP-02
     - The proposed checker, no post newly offered for a tag completed in
       an earlier cycle, fails on the first Write that reuses a completed
       tag unless its state is cleared at the tag's next command.
     - low
     - ``a_no_wr_post_after_cpl`` looks back three cycles only, and after
       that tests the cancel bit, which dispatch clears.
     - ``a_no_wr_post_after_cpl`` in the data mover unit and top-level
       runs

List windows of queued chained lists
------------------------------------

A list that starts in the last window of its page has its chain window
fetched at dispatch, and that window was not marked as fetched ahead. The
first sweep of the use bits made it a victim before its command started,
so every queued 128 KB command missed it once at the host latency. The
window is now marked, and the first window counts twice against the places
for windows fetched ahead until its chain is followed. A second change
marks a window done when its command takes the hop there and clears the
use bit of the window that holds a list's last entry, so the windows of
finished lists no longer force sweeps that expose the window a running
command is reading (Data path, PRP lists). Both were reviewed before their
RTL. The reviewer worked lists at entries 510 and 511, a list of two
entries at 510, a follow in the cycle of the command's first lookup, a
demand miss ahead of the follow, a failed or offset chain entry, a first
window taken by a demand miss while its follow waits, ten queued 128 KB
commands, hops that wait for the cursor write port, requests that wait
for response room and task probes that hop, and found no hang or lost
window. The points below were reported.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LC-01
     - A list that starts in window 62 with more than 16 entries has
       window 63 offered at dispatch and marked ahead. The command's first
       hit offers a follow on window 63 while that mark is still set, so
       the window would count twice and the chain window would be marked,
       and a running command would hold three places.
     - low
     - The follow mark keeps the ahead bit of the offer that set it, and
       only a dispatch follow on a window still ahead sets it. A lookup of
       the window clears it. The mark of the chain window and the double
       count take that bit.
     - unit_prp_ahead_after_finish (one of the ten queued lists starts at
       entry 498), top_bw_list_page_end
   * - LC-02
     - Marking the window of a list's last entry done exposes it between
       the two asks of that page. A 10 KB Read at PRP1 offset 100h with its
       list entries at qwords 0 and 1 asks index 2 in chunk 1 and again in
       chunk 2, and an allocation between the asks takes the done window.
     - low
     - The last entry of a list clears the window's use bit instead, which
       places the window behind free and done ones. Only a hop marks a
       window done.
     - none forces the case. unit_prp_ahead_after_finish passes on seeds
       1 to 20 with the change

BAR0 write readies from the hold registers
------------------------------------------

AWREADY and WREADY of the BAR0 slave now come from its AW and W hold
registers alone. The reviewer worked the first cycle after ``rst_n``, AW
leading W by one cycle on every write, three AWs ahead of their Ws, Ws ahead
of their AWs, a doorbell hold from the first of a run of back-to-back
writes, three B responses owed, an MSI-X table write that meets a waiting
table read, and a CC write held by owed responses. In each case every write
took effect in the same cycle as with the earlier slave, and no doorbell
followed a cycle with ``arb_bar_db_ready`` low. No fault was found. The
sentences of the specification that tied the doorbell latency and the
doorbell-before-RDY row to the W handshake were restated from the cycle a
write takes effect.

Interrupt settings registered at the unit port
----------------------------------------------

``okn_intr`` now registers the aggregation settings and the tick period
where they enter the unit. The reviewer worked the first cycles after
``rst_n``, INTR_TICK lowered below the running count, a clear, a VEC_COAL
pulse against a CQE of the same vector decided one cycle before to two
cycles after it, a vector number past the table, and a time set to 0 while
the vector is armed. The settings apply one cycle later than before, the
first tick after ``rst_n`` comes one cycle later, and the CQE path is not
changed. No fault was found.

Registered push of the fetch ready lists
----------------------------------------

``okn_fetch_queue_list`` registers the admission push and links it a cycle
later, showing it as the head of an empty list meanwhile, and the requeue of
a finished fetch no longer reads the admission port. The reviewers worked
pops, pairs of pushes and stale tail links through the list at counts 0 to
2, an admission in the done cycle of its own queue with and without entries
pending, an issue held back for one cycle, and the doorbell latency. They
found no fault. The one change of behaviour is recorded below.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - RL-01
     - An admission of queue A and the requeue of queue B in the same cycle
       now enter the list as B then A, where they entered as A then B.
     - none
     - None needed. The entries of B were admitted before those of A, so
       the list keeps admission order, and A waits at most one fetch more.
     - fetch_parse unit suite, top_lat_doorbell_urgent

Host port input registers
-------------------------

The two muxes were changed so that no request ready depends on another
source's valid (Host memory port). The change was reviewed three times
before it was committed, with cases of a full AWID, stuck data AWs, CQE and
MSI-X bursts, the drain and ``rst_n``. The last review, of the offer made a
cycle ahead, the take in the first cycle of quiesce and the registered
response, found no fault. The points below were reported earlier.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - HP-01
     - With a two-entry input register per write source, a request is
       accepted before it is picked. The last data AW of a Read on an AWID
       with all 64 records in use is accepted and waits, its data-done
       raises the CQE, and that CQE waits at the head of the completion
       register for the data AW. A CQE of another AWID behind it waits for
       the first B of the full AWID, about a host round trip, where it
       would go out in 7 cycles otherwise.
     - medium
     - The write mux keeps a one-entry copy of each request and picks among
       the copies, and the pick is the handshake. Nothing is accepted
       before it is picked, so data-done, the CQE and the MSI-X request
       follow the AW they depend on, as before the change.
     - unit_axi_wr_mux (a request is never taken in the cycle it
       appears, completion not taken over a waiting interrupt),
       top_cqe_back_to_back, top_mix_stress
   * - HP-02
     - The MSI-X request is raised on the CQE take, which is now a cycle
       later than the CQE's valid, and the message itself is also taken a
       cycle after its valid. CQE AW to MSI-X AW on the host port becomes 3
       cycles, not 2.
     - low
     - None in the mux. 3 is within the limit of 4, and the figure is
       given as measured.
     - top_lat_msix

Completion inputs and the Write post pick at the port budget
------------------------------------------------------------

Three changes move a port path by a cycle so that ``okn_cpl`` and the data
mover meet the unit port budget. The firmware and parse completions of
``okn_cpl`` wait in holding registers when the FTL wins, so their readies
come from flops, and the CQE event to ``okn_intr`` is registered. The Write
post pick registers its tag and cancel bit, the hold covers F to F+3, and
a record is cleared a cycle after its post (Completion, Input stage; Data
path, Write direction). The rule of the FTL protocol for Writes is
unchanged. The reviewer worked FTL, firmware and parse completions offered
together for several cycles, room running out while entries are held, a
held completion at ``ctrl_all_clear``, an error completion in F with the
record picked and with a post already valid, a new pick in F+2 and F+3,
the next chunk created while its predecessor retires, and a slot created
again in the cycle of its registered clear, and found no lost or late
completion and no post after the completion. The point below was reported.
A second review covered the shared ports of the data mover top (owner
flops for the PRP, buffer and done ports, registered slot frees and
cancel done, the task holding register), the Write enqueue ready during
quiesce and the late occupancy release of ``okn_cpl``. It worked a cancel
meeting the Read's done in each of three cycles, two cancels in
consecutive cycles, a task beside two parse dispatches in a row, an
enqueue during quiesce with a turn pending and a slot freed and granted
again, and reported no fault.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PB-01
     - The registered CQE event adds a cycle from the CQE AW to
       ``okn_intr``. If the write mux also registered its acceptance and
       the CQE event followed that, CQE to MSI-X would reach 5 cycles
       against the limit of 4.
     - low
     - None here. The write mux keeps acceptance at its pick, so only
       this flop lies between the CQE's acceptance and ``okn_intr``, and
       CQE to MSI-X is 3 cycles. It is measured again on the merged RTL.
     - top_lat_msix

Mailbox at the controller clear, and port registers of the mailbox and slot pool
---------------------------------------------------------------------------------

Two changes were reviewed before they landed. The first ends every mailbox
request that waits on another unit at the controller clear (completion
posts, queue commands, slot window accesses and SLOT_ALLOC). The second
registers the mailbox read address a cycle before its decode, gives each
event source a register of its own, and registers the slot pool's returns
and limits. The reviewer worked posts through the drain and the clear, a
handshake in the clear cycle, window writes and reads waiting at the clear,
the window order of a read against a waiting write, a limit write followed
by SLOT_ALLOC, a return in the clear cycle, parked done events after the
reset event and the invalid doorbell hold. The points below were reported.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - MR-01
     - With CC.EN set again during the drain, a CPL_POST whose AW is
       accepted one cycle after the CTRL_ACK[0] write's B executes in the
       cycle after the clear. It is taken by ``okn_cpl`` and written to the
       new admin CQ, and firmware cannot tell which side of the clear its
       post fell on.
     - low
     - A flag set by ``ctrl_all_quiesce`` and cleared when the admin SQ is
       loaded at the next enable answers every post of that window OKAY
       at once and never offers it.
     - unit_fw_mailbox (posts after the clear, before and after the admin
       SQ load)
   * - MR-02
     - With the read decode a cycle after AR, "a SLOT_ALLOC read in the
       clear cycle" no longer names the AR cycle.
     - low
     - The specification gives the AR cycle (two cycles before the clear).
     - none forces the case
   * - MT-01
     - A registered return left valid across the clear would free its slot
       a second time in the cycle after the clear.
     - low
     - The clear empties the three return registers.
     - none forces a return in the clear cycle. top_mix_stress and
       top_reset_mid_traffic reset under traffic
   * - MT-02
     - The mailbox notes still gave the WIN_DATA port in the cycle after
       AR and the tag flop loading at AR.
     - low
     - Both are stated from the decode cycle.
     - review of the text

List windows passed, the regulator lead bound and covered CQEs
--------------------------------------------------------------

A PRP list window is now marked done only once its command has moved past
it, the window a command is reading is marked open and taken last, and a
command's done closes its windows (Data path, PRP lists). Before, a window
was done when a lookup read its last entry, so with a PRP1 offset the next
chunk could miss on the same entry after the window was taken, and a Read
waited a host round trip at the head of the Read ring. The rule was
reviewed before its RTL, and each version of it again. The reviewer drove
``okn_prp`` as the data mover does from a scratch bench, with lists at
every entry of a window, offsets 0 and 100h, chains, task streams that
reload at random chunks, stopped Reads and slow lists, and counted list
windows read twice for one command. The points below were reported.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - PW-01
     - The last page was said to be asked by two chunks when the PRP1
       offset is not zero and the offset plus the length modulo 4096 is
       between 1 and 4096. A 16 KB or 128 KB transfer at offset 100h asks
       its last page once, so its last window was never marked done, and
       beside a task stream the windows of the task's list were read
       again. At offset 200h a 15,872-byte transfer asks it twice although
       the sum modulo 4096 is 0.
     - medium
     - The condition is the data mover's own test: offset not zero,
       length not a multiple of 4096, and offset plus the length modulo
       4096 at most 4096.
     - unit_prp_window_once (16 KB and 128 KB at 100h, 15,872 bytes at
       100h and 200h, every window done at the end)
   * - PW-02
     - With every window current, one miss sweeps twice and every
       candidate is old at once. Three 128 KB lists at offset 100h served
       a chunk each in turn beside tasks that reload at random chunks:
       chunk 5 of one list reads page 6 last, a probe sweeps twice, a
       prefetch takes the window, and chunk 6 misses on page 6 for a host
       round trip.
     - high
     - The window each command is reading is marked open and is taken
       last, after windows fetched ahead. A window fetched by a hint and
       not yet looked up can still be taken after a double sweep (Data
       path, Known limits).
     - unit_prp_window_once (both pages of a chunk back to back, a full
       cache). Open for interleaved lists beside tasks that reload
   * - PW-03
     - Offers never sweep. After sixteen Reads stopped by an FTL error
       after chunk 0, each leaving a window neither done nor old, a Read's
       dispatch offer cannot be placed, and its first request misses
       (about 1,160 cycles against 4) once its FTL posts chunk 0. At the
       top the Read took 7,927 cycles against 6,770 alone.
     - medium
     - The data mover's done of a fast-path command marks every window
       of its tag done and drops its marks, so a stopped command's windows
       go at once.
     - unit_prp_window_once (sixteen stopped Reads and their done, then a
       Read asked 5,000 cycles after dispatch, within 6 cycles)
   * - PW-04
     - The window-once case used 16,128 bytes, which is not a whole
       number of blocks and cannot reach the data path.
     - low
     - 15,872 bytes at 100h and 200h.
     - unit_prp_window_once
   * - PW-05
     - The text called old the windows not looked up (allocation also
       marks), said any miss retries in the next cycle (a probe parks),
       gave follows a queue, had a Read miss at dispatch, and did not say
       what the controller clear does to the new state.
     - low
     - Sentences corrected.
     - review of the text
   * - PW-06
     - The asked-again mark did not say which reads set it, which tier a
       window both done and marked is in, or what happens when the
       delayed clear from the read of page k at the end of a window meets
       the set from the read of page k + 1 at the start of the next, one
       cycle later (one chunk in eight at an offset).
     - medium
     - Only entries that two chunks ask for set the mark, done wins, a set
       in the cycle of the delayed clear stays, and probes neither set nor
       clear.
     - unit_prp_window_once (both pages of a chunk back to back)
   * - PW-07
     - Two 128 KB lists at 100h at a chunk every 8,000 cycles (six
       windows) beside tasks that reload at random chunks of a 1 MB list:
       each task leaves its probe window and two hint windows current and
       not done, the timer makes the lists' hint windows old, and 87 of
       them are taken and read again (28 once a task's release closes and
       ages its windows). The known limit says this needs more than 16
       windows.
     - medium
     - Partly. The release of a task entry closes its windows, and the
       known limit names the condition. A hint window not yet looked up
       can still be taken after a double sweep (Data path, Known limits).
     - open (slow lists beside reloading tasks)
   * - PW-08
     - The protecting mark (the open window) ends at a timer tick 16,385
       to 32,768 cycles after the last read, sized for Writes at the link
       rate. A Read's next chunk waits for the FTL and a Write's for a
       released slot, neither bounded. With the lists of PW-07 at a chunk
       every 40,000 cycles, 113 windows are read again, among them the
       window a list read last, taken by a probe after the tick, when the
       next chunk asks the same entry.
     - medium
     - The data mover's done of a fast-path command marks the tag's
       windows done and clears its marks, so a window stays open for as
       long as its command runs. The timer only ages. A checker assertion
       holds that no request of a tag follows its done until the tag is
       dispatched again.
     - unit_prp_window_once (stopped Reads and their done). Open at the
       top level for slow lists beside reloading tasks

The lead bound of the regulators (Rate regulators in the interface
specification) and the wider charge sums were reviewed before their RTL
against parameters at zero and at their maximum, a byte increment raised
while 1 MB commands are admitted and not charged, charges and releases
after a clamp, the counter wrap, controller reset and 63 groups holding
every admission cycle. The reviewer checked ``okn_gcra`` against an exact
model on 2.2 million vectors and the regulator against a byte model that
includes the bound, and found no fault. The same was done for the covered
CQE rule of the interrupt unit, with CQEs one to eight cycles around their
vector's message, masking and unmasking in that window, thresholds 0 and
1, times 0 and 1, two vectors and controller reset, and no fault was
found. Both are covered by top_byte_tat_lead, top_msix_covered_cqe and
the lead bound and charge sum cases of unit_gcra and unit_regulator and
the covered CQE cases of unit_intr.

CC writes while disabled and shutdown requests
----------------------------------------------

The interface specification now states that only a CC write that sets
CC.EN starts the enable, and that a CC write leaving CC.EN at 0 while the
controller is disabled starts nothing. No test had written CC with CC.EN
at 0 while disabled, so a fault that let any CC write start the enable
passed every test. The new text was reviewed against ``okn_ctrl_fsm`` and
``okn_bar_regs`` with a scratch bench of the two units and a scratch
top-level run. The EN rule held. The points below concern the shutdown
and CFS sentences around it, which were then corrected to state what the
RTL does. No RTL was changed.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CS-01
     - A CC write with CC.SHN 10b after a normal shutdown has reached SHST
       10b starts nothing and sends no event, where the text said that
       writing CC.SHN starts a shutdown in any case.
     - low
     - Text corrected. A CC.SHN write while a shutdown is in force is
       ignored, so an abrupt shutdown after a normal one is not reported
       (listed in the README).
     - unit_ctrl_fsm
   * - CS-02
     - The interface text did not say when SHST returns to 00b. An enable
       from disabled and the clear of a controller reset both end a
       shutdown.
     - low
     - Stated under Enable, shutdown and reset.
     - unit_ctrl_fsm
   * - CS-03
     - A shutdown written during a controller reset, two or more cycles
       before the clear, ends at the clear. Its event still reaches
       firmware and the acknowledge is ignored, so a host waiting for SHST
       10b waits. A write in the cycle before the clear starts after it.
     - medium
     - Fixed (see the next section). A shutdown started during a reset
       outlives its clear.
     - unit_ctrl_fsm (writes at C - 2, C - 1 and C), top_shutdown_in_reset
   * - CS-04
     - CC.SHN 11b (reserved) starts a normal shutdown, where the text named
       01b and 10b only.
     - low
     - Stated.
     - unit_ctrl_fsm
   * - CS-05
     - An MSI-X write error while disabled sets CFS. A later CC write with
       CC.EN at 0 leaves CFS set, and an enable then sets RDY with CFS set
       and admits nothing, where the text said CFS stays clear.
     - low
     - Text corrected to say RDY and CFS keep their values, and what an
       enable does with CFS set.
     - unit_ctrl_fsm
   * - CS-06
     - CC.SHN is read from CC after the byte strobes are merged, so a
       write of the low byte alone starts a shutdown when CC.SHN still
       holds 01b from before a controller reset.
     - low
     - Stated.
     - unit_bar_regs (merged CC value). Not run at the top level
   * - CS-07
     - In the corrected row for CS-03, a shutdown acknowledged before the
       clear reaches SHST 10b during the reset, so "the acknowledge is
       ignored" held only from the clear on.
     - low
     - Row corrected, and replaced since by the fix of CS-03.
     - scratch run only, not in the suite

Shutdown started during a controller reset
------------------------------------------

A shutdown started during a controller reset, by the CC write that clears
CC.EN or by a later one, now outlives the reset's clear and completes,
while one in force when CC.EN is cleared still ends at the clear. A flop
in ``okn_ctrl_fsm`` marks a shutdown requested in DRAIN or by the write
that moves the controller there, and CLEAR ends only an unmarked one. The
text and the planned RTL were reviewed before the RTL was written, with a
scratch copy of the planned unit, ``okn_event_fifo`` as the mailbox FIFO
and a firmware model that follows the reset steps of the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 32 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - SR-01
     - A shutdown that outlives the clear needs its event to reach
       firmware, but the clear empties the mailbox event FIFO. A CC.SHN
       write after firmware's last EVT_POP before CTRL_ACK[0] would have
       its event emptied, and SHST would stay 01b for good.
     - high
     - The event of a marked shutdown is held in ``okn_ctrl_fsm`` until
       the clear is over.
     - unit_ctrl_fsm, top_shutdown_in_reset
   * - SR-02
     - In the plan the held event was left out of the pick but not out of
       the push valid. After a CC write of EN 0 and SHN 01b an empty event
       entered the FIFO every cycle, firmware never found the FIFO empty
       and never acknowledged the reset, so the drain hung.
     - high
     - The push valid is taken from the same held condition as the pick,
       and ``a_event_kind`` in the unit's checker allows only the unit's
       four event kinds at its event port.
     - unit_ctrl_fsm (assertion on), top_shutdown_in_reset
   * - SR-03
     - The plan held every shutdown event through DRAIN and CLEAR. A
       shutdown in force when CC.EN is cleared, whose event was still
       pending (behind a fatal event or a full FIFO), then reached
       firmware only after the clear, with SHST already 00b.
     - medium
     - Only the event of a marked shutdown is held. The text states what
       happens to the event of a shutdown that ends at the clear.
     - unit_ctrl_fsm
   * - SR-04
     - CTRL_ACK[1] names no shutdown. Firmware's late acknowledge of a
       shutdown that has ended counts for a marked shutdown of a later
       reset, whose event is still held, and SHST reads 10b before
       firmware has seen it.
     - medium
     - Not fixed, because it needs a sequence bit in the event and the
       acknowledge. The text says the acknowledge counts for the shutdown
       in force, and the README lists the window.
     - not in the suite
   * - SR-05
     - The order of the shutdown event and the enabled event of an enable
       that takes effect at the clear was not stated.
     - low
     - Stated: the shutdown event comes first.
     - unit_ctrl_fsm, top_shutdown_in_reset
   * - SR-06
     - A random bench of the unit with a model written from the text took
       the cycle of ``bar_ctrl_cc_write`` for the cycle t in which the write
       takes effect. An enable seen in CLEAR then left a marked shutdown in
       force, where the text for a write at C ends it.
     - low
     - The RTL matches the text, because the write pulse comes a cycle
       after the write takes effect. The unit note now gives that offset.
     - scratch bench only, not in the suite
   * - SR-07
     - The cycle C of the clear was defined as the first cycle in which
       CSTS reads RDY 0 and CFS 0, which does not exist for a reset begun
       before RDY was set, or with a fatal pulse at the end of the drain.
     - low
     - C is now the cycle in which the end of the drain has cleared RDY
       and CFS.
     - text only
   * - SR-08
     - While disabled with a shutdown in force, a CC write that sets CC.EN
       with CC.SHN not 00b ends the shutdown and starts none, so the
       controller runs with CC.SHN set. The text did not cover it.
     - low
     - Stated. Not changed, because it predates this fix.
     - scratch bench only, not in the suite
   * - SR-09
     - The text does not give the cycle in which SHST becomes 10b, when the
       enabled event is raised (none comes for an enable cut short in
       LOAD_CQ), the abrupt flag of a shutdown event merged with a later
       request while still pending, or the outcome of CC.EN cleared again
       in C after an enable written during the drain.
     - low
     - Not stated. None of these was changed by this fix, and the last was
       not run.
     - not in the suite
