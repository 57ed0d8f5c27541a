Model checking
==============

We checked the queue protocol and the admission and completion pipelines in
Murphi before their RTL was written. There are two models, run with Rumur by
``make model``. CI does not run them.

Message model
-------------

The message model holds one SQ/CQ pair, two command tags and three CIDs. Every
unit is a set of rules that take a message and produce the next one:

- the host writes an SQE, rings the SQ tail doorbell, consumes CQEs by phase
  and rings the CQ head doorbell,
- admission moves the admitted count, reserves a tag and one CQ entry,
- fetch issues one read for all admitted entries and stays outstanding until
  parse has finished the last SQE,
- parse takes a free tag, advances the SQ head, and issues the command or
  completes it at once with a parse error,
- for a Read the FTL posts the data and completes, and the data mover issues
  the data AW and then reports data-done,
- for a Write the data mover reads the data from the host, and data-done is
  set when it lands, after which the FTL can complete,
- the join releases the CQE when both halves are in, in either order or in one
  step,
- completion writes the CQE with SQHD, tail and phase on the write ID of the
  data,
- host memory takes writes of that ID in AW order, and B responses return in
  the same order,
- the tag is released by the B response of its CQE.

The host can clear CC.EN once at any point. Admission, fetch and new AWs stop,
outstanding R data and B responses are delivered marked discarded, the FTL
abort completes, and the drain ends with every control flop cleared and
CSTS.RDY low. The host then re-enables without rewriting the admin queue
registers.

A message in a state that does not expect it is an assertion. The model
checks:

- every command completes exactly once with its CID, and never before it was
  rung,
- a CQE never lands in host memory ahead of its data write, or ahead of the
  host read of its Write data,
- a CQE never lands on an entry the host has not consumed,
- SQHD never passes an SQE that has not been parsed, so an SQ slot is never
  reused early,
- a tag is never owned twice, and every B response finds the tag and the CID
  it was issued for,
- owed CQ entries always equal reserved tags plus tags without a CQE, and used
  plus owed entries never exceed the CQ size minus one,
- from every state all commands can still complete (liveness), and no state is
  without a move (deadlock).

We run it twice. With an SQ of two entries the host learns the SQ head only
from a CQE, so it can never submit a second command before the first CQE has
landed, and CQ room never limits admission. The second run uses an SQ of three
entries with the CQ of two, which is the smallest size at which CQ room does
the limiting. To stay well inside five minutes the second run submits Reads
and Flushes only.

Pipeline model
--------------

The pipeline model advances one clock cycle per rule. It has two SQs and two
CQs of three entries each, two tags, and a start state in which both SQs share
CQ 0 or each has its own CQ. In every cycle the rule chooses one BAR0 write
(an SQ tail or a CQ head doorbell, or none), whether a completion enters the
pipeline, the arbiter's pick when both SQs are eligible, and whether the host
consumes an entry.

The stages follow the latency budget:

.. list-table::
   :header-rows: 1

   * - stage
     - action
   * - tail
     - doorbell write lands in the SQ tail flop
   * - pending
     - eligibility, entries, CQ room and free tags registered per SQ
   * - pick
     - one eligible SQ chosen
   * - commit
     - n = min(8, entries, room, tags), admitted count, owed count and tags
       updated
   * - completion 1, 2
     - context read
   * - completion 3
     - CQ tail and phase read, with a bypass from stage 4
   * - completion 4
     - tail and phase written back, owed count decremented
   * - completion 5, 6
     - address
   * - completion 7
     - CQE AW, lands in host memory, tag returns

A second run (model_pipe_stop) adds firmware deleting SQ 0 with a queue pair
of two entries. Firmware writes the stop, waits for the write response, polls
Q_INFLIGHT until it reads zero and deletes the queue. A mailbox write lands in
its flop between two cycles, and a poll sees the flops of the next cycle,
which is the earliest any read could.

A third run (model_pipe_regulated) adds the group allowance, again with queue
pairs of two entries and with both SQs in one group or in two. The regulator
is abstracted to a count of admissions that would conform now, which time
can raise by one in any cycle. A commit takes its entries from that count,
clears the group's allowance flop, and the regulator writes the count back
into the flop two cycles later. The allowance is registered in the pending
stage with the other counts and limits n.

The model checks that a commit never admits past the SQ tail, past the CQ
room, past the free tags or past what the group allows, that no SQ is
admitted after firmware has read
zero in flight or deleted with commands in flight, that every CQE lands in
the next slot of its CQ with the right phase and never on an unconsumed
entry, that tags are conserved, and that every rung entry can still be
admitted and completed.

Queue state model
-----------------

