# Oakham-NVMe

Oakham-NVMe is the host-side NVMe command and data path of a PCIe Gen5 x4
enterprise SSD controller, written in SystemVerilog for one 575 MHz clock on
ASAP7. It is built for multi-tenant drives, with per-tenant rate regulators,
CQ room reserved at admission and a tenant-fair write scheduler. Two of the
latencies that one tenant's traffic adds to another's are bounded. A Write
chunk waits for at most one 4 KB turn of each other group with Writes
waiting, besides the turn in progress, and another tenant's Reads beside a
Get Log Page served as firmware tasks are held to their time alone plus half
a host round trip (see Measured results). No other bound is stated, for
example for SQE reads and CQE writes on the shared host ports.

```
   BAR0 (AXI4-Lite)                                   firmware mailbox (AXI4-Lite)
        |                                                        |
 +--------------+  CC, AQA   +--------------+  queue cfg  +----------------+
 | okn_bar_regs |----------->| okn_ctrl_fsm |<----------->| okn_fw_mailbox |
 +--------------+            +--------------+             +----------------+
   | doorbells    | MSI-X table                   forwarded tags ^   | firmware
   v              v                                              |   v completions
 +---------------+  verdicts   +---------------+        +-----------+   +---------+
 | okn_queue_arb |<------------| okn_regulator |        | okn_parse |-->| okn_cpl |
 +---------------+  charges    +---------------+        +-----------+   +---------+
   | admissions                                    ^  | FTL commands    |   |
   v                                               |  v                 |   v
 +---------------+            SQEs                 |  FTL <--posts----+ | okn_intr
 | okn_sqe_fetch |---------------------------------+        |         | |   |
 +---------------+                                          v         | |   |
   |                +---------+   page addresses   +----------------+ | |   |
   |                | okn_prp |------------------->| okn_data_mover |-+ |   |
   |                +---------+                    +----------------+   |   |
   |                     |                           |           |      |   |
   v                     v                           v           v      v   v
 +---------------------------------------+    +---------------+  +----------------+
 | okn_axi_rd_mux   AR / R               |    | okn_stage_buf |  | okn_axi_wr_mux |
 +---------------------------------------+    +---------------+  +----------------+
        256-bit AXI4 master to host memory        media port        AW / W / B
```

## Features

- BAR0 with the NVMe controller registers, doorbells, MSI-X table and PBA.
  Controller enable, shutdown, and controller reset under traffic, with a
  full drain of the AXI master. An ignored doorbell gives firmware an event,
  and none is lost: doorbell writes are held while four or more such events
  wait for the mailbox.
- 128 I/O queue pairs plus the admin pair, up to 4096 entries each, and
  1,024 commands in flight. Round robin, or weighted round robin with the
  urgent class and arbitration burst. Queue pointers and counts are kept in
  RAM, and only the bits the arbiter scans every cycle are in flops.
- Admission separate from fetch, with CQ room reserved at admission, so a
  stalled CQ only stops its own SQs. The command tag count stays exact when
  firmware's queue commands meet admissions, and a CREATE of an SQ that is
  not idle is refused.
- 64 rate regulator groups. Each has a peak and a sustained GCRA on commands
  and a debt-charged GCRA on bytes, on a 40-bit time base.
- SQE fetch of up to eight entries per read, with a 64-tag tracker for
  out-of-order and interleaved returns. A batch that crosses the SQ's page
  end goes out as two reads on one ID, back to back.
- Hardware fast path for Read, Write and Flush with the NVMe generic status
  checks. Every other command goes to firmware through the mailbox.
- Firmware data tasks for forwarded commands (Identify, Get Log Page and
  vendor commands with data). Firmware holds staging slots of its own
  (four from reset), reads and writes them through a slot window on the
  buffer's media side, and moves up to 4 KB per task at the command's PRPs
  through the same data path as the fast path. A done event reports each
  task, and the CQE follows the task's data by AXI write ID.
