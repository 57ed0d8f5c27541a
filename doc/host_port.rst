Host memory port
================

The host memory master is shared by two small units. ``okn_axi_rd_mux``
puts three read sources on the AR channel and routes R beats back by ID.
``okn_axi_wr_mux`` puts three write sources on AW and W, and it is the
ordering point of every posted write the block makes. Both count what is
outstanding so the controller reset can tell when the port has drained.

Read port
---------

The sources are SQE fetch, PRP list reads and data reads, in that fixed
priority. One request a cycle is loaded into a two-entry AR queue, which is
the register stage on AR.

- A fetch is accepted when the AR queue has room and quiesce is low, and it
  is loaded in the cycle it is accepted.
- PRP and data each have a two-entry input register. A request of theirs is
  accepted when its own register has room and quiesce is low, whatever the
  other sources do. In the cycle it is accepted it goes straight to the AR
  queue if its register is empty, the AR queue has room and no higher
  source is loaded. Otherwise it enters its register, and the register head
  competes for the AR queue in later cycles in the same priority.

A request with nothing ahead of it therefore reaches the AR queue in the
cycle it is accepted, as a fetch does. Reads of one source leave in the
order they were accepted. An entry already in a register is loaded while
quiesce is high, because its source counts it as issued. The AR carries:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ARID
     - {source, tag}: source 0 fetch, 1 PRP list, 2 data
   * - ARLEN
     - the source's ``len`` (beats minus one)
   * - ARSIZE, ARBURST
     - 32 bytes, INCR
   * - ARCACHE, ARPROT
     - 4'b0011, 0

R beats enter a two-entry buffer, so RREADY depends only on flops and no
path runs from an R input to an output of the block. The buffer keeps full
rate and adds one cycle to every read return. From its head a beat goes to
the source named by ARID[7:6], with the low six ID bits as the tag and
``discard`` equal to ``ctrl_all_quiesce`` in the cycle the beat leaves the
buffer. Fetch and PRP readies are constant 1, so only the data mover can
hold the buffer. A beat with source code 3 is accepted and dropped; the
checker flags it.

The outstanding count rises when an AR leaves on the port and falls on each
R beat with RLAST. ``rd_ctrl_idle`` is high when the count is zero and the
AR queue, both input registers and the R buffer are empty.

Quiesce falls in the cycle of the ``ctrl_all_clear`` pulse. The sources
still show the requests they held through the drain in that cycle and
forget them at its end, so both muxes take no request in the cycle after
quiesce was high. The read mux takes none while quiesce is high either. The
write mux can take a request shown before quiesce rose in the first cycle
of quiesce, because its ready was decided in the cycle before. The drain
waits for that write like any other. An AR or AW taken there would be owned by nobody after
the clear, and its W beats would be taken from the next write of the data
mover.

Write port
----------

The sources are interrupts, completions and the data mover, in that fixed
priority. The mux keeps a copy of each source's request, made in the cycle
the request is first seen, and picks among the copies only. A copy whose
AWID has no free write record is skipped and the next source may go. A copy
is picked when the two-entry AW queue and the W steering queue (16 entries)
have room and quiesce was low in the cycle before. The pick is decided one
cycle ahead and held in a flop that is the ready of the picked source, and
the pick is the handshake. A request is therefore taken at the earliest in
the cycle after its valid rises, and a source must hold its valid and
request until they are taken. After a take the copy is empty for one cycle,
so one source gets at most one request every two cycles.

Deciding a cycle ahead, the pick does not yet see the B and the W beat of
the cycle it is decided in. A record freed by a B, or a W beat that brings
the owed count down to 16, lets a request go one cycle later than it could.
It never lets one go early.

