Implementation on ASAP7
=======================

We take the block through the stock OpenROAD flow scripts on the ASAP7 PDK
at one clock of 1739 ps (575 MHz). ``syn/run_flow.sh`` fills in
``syn/asap7/config.mk.in`` for the chosen top and sizes, writes it into a
build folder outside the sources and calls the flow's Makefile there.
``FLOW_HOME`` must point at the flow scripts. ``BUILD`` sets the build
folder and ``NUM_CORES`` the cores given to the flow (3 by default, because
the machines are shared). Every run uses the same config template and the
same SDC.

.. list-table::
   :header-rows: 1

   * - Command
     - Top
     - Sizes
     - Runs to
   * - ``make synth``
     - ``okn_top``
     - release
     - synthesis, then OpenSTA at the slow corner
   * - ``make pnr``
     - every unit of ``okn_top`` or its pieces, one after another
     - as ``make unitpnr``
     - as ``make unitpnr``, then ``syn/flow_figures.py``
   * - ``syn/run_flow.sh unit NAME``
     - one unit
     - release (the unit's defaults)
     - synthesis, then OpenSTA at the slow corner
   * - ``syn/run_flow.sh unit NAME pnr``
     - one unit
     - the unit's row of ``syn/asap7/pnr_params.txt``
     - synthesis, then OpenSTA at the slow corner
   * - ``make unitpnr UNIT=NAME``
     - one unit
     - the unit's row of ``syn/asap7/pnr_params.txt``, or release if it has none
     - ``finish``, then timing at both corners, unrouted nets and router DRC
   * - ``syn/run_flow.sh arrays [pnr]``
     - ``okn_top``
     - release, or the ``okn_top`` row of ``syn/asap7/pnr_params.txt``
     - elaboration only, RAM arrays and flop bits per unit
   * - ``make gate``
     - ``okn_top``
     - gate (``dv/gate/gate_params.txt``)
     - synthesis, then the reset check and a directed Read in Icarus
   * - ``make gate UNIT=NAME``
     - one unit, or ``okn_top`` at release sizes
     - as built
     - gate-level reset check in Icarus

Synthesis reads the sources with the slang front end, as listed in
``rtl/okn.f``, plus the two macro wrappers, with ``OKN_ASAP7_MACROS``
defined. It runs with ``-noabc`` and keeps the hierarchy, so cells are
mapped by the flow's own ABC pass, one module at a time, and every unit can
be found in the netlist. ``make synth`` and ``make gate`` map with the
flow's area script (``ABC_AREA = 1``) and every other run with the speed
script. The reasons for each setting are written beside it in
``config.mk.in``. The reduced sizes are the ones the unit testbenches call
small:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Release
     - Reduced
   * - NUM_IO_QUEUES
     - 128
     - 8
   * - NUM_CMD_TAGS
     - 1024
     - 64
   * - NUM_FETCH_TAGS
     - 64
     - 16
   * - NUM_DATA_READ_TAGS
     - 64
     - 16
   * - NUM_GROUPS
     - 64
     - 8
   * - NUM_SLOTS
     - 32
     - 32
   * - NUM_NAMESPACES
     - 16
     - 4

RAM macros
----------

``okn_ram_1p`` and ``okn_ram_1r1w`` keep an array of 1,024 bits or fewer in
flops. With ``OKN_ASAP7_MACROS`` a larger array goes to ``okn_ram_1p_asap7``
or ``okn_ram_1r1w_asap7`` in ``syn/asap7``. These tile one macro type in
width and depth. The upper address bits enable one row of macros, and the
read data of that row is selected by a copy of those bits registered with
the read, so the read latency stays at one cycle.

We chose the threshold from two measurements. A 64 x 32 ``okn_ram_1r1w``
synthesized alone (``ABC_AREA=1 syn/run_flow.sh unit okn_ram_1r1w``, run
under the former rule of 4,096 bits, which kept it in flops) maps to 11,358
cells and 1,620 um2, which is 5.5 cells and 0.79 um2 per bit. A ``fakeregfile_64x64`` macro has 229 um2 in its Liberty
file, so the flops of a 64 x 32 array take seven times its area, and the
break-even lies near 300 bits for an array that fits one macro. At release
sizes the mailbox event FIFO (32 x 28, 896 bits) is the only wrapper array
between 256 and 1,024 bits. A lower threshold would turn it into one macro,
a quarter filled, for about 4,700 cells, and would put the first macro into
``okn_fw_mailbox``, whose layout has none. Every wrapper array above 1,024
bits takes less area in macros than in flops before halos are counted. The
closest is the MSI-X send FIFO (129 x 8), which takes two 128 x 64 macros of
281 um2 each against 830 um2 in flops. The flow's own limit
(``SYNTH_MEMORY_MAX_BITS``, 4,096 bits) no longer comes into play.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Array
     - Macro
   * - ``okn_ram_1p_asap7``
     - 2,048 deep or more, at most 39 wide
     - ``fakeram7_2048x39``
   * - ``okn_ram_1p_asap7``
     - 128 wide or more
     - ``fakeram7_256x256``
   * - ``okn_ram_1p_asap7``
     - any other
     - ``fakeram7_256x32``
   * - ``okn_ram_1r1w_asap7``
     - up to 64 deep
     - ``fakeregfile_64x64``
   * - ``okn_ram_1r1w_asap7``
     - deeper
     - ``fakeregfile_128x64``

The flow runs ABC once per kept module and never buffers a net that
leaves the module that drives it. The wrappers therefore buffer their own
pins with platform cells (``BUFx4_ASAP7_75t_R``) instantiated with
``keep``, because Yosys would otherwise remove or merge them:

- Every input of a wrapper enters through one buffer
  (``syn/asap7/okn_buf_asap7.sv``), so the driver in the parent sees one
  pin per wrapper. This also holds when the wrapper is kept as a module of
  its own, as the larger ones now are.
- A net from an input buffer or a row enable to more than two macro pins
  goes through leaf buffers of at most eight pins each
  (``syn/asap7/okn_fanout_asap7.sv``). The read address of the 64
  command-table macros thus passes the input buffer and one of eight leaf
  buffers, and a write data bit of that table one leaf buffer to its eight
  rows.

``config.mk.in`` adds both files to the sources. Without the buffers the
read address of the command table was one cell output with 64 pins
(320 fF), which missed 1739 ps by 495 ps in the third whole-block run. With
them, the read address meets timing in both runs that contain it:

.. list-table::
   :header-rows: 1

   * - Run
     - Command-table macros
     - Read address path
     - Arrival (ps)
     - Slack (ps)
     - Worst slack of the run (ps)
   * - ``make gate`` (``okn_top``, gate sizes, 302,686 cells)
     - 8
     - mailbox flop, inverter, input buffer, leaf buffer of 8 pins
     - 226
     - 1,413
     - 301, no failing endpoint
   * - ``NUM_CORES=1 ABC_AREA=1 syn/run_flow.sh unit okn_parse``
     - 64
     - input port (522 ps), input buffer to 8 leaves, leaf buffer of 8 pins
     - 660
     - 979
     - 563, no failing endpoint

A ``make gate`` run with the pin buffers but without the input buffers
failed by 746 ps on 48 endpoints, because an enable of the 16
staging buffer lanes, each a wrapper kept as a module, was one NAND2 to 64
pins in those modules.

The fakeregfile macros are the only two-port memories in the PDK and are
64 bits wide, so a narrow 1024-deep array such as a 15-bit status RAM takes
eight of them and leaves most bits unused. This inflates the macro count and
area at release sizes. A compiled two-port SRAM would replace them in a real
library.

``syn/models`` holds behavioural models of the five macros for gate-level
simulation, written from the port lists of the Liberty files. They read on
the clock edge with the enable high, hold read data through a write, and
return the old data when one clock reads the address being written. These
are the rules the flop models in ``rtl/common`` follow.

Constraints
-----------

``syn/asap7/constraint.sdc`` is used for every run.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - clock ``clk``
     - 1739 ps period
   * - clock uncertainty
     - 50 ps setup, 20 ps hold
   * - input delay, data inputs
     - 1130.35 ps max (65 % of the period), 20 ps min
   * - output delay, all outputs
     - 1130.35 ps max, -10 ps min
   * - input to output (feedthrough)
     - 221.7 ps, against the virtual clock ``feedthrough``
   * - reference of the port delays
     - clock pin of one flop of the design
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 19.4 fF
   * - ``rst_n`` of ``okn_top``
     - false path
   * - ``rst_n`` of a unit
     - as a data input
   * - buffered wire between a port and a cut pin of a piece
     - false path

Port budget
~~~~~~~~~~~

A path from a flop of one unit to a flop of another crosses both units, a
top-level wire and the skew between the two units' clocks, and it must fit
one period less the 50 ps of setup uncertainty. Each unit keeps 35 % of the
period (608.65 ps) on its own side of a port, and the port delays give the
other 65 % to the outside. The two sides of a path then take 1217.3 ps of
the 1689 ps, which leaves 100 ps for the wire, 50 ps for the skew and 321.7
ps for a feedthrough and its second wire (below). A unit run that meets the
SDC therefore meets its share of every path that crosses its ports.

A combinational path from an input to an output of a unit (a feedthrough)
cannot meet that split, because it would need 130 % of the period. Such
paths get a budget of their own, sized so that a launching unit, the
feedthrough and a capturing unit, each with its 35 % and a wire before and
after the feedthrough, still fit one period less the uncertainty. That
leaves 221.7 ps. The SDC times them against an ideal virtual clock
(``feedthrough``) of that period, with port delays of zero against it, and
cuts their check against ``clk``. A ``set_max_delay`` between the ports
would not work, because OpenSTA keeps the insertion delay of the reference
pin in the arrival at the input but leaves it out of the required time at
the output, which after clock tree synthesis takes 100 to 250 ps from the
budget. ``syn/asap7/sta_report.tcl`` lists the feedthroughs of every run
(``sta_wc.feedthrough.txt``) and puts their number and worst slack in the
summary. A chain of two feedthroughs is not covered by the budget.

Every input is driven by ``BUFx2_ASAP7_75t_R``, because the flow buffers
every port of a unit with that cell, so a neighbour's output reaches the
input through one. Every output carries four flop D pins (0.52 fF each,
for the neighbour's port buffer and a few flops) and 100 um of top-level
wire at 0.173 fF/um, the average of the flow's RC settings.

In ``okn_top`` the ports face the PCIe bridge, the FTL and firmware. The
same budget holds each of them to 35 % of the period on its side of a
port, with 100 ps of wire and 50 ps of skew to the block, and a
combinational path through one of them from an output of the block back
to an input of it to 221.7 ps.

The timing figures in the rest of this note, before and after placement,
were taken with port delays of 521.7 ps (30 % of the period) and no drive
or load, unless a run names the present SDC. Those port delays left 1217.3 ps inside
a unit on each side of a port, against 608.65 ps now, so their slacks on
paths from inputs or to outputs do not carry over.

A unit's ports face flops of the neighbouring units, which hang on the same
clock tree and see about the same insertion delay as the unit's own flops.
The port delays are therefore given with ``-reference_pin`` on the clock
pin of one of the design's own flops, the first one that OpenSTA lists.
Before clock tree synthesis that pin is ideal and the delays are plain.
Afterwards its propagated arrival is added to every input and output delay,
so hold repair compares each input with the clock that the flops behind it
really see, at whatever insertion delay the unit ends up with. A macro clock
pin is never taken, because a macro's insertion delay differs from the
flops'. The flow keeps the reference when it writes the SDC of each stage.

From that reference, an input changes no earlier than the fastest clock to
output of a neighbouring flop (20 ps at the fast corner), and an output must
hold for the neighbour's hold time (10 ps). The skew between the reference
and the unit's other flops is timed, because each capturing flop has its
own propagated clock. The skew between the reference and a neighbour's
flops is covered by the 50 ps of skew in the port budget for setup, and
only by the 20 ps of hold uncertainty for hold. Inside
``okn_axi_wr_mux`` the skew is about 45 ps, so a neighbour of that size can
be off by more than the margin, and only a layout of the units together
would check it.

The earlier SDC put a fixed 60 ps of insertion delay into the minimum
delays, measured on ``okn_ctrl_fsm``. After clock tree synthesis under the
current SDC, ``okn_axi_wr_mux`` has an insertion delay of 132 to 175 ps at
the fast corner and 212 to 261 ps at the slow corner (OpenSTA on
``4_1_cts.odb`` with placement parasitics), which is why hold repair under
the earlier SDC found 1,249 failing endpoints and stopped at the flow's
buffer limit (RSZ-0060).

In ``okn_top``, ``rst_n`` only reaches the reset synchronizer, whose flops
take it asynchronously, so no path from the port is timed. This, the cut
``clk`` check of the feedthroughs and the wires at the cut pins of a piece
(see Pieces) are the only timing exceptions. A unit
laid out alone receives its reset from that synchronizer's last flop, so
there ``rst_n`` has the input delays of a data input and the recovery and
removal checks apply.

Before placement we time the netlist with OpenSTA at the slow corner (WC
libraries, RVT), with the port drive and load of the SDC but no wire load
and no parasitics. Recovery and removal
checks are switched off there, because the reset nets are not yet buffered
and their fanout would hide the data paths. ``syn/asap7/sta_report.tcl``
writes the worst five paths with their logic levels, the failing endpoint
count, and for ``okn_top`` the worst five failing endpoints under each
top-level instance. Logic levels count every cell between the launching and
capturing points, buffers and inverters included.

After routing, ``syn/asap7/signoff_report.tcl`` reads the final database
and the extracted parasitics and reports setup and hold slack at both
corners (WC and BC), the signal nets left without a wire, and the
violations in the detailed router's DRC report.

Where the cells go
------------------

Most cells of the block hold or select a stored bit. An array behind a RAM
wrapper that stays in flops costs about 5.5 cells per bit (the 64 x 32
figure above, and the regulator's six 64 x 32 parameter RAMs at 11,352
cells each in ``make synth``). Flag vectors and per-queue, per-group or
per-tag state, which the units keep in flops on purpose, cost more, because
each is written and read through several wide decoders and muxes.

The table gives each unit at release sizes before and after the changes of
this section. Cells before are from ``make synth`` of the block (units with
their submodules, 888,108 cells in all). Cells after are from
``ABC_AREA=1 syn/run_flow.sh unit NAME``, which maps with the same script,
for the five units whose netlist changed. The other units have the same
sources and the same arrays, so their cells are as before. The units keep
their hierarchy in both runs, and ``okn_intr``, synthesized alone from the
earlier sources, came to 43,187 cells against 43,069 in the block. Flop
bits and macros come from ``syn/run_flow.sh arrays`` on each version of the
sources. Array bits are those of the RAM wrappers, FIFOs and unit arrays
held in flops, and other flop bits are every other register.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells before
     - Cells after
     - Array bits in flops
     - Other flop bits
     - Macros
   * - ``okn_queue_arb``
     - 183,775
     - same
     - 112
     - 16,368
     - 0
   * - ``okn_regulator``
     - 182,498
     - 115,037
     - 17,439 to 5,151
     - 13,192
     - 3 to 9
   * - ``okn_data_mover``
     - 144,739
     - 129,471
     - 9,594 to 6,970
     - 9,941
     - 44 to 45
   * - ``okn_cpl``
     - 115,458
     - 86,254
     - 2,632
     - 13,299 to 9,094
     - 58 to 62
   * - ``okn_sqe_fetch``
     - 63,632
     - same
     - 3,694
     - 6,598
     - 16
   * - ``okn_prp``
     - 54,389
     - 43,273
     - 5,246 to 3,006
     - 2,784
     - 28 to 30
   * - ``okn_parse``
     - 53,369
     - same
     - 486
     - 8,576
     - 112
   * - ``okn_intr``
     - 43,069
     - 40,491
     - 1,842 to 810
     - 5,250
     - 4 to 6
   * - ``okn_stage_buf``
     - 18,114
     - same
     - 0
     - 2,152
     - 16
   * - ``okn_fw_mailbox``
     - 13,543
     - same
     - 1,060
     - 1,279
     - 0
   * - ``okn_axi_wr_mux``
     - 7,903
     - same
     - 922
     - 380
     - 8
   * - other units and top level
     - 7,619
     - same
     - 830
     - 518
     - 0
   * - all
     - 888,108
     - not synthesized
     - 43,857 to 25,673
     - 80,337 to 76,132
     - 289 to 304

These changes make the difference:

- The 1,024-bit rule moves nine wrapper arrays at release sizes (18,184
  bits) into 11 macros. They are the six 64 x 32 parameter RAMs of
  ``okn_regulator`` (about 68,000 cells), the landing record RAM of
  ``okn_data_mover`` (64 x 41, 14,551 cells), the PRP look-ahead FIFO
  (32 x 70, 12,287 cells) and the MSI-X send FIFO (129 x 8, 5,852 cells).
- ``okn_cpl_cq`` keeps the vector and interrupt enable of each CQ in the RAM
  of its base page, which had room in its two macros, and the size,
  allocation tail and phase in two RAMs read a stage early (see
  ``doc/completion.rst``). This removes 4,205 flop bits and their 129-way
  muxes and decoders and adds four macros, and ``okn_cpl_cq`` goes from
  46,815 cells to 18,087.
- ``okn_intr`` picks the lowest expired vector with a tree instead of a
  chain (see the next section), which takes about 3,100 more cells.

At the pnr sizes the arrays in flops drop from 53,812 to 31,622 bits and
the macros grow from 42 to 61 (``syn/run_flow.sh arrays pnr``). Note that
the reduced sizes keep more bits in flops than the release sizes, because
arrays such as the beat-pair and half-SQE RAMs shrink below the rule.

What is left in ``okn_cpl`` and ``okn_data_mover``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``make synth`` the module ``okn_cpl`` itself has 55,979 cells. Nearly all
of them serve the join state of the 1,024 tags: FTL-done, data-done, built,
late-reported and the two-bit first-error source, 6,144 flops in all, or
about nine cells per bit. Each of these is cleared by the dispatch of its
tag and set by one to three events, in any cycle, and the data-done and
data-write B inputs have no ready. A RAM behind the wrappers has one write
port, so the clear and the set would need separate RAMs combined by a
per-tag sequence bit, with a copy for every reader, and a source that skips
a command (a Flush has no data-done, a direct error has neither half)
leaves that bit ambiguous. A 1,024 x 1 array also stays in flops under the
wrappers' rule at about 5.5 cells per bit, and as a macro it would take
eight 128 x 64 register files. We left these bits in flops. The CQ state of
``okn_cpl_cq`` was the other large part and is now in RAMs. Its 8-entry
output FIFO of 244-bit CQE records (8,723 cells) stays in flops, because
the register file macros are 64 deep and it would take four of them.

``okn_data_mover`` has 46,002 cells in its own module. Five flag vectors of
1,024 tags (active, read, cancelled and two error bits) make up most of
them. Like the join bits of ``okn_cpl`` they are set at dispatch and by
cancel and error events, and two of them go whole to ``okn_dm_write_post``,
which reads them at the tag of the record it posts. The write scheduler
(14,316 cells) and the write post (13,091 cells) hold per-group heads and
tails and the chunk records in flops. The wide FIFOs take 29,703 cells: the
to-host data FIFO (6 x 512), the landing FIFO (4 x 561) and the descriptor
FIFO (8 x 111). They have at most eight entries and are read
combinationally at their head, so they stay in flops. The landing record
RAM is the only part that moved.

Unit timing before placement
----------------------------

The table of this section was taken under the earlier port delays of 30 %
of the period, on sources before the changes for the present port budget,
and is kept for its cells and areas. The slacks under the present SDC are
in Under the port budget below.

Each unit was synthesized alone at release sizes and timed before
placement as described above. Units marked "area" in the table were run
with ``ABC_AREA=1`` (``ABC_AREA=1 syn/run_flow.sh unit NAME``), because the
flow's default speed script took over half an hour per large module on a
shared machine. The area script maps in a single pass instead of five.
Cells count every instance in the unit, macros included, and the area
includes the macros.

The first runs left ``okn_queue_arb`` (-476 ps), ``okn_prp`` (-504 ps),
``okn_data_mover`` (-812 ps) and ``okn_cpl`` (-441 ps) short of 1739 ps.
Their second attempts are the slacks of the table. The rows of ``okn_regulator``, ``okn_data_mover``,
``okn_prp``, ``okn_cpl`` and ``okn_intr`` were run again with the area
script after the 1,024-bit rule, and all their columns are from those runs.
The cell and area columns of ``okn_queue_arb`` are from its first run,
because its second runs were made with other constraint files while the
flow settings were changing, and only the slack was compared. The other
units have no wrapper array above 1,024 bits at release sizes, so the rule
does not change them.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Macros
     - Worst slack (ps)
     - Failing endpoints
     - ABC script
   * - ``okn_bar_regs``
     - 2,160
     - 287
     - 0
     - 340
     - 0
     - area
   * - ``okn_ctrl_fsm``
     - 1,073
     - 137
     - 0
     - 864
     - 0
     - speed
   * - ``okn_queue_arb``
     - 179,780
     - 20,774
     - 0
     - 120
     - 0
     - area
   * - ``okn_regulator``
     - 93,499
     - 15,364
     - 9
     - 161
     - 0
     - speed
   * - ``okn_sqe_fetch``
     - 74,331
     - 13,812
     - 16
     - 158
     - 0
     - speed
   * - ``okn_parse``
     - 55,169
     - 38,128
     - 112
     - 563
     - 0
     - area
   * - ``okn_prp``
     - 43,273
     - 13,643
     - 30
     - 278
     - 0
     - area
   * - ``okn_data_mover``
     - 129,471
     - 28,762
     - 45
     - 67
     - 0
     - area
   * - ``okn_stage_buf``
     - 18,101
     - 55,813
     - 16
     - 456
     - 0
     - area
   * - ``okn_cpl``
     - 86,254
     - 28,201
     - 62
     - 147
     - 0
     - area
   * - ``okn_intr``
     - 40,491
     - 6,996
     - 6
     - 527
     - 0
     - area
   * - ``okn_axi_rd_mux``
     - 1,840
     - 202
     - 0
     - 472
     - 0
     - area
   * - ``okn_axi_wr_mux``
     - 7,875
     - 3,302
     - 8
     - 141
     - 0
     - area
   * - ``okn_fw_mailbox``
     - 13,592
     - 1,858
     - 0
     - 413
     - 0
     - area

With the speed script ABC spent over 35 minutes on ``okn_queue_state`` and
on ``okn_cpl`` without finishing. With the area script it took about 20 and
30 minutes. ``okn_queue_arb`` was found at 33 queues with the speed script
and checked at 129 queues with the area script only, which maps to slower
logic, so its figure is conservative. ``okn_axi_rd_mux`` was timed before
its R input buffer was added.

The second attempts changed these paths:

- ``okn_queue_arb``: the admission count is the AND of 8-bit limit vectors
  instead of a chain of minimums, the CQ and group of the pick are looked
  up a stage earlier, the shared tag pool takes each admission a cycle later,
  and the doorbell is registered before its check. The worst path left runs
  from a queue command to ``shared_free_q``.
- ``okn_prp``: the cursor RAM is read at the address on the request port,
  dispatch and prefetch offers are registered, and the cache victim is
  chosen from flops. The worst path left runs from ``b_where_q`` through the
  window lookup to ``prp_dm_req_ready``.
- ``okn_data_mover``: the write scheduler's pick over 64 groups is a
  two-level search registered a cycle ahead, so the RAM addresses come from
  flops. The worst path left runs from the ``rd_dm_req_ready`` input to the
  write chunk records.
- ``okn_cpl``: the join bits of each arriving event are read a cycle early,
  and the built bit is set from the registered tag. The worst path left runs
  from the join FIFO pointer through the read-ahead compare.

Most runs in this table were made before the wrappers buffered their
macro pins. A read address that drove a tiled RAM then reached every macro
of the tile unbuffered, so a path that ends on a macro address pin was
pessimistic by up to several hundred picoseconds. The logic depth ahead of
the net is real.

``okn_intr`` met timing by 18 ps with 64 levels, from ``timer_q`` through
the expiry compare and a priority chain over 129 vectors to the MSI-X table
read address (43,187 cells, 6,891 um2 and 4 macros on the same command). The
pick is now a tree of pairs, eight levels deep, and the unit meets timing by
527 ps. Its worst path runs from ``event_vector_s1`` through the table entry
merge of a BAR write to the table macros (25 levels). The tree takes about
3,100 more cells than the chain under the area script, and the MSI-X send
FIFO now sits in two macros.

Under the port budget
~~~~~~~~~~~~~~~~~~~~~

Every unit was synthesized alone under the present SDC at its layout sizes
(``syn/run_flow.sh unit NAME pnr``, the rows and cuts of
``syn/asap7/pnr_params.txt``; release sizes where the unit has no row) and
timed before placement at the slow corner. The "before" columns are of
1f992dc, the "after" columns of the present RTL. The ``okn_ctrl_fsm`` row
was run again on 1095741, after the unit's shutdown change, which came
after the runs of the other units. A piece with cut instances
treats a chain of buffers from one of its ports to a cut pin as a wire of
the parent (the ``CUT PINS`` exception of the SDC), and every path with a
gate on it keeps the port budget on the piece's side of the cut.

.. list-table::
   :header-rows: 1

   * - Unit
     - Before (ps)
     - Failing before
     - After (ps)
     - Failing after
     - Worst path after
   * - ``okn_ctrl_fsm``
     - 179.9
     - 0
     - 200.0
     - 0
     - event FIFO read pointer to ``ctrl_mbx_event``
   * - ``okn_bar_regs``
     - -91.6
     - 2
     - 208.6
     - 0
     - ``host_bar_ar`` to ``rd_data_q``
   * - ``okn_queue_arb``
     - -440.2
     - 71
     - -26.2
     - 4
     - ``ctrl_all_qcfg`` to ``u_state/cq_level_q``; ``reg_arb_allow`` to the pick -13.1
   * - ``okn_regulator`` (cut ``u_pipe``)
     - -368.6
     - 128
     - -351.4
     - 184
     - ``arb_reg_admit_valid`` through the issue select to the ``u_pipe`` pins (feedthrough); ``arb_reg_admit_valid`` to ``charge_units_q`` -133.8
   * - ``okn_regulator_pipe`` (cut ``u_verdict``, ``u_gcra_byte``)
     - -242.9
     - 12
     - -241.2
     - 16
     - ``issue_group`` to ``cancel_refresh_cfg`` (feedthrough); ``taken_units_s1`` to the ``u_gcra_byte`` count -113.8
   * - ``okn_regulator_verdict``
     - -167.9
     - 31
     - -31.6
     - 7
     - ``in_release_b`` to ``cmp_pb_s9``, a compare of two late inputs
   * - ``okn_gcra``
     - -238.8
     - 86
     - 127.7
     - 0
     - ``in_count`` through the first product tree levels to ``rows_s1``
   * - ``okn_sqe_fetch``
     - -364.4
     - 410
     - 44.8
     - 0
     - half-SQE RAM to the tracker lookup
   * - ``okn_parse``
     - 5.8
     - 0
     - 5.8
     - 0
     - error queue to ``parse_cpl_err``; ``ftl_nvme_cmd_ready`` to the FTL queue RAM +117.4
   * - ``okn_prp``
     - -595.4
     - 848
     - 10.5
     - 0
     - ``b_where_q`` through the lookup to the cache hold register
   * - ``okn_data_mover`` (cut ``u_to_host``, ``u_to_dev``)
     - -348.3
     - 618
     - 31.1
     - 0
     - ``cpl_dm_cancel`` to the cancel bits
   * - ``okn_dm_to_dev`` (cut ``u_land``)
     - -360.7
     - 393
     - 8.9
     - 0
     - ``buf_dm_alloc_ready`` to the chunk record wait bits
   * - ``okn_dm_to_host``
     - -201.4
     - 251
     - 19.8
     - 0
     - ``cancel_tag`` to the cancel register
   * - ``okn_dm_land``
     - 4.6
     - 0
     - 9.7
     - 0
     - ``rd_dm_rsp`` to the pair RAM macros
   * - ``okn_stage_buf``
     - -296.8
     - 70
     - -110.0
     - 3
     - ``mbx_buf_win_req_valid`` to ``buf_ftl_req_ready`` (feedthrough)
   * - ``okn_cpl``
     - -143.5
     - 38
     - 32.1
     - 0
     - ``arb_cpl_cq_head`` to the occupancy release register
   * - ``okn_intr``
     - -21.7
     - 11
     - 27.9
     - 0
     - beat FIFO read pointer to ``intr_wr_beat``
   * - ``okn_fw_mailbox``
     - -187.4
     - 810
     - 4.6
     - 0
     - ``ctrl_all_clear`` to ``mbx_all_task_valid`` (feedthrough) +38.5; internal +4.6
   * - ``okn_axi_rd_mux``
     - -59.4
     - 1
     - 43.6
     - 0
     - ``ctrl_all_quiesce`` to ``rd_dm_req_ready``, one gate (feedthrough)
   * - ``okn_axi_wr_mux``
     - -385.2
     - 745
     - 43.8
     - 0
     - ``cpl_wr_beat_valid`` to the steering queue

The ``okn_bar_regs`` and ``okn_fw_mailbox`` rows are at release sizes,
which are their layout sizes. The changes that closed these paths:

- No ready of a unit depends on the valid of another source. The BAR0
  write readies come from the AW and W hold registers, the write mux offers
  from registered copies of its three requests, the read mux gives the PRP
  and data reads two-entry input registers with a bypass, ``okn_cpl`` holds
  firmware and parse-error completions in a register each, and the mailbox
  gives each of its four event sources a one-entry register (Host memory
  port, Completion, Registers).
- Wide decodes after a port register moved ahead of it. The Write post
  carries the task bit of its record, the Write post pick registers its
  tag, final and cancel bits, and the PRP request ready comes from a
  one-request hold register (Data path).
- Configuration and returns entering a unit are registered where a cycle
  costs nothing: the interrupt aggregation settings and tick period, the
  slot pool's returns and limits, the mailbox read address (Interrupts,
  Data path, Registers).
- The SQE fetch picks its queue and class from registers, and the read
  ready and quiesce only gate the issue, so the doorbell path keeps its
  cycle count (SQE fetch).

Four units still miss. The misses of ``okn_regulator`` and
``okn_regulator_pipe`` cross the cuts: the admission valid selects the
group whose state the pipeline reads, and the issue group selects the cancel
sweep, each with logic on both sides of a cut. The charge sums of 22 bits
add endpoints to both, and the sums are read apart from the admission valid
so that it selects only between two reads. The whole unit without its
cuts misses by 219.2 ps (``arb_reg_admit_valid`` to ``cancel_group_q``, 16
levels) on 1f992dc. ``okn_queue_arb`` misses by 26.2 ps on the queue
configuration into the CQ levels and 13.1 ps on the group verdict into the
pick, and ``okn_regulator_verdict`` by 31.6 ps on a compare of two inputs
that arrive late.
``okn_stage_buf`` misses by 110.0 ps on three endpoints. Two of them
are feedthroughs of its media port arbitration (``mbx_buf_win_req_valid``
to ``buf_ftl_req_ready`` and ``ftl_buf_req_valid`` to
``buf_mbx_win_req_ready``), which need a registered arbitration of the
firmware window and the FTL, and the third is the write count into
``buf_dm_alloc_ready`` (-6.2 ps).

Regulator size
--------------

Synthesized alone at release sizes with the speed script
(``NUM_CORES=1 syn/run_flow.sh unit okn_regulator``), the regulator before
its reopening change had 172,211 cells and 24,925 um2. Most of it was
state that is read one group at a time but sat in flops:

- the six 64 x 32 parameter RAMs, each under the wrappers' 4,096-bit rule,
  with 66,000 cells between them (38%)
- the admission count and time held per group for the pipeline's pick,
  64 x 44 bits with their write decoders and read muxes
- the open test, a 40-bit magnitude compare per group split over two
  stages, with its three flag bits per group

The parameters are now one 192-bit word per group in a RAM kept twice,
which the wrappers place in macros. Admissions enter the pipeline in their
own cycle, so nothing is held per group for them, and the open bit is set
by an equality test per group. The per-group flops that remain are the
release time, the charge sums, the allowance and the request flags, which
the port and the pick read for every group at once.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells before
     - Cells after
   * - ``okn_regulator`` itself
     - 58,699
     - 38,633
   * - parameter RAMs
     - 66,559
     - 8 (macros)
   * - ``okn_regulator_verdict``
     - 16,650
     - 13,984
   * - ``okn_regulator_pipe`` with its four ``okn_gcra``
     - 30,898
     - 33,609
   * - state RAM
     - 5 (macros)
     - 5 (macros)
   * - all
     - 172,211
     - 86,239

The area falls from 24,925 to 14,565 um2, macros included (three
``fakeregfile_64x64`` before, nine after). The run before the change met
1739 ps by 171 ps and took 19 minutes. An earlier run of the new design
failed by 522 ps on 85 endpoints, every one of them at the end of the
carry-save rows of a GCRA instance, because the rows were a linear chain,
24 full adders deep for the byte release count. With a three-to-two tree,
seven levels for 24 rows, the regulator meets 1739 ps by 71 ps with no
failing endpoint, and the run took 17 minutes. The worst path runs from
the ``arb_reg_admit_valid`` input through the cancel match to
``cancel_group_q`` (20 levels). The background group pick, whose path
into the parameter RAM address failed by 446 ps in the whole-block run
below, is now registered a cycle ahead, and an admission drives the RAM
address from the port.

In the second whole-block run the pick itself failed by 343 ps under the
area script, from the controller clear through the issue one-hot and two
chained 64-way priority searches to ``pick_group_q`` (48 levels). The pick
is now held one-hot with its start as a mask, its candidates leave out the
clear and the reduce of the held pick's ready flag, and it is found by one
tree over 128 entries (see ``doc/regulator.rst``). No cycle of the
regulator changed. Synthesized alone at release sizes, the unit meets
timing under both scripts:

.. list-table::
   :header-rows: 1

   * - Command
     - Cells
     - Area (um2)
     - Worst slack (ps)
     - Slack into ``pick_group_q`` (ps)
     - Failing endpoints
   * - ``NUM_CORES=1 ABC_AREA=1 syn/run_flow.sh unit okn_regulator``
     - 104,046
     - 15,965
     - 304
     - 509
     - 0
   * - ``NUM_CORES=1 ABC_AREA=0 syn/run_flow.sh unit okn_regulator``
     - 93,499
     - 15,364
     - 161
     - 443
     - 0

The speed run is of the sources with the byte blocked test at full
precision, and the area run was not repeated on them. It has 1,666 cells
more than the run before that change, and the paths of the new compare and
of the exact byte release keep 861 ps or more of slack. The worst path of both runs is the one above, from
``arb_reg_admit_valid`` to ``cancel_group_q`` (19 and 22 levels), and the
path into the pick now
starts at the ``arb_reg_admit`` input. OpenSTA finds no path from
``ctrl_all_clear`` to ``pick_group_q``. Both runs were made with the macro
pin buffers but before the wrappers buffered their inputs.


Whole block
-----------

``make synth`` maps the whole block at release sizes with the area script.
It was run twice, on the sources before the changes of this note and on
the sources after the queue state, regulator, completion, interrupt and
RAM wrapper changes and the firmware data tasks, but before the split of
the mailbox. The second run took 57 min of wall time on two cores of the
shared machine. Cells count every instance of the unit, macros included,
and flops count every flop cell (``synth_stat.txt`` of each run). A third
run, on the sources after the split of the mailbox and before the pin
buffers of the wrappers and the regulator pick change, had 727,532 cells
and took 73 min.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells before
     - Cells after
     - Macros before
     - Macros after
     - Flops before
     - Flops after
   * - ``okn_data_mover``
     - 144,739
     - 139,822
     - 44
     - 45
     - 19,178
     - 17,592
   * - ``okn_queue_arb``
     - 183,775
     - 134,816
     - 0
     - 24
     - 16,266
     - 9,209
   * - ``okn_regulator``
     - 182,498
     - 97,735
     - 3
     - 9
     - 29,881
     - 14,370
   * - ``okn_cpl``
     - 115,458
     - 89,239
     - 58
     - 62
     - 15,542
     - 11,305
   * - ``okn_sqe_fetch``
     - 63,632
     - 66,853
     - 16
     - 16
     - 9,902
     - 10,438
   * - ``okn_parse``
     - 53,369
     - 53,226
     - 112
     - 112
     - 7,781
     - 7,781
   * - ``okn_prp``
     - 54,389
     - 44,430
     - 28
     - 30
     - 7,549
     - 5,240
   * - ``okn_intr``
     - 43,069
     - 40,992
     - 4
     - 6
     - 6,945
     - 5,906
   * - ``okn_fw_mailbox``
     - 13,543
     - 25,921
     - 0
     - 8
     - 2,342
     - 3,881
   * - ``okn_stage_buf``
     - 18,114
     - 20,712
     - 16
     - 16
     - 1,640
     - 1,692
   * - ``okn_axi_wr_mux``
     - 7,903
     - 7,899
     - 8
     - 8
     - 1,261
     - 1,261
   * - ``okn_axi_rd_mux``
     - 4,449
     - 4,449
     - 0
     - 0
     - 712
     - 712
   * - ``okn_bar_regs``
     - 2,074
     - 2,079
     - 0
     - 0
     - 321
     - 321
   * - ``okn_ctrl_fsm``
     - 991
     - 1,000
     - 0
     - 0
     - 160
     - 160
   * - top level
     - 105
     - 644
     - 0
     - 0
     - 3
     - 3
   * - all
     - 888,108
     - 729,817
     - 289
     - 336
     - 119,483
     - 89,871

The firmware data tasks added about 12,000 cells to ``okn_fw_mailbox`` and
a per-tag task vector to ``okn_data_mover``. The macros after are 16
``fakeram7_2048x39`` in the staging buffer, and the rest are register
files of the wrappers.

ABC runs once per kept module, one after another, so its time is set by the
few large modules. In an earlier run ``okn_cpl`` took at least 18 min,
``okn_queue_state`` 10 min, ``okn_data_mover`` 7 min and ``okn_queue_arb``
4.5 min, and no other module more than 3 min. The settings that helped are
the ones in ``config.mk.in``: keeping the hierarchy, so ABC sees one unit at
a time, and the area script for the whole block.

Before placement (OpenSTA at the slow corner on the ``make synth``
netlist, ``syn/asap7/sta_report.tcl``) the first run missed 1739 ps by
902 ps with 2,528 failing endpoints, and the second misses it by 641 ps
with 5,899 failing endpoints. The third misses it by 495 ps with 5,873
failing endpoints. Three units have failing endpoints in each of these
runs, and the fourth run below has none.

.. list-table::
   :header-rows: 1

   * - Run
     - Unit
     - Start
     - End
     - Levels
     - Slack (ps)
     - Failing endpoints
   * - before
     - ``okn_fw_mailbox``
     - ``mbx_parse_win_tag``
     - ``mbx_parse_win_tag``
     - 3
     - -902
     - 7
   * - before
     - ``okn_parse``
     - ``u_fw_mailbox/mbx_parse_win_tag``
     - command table macros
     - 3
     - -517
     - 448
   * - before
     - ``okn_regulator``
     - ``charge_count_q``
     - ``u_pipe/admit_count_s1``
     - 73
     - -444
     - 2,073
   * - after
     - ``okn_parse``
     - ``u_fw_mailbox/win_valid_q``
     - command table macros
     - 5
     - -641
     - 448
   * - after
     - ``okn_data_mover``
     - ``u_parse/tag_s4``
     - ``tag_task_q``
     - 15
     - -422
     - 5,364
   * - after
     - ``okn_regulator``
     - ``u_ctrl_fsm/ctrl_all_clear``
     - ``pick_group_q``
     - 48
     - -343
     - 87
   * - third
     - ``okn_parse``
     - ``u_fw_mailbox/u_read.mbx_parse_win_tag``
     - command table macros
     - 3
     - -495
     - 448
   * - third
     - ``okn_data_mover``
     - ``u_parse/tag_s4``
     - ``tag_task_q``
     - 15
     - -422
     - 5,364
   * - third
     - ``okn_regulator``
     - ``u_ctrl_fsm/ctrl_all_clear``
     - ``pick_group_q``
     - 51
     - -298
     - 61

The command table paths are the window read address of the mailbox, which
reaches the 64 command table macros through one unbuffered net. The
-902 ps path of the first run, a hold loop on the window tag flop, is gone
in the second. In the third the address leaves a flop of the mailbox with
no logic after it, but one inverter of that flop still drives all 64
macro pins (320 fF, 2,057 ps). The wrappers now buffer their inputs and
macro pins (see RAM macros), which removes this net and any like it on
the other wide macro arrays. The ``okn_data_mover`` path is
new with the firmware data tasks. The parse dispatch decodes its tag
straight into the per-tag task vector of the data mover, and registering
the dispatch in the data mover first would remove it. The
``okn_regulator`` path is the background group pick with the controller
clear, now restructured (see Regulator size). ``okn_queue_arb``,
``okn_cpl``, ``okn_intr``, ``okn_sqe_fetch`` and ``okn_fw_mailbox`` have
no failing endpoint in the third run.

A fourth run was made on the sources with the pin buffers of the wrappers,
the new regulator pick, the registered dispatch of the data mover and the
PRP list windows of firmware tasks. It has 748,433 cells and 336 macros,
took 41 min on two cores, and meets 1739 ps before placement by 92 ps with
no failing endpoint. Its worst path is in ``okn_queue_arb``, from
``arb_fetch_admit_valid`` to ``group_state_q`` through 39 levels. The pin
buffers add about 21,000 cells over the third run.

A fifth run (46090e9) was made after the staging buffer request register,
the regulator allowance change, the queue arbitration tag change and the
refusal of a CREATE of a busy SQ. It has 750,719 cells and 336 macros, its
synthesis took 35 min on two cores, and it meets 1739 ps before placement
by 196.9 ps with no failing endpoint. The worst path runs in ``okn_prp``
from ``b_where_q`` to the parked flags of its task entries (35 levels),
and the admission path of ``okn_queue_arb`` follows at 199.5 ps (42
levels). ABC maps each run afresh, so a path can move by tens of ps
between runs on the same logic.

A sixth run (dd44264) has the RTL before the port budget changes and the
present SDC, whose port
delays leave 35 % of the period inside the block on each side of a port.
It has 756,646 cells and 336 macros, its synthesis took 52 min on two
cores, and it misses 1739 ps before placement by 359.5 ps on 314
endpoints (35,786.9 ps in all). Every failing path starts or ends at a
port of the block:

.. list-table::
   :header-rows: 1

   * - Path
     - Failing endpoints
     - Worst slack (ps)
     - Levels
   * - ``ftl_nvme_cpl`` to the Write post hold (``rec_final_q``) of ``okn_data_mover``
     - 219
     - -244.5
     - 21
   * - ``nvme_ftl_wr_post`` register to the ``nvme_ftl_wr_post_valid`` output
     - 1
     - -359.5
     - 21
   * - ``ftl_nvme_release`` to the slot pool pick of ``okn_stage_buf``
     - 23
     - -217.1
     - 22
   * - ``fw_mbx_ar`` to the read data register of ``okn_fw_mailbox``
     - 43
     - -161.9
     - 19
   * - ``ftl_nvme_cmd_ready`` to the FTL queue RAM of ``okn_parse``
     - 25
     - -33.2
     - 15
   * - the job FIFO of ``okn_dm_to_host`` to ``buf_ftl_req_ready``
     - 1
     - -150.4
     - 18
   * - ``host_bar_aw`` to ``bar_host_awready`` and ``bar_host_wready`` (feedthroughs)
     - 2
     - -137.5
     - 9

The present RTL (1095741, ``make synth``) has 826,139 cells and 330
macros. Its synthesis took 22 min of flow time on a machine at a load
average of 5 to 13, with a peak of 3.2 GB, and it misses 1739 ps before
placement by 77.2 ps on 162 endpoints (4,167.3 ps in all). Every failing
path starts at an FTL port of the block:

.. list-table::
   :header-rows: 1

   * - Path
     - Failing endpoints
     - Worst slack (ps)
     - Levels
   * - ``ftl_buf_req_valid`` through the media port arbitration of
       ``okn_stage_buf`` and the slot grant to the Write records of
       ``okn_data_mover`` (``rec_pending_q``)
     - 83
     - -77.2
     - 20
   * - ``ftl_nvme_cmd_ready`` to the write enable and counts of the FTL
       queue RAM of ``okn_parse``
     - 37
     - -43.9
     - 16
   * - ``ftl_buf_req_valid`` through the media port arbitration to the read
       data register of ``okn_fw_mailbox``
     - 30
     - -27.6
     - 16
   * - ``ftl_nvme_cpl`` through the completion tag match of the Write post
       to its pick and free slot registers (``pick_tag_s1``,
       ``free_slot``)
     - 12
     - -27.0
     - 12

The first and third rows are the media port feedthroughs that
``okn_stage_buf`` still has alone (Under the port budget), followed by
logic of the unit behind them. The run before, on 55e6a20, had 825,972
cells and 330 macros and missed by 82.9 ps on 111 endpoints (3,191.9 ps
in all), which were 81 of the first row at -82.9 ps and 30 of the third
at -27.6 ps. It took 21 min on a machine running other builds. Between
the two runs only ``okn_ctrl_fsm`` changed, so the second and fourth rows
are logic that the earlier run mapped faster. The second row also failed
in a run on 8e9c1c8 (775,898 cells, before the last changes of
``okn_prp``, ``okn_queue_arb``, ``okn_regulator_verdict``, the regulator
lead bound and the PRP list window marks), on 32 endpoints by 37.2 ps.

The paths of an earlier whole-block run that these units no longer show
are gone since the second timing attempts. This includes the path from
``okn_parse`` into ``okn_prp`` (-668 ps), which started at ``tag_s4`` of
``okn_parse`` and ended at ``b_where_q``. ``okn_prp`` now registers the
dispatch before it reaches the cursor RAM or the cache, so the path ends
in that register, and ``okn_prp`` has no failing endpoint in either run.

Unit layouts
------------

The block is laid out unit by unit. At the reduced sizes ``okn_top`` still
synthesizes to about 423,000 cells, and at the gate sizes to 329,320, both
far past the 40,000 cells that the flow routes in reasonable time on these
machines. ``make pnr`` runs ``make unitpnr`` for each unit instanced in
``okn_top``, or for each piece of a unit that is laid out in pieces, one
after another, from the same config template and SDC, and
then prints the figures of every finished run with
``syn/flow_figures.py``. Each run goes to ``finish``, and
``syn/asap7/signoff_report.tcl`` then reads ``6_final.odb`` with the
extracted ``6_final.spef``. ``make pnr`` has not been run as a whole.

A unit of more than 40,000 cells at release sizes is laid out at the sizes
of its row in ``syn/asap7/pnr_params.txt``, and every other unit at its
release defaults. A row holds only the parameters the unit has, taken from
the reduced sizes above, or from the gate sizes where only those bring the
unit under about 30,000 cells. NUM_QUEUES is NUM_IO_QUEUES + 1, and the
NUM_VECTORS of ``okn_intr`` equals NUM_QUEUES, as ``okn_top`` connects
them. ``syn/run_flow.sh`` writes the sizes, the cut instances and the
commit of the sources into the run's build folder (``sizes.txt``,
``cut.txt``, ``commit.txt``). Every layout
below was made from a checkout of that commit, so the
sources did not change under the run.

