Data path
=========

Command data moves between host memory and the staging buffer in chunks of
4 KB of the command's own transfer. Chunk k covers transfer bytes 4096k to
4096k + 4095 (the last chunk may be shorter) and lives in one staging slot.
The host address of transfer offset x is the address of page
(PRP1 offset + x) >> 12, as okn_prp returns it, plus the low 12 bits of
(PRP1 offset + x). Only the page bits of the index 0 answer are used.

``okn_data_mover`` holds two independent paths, one per direction, and a
thin top that shares the PRP port, the host port of the buffer, slot frees
and the done port between them. ``okn_stage_buf`` holds the 128 KB of slots
and the slot pool.

Each shared port belongs to one path at a time, held in a flop, so the
port mux is never selected by a path's valid. The owner keeps the port
while its request waits, hands it over after a handshake when the other
path asks, and gives it up when it has nothing to ask. A handover from an
idle owner costs one cycle. A cancel's done still wins the done port at
once, from a register loaded in the cycle the Read path reports it. Slot
frees go out one cycle late from a register, the Read path's first when
both free in one cycle.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Contents
   * - okn_data_mover
     - per-tag status bits, PRP and buffer port sharing, done and free merge
   * - okn_dm_to_host
     - Read data: FTL chunks to host writes
   * - okn_dm_to_dev
     - Write data: chunk turns and host reads
   * - okn_dm_write_post
     - Write chunk records, FTL posts, frees after a cancel
   * - okn_dm_write_sched
     - waiting Writes per group and firmware tasks, round robin over both
   * - okn_dm_land
     - R beat pairing and buffer writes of Write data
   * - okn_stage_buf
     - lane RAMs, host and media ports
   * - okn_stage_pool
     - free vector, slot counts, FTL grant register

Per-tag state
-------------

Every command with data gets a context at dispatch (``parse_all_xfer``).
Each path keeps its own context RAM indexed by tag, holding the PRP1 offset
and length (and the AWID for Reads), so the two paths never share a RAM
port. The top keeps six bits per tag in flops: active, task, Read,
cancelled, Data Transfer Error and Invalid PRP Offset. Dispatch writes all
six, so a reused tag starts clean. The first error of a command wins, and
the done status is read from these bits when the done is loaded into the
output register.

A command is done exactly once. The active bit clears when its done has
been loaded, and a cancel for a tag that is no longer active is ignored.
This covers a cancel that crosses the done on its way to okn_cpl. The Read
path gets the cancel as it arrives, with the active Read bits, and drops it
itself when its own done for the tag left in that cycle or the one before.

The dispatch is registered before it is decoded. A parse dispatch or a
firmware task taken in cycle D is held in one dispatch register: tag,
direction, length (the task end for a task), PRP1 offset, AWID, group, a
task bit, and the task's first chunk and slot. In D+1 every write of the
dispatch takes all of these from the register, never from the ports: the
six bits, the context RAM of its direction, the group RAM of a Write, and
the enqueue register of a host-to-device task. Error reports are
registered the same way, and the active bit is cleared from the done
output register while that register is valid. Every decode into the
1,024-entry vectors therefore starts from flops, with no select in front
of it.

The error test ("unless one is set already") is made in the write cycle,
against the bits as they are then. Two reports of one command in
consecutive cycles therefore keep the first.

The dispatch register, the three error registers and the enqueue register
are reset by ``rst_n`` and cleared by ``ctrl_all_clear``. Whatever they hold
in the clear cycle is not written. Parse and the mailbox dispatch nothing
under ``ctrl_all_quiesce``, so nothing is lost in practice.

The timing below rests on one rule of ``okn_parse``. Its ``nvme_ftl_cmd``
and ``parse_dm_write`` of a tag must leave at least one cycle after
``parse_all_xfer`` of that tag. The bound checker asserts that no FTL post
or Write enqueue of a tag comes in its dispatch cycle, and that no context
read addresses the tag in the dispatch register in the cycle it writes. A
group RAM read in that cycle takes the bypass.

.. list-table:: Per-tag writes
   :header-rows: 1

   * - Event (cycle it is raised)
     - Writes (cycle)
   * - dispatch or task taken (D)
     - six bits, context RAM, group RAM (D+1)
   * - PRP error of a Read chunk, PRP error or read error of a Write chunk (E)
     - error bit, unless one is set already (E+1)
   * - done loaded into the output register (L)
     - active bit cleared (L+1)
   * - ``cpl_dm_cancel`` taken (C)
     - cancel bit (C)

Every reader of this state comes late enough to see the write, with one
bypass:

.. list-table:: Readers after a write
   :header-rows: 1

   * - Write
     - Reader
     - Earliest read
     - Why no update is lost
   * - dispatch, Read context
     - planner of the first chunk
     - D+2
     - The FTL sees the command at D+1 at the earliest (``nvme_ftl_cmd``
       leaves parse a cycle after dispatch), so its post enters the ring
       at D+1 and the context is read at D+2. A device-to-host task enters
       the ring from its own post register at D+1. The RAM returns data
       written in the cycle before the read.
   * - dispatch, group RAM
     - Write enqueue (``parse_dm_write``)
     - D+1
     - A read in D+1 takes the group from the dispatch register (bypass).
       Parse sends the tag at D+3 today.
   * - dispatch, Write context
     - turn load
     - D+4
     - The tag has to be enqueued and picked first.
   * - dispatch, active and Read bits
     - cancel
     - D+3
     - The FTL completes at D+1 at the earliest, and okn_cpl raises the
       cancel two cycles after it takes the completion.
   * - dispatch, cancel and error bits
     - planner (PLAN_CALC), turn (CALC, DECIDE), post pick
     - D+4
     - Each comes at least two cycles after the context read above.
   * - dispatch, task bit
     - done output register
     - after the chunk has moved
     -
   * - error bit
     - done load of the command
     - E+3
     - A Read PRP error reaches the done through the drop descriptor and
       its FIFO. A Write's done follows its final post.
   * - error bit
     - ``error`` of the Write post of the same chunk
     - E+3
     - The record turns postable a cycle after its mark or its last land,
       and the post pick is registered.
   * - error bit
     - next chunk of the same command
     - E+4
     - The planner and the turn engine read the bits two cycles after
       they start a chunk.
   * - done, active bit
     - cancel of the same tag
     - L+1
     - A cancel in L that matches the tag being loaded, or in L+1 that
       matches the tag in the output register while it is valid, is
       ignored (bypass).
   * - cancel bit
     - planner, turn, post pick
     - C+1
     - Read from flops.

Two writes to one tag in one cycle are resolved as follows. A dispatch
wins over every other write, because the tag's previous command has
finished. Two error reports of one Write in one cycle set both bits, and
Invalid PRP Offset is then reported. A cancel and the active bit cleared
for the same tag cannot both take effect, because the cancel is ignored.

Read direction
--------------

Posted chunks enter a four-entry ring and stay there until the last write
request of the chunk has been accepted. A planner takes one chunk at a time:

- It reads the context and asks okn_prp for page k, and for page k + 1
  when PRP1 offset plus the chunk's bytes passes 4096.
- It splits the chunk at 512-byte host boundaries and at the chunk end,
  one write descriptor per cycle, into an eight-entry FIFO.
- A PRP error, or an error or cancel already set for the tag, turns the
  chunk into a drop descriptor that only frees the slot.

