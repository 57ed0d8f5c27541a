Queue state and arbitration
===========================

``okn_queue_arb`` decides which submission queue is fetched next and how
many of its entries. It checks the doorbells, reserves CQ room and command
tags for each admission, and applies the regulator verdicts.
``okn_queue_state`` holds the per-queue state, in RAMs
(``okn_queue_state_ram``) apart from the few bits the pick reads from every
queue in every cycle, and ``okn_queue_doorbell`` checks the doorbells
against it. ``okn_arb_pick`` is the rotating find-first,
``okn_queue_arb_count`` works out how many entries the picked queue gets,
and ``okn_queue_arb`` forms the eligibility, picks and owns the shared tag
pool.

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
     - one doorbell per cycle at most, only in a cycle after one with
       ``arb_bar_db_ready`` high
   * - ``arb_bar_db_ready``
     - out
     - logic
     - flop, the BAR0 slave may take a doorbell W in this cycle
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
   * - ``arb_ctrl_stat_busy``
     - out
     - bit
     - the SQ on ``mbx_arb_stat_qid`` is enabled and not stopped, or has
       commands in flight, one cycle after the qid
   * - ``arb_ctrl_inflight``
     - out
     - count
     - commands in flight on all SQs

Queue state
-----------

Every pointer has exactly one writer, and each lives in a RAM written only
by that writer. The SQ tail is written by tail doorbells, the SQ admitted
pointer and the CQ reserve pointer by admissions. Sizes are written only by
CREATE. All pointers are 12 bits and
wrap at size + 1. The CQ reserve pointer runs ahead of the CQ tail by the
completions that admitted commands still owe, so the room of a CQ is its
size less the distance from its head to its reserve pointer.

The pick needs, for every queue in every cycle, only whether it has entries
and whether its CQ has room. These are kept in flops as levels, the entries
available (tail less admitted) and the CQ room, each capped at 8. A level is
written only from the full pointers, never by adding to the old level, so a
level written by a doorbell and one written by an admission can both be
right.

Per SQ the flops also hold enable, stop, priority, group, CQ number, the
count of admitted but unfetched entries (at most 8), the count of own
reserved tags in use and the count of commands in flight (11 bits). An
admission adds its count to the last, a release takes one off in R2, and
CREATE clears it. Per CQ they hold enable, the room level and the head,
which ``okn_cpl`` reads for every CQ through ``arb_cpl_cq_head``.

.. list-table:: State RAMs (``okn_ram_1r1w``, one word per queue)
   :header-rows: 1

   * - RAM
     - Word
     - Written
     - Read
   * - SQ size, two copies
     - size
     - SQ CREATE
     - doorbell D1, admission P3
   * - CQ size, two copies
     - size
     - CQ CREATE
     - doorbell D1, admission P3
   * - SQ tail
     - tail
     - tail doorbell D2
     - admission P3
   * - SQ admission, two copies
     - admitted pointer
     - admission P4
     - admission P3, doorbell D1
   * - CQ reserve, two copies
     - reserve pointer
     - I/O admission P4
     - admission P3, doorbell D1

Copies share the write port and serve one reader each. At release size no
state RAM is larger than 129 words of 23 bits, below the 4096 bits at which
``okn_ram_1r1w`` takes a macro, so the stock flow builds each copy from flops
with one read mux. Each RAM except the
size RAMs has one written bit per queue in flops. CREATE of the queue, the
controller reset clear and ``rst_n`` clear it, and a write sets it. A word
counts as zero when its bit was clear in the read cycle or is clear in the
cycle the data is used. No RAM therefore needs initialising, a CREATE
between the read and the use reads as zero, and a word first written in the
read cycle reads as zero where no bypass supplies the new value. The
in-flight count of an SQ is its admitted less its released commands, and
CREATE starts both at zero.

CREATE writes only the size RAMs and the flops of its queue. SQ CREATE sets
enable, clears stop and writes the entries level, the unfetched count and
the own tag count to zero. CQ CREATE sets enable and writes the head to zero
and the room level to min(8, size). After ``rst_n`` and the controller reset
clear every level, head and count flop is zero and every queue is disabled.

Stages
~~~~~~

Cycles are counted from the doorbell at the port (D0), from the release on
``cpl_all_release`` (R0), and along the pick pipeline (P1 eligibility to P5).