Cells at release sizes are those of the second ``make synth`` run above.
Cells at the layout sizes come from ``syn/run_flow.sh unit NAME pnr``, which
maps with the speed script like the layout runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at release sizes
     - Sizes laid out
     - Cells at those sizes
   * - ``okn_data_mover``
     - 139,822
     - NUM_CMD_TAGS 64, NUM_DATA_READ_TAGS 16, NUM_GROUPS 8
     - 77,071 in four pieces
   * - ``okn_queue_arb``
     - 134,816
     - NUM_QUEUES 9, NUM_CMD_TAGS 64, NUM_GROUPS 8
     - 18,014
   * - ``okn_regulator``
     - 97,735
     - NUM_GROUPS 8
     - 54,599 in four pieces
   * - ``okn_cpl``
     - 89,239
     - NUM_QUEUES 2, NUM_CMD_TAGS 16
     - 28,609
   * - ``okn_sqe_fetch``
     - 66,853
     - NUM_QUEUES 9, NUM_CMD_TAGS 64, NUM_FETCH_TAGS 16
     - 18,939
   * - ``okn_parse``
     - 53,226
     - NUM_QUEUES 9, NUM_CMD_TAGS 64, NUM_NAMESPACES 4
     - 23,863
   * - ``okn_prp``
     - 44,430
     - NUM_CMD_TAGS 64
     - 33,653
   * - ``okn_intr``
     - 40,992
     - NUM_VECTORS 9
     - 12,292
   * - ``okn_fw_mailbox``
     - 25,921
     - release
     - 33,622
   * - ``okn_stage_buf``
     - 20,712
     - release
     - as at release
   * - ``okn_axi_wr_mux``
     - 7,899
     - release
     - as at release
   * - ``okn_axi_rd_mux``
     - 4,449
     - release
     - as at release
   * - ``okn_bar_regs``
     - 2,079
     - release
     - as at release
   * - ``okn_ctrl_fsm``
     - 1,000
     - release
     - 1,174

