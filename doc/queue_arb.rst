Queue state and arbitration
===========================

``okn_queue_arb`` decides which submission queue is fetched next and how
many of its entries. It keeps every queue's pointers and counts in flops,
checks the doorbells, reserves CQ room and command tags for each admission,
and applies the regulator verdicts. The unit has three pieces:
``okn_queue_state`` holds the per-queue state and the doorbell checks,
``okn_arb_pick`` is the rotating find-first, ``okn_queue_arb_count`` works
out how many entries the picked queue gets, and ``okn_queue_arb`` forms the
eligibility, picks and owns the shared tag pool.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``ctrl_all_run``
     - in
     - logic
     - admission allowed
   * - ``ctrl_all_clear``
     - in
     - logic
     - controller reset pulse, clears every flop of the unit
   * - ``ctrl_arb_wrr``
     - in
     - logic
     - 0 round robin, 1 weighted round robin with urgent class
   * - ``ctrl_all_qcfg_valid``, ``ctrl_all_qcfg``
     - in
     - ``queue_cfg_t``
     - CREATE, DELETE, STOP and START of SQs and CQs
   * - ``mbx_arb_cfg``
     - in
     - ``arb_cfg_t``
     - class weights and arbitration burst
   * - ``bar_arb_db_valid``, ``bar_arb_db``
     - in
     - ``doorbell_t``
     - one doorbell per cycle at most
   * - ``arb_mbx_event_*``
     - out
     - ``fw_event_t``
     - invalid doorbell events, valid/ready
   * - ``cpl_arb_cq_tail``
     - in
     - ``qptr_t`` per queue
     - CQ tails, for the head doorbell check
   * - ``arb_cpl_cq_head``
     - out
     - ``qptr_t`` per queue
     - CQ heads from accepted doorbells
   * - ``arb_fetch_admit_valid``, ``arb_fetch_admit``
     - out
     - ``admit_t``
     - one admission, no ready
   * - ``fetch_arb_fetched_valid``, ``fetch_arb_fetched``
     - in
     - ``fetched_t``
     - entries that left the admitted-unfetched count
   * - ``cpl_all_release_valid``, ``cpl_all_release``
     - in
     - ``tag_release_t``
     - one command of the SQ has finished
   * - ``arb_reg_admit_valid``, ``arb_reg_admit``
     - out
     - ``group_admit_t``
     - the same admission for an I/O queue, to its group
   * - ``reg_arb_open``, ``reg_arb_allow``
     - in
     - per group
     - regulator verdicts
   * - ``parse_arb_charge_valid``, ``parse_arb_charge``
     - in
     - ``charge_t``
     - byte charge by queue
   * - ``arb_reg_charge_valid``, ``arb_reg_charge``
     - out
     - ``group_charge_t``
     - the same charge by group, one cycle later
   * - ``mbx_arb_stat_qid``, ``arb_mbx_stat_inflight``
     - in, out
     - qid, count
     - commands in flight on one SQ, one cycle after the qid
   * - ``arb_ctrl_inflight``
     - out
     - count
     - commands in flight on all SQs

Queue state
-----------

Every pointer has one writer. The SQ tail is written by tail doorbells and
the SQ admitted pointer by admissions. The CQ head is written by head
doorbells. All pointers are 12 bits and wrap at size + 1.

Two counts are kept beside the pointers so that no queue needs its own ring
subtraction. The entries available on an SQ grow by the distance a tail
doorbell moves the tail and shrink by each admission. The room of a CQ
starts at its size, shrinks by each admission to one of its SQs and grows
by the distance a head doorbell moves the head. Each count has one adder
per write port, shared by all queues. The distance a doorbell moved its
pointer is added in the cycle after the check, so the check cycle holds
one adder. In that cycle a one-hot bypass marks the SQ as having entries,
and a CQ shows the room from before the doorbell, which only delays room.

Per SQ we also keep enable, stop, priority, group, CQ number, the count of
admitted but unfetched entries (at most 8), the count of own reserved tags
in use and the in-flight count. The in-flight count rises at admission and
falls on ``cpl_all_release`` for that SQ, so it includes entries that were
admitted and never fetched.

