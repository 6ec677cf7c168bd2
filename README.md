# Elsinore-PSRAMC 1.1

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
           els_train (training, window step, short verify) and els_trk (ladder probes, centre
           estimate, acquisition, live codes) share the maintenance slot through els_mnt_arb,
           whose els_mnt_allow holds the probe allowance
```

## Features

- System port: INCR and WRAP bursts of every length and size, narrow and unaligned transfers,
  3-bit IDs, 8 reads and 8 writes outstanding, same-ID order across channels, posted writes that
  enter the queue per 512-byte chunk once their data is buffered, DECERR and SLVERR cases. Reads,
  XIP fills and write chunks are checked against the CS's EN and VALID again as they enter their
  queue, so traffic held across a ratio switch whose training failed gets SLVERR.
- XIP port: 4 reads outstanding, responses in AR order, 8 lines of 64 bytes with critical-word-first
  fills, sequential prefetch (depth 0 to 2), invalidation by system writes at their enqueue point,
  by address-map changes and by a deep power-down entry.
- Per channel: 8-entry queue with read priority, write age limit and watermark, a dependency matrix
  computed at enqueue, splitting at page, CS# limit, buffer and wrap boundaries, write merging and
  read chaining, device wrap commands with wrap resume.
- Template-driven sequencer with fixed and variable latency (refresh collisions), CK at clk/2 or
  clk/4, CS# limit cut, RWDS pauses (a resumed piece clocks on through them, near a page end from
  a lead start that leaves room for every word in flight, and at its page end holds CK while its
  words are in flight), RWDS timeout with SLVERR, register writes and wake pulses.
  Every burst but a pattern read or wake pulse carries the codes its CS has in the cycle before
  CS# falls, including a firmware write, load or apply that has not yet reached the live codes,
  for which CS# is held a few cycles.
- Read training in four steps (taps per CK from the next beat at deskew 0 and the previous beat at
  deskew 31, round trip, strobe sweep, per-DQ deskew), with each
  deskew edge taken between offsets that pass and fail three reads in a row, truncated windows
  reported as failures, and a window step at the end: flat reads at the final codes place every
  DQ's edges to 1/16 tap, and the common window sets the strobe, its fraction, the eye width and
  both edge references in one step. Stored training sets per CS and CK ratio hold those too, with
  a drift term, and ratio switches reload a set instead of retraining. A set restored by firmware
  after a reset survives the first switch's write-back.
- Drift tracking with ladder probes in idle slots: an 8-byte pattern read with the strobe at one
  edge and the eight DQs spread over deskew rungs around it measures where the edge is, against
  references from training, from a stored set or from a window measurement of loaded codes. One
  centre estimate per CS kept at full precision (live strobe, predicted offset not yet applied and
  loop offset), a drift rate learned over an acquisition window after each load and after a
  persistent error of both sides' mean (a reversal starts it from a rate of 0), acquisition probes
  that take a burst boundary after 256 cycles without an idle slot, and one-tap moves between
  bursts. Once an open rate window has summed a tap of drift, the live strobe leads the estimate
  by 3/16 tap in that direction until the window closes. A per-channel probe allowance charges
  every probe its full channel time.
- Drift prediction from the 10-bit sensor code with a two-cell EV LUT cascade segment index
  and a second-order Horner evaluator, loaded by firmware.
- Codes without references get training's window measurement at those codes. A stored set
  without them is measured at a switch, a wake or an enable before the CS takes traffic, and a
  firmware write of the live codes of an enabled CS with a known eye width is measured between
  bursts like a queued training. No reference is ever formed from readings spread over time.
  Codes written without an eye width are kept as they are, untracked, across wakes and switches.
- Power management: datapath, XIP line-store and predictor clock gates driven from flops, a
  four-phase `pwr_req`/`pwr_ack` handshake, deep power-down or hybrid sleep per CS, the drift the
  rate carries through a sleep capped at 3 taps, wake with the rounding of the whole centre
  estimate applied and a short verify of at most 9 ladder-probe reads whose moves go into the loop
  offset, no tracker probe later than `6 + max(HMIN, 1)` cycles after
  `pwr_req` (HMIN of the CS that ended the last burst), and a wake before the first access after
  reset.
- APB4 registers with shadowed per-CS configuration, a draining commit (write chunks whose data
  has started are queued before it holds the channel), template table, training
  control and results, stored sets, tracker loop settings and predictor tables, power control,
  sticky errors and an interrupt.

## Results

Figures come from the tests of `make test` at seed 1 unless a seed or target is named.

| Requirement target | Result | Target | Measured by |
|---|---|---|---|
| Full training of one device at 166 MHz CK | latency 6: 11,328 cycles at 28 ps, 9,975 at 40 ps, 9,600 at 52 ps. Fixed latency 16: 18,528, 16,536 and 15,720. Variable latency 16: 14,304, 12,624 and 12,168 (153 to 182 pattern reads, 32 of them the window step's). The worst case by the read budget is 261 reads of 16 bytes and 32 of 8, 37,541 cycles at fixed latency 16 and the longest receive delay | at most 40,000 cycles | `make test-train_time_28`, `_40`, `_52`, `train_time_fixed16_28` to `_52`, `train_time_variable16_28` to `_52` |
| Re-lock after deep power-down, end of wake time to end of verify, two devices per channel, fixed latency 16, worst device | 797 cycles at 40 ps (3 verify reads, after the other CS's 5), 572 at 28 and 52 ps, the same in hybrid sleep, and at most 2,184 cycles from `pwr_req` falling to `pwr_ack` falling. After a deep power-down of 1,000,000 cycles with 7.4 taps of unseen eye movement and a sensor step, 345 cycles with 5 verify reads and no training, the rate's carry held to its cap of 3 taps | at most 4,000 cycles | `make test-pwr_relock`, `pwr_relock_long` |
| Strobe within 2 taps of the eye centre over 100,000 cycles of random traffic, one device per channel, clk/2, latency 6, fixed and variable, seeds 1 to 8, eye edges with sampling jitter | fixed latency passes at every seed (worst 1.95 taps, seed 4). Variable latency passes at every seed but 7, where 7 bursts of 1,332 lie 2.08 taps off. No data miscompares | within 2 taps, no miscompare | `make test-drift_fixed`, `drift_fixed_s2` to `_s8`, and the same for `drift_variable` |
| Tracking probes, same runs, each probe counted from its CS# fall until the next op could start | at most 1.89% of channel time | at most 2% | same |
| Sequential 128-byte reads, fixed latency 6, CK at clk/2 | 95.2% (channel 0) and 95.3% (channel 1) of raw DQ bandwidth | at least 80% | `make test-traffic_bw` |
| Sparse load, one 32-byte read every 20,000 cycles, datapath clock enables low | channel 0 97.50%, channel 1 97.56%, XIP line store and predictor 100% | at least 95% | `make test-pwr_sparse` |
| Predictor over all 1,024 codes | within 0.73 ULP of NumPy, and within the segmentation's error bound against each generated curve | 1 ULP of NumPy, within the segmentation's error | `make test-pred_unit` |

The other drift configurations are held to the same figures. The worst burst over the seeds run,
in taps from the eye centre (seeds beyond those of `make test` ran on earlier RTL whose later changes
leave those runs unchanged, as `doc/verification.rst` records):

| Configuration | Seeds run | Missed at | Worst | Measured by |
|---|---|---|---|---|
| Flat half-pass edge zone, fixed and variable latency | 1 to 8 each | fixed 1, variable 3 and 5 | -2.39 | `make test-drift_fixed_flat`, `drift_variable_flat` and their `_s2` to `_s8` |
| Drift that stops, resumes and reverses | 1 to 8 | 1, 4, 7 | +2.75 | `make test-drift_rate_change`, `_s2` to `_s4`, seeds 5 to 8 by `dv/tests/drift/run_seeds.sh` |
| Two devices per channel, clk/2, drift direction drawn per device, up to 8 transactions in flight | 1 to 64 | 32 of 64 | -3.86 | `run_seeds.sh` with `drift_two_devices_signs` |
| Two devices per channel, clk/2, every eye drifting late, up to 4 transactions in flight | 1 to 16 | 1, 2, 4, 7 to 11, 15 | -2.52 | `make test-drift_two_devices` and `run_seeds.sh` |
| Two devices per channel, clk/4, drift direction drawn per device, up to 8 transactions in flight | 1 to 64 | every seed | +3.84 | `run_seeds.sh` with `drift_clk4_signs` |
| Two devices per channel, clk/4, drift direction and phase drawn per device, a transaction offered with probability 1/150 in every cycle and held while 8 are in flight | 1 to 300 | every seed | -4.01 | `run_seeds.sh` with `drift_clk4_offered` |
| Two devices per channel, clk/4, every eye drifting late, up to 4 transactions in flight | 1 to 86 | every seed | -4.63 | `make test-drift_clk4` and `run_seeds.sh` |
| One device per channel, clk/4 | 1 to 10 | 3, 5, 7 | -2.46 | `make test-drift_quarter` and `run_seeds.sh` |
| Drift onset after the first acquisition | 1 to 4 | 1, 2, 4 | -2.39 | `make test-drift_onset` and `run_seeds.sh` |
| Residual skews | 1 to 4 | 2, 3 | -2.17 | `make test-drift_residuals` and `run_seeds.sh` |
| Sensor steps of 12 to 24 codes | 1 to 4 | 2, 4 | -2.15 | `make test-drift_temp_step` and `run_seeds.sh` |
| Acquisition under saturating traffic, stored sets without references, deep power-down with a step, tap sizes of 28 and 52 ps | 1 to 4 | none | -1.94 | `drift_acq_busy`, `drift_set_noref`, `drift_dpd_step`, `drift_tap28`, `drift_tap52` |
| Rungs left out, wake after unseen drift, drift followed by the predictor | 1 | none | +1.46 | `drift_rungs`, `drift_wake`, `drift_sensor` |

For two devices per channel these worst bursts are the figures the design meets, as the worst seen
over those runs and not as bounds. At clk/4 the worst over every run is -4.63 taps (seed 35 of
`drift_clk4`), and seeds 36 to 86 stay under it. Under the offered load of `drift_clk4_offered` the
worst is -4.01 taps (seed 101), and seeds 151 to 300 stay under the worst of seeds 1 to 150. That
load saturates the channels, which carry one transaction every 213 cycles on average, and offers
still held at the end of the 100,000 cycles are withdrawn. The strobe lies more than 2 taps off in
0.40% of all bursts at clk/2 with a drift direction per device and in 4.60% under the clk/4 offered
load.

Every drift run keeps probes under 2% of channel time, and no data miscompares. The trained centre
estimate lies within 0.25 tap of the eye centre in 60 of 64 trainings (worst 0.297 tap), and in
two of them the references keep the probes up to 0.407 tap off (`make test-drift_train_centre`).
The seeds beyond those of `make test` were run with `run_seeds.sh`, as `doc/verification.rst`
records.

| Check | Result | Target | Measured by |
|---|---|---|---|
| Unit, top-level and stress tests | 607 cases passed and 0 failed, with 10 further cases failing as listed known issues (the drift figures), in the clean-clone CI run of d84ee84 (the RTL of this release). The later commits change the TLM monitor's strict resume check, turned on in `top_page_end_pause` (its 11 cases pass at seeds 1 to 3), and add drift sweep options outside `make test` | every test passes | `make test` |
| Line and branch coverage of the shipped RTL, same tests on Verilator | lines 99.1% (4,643 of 4,686), branches 98.0% (1,787 of 1,824), 174 of 174 cover points, same run | 90% each, every point | `make coverage` |
| One-line RTL mutants | 105 rows: 90 killed, 7 proved equivalent, 3 waived (one over the limit, a known issue), 4 gone with their lines, 1 that no longer builds, same run | no survivor, at most two waived | `make mutants` |
| Proofs | 23 of 23 tasks pass on this release (same run). Unbounded: the splitter on its own, the scheduler's counts and dependency rows, its traffic stops and its hand-over of every maintenance op (the next op issued, once, whole and unchained, with nothing chained onto it), the buffers, the maintenance arbiter, the probe allowance (never below zero), the power handshake and the decoder. Bounded, with free maintenance ops (any request and fields in every cycle, completions from the modelled sequencer) between traffic pieces: the scheduler's ordering and nothing lost or duplicated to depth 24, the splitter inside the scheduler to depth 24, chaining order to depth 28, power-manager progress to depth 60, XIP and system port to depths 16 and 11 | proved at small size | `make formal` |
| Mixed random sweep, four devices, both ports, power cycles, commits, switches and a reset | the eight seeds of CI pass on this release. Seeds 1 to 52 passed on the previous release's RTL | every seed passes | `make test-mixed_random STRESS=1 SEED=N` |
| Probes after `pwr_req`, 24 scenarios a seed around probe due times, acquisitions and starvation | seeds 1 to 3 pass in CI on this release. Seeds 4 to 20 passed on an earlier release's RTL (latest probe CS# fall 7 cycles after `pwr_req` against a bound of 8) and were not run again | every seed passes | `make test-pwr_probe`, `pwr_probe_s2` to `_s20` (`_s4` and up with `STRESS=1`) |
| Protocol models | all three pass (the maintenance slot, with the commit's write gate, in 3,995,617 states), each of the 11 planted faults found, on this release | pass | `make model` |
| CI (lint, elab, test, coverage, formal, mutants in one job pool of 8) | every step passed in 3,740 s (62 minutes) in a clean clone with an empty `HOME`, on a machine shared with drift sweeps, layout and gate-level runs. The previous release's CI run took 3,416 s and the one before it 1,837 s (30.6 minutes) on an otherwise idle machine, so the target is missed, a known issue | half an hour | `.ci/run` |

The failing cases and missed targets are listed, with their reasons, in the known-issues list of
`doc/verification.rst`.

### Implementation on ASAP7 at 333 MHz (3.0 ns)

The read and write buffers are placed on the platform's 128 x 64 register-file macro, through the
RAM wrapper, with a simulation model of our own. `SYNTH_RAM=flops` builds them from flops instead.
The whole block is laid out as one block at the slow (WC) and fast (BC) corners, with 100 ps of
setup and 20 ps of hold uncertainty.

| Step | Result | Measured by |
|---|---|---|
| Synthesis of `els_psramc`, slow corner, 3.0 ns | 177,514 cells, 40,315 registers, 4 macros, 28,278 um2, worst setup slack +12.3 ps (a CS's active settings into the system port's write event count), no negative slack. Paths through the resume lead keep at least +571 ps | `make synth` |
| Layout of the whole block | die 239.9 x 239.9 um, 205,310 cells (29,818 um2) and 4 macros (1,124 um2), 54.7% utilization. Every net routed, no DRC violation. Setup +498.3 ps at WC (`apb_pstrb[0]` to the APB write-error flag) and +747.2 ps at BC (`apb_pwrite` to `apb_pslverr`), hold +36.9 ps at WC and +6.3 ps at BC (both in the predictor's metadata pipeline). 288 s of flow time on 4 cores, with other simulations sharing the machine | `make pnr` |
| Routed netlist against the RTL, whole block | equivalent, macros compared at their pins | `make pnr` (its last step) |
| Routed netlist from unknown values | leaves reset with every control output known and passes `top_smoke` | `make gls-reset`, `make gls-smoke` |

These runs were made on the RTL of this release (commit 02cbd75, whose RTL later commits leave
unchanged), as a new layout rather than an engineering change to the previous one, so the tree holds
no ECO script or patch. The layout script and its settings are in `syn/`.

## Using it

```
make lint      # Verilator -Wall and slang on both buffer builds (flops and register-file macro)
make test      # every unit and top-level cocotb test, summarized as "N passed, N failed"
make elab      # elaboration check: no latch, loop, undriven or multiply driven net
make formal    # every SymbiYosys proof task under formal/, in parallel
make mutants   # one-line RTL faults against the tests that should catch them
make coverage  # the same tests on Verilator with line, branch and cover-point counts
make model     # Murphi protocol models with rumur (outside CI)
make synth     # synthesis of the whole design (outside CI)
make pnr       # layout of the whole block and equivalence of the routed netlist (outside CI)
make gls       # the routed netlist from unknown values and under top_smoke (outside CI)
make ci        # what CI runs: lint, elab, test, coverage, formal and mutants in one job pool
```

`bash .ci/run` installs the Python packages of `dv/requirements.txt` into `build/venv` and runs
`make ci`. `make model`, `make synth`, `make pnr` and `make gls` stay outside CI. The tools that
run each step, and their versions, are listed in `tools/README.rst`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | design (`els_psramc.f`), checkers (`els_psramc_chk.f`), include files |
| `dv/` | models, harness, unit and top-level tests, mutant scripts, macro simulation model |
| `doc/` | specification (`interface.rst`), architecture, design review, verification plan, models, coding conventions |
| `model/` | Murphi models of the ordering rules and the maintenance slot |
| `syn/` | timing constraints, layout settings and report scripts |
| `sw/` | C register header |
| `tools/` | tool-specific make include and scripts |