The write request stage sends each descriptor as ``dm_wr_req`` with the
exact start address (dword aligned) and the context's AWID, and hands a job
to the beat generator once the mux has taken it. A chunk that ends inside a
host beat thus gives two writes whose strobes in that beat are
complementary. ``dm_cpl_done`` is raised when the last write request of the
transfer's last chunk has been accepted, or when the last chunk is dropped.

The beat generator reads 64-byte windows through the buffer's host port.
Window w of a write starts at the slot dword that holds the host beat
boundary below the write's start, plus 16w, so the buffer rotates and the
beats leave without a shifter. The first window of a chunk can start before
the slot (up to seven dwords) and the last can run past it. Both wrap into
the same slot and those dwords are never strobed. Six windows may be in
flight, counted by credits, so the data FIFO never overflows and RREADY is
never involved. The slot is freed when the data of its last window has
returned from the buffer, so a media write into the reused slot can never
pass that read. The job FIFO and the window data and meta FIFOs keep their
head entry in a register of its own (``okn_fifo_head``), so the buffer
request and the write beats leave from flops.

Write direction
---------------

New Write tags from ``parse_dm_write`` are put on the list of their group
(tenant), and host-to-device firmware tasks on a list of their own. The
scheduler therefore has 65 members, the 64 groups and the task list, which
comes after group 63 in the round robin order. Each member has head and
tail flops, and a next-pointer RAM indexed by tag links the lists. The turn
engine takes the head of the next member that has work waiting, round
robin, and handles one chunk of it:

#. Read the context and the Write's progress (next chunk, carried slot,
   slot of the previous chunk) from two RAMs.
#. Take a slot for the chunk, unless a crossing read already took it.
#. Ask okn_prp for page k, and for page k + 1 when the chunk passes the
   page end.
#. Issue host reads, one per cycle while read tags are free. Reads split
   only at 512-byte host boundaries. The read that crosses the chunk end
   needs the next chunk's slot first, taken with ``dm_buf_alloc_cont`` = 1
   and carried to the Write's next turn.
#. Write the progress back and return the Write to the head of its group,
   or retire it after its last chunk.

A Write keeps the head of its group until its last chunk, and members take
turns. A 4 KB Write of one tenant therefore waits for at most one chunk of
each other active tenant, and for at most one task. A task is a single
chunk, so the task list gives up its head after every turn, and tasks are
served one per round in the order they were taken. While a task waits, a
round has one turn per busy group and one for firmware. Serving the Writes of one tenant in order, rather
than rotating them, keeps the number of carried slots to one per active
tenant. Rotating them held one idle slot per waiting Write, and with eight
Writes queued the write slots ran out.

A new chunk is only asked for when the buffer can grant it at once.
Otherwise the Write gives up its turn and stays at the head of its group.
Waiting in the turn would hold the engine that the other Writes need in
order to fill the slots their crossing reads already took, and sixteen
unaligned 8 KB Writes then deadlock.

A Write that gives up its turn for lack of a slot claims the next new-chunk
slot for its group. Until that group has taken one, turns of other groups
that need a new slot are given up too, while turns that go on in a carried
slot still run. Without the claim a freed slot went to whichever turn
reached its allocation first, and in the fairness test a 4 KB Write lost
up to three rounds that way. Carried slots are taken with
``dm_buf_alloc_cont`` = 1 and are never held back by a claim.

The pick is made a cycle ahead of the turn. Each cycle the scheduler
searches the busy members at or after the round robin pointer, and all busy
members for the wrap. Each search finds the first busy member in every block
of eight and then the first block. The 65 members fill nine blocks, the
last holding the task list alone. The picked member and the head tag of
its list are registered, so the RAM reads of a turn are addressed from
flops. Two cases need care:

- A requeued Write belongs to the group served last, which the pointer has
  just passed. Its group is picked only when no other member waits, and the
  requeued tag becomes the registered head. A waiting task is such a
  member, so it goes before the requeued Write.
- An enqueue that makes a member busy can land anywhere in the order, and a
  pop updates its list a cycle late. The registered pick is not used in the
  cycle after such an enqueue, nor in the two cycles after a pop.

The member index is seven bits wide, and the scheduler returns a task
flag with every pop. The turn engine keeps the flag and uses the group of a
task turn nowhere. A task turn never sets or waits for the slot claim,
because it brings its own slot. A task is never requeued, since its chunk is the last of its
transfer and it never gives up its turn for lack of a slot.

A turn lasts at least five cycles, so the unused cycles cost no throughput.
A Write that arrives at an idle scheduler starts one cycle later than it
would with a pick in the same cycle.

Each read tag has a record in a 64-entry RAM (command tag, both slots,
window start, first and last dword) and a beat count and start parity in
flops. ``okn_dm_land`` pairs the beats of one tag into host-aligned 64-byte
windows in a 64 x 256 RAM. A lower-half beat is stored, and the upper-half
beat reads its partner and sends the whole window to the buffer. The first
or last beat of a read may go alone with half of the dword enables clear. A
window can run into the next slot (``slot_next``). The first window of a
transfer can start before its slot, and then the leading dwords are
disabled. RREADY drops only while the four-entry landing FIFO is nearly
full, which is a wait for the buffer.

Each slot has a chunk record in flops: tag, task flag, chunk, bytes, reads
pending, issued, final, and a link to the slot of the previous chunk. A
record is posted when all its reads are issued and have landed and the
previous chunk has been posted, so posts of one command leave in chunk
order. The done of a Write follows the handshake of its final post.

A read is counted into the pending count of its slots one cycle after its
handshake, from a register, so ``rd_dm_req_ready`` only reaches that
register. The mark of a chunk's last read lands in the same cycle, and a
read returns several cycles after its issue, so neither the post pick nor a
land sees the count late. The next read of a turn is planned a cycle
ahead (length, crossing, last dword and window start), in ``TURN_WAIT`` for
the first read and at each issue for the one after it.

The pick is made a cycle ahead and registers the record's slot, tag, final
bit and cancel bit. The cancel bit is looked up at the pick and again every
cycle while the record waits, so it is one cycle old. The post register
loads from the pick, and the record is cleared one cycle later from a
registered retire, in which cycle the pick skips it. Chunks of one Write
therefore post at least three cycles apart. The turn engine sees a free in
its own cycle and a post a cycle later. A record of a cancelled tag is
never posted, so a cancel turn misses no retire.

The cancel bit is set three cycles after ``okn_cpl`` takes the FTL's
completion (F), so the post pick also watches the completion itself. The
top registers the tag of every FTL completion handshake for three cycles,
and the pick holds a record whose tag matches the completion offered at the
port or a registered one in F+1 to F+3. A held record neither posts nor
frees, and the records behind it wait. From F+4 the registered cancel bit
turns it into a free.

Three choices keep the path from the port short. The port term uses
``ftl_nvme_cpl_valid`` without the ready, so ``okn_cpl`` is not on it, and a
completion that waits for its ready holds the pick while it waits. The
port tag is compared with the registered pick tag, and the hold gates only
the post register and the pick advance. Any completion holds the pick,
whatever its status, because a compliant FTL completes a Write with
success only after taking its last post. Once a completion is taken, the
hold lasts four cycles at most.

PRP lists
---------