Cells at the layout sizes were measured on the sources of 81a688a, on
those of 37c8cf9 for ``okn_prp``, whose RTL changed in between, on
7b6abeb for the pieces below, and on 1095741 for ``okn_ctrl_fsm``. On 37c8cf9 ``okn_fw_mailbox`` has 33,622
cells at release sizes with the speed script, still under 40,000. The
trials at smaller sizes below were made on 81a688a. We looked for smaller
sizes wherever a unit was past about 30,000 cells at the reduced sizes:

- ``okn_cpl`` has 41,921 cells at the reduced sizes and 42,780 at
  NUM_QUEUES 5 and NUM_CMD_TAGS 32, where its context RAM falls under the
  1,024-bit rule and goes to flops. At the gate sizes (NUM_QUEUES 2,
  NUM_CMD_TAGS 16) it has 28,609, and we lay it out there. The CQE output
  FIFO of ``okn_cpl_cq`` (10,577 cells) does not shrink with the sizes.
- ``okn_data_mover`` keeps its to-host data FIFO (15,945 cells), landing
  FIFO (11,652) and descriptor FIFO (4,853) at any size. At the gate sizes
  it had 74,260 cells against 72,530 at the reduced sizes, because its
  landing pair RAM goes to flops.
- ``okn_regulator`` keeps its four ``okn_gcra`` stages (25,201 cells) and
  its verdict stage (14,501) at any number of groups. At NUM_GROUPS 2 it
  had 55,150 cells against 53,799 at NUM_GROUPS 8.
