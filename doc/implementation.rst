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
     - ``okn_top``
     - reduced (``syn/asap7/pnr_params.txt``)
     - ``finish`` (routed, GDS)
   * - ``syn/run_flow.sh unit NAME``
     - one unit
     - release (the unit's defaults)
     - synthesis, then OpenSTA at the slow corner
   * - ``make unitpnr UNIT=NAME``
     - one unit
     - release (the unit's defaults)
     - ``finish``, then timing at both corners, unrouted nets and router DRC
   * - ``syn/run_flow.sh arrays [pnr]``
     - ``okn_top``
     - release or reduced
     - elaboration only, RAM arrays and flop bits per unit
   * - ``make gate UNIT=NAME``
     - ``okn_top`` or one unit
     - as built
     - gate-level reset check in Icarus

Synthesis reads the sources with the slang front end, as listed in
``rtl/okn.f``, plus the two macro wrappers, with ``OKN_ASAP7_MACROS``
defined. It runs with ``-noabc`` and keeps the hierarchy, so cells are
mapped by the flow's own ABC pass, one module at a time, and every unit can
be found in the netlist. ``make synth`` maps with the flow's area script
(``ABC_AREA = 1``) and every other run with the speed script. The reasons
for each setting are written beside it in ``config.mk.in``. The pnr sizes
are the ones the unit testbenches call small:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Release
     - pnr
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
     - 521.7 ps max (30 % of the period), 80 ps min
   * - output delay, all outputs
     - 521.7 ps max, -70 ps min
   * - ``rst_n`` of ``okn_top``
     - false path
   * - ``rst_n`` of a unit
     - as a data input

The minimum delays stand for the flops of the neighbouring units, which sit
on the same clock tree. At the fast corner that tree's insertion delay is
about 60 ps for a unit of a few thousand cells (measured on
``okn_ctrl_fsm`` after clock tree synthesis). An input launched by such a
flop arrives no earlier than that plus 20 ps of clock to output, and an
output must stay stable for that plus 10 ps of hold time. With a 20 ps
minimum input delay and 50 ps of hold uncertainty, as we first had, hold
repair on ``okn_ctrl_fsm`` wanted a buffer on every input and stopped at
the flow's buffer limit (RSZ-0060).

In ``okn_top``, ``rst_n`` only reaches the reset synchronizer, whose flops
take it asynchronously, so no path from the port is timed. This is the only
timing exception. A unit laid out alone receives its reset from that
synchronizer's last flop, so there ``rst_n`` has the input delays of a data
input and the recovery and removal checks apply.

Before placement we time the netlist with OpenSTA at the slow corner (WC
libraries, RVT), with no wire load and no parasitics. Recovery and removal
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

Each unit was synthesized alone at release sizes and timed before
placement as described above. Units marked "area" in the table were run
with ``ABC_AREA=1`` (``ABC_AREA=1 syn/run_flow.sh unit NAME``), because the
flow's default speed script took over half an hour per large module on a
shared machine. The area script maps in a single pass instead of five.
Cells count every instance in the unit, macros included, and the area
includes the macros.

The first runs left ``okn_queue_arb`` (-476 ps), ``okn_prp`` (-504 ps),
``okn_data_mover`` (-812 ps) and ``okn_cpl`` (-441 ps) short of 1739 ps.
Their second attempts were measured on the RTL as it stands now, and the
table gives those slacks. The rows of ``okn_regulator``, ``okn_data_mover``,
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
     - 115,037
     - 17,610
     - 9
     - -418
     - 1,881
     - area
   * - ``okn_sqe_fetch``
     - 74,331
     - 13,812
     - 16
     - 158
     - 0
     - speed
   * - ``okn_parse``
     - 53,419
     - 37,981
     - 112
     - 345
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

A read address that drives a tiled RAM reaches every macro of the tile
(up to 24 pins). Before placement that net is unbuffered, so a path that
ends on a macro address pin is pessimistic by up to several hundred
picoseconds. The logic depth ahead of the net is real.

``okn_intr`` met timing by 18 ps with 64 levels, from ``timer_q`` through
the expiry compare and a priority chain over 129 vectors to the MSI-X table
read address (43,187 cells, 6,891 um2 and 4 macros on the same command). The
pick is now a tree of pairs, eight levels deep, and the unit meets timing by
527 ps. Its worst path runs from ``event_vector_s1`` through the table entry
merge of a BAR write to the table macros (25 levels). The tree takes about
3,100 more cells than the chain under the area script, and the MSI-X send
FIFO now sits in two macros.


Whole block
-----------

The last ``make synth`` at release sizes was run on the sources before the
1,024-bit rule and the CQ state change of this note. It finishes with the
area script, and its synthesis step took 52 min of wall time and 37 min of
CPU time on the shared machine. The netlist has 888,108 cells, 243,810 um2
and 289 macros (16 ``fakeram7_2048x39``, 258 ``fakeregfile_128x64`` and 15
``fakeregfile_64x64``). Of the cells, 119,483 are flops. The cells of each
unit are in the table of "Where the cells go". The current sources have not
been synthesized as a whole block.

ABC runs once per kept module, one after another, so its time is set by the
few large modules. In an earlier run ``okn_cpl`` took at least 18 min,
``okn_queue_state`` 10 min, ``okn_data_mover`` 7 min and ``okn_queue_arb``
4.5 min, and no other module more than 3 min. The settings that helped are
the ones in ``config.mk.in``: keeping the hierarchy, so ABC sees one unit at
a time, and the area script for the whole block.

Before placement the block misses 1739 ps at the slow corner by 902 ps,
with 2,528 failing endpoints (OpenSTA on the ``make synth`` netlist,
``syn/asap7/sta_report.tcl``). Three units have failing endpoints.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Levels
     - Slack (ps)
     - Failing endpoints
   * - ``okn_fw_mailbox``
     - ``mbx_parse_win_tag``
     - ``mbx_parse_win_tag``
     - 3
     - -902
     - 7
   * - ``okn_parse``
     - ``u_fw_mailbox/mbx_parse_win_tag``
     - command table macros
     - 3
     - -517
     - 448
   * - ``okn_regulator``
     - ``charge_count_q``
     - ``u_pipe/admit_count_s1``
     - 73
     - -444
     - 2,073

The two mailbox window paths are not logic. The window tag drives the read
address of the 64 command table macros through one unbuffered inverter,
which placement will buffer. The ``okn_regulator`` path is the group pick
over 64 groups into the admission pipeline. Synthesized alone with the area
script after the 1,024-bit rule the unit still misses by 418 ps on the same
path (80 levels), while the earlier unit run with the speed script met
timing by 171 ps, so most of the loss comes from mapping with the area
script.

The paths of an earlier whole-block run that these units no longer show
are gone since the second timing attempts. This includes the path from
``okn_parse`` into ``okn_prp`` (-668 ps), which started at ``tag_s4`` of
``okn_parse`` and ended at ``b_where_q``. ``okn_prp`` now registers the
dispatch before it reaches the cursor RAM or the cache, so the path ends
in that register, and ``okn_prp`` has no failing endpoint in this run.

Unit layouts
------------

Past 40,000 cells we lay out unit by unit, each from the same config
template and SDC at release sizes, with ``make unitpnr UNIT=NAME``. Each
run goes to ``finish``, and ``syn/asap7/signoff_report.tcl`` then reads
``6_final.odb`` with the extracted ``6_final.spef``. Slack is in ps, the
core area in um2, and the flow time is the wall time of the whole run with
``NUM_CORES=2`` on a machine whose load average stood between 17 and 36.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Core area
     - Unrouted nets
     - Router DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Flow time
   * - ``okn_ctrl_fsm``
     - 1,473
     - 456
     - 0
     - 0
     - 696.5
     - 18.7
     - 952.0
     - 14.6
     - 26 min
   * - ``okn_bar_regs``
     - 2,377
     - 841
     - 0
     - 0
     - 386.5
     - 7.0
     - 524.0
     - 16.5
     - 36 min
   * - ``okn_gcra``
     - 4,451
     - 2,014
     - 0
     - 0
     - 662.7
     - 21.6
     - 946.6
     - 21.6
     - 41 min

Cells are the placed standard cells after timing repair, without fill and
tap cells. Every signal net has a wire, the detailed router ended with no
violation, and no setup or hold check fails at either corner.

``okn_axi_rd_mux`` stops at pin placement (PPL-0024). Its 1,411 port bits
need a die perimeter of 135 um, and the common utilization of 30 % gives
its 202 um2 of cells only 114 um. A utilization of 21 % or less, or pins on
every track instead of every second one, would let it through. We kept the
common config, so the unit has no layout yet.

``okn_axi_wr_mux`` stops at clock tree synthesis. Hold repair found 1,249
endpoints failing by up to 180 ps at the fast corner, mostly the W FIFO
flops behind the input ports and the reset pins of the record pointers,
and gave up at the flow's buffer limit (RSZ-0060) after 2,313 buffers.
With eight macros its core is about 11,000 um2, so its clock insertion
delay is likely well above the 60 ps that the minimum input delay assumes.
We could not measure it, because the run stopped before it wrote the clock
tree. The SDC should
take each unit's own insertion delay for the neighbouring flops, for
example through a virtual clock with that source latency, and we have not
made that change.

``okn_fw_mailbox`` passed clock tree synthesis (1,044 hold endpoints fixed
with 705 buffers, 215.7 ps of setup slack at the slow corner on placement
parasitics) and was stopped in global routing for lack of time, so it has
no routed result. ``okn_stage_buf`` (18,101 cells and 16 macros) and
``okn_intr`` (43,187 cells) were not started. The layouts of the other
units (``okn_queue_arb``, ``okn_regulator``,
``okn_data_mover``, ``okn_cpl``, ``okn_sqe_fetch``, ``okn_parse``,
``okn_prp``) would each take well over an hour at 45,000 to 185,000 cells.

Gate-level reset check
----------------------

``make gate UNIT=NAME`` (``dv/gate/run_gate.sh``) simulates a netlist from
the flow builds in Icarus Verilog with the ASAP7 cell models (``*RVT*.v``
and ``empty.v`` of ``$FLOW_HOME/platforms/asap7/verilog/stdcell``) and the
macro models in ``syn/models``. It takes the routed netlist of a unit that
was laid out, otherwise the synthesized one. ``dv/gate/reset_check.py``
writes a testbench from the netlist's port list. Every input is held at
zero and ``rst_n`` low for eight cycles, then ``rst_n`` is released and
the outputs are sampled on 16 falling edges. Every flop of the cell models
starts unknown. The test fails if a control output is unknown in the last
reset cycle or any cycle after it. Control outputs are handshakes,
enables, requests, interrupts, counts and state by name, and every other
one-bit output unless a valid of the same prefix travels with it
(``out_conform`` beside ``out_valid``). Data outputs are only counted. The
cell models' timing checks are not run, so the simulation has no delays.

We checked the harness by keeping ``rst_n`` high on ``okn_ctrl_fsm``, and
then every control output stayed unknown and the test failed.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Control outputs
     - Data outputs unknown after reset
     - Result
   * - ``okn_ctrl_fsm``, routed
     - 8
     - 1 of 3
     - pass
   * - ``okn_bar_regs``, routed
     - 9
     - 0 of 7
     - pass
   * - ``okn_gcra``, routed
     - 1
     - 2 of 2
     - pass
   * - ``okn_top``, ``make synth`` at release sizes
     - 25
     - 5 of 11
     - pass

The unknown data outputs carry payloads from registers without reset
(AXI address and data, the FTL command, staging buffer read data and the
event payload), each qualified by a valid that is known. The ``okn_top``
run takes 11 min for 885,400 cells.
