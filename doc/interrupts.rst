Interrupts
==========

``okn_intr`` holds the MSI-X table and pending bits, counts CQEs against
their vectors, and writes MSI-X messages through the host write port. All
decisions about one vector (mask, pending bit, aggregation, message) are
made in one pipeline stage, the decision stage, one event per cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``bar_intr_req_*``
     - in
     - ``msix_access_t``
     - BAR0 access to the table or PBA, valid/ready
   * - ``intr_bar_rdata_valid``, ``intr_bar_rdata``
     - out
     - 32 bits
     - read data, three or more cycles after the read is accepted
   * - ``cpl_intr_cqe_valid``, ``cpl_intr_cqe_vector``
     - in
     - ``vec_t``
     - a CQE AW was accepted on a CQ with interrupts enabled, no ready
   * - ``mbx_intr_vec_cfg_valid``, ``mbx_intr_vec_cfg``
     - in
     - ``vec_cfg_t``
     - aggregation threshold and time of one vector, registered on entry
   * - ``mbx_intr_tick``
     - in
     - 32 bits
     - aggregation tick in cycles, registered on entry
   * - ``pcie_intr_msix_enable``, ``pcie_intr_function_mask``
     - in
     - logic
     - MSI-X Enable and Function Mask
   * - ``intr_wr_req_*``, ``intr_wr_beat_*``
     - out
     - ``wr_req_t``, ``wr_beat_t``
     - message write, valid/ready
   * - ``wr_intr_rsp_valid``, ``wr_intr_rsp``
     - in
     - ``wr_rsp_t``
     - B of a message write
   * - ``intr_ctrl_fatal``
     - out
     - logic
     - one-cycle pulse per message B with SLVERR or DECERR

Table and PBA
-------------

Each entry is 16 bytes at offset 16 × vector: message address low, address
high, message data, and vector control with the mask in bit 0. Address and
data sit in an ``okn_ram_1r1w`` of 96-bit words. The mask bits, PBA bits and
one written bit per entry sit in flops. An entry that has never been written
reads as zero, so nothing depends on the RAM after ``rst_n``. After
``rst_n`` every vector is masked and every pending bit is clear.
``ctrl_all_clear`` leaves the table, masks, PBA and aggregation settings
alone, and a BAR access in flight at the clear still completes.

Writes honour the byte strobes. The decision stage merges the new bytes into
the current entry and writes the whole word back. A write to the same entry
in the next cycle takes the merged word from a bypass register, because the
RAM read for it was made before the first write landed. Reads of a vector
beyond ``NUM_VECTORS`` or a PBA dword beyond the last return 0, and writes
to them or to the PBA are ignored.

Events
------

One event per cycle is chosen and the entry it needs is read from the RAM.
The CQE input enters the read address through the last multiplexer only,
behind a choice among the other sources that is made from flops:

.. list-table::
   :header-rows: 1

   * - Priority
     - Event
     - Source
   * - 1
     - CQE
     - ``cpl_intr_cqe_valid``, never refused
   * - 2
     - send
     - a message that found the output full, from the send queue
   * - 3
     - BAR access
     - the request held in a one-entry register
   * - 4
     - expiry
     - lowest vector whose aggregation time has run out
   * - 5
     - scan
     - next vector of a scan after the function mask clears or MSI-X is
       enabled

A BAR request is taken into its register whenever the register is empty,
so ``intr_bar_req_ready`` comes from a flop and never waits on the CQE
input. A read answers two cycles after its event is chosen.

In the decision stage a vector is blocked when its mask is set, the
function mask is set or MSI-X is disabled. An unmasking write sees its new
mask value. A fire is handled this way:

- the vector is marked queued: nothing, because its message covers the
  fire (see Covered CQEs below)
- blocked: the PBA bit is set
- otherwise: the message goes to the output queue, or to the send queue if
  the output is full, the vector is marked queued and its PBA bit cleared

A CQE fires at once with aggregation off. A masking write after a message
was queued does not stop that message. A send event is decided again, and a
vector that is blocked by then gets its PBA bit instead. Every vector is in
the send queue at most once, so its ``NUM_VECTORS`` entries never fill.

Unmasking a vector with its PBA bit set fires it. Clearing the function
mask or setting MSI-X Enable starts a scan that visits every vector once
and fires those with the PBA bit set that are no longer blocked.

Aggregation
-----------

A vector other than 0 aggregates when its time is not zero. A time of 0
means no delay, so every CQE of such a vector fires at once whatever the
threshold. Each vector has a CQE count, a timer in ticks and an armed bit,
all cleared by ``ctrl_all_clear``. A CQE fires when the count of earlier
unsignalled CQEs has reached the threshold, that is on the
(threshold + 1)th. Otherwise the count goes up and the first unsignalled
CQE arms the timer. A free running divider makes one tick every ``mbx_intr_tick``
cycles (a value of 0 or 1 ticks every cycle), and every armed timer counts
ticks. A vector expires when its timer reaches its time, and the expiry
event fires it if it is still armed. A vector whose time is set to 0 while
it is armed expires at once. The first tick can come anywhere in its
period, so a message is written between (time - 1) × tick and time × tick
cycles after the first CQE, plus the pipeline.

