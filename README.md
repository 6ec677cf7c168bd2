# Elsinore-PSRAMC

Elsinore-PSRAMC is a dual-channel x8 DDR PSRAM controller with two AXI4 slave ports (a read-only
XIP port and a read/write system port) and an APB4 register block. Each channel serves two chip
selects through a digital PHY interface. The RTL is Verilog-2005 with bound SystemVerilog checkers,
for ASAP7 at 333 MHz. The PHY, the devices and the temperature sensor are cocotb models.

```
 XIP AXI4 (RO) --> els_xip (port + 8-line prefetch buffer) --+  fills, invalidation
                                                             v
 SYS AXI4 (RW) --> els_sys_port ---------------------> els_addr_dec --+--> els_chan 0 --> PHY 0
                   ^ R merge, B, W packing                            +--> els_chan 1 --> PHY 1
 APB4 ----------> els_regs (shadowed config, commit, templates, status, irq)

 els_chan: els_sched (queue, hazards, chaining, els_split) --> els_seq --> PHY out
           els_wbuf --> els_wrp --> PHY out      PHY in --> els_rdp --> els_rbuf / XIP line
```

## Features that work now

- System port: INCR and WRAP bursts of every length and size, narrow and unaligned transfers,
  3-bit IDs, 8 reads and 8 writes outstanding, same-ID order across channels, posted writes that
  enter the queue per 512-byte chunk once their data is buffered, DECERR and SLVERR cases.
- XIP port: 4 reads outstanding, responses in AR order, 8 lines of 64 bytes with critical-word-first
  fills, sequential prefetch (depth 0 to 2), invalidation by system writes at their enqueue point.
- Per channel: 8-entry queue with read priority, write age limit and watermark, a dependency matrix
  computed at enqueue, splitting at page, CS# limit, buffer and wrap boundaries, write merging and
  read chaining, device wrap commands with wrap resume.
- Template-driven sequencer with fixed and variable latency (refresh collisions), CK at clk/2 or
  clk/4, CS# limit cut, RWDS pauses, RWDS timeout with SLVERR, register writes and wake pulses.
- APB4 registers with shadowed per-CS configuration and a draining commit that checks the
  settings first, template table, live strobe and deskew codes, maintenance operations on
  disabled devices, sticky errors and an interrupt.

Not built yet: read training, drift tracking, the drift predictor and the power manager
(`pwr_req` is not acknowledged). Their registers are reserved. See the known-issues list in
`doc/verification.rst`.

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Sequential 128-byte reads, fixed latency 6, CK at clk/2 | 95.2% (channel 0) and 95.3% (channel 1) of raw DQ bandwidth | at least 80% | `make test-traffic_bw` |
| Unit, top-level and stress tests at seed 1 | see `doc/verification.rst` for the count and the known failures | every test passes | `make test` |
| One-line RTL mutants | 30 drawn: 21 killed, 8 proved equivalent, 1 waived | no survivor | `make mutants` |
| Scheduler properties | counts and dependency rows proved unbounded, ordering and nothing lost or duplicated to depth 24 | proved at small size | `make formal` |
| Protocol models | both pass, each planted fault found | pass | `make model` |

The training, re-lock, drift and sparse-load targets are not measured yet, because the units
they depend on are not built.

### Implementation on ASAP7 at 333 MHz (3.0 ns), slow corner RVT libraries

The read and write buffers are built from flops. The register-file macro can be selected
(`SYNTH_DEFINES=ELS_RAM_MACRO`), but the router leaves DRC errors at its pins (see
`doc/verification.rst`).

| Block | Cells | Area (um2) | Worst setup slack | Measured by |
|---|---|---|---|---|
| `els_psramc`, synthesis | 204,440 | 31,130 | +63 ps | `make synth` |
| `els_psramc`, routed, WC / BC | | | setup +289 / +760 ps, hold +41 / +9 ps, no DRC, equivalent to RTL | `make pnr`, run on an earlier RTL of this landing, before the last channel, scheduler and XIP fixes |

Every unit (`els_sys_port`, `els_xip`, `els_addr_dec`, `els_regs`, `els_sched`, `els_seq`,
`els_rdp`, `els_wrp`, `els_wbuf`, `els_rbuf`, `els_chan`) was also placed and routed alone with
`make pnr-units`: every net routed, no DRC, positive setup and hold slack at WC and BC, and each
routed netlist proved equivalent to its RTL. That run used the RTL before the last XIP fix.
Both layout runs need `FLOW_HOME` to point at OpenROAD-flow-scripts.

## Using it

```
make lint      # Verilator -Wall and slang on the shipped file list
make test      # every unit and top-level cocotb test, summarized as "N passed, N failed"
make elab      # elaboration check: no latch, loop, undriven or multiply driven net
make model     # Murphi protocol models (outside CI)
make formal    # SymbiYosys proofs of the scheduler (outside CI)
make mutants   # one-line RTL faults against the tests that should catch them
make ci        # what CI runs: lint, elab, test and mutants
```

`bash .ci/run` installs the Python packages of `dv/requirements.txt` into `build/venv` and runs
`make ci`. The tools that run each step, and their versions, are listed in `tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | design (`els_psramc.f`), checkers (`els_psramc_chk.f`), include files |
| `dv/` | models, harness, unit and top-level tests, mutant scripts |
| `doc/` | specification (`interface.rst`), architecture, design review, verification plan |
| `model/` | Murphi models of the ordering rules |
| `syn/` | timing constraints and flow settings |
| `sw/` | C register header |
| `tools/` | tool-specific make include and scripts |
