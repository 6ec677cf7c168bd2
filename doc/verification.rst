Verification plan
=================

We verify the block against the interface specification with one
transaction-level model of the controller and one PSRAM and PHY model, both in
Python and both written from the specification without reading the RTL. The
testbench is cocotb. The AXI ports are driven with cocotbext-axi and the APB
port with cocotbext-apb. Expected values always come from the models, never
from the design. Every test runs with a fixed seed, with the bound
SystemVerilog checkers compiled in, and with a cycle watchdog, so a hang
fails. A failed assertion fails the test.

Where the RTL and the models disagree, the specification decides which one is
fixed.

Models
------

* The transaction-level model keeps the memory contents of every device,
  applies the ordering rules of the specification (including the outcomes
  where the order is free), the splitting and chaining rules, the error
  responses and the register effects. A monitor on the ports feeds it, and it
  checks every R beat, every B and every device access.
* The PSRAM and PHY model sits on each ``phyN_`` interface with the two
  devices of the channel. It decodes the CA with the project's own layout,
  holds the device memory, configuration register and power state, and
  returns one word per emitted period after the receive delay. It flags a
  protocol violation at once: an access to a sleeping device or before its
  wake time, CS# low past ``CS_MAX``, CK with both CS# high, codes or
  ``ck_div`` changed while a CS# is low or a word is pending, and data driven
  outside the data phase. The drift tests also have it check the strobe of
  every read and write burst against the eye centre, and that no CS# falls
  before the word of the last pattern read has returned.

PHY model parameters
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value
   * - Tap size
     - 40 ps nominal, drawn per run within plus or minus 30% (28 to 52 ps),
       or fixed at 28, 40 or 52 ps in the corner runs
   * - Receive delay
     - drawn per run, 4 to 10 cycles
   * - Default eye
     - 80% of the beat time, insertion offset 16 taps plus 0.75 of the beat
       at clk/2, so strobe code 0 with deskew 16 is inside the eye at both
       CK ratios
   * - Strict eye (training and tracking tests)
     - 55% of the beat time, insertion offset -24 to -4 taps, per-DQ skew
       -12 to +12 taps, noisy edges
   * - Refresh collision
     - random per access in variable-latency mode, forced on the first
       access after a wake in the corner-case tests
   * - RWDS pauses
     - random pauses of whole periods mid-burst, and a silent-device fault
       that never toggles RWDS
   * - Drift
     - one tap every 5,000 cycles, plus steps that follow the sensor code

Tests
-----

Each test is a ``make test-NAME`` target. Unit tests drive one unit with its
neighbours modelled. Top-level tests run the whole block with both PHY models.