.. list-table::
   :header-rows: 1

   * - Stage
     - Reads
     - Writes
   * - D1
     - the registered doorbell reads both size RAMs, the SQ admission RAM
       and the CQ reserve RAM at its qid
     -
   * - D2
     - enable, stop and CQ head flops, sizes, CQ tail sampled in D0
     - accepted SQ doorbell: tail RAM, SQ entries level. Accepted CQ
       doorbell: head flop, CQ room level
   * - P3
     - the pick in stage 2 reads the SQ size, tail and admission RAMs at its
       SQ, and the CQ size and reserve RAMs at its CQ
     -
   * - P4
     - unfetched, own tag and pool flops
     - admission RAM (admitted pointer + n), reserve RAM for an I/O SQ
       (pointer + n), unfetched, own tag and in-flight counts
   * - P5
     - CQ head flop
     - SQ entries level and, for an I/O SQ, CQ room level
   * - R1
     - the registered release
     - own tag count or shared pool, as before
   * - R2
     -
     - in-flight count - 1

A doorbell sets the level from its new pointer and the other pointer of the
queue. An SQ doorbell writes min(8, tail - admitted) and a CQ doorbell
min(8, size - (reserve - head)), both taken around the ring. The admission
does the same in P5 from its new admitted or reserve pointer and the current
tail or head. Each step holds one ring subtraction or one ring addition.

Bypasses
~~~~~~~~

A read returns the old word when the RAM is written in the same cycle, and a
word written after the read is not in the data. The readers therefore take
these values in place of the RAM data:

- D2 takes the admitted pointer and the reserve pointer written by an
  admission in D1 (that is, P4 in the cycle of the read).
- P4 takes the tail written by a doorbell in P3. P5 takes the tail written
  in P4 and in P5 itself, and the CQ head written in P5 itself.
- D2 uses the size of a CREATE in D1 for the same queue.

D2 does not see an admission in P4 of the same cycle. Its level is then too
high for one cycle, and the admission rewrites it in P5 with both new
pointers. A doorbell and an admission that write one level in the same
cycle compute the same value, because each takes the other's pointer.

The admission RAM words are read in P3 and written in P4 without a bypass.
This holds because P3 drops a pick whose SQ, or for an I/O SQ whose CQ, is
in P4 or P5 (see Eligibility and count). Q_INFLIGHT registers the in-flight
count of its SQ in the cycle of ``mbx_arb_stat_qid``, so it shows an
admission from the cycle after P4 and a release from the cycle after R2. A
CREATE of the SQ in the read cycle reads as zero.

Doorbells
---------

A doorbell is registered in D0 together with the tail of its CQ from
``cpl_arb_cq_tail``, reads the RAMs in D1 and is checked and applied in D2.
The registered doorbell marks its SQ pending in D1 and D2, ahead of the
check, so the pick starts at once and reaches P3 in the cycle after D2,
when the level is written. A doorbell that the check ignores then costs one
pick that counts zero entries.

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

Event data carries the qid in bits 7:0 and is_cq in bit 8. Events are pushed
in D3 into an eight-entry FIFO, which waits while the mailbox is not ready.

No event is dropped. The BAR0 slave takes a doorbell W only in a cycle where
``arb_bar_db_ready`` is high, and the doorbell reaches this unit one cycle
later. The ready is a flop, so that no path runs from one unit through the
other and back, and it reserves a FIFO entry for every doorbell that may
still raise an event. It is set for the next cycle when::

    count + push + D2 + D1 + port + ready - pop < 8

Here count is the FIFO level, push the event register, D2 and D1 the
valid bits of the doorbell stages, port ``bar_arb_db_valid``, ready the
flop itself and pop a handshake with the mailbox in this cycle. The flop
term stands for a W that the slave may take in the cycle the flop is high,
because that doorbell reaches the port only in the next cycle. Every
doorbell is counted whether or not it will fail its check, which keeps the
RAM read and the check out of the ready logic.

The sum is at most 5 with an empty FIFO and a doorbell every cycle, so the
ready only falls once four or more events wait in the FIFO, which happens
only while the mailbox event FIFO is full. The reset value is low, so no W
is taken in the first cycle after ``rst_n``. ``ctrl_all_clear`` empties the
stages and the FIFO, and the sum stays an upper bound through it.