``okn_prp`` serves both paths. A per-tag cursor RAM holds PRP1, PRP2 or the
current list page, and the list entries themselves come from a cache of 16
windows of eight entries, each window one 64-byte read. A lookup that hits
offers the next two windows of the same list as prefetches, and from the
second-last window of a list page the chain entry is followed. A list read
takes as long as a data read, so a lookup that misses holds its path for
the whole host latency.

At dispatch a command with a list offers its first two windows. These
offers wait in a 32-entry queue and are passed to the cache only while it
holds fewer than eight windows that were fetched ahead and not yet looked
up. With sixteen 128 KB commands queued, taking every offer at dispatch
filled the cache with the windows of the later commands, the commands in
progress lost theirs, and each command missed once at the host latency.

When the list starts in the last window of its page, the second offer
follows the chain entry of that window instead. The window it fetches is
marked as fetched ahead unless the command has looked its first window up
by then, because the command needs it right after its first hop. Until the
chain is followed or the command looks the first window up, that window
counts twice against the eight, so such a command holds two places from
its offers on, as any other list does. A follow offered by a hit never
marks a window, even when the window it follows was fetched ahead.

A window fetched ahead must lose its mark, or eight such windows close the
cache to dispatch offers for good. Two rules see to it:

- The first lookup of the window clears the mark, whether it reads an
  entry or takes a list page hop. A list that starts on the last entry of
  its page uses its first window only for the hop.
- An offer that leaves the queue after its command has sent a request is
  dropped. A short command can finish while its offers wait, and its own
  lookups have already fetched what it needed. A bit per tag in flops
  records that a request has arrived. A request sets it, a dispatch clears
  it, and a request in the cycle of its own dispatch wins.

Windows are replaced in this order:

- free windows
- done windows, which their command has moved past
- old windows, not allocated or looked up since the sweep before last,
  round the cache
- windows fetched ahead, by a data mover miss only
- open windows, by a data mover miss or a probe

The last two are taken only when nothing else is left, not even a window
that a sweep could make old. A done window is taken as done whatever its
other marks. A full offer queue drops the offer, and that command then
misses once.

A window is done only once its command has moved past it, because a
command can ask for a page twice. With a PRP1 offset, chunk k asks for
page k + 1 last and chunk k + 1 asks for it first, often a whole chunk of
data later. Reading the last entry of a window therefore marks nothing. A
window is marked done by:

- a read of an entry in a later window of the same list page. The tag,
  list page and window of the read are registered, and every window of
  that tag and page below it is marked in the next cycle.
- the list page hop through its chain entry. Requests of one command never
  go back in its list, so a window left through a hop is not asked for
  again.
- the last read of the list's last entry.

With a PRP1 offset every entry is asked for by two chunks, except the
list's last entry, which is asked for twice only when the length is not a
multiple of 4096 and the offset plus the length modulo 4096 is at most
4096. The last chunk then starts on the last page. Dispatch records this
in the cursor. Without an offset every entry is asked for once. The window
keeps the entry it read last, and a read of that same entry is the second
ask.

The window a command is reading is open. Every read of an entry opens its
window, unless the read makes it done, and a read by the same tag in
another window closes the tag's other windows a cycle later. A command
therefore has at most one open window, the one it will ask for next, which
with a PRP1 offset holds the page that the next chunk asks for again. A
window opened by a read in the cycle of such a close stays open, which is
the case of page k at the end of one window and page k + 1 at the start of
the next, asked back to back. Allocation, invalidation, the release of a task
entry and the command's done close a window. Only the data mover's
lookups read entries, so a probe neither opens nor closes windows.

Allocation and every lookup mark a window current. The mark has two ages,
and a sweep moves the newer into the older and clears the newer, so a
window becomes old after two sweeps without a lookup. A sweep is made by a
lookup that misses and finds no free, done or old window, and by a timer
every 16,384 cycles. A data mover miss tries again in the next cycle, and
a probe after it is parked. When every candidate has been looked up since
the sweep before, the miss sweeps twice and every candidate is old at
once. The open windows are protected by their own mark for this reason,
not by their age. The windows of a released task entry lose their newer
current mark as well, so that a sweep makes them old before the windows of
the lists in progress. A task's next probe marks them again.

A command that stops part way, such as a Read ended by an FTL error, never
moves past its open window. The data mover's done of every fast-path
command (``dm_cpl_done``) therefore also reaches ``okn_prp``, on
``dm_prp_done_valid`` and ``dm_prp_done_tag``. A cycle after it, every
window of that tag is marked done and loses its open and ahead marks. A
window stays open for as long as its command runs, however slowly its
chunks come.

Prefetches and follows take only free, done or old windows and never
sweep, so they wait rather than age out the windows in use. An offer
waits at the head of its queue, and a follow stays marked on its window
and is tried again. A probe of a firmware task sweeps like a data mover
miss but never takes a window fetched ahead, because those hold the first
windows of queued commands, which would then miss on their first chunk.
The done marks keep sweeps rare. The windows of finished lists are done,
and without the marks they would be taken only once old, with a sweep for
nearly every miss. ``ctrl_all_clear`` empties the marks, the registered
read and done and the timer with the other window flags.

A request takes four cycles when its entry is cached, and a list page hop
adds two. These choices in the pipeline keep it at 575 MHz:

- ``prp_dm_req_ready`` is high while a one-request hold register is empty.
  A request that stage A cannot take in its cycle is accepted into the
  hold register, and stage A takes it from there, ahead of the port, in
  the cycle it would have taken it from the port. Responses therefore
  leave in the same cycles as with a ready taken from stage A, and the
  ready never waits on the cache lookup.
- The cursor is read at the address of the request that stage A can take
  next (the probe, the held request, or the port), and stage A keeps the
  result in a register while the request waits. The read address
  therefore never waits on the cache lookup.
- Dispatch is registered for one cycle before it writes the cursor, offers
  windows or invalidates the windows of a reused tag. A list page hop is
  written back from stage B's own cursor register in the cycle after the
  hop. Stage A takes both writes through forwarding.
- The prefetch offers of a hit are compared with the last two offers in the
  cycle after the read.
- The victim is chosen from flops, and the windows that the lookup hit in
  the cycle before are kept out of the choice. An allocation that would
  take the window the lookup hits in the current cycle waits one cycle.
- The list read AR leaves from a register. It is loaded when empty or
  taken with the lowest window waiting for its read, a window allocated in
  that cycle included, so a read is shown in the cycle after its
  allocation as before. A read shown and not taken stays shown.
- Parse and task dispatches are registered separately and selected in the
  dispatch cycle, and the page count is formed from the registered fields
  in that cycle. The parse fields are sampled every cycle, so
  ``parse_all_xfer_valid`` drives no register enables.
- An R beat's row in the entry RAM is its ``last`` flag, because every list
  read is a two-beat burst, and the window flags decode the R tag each on
  their own.

Task windows
~~~~~~~~~~~~

A firmware task asks for pages k and k + 1 of its command, where k is the
task's chunk, and asks for k + 1 only when PRP1 offset + bytes > 4096. The
data mover and ``okn_prp`` must both use exactly this test. A task's first
lookup can land anywhere in the list, so the windows it needs are often
not in the cache. ``okn_prp`` therefore takes every task before the data mover does,
finds the windows of pages k and k + 1, and answers once both are present.
The data mover's lookups of the task then hit.