Unit tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Covers
   * - ``addr_dec_unit``
     - region lookups with overlapping and disabled regions, enqueue
       arbitration and fairness against a cycle model, holds and closes,
       prefetch drops, invalidation exactly in the chunk's enqueue cycle
   * - ``bufs_unit``
     - both buffers under random push, pop, reservation and release with
       gated clocks, reset under traffic and an access in the first cycle
       after reset
   * - ``chan_unit``
     - the whole channel (els_chan) from queue entries and write words to the
       PHY and back: latency at both CK ratios, variable latency with
       collisions, odd starts and lengths, chained bursts, device wrap and
       XIP fills, RWDS pauses, CS# limit cuts, a silent device at both
       ratios, register writes and wakes, the datapath clock gate, reset in
       mid-burst, cuts and timeouts with chained pieces behind them, random
       cuts and pauses
   * - ``chan_path_unit``
     - sequencer, read path and write path against the op bus with a PHY
       loopback: latency at both CK ratios, variable latency, odd edges,
       chaining, device wrap, RWDS pauses, cut and resume, a silent device
       with and without cuts, register writes and wakes, split address fields,
       partial words kept across cut pieces (DR-22, DR-24), pieces chained
       behind a cut or timeout (DR-23), late pauses and page ends (DR-21),
       the exact CS# limit (DR-29), odd starts (DR-31), PHY codes in reset
   * - ``regs_unit``
     - reset values, read-write bits and strobes, unmapped and reserved
       regions, sticky errors and interrupts, the commit sequence under
       traffic, commit refusals at their boundaries (DR-30, DR-32), a refused
       commit that sends nothing (DR-25), MNT refused on an enabled CS
       (DR-27), maintenance ops, the template table and its read ports in
       reset, the XIP flush on a region change (DR-26), reset during a commit,
       the software header against the RTL map, live codes, training status,
       stored sets and their write clash, the tracker, predictor and power
       registers, and a commit that wakes a CS or switches its ratio
   * - ``sched_unit``
     - odd joins, the DR-03 hazard, write promotion, write age and
       watermark, buffer-word caps, wrap chaining rules, wrap split at the
       limit, page splits, cuts and timeouts at clk/4, random cuts, chaining
       order after a linear-mode wrap (DR-20), an early write hand-off
       (DR-28), an enqueue in the cycle its blocker leaves, maintenance ops
       between bursts, a hold raised inside a chained burst, one CS blocked
       while the other runs, and mixed random traffic against a reference
       model
   * - ``sys_port_unit``
     - INCR and WRAP of every size and length, local errors, same-ID order
       across channels and local errors, eight outstanding each way, long
       unaligned bursts, ``pm_close`` with a write still owed data, a held
       write keeping buffer order (DR-19), one beat per cycle on R and W,
       reset in traffic, ``sp_idle`` against the model, random traffic
   * - ``xip_unit``
     - every burst type cold and warm, critical word first, prefetch depths,
       invalidation races, error words, four outstanding in AR order, the
       flush of every line by a commit that moves a region, a wrap that
       returns to its first line after the line went stale, illegal bursts,
       the victim choice under read-out, overlapping look-ahead fills, reset
       in traffic, ``xp_idle`` against the model, a depth-2 prefetch
   * - ``train_unit``
     - the channel with strict eyes: full training at 28, 40 and 52 ps, at
       clk/4, latency 16 and variable latency, both CS, every failure reason,
       wake verifies that pass, shift either way or retrain, ratio switches
       with drift, traffic and probes held during training, waits for wake,
       edges from the narrowest DQ, a clamped confirming sweep, ALIGN taken
       at step 3, failed retraining clearing VALID
   * - ``train_step1_unit``
     - taps per CK against adversarial eyes: a stray pass below the window,
       a next-beat edge missed by every DQ, and a pattern-read timeout that
       never reaches traffic
   * - ``trk_unit``
     - the tracker against a model of its rules: edge loops under drift and
       a steady drift, the probe period, grid and turns, starvation, withdrawn
       and stale probes, one strobe move per result, the eye error and
       retraining, predicted offsets, reference waits, firmware references,
       the drift term of a load
   * - ``pred_unit``
     - the predictor with tables from ``pred_table.py``: every code of three
       curves within 1 ULP of the reference and within the error allowance,
       bit-exact Horner steps with saturation, reset values, table access,
       arbitration, reset in a table load, the clock gate, the 16-cycle
       bound
   * - ``pred_rtl_unit``
     - the predictor against an integer model written from the
       specification: table read-back, all codes with random and segmented
       tables, merged requests, a disable in flight, the exact gate hold,
       sensor codes that never wait
   * - ``pwr_unit``
     - the power manager with modelled neighbours: wake on enable after
       reset, sleep and wake in both modes, both handshake crossings, verify
       failures, MNT wakes, an enable during a sleep, CS left in their reset
       state, parallel wakes, entry waiting for training, enable with
       verify, reset at each phase, random sequences