Eligibility and count
---------------------

An SQ is eligible when all of the following hold:

- it is enabled, not stopped and ``ctrl_all_run`` is high
- the tail is ahead of the admitted pointer
- fewer than 8 entries are admitted and unfetched
- its CQ has room (an I/O SQ only, the admin SQ ignores CQ room)
- the shared pool has a tag, or the SQ is reserved, is not owed and has
  one of its own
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
     - doorbell registered (D0)
   * - 1
     - eligibility from the state flops, the registered doorbell and the
       regulator verdicts, first request in each group of 17 queues per
       ring (P1). Doorbell RAM reads (D1)
   * - 2
     - first group and class choice, CQ and group of the pick looked up
       (P2). Doorbell checked, pointer and level written (D2)
   * - 3
     - state RAMs read at the pick and its CQ, n from the level flops
       selected by one-hot copies of the pick and of its CQ, cancel checks,
       class turn update (P3)
   * - 4
     - ``arb_fetch_admit_valid`` and ``arb_reg_admit_valid``, shared pool
       update, admission RAM writes (P4)
   * - 5
     - entries and room levels of the admitted SQ and CQ written (P5)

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

- its SQ, or its CQ for an I/O SQ, was admitted in either of the two
  cycles before, because the levels of that admission are written in P5
- its group was admitted in either of the two cycles before
- it is weighted and the cycle before made a weighted admission, because
  the class turn it was chosen from has changed
- the SQ is stopped or disabled, run is low, the sampled verdict is closed,
  or n is zero
- a CREATE or DELETE of the SQ is on the configuration port in that cycle

Stage 1 leaves out the SQ held in stage 2. Every other value is read
current in the count stage, so a dropped pick only costs a cycle. With every
SQ busy a ring admits about every second cycle, which at up to eight
entries per admission is well above the fetch rate of the read channel.

Tag pools
---------

Every enabled admin or urgent SQ holds back 8 command tags of its own. The
rest form the shared pool, a signed register that starts at
``NUM_CMD_TAGS``. Per SQ we keep the count of own tags in use, and the
commands in flight are counted in flops beside them.

- A CREATE that makes the SQ reserved takes 8 from the pool. The register
  holds the new value from the cycle after the CREATE. The CREATE also
  marks the SQ as owed (see below).
- An admission to a reserved SQ that is not owed takes its own tags first
  and the rest from the shared pool. An owed SQ takes shared tags only.
- A release for a reserved SQ with own tags in use returns one of them. Any
  other release returns a shared tag.
- A DELETE of a reserved SQ, and a CREATE of a reserved SQ that is still
  enabled, give back the own tags that are not in use. The count is
  registered and added to the pool one cycle later, which keeps the
  configuration port and the per-queue counts out of the pool adder.

The pool register takes an admission in P4, one cycle after it is decided.
The count stage and the eligibility check therefore see the pool less the
shared tags of the admission in P4, which is the value the register will
hold next.

These rules keep one sum exact. In every cycle the pool, the commands in
flight on all SQs, the own tags not in use of every reserved SQ and the own
tags on their way back add up to ``NUM_CMD_TAGS``.

The pool goes below zero when a reserved SQ is created while fewer than 8
tags are free. The 8 that SQ holds back were not free, so it must not use
them until releases have made up the difference. Every reserved CREATE
therefore sets an owed bit for its SQ. In every cycle without a reserved
CREATE, the sign of the pool seen by the count stage (less the admission in
P4) is registered, and a registered value at zero or above clears every
owed bit one cycle later. A bit set in that cycle stays set. DELETE and
CREATE clear the bit of their SQ first. The register keeps the owed bit
enables off the count path, and skipping the CREATE cycle keeps a sample
taken before the 8 were taken from clearing the new bit.

Shared tags are taken only while the pool is above zero, so the pool never
falls below -8 times the number of owed SQs, and every owed SQ has its 8 own
tags unused. The pool plus the unused own tags therefore never goes below
zero, and the commands in flight never exceed ``NUM_CMD_TAGS``. Admin and
urgent SQs created while the pool was whole are not owed and keep using
their own tags, so a short pool delays only the SQ whose CREATE found it
short. Setting the bit at every reserved CREATE keeps the pool out of the
CREATE cycle. A bit set while 8 tags were free is cleared at the end of the
second cycle after the CREATE, which is before the new SQ can reach P3.

