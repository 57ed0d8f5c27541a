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
     - every unit of ``okn_top``, one after another
     - release
     - as ``make unitpnr``, then ``syn/flow_figures.py``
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
     - release or reduced (``syn/asap7/pnr_params.txt``)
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

``okn_ram_1p`` and ``okn_ram_1r1w`` keep an array of 4,096 bits or fewer in
flops, because the flow refuses larger memories (``SYNTH_MEMORY_MAX_BITS``).
With ``OKN_ASAP7_MACROS`` a larger array goes to ``okn_ram_1p_asap7`` or
``okn_ram_1r1w_asap7`` in ``syn/asap7``. These tile one macro type in width
and depth. The upper address bits enable one row of macros, and the read
data of that row is selected by a copy of those bits registered with the
read, so the read latency stays at one cycle.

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
     - 521.7 ps max (30 % of the period), 20 ps min
   * - output delay, all outputs
     - 521.7 ps max, -10 ps min
   * - reference of the port delays
     - clock pin of one flop of the design
   * - ``rst_n`` of ``okn_top``
     - false path
   * - ``rst_n`` of a unit
     - as a data input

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
flops is not, beyond the 20 ps of hold uncertainty. Inside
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

Most cells of the block hold or select a stored bit. An array of 4,096 bits or
fewer behind a RAM wrapper is held in flops, and each bit then costs about
5.3 mapped cells: the flop, a write-enable mux, its share of the read mux
tree and the buffers on the read address. The figure comes from
``u_cpl.u_late_ram`` (64 x 24, 8,104 cells) and ``u_cpl.u_context_ram``
(64 x 32, 10,810 cells) in the synthesis stage of ``make pnr``. Flag
vectors and per-queue or per-group state, which the units keep in flops on
purpose, are also read and written through wide muxes and decoders, and at
release sizes they outnumber the array bits.

The table gives the synthesized cells of each unit at the pnr sizes (the
synthesis stage of the last ``make pnr`` run, 423,308 cells in all, of
which 72,544 are flops) beside the flop bits that elaboration finds in the
current sources (``syn/run_flow.sh arrays pnr``). The ``make pnr`` run
predates the current timing changes in four units, whose cell counts may
differ from the current sources. Array bits are those of the RAM wrappers,
FIFOs and unit arrays that stay in flops. Other flop bits are every other
register.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Array bits in flops
     - Other flop bits
   * - ``okn_data_mover``
     - 122,898
     - 18,506
     - 3,435
   * - ``okn_regulator``
     - 72,135
     - 5,444
     - 7,836
   * - ``okn_cpl``
     - 70,387
     - 11,292
     - 1,862
   * - ``okn_sqe_fetch``
     - 40,199
     - 6,120
     - 1,878
   * - ``okn_prp``
     - 29,326
     - 5,246
     - 1,292
   * - ``okn_parse``
     - 22,793
     - 2,534
     - 2,990
   * - ``okn_queue_arb``
     - 16,786
     - 112
     - 1,338
   * - ``okn_stage_buf``
     - 15,041
     - 0
     - 2,152
   * - ``okn_intr``
     - 12,357
     - 1,746
     - 774
   * - ``okn_fw_mailbox``
     - 9,523
     - 1,060
     - 679
   * - ``okn_axi_wr_mux``
     - 7,611
     - 922
     - 380
   * - other units and top level
     - 4,252
     - 296
     - 514
   * - all
     - 423,308
     - 53,278
     - 25,130

The 53,278 array bits alone account for about 280,000 cells, two thirds of
the total. The largest arrays are the half-SQE RAM of ``okn_sqe_fetch`` and
the beat-pair RAM of ``okn_data_mover`` (16 x 256 each), the data FIFO of
``okn_dm_to_host`` (6 x 512), the context RAMs of the data mover (64 x 37 and
64 x 33) and of ``okn_cpl`` (64 x 32), and the PRP look-ahead FIFO
(32 x 70).

Note that the reduced sizes make this worse, not better. At release sizes
the half-SQE RAM and the beat-pair RAM are 64 x 256 and go to macros. With
16 fetch tags and 16 read tags they shrink to exactly 4,096 bits and fall
into flops. Elaboration at release sizes (``syn/run_flow.sh arrays``) finds
43,323 array bits in flops against 53,278 at the pnr sizes, while the other
flop bits grow from 25,130 to 78,118 with the queue, group, vector and tag
counts.