- ``okn_prp`` has 35,965 cells at its layout sizes, most of them in the
  PRP list cache at any number of tags (20,291 of 33,653 before the list
  window marks were added). The cache has 16 windows, a constant of
  ``okn_prp``. Synthesized alone with 8 windows, from a trial row that was
  not kept, it has 10,600 cells.

No parameter brings ``okn_data_mover`` or ``okn_regulator`` under about
30,000 cells, so both are laid out in pieces. ``okn_prp`` is laid out whole
at the reduced sizes, like ``okn_fw_mailbox`` at a similar size, because
its only large part is the list cache and that cut fails timing (see
below). At 35,965 cells it is past the 30,000 that route in about an hour
on this machine, and its layout took 50 min with six cores.

Pieces
~~~~~~

A row of ``pnr_params.txt`` can end with ``cut`` and a list of instances
of the unit. ``syn/asap7/cut_instances.tcl`` runs in the flow's hook after
elaboration (``SYNTH_CANONICALIZE_TCL``) and applies Yosys
``expose -evert`` to each of them. The instance is removed and every net
on its pins becomes a port of the piece, named after the instance and the
pin (``u_pipe_issue_valid``). The clock pin is dropped, because a clock
that leaves through an output port would be timed and buffered as data.
The reset pin stays as an output. Each cut instance is laid out as a unit
of its own, from a row that gives its module the parameters its parent
passes at the reduced sizes. Every piece runs with the same config and SDC
as a whole unit, and ``make pnr`` lays out each of them.