DELETE and CREATE of an enabled SQ
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Cycle C is the cycle in which the DELETE or CREATE is on
``ctrl_all_qcfg``. The flops show the new enable, priority and counts from
C+1. A return of own tags is formed only when the SQ was reserved in C.

.. list-table::
   :header-rows: 1

   * - Event on the SQ
     - Outcome
   * - pick of the SQ in P3 in C
     - dropped, like a pick of a stopped SQ
   * - none in C
     - own count and owed bit cleared, return of 8 less the own count
   * - release in R1 in C that goes to the own count
     - the decrement is lost to the clear, so the return is one more
   * - admission in P4 in C with j own tags
     - the increment is lost to the clear, so the return is j fewer. Its
       commands return shared tags when they complete
   * - admission in P4 in C, and CREATE
     - the entries level written in P5 is dropped, so the new SQ starts
       with no entries. The CQ room level is written as usual. The fetch
       unit drops the entries (see below)
   * - admission in P5 in C
     - the own count already holds it
   * - release in R1 in C+1 or later
     - the own count is cleared, so a shared tag is returned unless the SQ
       was created again and has own tags in use
   * - any, C+1
     - the return is added to the pool register

A return is never below zero, because an admission never takes more own
tags than 8 less the own count it was decided with, and the own count
cannot rise between P3 and P4.

DELETE of a disabled SQ changes nothing. CREATE and DELETE of an SQ that is
not reserved return nothing. A CREATE of an enabled SQ replaces it, as a
DELETE followed by a CREATE in the same cycle would. The new SQ takes 8
from the pool in C if it is reserved, and the old SQ gives back its own
tags as in the table. The urgent count loses the old SQ and gains the new
one, so an urgent SQ created again while eight are urgent is demoted to
high priority. ``okn_sqe_fetch`` counts its reserved fetch tags the same
way, and the two units must agree.

The replace is clean only for an idle SQ, one with Q_INFLIGHT at zero and
stopped or deleted. ``okn_ctrl_fsm`` refuses a CREATE of any other SQ
before it reaches the broadcast, so the fetch unit never holds entries or
a read of the SQ at a CREATE, and the in-flight count is cleared only when
it is zero. The refusal uses ``arb_ctrl_stat_busy``, which is formed on the
Q_INFLIGHT port:

- Stage 1 is the cycle of ``mbx_arb_stat_qid``. The in-flight count and the
  enable and stop bits of the SQ are selected and registered.
- Stage 2 ORs the registered bits with a nonzero count, from flops only.