A lower threshold in the wrappers would move the larger of these arrays to
macros. The wrappers keep their rule of 4,096 bits, and the figures below
only show what a rule of 1,024 bits would do (``syn/run_flow.sh arrays``,
counting wrapper arrays only, because FIFOs and unit arrays do not go
through the wrappers).

.. list-table::
   :header-rows: 1

   * - Sizes
     - Arrays that move
     - Bits
     - Cells saved (about)
     - Macros added
     - Macro area (um2)
   * - pnr
     - 10
     - 22,496
     - 119,000
     - 19
     - 4,448
   * - release
     - 9
     - 18,184
     - 96,000
     - 11
     - 2,669

At the pnr sizes these are the beat-pair and half-SQE RAMs (4 macros each),
the PRP look-ahead FIFO, the data mover's two context RAMs and state RAM,
the context RAM and the two late-error RAMs of ``okn_cpl`` and the
regulator's state RAM. At release sizes they are the six 64 x 32 regulator
parameter RAMs, the data mover's landing record RAM (64 x 41), the PRP
look-ahead FIFO and the MSI-X send FIFO (129 x 8). Even with that rule the
block stays near 300,000 cells at the pnr sizes, seven times the 40,000
cells we can route in the time available, so we lay out units one by one
instead.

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
table gives those slacks. Their cell and area columns are from the first
runs, because the second runs were made with other constraint files while
the flow settings were changing, and only the slack was compared.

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
     - 171,242
     - 24,866
     - 3
     - 171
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
     - 53,419
     - 37,981
     - 112
     - 345
     - 0
     - area
   * - ``okn_prp``
     - 45,846
     - 13,641
     - 28
     - 111
     - 0
     - speed
   * - ``okn_data_mover``
     - 144,287
     - 30,620
     - 44
     - 172
     - 0
     - speed
   * - ``okn_stage_buf``
     - 18,101
     - 55,813
     - 16
     - 456
     - 0
     - area
   * - ``okn_cpl``
     - 120,485
     - 31,605
     - 58
     - 282
     - 0
     - speed
   * - ``okn_intr``
     - 43,187
     - 6,891
     - 4
     - 18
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

``okn_intr`` meets timing by 18 ps with 64 levels, from ``timer_q`` through
the expiry compare and a 129-way pick to the MSI-X table read address, so
it has no margin left for wire delay.


Whole block
-----------

``make synth`` at release sizes finishes with the area script. It took
1 h 47 min of wall time and 51 min of CPU time on the shared machine, and
its netlist has 885,400 cells, 242,668 um2 and 289 macros (16
``fakeram7_2048x39``, 258 ``fakeregfile_128x64`` and 15
``fakeregfile_64x64``). Of the cells, 116,810 are flops.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
   * - ``okn_regulator``
     - 184,286
   * - ``okn_queue_arb``
     - 183,768
   * - ``okn_data_mover``
     - 144,916
   * - ``okn_cpl``
     - 122,735
   * - ``okn_sqe_fetch``
     - 63,985
   * - ``okn_parse``
     - 53,351
   * - ``okn_prp``
     - 45,779
   * - ``okn_intr``
     - 42,755
   * - ``okn_stage_buf``
     - 18,126
   * - ``okn_fw_mailbox``
     - 13,543
   * - ``okn_axi_wr_mux``
     - 8,001
   * - ``okn_bar_regs``
     - 2,074
   * - ``okn_ctrl_fsm``
     - 991
   * - top level and ``okn_axi_rd_mux``
     - 1,090

ABC runs once per kept module, one after another, so its time is set by the
few large modules. We logged the module ABC was working on every 15 s.
``okn_cpl`` with ``okn_cpl_cq`` (and the small ``okn_ctrl_fsm`` between
them) took 27 min, of which ``okn_cpl`` alone at least 18 min by the ABC
process's own run time, ``okn_queue_state`` took 10 min,
``okn_data_mover`` 7 min and ``okn_queue_arb`` 4.5 min, and no other module
took more than 3 min. These modules hold state in flops that is read and
written through muxes and decoders of 64 to 1,024 ways.