We cut the largest instances until every piece had at most about 30,000
cells. Each cut is at an instance of the unit or of its direct child, and
no RTL changed. The cells, port bits and slack before placement come from
``syn/run_flow.sh unit NAME pnr`` on 7b6abeb, and those of ``okn_gcra``
on 9cbc52e, where the byte count is 22 bits wide.
On 7b6abeb, with ``okn_gcra`` at 7,242 cells, the pieces of
``okn_regulator`` add up to 54,599 cells, against 54,561
for the unit whole on 37c8cf9, whose regulator RTL is the same. Those of
``okn_data_mover`` add up to 77,071, against 74,126 whole on 7b6abeb (the
same command with ``cut`` taken off the row). The difference lies in the
two pieces that contain a cut, because logic at a cut is no longer
simplified across it. The ``okn_data_mover`` piece has 7,575 cells against
5,788 in the unit's own module, and ``okn_dm_to_dev`` 22,828 against
21,755 for its module with the write scheduler and write post.

.. list-table::
   :header-rows: 1

   * - Piece
     - Sizes
     - Cut
     - Cells
     - Port bits
     - Slack before placement (ps)
   * - ``okn_data_mover``
     - NUM_CMD_TAGS 64, NUM_DATA_READ_TAGS 16, NUM_GROUPS 8
     - ``u_to_host``, ``u_to_dev``
     - 7,575
     - 5,768
     - 218.7
   * - ``okn_dm_to_host``
     - NUM_CMD_TAGS 64
     - none
     - 28,306
     - 1,926
     - 527.3
   * - ``okn_dm_to_dev``
     - NUM_CMD_TAGS 64, NUM_DATA_READ_TAGS 16, NUM_GROUPS 8
     - ``u_land``
     - 22,828
     - 2,307
     - 235.5
   * - ``okn_dm_land``
     - NUM_DATA_READ_TAGS 16
     - none
     - 18,362
     - 901
     - 619.1
   * - ``okn_regulator``
     - NUM_GROUPS 8
     - ``u_pipe``
     - 6,297
     - 478
     - 202.4
   * - ``okn_regulator_pipe``
     - NUM_GROUPS 8
     - ``u_verdict``, ``u_gcra_byte``
     - 27,125
     - 1,215
     - 311.7
   * - ``okn_regulator_verdict``
     - NUM_GROUPS 8
     - none
     - 13,935
     - 622
     - 501.6
   * - ``okn_gcra``
     - COUNT_W 22 (``u_gcra_byte``)
     - none
     - 10,126
     - 277
     - 127.7