Because the take is the handshake, what a source does on it (the data
mover's data-done, the CQE event to ``okn_intr``) comes after the AW is in
the AW queue, which the ordering of data, CQE and MSI-X relies on.

W beats follow AW order, so priority at acceptance alone does not keep a
CQE or MSI-X message from waiting behind data. A data AW is therefore taken
only while at most 16 W beats (one 512-byte burst) are owed on the port. A
CQE's single beat then waits for at most the rest of one data burst, so
another tenant's data adds at most about 16 cycles to a completion, and
the Write stream still has its next burst accepted before the current one
ends.

At the take three things happen in the same cycle:

- the AW enters the AW queue, which issues to the port in acceptance order
- {source, len} enters the W steering queue
- {source, tag} is written to the write record of its AWID

The AW is formed as AWID = {4'b0, awid}, the source's address and length,
AWSIZE 32 bytes, INCR and AWCACHE 4'b0011.

The head of the steering queue names the source whose beats go next. Its
beats are taken one per cycle into a two-entry W queue until len + 1 have
passed, then the head is popped. WLAST comes from this count, not from the
source, and the checker compares the two. W beats can reach the port ahead
of their AW, which AXI4 allows; they never leave the order of the AWs.

Write records
~~~~~~~~~~~~~

Every AWID has 64 records in one ``okn_ram_1r1w`` of 1024 entries,
addressed {AWID, pointer}. The write and read pointers and the count of each
ID sit in flops. B returns in order per ID, so a B reads the record at the
read pointer of its BID and the pointer advances. BREADY is constant 1. The
record comes out of the RAM one cycle later and is registered once more, so
the response reaches its source two cycles after the B, as ``wr_rsp_t``
{tag, resp, discard}:

.. list-table::
   :header-rows: 1

   * - Source of the write
     - Response port
   * - data mover
     - ``wr_cpl_data_rsp``
   * - completion
     - ``wr_cpl_cqe_rsp``
   * - interrupts
     - ``wr_intr_rsp``

``discard`` is ``ctrl_all_quiesce`` in the cycle the B arrived.

Drain counts
~~~~~~~~~~~~

We count outstanding writes (accepted, B not yet received) and owed W beats
(len + 1 added at the take, one removed per W beat on the port).
``wr_ctrl_idle`` is high when both are zero and no B is in the two
response stages. An AW already accepted still goes out during quiesce and
its beats are still taken from the source.

Timing
------

The cycles seen at the ports of the two muxes are:

.. list-table::
   :header-rows: 1

   * - Transfer
     - Taken
     - Seen
   * - SQE fetch
     - t, the cycle its valid rises, if the AR queue has room
     - on AR in t + 1
   * - PRP list or data read
     - t, if its input register has room
     - on AR in t + 1, or later behind a higher source
   * - interrupt, completion or data write
     - t + 1 at the earliest
     - on AW one cycle after the take
   * - write response
     - B in cycle t
     - at its source in t + 2

Every read request ready is a flop holding the room of the next cycle,
ANDed with ``ctrl_all_quiesce``. Every write request ready and every write
response output is a flop. No ready depends on ARREADY, AWREADY or WREADY
within the cycle.

Verification
------------

``dv/unit/axi_mux`` holds two testbenches, run with
``make -f dv/unit/axi_mux/run.mk run``.

- ``axi_rd_mux``: 400 reads per source with random tags and lengths, a host
  model that answers from random outstanding IDs with beats interleaved and
  random AR backpressure, a data mover that drops RREADY at random, and two
  quiesce windows. Every beat is checked against an independent data
  function of ID, address and beat. Each source's ARs are checked against
  its acceptance order, a fetch must be on AR in the cycle after it was
  accepted when AR was empty, and no request may be accepted in quiesce.
- ``axi_wr_mux``: 600 writes per source, the data mover crowding four IDs,
  a host model that checks AW and W order against the acceptance order,
  returns B per ID in order with IDs interleaved, injects SLVERR, and holds
  every B for 3000 cycles so the crowded IDs reach their 64 records. It
  checks that no ID ever has more than 64 writes on the port, that every B
  reaches the right source with its tag and response, that discard
  follows quiesce, that no request is taken in the cycle it first appears,
  and that a completion is not taken over an interrupt request that has
  waited a cycle.

Both then apply ``rst_n`` with transfers outstanding, check that the port is
idle in the first cycle after it, and run a fresh batch of half the size to
completion. Both end with the idle output checked high. They pass at the
default seeds and at seeds 1 to 3.