Every fire clears the count, the timer and the armed bit, whatever made
it: a CQE at the threshold, an expiry, an unmasking write or the scan.
This holds also when the fire only sets the PBA bit. The message written
later from that bit covers the CQEs counted so far, and the next CQE is
counted and timed from zero.

The settings and the tick period are registered where they enter the unit,
because the vector decode fans out to every vector's flops and the tick
compare is 32 bits wide. A pulse of ``mbx_intr_vec_cfg_valid`` in cycle 0
writes the settings at the end of cycle 1, so events decided from cycle 2
on use them. A new ``mbx_intr_tick`` is compared from the cycle after it
arrives. The period flop resets to all ones, so no tick comes in the first
cycle after ``rst_n``.

The expiry event takes the lowest expired vector from a tree of pairs, eight
levels deep for 129 vectors, in the cycle the compare sees the timer reach
the time. The checker asserts that the pick is the lowest expired vector.

Covered CQEs
------------

``okn_cpl_cq`` registers the CQE event, so a CQE whose AW is accepted by
the write mux in cycle n reaches the decision stage in cycle n + 2, always.
The mux accepts one AW per cycle and keeps their order on the host port. A
message of the same vector whose AW was accepted in cycle n + 1 therefore
comes after the CQE and covers it, although its vector would no longer be
waiting when the CQE is decided.

We keep the queued mark for one more cycle to close that window. The mark
is set when a fire sends the message to the output or the send queue, and
it clears in the cycle after the message AW is accepted, from a registered
copy of the AW handshake and its vector. A CQE that finds its vector
marked queued in the decision stage is covered. It writes no message, sets
no PBA bit, is not counted and does not arm the timer, with aggregation on
or off. A message whose AW was accepted in cycle n - 1 or earlier came
before the CQE, so the mark is clear by then and the CQE is decided as
usual.

While a vector is marked queued, its count is zero, its timer is not
armed and its PBA bit is clear. The checker asserts all three
(``a_queued_not_armed``, ``a_queued_not_pending``).

Message write
-------------

The message is an AW to the entry's address with length 0, AWID = vector mod
16 and the vector as the write tag, then one beat with the message data in
dword lane addr[4:2] and its four strobe bits. The beat goes through a
two-entry queue and the AW is offered only when that queue has room. The
vector's queued mark clears in the cycle after the AW is accepted. A B with
SLVERR or DECERR pulses ``intr_ctrl_fatal`` unless it is marked discard.

With aggregation off the CQE event comes one cycle after the CQE AW and is
decided in the next cycle. The message AW is valid at the write port in
the cycle after the decision and is taken a cycle later, so it follows the
CQE AW by 4 cycles at the write mux and on the host port. The stated limit
is 4 cycles, and we measure 4 (``top_lat_msix``).

Verification
------------

``dv/unit/intr`` runs the unit with 40 vectors behind ``okn_axi_wr_mux``,
with ``make -f dv/unit/intr/run.mk run``. The host model pairs each AW with
its beat and checks address, strobes and data against the table the
testbench wrote. Directed parts:

- reset state, then every entry written with split strobes and read back
- latency on eight unmasked vectors with an always-ready port
- a masked vector sets its PBA bit and sends on unmask, function mask and
  MSI-X Enable likewise, and a PBA write is ignored
- a CQE and an unmasking write meeting at every offset from -4 to +4
  cycles: exactly one message and a clear PBA bit each time
- threshold 3 sends on the fourth CQE only; vector 0 ignores its settings
- aggregation time of 4 ticks of 10 cycles
- two CQEs on a vector without aggregation, their events 1 to 6 cycles
  apart, send one message when its AW comes after both CQE AWs, and two
  otherwise
- threshold 1 and time 20 with three CQEs 1 to 4 cycles apart, then a
  fourth 60 cycles later: a fourth whose AW came after the message waits
  for a fifth CQE or for the aggregation time
- threshold 3 with time 0 sends on every CQE, and a time lowered to 0 with
  CQEs counted sends at once
- a vector opened by its mask, the function mask or MSI-X Enable after
  threshold 1 and time 1 sends exactly one message, and after threshold 3
  and time 3 a CQE 0 to 60 cycles later is timed from zero
- clear keeps the table, the mask and a set PBA bit, and table reads
  meeting the clear pulse at four offsets all return their data
- ``rst_n`` while CQEs and messages are in flight returns the table, masks
  and PBA to reset, lets no earlier message out, and a reprogrammed vector
  signals again

The random part runs 4000 events of CQEs, mask toggles and function mask
changes over random aggregation settings with injected message write errors.
The testbench takes each CQE event as a CQE AW one cycle earlier, as
``okn_cpl_cq`` makes it. A message with no CQE AW since the previous message
AW fails on a vector without aggregation. At the end every vector is opened
and, after the aggregation times have run out, every vector must have a
message after its last CQE and a clear PBA bit. The test passes at the
default seed and at seeds 1 to 3.