The queue state model follows the state RAMs of the queue unit cycle by
cycle. It has two SQs and two CQs of three entries, shared or one each, and
the level cap is lowered from 8 to 1 so that capping is reached. Each RAM
word has its written bit, and the RAM contents at the start are arbitrary.
In every cycle the rule chooses a doorbell entering D1 (SQ tail or CQ head,
moving its pointer by one or two), the SQ entering P3 and its count, and
whether the completion unit posts one owed CQE. D2, P3, P4 and P5 then act
as the queue note states, with every bypass it lists. Firmware can stop,
delete and create SQ 1, and the controller reset clear can fall in any
cycle. The pick stages before P3, the tag pools, the regulators and the
release counts are left out.

The model checks that P4 reads the true admitted and reserve pointers, that
no admission passes the SQ tail or the CQ room, that no deleted SQ is
admitted, that a doorbell and an admission that write one level in one
cycle agree, that every written RAM word holds the true pointer, and that
with nothing in the pipeline every level equals the capped distance of the
true pointers. A lost update leaves a level wrong for good, so the last
check finds it once the inputs stop.

Decisions
---------

Writing the models forced the following choices, which the RTL must follow.

- The SQ tail flop is written only by the doorbell and the admitted count only
  by admission. Pending is recomputed every cycle from the two. A doorbell and
  an admission on one queue in the same cycle therefore both take effect, and
  no doorbell is lost. A pending bit that is set by the doorbell and cleared
  by admission would lose it.
- A commit on a CQ and a CQE tail write-back on the same CQ in one cycle both
  change the owed count. The count takes +n and -1 together. Writing back
  either one alone loses an entry and was caught as a CQE without an owed
  entry.
- The pending and pick registers carry counts up to two cycles old. Every
  commit is subtracted from the counts held in the pick register and in the
  pending registers being loaded that cycle (entries for the same SQ, room for
  the same CQ, tags for all). A CQ head doorbell or a returned tag is not
  bypassed, because a stale value only admits fewer entries.
- Clearing the group allowance at a commit is not enough on its own. A second
  SQ of the same group can already sit in the pick register with the old
  allowance and commits one cycle later. The commit must also be subtracted
  from the allowance held in the younger stages for the same group. Without
  the clear, or without the subtraction, the model admits past the
  allowance.
- Two CQEs for one CQ in consecutive cycles need the bypass from stage 4 to
  stage 3. Because the tail is written back at the end of stage 4, one bypass
  is enough, and a CQE one bubble behind reads the flop.
- A stop takes SQ 0 out of the pending stage from the next cycle, but a pick
  already in the admission stages still commits, as the specification says.
  The stop's write response must therefore wait until no pick of that SQ can
  be left in the pending or pick register, two cycles after the stop lands.
  With one cycle, firmware reads zero in flight, the pick commits behind the
  poll, and the queue is deleted with a command admitted.
- FTL completion and data-done in the same cycle set both join bits, and the
  CQE is released once.
- The data B and the CQE B of one command return in AW order on one ID, so the
  tag is still owned when the data B arrives, and it is released only by the
  CQE B.
- A level is never adjusted by adding to the old level. The doorbell and
  the admission each recompute it from both pointers, taking the other
  pointer from the RAM or from a bypass. With the CQ head doorbell value
  taken from the head flop of the ring cycle instead of the host's own
  head, two head doorbells in consecutive cycles moved the head back, which
  the model caught as an admission past the CQ room. The host model rings
  from its own head, as a host does.
- CREATE must write the levels and clear the written bits in the same
  cycle, and no doorbell of a deleted queue may still be in D1 or D2 when it
  is created again. CREATE comes many cycles after DELETE, so the model
  forbids only that overlap. Without it a stale doorbell moved the tail
  backwards and the model reported an admission past the SQ tail.
- The message model splits a fetch at the page end into two reads on one
  ID. The second is never accepted during the drain, so the fetch can stay
  outstanding after the drain and is retired by the final clear.
- During the drain a discarded SQE returns its reserved tag and its owed CQ
  entry. Entries that were admitted but not fetched have no response to
  retire them, so their reservations are returned only by the final clear,
  and the tag pool must come out of the clear whole.

Results
-------