- PRP1, PRP2 and chained PRP lists up to the 1 MB transfer limit, with a
  list window cache and prefetch.
- A 128 KB staging buffer in 4 KB slots shared with the FTL, and 64
  outstanding 512-byte host data reads. The write slot limit can be lowered
  under load, and the Writes under way drain at the old limit.
- CQEs and MSI-X messages kept behind their data by AXI write ID. Masking,
  PBA and per-vector aggregation.

`doc/interface.rst` specifies every port, register and descriptor. The unit
notes beside it describe each unit's design, `doc/design_review.rst` holds
the review table and `doc/verification.rst` the testbench.

## Building and testing

The machine needs Verilator 5.052, slang, Yosys with `read_slang`,
SymbiYosys and eqy, GNU make, g++ and Python 3. `make model` also needs the
Debian package `rumur`. `make synth`, `make pnr` and `make unitpnr` need the
OpenROAD flow scripts in `$FLOW_HOME`, and `make gate` also needs Icarus
Verilog.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped RTL, with and without the bound checkers |
| `make test` | unit, formal-twin and top-level tests, ending in `N passed, N failed` |
| `make elab` | Yosys elaboration with the latch, loop and driver checks |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make coverage` | line and branch coverage of the tests, and the test plan's cover points |
| `make model` | the Murphi models of `dv/model` (outside CI) |
| `make rate` | the regulator rate cases of `dv/unit/reg_arb` on 101,000 commands per group (outside CI) |
| `make synth` | the whole block synthesized on ASAP7 and timed before placement (outside CI) |
| `make pnr` | every unit of `okn_top`, or its pieces, laid out on ASAP7 one after another, and the figures of the finished layouts (outside CI) |
| `make unitpnr UNIT=NAME` | one unit laid out on ASAP7 with routed timing at both corners (outside CI) |
| `make gate` | `okn_top` synthesized at small sizes, its reset check and a directed PRP1-only Read in Icarus Verilog (outside CI) |
| `make gate UNIT=NAME` | the reset check of a unit's or the release block's netlist in Icarus Verilog (outside CI) |

The test command is:

```
bash .ci/run
```

It runs `make lint`, `make test`, `make elab`, the mutants, the formal proofs
and the coverage run, and ends with one line `N passed, N failed`. Outputs go
to `build/` unless `BUILD` is set.

## Measured results

Cycle counts come from simulation with the host memory model in its fixed
latency mode (100 cycles for latency, 1,150 cycles for bandwidth), seed 1.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| doorbell W accepted to first SQE AR, idle | at most 8 cycles | 8 | `make test` (top_lat_doorbell_idle) |
| same, urgent SQ with 127 other SQs backlogged | at most 64 cycles | 15 | `make test` (top_lat_doorbell_urgent) |
| last SQE beat to FTL issue, PRP1-only Read | at most 12 cycles | 8 | `make test` (top_lat_parse) |
| FTL completion to CQE AW | at most 10 cycles | 8 | `make test` (top_lat_cpl) |
| CQE AW to MSI-X AW, coalescing off | at most 4 cycles | 4 | `make test` (top_lat_msix) |
| 128 KB Reads, PRP1 offsets 0 and 0x100 | at least 27.4 bytes/cycle | 31.38 | `make test` (top_bw_read) |
| 128 KB Writes, PRP1 offsets 0 and 0x100 | at least 27.4 bytes/cycle | 27.60 | `make test` (top_bw_write) |
| ten 128 KB Writes, then ten Reads, rung together on one SQ, PRP1 offset 0x100, PRP list from entry 510 of its page | at least 27.4 bytes/cycle | 27.91 (Writes), 31.92 (Reads) | `make test` (top_bw_list_page_end) |
| FTL Read rate while firmware runs data tasks at its slot limit | at least 8/9 of the rate alone | 0.96 of it (30.63 against 31.88 bytes/cycle) | `make test` (top_fw_slot_limit_ftl) |
| Read of another tenant beside a 128 KB Get Log Page served as 32 tasks | no Read held one host round trip (1,150 cycles) past its worst time alone, none half of one | worst 0 cycles past it in the CI build on seed 1 and on each of seeds 1 to 8, and 129 at most over seeds 1 to 4 of six variants of the conditions (below). No command read one of its list windows twice | `make test` (top_fw_ft01_read_stream), `make seeds` |
| host-to-device task behind a group 0 Write backlog | no longer than the worst 4 KB Write of another group | 2,480 against 3,752 cycles; group 0 share 0.31 of the host data reads with tasks | `make test` (top_fw_h2d_write_backlog) |
| whole block at release sizes, slow corner before placement | 1739 ps | missed by 77.2 ps on 162 endpoints, all on paths from FTL ports (buffer request valid, command ready, completion); 826,139 cells (known issue) | `make synth` |
| admitted rate, three backlogged dual contracts, behind the real arbiter | within 0.5% of sustained | 1.00000, 1.00000, 1.00000 of contract over 20,000 commands each | `make test` (reg_arb_rate) |
| admitted rate, one backlogged group with tau_s = 0 at a time, T_s 14, 16, 20 and 24 | within 0.5% of sustained | 0.99996, 1.00000, 0.99710, 0.99972 over 20,000 commands each | `make test` (reg_arb_rate_tau0_short) |
| same, three groups at once, T_s 33.3, 40.5 and 47 | within 0.5% of sustained | 0.99688, 0.99750, 0.99688 of the whole-cycle rate over 20,000 commands each | `make test` (reg_arb_rate_tau0) |
| same, eight groups at once at T_s 20 | within 0.5% of sustained | 0.99189 to 0.99326 | `make test` (reg_arb_rate_many, known issue) |
| zero-limit rates over 101,000 commands per group: T_s 14, 16, 20, 24 one at a time, then 33.3, 40.5, 47 at once | within 0.5% of sustained | 0.99984, 1.00000, 0.99634, 0.99958, then 0.99688, 0.99750, 0.99688 | `make rate` (rate_tau0_short, rate_tau0) |
| longest run at the peak spacing | at most MBS | at most MBS in every case | `make test` (reg_arb_burst) |
| commands in any window w | at most 1 + (w + tau)/T | never exceeded | `make test` (reg_arb_window, every reg_arb test) |
| one queue, 2 us host latency, one command per 575, 200 or 150 cycles, tau_s = 0 | within 0.5% of contract | 1.00000, 1.00000 and 0.99999 (reg_arb, 1,063 to 3,950 commands); 0.01% and 0.03% off at 575 and 150 over 400 commands (top level) | `make test` (reg_arb_dr13, top_single_queue_contract) |
| same, one command per 144 cycles | within 0.5% of contract | 2.14% off over 400 commands | `make test` (top_single_queue_contract_144, known issue) |
| byte contracts, mixed lengths | byte bound plus one 1 MB transfer per queue | within it | `make test` (reg_arb_bytes) |
| group idle past 2^39 cycles | conforms | first admission 4 cycles after the doorbell, then at contract | `make test` (reg_arb_idle) |
| top-level tests over seeds | pass | on the present RTL, seed 1 of the CI build passes every test but the listed ones. Seeds 2 to 5 pass every test but top_single_queue_contract_144 (2.14% off) and top_fw_slot_limit_tasks (0.72 to 0.73 of the rate alone), which miss as on seed 1 (known issues), and top_mix_stress passes on seeds 1 to 8 | `make test` (seed 1), `make seeds` |
| line and branch coverage of rtl/units and rtl/common | 90% each | 99.4% lines, 99.2% branches, 12 of 12 cover points | `make coverage` |
| formal proofs at two queues and eight tags | pass | 10 of 10 tasks pass (bounded, depth 11 to 16, the CQ room proof with controller reset included; the tag free list proved unbounded) | `make formal` |
| one-line RTL mutants | 30, at most two waived | 26 killed, 3 proved equivalent by eqy, 1 waived with its reason (`dv/mutants/waivers.tsv`) | `make mutants` |

In the FT-01 row, host memory answers in a fixed 1,150 cycles with B after
40, and the FTL answers at once. SQ 2 gets 24 Reads, one every 800 cycles,
alternating 4 KB from PRP1 alone and 16 KB from PRP1 offset 0x100 with a
PRP list. Each 16 KB Read's list starts at a random entry of its page, and
every second one at the last entry of an eight-entry window. The stream
runs alone, and then again with the same list positions beside a forwarded
128 KB Get Log Page (PRP1 offset 0, list from a random entry between 480
and 511 of its page, so it chains when it starts past 481). Firmware
serves it as 32 device-to-host tasks of 4 KB, one after another on two
slots in turn, and fills each slot through the slot window before its
task. Each Read beside the tasks is compared with the worst time alone of
a Read of its size, and the test also fails if a command reads one of its
64-byte list windows from host memory twice. The test takes its list
positions, the Get Log Page's offset and list entry, task gap, B latency,
FTL latency, first Read size and slot refill from plusargs. On seeds 1 to
4 each, the Get Log Page at offset 0x100 gave 0 to 2 cycles and every
16 KB list at a window end 0 or 1. Slots filled once, so that tasks follow
each other at once, gave 127 or 128 cycles, also with the Get Log Page at
offset 0x100 or its list from entry 511, and the earlier conditions (lists
at the start of their page, the Get Log Page at 0x100 from entry 480, tasks
200 to 600 cycles apart) gave 126 to 129. There the worst Read waits behind
the 128 write beats of a task's chunk that went into the Read ring just
ahead of it. No run read a list window twice.

Timing at the slow corner is in `doc/implementation.rst`. The unit SDC
keeps 35 % of the period on each side of a unit port and gives a
feedthrough 221.7 ps. Under it, synthesized alone at their layout sizes
before placement (`syn/run_flow.sh unit NAME pnr`), 15 of the 20 units and
pieces meet 1739 ps and five miss by 26.2 to 351.4 ps (Known issues). The
whole block at release sizes (`make synth`) has 826,139 cells and 330
macros, and misses 1739 ps before placement by 77.2 ps on 162 endpoints,
every one on a path from an FTL port (Known issues).
The block is laid out unit by unit (`make pnr`), because even at reduced
sizes it is far past 40,000 cells. A unit of more than 40,000 cells at
release sizes is laid out at its row of `syn/asap7/pnr_params.txt`
(the reduced sizes, or the gate sizes for `okn_cpl`), and every other
unit at release sizes. `okn_data_mover` and `okn_regulator` stay past
30,000 cells at any sizes, so each is laid out in four pieces of at most
28,306 cells, the unit with its largest instances cut out and every cut
instance as a unit of its own (`cut` in its row). On the present RTL and
SDC, `okn_ctrl_fsm`, `okn_bar_regs`, `okn_axi_rd_mux` and `okn_intr`, and
the `okn_gcra` piece of `okn_regulator`, are routed with no DRC violation
and positive setup and hold slack at WC and BC (`make unitpnr UNIT=NAME`),
with 175.0, 74.4, 38.9, 11.0 and 66.2 ps of setup slack at WC. The other
layouts are in Known issues, and the figures of each are in
`doc/implementation.rst`.
The synthesized netlist of `okn_top` at small sizes completes a PRP1-only
Read with its data, CQE and MSI-X message in Icarus, and leaves reset with
every control output known (`make gate`, on the present RTL).

## Known issues

Failing tests are listed in `dv/known_issues.txt`, each with the seed and
the failure text it covers. A listed failure counts as known only when its
verdict and every error line of the run match the entry, so any other
failure of the same test fails the run. Every missed target and missing feature is listed here with its reason.

- The unit SDC keeps 35 % of the period on each side of a unit port, so a
  path across two units fits one period with 100 ps of wire and 50 ps of
  skew, and a feedthrough gets 221.7 ps. Under it five units and pieces
  miss 1739 ps before placement at their layout sizes (`syn/run_flow.sh
  unit NAME pnr`). `okn_regulator` misses by 351.4 ps and
  `okn_regulator_pipe` by 241.2 ps on paths with logic on both sides of a
  cut (the admission valid selects the group the pipeline reads, and the
  issue group selects the cancel sweep), and the regulator without its
  cuts missed by 219.2 ps on an earlier RTL. `okn_stage_buf` misses by
  110.0 ps on the two feedthroughs of its media port arbitration (firmware window and FTL),
  `okn_regulator_verdict` by 31.6 ps on a compare of two late inputs, and
  `okn_queue_arb` by 26.2 ps on the queue configuration into the CQ
  levels. This is the second attempt at these paths and they stay as
  misses. A chain of two feedthroughs is not covered by the budget, and the
  skew to a neighbouring unit is covered for hold only by the 20 ps hold
  uncertainty.
- The whole block (`make synth`) misses 1739 ps before placement by 77.2
  ps on 162 endpoints, against 359.5 ps on 314 before the port budget
  changes. The FTL buffer request valid runs through the media port
  feedthroughs of `okn_stage_buf` into the Write records of
  `okn_data_mover` (83 endpoints, -77.2 ps) and into the mailbox read data
  (30, -27.6 ps). The FTL command ready reaches the FTL queue RAM of
  `okn_parse` (37, -43.9 ps), and the FTL completion tag the Write post
  pick (12, -27.0 ps). These two did not fail in the run before, on the
  same RTL but for `okn_ctrl_fsm`, which missed by 82.9 ps on 111
  endpoints.
- Four of the 14 units of `okn_top` and one piece are laid out clean under
  this SDC on the present RTL, and `make pnr` has not been run as a whole.
  The others have no clean layout on the present RTL:
  - `okn_prp` is routed with no DRC violation and meets hold at both
    corners and setup at BC, but misses setup at WC by 19.1 ps (856.3 ps
    in all) on paths in the list cache from the filled flags to the window
    keys (`make unitpnr UNIT=okn_prp`, 37,335 cells, 15.7 GB). A second
    attempt that registered the pick of the followed window and the head
    of the prefetch queue missed by 28.0 ps on the task release paths
    instead, and is not in the block (`doc/implementation.rst`).
  - The `okn_data_mover` piece was stopped in its first detailed routing
    pass at 13.8 GB, with its router growing by about 2 GB a minute, at
    -122.2 ps of WC setup slack after global routing (621 endpoints, the
    worst at `dm_buf_req`). Its die of 171 um is set by its 5,952 pins.
  - `okn_dm_land` was stopped in its repair after global routing, at -72.9
    to -98 ps on about 412 endpoints, the worst at a pair RAM write enable.
  - `okn_sqe_fetch`, `okn_dm_to_dev`, `okn_dm_to_host`, `okn_cpl`,
    `okn_axi_wr_mux`, `okn_fw_mailbox`, `okn_queue_arb`,
    `okn_parse`, `okn_stage_buf` and the other pieces of `okn_regulator`
    have not been laid out on the present RTL. Earlier layouts of
    `okn_stage_buf`, `okn_sqe_fetch`, `okn_parse` and `okn_cpl` stopped in
    clock tree synthesis or detailed routing at 7 to 12 GB
    (`doc/implementation.rst`).
  The layouts of the pieces time a path across a cut in two parts against
  the unit port delays, and the whole path only before placement. The
  wire from a piece's port to a cut pin through buffers alone is timed by
  neither piece.
- With the mailbox event FIFO full, invalid doorbells hold every BAR0
  write, the doorbells of other tenants included, until firmware pops an
  event. Behind a bridge that keeps PCIe ordering, the block's host read
  data waits behind the held write too, so one tenant's invalid doorbells
  with slow firmware stall the data of every tenant (DB-02 in
  `doc/design_review.rst`). Firmware that keeps EVT_POP serviced avoids it.
- The Read ring of the data mover is served in order for every tenant and
  for firmware tasks. A 16 KB Read whose first list window is still being
  read holds the ring head for up to a host round trip (530 to 1,090 cycles
  seen), and every Read behind it waits, whatever its tenant. No bound is
  stated for it.
- The PRP list cache has 16 windows. When the lists of running commands
  and firmware tasks that reload at random chunks need more, a miss can
  take a window fetched ahead for a list and not yet read, and that list
  then reads it again, at a host round trip, and holds the Read ring or its
  Write turn meanwhile. In a scratch bench of `okn_prp` from the design
  review, not in the suite, five 128 KB lists at offset 0x100 served a
  chunk each in turn beside such tasks read 61 windows again in 20 rounds
  (`doc/data_path.rst`, Known limits).
- The shutdown acknowledge (CTRL_ACK[1]) names no shutdown. An
  acknowledge of a shutdown that has already ended, written after the host
  has started another, counts for the new one, so SHST can read 10b before
  firmware has seen the new shutdown's event. The event of a shutdown
  started during a controller reset waits for the clear, so for such a
  shutdown that window lasts the whole reset. A sequence bit in the event
  and in the acknowledge would close it.
- A CC.SHN write while a shutdown is in force is ignored, so an abrupt
  shutdown written after a normal one is not reported to firmware. This is
  stated in `doc/interface.rst` and is not changed.
- A held Write post record stops the records behind it for up to four
  cycles after an FTL completion of its tag, and for as long as that
  completion waits for its ready. A dropped fast-path Read chunk signals
  its done before its job returns the slot, which the data mover owns, so
  the CQE can reach the host before the slot is free.
- With a peak increment that has a fraction and a peak limit of 0, a run
  of admissions at the peak spacing can be one longer than the MBS (T_p
  30.5, tau_p 0, T_s 40 and tau_s 90 give 11 against 10, in an independent
  GCRA model of a scratch bench that is not in the suite). It is not fixed.
- The write mux takes a source's request at the earliest a cycle after its
  valid rises and at most every second cycle, so a run of one-beat writes
  from one source goes at half rate, and write responses reach their
  sources two cycles after the B. CQE AW to MSI-X AW is 4 cycles, at its
  limit, so no cycle can be added on that path.
- `dm_buf_alloc_valid` of the data mover depends on `buf_dm_alloc_ready` in
  the same cycle.
- A PRP list read answered with a single beat that carries RLAST, against
  the two-beat burst of a list window, fills the wrong entry row. No test
  covers it.
- The top-level tests and reg_arb print every error as a `TEST ERROR`
  line, and a listed failure is known only when all of them match its
  entry. The other unit suites report assertion failures as a count, and
  `scripts/coverage.sh` keeps its own verdict.
- In the `okn_intr` unit testbench, CQE events that its random part asks
  for in back-to-back cycles come out as one event (2,689 events for 3,734
  asked on seed 5), so it drives fewer back-to-back CQEs than it appears
  to. Its checks count the events at the port, and the covered-CQE cases
  use a task of their own that drives one event a cycle.
- The gate-level Read runs at one I/O queue and 16 command tags only.
- The fakeregfile macros are the only two-port memories in the PDK, so
  narrow two-port RAMs take several 64-bit macros each.
- The per-tag join flags of `okn_cpl` (6,144 flops) and the tag vectors of
  `okn_data_mover` stay in flops. Each is set by up to three events in one
  cycle, two of them without a ready, and a wrapped RAM has one write port.
- A firmware task whose PRP list entries are not cached waits for up to
  three list reads in a row before it moves data, and at most two tasks
  wait for or hold list windows in `okn_prp` at a time (TW-02 in the
  design review). Fast-path lookups no longer wait behind them. A task
  entry that asks for both of its page windows at once cut the wait to one
  list read, or two behind an uncached chain, in the PRP unit test, but
  made `okn_prp` miss 1739 ps by 10 ps when synthesized alone, so it is
  not in the block.
- With a task on every firmware slot, the FTL's 128 KB Reads run at 0.73
  of their rate alone on seed 1, in the CI build and without coverage, and
  at 0.73 and 0.72 on seeds 2 and 3 (top_fw_slot_limit_tasks, against
  8/9). A device-to-host task goes into the Read ring ahead of the FTL's
  posts, and host-to-device task data takes the staging buffer's host port
  as Write data does. The specification states a share for the media port
  only, which holds (0.98). One count of FTL Read chunks shared by the
  tasks of both directions (a task start for every eight FTL chunks while
  the FTL waits) raised the figure to 0.87 in a trial build, but Reads
  beside the FT-01 test of that time then waited 638 and 633 cycles past
  their time alone on seeds 1 and 2, against its bound of 575, and the
  cause was not found. It is not in the block.
- One queue with a 2 us host latency gets at most eight commands per fetch
  round trip, and the round trip is longer than 8 x 144 cycles, so a
  contract of one command per 144 cycles is 2.14% slow
  (top_single_queue_contract_144). A second fetch in flight per queue would
  be needed. One command per 150 cycles is met. The single-queue runs are
  400 commands at the top level and up to 3,950 in `dv/unit/reg_arb`, not
  100,000.
- A zero-limit contract cannot make up an admission that lands after its
  release, so several zero-limit groups that share the arbiter lose rate
  whenever another queue takes the cycle they could have used. Eight such
  groups at T_s 20 reach 0.992 to 0.993 of their contract
  (reg_arb_rate_many). The regulator reopened every one of them on time.
- The Write bandwidth margin is small. 64 read tags held for the 1,150-cycle
  latency cap Write data near 27.7 bytes/cycle.
- The formal proofs of `okn_cpl`, the write port and the CQ room of
  `okn_queue_arb` are bounded (depth 11 to 16). Only the tag free list is
  proved unbounded, at four tags, and abc pdr did not close the CQ room
  proof. The completion proofs do not model the controller reset, and the
  CQ room proof stops one step short of an admission on room returned by a
  head doorbell. Exactly-once completion across the whole command path,
  with CC.EN cleared midway, and CQE-after-data across the data mover, the
  write port and `okn_cpl` are checked by the top-level checker in
  simulation only.
- A compliant host learns the SQ head only from CQEs of that SQ, so on an
  SQ of two entries it can never have more than one command in flight. The
  slot reuse tests reach 30 held commands on an SQ of three entries and 70
  on an SQ of 16 instead.
- A CQ DELETE or CREATE is not checked against the completions still owed
  to the CQ. It forgets the room reserved for them, so they can overwrite
  entries the host has not consumed. Firmware must delete or create a CQ
  only when every SQ that names it is idle. A refusal on the reserve
  pointer against the CQ tail, like the one for SQs, would remove the case
  (QC-01 in `doc/design_review.rst`).
- `.ci/run` took 21.6 minutes on the 8-core machine with eight test jobs
  and no other build running (lint 12 s, test 12.1 min, elab 30 s,
  mutants 7.3 min, formal 61 s, coverage 26 s), on 7a29c11, whose RTL,
  tests and scripts are those of this README, with an empty HOME. It ended
  "177 passed, 0 failed". Its CPU time was not measured. An earlier run
  with the top-level tests on two seeds took 227 minutes of CPU time, so a
  2-core machine would need somewhat less than 100 minutes with one seed,
  near the two hours a run may take. A 2-core machine has not been tried.
  The regulator rate cases run on 20,000 commands in CI and on 101,000 in
  `make rate`.
- Verilator counts branches inside procedural blocks only, and the top-level
  coverage build has no toggle coverage. Expression and FSM coverage are not
  measured.