.. list-table:: Task ports of okn_prp
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``mbx_prp_task_valid``, ``mbx_prp_task``
     - in
     - a task (``fw_task_t``); tag, ``prp_reload``, ``xfer_len``, PRP1,
       PRP2, chunk and bytes are used
   * - ``prp_mbx_task_ready``
     - out
     - a task entry is free, ``parse_all_xfer_valid`` is low, and the unit
       has left reset (low in the first cycle after it)
   * - ``prp_mbx_window_valid``, ``prp_mbx_window_tag``
     - out
     - one cycle, the windows of the task with this tag are present
   * - ``dm_prp_task_done_valid``, ``dm_prp_task_done_tag``
     - in
     - a task's done from the data mover, which frees its entry if it is
       still held

``okn_prp`` keeps two task entries in flops. Each holds the tag, the first
page index (k), the last (k or k + 1), which of the two is being looked
for, whether the entry has answered, and what it waits for. An entry runs
through these steps:

#. Accept. The entry is written at the edge after the handshake. A task
   with ``prp_reload`` set also loads the dispatch register with the
   command's transfer length and PRP1 and PRP2, exactly as a parse dispatch
   does, but with offers off. The cursor is written and the tag's windows
   invalidated in the next cycle.
#. Probe. A probe is a request that enters stage A like a data mover
   request, with a probe bit, the entry number and a move bit. It asks for
   page k first, then for the last page.
#. Stage B. A probe is located and looked up like any request, and never
   reaches stage C. It enters stage B behind any request waiting there,
   such as a fast-path miss. It waits in stage B only while a hop write
   holds the cursor write port, and otherwise ends in the cycle of its
   lookup with one of the outcomes below.
#. Answer. When the last page is present the entry raises
   ``prp_mbx_window_valid`` with its tag in the next cycle.
#. Release. The entry is freed, and its windows released, in the cycle a
   data mover request of its tag and its last page is answered in stage B
   (``b_done``). A hop of that request is not its answer. Its task's done
   on ``dm_prp_task_done`` frees it as well, should that come first.

.. list-table:: Probe outcomes in stage B
   :header-rows: 1

   * - Lookup
     - Outcome
   * - answered without a list entry (index 0, PRP2 as a page, or a
       cursor already marked bad)
     - present
   * - entry window filled, with or without a read error
     - present, and the window is held for the entry
   * - entry window allocated but not filled
     - parked on that window, which is held for the entry
   * - entry window missing and a victim found
     - the window is allocated, held for the entry and the probe parks
       on it
   * - entry window missing and no victim
     - parked for seven cycles, then probed again
   * - list page hop, chain window filled
     - the hop is taken as for a request, and the probe is located again
       on the next list page in the following cycle
   * - list page hop, chain window missing or not filled
     - parked on the chain window (allocated if missing), which is held
       for the entry

Pages are looked for one at a time, so a task waits for at most three list
reads in a row: the chain window when page k is on a later list page, the
window of page k, and the window of page k + 1. Each read takes one host
round trip, and the unit test measures the wait.

A parked entry is probed again after the cache reports the last R beat of
the window it waits on (``fill``). That report covers a read that
completes, fails, or is dropped because its window was invalidated or its
beats were discarded. A window dropped this way loses its hold, and the
next probe misses and allocates again. A fill reported in the very cycle
that the probe parks on that window counts, so the entry is not parked.

Cursor moves
  A hop taken for page k writes the cursor back as a request's hop does.
  A hop taken for the last page, with k on the earlier list page, is kept
  in stage B's own cursor register only. The cursor must still cover page
  k for the task's first lookup. That case arises only when k is the last
  entry before the chain entry, so page k's window holds the chain entry as
  well and is already held. The data mover's lookup of the last page then
  takes the same hop from a held window. When k is 0 (answered from PRP1),
  the hop for page 1 is written back.

Stage A turns
  An entry that wants to probe sets a turn flop. While it is set the
  cursor RAM is read at the entry's tag, and a data mover request that
  arrives is accepted into the hold register and waits there. The probe
  enters stage A in the first cycle with the flop set and stage A free,
  and the flop then clears for at least one cycle. The RAM address is thus
  chosen from flops, and a data mover request waits at most one free
  stage A cycle for each probe.

Held windows
  A window held for an entry is never a victim. The hold is set when a
  probe's lookup hits the window or allocates it, for an entry or for a
  hop, and cleared when its entry is released, when the window is dropped,
  and by ``ctrl_all_clear``. The chain window is held as well because a
  sweep during its read would otherwise make it the next victim once
  it fills, and the probe could lose it over and over. The window keeps its
  other flags, so its ahead mark clears on the probe's lookup and its
  current mark ages as usual. A window
  holds for one entry only, because windows are keyed by tag and a tag has
  at most one task in flight.

Bounds
  An entry holds at most three windows (the chain window and the windows
  of its two pages), so at most six of the sixteen windows are held and
  ten stay with the fast path and the prefetches. An entry has at most one
  list read out at a time. A probe occupies stage B for one cycle per
  attempt, and the data mover's requests and every other entry's probes go
  ahead while an entry is parked. A demand miss of the fast path always finds a victim among the
  windows that are not held, once their reads have returned, so holds can
  never deadlock with eviction. A task needs no window to be freed by
  another task, and entries never wait for each other.

With both entries in use, further tasks wait in ``okn_fw_task`` in state
PREP. An entry is held until its task's lookups are made, which for a
host-to-device task waiting for its Write turn can be long.

A probe sets the started bit of its tag as a request does, after the
reload dispatch has cleared it. Offers that the tag's previous command left
in the ahead queue are therefore dropped as stale once a task of the tag
has probed.

Under ``ctrl_all_quiesce`` no list read is issued, so probes of missing
windows stay parked. ``ctrl_all_clear`` empties both entries, the turn
flop, the answer register and every hold. The tasks that were waiting are
reported discarded by ``okn_fw_task``.

A list read that fails fills its window with the error flag. The probe
finds it present, the task is dispatched, and its lookup is answered with
``PRP_XFER_ERROR`` from the held window. The task's done event then
carries result 1. A chain entry with a nonzero offset marks the cursor
bad at the hop, and the task's lookups are answered with
``PRP_INVALID_OFFS``, result 2.

.. list-table:: Where task probes meet other requests
   :header-rows: 1

   * - Requests
     - Outcome
   * - a task and a parse dispatch in one cycle
     - the parse dispatch goes first, the task is taken into a holding
       register and dispatched in the next cycle
   * - a probe and a data mover request both waiting for stage A
     - the probe goes when its turn flop is set, and the request takes the
       next free cycle
   * - a probe allocation and a prefetch or chain-follow allocation in one
       cycle
     - the probe goes first, as a demand miss does
   * - a release and a hold set by the other entry in one cycle
     - both apply, on different windows
   * - a fast-path demand miss while six windows are held
     - it takes a victim from the other ten and waits only for a read
       in flight
   * - a task reload of a tag whose windows are still being read
     - those reads become stale as for a reused tag, and the probe that
       parks on one is probed again after it is dropped

Errors and cancel
-----------------

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
   * - SLVERR or DECERR on a data read
     - Data Transfer Error. The read still lands, and every later chunk
       gets a slot and is posted unread with ``error`` set
   * - PRP error on a Read chunk
     - PRP status. This chunk and every later one are dropped and their
       slots freed, and the done follows the last chunk
   * - PRP error on a Write chunk
     - PRP status, and the chunk and later ones are posted with ``error`` set
   * - ``cpl_dm_cancel`` on a Read
     - No new writes. Chunks whose descriptors were already queued finish,
       and the done follows the last of them, or comes at once when none is
       in flight
   * - ``cpl_dm_cancel`` on a Write
     - No new chunk. Chunks in flight wait for their reads and are freed
       (``dm_buf_free``) instead of posted, and the done follows the newest.
       No post is offered after the cycle of the FTL completion

