Implementation on ASAP7
=======================

We take the block through the stock OpenROAD flow scripts on the ASAP7 PDK
at one clock of 1739 ps (575 MHz). ``syn/run_flow.sh`` fills in
``syn/asap7/config.mk.in`` for the chosen top and sizes, writes it into a
build folder outside the sources and calls the flow's Makefile there.
``FLOW_HOME`` must point at the flow scripts. ``BUILD`` sets the build
folder and ``NUM_CORES`` the cores given to the flow (all of them by
default).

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

Synthesis reads the sources with the slang front end, as listed in
``rtl/okn.f``, plus the two macro wrappers, with ``OKN_ASAP7_MACROS``
defined. It runs with ``-noabc`` and keeps the hierarchy, so cells are
mapped by the flow's own ABC pass and every unit can be found in the
netlist. The pnr sizes are the ones the unit testbenches call small:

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
     - 1739 ps period, 50 ps uncertainty
   * - input delay, data inputs
     - 521.7 ps max (30 % of the period), 20 ps min
   * - output delay, all outputs
     - 521.7 ps max, 20 ps min
   * - ``rst_n``
     - false path

``rst_n`` only reaches the reset synchronizer, whose flops take it
asynchronously, so no path from the port is timed. This is the only timing
exception.

Before placement we time the netlist with OpenSTA at the slow corner (WC
libraries, RVT), with no wire load and no parasitics. Recovery and removal
checks are switched off there, because the reset nets are not yet buffered
and their fanout would hide the data paths. ``syn/asap7/sta_report.tcl``
writes the worst five paths with their logic levels, the failing endpoint
count, and for ``okn_top`` the worst five failing endpoints under each
top-level instance. Logic levels count every cell between the launching and
capturing points, buffers and inverters included.

Results
-------

Each unit was synthesized alone at release sizes and timed before
placement as described above. Units marked "area" in the table were run
with ``ABC_AREA=1`` (``ABC_AREA=1 syn/run_flow.sh unit NAME``), because the
flow's default speed script took over half an hour per large module on a
shared machine. The area script maps in a single pass instead of five.
Cells count every instance in the unit, macros included, and the area
includes the macros.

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
     - -476
     - 5,768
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
     - -504
     - 698
     - area
   * - ``okn_data_mover``
     - 144,287
     - 30,620
     - 44
     - -812
     - 175
     - area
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
     - -441
     - 1,074
     - area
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
30 minutes.

Four units miss 1739 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Levels
     - Slack (ps)
     - Logic
   * - ``okn_queue_arb``
     - ``chosen_index_s2``
     - ``shared_free_q``
     - 57
     - -476
     - state of the chosen queue read through a 129-way mux, the admission
       count as a minimum of several limits, then the shared tag count update
   * - ``okn_queue_arb``
     - ``chosen_index_s2``
     - ``group_state_q``, ``wrr_credit_q``, ``arb_fetch_admit``
     - not listed
     - -330 to -277
     - the same admission count
   * - ``okn_data_mover``
     - ``u_to_dev/u_sched/rr_q``
     - ``u_to_dev/dev_err_prp_tag``
     - 58
     - -812
     - round-robin pick over 64 groups in ``okn_dm_write_sched``, a ripple
       chain of about 35 cells, then the head tag mux
   * - ``okn_data_mover``
     - ``u_to_dev/u_sched/rr_q``
     - read address of ``u_ctx_ram``, ``u_sched/u_next_ram``, ``u_state_ram``
     - 40 to 50
     - -595
     - the same pick, then the address fanout to eight macros
   * - ``okn_prp``
     - ``b_where_q``
     - read address of ``u_cursor``
     - 35
     - -504
     - window lookup in ``okn_prp_cache`` (compare against every window),
       hit decides the cursor read
   * - ``okn_prp``
     - ``b_where_q``
     - ``offer_history_q``, ``u_prefetch_fifo``
     - 50
     - -344
     - the same lookup, then the near and far prefetch offers
   * - ``okn_cpl``
     - ``dm_s1`` (``dm_idx``)
     - ``built_q`` (all 1,024 bits)
     - 25
     - -441
     - ``ftl_done_q[dm_idx]`` read through a 1024-way mux, the join pick,
       then the 1024-way decode of ``entry_tag`` into ``built_q``
   * - ``okn_cpl``
     - ``dm_s1``
     - ``entry_tag_s2``
     - 20
     - -202
     - the same mux and join pick

A read address that drives a tiled RAM reaches every macro of the tile
(up to 24 pins). Before placement that net is unbuffered, and in the worst
``okn_prp`` path its last stage alone takes 787 ps. Placement will buffer it,
so the macro-address slacks above are pessimistic by several hundred
picoseconds. The logic depth ahead of the net is real. The paths into flops
have no such net.

``okn_intr`` meets timing by 18 ps with 64 levels, from ``timer_q`` through
the expiry compare and a 129-way pick to the MSI-X table read address, so
it has no margin left for wire delay.

Whole block
-----------

``make synth`` at release sizes did not finish in the time we had. With
the speed script it spent 35 minutes in ABC on ``okn_cpl`` before we stopped
it, and a second run with ``ABC_AREA=1`` was still in ABC on ``okn_cpl``.
The arrays behind the RAM wrappers at release sizes map to 289 macros (16 ``fakeram7_2048x39`` for the staging buffer and 273
fakeregfiles), and no array over 4,096 bits is left in flops.

``make pnr`` synthesized the reduced sizes to 423,000 cells and
118,800 um2, of which 53,700 um2 are the staging buffer macros. That is ten
times the size at which layout is practical here, so the run was stopped
at the floorplan. Most of the cells are arrays of 4,096 bits or fewer that
stay in flops (a 256 x 16 array costs about 22,000 cells) and the
per-queue and per-group state in flops.
