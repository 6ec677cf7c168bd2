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
  outside the data phase.

PHY model parameters
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Parameter
     - Value
   * - Tap size
     - 40 ps nominal, drawn per run within plus or minus 30% (28 to 52 ps)
   * - Receive delay
     - drawn per run, 4 to 10 cycles
   * - Default eye
     - 80% of the beat time, insertion offset 16 taps plus 0.75 of the beat
       at clk/2, so strobe code 0 with deskew 16 is inside the eye at both
       CK ratios
   * - Strict eye (training tests)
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
       reset, the XIP flush on a region change (DR-26), reset during a commit
   * - ``sched_unit``
     - odd joins, the DR-03 hazard, write promotion, write age and
       watermark, buffer-word caps, wrap chaining rules, wrap split at the
       limit, page splits, cuts and timeouts at clk/4, random cuts, chaining
       order after a linear-mode wrap (DR-20), an early write hand-off
       (DR-28), an enqueue in the cycle its blocker leaves, and mixed random
       traffic against a reference model
   * - ``sys_port_unit``
     - INCR and WRAP of every size and length, local errors, same-ID order
       across channels and local errors, eight outstanding each way, long
       unaligned bursts, ``pm_close`` with a write still owed data, a held
       write keeping buffer order (DR-19), random traffic
   * - ``xip_unit``
     - every burst type cold and warm, critical word first, prefetch depths,
       invalidation races, error words, four outstanding in AR order, the
       flush of every line by a commit that moves a region, a wrap that
       returns to its first line after the line went stale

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
   * - Queue order, dependency rows, split rules and chaining rules
     - ``els_sched_chk`` (``a_read_order``, ``a_write_order``,
       ``a_dep_older``, ``a_buffer_words``, ``a_page``, ``a_cs_limit``,
       ``a_chain_contiguous``, ``a_chain_wrap``), ``els_split_chk``,
       model ``sched_pipe``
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
       ``a_pop_not_empty``, ``a_rsv_fits``, ``a_free_sum``)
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
   * - No deadlock in the queue, the matrices or the XIP lines
     - models ``sched_pipe`` and ``xip_order``, cycle watchdogs in every test

``make formal`` proves scheduler properties in SymbiYosys on a harness with a
fixed configuration, addresses below 256 and entries of at most 32 bytes.
Each property is also an assertion of ``els_sched_chk`` in simulation.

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
The design files are grouped into 15 functional units (the clock gate, the
RAM model and the top-level wiring are left out), and each unit gets two rows,
the first on a control line. Lines are picked with ``shuf`` from a random
source made from a fixed seed, and each line's fault is picked the same way
from the operators that apply to it: invert a condition, swap ``==`` and
``!=``, ``<`` and ``<=`` (or ``>`` and ``>=``), ``&`` and ``|`` (or ``&&`` and
``||``), turn ``+1`` into ``-1`` or back, drop a term of an OR, flip a reset
value, and give a case item the label of another. Comments, blank lines,
declarations, includes, port lists and the reset condition itself are never
picked. A row holds the unit, the file and line, control or data, the
operator, the old and new text, the test that should catch it, and the
status. A later draw only adds rows, up to the number per unit.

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
     - the test passed. The row needs a new test or a proof of equivalence
   * - nobuild
     - the mutated design does not elaborate. Not a kill, and the row may
       leave the table
   * - gone
     - the line no longer holds the old text. The row may leave the table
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
     - neither killed nor proved, kept with its reason below

The table was drawn unit by unit as each unit's own tests first passed, and
committed before each run. ``make mutants`` runs every row that is neither
equivalent nor waived against its test, with as many jobs as there are
cores, and fails on a survivor.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Rows
   * - killed (21)
     - M01 to M05, M07 to M18, M20, M23, M24, M27. M10 was killed only after
       a test of the template read ports in reset was added, and M13 only
       after the channel checker's clock-gate assertions were added
   * - equivalent, eqy (3)
     - M06, M28 and M30 widen a wire or a part-select whose value is
       truncated where it is used
   * - equivalent, output miter (5)
     - M21, M22, M25, M26 and M29 change only the reset value of a register
       that is loaded before it is used
   * - waived (1)
     - M19 changes the reset value of the write path's wrap-size register.
       The register is loaded with every op before the first data period,
       so the value never reaches a pin in legal use. The miter finds a
       difference only when the sequencer takes write data with no op
       loaded, which ``els_wrp_chk`` forbids

What was run
------------

* ``make model``: both models pass, and every fault switch is found.
* ``make formal``: the three scheduler tasks above.
* ``make mutants``: all 30 rows, with the outcome above.
* ``make test``: every unit, top-level and stress test at seed 1. The
  failing cases are listed below and in ``dv/known_failures.txt``.
* ``make lint`` and ``make elab`` pass. The elaboration check prints SV-258
  warnings for registers whose blocks take the synchronized reset release
  and for blocks on the gated datapath clock. Both are intended structures.
* Line and branch coverage has not been run in this landing.

Known issues
------------

Each line is an open item of this landing and its reason. A test that fails
stays in the suite and is listed here and in ``dv/known_failures.txt``.

* Training engine not built: the codes are written directly through
  ``STROBE`` and ``DESKEW``, so DR-06, DR-08 and DR-12 are not yet run, and
  the training time target is not measured.
* Drift tracker not built: no probes run, so DR-10, DR-11, DR-17's probe
  case and DR-33 are not yet run, and the drift target is not measured.
* Drift predictor not built: ``temp_code`` is ignored and DR-18 is not yet
  run.
* Power manager not built: ``pwr_req`` is ignored and ``pwr_ack`` stays low,
  enabling a CS does not send the wake pulse (firmware does it through MNT on
  the disabled CS), so DR-05's sleep case, DR-13, DR-14's automatic wake and
  the re-lock and sparse-load targets are not yet run. The channel's
  datapath clock gate follows the channel's own activity.
* Stored training sets and CK-ratio switching with set reload are not built:
  a ratio change is a plain commit.
* The bounded scheduler property for chaining order (DR-20) holds to depth
  24, but the case needs depth 25 or more, which was too slow to run. The
  unit test and the checker assertion cover it in simulation.
* Two-state random start: a register whose reset net already starts low is
  reset only at the first clock edge, so the system port checker does not
  judge that first edge.
* XIP reads accepted between the APB write to ``COMMIT`` and the commit's
  apply still decode with the old map, so firmware changes a region only with
  no traffic to it outstanding, as the specification says.
* Line and branch coverage with Verilator is not set up yet.