The FTL never posts a Read chunk after its error
completion, so the ring holds every chunk a cancel has to wait for.

While ``ctrl_all_quiesce`` is high no new chunk or turn starts. Requests
already raised stay valid (the muxes stop taking them), owed W beats are
sent and R beats with ``discard`` are consumed without a buffer write.
``ctrl_all_clear`` returns every control flop of both units to reset.

Firmware data tasks
-------------------

A firmware task enters the data path as a dispatch and one chunk, so it
runs through the same planner, turn engine, PRP lookups, read tags and
write port as a fast-path chunk. Before that, ``okn_prp`` fetches the list
windows the task will look up and holds them in its window cache, so the
task's lookups never miss and never hold the PRP engine for a list read.

A task passes through four states in its ``okn_fw_task`` entry:

.. list-table::
   :header-rows: 1

   * - State
     - Left when
   * - PREP
     - ``okn_prp`` takes the task on ``mbx_prp_task``
   * - WAIT
     - ``prp_mbx_window_valid`` names the task's tag
   * - READY
     - the data mover takes the task on ``mbx_all_task``
   * - RUN
     - its done event leaves the event register

The post pipeline writes the entry in PREP and answers TASK_POST in the
same cycle, so firmware never waits for list reads. A task with bad PRPs,
or one posted under ``ctrl_all_quiesce``, is written already done and
never leaves PREP. Two registers serve the table. Each takes the next live
entry in its state after the one it loaded last, round the eight entries,
while ``ctrl_all_quiesce`` is low, so a task waits for at most seven
loads of each register:

- The prep register drives ``mbx_prp_task`` (``fw_task_t``) until
  ``prp_mbx_task_ready``. ``prp_reload`` asks ``okn_prp`` to reload the
  command's PRP state, as described under `Task windows`_.
- The dispatch register drives ``mbx_all_task`` until
  ``all_mbx_task_ready``. The data mover gives ``parse_all_xfer``
  priority and holds a task taken in the cycle of a fast-path dispatch for
  one cycle, so the ready is low while that register or the data mover's
  hand-over register still holds the previous task (``dm_mbx_task_ready``).

A raised register keeps its valid through quiesce until its handshake.
``ctrl_all_clear`` marks every busy entry discarded, whatever its state,
and a discarded entry is not live, so neither register loads it again and
no window report matches it. Both valids are low in the clear cycle, so
the clear wins over a handshake there, and the registers are empty after
it. A task caught in either register has not reached the unit behind it
and is reported with result 3 like every other entry. Tasks leave the
registers round the table, not in post order, which the specification
allows because the order between tasks is free.

The data mover gets the dispatch with the length replaced by the task end
(offset plus length) and the AWID of the command's CQ. The task's chunk is
then always the transfer's last, so no read crosses into a next chunk and
the done comes after that chunk. A sixth per-tag bit, ``tag_task_q``, is
written at every dispatch. The done register carries it, and a task's done
leaves on ``dm_mbx_task_done`` instead of ``dm_cpl_done``. The status rules
are those of a command.

Device to host
  The dispatch cycle loads a one-entry post register with {tag, chunk,
  slot, bytes}. From the next cycle it is offered to the Read ring ahead of
  ``ftl_nvme_rd_post``, which is held not ready while it waits. The planner
  reads the context in D+2 at the earliest, a cycle after the dispatch
  register wrote it, so no bypass is needed. The planner also reads the
  tag's task bit, and the beat generator never returns a task's slot.
  Firmware frees the slot after the done event, and the done of a chunk
  that is dropped for a PRP error leaves when its descriptor does, while
  the drop job may still wait behind write jobs of other commands. A
  return from the data path would then reach the pool after firmware's
  free.

Host to device
  The dispatch register loads a one-entry enqueue register with the tag in
  D+1, and no further task is taken while either holds one. The enqueue
  stage takes it ahead of ``parse_dm_write`` (which waits a cycle) and puts
  it on the task list without a group RAM read. The turn of a task that
  finds the list empty comes after at most one turn of each group with
  Writes waiting, the turn in progress aside. A turn given up for lack of
  a slot counts as one. The task's reads then wait for read tags like any
  Write. The write
  context RAM has three more fields, written at every dispatch: task,
  first chunk and slot. When a task's first turn loads its state it starts
  from the first chunk instead of chunk 0, and in the allocation stage it
  takes its own slot without asking the pool or touching the claim. The
  task's chunk starts on PRP1's offset in page k, like chunk 0 does in page
  0, so the start rule tests "chunk 0 or task" instead of "chunk 0". The
  chunk record is created in that cycle with no previous chunk to wait for.
  The record keeps the turn's task flag, and when it is posted the post
  register takes the post itself, so ``nvme_ftl_wr_post_valid`` stays low.
  The done follows that handshake as for a Write.

A task is never cancelled, since ``okn_cpl`` cancels only fast-path tags.
Under ``ctrl_all_quiesce`` the mailbox starts no prep and no dispatch, and
a task already in the data path stops like a chunk and is cleared by
``ctrl_all_clear``.

Staging buffer
--------------

The buffer is 16 dword lanes, each an ``okn_ram_1p`` of NUM_SLOTS x 64
words of 32 bits. Lane l of slot s, row r is word {s, r}. One access is
accepted per cycle. The host port owns even cycles and the media port odd
cycles, and a side with nothing to do leaves its cycle to the other.

A host request names a 64-byte window by its first dword in ``slot_first``.
Window dword i sits in lane (dword + i) mod 16, in row dword[9:4] or the row
after it for the lanes that wrap. Past row 63 the window continues in row 0
of ``slot_next``. Write data is rotated to the lanes, and read data is
rotated back. Media requests are whole rows.

The media side serves the FTL and firmware's slot window. A waiting window
request takes a media cycle the FTL does not use. A 4-bit age counts the
FTL accesses made while the window waits, and at 8 the window is picked
ahead of the FTL.

Request register
~~~~~~~~~~~~~~~~

The accepted access is not sent to the lane RAMs in the cycle it is
accepted. It is loaded into a request register of 16 lanes, each holding a
chip enable, a write enable, an 11-bit address and 32 bits of write data,
and the RAMs are driven from that register in the next cycle. No logic lies
between the register and the macro pins. We added it because the ports'
input delay, the media pick and the spread of 512 data bits over 16 macros
did not fit one cycle after placement.

.. list-table:: Pipeline of one access accepted in cycle t
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - accept
     - pick from the three valids, the phase flop and the window age, host
       data rotated to the lanes, lane addresses formed, the request
       register loaded, phase and age updated
   * - t + 1
     - RAM
     - the request register drives the lane RAMs, a write is done at the
       end of the cycle
   * - t + 2
     - data
     - lane read data out of the RAMs, host data rotated back, and the
       row loaded into the host or the media return register
   * - t + 3
     - return
     - ``buf_dm_rdata_valid``, ``buf_ftl_rdata_valid`` or
       ``buf_mbx_win_rdata_valid`` is asserted with the row

