# Oakham-NVMe

Oakham-NVMe is the host-side NVMe command and data path of a PCIe Gen5 x4
enterprise SSD controller, written in SystemVerilog for one 575 MHz clock on
ASAP7. It is built for multi-tenant drives. Per-tenant rate regulators, CQ
room reserved at admission and a tenant-fair write scheduler keep one noisy
tenant from adding latency to another.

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
  full drain of the AXI master.
- 128 I/O queue pairs plus the admin pair, up to 4096 entries each, and
  1,024 commands in flight. Round robin, or weighted round robin with the
  urgent class and arbitration burst.
- Admission separate from fetch, with CQ room reserved at admission, so a
  stalled CQ only stops its own SQs.
- 64 rate regulator groups. Each has a peak and a sustained GCRA on commands
  and a debt-charged GCRA on bytes, on a 40-bit time base.
- SQE fetch of up to eight entries per read, with a 64-tag tracker for
  out-of-order and interleaved returns.
- Hardware fast path for Read, Write and Flush with the NVMe generic status
  checks. Every other command goes to firmware through the mailbox.
- Firmware data tasks for forwarded commands. Firmware holds staging slots
  of its own, reads and writes them through a slot window on the buffer's
  media side, and moves up to 4 KB per task at the command's PRPs through
  the same data path as the fast path.
- PRP1, PRP2 and chained PRP lists up to the 1 MB transfer limit, with a
  list window cache and prefetch.
- A 128 KB staging buffer in 4 KB slots shared with the FTL, and 64
  outstanding 512-byte host data reads.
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
| `make pnr` | every unit of `okn_top` laid out on ASAP7, one after another, and the figures of the finished layouts (outside CI) |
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
| same, urgent SQ with 127 other SQs backlogged | at most 64 cycles | 29 | `make test` (top_lat_doorbell_urgent) |
| last SQE beat to FTL issue, PRP1-only Read | at most 12 cycles | 8 | `make test` (top_lat_parse) |
| FTL completion to CQE AW | at most 10 cycles | 7 | `make test` (top_lat_cpl) |
| CQE AW to MSI-X AW, coalescing off | at most 4 cycles | 2 | `make test` (top_lat_msix) |
| 128 KB Reads, PRP1 offsets 0 and 0x100 | at least 27.4 bytes/cycle | 31.4 | `make test` (top_bw_read) |
| 128 KB Writes, PRP1 offsets 0 and 0x100 | at least 27.4 bytes/cycle | 27.6 | `make test` (top_bw_write) |
| admitted rate, three backlogged dual contracts, behind the real arbiter | within 0.5% of sustained | 1.00000, 1.00000, 1.00000 of contract over 20,000 commands each | `make test` (reg_arb_rate) |
| admitted rate, one backlogged group with tau_s = 0 at a time, T_s 14, 16, 20 and 24 | within 0.5% of sustained | 0.99996, 1.00000, 0.99710, 0.99972 over 20,000 commands each | `make test` (reg_arb_rate_tau0_short) |
| same, three groups at once, T_s 33.3, 40.5 and 47 | within 0.5% of sustained | 0.99688, 0.99750, 0.99688 of the whole-cycle rate over 20,000 commands each | `make test` (reg_arb_rate_tau0) |
| same, eight groups at once at T_s 20 | within 0.5% of sustained | 0.99189 to 0.99326, all of it arbiter delay | `make test` (reg_arb_rate_many, known issue) |
| zero-limit rates over 101,000 commands per group: T_s 14, 16, 20, 24 one at a time, then 33.3, 40.5, 47 at once | within 0.5% of sustained | 0.99984, 1.00000, 0.99634, 0.99958, then 0.99688, 0.99750, 0.99688 | `make rate` (rate_tau0_short, rate_tau0) |
| longest run at the peak spacing | at most MBS | at most MBS in every case | `make test` (reg_arb_burst) |
| commands in any window w | at most 1 + (w + tau)/T | never exceeded | `make test` (reg_arb_window, every reg_arb test) |
| one queue, 2 us host latency, one command per 575 or 150 cycles, tau_s = 0 | within 0.5% of contract | 1.00000 and 1.00000 (reg_arb, 1,063 and 3,950 commands), 0.01% and 0.03% off over 400 commands (top level) | `make test` (reg_arb_dr13, top_single_queue_contract) |
| same, one command per 144 cycles | within 0.5% of contract | 2.14% off over 400 commands | `make test` (top_single_queue_contract_144, known issue) |
| byte contracts, mixed lengths | byte bound plus one 1 MB transfer per queue | within it | `make test` (reg_arb_bytes) |
| group idle past 2^39 cycles | conforms | first admission 4 cycles after the doorbell, then at contract | `make test` (reg_arb_idle) |
| line and branch coverage of rtl/units and rtl/common | 90% each | 99.6% lines, 98.7% branches | `make coverage` |
| formal proofs at two queues and eight tags | pass | 10 of 10 tasks pass (bounded, depth 11 to 16, except the free list) | `make formal` |
| one-line RTL mutants | 30, at most two waived | 26 killed, 4 proved equivalent by eqy, none waived | `make mutants` |