An SQ that is enabled and not stopped reads busy whatever its count,
because a pick of it can be in P1 to P4 in any cycle. For a stopped or
deleted SQ no admission is left in the pipeline when firmware sends the
next command, so stage 1 already counts every admission, and a release in
R1 or R2 can only make the bit late to fall. Neither case needs a bypass.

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

   * - Requests
     - Outcome
   * - SQ tail doorbell in D2 and an admission of that SQ in P3
     - the count uses the old level, P5 of the admission uses the new tail
   * - SQ tail doorbell in D2 and an admission of that SQ in P4
     - the doorbell writes a level without the admission, P5 rewrites it
       with both pointers a cycle later
   * - SQ tail doorbell in D2 and an admission of that SQ in P5
     - both write the same level
   * - CQ head doorbell in D2 and an admission on that CQ in P4 or P5
     - as for an SQ tail doorbell, both apply
   * - CQ head doorbell and a new tail from completion in D0
     - the check uses the tail presented with the doorbell
   * - STOP of an SQ and a pick of it in P3
     - the admission goes ahead and is counted in flight from the cycle
       after P4
   * - release and admission on one reserved SQ
     - both apply, the release is returned according to the own tags in use
       before the admission is counted
   * - two releases of one SQ in consecutive cycles
     - the second takes the count of the first in R2
   * - release of a reserved SQ with own tags in use in R1 and DELETE of
       that SQ
     - the tag is returned to the pool a cycle later with the unused own
       tags. A release in R1 after the DELETE cycle finds the own count
       cleared and returns a shared tag
   * - DELETE or CREATE of an enabled SQ and a pick of it in P3
     - the pick is dropped
   * - DELETE or CREATE of an enabled reserved SQ and its admission in P4
     - the admission goes ahead and its own tags come off the tags
       returned. Its commands return shared tags if they are fetched
   * - DELETE of a reserved SQ, a release to its own count and its
       admission in P4, all in one cycle
     - the return is 8 less the own count, plus one, less the own tags of
       the admission
   * - CREATE of an enabled SQ and its admission in P4 or P5
     - cannot happen, because the CREATE of an SQ that is not stopped is
       refused, and a stopped SQ has left the pipeline
   * - release of the last command of a stopped SQ in R1 or R2 and a busy
       read of the SQ in stage 1
     - the bit reads busy, and falls one or two cycles later
   * - DELETE of a disabled SQ
     - no change to any count
   * - CREATE of a reserved SQ and an admission from the shared pool
     - both apply to the pool
   * - CREATE of a reserved SQ while the pool holds fewer than 8 tags
     - the pool goes below zero, the new SQ takes no tag until releases
       bring it back to zero, and other admin and urgent SQs go on using
       their own tags
   * - CREATE of a queue and its doorbell in D1
     - the check uses the new size and reads the RAM words as zero
   * - SQ DELETE with rung entries left, then CREATE of the same qid
     - the entries level restarts at zero, no old entry is admitted
   * - CQ DELETE with room level 8, then CREATE with two entries
     - the room level restarts at 2
   * - first admission or release of a queue and a Q_INFLIGHT read of it
       in the same cycle
     - the read shows the count before the write, zero for a new queue
   * - controller reset clear at any stage
     - every stage and written bit is cleared, and RAM writes in that cycle
       are lost with their bits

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
   * - level-vector count, doorbell registered
     - 33 queues, 16 groups
     - speed
     - +193.7
     - ``ctrl_all_qcfg`` through the own tags of the queue it names to
       ``shared_free_q``, 20 levels
   * - level-vector count, doorbell registered
     - 129 queues, 64 groups
     - area
     - +120.4
     - ``ctrl_all_qcfg`` through the own tags of the queue it names (129-way)
       to ``shared_free_q``, 28 levels. The count stage has 260 ps left,
       pick stage 1 265 ps
   * - state RAMs
     - 129 queues, 64 groups
     - area
     - +115.8
     - ``arb_fetch_admit_valid`` through the count stage drops to
       ``group_state_q``, 35 levels
   * - state RAMs, release counted at DELETE
     - 129 queues, 64 groups
     - area
     - +135.4
     - the same path, 33 levels (136,368 cells)
   * - state RAMs, release counted at DELETE
     - 9 queues, 64 tags, 8 groups
     - speed
     - +86.3
     - CQ size RAM read address to ``cq_level_q``, 42 levels (17,764
       cells). ``arb_fetch_admit_valid`` to ``group_state_q`` +689.1
   * - owed SQs, pick dropped at DELETE and CREATE
     - 9 queues, 64 tags, 8 groups
     - speed
     - +137.1
     - the same path, 34 levels (17,969 cells).
       ``arb_fetch_admit_valid`` to ``group_state_q`` +716.9,
       ``ctrl_all_qcfg`` to ``group_state_q`` +719.2
   * - busy bit on the Q_INFLIGHT port (as shipped)
     - 9 queues, 64 tags, 8 groups
     - speed
     - +91.2
     - CQ size RAM read address to ``state_sq_avail``, 34 levels (18,136
       cells). ``arb_fetch_admit_valid`` to ``group_state_q`` +683.2,
       ``ctrl_all_qcfg`` to ``group_state_q`` +719.0, to
       ``arb_ctrl_stat_busy`` +574.6
   * - doorbell ready for the event FIFO
     - 9 queues, 64 tags, 8 groups
     - speed
     - +150.4
     - CQ size RAM read address to ``cq_level_q``, 38 levels (18,572
       cells). Into the ready flop +745.4, into the event register +522.9

