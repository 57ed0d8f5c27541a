# Oakham-NVMe

Oakham-NVMe is the host-side NVMe command and data path of a PCIe Gen5 x4
enterprise SSD controller, written in SystemVerilog for one 575 MHz clock on
ASAP7. It is built for multi-tenant drives: per-tenant rate regulators,
per-CQ room accounting and a tenant-fair write scheduler keep one noisy
tenant from adding latency to another.

```
            BAR0 (AXI4-Lite)                       firmware mailbox (AXI4-Lite)
                  |                                          |
           +--------------+   queue cfg   +-------------+   +----------------+
           | okn_bar_regs |-------------->| okn_ctrl_fsm|<->| okn_fw_mailbox |
           +--------------+               +-------------+   +----------------+
              | doorbells                                    ^ fwd tags | fw cpl
              v                                              |          v
     +---------------+ verdicts +---------------+            |   +-----------+
     | okn_queue_arb |<---------| okn_regulator |            |   |  okn_cpl  |--> okn_intr
     +---------------+  charges +---------------+            |   +-----------+     |
              | admit                                        |     ^ join   | CQE  | MSI-X
              v                                              |     |        v      v
     +---------------+  SQEs  +-----------+  FTL cmd  ------------------+  +---------------+
     | okn_sqe_fetch |------->| okn_parse |---------->  FTL   | dm done |  | okn_axi_wr_mux|--> AW/W/B
     +---------------+        +-----------+           posts  |         |  +---------------+
              | AR                  | contexts          |      |         |          ^
              v                     v                   v      |         |          |
     +---------------+       +-----------+   +----------------+     +-----------------+
     | okn_axi_rd_mux|<------|  okn_prp  |<--| okn_data_mover |<--->|  okn_stage_buf  |<--> media port
     +---------------+       +-----------+   +----------------+     +-----------------+
        AR/R  (256-bit AXI4 master to the PCIe controller's bridge)
```

## Features

- BAR0 with the NVMe controller registers, doorbells (CAP.DSTRD 0), MSI-X
  table and PBA; controller enable, shutdown and controller reset under
  traffic with a full drain of the AXI master.
- 128 I/O queue pairs plus the admin pair, up to 4096 entries each; 1,024
  commands in flight; round robin or weighted round robin with the urgent
  class and arbitration burst.
- Admission separate from fetch, with CQ room reserved at admission.
- 64 rate regulator groups, each a peak and sustained GCRA on commands and a
  debt-charged GCRA on bytes, with a 40-bit time base.
- SQE fetch of up to eight entries per read over a 64-tag tracker with
  out-of-order and interleaved returns.
- Fast path for Read, Write and Flush with the NVMe generic status checks;
  all other commands go to firmware through the mailbox.
- PRP1, PRP2 and chained PRP lists up to the 1 MB transfer limit.
- 128 KB staging buffer in 4 KB slots shared with the FTL, 64 outstanding
  512-byte host data reads.
- CQEs and MSI-X messages ordered behind their data by AXI write ID, with
  masking, PBA and per-vector aggregation.

The specification of every port, register and descriptor is in
`doc/interface.rst`.

## Building and testing

The machine needs Verilator 5.052, slang, Yosys with `read_slang`, GNU make,
g++ and Python 3. `make model` also needs the Debian package `rumur`, and
`make synth` and `make pnr` need the OpenROAD flow scripts in `$FLOW_HOME`.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped RTL, with and without the bound checkers |
| `make test` | unit and top-level tests; ends in `N passed, N failed` |
| `make elab` | Yosys elaboration with latch, loop and driver checks |
| `make mutants` | the one-line RTL faults of `dv/mutants/mutants.tsv` against their tests |
| `make model` | the Murphi models of `dv/model` (outside CI) |
| `make synth`, `make pnr` | the OpenROAD flow on ASAP7 (outside CI) |

The test command is:

```
bash .ci/run
```

It runs `make lint`, `make test`, `make elab` and the mutants of the units
whose tests pass, and ends with one line `N passed, N failed`.

## Measured results

Results are filled in from the runs named beside each figure.

## Known issues

See `dv/known_issues.txt` for failing tests; the list below gives every
missed target and missing feature with its reason.