Read data therefore returns exactly three cycles after acceptance on all
three ports. This is one cycle more than before on the host port. The media
port keeps its three cycles, because its return path lost the second of its
two registers when the request register was added. Both the host and the
media side return in order.

The host latency must stay at three. The data mover keeps a return FIFO of
four entries that is pushed when a host read is accepted and popped when
its data returns, and its push is not held back by the FIFO. Host reads on
consecutive cycles leave at most three in it at latency 3, and four at
latency 4, which would overflow it. The data mover checker asserts the room
(``a_meta_room``), and the buffer checker asserts the latency of every port
where it is made (``a_host_read_due``, ``a_ftl_read_due``,
``a_win_read_due``), so the staging buffer test alone catches a change.

Hold at the macro pins is left to the layout. Each of the 720 lane RAM
inputs sees one clock to Q of a request register flop against the macro
hold time (50 ps in the fakeram Liberty), and the skew between the flops
and the macro clock pins after clock tree synthesis decides how many hold
buffers they need. The layout of the unit must report the worst hold slack
at the lane RAM pins on its own. If hold repair on them runs out of
buffers again, the flops of each lane can be placed with their macro, which
is a change to the flow and not to the RTL.

Handshakes
~~~~~~~~~~

The register is emptied into the RAMs in every cycle and never stalls, so an
accepted access always has room and the ports need no skid. The readies are
made as follows, where "odd" is the registered phase:

.. list-table::
   :header-rows: 1

   * - Ready
     - Asserted when
   * - ``buf_dm_req_ready``
     - even cycle, or neither ``ftl_buf_req_valid`` nor
       ``mbx_buf_win_req_valid``
   * - ``buf_ftl_req_ready``
     - odd cycle or no ``dm_buf_req_valid``, and not (window valid and age
       at 8)
   * - ``buf_mbx_win_req_ready``
     - odd cycle or no ``dm_buf_req_valid``, and (no ``ftl_buf_req_valid``
       or age at 8)

No ready depends on the valid of its own port. A ready does depend on the
valids of the other side in the same cycle, because a side leaves its cycle
to the other only when it has nothing to do in that cycle. A ready taken
from flops alone would have to guess whether the other side will ask, and
every wrong guess would waste an access. ``buf_ftl_req_ready`` depends on no
FTL input, so the block has no path from ``ftl_buf_req_valid`` to
``buf_ftl_req_ready``. The earlier pick had one through the window test.

The paths from ``ftl_buf_req_valid`` and ``mbx_buf_win_req_valid`` to
``buf_dm_req_ready`` go on into the data mover's pick lock, window credit,
FIFO pushes and landing pop. They cross two units, so no unit run times them
whole. The unit SDC gives the part in the staging buffer the feedthrough
budget and the part in the data mover 35 % of the period, and the two fit
one period with the FTL or mailbox side (Implementation on ASAP7, Port
budget). Only ``make synth`` times them whole. They are not changed by the
request register, and the last ``make synth``, run before it, had no
failing endpoint.

Where accesses meet
~~~~~~~~~~~~~~~~~~~

Accesses are made on the RAMs in the order they are accepted, one per
cycle, each one cycle after its acceptance. A read therefore returns the
row with every write accepted in an earlier cycle and no write accepted in
a later one, whichever ports made them. No bypass is needed, because the
register delays every access by the same cycle.

.. list-table::
   :header-rows: 1

   * - Requests on one row
     - Outcome
   * - host and media both asking in one cycle
     - the side that owns the cycle is accepted, and the other is accepted
       in its own cycle and made after it
   * - a write accepted in cycle t and a read from another port accepted in
       t + 1
     - the write is done at the end of t + 1 and the read is made in
       t + 2, so it returns the new data
   * - a read accepted in t and a write from another port accepted in
       t + 1
     - the read returns the old data
   * - FTL and window in one odd cycle
     - the FTL is accepted unless the window has waited through 8 FTL
       accesses, and the other is made in a later media cycle
   * - a host window that wraps into the next row or into ``slot_next``
     - each lane is addressed once, so the two rows never meet within the
       access

Timing before placement
~~~~~~~~~~~~~~~~~~~~~~~

The unit was synthesized alone with the register
(``NUM_CORES=1 syn/run_flow.sh unit okn_stage_buf``, speed script, release
sizes) and its paths read with OpenSTA on that netlist at the slow corner
(WC), and at the fast corner (BC) for hold, both with ideal clocks. The
earlier RTL was synthesized the same way for comparison.

.. list-table::
   :header-rows: 1

   * - Figure
     - Request register
     - Earlier RTL
   * - cells
     - 21,141
     - 19,946
   * - worst slack of the unit (ps)
     - 288.8, ``mbx_buf_wr_limit`` to ``buf_mbx_fw_alloc_ready`` in the
       pool
     - 275.3, the same pool path
   * - ports to the request register (ps)
     - 767.6, ``dm_buf_req`` through the rotation to lane write data
     - none
   * - ports to the macro pins (ps)
     - no such path
     - 700.4
   * - request register to the macro pins (ps)
     - 1,416.2
     - none
   * - macro read data to the return registers (ps)
     - 1,233.4
     - not read
   * - macro input pins failing hold at BC, ideal clocks
     - 705 of 720, by at most 7.2 ps
     - not read

Note that the earlier RTL also met timing before placement, by 700 ps on
the port to macro paths, and missed by 1,214 ps after placement. The figures
above therefore cannot show that the unit will lay out. Only
``make unitpnr UNIT=okn_stage_buf`` can, and it has not been run on the
register.

Clear and reset
~~~~~~~~~~~~~~~

``ctrl_all_clear`` does not empty the request register, so a write accepted
before or in the clear cycle is still made. Host and FTL reads in flight at
the clear return nothing, as before. Window reads and their valids are
reset by ``rst_n`` only, so a window read made just before a
``ctrl_all_clear`` still returns and the mailbox never waits forever.

``rst_n`` resets the enables of the request register. A write accepted in
the last cycle before ``rst_n`` falls may then never reach its RAM. This
loses nothing, because a reset returns every slot to the pool and no owner
keeps a slot, or its contents, across it. The first access after the reset
is accepted and made as any other.

Slot pool
~~~~~~~~~

The pool keeps a free vector and registered candidates: the lowest free
slot for the data mover and the highest for the FTL grant register.
Firmware allocations (``mbx_buf_fw_alloc``) also take the highest
candidate. They go ahead of the grant register, which loads a cycle later,
and need two free slots when the data mover allocates in the same cycle. A
per-slot firmware owner bit is set at the allocation. Frees and releases
of a slot with that bit set are ignored, and only ``mbx_buf_fw_free``
returns it. ``ctrl_all_clear`` returns every slot.

Returns (``ftl_nvme_release``, ``dm_buf_free``, ``mbx_buf_fw_free``) and the
three limits are registered at the pool's inputs and used a cycle after
they arrive, so a returned slot can be handed out again two cycles after its
return, and the clear empties the return registers. The next candidates are
found from flops for each of the four ways the two current candidates can be
taken in a cycle (neither, low, high, both), and the allocation and grant
decisions of that cycle only select one of the four. Without this the write
slot limit and the release ran through the allocation into the find-first
in one cycle, which missed the port budget by 297 ps.

