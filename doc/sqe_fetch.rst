SQE fetch
=========

``okn_sqe_fetch`` turns admissions into host reads of submission queue
entries, pairs the returned beats into whole SQEs and hands each one to
parse with a command tag. It keeps its own copy of what it needs from the
queue configuration broadcast: every SQ's base page, size, fetch pointer and
whether it is an admin or urgent queue.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``ctrl_all_quiesce``, ``ctrl_all_clear``
     - in
     - logic
     - controller reset drain and its closing pulse
   * - ``ctrl_all_qcfg_valid``, ``ctrl_all_qcfg``
     - in
     - ``queue_cfg_t``
     - SQ CREATE and DELETE, CQ entries are ignored
   * - ``arb_fetch_admit_valid``, ``arb_fetch_admit``
     - in
     - ``admit_t``
     - admitted entries of one queue, no ready
   * - ``fetch_arb_fetched_valid``, ``fetch_arb_fetched``
     - out
     - ``fetched_t``
     - queue and entry count of a read, in the cycle the read mux accepts it
   * - ``fetch_rd_req_*``
     - out
     - ``rd_req_t``
     - fetch reads, valid/ready
   * - ``rd_fetch_rsp_*``
     - in
     - ``rd_rsp_t``
     - read beats, ``fetch_rd_rsp_ready`` is constant 1
   * - ``fetch_parse_sqe_valid``, ``fetch_parse_sqe``
     - out
     - ``fetched_sqe_t``
     - one SQE per cycle at most, no ready
   * - ``parse_fetch_done_valid``, ``parse_fetch_done``
     - in
     - ``fetch_tag_t``
     - parse has finished the last SQE of a read
   * - ``cpl_all_release_valid``, ``cpl_all_release``
     - in
     - ``tag_release_t``
     - a command tag returns to the free list
   * - ``fetch_ctrl_fatal``
     - out
     - logic
     - one-cycle pulse per fetch beat with SLVERR or DECERR

Ready lists and issue
---------------------

An admission adds its count to the queue's pending entries. When the queue
is neither waiting in a list nor fetching, its number joins one of three
ready lists: admin, urgent or normal, the last two in admission order. The
admin list is one bit. The urgent and normal lists are linked lists in flops
with one next pointer per queue, so a queue is in at most one list and
nothing has to be searched. Each list takes two pushes a cycle because an
admission and the requeue of a finished fetch can arrive together.

The admission port arrives late in the cycle, so a list registers its push
and links it a cycle later. In that cycle the registered push shows as the
head of an empty list, and the issue stage can take it at once, so the
admission still issues in the next cycle. A requeue in the same cycle as an
admission enters its list first. A requeue is formed from registers alone.
A queue whose fetch ends with nothing pending is pushed by an admission in
that cycle, as for an idle queue, and otherwise by the requeue.

Every cycle the issue stage takes the admin queue, else the head of the
urgent list, else the head of the normal list, and fetches

``n = min(pending, 8, entries to the ring end)``

entries under one fetch tag. The last two terms only change when the fetch
pointer moves, so their minimum is kept per queue (the fetch limit) and
recomputed two cycles after the issue, beside the entries left to the 4 KB
page end (the page limit, at most 8). The issue cycle then compares a 5-bit
pending count with a 4-bit limit. The rest of the queue's entries are
fetched after parse reports the fetch done, which also keeps the SQEs of one
queue in ring order.

A fetch that fits its page is one read of 2n beats (AXI length 2n - 1). A
fetch of more entries than the page limit is split at the page end into two
reads with the same ARID, the second starting at entry 0 of the next page.
The request stage presents the second read in the cycle after the first is
accepted and issues nothing else until then. Reads of one ID return in
order, so the tracker counts the beats of both reads as one and the SQEs
leave in ring order. A batch that crosses a page end therefore costs no
round trip. ``fetch_arb_fetched`` reports each read with its own count, so
the two reports of a split fetch add up to n.

One queue still has one fetch outstanding at a time, and admission stops at
eight unfetched entries, so one queue gets at most eight commands per fetch
round trip. From one fetch request to the next of the same queue the round
trip is the host latency plus the 16 beats of the read and the cycles from
the last beat through parse back to the next issue. At a host latency of
1150 cycles this is longer than 8 x 144 cycles, so a single queue cannot
keep a contract of one command per 144 cycles within 0.5%. Several queues
share the round trip and are not limited this way.

Fetch tags are taken lowest first from a 64-bit free vector. Every enabled
admin or urgent SQ keeps one tag back, so a normal queue issues only while
the normal reads outstanding plus the reserved tags stay below
``NUM_FETCH_TAGS``. An admin or urgent queue therefore never waits for a
tag. As in admission, at most eight I/O SQs count as urgent, and a ninth
created with urgent priority keeps no tag of its own.

The read address is the base page plus the page index (entry index bits
11:6), followed by the entry offset. The low 6 bits of every base page are
kept in flops, and the issue stage adds the page index to them and
registers the sum with its carry. The base RAM holds the upper 46 bits of
the page number next to the same bits plus one, so the address stage only
selects on the carry. The second read of a split fetch adds one to the
registered sum. We compute the increment from a register over two cycles at
CREATE and write the RAM three cycles after the broadcast, which is long
before the first doorbell of a new queue can be admitted.

The issue stage chooses the queue and class from registers alone, and
``rd_fetch_req_ready`` and ``ctrl_all_quiesce`` only gate the issue.

