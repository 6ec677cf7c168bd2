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
 APB4 ----------> els_regs (shadowed config, commit, templates, stored sets, status, irq)
 temp_code -----> els_pred (EV LUT cascade, Horner) --> predicted offsets to both channels
 pwr_req/ack <--> els_pwr (sleep entry, wake, verify, clock gates)

 els_chan: els_sched (queue, hazards, chaining, els_split) --> els_seq --> PHY out
           els_wbuf --> els_wrp --> PHY out      PHY in --> els_rdp --> els_rbuf / XIP line / compare
           els_train (training, short verify) and els_trk (probes, live codes) share
           the maintenance slot through els_mnt_arb
```

## Features

- System port: INCR and WRAP bursts of every length and size, narrow and unaligned transfers,
  3-bit IDs, 8 reads and 8 writes outstanding, same-ID order across channels, posted writes that
  enter the queue per 512-byte chunk once their data is buffered, DECERR and SLVERR cases.
- XIP port: 4 reads outstanding, responses in AR order, 8 lines of 64 bytes with critical-word-first
  fills, sequential prefetch (depth 0 to 2), invalidation by system writes at their enqueue point,
  by address-map changes and by a deep power-down entry.
- Per channel: 8-entry queue with read priority, write age limit and watermark, a dependency matrix
  computed at enqueue, splitting at page, CS# limit, buffer and wrap boundaries, write merging and
  read chaining, device wrap commands with wrap resume.
- Template-driven sequencer with fixed and variable latency (refresh collisions), CK at clk/2 or
  clk/4, CS# limit cut, RWDS pauses, RWDS timeout with SLVERR, register writes and wake pulses.
- Read training in four steps (taps per CK, round trip, strobe sweep, per-DQ deskew), truncated
  windows reported as failures, a short verify of at most 9 reads, stored training sets per CS and
  CK ratio with a drift term, and ratio switches that reload a set instead of retraining.
- Drift tracking with idle-slot probes at alternating edges, rate-aided edge loops and one-tap
  moves between bursts. Drift prediction from the 10-bit sensor code with a two-cell EV LUT
  cascade segment index and a second-order Horner evaluator, loaded by firmware.
- Power management: datapath, XIP line-store and predictor clock gates driven from flops, opened a
  cycle ahead and closed after a programmable hold (4 cycles by default), a four-phase
  `pwr_req`/`pwr_ack` handshake, deep power-down or hybrid sleep per CS, wake with the predicted
  offset applied and a short verify, and a wake before the first access after reset.
- APB4 registers with shadowed per-CS configuration, a draining commit, template table, training
  control and results, stored sets, tracker and predictor tables, power control, sticky errors
  and an interrupt.

## Measured results

Figures come from `make test` at seed 1 unless a target is named.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Sequential 128-byte reads, fixed latency 6, CK at clk/2 | 95.2% (channel 0) and 95.3% (channel 1) of raw DQ bandwidth | at least 80% | `make test-traffic_bw` |
| Full training of one device at clk/2 (166 MHz CK), worst CS | 9,708 cycles at 28 ps, 8,292 at 40 ps, 7,662 at 52 ps | at most 40,000 | `make test-train_time_28`, `_40`, `_52` |
| Re-lock after deep power-down with the temperature stepped in sleep, end of wake time to end of verify, two devices per channel, fixed latency 16, worst device | 464 / 464 / 464 cycles at 28 / 40 / 52 ps, 3 verify reads per device; `pwr_req` fall to `pwr_ack` fall 1,853 cycles | at most 4,000 | `make test-pwr_relock` |
| Strobe against eye centre, 100,000 cycles of random traffic, one device per channel, clk/2, fixed latency 6 | seed 1: worst -1.84 taps, probes 1.25% and 1.22% of channel time; seeds 2 to 8, measured part way through this landing: worst 3.17 taps (a known issue), probes at most 1.35% | within 2 taps, probes at most 2% | `make test-drift_fixed SEED=N` |
| Same, variable latency | seed 1: worst +1.76 taps, probes 1.01% and 0.91%; seeds 2 to 8, measured part way through this landing: worst 3.09 taps (a known issue), probes at most 1.04% | within 2 taps, at most 2% | `make test-drift_variable SEED=N` |
| Drift seen by the sensor, probe period 9,600, two devices per channel | worst 2.75 taps, probes 0.66% and 0.73% (a known issue) | within 2 taps | `make test-drift_sensor` |
| Two devices per channel, clk/4 | worst 6.57 taps, probes 2.73% and 3.77% (a known issue) | within 2 taps, probes reported | `make test-drift_clk4` |
| Sparse load, one 32-byte read every 20,000 cycles, 200,000 cycles, two tracked devices per channel | clock enables low: channel 0 95.44%, channel 1 95.73%, XIP line store 100%, predictor 100% | at least 95% | `make test-pwr_sparse` |
| Predictor over all 1,024 codes | within 0.73 ULP of NumPy; within the segmentation's acceptable error against the generated curves | 1 ULP | `make test-pred_unit` |
| Unit, top-level and stress tests at seed 1 | 346 passed, 0 failed; 2 further cases fail as listed known issues | every test passes | `make test` |
| Line and branch coverage of the shipped RTL, same tests on Verilator | lines 98.8%, branches 97.8%, 111 of 111 cover points, no exclusion | 90% each, every point | `make coverage` |
| One-line RTL mutants | 69 drawn: 58 killed, 7 proved equivalent, 2 waived, 2 gone with their lines | no survivor, at most two waived | `make mutants` |
| CI (lint, elab, test, coverage, formal, mutants in one job pool of 8) | passed in 1,681 s on a shared machine | half an hour | `.ci/run` |
| Scheduler properties | counts and dependency rows proved unbounded, ordering and nothing lost or duplicated to depth 24 | proved at small size | `make formal` |
| Buffers, maintenance arbiter, power manager, decoder | buffer order and nothing lost, arbiter ownership and a 13-cycle grant bound, power handshake and blocking, decoder enqueue and wait bounds proved unbounded; power progress (27 and 17 cycles) to depth 45 | proved at small size | `make formal` |
| XIP port and system port | XIP R order, line ownership, wrap revisit and progress to depth 16; system port per-ID order, write chunks, B and the close rule to depth 11 | proved at small size | `make formal` |
| Mixed random sweep, four devices, both ports, power cycles, commits, switches and a reset, 40,000 cycles | 42 seeds run before the fixes of this landing found two design faults, both fixed since and kept as `mixed_found` cases; the sweep was not run again | every seed passes | `make test-mixed_random STRESS=1 SEED=N` |
| Protocol models | both pass, each planted fault found; they do not model the shared maintenance slot | pass | `make model` |

The failing cases and missed targets are listed, with their reasons, in the known-issues list of
`doc/verification.rst`.

### Implementation on ASAP7 at 333 MHz (3.0 ns), slow corner RVT libraries

The read and write buffers and the predictor tables are built from flops. The register-file macro
can be selected (`SYNTH_DEFINES=ELS_RAM_MACRO`), but the router leaves DRC errors at its pins (see
`doc/verification.rst`).

| Step | Result | Measured by |
|---|---|---|
| Synthesis of `els_psramc` | 256,823 cells, 38,949 um2, worst setup slack +84.1 ps (XIP request FIFO through the decoder's prefetch lookup into the system port's AR stage) | `make synth` |
| Layout, unit by unit (the design and `els_chan` are past 40,000 cells, so their 15 units are routed) | every net routed, no DRC violation, positive setup and hold slack at WC and BC; smallest +85.1 ps setup at WC (`els_addr_dec`) and +7.2 ps hold at BC (`els_pred`); every routed netlist proved equal to its RTL | `make pnr` |
| Synthesized netlist started from unknown values | leaves reset with every control output known, and passes `top_smoke` | `make gls-reset`, `make gls-smoke` |

These runs were made part way through this landing, on the RTL with the XIP R skid register and
before the later changes to the training, tracker, arbiter, power manager, stored sets, predictor
and commit (see `doc/verification.rst`). The layout runs need `FLOW_HOME` to point at
OpenROAD-flow-scripts.

## Using it

```
make lint      # Verilator -Wall and slang on the shipped file list
make test      # every unit and top-level cocotb test, summarized as "N passed, N failed"
make elab      # elaboration check: no latch, loop, undriven or multiply driven net
make model     # Murphi protocol models (outside CI)
make formal    # every SymbiYosys proof task under formal/, in parallel
make mutants   # one-line RTL faults against the tests that should catch them
make coverage  # the same tests on Verilator with line, branch and cover-point counts
make synth     # synthesis of the whole design (outside CI)
make pnr       # layout of every unit and equivalence of the routed netlists (outside CI)
make gls       # the synthesized netlist from unknown values and under top_smoke (outside CI)
make ci        # what CI runs: lint, elab, test, coverage, formal and mutants in one job pool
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