.. list-table::
   :header-rows: 1

   * - Module
     - Cells
     - Flop bits
     - What is in flops
   * - ``okn_queue_state``
     - 118,886
     - 14,421
     - state of 129 queues, read through 129-way muxes
   * - ``okn_regulator``
     - 64,885
     - 9,119
     - state and charge counts of 64 groups (6,303 bits in registers and
       2,816 in arrays), and the group pick
   * - ``okn_cpl``
     - 61,026
     - 6,446
     - flag vectors of 1,024 tags (``ftl_done_q``, ``built_q``), read
       and written through 1,024-way muxes and decoders
   * - ``okn_queue_arb``
     - 58,746
     - 698
     - eligibility vectors of 129 queues and the pick over them
   * - ``okn_cpl_cq``
     - 49,044
     - 6,556
     - state of 129 CQs
   * - ``okn_sqe_fetch``
     - 47,935
     - 6,137
     - fetch tags and per-queue fetch state

``okn_cpl`` is half the size of ``okn_queue_state`` but took nearly twice
as long, so the width of its decoders weighs more than its cell count.
With the speed script, which repeats its mapping loop five times, ABC did
not finish ``okn_cpl`` in 35 min in an earlier run. There is no per-module
time limit in the flow. The settings that helped are the ones in
``config.mk.in``: keeping the hierarchy, so ABC sees one unit at a time,
and the area script for the whole block.

Before placement the whole block misses 1739 ps at the slow corner by
902 ps, with 7,079 failing endpoints (OpenSTA on the ``make synth``
netlist, ``syn/asap7/sta_report.tcl``). The worst paths under each unit
are these.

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
   * - ``okn_data_mover``
     - ``u_to_dev/u_sched/rr_q``
     - ``u_to_dev/dev_err_prp_tag``
     - 58
     - -828
     - 199
   * - ``okn_prp``
     - ``u_parse/tag_s4``
     - ``b_where_q``
     - 30
     - -668
     - 3,119
   * - ``okn_parse``
     - ``u_fw_mailbox/mbx_parse_win_tag``
     - command table macros
     - 3
     - -517
     - 448
   * - ``okn_cpl``
     - ``ftl_idx``
     - ``built_q``
     - 28
     - -480
     - 1,028
   * - ``okn_regulator``
     - ``charge_count_q``
     - ``u_pipe/g_param_ram[0].u_param`` read data
     - 85
     - -446
     - 2,050
   * - ``okn_queue_arb``
     - ``u_state/sq_avail_q``
     - ``shared_free_q``
     - 59
     - -424
     - 228

The two mailbox window paths are not logic. The window tag drives the read
address of the 64 command table macros through one unbuffered inverter
(320 fF, 2,066 ps), which placement will buffer. The ``okn_prp`` path
crosses from ``okn_parse``, so the unit run, which assumed 30 % of the
period for that input, did not see it. The ``okn_regulator`` path is the
group pick, written as a priority loop over 64 groups, feeding the read
address of the parameter RAMs, which are held in flops. The unit run with
the speed script gave it 171 ps of slack, so here most of the loss comes
from mapping with the area script. The other three are the paths already
listed for the units.

This netlist was synthesized from the RTL before the second timing attempts
of ``okn_queue_arb``, ``okn_prp``, ``okn_data_mover`` and ``okn_cpl``, so
their rows above describe the first versions. The whole block has not been
synthesized again since. The ``okn_prp`` path that starts in ``okn_parse``
was not part of the unit runs and may still be there.

Unit layouts
------------

The block is laid out unit by unit at release sizes. At the reduced sizes
it still synthesizes to about 423,000 cells, and even at the gate sizes
``okn_top`` has 308,206, both far past the 40,000 cells that the flow
routes in reasonable time on these machines. ``make pnr`` runs
``make unitpnr`` for each unit instanced in ``okn_top``, one after
another, from the same config template and SDC, and then prints the
figures of every finished run with ``syn/flow_figures.py``. Each run goes
to ``finish``, and ``syn/asap7/signoff_report.tcl`` then reads
``6_final.odb`` with the extracted ``6_final.spef``. ``make pnr`` has not
been run as a whole.

The die is sized after synthesis. ``syn/run_flow.sh`` reads the unit's cell
area from the synthesis report and counts its port bits in the netlist.
The core holds the cells at the config's 30 % utilization, unless the pins
need a longer edge. A pin takes every second track of M4 or M5 (96 nm),
80 % of the edge is counted as usable, and the core margin is 1 um. When
the pins need more room, the script lowers ``CORE_UTILIZATION`` for that
run and writes the result to ``die_size.txt`` in the build folder.