The first four rows were measured with every pointer and count in flops.
At release size the speed script then spent over 1.5 hours in ABC on
``okn_queue_state``, whose netlist held about 115,000 generic cells, more
than half of them muxes, for about 14,000 flops of per-queue state with some
twenty 129-way read ports and per-queue write selects. We therefore looked
for the failing paths at 33 queues with the speed script and checked the
release size with the single-pass area script, which maps to slower logic
than the speed script.

The last four rows are at the layout sizes of ``syn/asap7/pnr_params.txt``
(``syn/run_flow.sh unit okn_queue_arb pnr``). The owed SQs and the pick
drop have not been synthesized at release sizes. A first version that
cleared the owed bits straight from the pool sign had
``arb_fetch_admit_valid`` to ``group_state_q`` at +643.5, so the sign is
now registered first.

The busy bit adds no logic to the worst path or to the admission path, yet
they lost 46 ps and 34 ps against the row before, which a rerun of that
RTL reproduced exactly. A variant that kept a separate copy of the running
bits for the Q_INFLIGHT port, so the pick flops kept their load, came out
at +63.8 ps on the same CQ level path with 40 levels. We therefore take the
loss to be ABC mapping the changed netlist differently, and ship the
simpler form. Both paths keep positive slack.

With the state RAMs the unit is 264,187 cells at release sizes, against
179,780 before, because every RAM copy is below the macro threshold and is
built from flops. The return of a deleted queue's own tags to the shared
pool is registered, because the path from ``ctrl_all_qcfg`` through those
tags to ``shared_free_q`` had fallen to -27.7 ps.

Under the port budget at the layout sizes (``syn/run_flow.sh unit
okn_queue_arb pnr``) the unit missed by 440.2 ps on 71 endpoints, worst
from the admission RAM through the subtraction to ``arb_mbx_stat_inflight``.
We made these changes, none of them visible at the ports:

- The in-flight count of each SQ is a flop, so Q_INFLIGHT and the busy bit
  leave from registers. The admission word loses its count and the release
  RAM is gone.
- The 8 tags of a reserved CREATE and the step of the urgent queue count
  are registered and applied a cycle later, and every reader takes the
  register with the pending step.
- The configuration decodes compare the full qid per queue, the own tags
  of a returned queue are summed in the cycle of the return, the shared
  part of an admission is selected from values formed from the own tags,
  and the fetched count enters the unfetched count through one subtraction.

That left 60.3 ps on 22 endpoints, all from ``reg_arb_allow`` through the
eligibility to the first stage of the pick. The queue state now keeps a
one-hot copy of each SQ's group, written by the same CREATE, and the group
verdict enters the eligibility last through an AND-OR with it instead of a
mux on the group number. The unit now misses by 26.2 ps on 4 endpoints:
three from ``ctrl_all_qcfg`` through the qid decode to ``cq_level_q`` and
one from ``reg_arb_allow`` to the pick (-13.1 ps).

Assertions
----------

``okn_queue_arb_chk`` is bound into ``okn_queue_arb``. It checks that an
admission counts 1 to 8 entries of an enabled queue with consistent admin
and urgent flags, and that every I/O admission, and no admin admission, is
reported to the regulator with the same count. Against the regulator it
checks that the admission fits the open bit and allowance the port showed
``REG_VERDICT_LEAD`` cycles earlier, which is the verdict the pick stage
sampled, and that a group is not admitted again before its verdict has read
closed. The port one cycle later can legitimately be narrower, because a
background verdict write shows an allowance of 1 until the full allowance
follows. It also checks the event handshake, that no event is pushed into
a full FIFO, that a doorbell arrives only after a cycle with
``arb_bar_db_ready`` high, fetched counts against the unfetched count,
commands in flight against the tags, releases against commands in flight,
and that an urgent CREATE past the limit makes a high priority SQ with no
own tags. For the tag pools
it checks that the pool, the commands in flight and the unused own tags of
the reserved SQs never exceed ``NUM_CMD_TAGS``, and that with a return on
its way they add up to exactly ``NUM_CMD_TAGS``. It also checks that no SQ
holds more than 8 own tags, that an SQ that is not reserved holds none, and
that an owed SQ takes none.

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
     - shares 0.600, 0.300, 0.100 of 8353 commands, no class past its turn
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
   * - 45 doorbells to missing queues with no event taken, then a tail
       doorbell of SQ 3, then the mailbox ready 30% of cycles
     - 8 presented and the rest held with the port ready low, the tail
       doorbell applied after them, all 45 events in order
   * - a tail doorbell every cycle on an SQ being admitted
     - 600 of 600 entries admitted
   * - STOP, in-flight count to zero, START, DELETE
     - no admission after stop, Q_INFLIGHT reads zero
   * - run low, controller reset clear and ``rst_n`` in mid-traffic
     - no admission while low, all counts zero after, ready low in the first
       cycle after ``rst_n``, the waiting doorbell presented in the next and
       ignored with an event