The ``okn_data_mover`` piece is mostly wiring between its two halves and
the other units, so its die is set by its pins. They need an edge of
171 um, against 53 um for its cells at 30 % utilization. It is the only
piece whose die the pin rule enlarges.

A path that crosses a cut is timed as two paths, each against the unit
port delays of 65 % of the period outside the piece. Under the port budget
the two parts together fit one period, but the wire and skew between the
pieces are not checked after placement. Such a path is timed whole only
before placement, in the synthesis of the unit (``syn/run_flow.sh unit
NAME``). A path between two
units is likewise timed whole only in ``make synth``.

A net that runs from a port of a piece to a cut pin, or from a cut pin to
a port, through buffers only is a wire of the parent, such as ``rst_n``
or a bus passed down to the cut instance. The SDC cuts its path, because
it holds no logic of the piece and is no feedthrough. Without the
exception the reset wire of each piece fails against the ``clk`` port
delays at both its ends (by 3,684.5 ps in ``okn_regulator`` before
placement, where the unbuffered reset net slows the buffer's input), and
every bus bit passed down counts as a feedthrough. A path through a gate between a port and a
cut pin is still timed, against ``clk`` from or to a flop and as a
feedthrough from port to port. The SDC reads the cut instances from
``OKN_PNR_CUT``, which the config exports to every flow step and
``syn/run_flow.sh`` to its timing before placement.

We also tried the cut of ``u_cache`` from ``okn_prp``. ``okn_prp`` then
had 13,616 cells and ``okn_prp_cache`` 20,888, but the cache missed
1739 ps before placement by 239 ps on six endpoints. A lookup is a
combinational round trip through both pieces (``lookup_addr`` in,
``lookup_hit`` out, ``fetch_valid`` back in, ``lookup_slot`` out), and the
port delays of that run (30 % of the period on each side) took 60 % of the
period from it. Whole, at its layout sizes and under the unit port
budget, ``okn_prp`` has 35,965 cells and meets 1739 ps before placement
by 77.7 ps (``syn/run_flow.sh unit okn_prp pnr``), on the feedthrough from
``ctrl_all_quiesce`` to ``prp_rd_req_valid``. Its worst register path
(79.8 ps) runs from the ``dm_prp_task_done_tag`` port to the window holds
(``held_q``). A
parameter for the number of windows, with the release value of 16, would
let the reduced sizes take 8 windows and bring the unit to about 24,000
cells.

The die is sized after synthesis. ``syn/run_flow.sh`` reads the unit's cell
area from the synthesis report and counts its port bits in the netlist.
The core holds the cells at the config's 30 % utilization, unless the pins
need a longer edge. A pin takes every second track of M4 or M5 (96 nm),
80 % of the edge is counted as usable, and the core margin is 1 um. When
the pins need more room, the script lowers ``CORE_UTILIZATION`` for that
run and writes the result to ``die_size.txt`` in the build folder.

The tables give what ``syn/flow_figures.py`` reads from each run. The
script fails a unit whose summary, die size, commit, sizes, step logs or
any of their lines are missing, or whose timing was read on placement
parasitics. Slack is in ps, and the flow time is the sum of the wall times
of the flow steps with ``NUM_CORES=3``, on a shared machine whose load
average reached 30. Cells are the placed standard cells after timing
repair, without fill and tap cells. A run passes when every signal net has
a wire, the detailed router ended with no violation, and no setup or hold
check fails at either corner. Every unit laid out so far kept the 30 %
utilization, so the branch of the script that lowers it has not been
exercised by a run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Sizes
     - RTL
     - SDC
     - Port bits
     - Cells
     - Macros
     - Die (um)
     - Utilization
     - Flow time
   * - ``okn_ctrl_fsm``
     - release
     - 1095741
     - 1095741
     - 497
     - 1,462
     - 0
     - 24.2 x 24.2
     - 30.0 %
     - 5 min
   * - ``okn_bar_regs``
     - release
     - 6bf6617
     - acc9d94
     - 459
     - 2,489
     - 0
     - 33.5 x 33.5
     - 30.0 %
     - 23 min
   * - ``okn_axi_rd_mux``
     - release
     - 98be20f
     - acc9d94
     - 1,411
     - 6,243
     - 0
     - 54.0 x 54.0
     - 30.0 %
     - 36 min
   * - ``okn_gcra``
     - COUNT_W 22
     - 9cbc52e
     - acc9d94
     - 277
     - 10,063
     - 0
     - 70.9 x 70.9
     - 30.0 %
     - 13 min
   * - ``okn_intr``
     - NUM_VECTORS 9
     - d7556b8
     - acc9d94
     - 550
     - 12,492
     - 0
     - 79.2 x 79.2
     - 30.0 %
     - 23 min
   * - ``okn_prp``
     - NUM_CMD_TAGS 64
     - 9378a5e
     - 3a71b21
     - 861
     - 37,335
     - 9
     - 154.9 x 154.9
     - 30.0 %
     - 50 min

.. list-table::
   :header-rows: 1

   * - Unit
     - Unrouted nets
     - Router DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Result
   * - ``okn_ctrl_fsm``
     - 0
     - 0
     - 175.0
     - 19.6
     - 380.7
     - 8.9
     - pass
   * - ``okn_bar_regs``
     - 0
     - 0
     - 74.4
     - 23.1
     - 329.2
     - 7.6
     - pass
   * - ``okn_axi_rd_mux``
     - 0
     - 0
     - 38.9
     - 36.5
     - 135.1
     - 11.7
     - pass
   * - ``okn_gcra``
     - 0
     - 0
     - 66.2
     - 37.4
     - 303.1
     - 12.9
     - pass
   * - ``okn_intr``
     - 0
     - 0
     - 11.0
     - 26.4
     - 283.3
     - 10.0
     - pass
   * - ``okn_prp``
     - 0
     - 0
     - -19.1
     - 33.6
     - 116.3
     - 7.9
     - fail

Rows with the SDC of acc9d94 were laid out from a checkout of the RTL
commit they give, with the SDC and flow scripts of acc9d94 added where
that commit did not have them, and with ``NUM_CORES=2``. The ``okn_intr``
row is of ``make unitpnr UNIT=okn_intr`` on d7556b8, and the ``okn_gcra``
row of ``make unitpnr UNIT=okn_gcra`` on 9cbc52e. Their SDC and flow
scripts are those of acc9d94, with the flow's default ``NUM_CORES=3``. The
``okn_prp`` row is of ``NUM_CORES=6 make unitpnr UNIT=okn_prp`` on
9378a5e.

- ``okn_gcra`` routed with no violation left. Its worst setup path at WC
  runs from ``in_count`` through the first product tree levels into
  ``rows_s1`` (66.2 ps). The peak memory of the run was 5.6 GB, in
  detailed routing.
- ``okn_bar_regs`` has no feedthrough left. Its worst setup path at WC
  runs from ``host_bar_ar`` into ``rd_data_q`` (74.4 ps). The peak memory
  was 3.2 GB, in detailed routing.
- In ``okn_axi_rd_mux`` the worst setup path at WC is the feedthrough
  from ``ctrl_all_quiesce`` to ``rd_prp_req_ready`` (38.9 ps), and the
  worst against ``clk`` runs from the R FIFO read pointer to
  ``rd_prp_rsp`` (41.3 ps). The peak memory was 3.0 GB.
- The ``okn_data_mover`` piece (ef3ef8e, die 171 um at 3.2 %
  utilization, set by its 5,952 pins) was stopped in its first detailed
  routing pass, at 20 % with no violation yet, because the router had
  reached 13.8 GB and was growing by about 2 GB a minute with 3 GB left
  on the machine. After global routing it had 15,353 instances and a
  worst setup slack at WC of -122.2 ps on 621 endpoints (global-route
  parasitics), the worst at ``dm_buf_req``, and hold was met by 18.7 ps.
  The flow had taken 40 minutes to that point.
- ``okn_dm_land`` (ef3ef8e, die about 110 um) was stopped after 40
  minutes, in the setup repair after global routing, when the time given
  to these runs was up. Global routing had ended with no overflow. After clock tree
  synthesis and repair it had 21,456 instances and a worst setup slack at
  WC of -72.9 ps on 412 endpoints, the worst at the write enable of a
  pair RAM macro (placement parasitics), and hold was met by 10.0 ps. On
  global-route parasitics repair was between -82 and -98 ps on 413
  endpoints, the worst at ``data_s1``.
- ``okn_intr`` routed with no violation left. Its worst setup path at WC
  runs from ``cpl_intr_cqe_valid`` to the table RAM read data (11.0 ps).
  The peak memory was 5.8 GB, in detailed routing.
- ``okn_prp`` routed with no violation left and meets hold at both
  corners and setup at BC, but misses setup at WC by 19.1 ps (856.3 ps in
  all). The failing paths start at ``filled_q`` and end at the window
  keys (``addr_q``) of the list cache, through 25 cells. Read from the
  RTL, not traced cell by cell, that logic is the pick of the window whose
  chain is followed, the compare of the followed address with every window
  and the allocation decision. The peak memory was 15.7 GB, in
  detailed routing. A second attempt registered the pick of the followed
  window, took prefetch offers from a registered queue head and applied a
  task release last in the window flag update. Its layout (same target
  and sizes) cut the failing endpoints to 51 and the total to 266.0 ps,
  but missed by 28.0 ps on paths from the ``dm_prp_task_done_tag`` port
  through the task release compare of ``okn_prp_task`` into the window
  hold, open and current flags, with 6.4 ps more on paths from the stage B
  cursor of ``okn_prp`` to the window keys. That change is not in the
  block, and the miss stays at the first layout's 19.1 ps.

The RTL of ``okn_sqe_fetch`` (ae8500d), ``okn_dm_to_dev``,
``okn_dm_to_host`` and ``okn_cpl`` (ef3ef8e) was not laid out. At most two layouts ran
at once and the smaller units went first, so no run of these was started.

The ``okn_ctrl_fsm`` row is of ``make unitpnr UNIT=okn_ctrl_fsm`` on
1095741, the RTL with the shutdown that outlives a controller reset, with
the flow's default ``NUM_CORES=3``. Its worst setup path at WC runs from
the event FIFO read pointer to ``ctrl_mbx_event`` (175.0 ps), and at BC
from ``mbx_ctrl_qcfg_valid`` into ``ctrl_all_qcfg`` (380.7 ps). The worst
hold path at both corners runs from ``intr_ctrl_fatal`` into
``fatal_pend_q``. The peak memory was 1.6 GB, in detailed routing. The
same command on the RTL before the change (669818e) gave the earlier
layout's figures again (1,455 cells, 134.5, 15.1, 349.0 and 6.6 ps), with
its worst setup path at WC from ``arb_ctrl_stat_busy`` into
``ctrl_all_qcfg``. The new flop (``shutdown_in_reset_q``) is on none of
the paths that the reports list. The flow took 5 min against the earlier
32, on a machine at a load average of 8 to 13.

``okn_axi_wr_mux`` has no layout of the present RTL. Under the port delays of 30 % its earlier RTL routed clean with
55.5 ps of setup slack at WC, and under the present SDC that RTL was
stopped in repair after clock tree synthesis at -328.9 ps.

``okn_gcra``, a submodule of ``okn_regulator``, was laid out alone under
an earlier SDC (fixed minimum port delays of 80 ps in and -70 ps out, no
reference pin). It routed with no DRC violation and with 662.7 and 21.6 ps
of setup and hold slack at WC and 946.6 and 21.6 ps at BC. Its layout on
9cbc52e is in the unit layout tables.

``okn_stage_buf`` at release sizes (81a688a) stopped at clock tree
synthesis. Its 16 ``fakeram7_2048x39`` macros give it a die of about
430 um on a side. After placement the worst setup path runs from the
``ftl_buf_req_valid`` port through the media pick (``win_pick``) and the
lane write-data mux to the write data of a lane RAM macro, and misses by
1,214 ps at WC (placement parasitics, ideal clock). The pick selects 512
data bits spread over all 16 macros. Hold repair after clock tree synthesis
found 717 endpoints failing by up to 223 ps, the worst of them on lane RAM
write data, and stopped at the flow's buffer limit (RSZ-0060) after 7,289
buffers. The FTL, mailbox and data mover requests reach the macro pins with
no register between. A request stage in front of the lane RAMs would take
the ports off these paths, and the unit has not been run again.

``okn_sqe_fetch`` at its reduced sizes has no routed result yet. On
9cba99a, as on 1f9e2d2 before, hold repair after clock tree synthesis
fixed 313 endpoints with 587 buffers, and after global routing, with no
overflow, the worst setup slack at WC was 97.7 ps on global-route
parasitics. The detailed router left 4,519 violations after its first
pass and was at 3,360 halfway through its second, after 2 h 40 min on a
machine at a load of 35 to 45 and 7.4 GB, when the run was stopped to
leave memory for other runs. This is the second run of the unit that
reached detailed routing and did not finish it. ``okn_cpl`` at the gate sizes
(9cba99a) routed globally with no overflow and a worst setup slack at WC
of 321.8 ps, after hold repair had fixed 93 endpoints with 86 buffers. The
detailed router was killed by signal 9 in its first pass, at 30 % with
1,148 violations and a peak of 7.9 GB, and its log gives no other cause.

``okn_parse`` at its reduced sizes (9cba99a) stopped in global routing
(GRT-0116) after 62 minutes of flow time. Hold repair after clock tree
synthesis had fixed 920 endpoints with 2,695 buffers, and the worst setup
slack at WC was then 473 ps on placement parasitics. After its 30 extra
iterations the global router still had five gcells over capacity by one
track each, all vertical, four on M3 and one on M7. They lie at the left
edge of the 144 um die, about 62 um up, where the nets of the SQE,
namespace and completion ports meet those of the command table macros.
A second run (65d1aa5) placed the cells at 25 % utilization instead of
30 % (``utilization 25`` in the unit's row of ``pnr_params.txt``), on a
die of 155 um. Global routing then ended with no overflow and a worst
setup slack at WC of 436 ps on global-route parasitics. The detailed
router left 4,798 violations after its first pass and was at 2,137, 80 %
through its second, when the run was stopped because the memory available
on the machine fell under 1.5 GB. The router had reached 11.5 GB.

The ``okn_regulator`` piece (7b6abeb) reached detailed routing three
times and was stopped each time, because the memory available on the
shared machine fell under 3 GB. Its die is 56.7 um on a side at 30 %
utilization. Hold repair after clock tree synthesis fixed 115 endpoints
with 116 buffers, and global routing ended with no overflow and a worst
setup slack at WC of 83.3 ps on global-route parasitics. The first
detailed routing had 1,790 violations after its first pass.

The runs of ``okn_stage_buf``, ``okn_sqe_fetch``, ``okn_cpl``,
``okn_parse`` and the ``okn_regulator`` piece above were made under the
port delays of 30 %. ``okn_fw_mailbox``, ``okn_queue_arb``, ``okn_prp``
and the pieces of ``okn_data_mover`` and ``okn_regulator`` have no finished
layout under the present SDC.

Gate-level tests
----------------

``make gate`` synthesizes ``okn_top`` at the small sizes of
``dv/gate/gate_params.txt`` (``syn/run_flow.sh gate``, area script) and
runs two tests on that netlist in Icarus Verilog, with the ASAP7 cell
models (``*RVT*.v`` and ``empty.v`` of
``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and the macro models in
``syn/models``. The cell models' timing checks are not run, so the
simulation has no delays. ``make gate UNIT=NAME`` runs only the reset check,
on the routed netlist of a unit that was laid out, otherwise on the
synthesized netlist of a unit or of the release block.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Gate size
   * - NUM_IO_QUEUES
     - 1
   * - NUM_CMD_TAGS
     - 16
   * - NUM_FETCH_TAGS
     - 4
   * - NUM_DATA_READ_TAGS
     - 4
   * - NUM_GROUPS
     - 2
   * - NUM_SLOTS
     - 8
   * - NUM_NAMESPACES
     - 1

These are the two queues of the formal proofs. Command tags are 16 rather
than eight because the enabled admin SQ holds eight of its own, and the
I/O queue needs the rest. At these sizes the netlist still has 329,320
cells (62,983 um2) and 60 macros, because the FIFOs and arrays of 4,096
bits or fewer that carry 256-bit data stay in flops at any queue count.
In the run on 60bb4a2, whose RTL is that of 1095741, the synthesis took
5 min of flow time on a machine at a load average of about 7, and the two
simulations with their compilation 2.5 min, with a peak of 3.5 GB. Timed
before placement at the slow corner, this netlist misses 1739 ps by
30.4 ps on 33 endpoints, all at registers that fail in the whole-block
run, the Write records of ``okn_data_mover`` (17, from
``ftl_buf_req_valid``) and the mailbox read data (16). The tests below run
without delays, so the miss does not touch them.

Directed Read
~~~~~~~~~~~~~

``dv/gate/tb_gate_read.sv`` is a module testbench of its own, written from
the interface specification, because Icarus cannot run the Verilator
testbench. It drives every input on the falling edge and samples one
timestep later. The sequence is:

- ``rst_n`` low for eight cycles from an unknown state, with every valid
  and ready output checked low.
- AQA, ASQ and ACQ, then CC with EN, IOSQES 6 and IOCQES 4, and CSTS read
  until RDY.
- Through the mailbox, namespace 1 (4,096 blocks of 512 bytes), CQ 1 with
  interrupts on vector 1, then SQ 1 on CQ 1 and group 0, 16 entries each.
- MSI-X entry 1 written and unmasked.
- One Read in SQ entry 0 (CID 5A17h, SLBA 20h, four blocks, PRP1 at offset
  100h of its page) and the SQ 1 tail doorbell.
- An FTL model that checks the command, fills a granted slot through the
  media port, posts chunk 0 (2,048 bytes) and completes the tag.
- A host memory model (64-bit base 8_0000_0000h, in-order reads after six
  cycles, writes after their AW, B in order) that records every write.

The test passes when the data page holds the 2,048 bytes at offset 100h
with the rest of the page untouched, exactly one SQE read and one FTL
command were seen, the one CQE carries CID, SQ 1, SQHD 1, phase 1, success
and DW0 zero, the one MSI-X write carries the vector's data, the CQE AW
follows every data AW and the MSI-X AW follows the CQE's, all three share
one AWID, and CSTS still reads RDY without CFS. The CQ head doorbell is
then written.

The same testbench runs on the RTL with Verilator at the same sizes (the
``OKN_GATE_RTL`` define sets them with ``defparam``). We checked that it
can fail on a copy of the RTL whose CQE phase tag was inverted, where it
reported phase 0. Both rows below are of the RTL of 1095741.

.. list-table::
   :header-rows: 1

   * - Design
     - Data AWs
     - CQE AW
     - MSI-X AW
     - Cycles from FTL completion to last B
     - Result
   * - RTL, Verilator
     - 5
     - 6th
     - 7th
     - 83
     - pass
   * - netlist, Icarus (``make gate``)
     - 5
     - 6th
     - 7th
     - 83
     - pass

Reset check
~~~~~~~~~~~

``dv/gate/reset_check.py`` writes a testbench from the netlist's port
list. Every input is held at zero and ``rst_n`` low for eight cycles, then
``rst_n`` is released and the outputs are sampled on 16 falling edges.
Every flop of the cell models starts unknown. The test fails if a control
output is unknown in the last reset cycle or any cycle after it. Control
outputs are handshakes, enables, requests, interrupts, counts and state by
name, and every other one-bit output unless a valid of the same prefix
travels with it (``out_conform`` beside ``out_valid``). Data outputs are
only counted.

We checked the harness by keeping ``rst_n`` high on ``okn_ctrl_fsm``, and
then every control output stayed unknown and the test failed.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Control outputs
     - Data outputs unknown after reset
     - Result
   * - ``okn_ctrl_fsm``, routed
     - 9
     - 1 of 3
     - pass
   * - ``okn_bar_regs``, routed
     - 8
     - 0 of 8
     - pass
   * - ``okn_gcra``, routed
     - 1
     - 4 of 4
     - pass
   * - ``okn_axi_rd_mux``, routed
     - 9
     - 4 of 4
     - pass
   * - ``okn_axi_wr_mux``, routed
     - 13
     - 5 of 5
     - pass
   * - ``okn_intr``, routed at NUM_VECTORS 9
     - 5
     - 3 of 3
     - pass
   * - ``okn_top``, ``make synth`` at release sizes
     - 25
     - 5 of 11
     - pass
   * - ``okn_top``, ``make gate`` at gate sizes
     - 25
     - 5 of 11
     - pass

The unknown data outputs carry payloads from registers without reset, each
qualified by a valid that is known. In the gate-size run they are
``dma_host_aw``, ``dma_host_w``, ``dma_host_ar``, ``nvme_ftl_cmd`` and
``buf_ftl_rdata``, and the release run gives the same five. The
``okn_top`` rows and the ``okn_ctrl_fsm`` row are of the RTL of 1095741,
the release row from ``make gate UNIT=okn_top`` on the ``make synth``
netlist (826,139 cells), which took 4.3 min with a peak of 10.0 GB in
Icarus. The ``okn_ctrl_fsm``,
``okn_bar_regs``, ``okn_axi_rd_mux``, ``okn_gcra`` and ``okn_intr`` rows
come from the layouts of the unit layout tables (``make gate UNIT=NAME``),
and the ``okn_axi_wr_mux`` row from its layout under the port delays of
30 %.

The ``okn_intr`` check first failed because the harness took
``intr_wr_req`` for a control output by its name. It is the payload of the
MSI-X write, and ``intr_wr_req_valid`` travels with it. The harness now
takes a port with a valid of its own name beside it as data, and the check
passes, with the valid and the other control outputs known from the last
reset cycle on.