Trackers and pairing
--------------------

Each fetch tag has a tracker in flops with the queue, start index, last
entry number of the fetch, class and a count of beats received. Beats of different tags
interleave at beat granularity and arrive in order within a tag, so beat 2j
is the low 32 bytes of entry j and beat 2j + 1 its high 32 bytes. A low half
is written into a 64 x 256-bit RAM at its fetch tag. Every beat reads the
RAM and is held with its tag, and on a high half the tracker is looked up
from the held tag a cycle later. The whole SQE then leaves on a register
with its queue, ring index, fetch tag and ``last`` for the final entry of
the read.
High halves of two tags in consecutive cycles give SQEs in consecutive
cycles.

The fetch stays outstanding until ``parse_fetch_done``. Then the tag is
freed, the queue is no longer busy and, if admissions arrived meanwhile, it
rejoins its list.

Command tags
------------

The free list hands out never-used tags from a counter first and released
tags after, from a FIFO in a 1R1W RAM. Nothing has to be initialised after
``rst_n`` or the clear. The FIFO has a three-entry output buffer and starts
a RAM read whenever the buffered and in-flight words, less the current pop,
leave room, so it supports a pop every cycle. Admission reserves a tag for
every entry it admits, so the list cannot run dry. A released tag appears at
the output three cycles after ``cpl_all_release``, which is shorter than any
path from admission to a returned SQE.

Entries that parse will drop (``error`` or ``discard`` set) take no command
tag, and their ``tag`` field is zero.

Errors and reset
----------------

A beat with SLVERR or DECERR marks its entry and every later entry of the
same fetch, both reads of a split fetch included, with ``error``, and pulses ``fetch_ctrl_fatal``. Earlier entries of
that read have already left with good data. The read then retires normally.

While ``ctrl_all_quiesce`` is high no read is issued. A request already
presented keeps its valid, because the read mux stops accepting on its own.
This includes the second read of a split fetch. If quiesce rises between the
two reads, the second is never accepted, the beats of the first return
discarded without the last entry, and the tracker and its fetch tag stay
busy until ``ctrl_all_clear``.
Beats that arrive with ``discard`` set mark their entries the same way, and
the trackers retire through ``parse_fetch_done``. ``ctrl_all_clear`` returns
every list, tracker, counter, pointer and valid to its reset value.

Verification
------------

The unit testbench in ``dv/unit/fetch_parse`` drives this unit together
with ``okn_parse`` from a behavioural admission model and a host memory
model with random per-tag latency, beat interleaving and injected errors.
The model predicts the size and address of every read, the content, index
and flags of every SQE, and the command tag accounting. It runs at two
sizes: small (8 I/O queues, 64 command tags, 8 fetch tags, so the shared
fetch tags run out) and release (128 I/O queues, 1024 command tags, 64 fetch
tags). Both use nine queues with ring sizes from 2 to 4096 entries and base
pages chosen so that the page add carries across the split increment.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``errors``
     - one directed case per row of the fast-path checks and the priority
       between rows, forwards of admin, other, fused and PSDT commands
   * - ``random``
     - random SQEs on every queue with backpressure on every consumer,
       ring-end limited reads, fetches split at the page end, tag reuse,
       mailbox window reads
   * - ``burst``
     - no backpressure and short latency, SQEs in consecutive cycles
   * - ``fetch_errors``
     - SLVERR and DECERR beats, error flags and fatal pulses
   * - ``reset_drain``
     - quiesce with reads outstanding, discarded beats, clear, new queues
   * - ``priority``
     - admin before urgent before normal, normal in admission order
   * - ``recreate``
     - urgent SQs deleted and created again as normal, their fetch tags
       return to the shared pool
   * - ``latency``
     - idle admission to read, and last beat to FTL issue

The model expects a fetch past the page end as two reads on one tag, the
second at the page end with the rest of the entries and its own fetched
report, and it returns no beat of the second read before that read is
accepted. The top-level host memory model accepts a second read on an SQE
fetch ID only when it starts at the 4 KB page end of the outstanding one,
and returns reads of one ID in order. Every test passes at both sizes with
the fixed seeds of the run file. A controller reset between the two reads of
a split fetch can occur in ``reset_drain`` but is not forced there. The
checker module ``okn_sqe_fetch_chk`` asserts the request handshake, a constant
``fetch_rd_rsp_ready``, that beats and done reports only name busy tags,
that no queue is both listed and fetching, and, with a shadow vector, that
the free list never underflows and never holds a tag twice.

.. list-table:: Measured at the unit boundary
   :header-rows: 1

   * - Path
     - Limit
     - Measured
   * - admission to ``fetch_rd_req_valid``, idle
     - 2 cycles
     - 2 cycles

Timing
------

We synthesized ``okn_sqe_fetch`` alone at release sizes with the stock ASAP7 flow
(RAMs mapped to macros) and timed the netlist before placement at the slow
corner with the project constraints. It has about 72,000 cells and a worst
register-to-register slack of 435 ps at 1739 ps. Placement and routing
were not run for the unit alone, so wire delay is not in this figure.

At the layout sizes under the port budget (``syn/run_flow.sh unit
okn_sqe_fetch pnr``) the unit meets 1739 ps with a worst slack of 44.8 ps,
from ``ctrl_all_qcfg`` to the count of reserved fetch tags. Before the
changes above it missed by 364.4 ps on 410 endpoints, from
``rd_fetch_req_ready`` through the issue select to the request registers.