In round robin mode an urgent SQ has no precedence, so the 64-cycle urgent
target applies to weighted round robin.

Directed cases
~~~~~~~~~~~~~~

A second testbench, ``tb_queue_arb_cases``, runs the cases the protocol
models and the design reviews found, one per run, chosen with ``+TEST``. It has 10 queues, 128 tags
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
   * - ``unit_queue_arb_recreate``
     - CQ of 16 entries and an SQ on it created after reset, one entry rung.
       Then the SQ is stopped, five entries are rung, the SQ and CQ are
       deleted, a CREATE is tried while the first command is in flight, the
       command is released, and both are created again with a CQ of three
       entries. Q_INFLIGHT is read, and four entries are rung.
     - The first entry is admitted, nothing is admitted on the stopped SQ or
       before the first doorbell of the new one, the early CREATE is
       refused, Q_INFLIGHT reads zero, and exactly two entries are admitted
       on the new CQ.
   * - ``unit_queue_arb_delete_release``
     - An urgent SQ admits two entries on its own tags and is deleted. One
       tag is released at the port from three cycles before the DELETE to
       two cycles after it (at one cycle before, the release meets the
       DELETE in R1), and the other some cycles later. After each case a
       plain SQ is rung with 136 entries and every completion held.
     - The plain SQ is admitted exactly 128 entries each time, so no tag
       was lost or made up.
   * - ``unit_queue_arb_tag_accounting``
     - An SQ holds two commands, three more are rung, and a DELETE or a
       CREATE of the SQ follows the doorbell by 2 to 7 cycles, so that it
       meets the pick in P3 and the admission in P4 and P5. The sweep runs
       for urgent and high priority SQs, for CREATE from each priority to
       each, and again with a release reaching the own count in the command
       cycle. The testbench takes the controller's part and refuses a
       CREATE while the busy bit is high. After each refused CREATE the SQ
       is deleted, and created with the second priority once it reads idle.
       The fetch model drops the entries a CREATE meets before their
       fetched report. Then an urgent SQ is created with the pool exhausted
       while an older urgent SQ and the new one are rung, and the pool is
       refilled four releases at a time.
     - The pool and every own tag count equal a model of the tag pool rules
       in every cycle, nothing is admitted after a DELETE, every CREATE of
       the running SQ is refused and the one of the idle SQ taken, no entry
       is dropped, and the pool measured at the end holds every tag. The
       older urgent SQ is admitted within 64 cycles, and the new one only
       once the pool is back at zero.
   * - ``unit_queue_arb_create_busy``
     - One SQ through its life: never created, qid out of range, created
       and empty, four entries held, stopped with four held, released to
       zero, deleted with three held, released, created again, and a
       controller reset with one held. A CREATE is tried at each step.
     - The busy bit equals the enable and stop bits of the cycle before, or
       Q_INFLIGHT not zero, in every cycle of every test. Each CREATE is
       refused exactly while the bit is high, and the new SQ starts with
       Q_INFLIGHT zero and admits as usual.
   * - ``unit_queue_arb_urgent_limit``
     - Nine I/O SQs created with priority 0, each on its own CQ, then three
       entries rung on each.
     - Every CREATE is taken. The first eight SQs are urgent and reserved,
       the ninth is high priority, holds no own tags and is admitted with
       the urgent flag clear, and the tag model agrees in every cycle.
   * - ``unit_queue_arb_group_allowance``
     - Two SQs of one group on their own CQs of eight entries, allowance 1,
       verdict written back two cycles after each admission (also five and
       three cycles). Both SQs ready in one cycle, then rung one cycle apart.
     - One entry per grant, and the second SQ admitted only from a verdict
       read after the write-back.