A CREATE of an SQ with priority urgent is kept as high priority once eight
I/O SQs are urgent. The admin SQ is always of the admin class, in group 0
and on CQ 0.

Doorbells
---------

A doorbell is registered in the cycle it is presented, together with the
tail of its CQ from ``cpl_arb_cq_tail``, and is checked and applied in the
next cycle. The port arrives late in the cycle and the check reads the
queue state through 129-way muxes, so the two do not fit in one cycle. The
registered doorbell marks its SQ pending in the check cycle, ahead of the
check, so the pick starts at once. A doorbell that the check ignores then
costs one pick that counts zero entries.

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - qid beyond the last queue, or queue not enabled
     - ignored, event 2 (invalid doorbell register)
   * - SQ tail or CQ head value larger than the queue size field
     - ignored, event 1 (invalid doorbell value)
   * - CQ head outside the posted region (current head up to the tail from
       ``cpl_arb_cq_tail``, tail included)
     - ignored, event 1
   * - otherwise
     - the pointer is written, a tail equal to the current tail changes nothing

Event data carries the qid in bits 7:0 and is_cq in bit 8. Events wait in a
four-entry FIFO while the mailbox is not ready. The doorbell path cannot
stall, so an event that finds the FIFO full is dropped and counted, and the
bound checker fails on any drop.

Eligibility and count
---------------------

An SQ is eligible when all of the following hold:

- it is enabled, not stopped and ``ctrl_all_run`` is high
- the tail is ahead of the admitted pointer
- fewer than 8 entries are admitted and unfetched
- its CQ has room (an I/O SQ only, the admin SQ ignores CQ room)
- the shared pool has a tag, or the SQ is reserved and has one of its own
- its group is open with a nonzero allowance and no admission of the group
  is waiting for the regulator (I/O SQs only)

One admission covers n entries, the smallest of 2^burst (8 for burst 3 and
above), 8, the entries available, 8 minus the unfetched count, the CQ room,
the tags the SQ can use, the group allowance and, in weighted mode, the
commands left in the class turn.

Pick pipeline
-------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - doorbell registered
   * - 1
     - doorbell checked, SQ tail written, eligibility from the state flops,
       the registered doorbell and the regulator verdicts, first request in each group of 17 queues
       per ring
   * - 2
     - entries available updated, first group and class choice, CQ and
       group of the pick looked up
   * - 3
     - n from the current state selected by one-hot copies of the pick and
       of its CQ, cancel checks, class turn update
   * - 4
     - ``arb_fetch_admit_valid`` and ``arb_reg_admit_valid``, shared pool
       update

An idle doorbell therefore reaches ``arb_fetch_admit_valid`` four cycles
after it is presented. Cycle 1 masks closed groups with the verdict of that
cycle, exactly ``REG_VERDICT_LEAD`` cycles before the admission, and that
same verdict is carried to the count stage for n and the final check. A
verdict sampled a cycle later would describe a time after the admission, so
it could grant more than conforms.

Every limit on n reaches the count stage as a vector of eight bits, bit k set
when the limit allows k + 1 entries. The smallest limit is then the AND of the
vectors and n is the number of bits set. Own and shared tags add, so their
combined vector has bit k set when j own and k + 1 - j shared tags are free
for some j. The class turn left after the admission is formed for every
possible n from the stage register, and n selects one.

There are four rings. In round robin mode every SQ, admin included, is on
ring 0. In weighted mode the admin SQ is taken first, ring 0 holds the
urgent SQs and is taken next, and rings 1 to 3 hold high, medium and low.
A weighted class keeps the turn for weight + 1 commands and then passes it
to the next class with a request. A ring pointer moves only when its pick is
admitted.

The queue state takes an admission one cycle after it is decided, and the
regulator closes a group one cycle after it sees the admission. The count
stage therefore drops a pick when:

- its SQ, or its CQ for an I/O SQ, was admitted in the cycle before
- its group was admitted in either of the two cycles before
- it is weighted and the cycle before made a weighted admission, because
  the class turn it was chosen from has changed