The FTL's cap (FTL limit minus the larger of FW_SLOT_LIMIT and the firmware
slots held) is registered, so a change reaches the grant register a cycle
late. A firmware allocation also needs the FTL count at or below the FTL
limit minus FW_SLOT_LIMIT, so raising FW_SLOT_LIMIT while the FTL holds more
than its new share waits for the FTL instead of taking the slot a crossing
read needs. Because writes, FTL
grants and firmware slots are capped at 32 together, a write's crossing
allocation and a firmware allocation below its limit always find a free
slot. Without the reservation an idle FTL could hold the slots that a
crossing read needs while firmware holds the rest, and the turn engine
would wait for a slot that never comes.

Crossing allocations are tested against a crossing limit
(``cont_limit_q``) rather than the write limit. The register takes the
write limit in every cycle in which fewer write slots than that limit are
held, and otherwise keeps its value. We need it because every unaligned
Write between its turns holds one carried slot that only its own next turn
fills, and each of those turns takes one more slot for its crossing read.
Cutting crossing reads off at a lowered limit would leave the turn engine
waiting in its crossing state while the other Writes hold their carried
slots. With the
crossing limit the Writes under way drain at the old limit, new chunks wait
for the new one, and once fewer slots than the new limit are held it
applies to both. The difference between the two limits is taken off the
FTL cap and off firmware's share test, so the sum of the three counts still
fits in the two limits that firmware set.

.. list-table::
   :header-rows: 1

   * - Rule
     - Value
   * - write slots held (allocated and not released)
     - at most the crossing limit, never less than 2
   * - crossing limit
     - the write limit one cycle after a cycle with writes held below it,
       otherwise unchanged
   * - new chunk allocation (``cont`` = 0)
     - two slots free and writes held + 1 below the write limit
   * - crossing allocation (``cont`` = 1)
     - one slot free and writes held below the crossing limit
   * - FTL grants held, the grant register included
     - at most the FTL limit minus the larger of FW_SLOT_LIMIT and the
       firmware slots held, minus the crossing limit's excess over the
       write limit
   * - owner of a returned slot
     - a per-slot bit, set at grant and cleared at allocation, picks the
       count that falls
   * - firmware slots held
     - at most FW_SLOT_LIMIT, counted apart from the other two
   * - firmware allocation
     - one slot free, firmware below its limit, FTL grants held at most
       the FTL limit minus FW_SLOT_LIMIT and minus the crossing limit's
       excess, two free when the data mover allocates in the same cycle

Verification
------------

Both units have a testbench of their own under ``dv/unit``. Each is run with
``make -f dv/unit/<unit>/run.mk BUILD=<dir> run``.

The staging buffer test drives random host windows and media rows against a
dword model, checks the read latency to the cycle, drives the pool from a
model of who holds each slot, and ends with a clear and a reset in
traffic. The model applies each access at its acceptance, in acceptance
order. A directed ``meet`` phase puts the host side, the FTL and the window
on one row, in the same cycle and in adjacent cycles in both orders, as
writes and reads, with windows that wrap into that row, and checks each read
against the model. The slot window joins the random traffic, and a run with both the
window and the FTL always asking measures the FTL's share. The pool model
covers firmware allocations and frees, ignored returns of firmware slots by
the data path, FW_SLOT_LIMIT raised while the FTL holds all its grants,
and a window read that meets a clear. A write phase models the turn engine
on the pool: six Writes of 40 to 60 KB whose every chunk ends in a crossing
read run at a write limit of 16, the limit falls to 2 with more than two
slots held, two more Writes arrive later, and every Write must complete
with every slot released within 40,000 cycles.

The data mover test runs the real staging buffer with behavioural PRP, host
memory, FTL and completion sides. Host reads return after a random latency
with beats of different tags interleaved, and the data pattern is a
function of the host address. The FTL fills Read slots with a pattern of
tag and offset and checks every posted Write slot against the host pattern.
The scenarios are PRP1-only Reads, two-page Reads and Writes, unaligned
offsets, a chunk boundary inside a host beat, 1 MB transfers, read and PRP
errors, cancel, sixteen unaligned 8 KB Writes, 64 reads outstanding, tenant
fairness, a quiesce and clear in traffic, a reset in traffic followed at
once by new commands, and 128 KB streams at a fixed 1,150-cycle latency.
The ``limit_lowered`` scenario lowers the write slot limit from 16 to 2
under six unaligned Writes of 40 to 60 KB in six groups, and from 16 to 4
under five, and checks that every Write completes.
The ``tasks`` scenario runs 17 firmware tasks beside fast-path traffic, on
slots taken through the firmware port and filled or read back through the
window port: an Identify of 4 KB behind an unaligned PRP1, a 14 KB log page
in four tasks, host-to-device tasks at a PRP1 offset of 1FCh, tasks of a
1 MB command at chunks 3, 255 and 7 (400 and 4 bytes long among them), a
list read error, a list entry with an offset, and a host read error. It
checks each task's status and data, that no task chunk reaches the FTL or
``dm_cpl_done``, and that every firmware slot is back at the end.

The ``task_turns`` scenario queues four 128 KB Writes in group 0 and posts
one host-to-device task beside them. It then queues Writes in groups 5, 21
and 63 and posts the tasks of three commands at once. A monitor counts,
for each task, the turns of every group from the cycle the task is taken
to its own turn, and allows one plus one for each task waiting ahead. It
also checks that no group sees more than one task turn between two of its
own, and that every Write turn is in the group the Write was dispatched
in.

The ``dispatch_next`` scenario makes each event that reads a tag's state as
soon after the dispatch as its port allows:

- Write enqueues in D+1, on tags last used in another group
- one-chunk Read posts in D+1, half of them cancelled in D+3
- Write cancels in D+3
- a cancel in the cycle a done is loaded, and in the cycle it is sent
- a cancel of a reused tag whose earlier done was the last one loaded
- a task dispatched in the cycle after a fast-path dispatch, and a dispatch in
  the cycle after a task, in both directions

Counters at the ports check that every case was reached in its cycle.
The ``error_order`` scenario forces two error reports of one Write onto the
report nets in consecutive cycles and checks that the first decides the
status.
The ``cpl_after_post`` scenario runs 32 Writes of six chunks. The FTL
completes each with an error 0 to 3 cycles after it takes the post of
chunk k (k = 1 to 4), and the cancel follows two cycles after the
completion handshake, as ``okn_cpl`` sends it. Any post of that tag newly
offered after the handshake fails the test. In half of the Writes the post
ready drops right after chunk k, so that the next post waits through the
completion, and the test requires that at least one such post is then
taken.
The ``task_drop_free`` scenario holds W back behind three 512-byte writes
of a Read and posts a device-to-host task whose PRP lookup fails. Its done
arrives while the drop job still waits behind the write jobs, firmware
frees the slot at once, and the bound checker of the buffer fails on any
later return of that slot.
For the Write stream the FTL releases slots without reading them, and the
host returns reads oldest first.

.. list-table:: Measured in the unit testbench (seeds 1 to 5)
   :header-rows: 1

   * - Figure
     - Result
     - Target
   * - Read stream, PRP1 offset 0 and 140h
     - 31.99 bytes/cycle
     - 27.4
   * - Write stream, PRP1 offset 0
     - 28.18 bytes/cycle
     - 27.4
   * - Write stream, PRP1 offset 140h
     - 27.99 bytes/cycle
     - 27.4
   * - data reads outstanding
     - 64
     - 64
   * - other tenant's turns ahead of a 4 KB Write
     - 0
     - at most 1
   * - group 0 turns ahead of a task, group 0 backlogged
     - 0
     - at most 1
   * - turns of one group ahead of a task, three tasks posted at once
     - at most 3
     - 1 plus the tasks waiting ahead
   * - buffer accesses, both sides always asking
     - 2001 host and 2000 media in 4000 cycles
     - one per side every second cycle
   * - FTL media accesses beside a window that always asks (seed 7)
     - 3556 FTL and 445 window in 4000 cycles
     - at least 8 of 9 for the FTL