Top-level tests
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Covers
   * - ``top_smoke``
     - bring-up, then a system write, its read-back and an XIP fetch of
       the line on one device per channel
   * - ``top_dev_order``
     - every write reaches its device once and in order, every byte read
       back matches
   * - ``top_cs_limit``
     - long reads and writes under a small CS# limit, with and without RWDS
       pauses
   * - ``top_wrap_split``
     - wrap bursts split at the CS# limit resume in wrap order, linear-mode
       wraps stop at the container end
   * - ``top_page_split``
     - no burst crosses a page boundary
   * - ``top_rwds_pause``
     - RWDS pauses mid-burst, data correct and no error
   * - ``top_no_rwds``
     - a silent device gives SLVERR, ERR.TIMEOUT and ``irq``, nothing hangs,
       also at clk/4, latency 16 and a limit that cuts every piece
   * - ``top_merge``
     - contiguous writes merge and reads chain under one CS# assertion
   * - ``top_mnt``
     - device register writes, power-down, sleep and wake through MNT
   * - ``top_eye``
     - each CS's live strobe and deskew codes reach the PHY for its own
       bursts, with codes that put every DQ at its eye centre
   * - ``top_latency``
     - fixed latency at both ratios across 3 to 16, variable latency with
       a collision on the first access, commit with SEND
   * - ``traffic_ports``
     - both ports on each channel, same ID across channels, every error
       response, split pieces seen at the PHY
   * - ``traffic_xip``
     - critical word first, prefetch hits, invalidation races
   * - ``traffic_chain``
     - odd-byte joins, read-write-read (DR-03), wrap-mode joins, long and
       narrow bursts, W withheld until after a read (DR-16)
   * - ``traffic_reset``
     - reset in mid-traffic, firmware bring-up, access in the first cycle
       after reset
   * - ``traffic_random``
     - random traffic from both ports at fixed latency, with heavy
       backpressure, and at variable latency with pauses
   * - ``traffic_bw``
     - sequential 128-byte reads at fixed latency 6 and clk/2, measured
       against 80% of raw DQ bandwidth
   * - ``top_rules``
     - MNT refused on an enabled CS, commits refused for a zero timeout and a
       wake pulse over the limit, illegal bursts on both ports
   * - ``top_review``
     - the review cases DR-19, DR-20 and DR-28 seen from the ports
   * - ``top_reset``
     - reset values, reset in mid-burst and during sleep, words returned after
       reset dropped, the first burst after reset
   * - ``stress_ci``
     - seven random-traffic knob sets (latency, variable latency with pauses,
       clk/4, wrap mode with short pages, short CS# limits, heavy
       backpressure, random settings per CS) on three run seeds
   * - ``stress_xip_line``
     - an XIP wrap that visits its first line twice while a system write
       makes the line stale in between
   * - ``stress_narrow``, ``stress_prefetch``
     - wrap writes of 8 bytes or less, depth-2 prefetch at the end of a
       region
   * - ``train_time_28``, ``train_time_40``, ``train_time_52``
     - full training of one device per channel at clk/2 on strict eyes, at a
       fixed tap size, timed against the training budget
   * - ``train_modes``
     - clk/4 at both tap corners (DR-12), variable latency, skew at plus and
       minus 12 taps (DR-06), an eye low in the range, ``TRAIN.ALL``
   * - ``train_fail``
     - truncated windows at each end, a silent device, a deskew out of
       range, NOT_READY, with the live codes and sets left alone
   * - ``train_tset``
     - stored-set registers, ratio switches that train once and then only
       verify, firmware sets, DR-08, a switch whose retraining fails
   * - ``train_corner``
     - training with writes queued and an XIP burst running, reset in
       mid-training
   * - ``drift_fixed``, ``drift_variable``, ``drift_clk4``
     - drift unseen by the sensor plus sensor steps, with the strobe kept
       within 2 taps of the centre on every burst and probes under 2% of
       channel time
   * - ``drift_sensor``
     - drift that follows a temperature ramp, tracked by the predictor with
       a longer probe period
   * - ``drift_rules``
     - enabling the predictor or loading a table moves no trained strobe
       (DR-18), table access rules
   * - ``drift_trk_error``
     - an eye below ``MIN_EYE`` raises ``TRK_ERR``, automatic retraining only
       where enabled
   * - ``drift_starve``
     - probes take burst boundaries under saturating traffic and are counted
   * - ``drift_sleep``
     - a temperature step during deep power-down applied as one offset at
       wake
   * - ``drift_reset``
     - reset with a probe on the bus, then untracked firmware codes
   * - ``pwr_entry``
     - entry and exit under traffic, a partial write and a prefetching hit
       at the request (DR-05), hybrid sleep keeping and deep power-down
       losing data, both crossings, a running training
   * - ``pwr_wake``
     - one channel waking while the other carries traffic, a forced refresh
       collision on the first access after wake
   * - ``pwr_reset``
     - reset in deep power-down (DR-14), during entry, sleep and wake
   * - ``pwr_relock``
     - re-lock after deep power-down at 28, 40 and 52 ps and after hybrid
       sleep, against the 4,000-cycle target
   * - ``pwr_sparse``
     - sparse reads with tracker and predictor at their defaults, clock
       enables against the 95% target

Seed sweeps of the stress tests (``make test-stress_random STRESS=1
SEED=N`` and the like) are too long for CI. They were run on 34 seeds of
random traffic, 8 corner knobs, 9 XIP-heavy seeds, 7 firmware seeds and 4
reseeded traffic runs. Every failure came from one design fault, the XIP wrap
revisit case above: the return to the first line looked the line up again
after a system write had made it stale, refilled it and mixed old and new
bytes of one line. The XIP buffer now keeps the line held from the first
visit and rebinds it on the return (``xip_unit.wrap_revisit``,
``stress_xip_line``).