- the SQ is stopped or disabled, run is low, the sampled verdict is closed,
  or n is zero

Stage 1 leaves out the SQ held in stage 2. Every other value is read
current in the count stage, so a dropped pick only costs a cycle. With every
SQ busy a ring admits about every second cycle, which at up to eight
entries per admission is well above the fetch rate of the read channel.

Tag pools
---------

Every enabled admin or urgent SQ holds back 8 command tags. The shared pool
starts at ``NUM_CMD_TAGS`` and loses 8 at each such CREATE. An admission to
a reserved SQ takes its own tags first and the rest from the shared pool. A
release for a reserved SQ with own tags in use returns one of them, and any
other release returns a shared tag. A DELETE returns the unused own tags.

The pool register takes an admission in cycle 4, one cycle after it is
decided. The count stage and the eligibility check therefore see the pool
less the shared tags of the admission in cycle 4, which is the value the
register will hold next.

The shared pool can go below zero when a reserved SQ is created while the
pool is in use. It is then closed to every SQ without own tags until
releases bring it back above zero, so the total never exceeds
``NUM_CMD_TAGS``.

Regulator handshake
-------------------

The regulator closes a group from the cycle after ``arb_reg_admit_valid``
until the admission has been written back and the verdict recomputed. We
keep a state per group: it is set by the admission, waits for the verdict to
read closed, then waits for it to read open again. The group is masked from
the pick until then. This relies on the regulator closing the group for at
least one cycle after every admission, which ``okn_regulator`` does.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - SQ tail doorbell and an admission of that SQ
     - the admission uses the old tail, the new tail is seen next cycle
   * - CQ head doorbell and an admission reserving room on that CQ
     - both apply
   * - CQ head doorbell and a new tail from completion
     - the check uses the tail presented with the doorbell
   * - STOP of an SQ and an admission decided on it
     - the admission goes ahead and is counted in flight
   * - release and admission on one reserved SQ
     - both apply, the release is returned according to the own tags in use
       before the admission is counted
   * - CREATE of a reserved SQ and an admission from the shared pool
     - both apply to the pool

Timing
------

We time the unit alone with ``syn/run_flow.sh unit okn_queue_arb``, before
placement at the slow corner against 1739 ps. The table gives the worst
setup slack.

.. list-table::
   :header-rows: 1

   * - RTL
     - Sizes
     - ABC script
     - Worst slack (ps)
     - Worst path
   * - one-hot count stage, doorbell checked at the port
     - 129 queues, 64 groups
     - speed
     - -319.4
     - ``sq_avail_q`` through the count and its chain of minimums to
       ``shared_free_q``, 39 levels (3,435 failing endpoints)
   * - level-vector count, doorbell checked at the port
     - 33 queues, 16 groups
     - speed
     - -38.1
     - ``bar_arb_db`` through the doorbell check to ``db_sq_onehot_s1``
   * - level-vector count, doorbell registered (as shipped)
     - 33 queues, 16 groups
     - speed
     - +193.7
     - ``ctrl_all_qcfg`` through the own tags of the queue it names to
       ``shared_free_q``, 20 levels
   * - as shipped
     - 129 queues, 64 groups
     - area
     - +120.4
     - ``ctrl_all_qcfg`` through the own tags of the queue it names (129-way)
       to ``shared_free_q``, 28 levels. The count stage has 260 ps left,
       pick stage 1 265 ps

At release size the speed script spends over 1.5 hours in ABC on
``okn_queue_state`` on a shared machine. Its netlist holds about 115,000
generic cells, more than half of them muxes, for about 14,000 flops of
per-queue state with some twenty 129-way read ports and per-queue write
selects. None of these arrays fits a RAM, because each has two or three
reads and writes in one cycle. We therefore looked for the failing paths at
33 queues with the speed script and checked the release size with the
single-pass area script, which maps to slower logic than the speed script.

Verification
------------