The data mover figures were run again on seeds 1 to 5 after the tasks got
their own Write member and the dispatch was registered, and did not
change. The stream rates run from the first data
beat to the last. At the top level
the FTL's own media reads share the buffer with Write landing, and the two
together need the whole buffer.

.. list-table:: Measured in the top-level testbench (1,150-cycle host latency, FTL latency 2)
   :header-rows: 1

   * - Figure
     - Result
     - Target
   * - Read stream, PRP1 offset 0 and 100h
     - 31.38 bytes/cycle
     - 27.4
   * - Write stream, PRP1 offset 0 and 100h
     - 27.60 bytes/cycle
     - 27.4
   * - demand misses in the PRP window cache
     - 0
     - none
   * - ten 128 KB Writes rung together on one SQ, PRP1 offset 100h, list
       from entry 510 of its page, over 20% to 90% of the data
       (``top_bw_list_page_end``)
     - 27.91 bytes/cycle, no list window read twice
     - 27.4
   * - the same with ten Reads
     - 31.92 bytes/cycle, no list window read twice
     - 27.4
   * - the ten Writes with each list from entry 100 of its page
       (``+LIST_END_PAD=412``)
     - 27.93 bytes/cycle, no list window read twice
     - 27.4
   * - the same with ten Reads
     - 31.98 bytes/cycle, no list window read twice
     - 27.4

The Write figure is close to what 64 read tags can carry. Each tag is busy
for the host latency, the 16 beats of its read and about 20 cycles of our
own, so 64 tags of 512 bytes give about 27.7 bytes per cycle. The buffer is
not the limit here, because landing and the FTL's media reads each need
only one access in two cycles.

``okn_prp`` has a testbench of its own as well, run the same way. A host
memory model holds the lists and answers list reads after 20 to 300
cycles, interleaved and with SLVERR on chosen windows. Expected addresses
and statuses are computed from the PRP rules as each command is built. The
cases are PRP1 and PRP2 commands, lists of 3 to 257 entries that start
anywhere in their page, bad offsets, list read errors, more lists in
flight than the cache has windows, a clear with list reads out, a tag
reused while its list is still being read, and dispatches that meet list
page hops. A second run (``prp_ahead_after_finish``) first runs lists that
start on a chain entry and short lists that finish before their offers
reach the cache, then the paced list, and last ten 128 KB lists dispatched
together that then run one after another at the same pace. Nine of them
start two entries before their page end and one in the second-last window
of its page.

A third run (``prp_tasks``) sends firmware tasks on the task port and asks
for their pages only after the window report, as the data mover does. Its
cases are the first task of list commands at chunks in the first window,
on both sides of a chain entry and at the end of 1 MB lists, tasks that go
back in the list, go on from it and jump ahead, tasks freed by their done
without lookups, tasks beside a paced fast-path list, list read errors on a
page window and on a chain window, a chain entry with an offset, a clear
with two tasks waiting followed at once by new tasks, the page k + 1 test
at the page end, and random tasks of long lists. Every task lookup must be
answered within 6 cycles, and the checker asserts that none misses.

A fourth run (``prp_window_once``) checks that no list window is read
twice for one command. It sends 32 Reads, one every 800 cycles, each chunk
asking for its pages as the data mover does, with both pages of a chunk
asked back to back. They take turns among four shapes: 16 KB at PRP1
offset 100h with the list starting on the last entry of a window, 15,872
bytes at offset 200h and at offset 100h, both with three entries ending on
the last entry of a window that two chunks ask for, and 128 KB at offset
100h with the list starting at each entry of a window in turn. Lists of 3
to 12 pages of other commands are dispatched every 150 to 400 cycles
beside them and fill the cache. List reads take 100 to 400 cycles. At the
end every window still in the cache must be done. The run then stops
sixteen Reads after chunk 0 and sends their done, four times, and the Read
that follows each group, asked for 5,000 cycles after its dispatch, must be
answered within 6 cycles from a window its dispatch fetched.

.. list-table:: Measured in the PRP testbench (seeds 1 to 7)
   :header-rows: 1

   * - Figure
     - Result
     - Limit
   * - longest wait of a 1 MB list asked one page every 147 cycles, host
       latency 1,150 cycles, in both runs
     - 6 cycles
     - 6
   * - longest wait of ten 128 KB lists dispatched together and then asked
       one page every 147 cycles, one after another, nine starting at entry
       510 and one at entry 498, host latency 1,150 cycles
       (``prp_ahead_after_finish``)
     - 6 cycles
     - 6
   * - 16 cached entries asked back to back
     - 20 cycles
     - 21
   * - longest fast-path wait, a 1 MB list asked one page every 41 cycles
       at 400 cycles of host latency, beside tasks waiting for their
       windows (``prp_tasks``)
     - 7 cycles on seeds 1 and 2, 4 or 5 on seeds 3 to 7
     - 8
   * - longest task wait for its windows at 300 cycles of host latency,
       pages in two windows behind a chain (``prp_tasks``, seed 7)
     - 936 cycles
     - three list reads
   * - list windows of the 32 Reads read twice, and windows not done at
       the end (``prp_window_once``)
     - 0 of 71, and 0
     - none
   * - longest wait of a Read asked 5,000 cycles after its dispatch, after
       sixteen Reads stopped after chunk 0 (``prp_window_once``)
     - 4 cycles
     - 6

Known limits
------------

- With many tenants writing at once and PRP1 offsets not 512-byte aligned,
  each tenant holds one carried slot between its turns, so more than about
  five such tenants exhaust the 16 write slots and Write bandwidth falls.
  Nothing deadlocks.
- A cancelled Read drops chunks that were posted but not yet planned
  instead of writing them, which the FTL's error status makes harmless.
- A list whose last window was taken between the two asks of its last
  entry leaves the new copy open, because its read looks like a first ask.
  The command's done closes it.
- When every window has been allocated or looked up since the sweep
  before, a miss sweeps twice, and a window fetched by a hint and not yet
  looked up can then be taken and fetched again, or missed on when its
  list reaches it. Tasks that reload at random chunks leave windows that
  are neither done nor held, so this happens beside such tasks even when
  the lists alone fit. Five 128 KB lists at offset 100h served a chunk
  each in turn beside tasks that reload every 0 to 400 cycles read 61
  windows again in 20 rounds, and two such lists at a chunk every 40,000
  cycles missed 5 times in 1.3 million cycles.
- A command that stops asking for pages before it looks up a window
  fetched ahead for it, such as a cancelled Read or a command with a bad
  list entry, leaves that window marked until its done. A window that its
  queued offers fetch after the done stays marked until its tag is
  dispatched again.
- A fast-path command whose dispatch offers still wait in the ahead queue
  when it finishes leaves them live if its tag is dispatched again by a
  fast-path command that sends no request before they reach the head.
  They then take windows marked ahead that no lookup reads until the tag
  is dispatched once more.