Cover points
~~~~~~~~~~~~

The checkers and the tests record these, and a run that misses one fails
the coverage target:

* a chained read and a chained write (``c_chain_read``, ``c_chain_write``),
  and a chain refused for each of its rules (odd join, dependency row, wrap
  command, split rule);
* a full channel queue (``c_full``), a skipped piece of a failed read
  (``c_skip``) and a maintenance op between bursts (``c_mt``);
* a promoted write, a write issued on age and one on the watermark;
* a piece ended by each split rule, including a wrap command split at the
  CS# limit and resumed;
* a refresh collision in variable mode, and on the first access after wake;
* a read cut at the CS# limit by RWDS pauses and resumed, and a cut with no
  byte followed by a timeout;
* an XIP line marked stale while allocated, while filling and while being
  read out, and a stale line read after invalidation (``c_stale_read``);
* a prefetch dropped by the decoder (``c_drop``), four XIP reads outstanding
  (``c_four_out``);
* eight system reads and eight writes outstanding, a same-ID hold across
  channels, a local error held behind same-ID traffic;
* a refused commit for each rule, a commit with SEND, MNT refused while busy;
* reset asserted with a burst on the PHY and with a commit pending.

The checkers of the training engine, arbiter, tracker, predictor, power
manager, stored sets and FIFO control add their own ``c_*`` points, for
example a withdrawn offer, a starved probe taken, a rate at its limit, a
disable with predictions in flight, both handshake crossings and a set write
clash.

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` runs the same cocotb tests on Verilator, built with line,
branch and cover-point counting and with the checkers compiled in. Each top
and file list is built once and shared by the tests that use it. Every run
starts from zero state, and random starts are covered by the simulator runs.
``COV_TESTS`` picks a subset.

``dv/coverage_report.py`` merges the runs and counts the shipped RTL only,
without the checkers. It fails unless:

* every run left a coverage file;
* line and branch coverage are each at least 90%;
* every cover point of the checkers was reached in some instance;
* every exclusion has a reason and still names a coverage point.

Exclusions go in ``dv/coverage_exclusions.txt``, one ``rtl/FILE:LINE`` and
the reason the line cannot be reached per line. The report lists every missed
line per file.

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Invariant
     - Checked by
   * - Every write reaches its device exactly once, in order
     - transaction-level model against the device model's write log in every
       top-level test, ``top_dev_order``, model ``sched_pipe``
   * - Every byte read back matches the model
     - transaction-level model on every R beat, models ``xip_order`` and
       ``sched_pipe``
   * - CS# low time never exceeds the programmed limit
     - PHY model on every burst, ``top_cs_limit``, ``top_wrap_split``
   * - A device is never accessed while asleep or before its wake time
     - device model, ``top_mnt``, ``traffic_reset``
   * - Codes and ``ck_div`` change only with both CS# high and no word
       pending
     - PHY model on every cycle
   * - Every handshake holds its payload until accepted
     - the ``*_hold`` and ``*_stable`` assertions of each checker
   * - Queue accounting, dependency rows and issue order
     - ``els_sched_table_chk`` (``a_free_count``, ``a_dep_older``,
       ``a_no_pending_dep``, ``a_read_order``, ``a_write_order``,
       ``a_container``), model ``sched_pipe``
   * - Split rules, reservations, chaining rules and traffic stops
     - ``els_sched_issue_chk`` (``a_buffer_words``, ``a_page``,
       ``a_cs_limit``, ``a_rsv_words``, ``a_chain_contiguous``,
       ``a_chain_wrap``, ``a_mt_between``, ``a_stop_no_new``),
       ``els_split_chk``
   * - One CS# low at a time, CK only with a CS# low, CS# limit and high
       time, codes quiet during a burst
     - ``els_seq_chk`` (``a_one_cs_low``, ``a_ck_needs_cs``, ``a_cs_max``,
       ``a_cs_hmin``, ``a_codes_quiet``) and the PHY model
   * - Read path pushes stay within the reservation, releases come with the
       completion
     - ``els_rdp_chk`` (``a_push_in_reservation``, ``a_release_with_cpl``)
   * - FIFOs never overflow or underflow, reservations never exceed the free
       space
     - ``els_wbuf_chk``, ``els_rbuf_chk`` (``a_push_not_full``,
       ``a_pop_not_empty``, ``a_rsv_fits``, ``a_free_sum``),
       ``els_fifo_ctrl_chk`` (``a_count_range``, ``a_count_split``,
       ``a_pointers``, ``a_head_fill``)
   * - An XIP line has one owner, a stale line is never hit
     - ``els_xip_buf_chk`` (``a_bind_not_stale``, ``a_fill_target``,
       ``a_free_unbound``), model ``xip_order``
   * - Invalidation happens exactly with the write chunk's enqueue
     - ``els_addr_dec_chk`` (``a_inv_with_write``, ``a_inv_enqueued``)
   * - Outstanding limits, R order and contiguity on both ports
     - ``els_sys_port_chk`` (``a_rd_max``, ``a_wr_max``, ``a_r_contiguous``),
       ``els_xip_port_chk`` (``a_out_max``, ``a_r_order``)
   * - APB protocol and wait states
     - ``els_regs_chk``
   * - ``xp_idle`` is low while the XIP side has any read or fill open
     - ``els_xip_chk`` (``a_idle_after_ar``, ``a_idle_no_read``,
       ``a_idle_no_fill_word``)
   * - One maintenance op at a time, in priority, never to a blocked CS,
       no probe during training
     - ``els_mnt_arb_chk`` (``a_one_grant``, ``a_tr_not_blocked``,
       ``a_dt_not_blocked``, ``a_no_probe_in_training``, ``a_offer_stable``,
       ``a_one_completion``)
   * - Training holds traffic, issues one read at a time and ends with
       exactly one outcome, loads only when nothing is in flight
     - ``els_train_chk`` (``a_reads_hold_traffic``, ``a_one_read``,
       ``a_done_or_fail``, ``a_done_reason``, ``a_no_load_in_flight``,
       ``a_invalidate_fails``)
   * - Probes only in a legal slot and on a tracked CS, one at a time, stale
       results dropped
     - ``els_trk_chk`` (``a_probe_slot``, ``a_probe_tracking``,
       ``a_one_probe``, ``a_stale_at_take``, ``a_err_pulse``)
   * - Live strobe moves at most one tap per update, edge loops and drift
       term follow their rules, probe grid kept
     - ``els_trk_cs_chk`` (``a_one_action``, ``a_strobe_one_tap``,
       ``a_result_single_move``, ``a_early_loop``, ``a_late_loop``,
       ``a_rate_limit``, ``a_load_drift``, ``a_grid_free_running``)
   * - Predictor latency, no lost or spurious answer, tables idle while
       enabled, clock gate on when needed
     - ``els_pred_chk`` (``a_latency``, ``a_sensor_latency``,
       ``a_no_spurious``, ``a_channel_served``, ``a_table_disabled``,
       ``a_gate_pipe``)
   * - Sleep handshake order, drain before entry, full wake time, verify
       after apply
     - ``els_pwr_chk`` (``a_ack_rise_requested``, ``a_entry_drained``,
       ``a_wake_time_full``, ``a_enter_blocked``, ``a_verify_after_apply``,
       ``a_ack_fall_awake``)
   * - A hardware set write lands whole and leaves the other sets alone
     - ``els_tset_chk`` (``a_hw_write``, ``a_untouched``)
   * - No deadlock in the queue, the matrices or the XIP lines
     - models ``sched_pipe`` and ``xip_order``, cycle watchdogs in every test

``make formal`` proves scheduler properties in SymbiYosys on a harness with a
fixed configuration, addresses below 256 and entries of at most 32 bytes.
Each property is also an assertion of ``els_sched_table_chk`` or
``els_sched_issue_chk`` in simulation.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Task
     - Properties
     - Result
   * - ``prove``
     - free entries plus allocated entries equal 8, idle means an empty
       queue, every dependency bit names a valid older entry
     - proved, unbounded (PDR)
   * - ``bmc``
     - no issue with a pending dependency, reads and writes in order,
       nothing lost or duplicated (every piece starts at the first byte not
       issued, never runs past its entry, never follows its completion),
       a chain only onto the last piece of the running entry
     - no failure to depth 24
   * - ``cover``
     - a chained read and write, a skip, a completed read, a read behind an
       overlapping write, a chain onto another entry
     - all reached by depth 25

Protocol models
---------------

``make model`` runs ``model/run.sh``, which compiles each Murphi model with
rumur, checks it, and then checks it again with each fault switch set, where
it must find the fault. It fails unless every model passes and every fault is
found. Each model finishes in well under five minutes.

``xip_order`` is a message model of the XIP line buffer, the decoder's
enqueue point and the channel queue: one line address, two line slots, two
XIP reads, two system writes in either order, prefetch and a four-entry
queue. Any message that a line does not expect in its state is an error. It
checks that an XIP read returns data at least as new as every write whose B
came before its AR, that a live line holds what the device holds, that each
slot has exactly one owner and owes at most one fill, that every write
reaches the device once, and that every read and write completes (deadlock
and liveness). It explores about 266,000 states in under 10 s. It leaves out
the system read path, line fill errors and more than one address, since lines
of other addresses never meet. Because one address makes every queued entry
overlap, its queue runs in order. Reordering is covered by ``sched_pipe``.

``sched_pipe`` is a cycle-level model of one channel's queue with the age and
dependency matrices, read priority, write age and watermark, promotion,
chaining with its dependency rule, the CS# limit in words, the sequencer's
data periods and the read return delay. It checks that every read returns the
youngest older overlapping write, that writes land in request order, that
reads complete in queue order, that the matrices stay exact, and that the
queue always drains. It uses a three-entry queue, four device words, entries
of one or two words, a limit of three words per burst and four requests per
run, and explores about 490,000 states in about 20 s. A four-entry queue with
five requests per run was explored once by hand: about 8.1 million states in
216 s with no safety or deadlock error, but its liveness check would take
about half an hour, so ``make model`` keeps the smaller size. The model leaves
out the
maintenance slot, read-buffer reservation, page and wrap splits, CS# limit
cuts from RWDS pauses, timeouts, odd bytes (DR-02 is covered by tests) and a
second CS.

Counterexamples as test cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Model run
     - Case
     - Test
   * - ``xip_order`` with early invalidation
     - AW accepted (lines invalidated here), a prefetch allocates the line
       and its fill is queued and read ahead of the write chunk, the chunk
       enters the queue, B returns, an XIP read accepted after B hits the
       prefetched line and gets old data. The same with a demand miss in
       place of the prefetch
     - ``xip_unit.invalidation_races``,
       ``traffic_xip.invalidation_races``
   * - ``sched_pipe`` with chaining that ignores the row
     - R1 (words 0 to 1) runs, W2 (words 1 to 2) and R3 (word 2) are queued,
       R3 is chained onto R1 and reads word 2 before W2
     - ``sched_unit.hazard_chain_blocked``,
       ``traffic_chain.read_write_read``
   * - ``sched_pipe`` with rows built against leaving entries
     - W (word 2) is handed to the sequencer in the cycle R (words 1 to 2)
       is enqueued and R keeps W's bit (the row check fails here). With the
       check off, a younger read takes W's slot and R waits for it forever
     - ``sched_unit.enqueue_as_blocker_leaves``

Mutants
-------

``dv/mutants/draw.py`` draws one-line faults into ``dv/mutants/mutants.tsv``.
The design files are grouped into 16 functional units (the clock gate, the
RAM model and the top-level wiring are left out). Lines are picked with
``shuf`` from a random source made from a fixed seed, and each line's fault
is picked the same way from the operators that apply to it: invert a
condition, swap ``==`` and ``!=``, ``<`` and ``<=`` (or ``>`` and ``>=``),
``&`` and ``|`` (or ``&&`` and ``||``), turn ``+1`` into ``-1`` or back, drop
a term of an OR, flip a reset value, and give a case item the label of
another.

An operator acts only on the expression of an assignment or on an ``if``
condition. It never changes a declared name, a range or width, a bit or part
select, a replication count or a cast width. Comments, includes, port lists,
declarations without an assignment and the reset condition itself are never
picked. A reset value is flipped only in a unit that has no other mutable
line, because most registers are loaded before they are read and such a
fault then changes nothing (six of the first ten reset flips ended
equivalent or waived).

Every fault is control or data logic. Data logic computes a payload, an
address, a count or a code, and control logic decides a state, a handshake
or a condition. An inverted condition, a swapped case label and any change
inside an ``if`` or ``?:`` condition are control. Otherwise the assigned
signal decides: a one-bit result is control, and a wide one is data when its
name marks an address, pointer, count, length, position, payload or code.
Flag vectors such as ready or valid bits stay control. Within a unit the
rows alternate between the two classes, starting with control.

A row holds the unit, the file and line, the class, the operator, the old
and new text, the test that should catch it, the status and a note. Rows
leave the table only when the mutated design does not build or the line is
gone, and a later draw only adds rows. When a line moves, its row follows
the same text to the new file and line and keeps its status. ``run.py`` does
this before every run (``draw.py --follow`` does it alone), and the note
records the old place.

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Rows
     - Command
     - Draw
   * - M01 to M30
     - ``draw.py --seed 1``
     - two rows per unit under the first rule, which also changed widths
       in declarations and counted every line naming a count or a pointer
       as control
   * - M31 to M42
     - ``draw.py --seed 2 --logic data --per-unit 1``
     - one data row for each unit that had none, counting neither reset
       flips nor rows the corrected rule would not draw. ``chan``, ``rbuf``,
       ``wbuf`` and ``tmpl`` have no data line that an operator changes
   * - M43 to M50
     - ``draw.py --seed 3 --per-unit 1 --logic data``, then ``--logic
       control``, for the units ``train``, ``trk``, ``pred`` and ``pwr``
     - one data row and one control row for each unit added in this
       landing, drawn once its own tests passed

The class column of the first 30 rows was set again by the corrected rule,
and the note of each changed row says so. M04, M11, M21, M25 and M29 (reset
values of pointers, a CS index, a length and a position) became data, and
M24 (a one-bit response check) became control. With M43 to M50 the table
holds 23 data rows and 27 control rows. M06, M28 and M30 widen a declaration or a
part-select, which the corrected draw never does. Their status stands, and
their notes say that the draw would not make them.

The split of the scheduler and the shared buffer control moved six rows.
M06, M27 and M28 followed their unchanged text. M05, M11 and M12 went into
``els_fifo_ctrl`` with their ``rb_`` and ``wb_`` names changed to ``fc_``,
so they were moved by hand, noted, and run again there (all still killed).

``dv/mutants/run.py`` first runs each named test on an unmutated copy of the
tree, then applies each row to its own copy in the build folder, checks that
it elaborates, runs its test and records the status:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Status
     - Meaning
   * - killed
     - the test failed, a testbench watchdog time-out included
   * - survived
     - the test passed. The row needs a new test, or a proof of
       equivalence where no test can tell the difference
   * - nobuild
     - the mutated design does not elaborate. Not a kill, and the row may
       leave the table
   * - gone
     - the line no longer holds the old text and the text is found nowhere
       else. The row may leave the table
   * - error, timeout
     - the simulation ended without results, or ran past the script's wall
       clock limit. Not a kill
   * - nobaseline
     - the test fails on the unmutated tree, so the row cannot be judged
   * - equivalent
     - proved to behave as the original. ``dv/mutants/equiv.py`` uses eqy
       where the change is combinational, and otherwise an output miter: both
       copies are reset together, fed the same inputs, and every output (a
       payload only while its valid is high) is proved equal in every cycle
       by SymbiYosys with PDR, unbounded
   * - waived
     - neither killed nor proved, kept with its reason below. At most two
       rows of the table may be waived

``make mutants`` runs every row that is neither equivalent nor waived
against its test, with as many jobs as there are cores, and fails on a
survivor.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Rows
   * - gone (1)
     - M14, whose line left ``els_chan`` when the channel's maintenance
       adapter was replaced by ``els_mnt_arb``. Killed until then
   * - killed (40)
     - M01 to M05, M07 to M13, M15 to M18, M20, M23, M24, M27, M31 to M50.
       M50 was killed only after the tracker's testbench checked that at
       most one reference request per CS is in flight; before that its
       fault made the testbench run without end, a wall-clock time-out M10 was
       killed only after a test of the template read ports in reset was
       added, M13 only after the channel checker's clock-gate assertions
       were added, and M41 only after ``xip_unit.prefetch_two_ahead`` was
       added (a second prefetch step went back to the demand line and no
       test counted the lines of a depth-2 prefetch)
   * - equivalent, eqy (3)
     - M06, M28 and M30 widen a wire or a part-select whose value is
       truncated where it is used
   * - equivalent, output miter (4)
     - M22, M25, M26 and M29 change only the reset value of a register that
       is loaded before it is used. M22, M25 and M26 were proved again on
       the files of this landing
   * - waived (2)
     - M21 changes the reset value of the commit's CS index, which every
       commit loads before it acts. Proved equivalent on the earlier RTL, it
       is no longer so under the output miter of this landing, because the
       CS field of the ratio-switch request now leaves the block and shows
       the reset value while no switch is requested, which no user of that
       field reads.
       M19 changes the reset value of the write path's wrap-size register.
       The register is loaded with every op before the first data period,
       so the value never reaches a pin in legal use. The miter finds a
       difference only when the sequencer takes write data with no op
       loaded, which ``els_wrp_chk`` forbids

What was run
------------

* ``make test``: every unit, top-level and stress test at seed 1, 323 cases
  passed and 0 failed outside the three known failures.
  The failing cases are listed below and in ``dv/known_failures.txt``.
* ``make formal``: the three scheduler tasks above, in 6.5 minutes.
* ``make mutants``: M43 to M50 were run when they were drawn, and the whole
  table runs in CI. M21, M22, M25 and M26 followed their lines into files
  that changed in this landing, so their tests and miter proofs were run
  again: all four survive their tests, M22, M25 and M26 are proved again,
  and M21 is waived with the reason above.
* ``make synth`` on the final RTL: 256,686 cells, 38,916 um2, worst slack
  +28.5 ps on an APB input path and +314.7 ps register to register. A run
  on the RTL an hour earlier missed by 114 ps on the input path from
  ``xip_rready`` to the XIP line state, so that path has little margin.
* ``make lint`` and ``make elab`` pass. The elaboration check prints SV-258
  warnings for registers whose blocks take the synchronized reset release
  and for blocks on gated clocks. Both are intended structures.
* ``make coverage`` was run once on the RTL of this landing, not in CI (see
  below). ``make model``, ``make pnr`` and ``make pnr-units`` were not run
  on this RTL.

Known issues
------------

Each line is an open item of this landing and its reason. A test that fails
stays in the suite and is listed here and in ``dv/known_failures.txt``.

* ``drift_sensor.drift_seen_by_sensor``: with the drift followed by the
  predictor and probes four times rarer, two devices per channel, the strobe
  reaches 2.75 taps from the eye centre (target 2). With so few probes the
  training's own error of up to 1.5 taps is corrected slowly.
* ``drift_clk4.drift_quarter_clock``: at clk/4 with two devices per channel
  the strobe reaches 6.6 taps from the centre and probes take 2.7% to 3.8% of
  channel time. Only the one-device clk/2 case must meet 2% (DR-10), but the
  strobe misses too, because each edge is probed half as often against a
  beat twice as long in taps.
* ``pwr_sparse.sparse_reads``: with two tracked devices per channel at the
  default probe period of 2,400 cycles, the channel clock enables are low
  94.3% and 94.6% of the time (target 95%). Probes of two devices keep each
  channel's gate open about 5.5% of the time.
* The input path from ``xip_rready`` to the XIP line state, through the
  release of a line's last reader, missed 333 MHz by 114 ps in one synthesis
  run of this landing and met in the final one. It should be registered.
* Coverage is not in CI. Under Verilator, bound assertions fire in runs that
  pass on the simulator (``els_tset_chk.a_hw_write`` at the top level,
  ``els_trk_cs_chk.a_strobe_one_tap`` and ``els_tset_chk.a_untouched`` in
  the unit tests). Whether the design or Verilator's sampling of these
  assertions is at fault is not settled, so no coverage figure is claimed
  and the 90% target is not yet shown.
* The drift targets pass at seed 1 with little margin: other seeds of
  ``drift_fixed`` and ``drift_variable`` put a few bursts up to 3.1 taps
  off centre.
* DR-43 and DR-51 are rules of the specification with no test.
* Every wake verify in ``pwr_relock`` used all 9 of its reads, also where
  the predicted offset had been applied exactly, so the edge search seems to
  run on every verify. It stays within the budget of 9 reads.
* ``make model`` was not run again, so the Murphi models do not cover the
  maintenance slot shared by training, probes and sleep entry.
* Per-channel sleep is not offered: ``pwr_req`` puts every enabled device to
  sleep.
* The bounded scheduler property for chaining order (DR-20) holds to depth
  24, but the case needs depth 25 or more, which was too slow to run. The
  unit test and the checker assertion cover it in simulation.
* Two-state random start: a register whose reset net already starts low is
  reset only at the first clock edge, so the system port checker does not
  judge that first edge.
* XIP reads accepted between the APB write to ``COMMIT`` and the commit's
  apply still decode with the old map, so firmware changes a region only with
  no traffic to it outstanding, as the specification says.