.. list-table::
   :header-rows: 1

   * - Unit
     - Port bits
     - Cell area after synthesis (um2)
     - Utilization
   * - ``okn_axi_rd_mux``
     - 1,411
     - 565
     - 30 %
   * - ``okn_axi_wr_mux``
     - 1,580
     - 3,269
     - 30 %

Once its R input buffer was added, ``okn_axi_rd_mux`` has 565 um2 of cells
rather than 202, so at 30 % its die edge of about 181 um already holds the
1,411 pins, which need 169 um. No unit laid out so far has needed a lower
utilization, so that branch of the script has not been exercised by a run.

The table gives what ``syn/flow_figures.py`` reads from each run. The
script fails a unit whose summary, die size, step logs or any of their
lines are missing, or whose timing was read on placement parasitics. Slack is
in ps, the core area in um2, and the flow time is the sum of the wall
times of the flow steps with ``NUM_CORES=2``, on a machine whose load
average stood between 17 and 36. Cells are the placed standard cells after
timing repair, without fill and tap cells. A run passes when every signal
net has a wire, the detailed router ended with no violation, and no setup
or hold check fails at either corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - SDC
     - Cells
     - Core area
     - Unrouted nets
     - Router DRC
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Flow time
   * - ``okn_axi_rd_mux``
     - current
     - 4,740
     - 1,873
     - 0
     - 0
     - 399.0
     - 32.5
     - 526.1
     - 11.6
     - 72 min
   * - ``okn_ctrl_fsm``
     - earlier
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
     - earlier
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
     - earlier
     - 4,451
     - 2,014
     - 0
     - 0
     - 662.7
     - 21.6
     - 946.6
     - 21.6
     - 41 min

Rows marked earlier were laid out under the SDC with fixed minimum port
delays (80 ps in, -70 ps out, no reference pin) and have not been run
again under the current one.

On ``okn_axi_rd_mux`` hold repair after clock tree synthesis found 26
endpoints failing by at most 4.7 ps and fixed them with 7 buffers. The
reference flop's clock arrives about 61 ps after the clock port at the fast
corner and 110 ps at the slow corner. The worst hold path at the fast
corner runs from ``rst_n`` to the reference flop. Detailed routing took 56
of the 72 minutes. The first pass left 598 violations, mostly end-of-line
keep-out on M2 beside the cells, and the later passes cleared them.

Under the earlier SDC, ``okn_axi_wr_mux`` stopped at clock tree synthesis,
where hold repair found 1,249 endpoints failing by up to 180 ps and gave up
at the flow's buffer limit (RSZ-0060) after 2,313 buffers. Under the
current SDC the same step found 58 endpoints failing by at most 16.5 ps,
the worst of them on data and address pins of the record RAM macros, and
fixed them with 23 buffers. After global routing, repair fixed 16 setup
endpoints on the record RAM write addresses with 4 buffers. The first pass
of detailed routing took 25 min and left 2,337 violations, a third of them
end-of-line keep-out on M2 and the rest spread over M2 to M6, with the
router at 4.6 GB. The run was stopped when the second pass, 60 % done, was
down to 1,139 violations, so the unit has no routed result yet.

``okn_fw_mailbox``, ``okn_stage_buf`` and ``okn_intr`` have not been run
under the current SDC, and the other units (``okn_queue_arb``,
``okn_regulator``, ``okn_data_mover``, ``okn_cpl``, ``okn_sqe_fetch``,
``okn_parse``, ``okn_prp``) would each take well over an hour at 45,000 to
185,000 cells.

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
I/O queue needs the rest. At these sizes the netlist still has 308,206
cells (58,734 um2), because the FIFOs and arrays of 4,096 bits or fewer
that carry 256-bit data stay in flops at any queue count.
On the shared machine the synthesis took 26 min, and the two simulations
with their compilation 11 min.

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
reported phase 0.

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
     - 81
     - pass
   * - netlist, Icarus (``make gate``)
     - 5
     - 6th
     - 7th
     - 81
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
   * - ``okn_axi_rd_mux``, routed
     - 9
     - 4 of 4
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
``buf_ftl_rdata``. The release
``okn_top`` run takes 11 min for 885,400 cells. The ``okn_ctrl_fsm``,
``okn_bar_regs`` and ``okn_gcra`` rows come from the layouts made under the
earlier SDC.