The unit testbench (``dv/unit/queue_arb``) drives ``okn_queue_arb`` alone
with 129 queues and 1024 tags. A regulator stub is open with allowance 8 and
closes a group for 1 to 4 cycles after each admission. Fetch reports come
after a random delay, completions post to the CQ and release their tag
after a further delay, and the host rings CQ heads as it consumes. Every
admission is checked against a model of the rung entries, unfetched count,
CQ room, tag pools, burst, allowance two cycles earlier, stop and run. It
runs with ``make -f dv/unit/queue_arb/run.mk run``, together with the
directed cases below, and takes about 15 seconds after the build.

.. list-table::
   :header-rows: 1

   * - Case
     - Result (seed 1)
   * - idle doorbell to admission, admin and I/O SQ
     - 4 cycles
   * - round robin, 129 busy SQs, burst 1
     - 23 to 24 commands each in 6000 cycles
   * - weighted 6:3:1 (weights 5, 2, 0)
     - shares 0.600, 0.300, 0.100 of 8267 commands, no class past its turn
       while another waited
   * - admin and urgent ahead of the weighted classes
     - no weighted admission while one waited
   * - urgent SQ rung with 128 SQs busy and the shared pool empty
     - admitted 4 cycles after its doorbell
   * - burst 1, and allowance 3 with no burst limit
     - largest admission 2, and 3
   * - CQ of 8 entries shared by 4 SQs, host consumes one entry at a time
     - never full, 1600 admissions
   * - SQs and CQs of two entries wrapping
     - 900 commands, none lost
   * - bad doorbells (value, head, disabled and missing queues)
     - ignored with the expected events in order
   * - a tail doorbell every cycle on an SQ being admitted
     - 600 of 600 entries admitted
   * - STOP, in-flight count to zero, START, DELETE
     - no admission after stop, Q_INFLIGHT reads zero
   * - run low, controller reset clear and ``rst_n`` in mid-traffic
     - no admission while low, all counts zero after, first-cycle doorbell
       ignored with an event

In round robin mode an urgent SQ has no precedence, so the 64-cycle urgent
target applies to weighted round robin. A ninth urgent CREATE is only
flagged by an assertion and is not exercised by the testbench.

Directed cases
~~~~~~~~~~~~~~

A second testbench, ``tb_queue_arb_cases``, runs the cases the protocol
models found, one per run, chosen with ``+TEST``. It has 9 queues, 128 tags
and 8 groups. Fetch reports come three cycles after an admission, and the
regulator model closes a group from the cycle after each admission until a
write-back, which starts a new grant. Every admission is checked against the
grant read ``REG_VERDICT_LEAD`` cycles before it, and no grant may be used
twice. We take the firmware view of a queue command from the registers note:
B comes three cycles after the broadcast reaches the unit and the first
Q_INFLIGHT read returns one cycle later, which is the earliest the mailbox
allows.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Expected
   * - ``unit_queue_arb_owed_collision``
     - CQ of three usable entries. One admission of one entry is output in
       the cycle a CQE of that CQ is written, first with one free entry
       (two owed) and then with the CQ empty (one owed). Two cycles later the
       SQ is rung with two entries more than the room, then one CQ entry is
       consumed.
     - Exactly free minus owed entries are admitted (none with one free
       entry, one with the CQ empty), and exactly one more after the head
       doorbell.
   * - ``unit_queue_arb_stop_race``
     - One entry rung on a new SQ, STOP broadcast 1, 0, 2, 3, 4 and 5 cycles
       after the doorbell and once a cycle before it. Completions are held
       until the first poll, then firmware polls until zero and deletes.
     - The first poll equals the entries admitted, no admission at or after
       B, nothing admitted twice, and the entry is admitted when the STOP
       comes four or more cycles after the doorbell.
   * - ``unit_queue_arb_group_allowance``
     - Two SQs of one group on their own CQs of eight entries, allowance 1,
       verdict written back two cycles after each admission (also five and
       three cycles). Both SQs ready in one cycle, then rung one cycle apart.
     - One entry per grant, and the second SQ admitted only from a verdict
       read after the write-back.

