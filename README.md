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
Debian package `rumur`. `make synth` and `make pnr` need the OpenROAD flow
scripts in `$FLOW_HOME`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped RTL, with and without the bound checkers |
| `make test` | unit, formal-twin and top-level tests, ending in `N passed, N failed` |
| `make elab` | Yosys elaboration with the latch, loop and driver checks |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make formal` | the SymbiYosys proofs of `dv/formal` |
| `make coverage` | line and branch coverage of the tests, and the test plan's cover points |
| `make model` | the Murphi models of `dv/model` (outside CI) |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (outside CI) |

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
| same, urgent SQ with 127 other SQs backlogged | at most 64 cycles | 26 | `make test` (top_lat_doorbell_urgent) |
| last SQE beat to FTL issue, PRP1-only Read | at most 12 cycles | 8 | `make test` (top_lat_parse) |
| FTL completion to CQE AW | at most 10 cycles | 7 | `make test` (top_lat_cpl) |
| CQE AW to MSI-X AW, coalescing off | at most 4 cycles | 2 | `make test` (top_lat_msix) |
| 128 KB Reads, PRP1 offsets 0 and 0x100 | at least 27.4 bytes/cycle | 31.4 | `make test` (top_bw_read) |
| 128 KB Writes, PRP1 offsets 0 and 0x100 | at least 27.4 bytes/cycle | 27.6 | `make test` (top_bw_write) |
| admitted rate over 100,019 commands, dual contract | within 0.5% of sustained | +0.019% | `make test` (unit regulator) |
| longest burst at the peak rate | at most MBS (12) | 12 | `make test` (unit regulator) |
| line and branch coverage of rtl/units and rtl/common | 90% each | 99.5% lines, 98.5% branches | `make coverage` |
| formal proofs at two queues and eight tags | pass | 8 of 8 tasks pass (bounded, depth 11 to 16, except the free list) | `make formal` |
| one-line RTL mutants | 30, at most two waived | 26 killed, 4 proved equivalent by eqy, none waived | `make mutants` |

Timing before placement at the slow corner is in `doc/implementation.rst`.
Of the 14 units, 10 meet 1739 ps and 4 do not, as listed below.

## Known issues

Failing tests, if any, are named in `dv/known_issues.txt`. Every missed
target and missing feature is listed here with its reason.

- Timing at 575 MHz is not met before placement in four units, measured with
  `syn/run_flow.sh unit NAME` at the slow corner: `okn_data_mover` -812 ps
  (round-robin pick over 64 groups in the write scheduler),
  `okn_prp` -504 ps (window lookup ahead of the cursor read),
  `okn_queue_arb` -476 ps (admission count after a 129-way state mux) and
  `okn_cpl` -441 ps (1024-way join read and decode). `okn_prp` and
  `okn_queue_arb` changed after these runs and were not timed again.
  `okn_intr` meets timing by 18 ps, with no margin for wires. This is the
  first attempt at the clock.
- `make synth` of the whole block at release sizes did not finish within the
  time available (ABC ran for over 35 minutes on one module), and `make pnr`
  stopped at the floorplan, because the reduced sizes in
  `syn/asap7/pnr_params.txt` still give about 423,000 cells. No routed
  result exists, and the netlist has not been simulated.
- The fakeregfile macros are the only two-port memories in the PDK, so
  narrow two-port RAMs take several 64-bit macros each (273 at release).
- Firmware data tasks and the slot window are not built. The event kind for
  a finished task is reserved, and DR-07 is open.
- The regulators have not been run with `okn_queue_arb` in a testbench of
  their own. The rate, MBS and window figures come from the regulator unit
  test with a behavioural admission driver. At the top level only the
  two-tenant test runs them.
- A group can be admitted again at the earliest 25 cycles after an
  admission, or 46 with a byte charge in its pipeline. A contract with
  tau = 0 and an increment below 46 cycles therefore loses rate.
- The Write bandwidth margin is small. 64 read tags held for the 1,150-cycle
  latency cap Write data near 27.7 bytes/cycle.
- The formal proofs of `okn_cpl` and the write port are bounded (depth 11 to
  16). Only the tag free list is proved unbounded, at four tags. Controller
  reset is not modelled, and the CQ room proof of `okn_queue_arb` is not
  written.
- Cases found by the Murphi models are not all tests yet:
  top_admit_single_entry, top_cq_room_consecutive_doorbells,
  top_cq_room_shared_cq, top_cqe_back_to_back, top_reset_admitted_unfetched,
  top_sq2_cq2_wrap, unit_queue_arb_owed_collision, unit_queue_arb_stop_race
  and unit_queue_arb_group_allowance. The top-level parts of DR-04 (shutdown
  with an Asynchronous Event Request held), DR-08, DR-13, R2-04 and R2-06
  are also open.
- CI runs the top-level tests on seed 1. Other seeds were run by hand.
- The BAR0 WREADY depends on AWVALID in the same cycle, which is a path
  from an input to an output of the block. A register there would add a
  cycle to the doorbell path, whose idle latency is at its limit.
- The reference model checks SQHD by ring position, so it cannot follow a
  host that reuses a consumed SQ slot before its command completes. The
  host driver keeps at most size minus one commands outstanding per SQ.
- The top-level tests inject SLVERR only. DECERR is supported by the memory
  model but not used.
- `.ci/run` took 41 minutes on an 8-core machine that was also busy with
  other runs, against an aim of half an hour. Most of it is the two
  top-level builds (plain and with coverage) and the mutant rebuilds.
- Verilator counts branches inside procedural blocks only, and the top-level
  coverage build has no toggle coverage. Expression and FSM coverage are not
  measured.