Rumur 2025.02.02, verifier built with ``gcc -O2 -mcx16`` and run with one
thread per core on eight cores.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - states
     - time
     - result
   * - model_queue_msg_sq2
     - SQ 2, CQ 2, 2 tags, 3 CIDs, all four command kinds
     - 46,832
     - 2 s
     - pass
   * - model_queue_msg_sq3
     - SQ 3, CQ 2, 2 tags, 4 CIDs, Read and Flush
     - 192,756
     - 9 s
     - pass
   * - model_pipe_cycle
     - 2 SQs of 3, 2 CQs of 3, 2 tags
     - 533,466
     - 106 to 142 s, 123 s on two cores
     - pass
   * - model_pipe_stop
     - 2 SQs of 2, 2 CQs of 2, 2 tags, stop and delete of SQ 0
     - 23,760
     - 3 s
     - pass
   * - model_pipe_regulated
     - 2 SQs of 2, 2 CQs of 2, 2 tags, one or two groups
     - 78,914
     - 24 s
     - pass
   * - model_queue_msg_split
     - SQ 3, CQ 3, 2 tags, 4 CIDs, Read and Flush, pages of one entry
     - 776,748
     - 58 s
     - pass
   * - model_queue_ram
     - 2 SQs of 3, 2 CQs of 3 shared or one each, level cap 1, reset clear
     - 978,345
     - 152 s
     - pass
   * - model_queue_ram_recreate
     - 2 SQs of 3 on one CQ of 3, level cap 1, doorbells of one entry, RAM
       words zero at the start, STOP, DELETE and CREATE of SQ 1
     - 808,056
     - 67 s
     - pass

The last three rows come from ``make model`` on a shared machine. The two
older message runs keep 46,832 and 192,756 states with the split fetch,
because their fetches never cross a page end. On two threads the queue
state run with firmware recreating SQ 1, a CQ per SQ, doorbells of two
entries and the reset clear passed 3.6 million states in 630 s without
finishing, so the recreate run keeps one shared CQ, doorbells of one entry
and no reset clear, and the other run has no firmware. Three older runs are
also cut down to stay inside five minutes. The regulated run with
SQs of three did not finish its liveness proof in fifteen minutes. With every command kind
the SQ-of-three message run reaches 1,712,016 states and takes over three
minutes on a loaded machine. The stop run passes at 783,072 states in 221 s
with SQs of three and CQs of two, and takes nearly ten minutes with CQs of
three. Most of that time goes into the liveness proof, which runs on one
thread.

We also ran each model with one rule broken, to see that the checks catch it.

.. list-table::
   :header-rows: 1

   * - change
     - caught as
   * - admission ignores owed completions (SQ of three)
     - CQ room overbooked
   * - data-done reported before the data AW
     - CQE ahead of its data
   * - Write treated as a command without data
     - CQE ahead of its data
   * - discarded Write data not retired during the drain
     - deadlock, the drain never ends
   * - fetch no longer outstanding once its read returns
     - two fetches outstanding
   * - tag released at the CQE AW
     - B for a free tag
   * - no commit correction in the admission stages
     - admitted past the SQ tail, after a single doorbell of one entry
   * - entries corrected but not CQ room
     - admitted past the CQ room, two tail doorbells in consecutive cycles
   * - no CQ tail bypass
     - CQE overwrote an unconsumed entry, two completions in consecutive
       cycles
   * - owed count written back by the CQE alone
     - CQE without an owed entry
   * - stop response one cycle after the stop lands
     - admission after firmware read zero in flight
   * - allowance not subtracted in the younger stages
     - admitted past the group allowance, two SQs of one group rung in
       consecutive cycles
   * - allowance not cleared at the commit
     - admitted past the group allowance
   * - no bypass of the P4 pointers into D2
     - doorbell and admission disagree on a level
   * - no bypass of the P3 tail into P4
     - a level left wrong once the pipeline empties (a lost doorbell)
   * - no bypass of the P4 and P5 tails into P5
     - doorbell and admission disagree on a level
   * - no bypass of the CQ head into P5
     - CQ doorbell and admission disagree on a level
   * - count stage drops only picks admitted one cycle before
     - admitted past the SQ tail

The counterexamples are kept as test cases with the other directed cases.

What the models leave out
-------------------------

- The message model has one queue pair, one data write per Read and one data
  read per Write, no PRP lists, no error responses, no firmware path, no
  MSI-X and no shutdown. Doorbell writes update the register in one step, and
  there is one controller reset per run.
- The pair is admitted with the I/O rules (CQ room applies) but keeps its
  configuration through the reset as the admin pair does. Admin admission
  without CQ room is not modeled.
- The queue state model leaves out the pick stages before P3, the tag
  pools, the regulators, the release and in-flight counts and the
  Q_INFLIGHT read. A completion can post an owed CQE in any cycle. The host
  rings only values that pass the doorbell check.
- The pipeline model keeps regulators open except in the regulated run, and
  there the GCRA arithmetic, the byte GCRA and the charge at parse are
  replaced by a count of conforming admissions. The arbiter's rotation is a
  free choice, fetch
  and parse are left out (a command can complete at any time after its
  commit), and a tag returns at the CQE AW rather than at its B.