Timing at the slow corner is in `doc/implementation.rst`. Before placement
every unit meets 1739 ps when synthesized alone (`syn/run_flow.sh unit
NAME`), `okn_intr` by 18 ps and the others by 111 ps or more. The block is
laid out unit by unit at release sizes (`make pnr`), because even at
reduced sizes it is far past 40,000 cells. Four units are laid out and
routed with no DRC and positive setup and hold slack at both corners
(`make unitpnr UNIT=NAME`): `okn_axi_rd_mux` under the current SDC, and
`okn_ctrl_fsm`, `okn_bar_regs` and `okn_gcra` under the earlier one. The
synthesized netlist of `okn_top` at small sizes completes a PRP1-only Read
with its data, CQE and MSI-X message in Icarus, and leaves reset with every
control output known (`make gate`).

## Known issues

Failing tests, if any, are named in `dv/known_issues.txt`. Every missed
target and missing feature is listed here with its reason.

- The whole block at release sizes (`make synth`, 885,400 cells) misses
  1739 ps before placement by 902 ps. It was synthesized before the second
  timing attempts of `okn_queue_arb`, `okn_prp`, `okn_data_mover` and
  `okn_cpl`, which now meet timing alone, and has not been run again. Its
  two worst paths are an unbuffered macro address net that placement will
  buffer, and a path from `okn_parse` into `okn_prp` (-668 ps) that the unit
  runs do not cover. `okn_intr` has 18 ps of margin before wires.
- Only four units are laid out. `okn_axi_wr_mux` now passes clock tree
  synthesis with 23 hold buffers but was stopped in detailed routing.
  `okn_fw_mailbox`, `okn_stage_buf` and `okn_intr` have not been run under
  the current SDC, and the seven units of 45,000 to 185,000 cells would
  each take well over an hour, so `make pnr` has not been run as a whole.
  `okn_ctrl_fsm`, `okn_bar_regs` and `okn_gcra` were laid out under the
  earlier SDC and have not been run again. The SDC takes the port delays
  from one flop of the unit, so the skew to a neighbouring unit's flops is
  covered only by the hold uncertainty. The gate-level Read runs at one I/O
  queue and 16 command tags only.
- The fakeregfile macros are the only two-port memories in the PDK, so
  narrow two-port RAMs take several 64-bit macros each (273 at release).
- Firmware data tasks have unit tests (`dv/unit/front`, `dv/unit/data_mover`,
  `dv/unit/prp`, `dv/unit/stage_buf`) but no top-level test yet, and the
  DR-07 case is not run at the top level. The first task of a command with a
  PRP list can hold the PRP engine, and the fast-path lookups behind it, for
  one host round trip (FT-01 in `doc/design_review.rst`). Host-to-device
  tasks take their turns in the Write scheduler as group 0, so they wait
  behind the Writes of that group. `okn_fw_mailbox` has grown to about 930
  lines with the slot window, past the 600-line guide, and is not split yet.
  None of the new logic has been through synthesis or timing.
- One queue with a 2 us host latency gets at most eight commands per fetch
  round trip, which is longer than 8 x 144 cycles, so a contract of one
  command per 144 cycles is 2.14% slow (top_single_queue_contract_144). A
  batch that crosses the SQ page end no longer costs a round trip, and one
  command per 150 cycles is met.
- `okn_queue_arb` alone at release sizes (area script, before placement) is
  264,187 cells with +115.8 ps of slack, against 179,780 cells with the
  queue state in flops. Its thirteen state RAM copies hold at most 129 x 23 bits,
  below the 4,096 bits at which `okn_ram_1r1w` takes a macro, so the flow
  builds them from flops.
- A zero-limit contract cannot make up an admission that lands after its
  release, so several zero-limit groups that share the arbiter lose rate
  whenever another queue takes the cycle they could have used. Eight such
  groups at T_s 20 reach 0.992 to 0.993 of their contract
  (reg_arb_rate_many, known issue). The regulator reopened every one of
  them on time. A limit of a few cycles absorbs this.
- The Write bandwidth margin is small. 64 read tags held for the 1,150-cycle
  latency cap Write data near 27.7 bytes/cycle.
- The formal proofs of `okn_cpl`, the write port and the CQ room of
  `okn_queue_arb` are bounded (depth 11 to 16). Only the tag free list is
  proved unbounded, at four tags, and abc pdr did not close the CQ room
  proof. The completion proofs do not model the controller reset, and the
  CQ room proof stops one step short of an admission on room returned by a
  head doorbell. Exactly-once completion across the whole command path,
  with CC.EN cleared midway, is checked by the top-level checker in
  simulation only.
- CI runs the top-level tests on seed 1. Seeds 2 to 5 were run by hand
  before the last changes to the arbiter, PRP engine, data mover,
  completion unit and write port, and since then only for top_two_tenants,
  whose quiet tenant now sees 122 to 130 cycles shared against 112 to 116
  alone.
- The BAR0 WREADY depends on AWVALID in the same cycle, which is a path
  from an input to an output of the block. A register there would add a
  cycle to the doorbell path, whose idle latency is at its limit.
- The reference model checks SQHD by ring position, so it cannot follow a
  host that reuses a consumed SQ slot before its command completes. The
  host driver keeps at most size minus one commands outstanding per SQ.
- `.ci/run` took 41 minutes on an 8-core machine, against an aim of half an
  hour: test 9.4 min, mutants 15 min, formal 6.7 min, coverage 9.2 min and
  elab 1 min. Since then the coverage stage reuses the top-level build and
  runs of the test stage, a mutant's suite stops at its first failure, and
  formal tasks and mutants run as many at once as the machine has cores.
  No whole CI run has been made since, so the new time is not measured.
  The regulator runs in CI still take 100,000 commands per contract.
- Verilator counts branches inside procedural blocks only, and the top-level
  coverage build has no toggle coverage. Expression and FSM coverage are not
  measured.
