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
* A timeline of the live codes of every CS is kept from the APB writes of
  ``STROBE``, ``DESKEW_LO`` and ``DESKEW_HI``, each taken at the edge that
  completes its access, and from the set loads a test enters. It gives the
  codes a burst must carry, those its CS holds in the cycle before CS# falls.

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
     - random pauses of whole periods mid-burst, pauses placed at the same
       beat of every read burst, and a silent-device fault that never
       toggles RWDS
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
       prefetch drops, invalidation exactly in the chunk's enqueue cycle,
       reads and fills refused at enqueue for a CS without ``EN`` or
       ``VALID``, the hold of new write chunks, and a failed checker
       assertion failing the test
   * - ``addr_dec_reset``
     - reset with requests pending on every source, then all three sources
       presented in the first cycle after it
   * - ``bufs_unit``
     - both buffers under random push, pop, reservation and release with
       gated clocks, reset under traffic, an access in the first cycle
       after reset, and both buffers filled to 128 words and popped while
       full
   * - ``chan_unit``
     - the whole channel (els_chan) from queue entries and write words to the
       PHY and back: latency at both CK ratios, variable latency with
       collisions, odd starts and lengths, chained bursts, device wrap and
       XIP fills, RWDS pauses, CS# limit cuts, a silent device at both
       ratios, register writes and wakes, the datapath clock gate, reset in
       mid-burst, a word of a cut burst returned after reset with the gate
       closed, cuts and timeouts with chained pieces behind them, random
       cuts and pauses, the codes of each burst under firmware code writes,
       and firmware writes and stored-set loads 0 to 4 cycles before a
       waiting burst's CS# falls
   * - ``chan_path_unit``
     - sequencer, read path and write path against the op bus with a PHY
       loopback: latency at both CK ratios, variable latency, odd edges,
       chaining, device wrap, RWDS pauses, cut and resume, a silent device
       with and without cuts, register writes and wakes, split address fields,
       partial words kept across cut pieces (DR-22, DR-24), pieces chained
       behind a cut or timeout (DR-23), late pauses and page ends (DR-21),
       reads ending at a page end from a device that pauses 1 to 16 beats
       after the first beat of every burst, at both ratios and in both
       latency modes, with resumes that hold CK and read one beat into the
       next page (DR-78), resumes that start at their lead (DR-81): the
       customer's case, clk/4, variable latency, an odd first missing byte,
       the edges of the lead rule, lead bytes kept out of the read buffer and
       XIP lines and out of the timeout count, a lead the CS# limit cannot
       carry, and the exact limit a lead resume needs, the exact CS# limit (DR-29), odd starts (DR-31), PHY codes in reset,
       per-DQ match counts of pattern reads, held at 15 and without the
       skipped byte of a shifted compare, the CS# high time after bursts of
       two CS with different ``HMIN``
   * - ``common_unit``
     - the reset synchronizer: assertion with no clock edge, release on
       exactly the second clock edge after ``rst_n`` rises, also after a
       reset held over one, two and six edges
   * - ``regs_unit``
     - reset values, read-write bits and strobes, unmapped and reserved
       regions, sticky errors and interrupts, the commit sequence under
       traffic, commit refusals at their boundaries (DR-30, DR-32), a refused
       commit that sends nothing (DR-25), MNT refused on an enabled CS
       (DR-27), maintenance ops, the template table and its read ports in
       reset, the XIP flush on a region change (DR-26), reset during a commit,
       the software header against the RTL map, live codes, training status,
       stored sets and their write clash, the tracker, predictor and power
       registers, ``TRK_LIMIT`` of every CS (reset value, unused bits reading
       0, byte strobes, each CS's word and tracker ports apart from the
       others' and the header's names and reset value), a commit that wakes
       a CS or switches its ratio, a commit that holds its channel only once
       the write chunks whose data had started are queued, a
       commit met by a sleep request while it drains or after its drain, and
       requests that meet in one cycle (an ``ERR`` clear against every set
       source, ``TRAIN.START`` at a training's end, while one runs and in a
       sleep cycle that a training end meets, and
       ``COMMIT.CS`` while its commit is pending and at its end)
   * - ``sched_unit``
     - odd joins, the DR-03 hazard, write promotion, write age and
       watermark, buffer-word caps, wrap chaining rules, wrap split at the
       limit, page splits, cuts and timeouts at clk/4, random cuts, chaining
       order after a linear-mode wrap (DR-20), an early write hand-off
       (DR-28), an enqueue in the cycle its blocker leaves, maintenance ops
       between bursts, a hold raised inside a chained burst, an op offered
       before a hold and taken during it, one CS blocked while the other
       runs, and mixed random traffic against a reference
       model
   * - ``sys_port_unit``
     - INCR and WRAP of every size and length, local errors, same-ID order
       across channels and local errors, eight outstanding each way, long
       unaligned bursts, ``pm_close`` with a write still owed data, a held
       write keeping buffer order (DR-19), one beat per cycle on R and W,
       reset in traffic, ``sp_idle`` against the model, random traffic,
       reads and write chunks refused for a CS that lost ``VALID`` under a
       commit hold, and chunks whose data started before a commit (all or
       part of it buffered) queued before the hold while a chunk not yet
       started waits and is refused
   * - ``xip_unit``
     - every burst type cold and warm, critical word first, prefetch depths,
       invalidation races, error words, four outstanding in AR order, the
       flush of every line by a commit that moves a region, a wrap that
       returns to its first line after the line went stale, illegal bursts,
       the victim choice under read-out, overlapping look-ahead fills, reset
       in traffic, ``xp_idle`` against the model, a depth-2 prefetch, fills
       refused at enqueue
   * - ``train_unit``
     - the channel with strict eyes: full training at 28, 40 and 52 ps, at
       clk/4, latency 16 and variable latency, both CS, every failure reason,
       wake verifies checked against a model of the verify rules fed with
       the words the PHY returned (a pass, an eye moved either way and
       followed over several rounds, four unsettled rounds that retrain, a
       wake after an exactly predicted move that settles in one round, a
       loaded set whose measured eye is below 8 taps, a probe cut at the CS#
       limit, the same moves after a switch that measured a set without
       references), ratio switches
       with drift, traffic and probes held during training, waits for wake,
       the window step against a model of its zones, counts, edges, centre,
       fraction, width and references, window zones past either end of the
       tap range, a window step without a common window, a clamped
       confirming sweep, ALIGN taken
       at step 3, failed retraining clearing VALID (also when the
       retraining after a failed wake verify fails its window step), a probe
       that waited for its allowance held while a training runs, a power
       manager op granted ahead of a waiting probe, codes written while W is
       0 left unmeasured, a measurement queued behind a training that reads
       busy, starts for a CS whose training is queued or runs, a start as a
       sleep cycle closes the channel, a firmware code write in the cycle of
       a training's load or a switch's set load, a measurement taken in the
       cycle of a second firmware write, which places its zones from that
       write and waits 8 cycles before its decision, and a measurement
       dropped by a second write of the codes while it runs
   * - ``train_step1_unit``
     - taps per CK against adversarial eyes: a stray pass below the window,
       a next-beat edge missed by DQ0, windows across the middle of the tap
       range at 28 ps and a retraining there after a failed verify, and a
       pattern-read timeout that never reaches traffic
   * - ``train_slot_unit``
     - a power manager op granted while a probe is eligible, with the probe's
       allowance filled while an ``MNT`` op holds the slot
   * - ``trk_unit``
     - the tracker against a model of its rules: the full-precision pending
       offset and the strobe's moves, loads with fraction, width and the
       references a training measures, no due probes for a CS loaded
       without references while the other CS is probed, the acquisition
       period, window and rate update, a known rate learned in one window,
       persistent and single large readings, the run on the mean of both
       sides (sides half a tap apart, only one side over THRESH, no error
       of the other side since the load), V cleared by a persistent error
       against its sign and kept by one with it, sensor steps with no drift
       held to the reading-noise budget, the estimate's parts and their
       saturation, wake and verify applies, applies held at codes 0 and
       255 by a verify move or a pending offset, the sleep cap (the carry of a
       rate of one tap per 1,024 cycles stopped at caps of 2 and 3 taps in
       each block, a cap of 0, a block shorter than its cap), the probe
       period, grid, starvation at ACQ_STARVE while acquiring and at STARVE
       otherwise, withdrawal, predicted offsets, the drift term, and a
       firmware code write lost to a load or verify move in the same cycle
   * - ``trk_probe_unit``
     - the probe ladder and reading against their rules, with every rung
       left out in turn
   * - ``trk_acq_unit``
     - the per-CS tracker alone against a model of the acquisition: the
       window learning a rate, a window opened at the start, persistent
       errors, the run value on the mean of both sides (a late reading under
       THRESH that starts an acquisition, the mean deciding when one side
       alone is over THRESH, a side without an error since the load, the
       other side's error kept through a verify move, a mean of exactly
       THRESH on either sign and its rounding), V cleared by a
       persistent error against its sign and kept by one with it, moves
       following the rounding, a tap passed from the pending offset to F, a
       firmware write in an acquisition, a window that ends while the CS is
       asleep or while a reading is worked in, a lowered RUN, a verify move
       during a reading, V and W held at the bottom of their ranges, and W
       held at 255 taps
   * - ``chan_allow_unit``
     - the probe allowance in a channel with the PHY model: gain and cap,
       each probe's charge of its full channel time, no probe below its
       bound, no probe at a share of 0, no bunching after the cap, and a cap
       that falls with the configuration. A CS1 probe (clk/2, HMIN 4) taken
       just after a CS0 write burst (clk/4, HMIN 15), with ``pm_close``
       rising in the next cycle, must wait out HMIN 15 of CS0 and fall within
       ``6 + 15`` cycles of the edge that ``pm_close`` follows by two
       (DR-80)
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
   * - ``traffic_ratio_fail``
     - an XIP read held by ``xip_rready``, a system read held behind its ID
       and a system write waiting for its data, each accepted before a
       switch to clk/4 whose training fails with NO_WINDOW: every beat is
       OKAY with its data or SLVERR, and no traffic burst of the CS runs at
       clk/4
   * - ``top_rules``
     - MNT refused on an enabled CS, commits refused for a zero timeout and a
       wake pulse over the limit, illegal bursts on both ports
   * - ``top_review``
     - the review cases DR-19, DR-20 and DR-28 seen from the ports
   * - ``top_reset``
     - reset values, reset in mid-burst and during sleep, words returned after
       reset dropped, the first burst after reset
   * - ``top_trk_limit``
     - ``TRK_LIMIT`` of every CS through the APB port: reset value, fields
       and unlisted bits, byte lanes, no effect on another CS or on the
       words beside it, and the reset value of ``TRK_ACQ``
   * - ``top_read_resume``
     - every byte of a read whose pieces share a buffer word, with pattern
       reads between the pieces: a training of the other CS, probes of the
       CS itself and of the other CS, 2 KB reads at ``CS_MAX`` 333, XIP
       fills and linear-mode wraps cut by RWDS pauses at ``CS_MAX`` 70
   * - ``top_rwds_short_pause``
     - reads whose every burst pauses RWDS for up to 10 beats at
       ``TIMEOUT`` 12, wraps from the second half of their container and
       INCR reads anywhere in a page and ending at a page end, all OKAY with
       their data and no ``ERR.TIMEOUT``
   * - ``top_page_end_pause``
     - reads that end at a page end or 1 to 3 bytes before one on a device
       that pauses RWDS for 1 to 16 beats after the first data beat of every
       read burst, at ``PAGE_LG`` 9 and ``TIMEOUT`` 12: the customer's read of
       the last 8 bytes of a page, system reads of 8 to 64 bytes in every
       beat size and XIP fills at clk/2, clk/4 and variable latency, each at
       the reset CS# limit and a short one. Every read is OKAY with its data
       and ``ERR.TIMEOUT`` stays 0. CK stops with CS# low only in whole held
       periods of a resume burst whose periods reach the page end, within
       the stated bound after its last word in flight, only such a burst
       reads one beat past its page end, and every resume starts where
       Resume start gives. Pauses of 25 to 40 beats and a device that never
       drives RWDS end in SLVERR and ``ERR.TIMEOUT``, also where only the
       resumes meet them and at a CS# limit of 80 cycles, and so does a read
       whose lead bytes fall between two pauses that reach ``TIMEOUT`` words
       together (``top_page_end_lead_count``).
       ``top_page_end_short_customer`` is the customer's 24-byte read at
       ``CS_MAX`` 66 with an 18-beat pause. ``top_page_end_short_sweep``
       runs 240 reads ending at a page end at ``D`` 12 to 20, clk/2 and clk/4,
       with pauses of 2 to 22 beats after 1 to 6 data beats. A reference
       model (``dv/model/page_end_ref.py``) marks the reads the specification
       promises to complete, which must end OKAY, and every other read must
       end OKAY or in a timeout, never with wrong data
   * - ``top_burst_codes``
     - every burst carries the strobe and deskew codes that ``STROBE`` shows
       when its CS# falls, with firmware writing ``STROBE`` under
       back-to-back traffic and with tracker moves after sensor steps
   * - ``top_live_code_writes``
     - firmware writes of ``STROBE``, ``DESKEW_LO`` and ``DESKEW_HI`` of all
       four CS under back-to-back reads and writes, at clk/2 and clk/4, timed
       so that CS# falls 0 to 6 cycles after the write's access cycle, and
       ratio switches onto a set restored by firmware and back onto the set
       written back, with writes held by the commit. Every burst carries the
       codes its CS held in the cycle before CS# fell, kept from the APB side
       alone, and none changes them while CS# is low. Wake pulses of
       enabling commits and of ``MNT`` wakes after new firmware codes keep
       the codes of the channel's last burst
   * - ``top_cs_high_time``
     - both CS# stay high for the ``HMIN`` of the CS that ended the burst,
       with two CS of one channel taking turns
   * - ``top_mixed_hmin``, ``top_mixed_hmin_macro``
     - two trained CS per channel at unequal ratio and ``HMIN`` (clk/4 with
       15 and clk/2 with 4, the other way round on channel 1), probing under
       random traffic. ``pwr_req`` rises 1 to 10 cycles after a write of the
       ``HMIN`` 15 CS at which a probe of the other CS is due. Both CS# stay
       high for the ``HMIN`` of the CS that ended every burst, no probe falls
       later after the request than the Entry bound with the ``HMIN`` of the
       CS that ended the burst before it, each CS gets one entry op before
       ``pwr_ack``, ``TRK_PROBES`` matches the probes at the pins, and the
       data matches the model, on the flop and the buffer RAM macro build
   * - ``top_reset_return``, ``top_reset_return_macro``
     - a read cut by reset 1 to 6 cycles into its CA phase, with its words
       returned after reset, leaves no assertion and later reads right, on
       the flop buffer and on the buffer RAM macro build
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
   * - ``mixed_ci``
     - random traffic on both ports with R and B backpressure while, at
       random moments, sleep cycles of every kind run (plain, withdrawn
       before ``pwr_ack``, raised again during the exit, started inside an
       XIP burst or with W data owed), the sensor steps with tracker and
       predictor on, and firmware commits, refuses a commit, switches the
       ratio, trains, rewrites a stored set, disables and enables a CS or
       resets the block. Checked against the transaction-level model, B in
       AW order, the four-phase rules, the device power state at each
       ``pwr_ack`` edge, ``ERR``, ``IRQ`` and ``irq``, and hang bounds,
       in three cases on fixed seeds
   * - ``mixed_found``
     - cases reduced from the mixed sweep: a sleep request while a commit
       holds its channel, with and without traffic behind the hold, and a
       ratio switch to a ratio whose stored set is not VALID
   * - ``train_time_28``, ``train_time_40``, ``train_time_52``,
       ``train_time_fixed16_28`` to ``_52``, ``train_time_variable16_28``
       to ``_52``
     - full training of one device per channel at clk/2 on strict eyes, at a
       fixed tap size, at latency 6 and at fixed and variable latency 16,
       timed against the training budget with the reads of each step
       counted against their bounds
   * - ``train_centre``
     - trained codes against the model's eye centres on fresh strict eyes,
       four trainings per channel at 28, 40 and 52 ps, each DQ within the
       error that whole-tap codes allow at that tap size (TR-2)
   * - ``train_modes``
     - clk/4 at both tap corners (DR-12), variable latency, skew at plus and
       minus 12 taps (DR-06), an eye low in the range, ``TRAIN.ALL``
   * - ``train_fail``
     - truncated windows at each end, a silent device, a deskew out of
       range, NOT_READY, with the live codes and sets left alone, and
       ``TR_CK`` and ``TR_EYE`` kept through a failed training and through a
       ratio switch that ends with nothing to verify, after a failed
       training or after a training of the other CS of the channel
   * - ``train_tset``
     - stored-set registers, ratio switches that train once and then only
       verify, each verify within ``9 * T_pat + 160`` cycles from its first
       read's CS# fall to its last word, firmware sets without references (a good one measured in
       place of the verify and reported as VERIFIED, a bad one whose
       measurement fails and retrains, an invalid one trained), DR-08, a
       switch whose retraining fails
   * - ``train_corner``
     - training with writes queued and an XIP burst running, reset in
       mid-training
   * - ``train_fw_measure``
     - firmware codes near the trained centre measured and tracked with the
       centre estimate within 0.25 tap of the model's, also at fixed latency
       16 with HMIN 15 where the measurement may take 5,216 cycles, codes a
       beat off the eye left as written and untracked with the failure
       reported, a ``TRAIN.START`` written while such a measurement runs that
       still reads 1 after its failure and 0 once its training has ended, and
       codes written to a disabled CS measured by the enabling commit. Here
       and in ``train_tset``, ``train_no_window``, ``drift_set_noref`` and
       ``drift_residuals`` every window measurement must fit in
       ``32 * T_pat + 64`` cycles for the settings of its CS, counted from the
       first read's CS# fall to the last read's last word
   * - ``train_no_window``
     - one DQ narrower than the coarse step and one DQ moved off the others
       end a training with NO_WINDOW and leave codes, estimate and sets
       alone, and ratio switches onto sets without references that measure
       and load the window, or find none and retrain
   * - ``train_fw_rules``
     - firmware writes of the live codes. A write under traffic is measured
       between bursts within 3,936 cycles and loaded exactly as the model's
       window step gives for the reads seen (strobe, ``TRK_EST.OFFSET``,
       ``TRK_REF``, edge codes, drift term and ``TR_STATUS``), with no
       training event and the sets, ``TR_CK`` and ``TR_EYE`` kept. Writes
       with VALID = 0 or while W is 0 queue nothing, codes whose zones leave
       the range end in TRUNC_LOW and TRUNC_HIGH without a read, and codes
       rewritten during their measurement leave no load or report of the
       first one. A write behind a training of the same CS that was queued
       first leaves the training's outcome and estimate standing. Writes
       just after ``pwr_req`` rises and while the CS is in hybrid sleep start
       no read in the sleep cycle. The wake measures the written codes in
       place of its verify, with 32 flat reads after the wake time and
       before ``pwr_ack`` falls, loaded as the model gives and reported as
       VERIFIED, and the queued measurement ends without a report, after
       which probes run on the measured references. So does
       a write queued behind a training of the other CS when ``pwr_req``
       rises before that training ends, which finishes before the entry
       while the measurement waits for the wake. A write made after a ratio
       switch's commit has applied, while the switch waits behind a
       training of the other CS, is stored by the switch's write-back
       without references, and once the switch has loaded a set with
       references the write's measurement ends without a read or a report,
       leaving the switch's VERIFIED and the set's references.
       Codes whose own measurement failed are measured again at the next
       wake, and that failure is followed by a full training before
       ``pwr_ack`` falls, with RETRAINED and VERIFY_FAIL and no TRAIN_FAIL
   * - ``train_measure_no_window``
     - an eye that moves between the two zones of a measurement, so that
       the model's window step finds no common window: at a ratio switch
       onto a set without references, which must retrain, and after a
       firmware write, which must report FAIL with NO_WINDOW and leave the
       codes untracked
   * - ``train_cs_floor``, ``train_restore``
     - a CS# maximum below the training floor cuts every training read and
       fails it, one at the floor trains (DR-43), and saved sets restored
       after a reset with DRIFT less the saved R (DR-51)
   * - ``train_restore_back``
     - both sets restored after a reset, an enable at clk/4 that must leave
       the clk/2 set as restored, and a switch back that loads and verifies
       it without a training
   * - ``train_mid_eye``
     - strict eyes centred at codes 100 to 145 at 28 ps and 120 to 140 at
       30 ps, and an eye at 28.7 ps moved twice by 20 taps to 109.6..146.1
       whose enable fails its verify, all train within 40,000 cycles with
       ``TR_CK`` and ``TR_EYE`` on the model's eye
   * - ``train_restore_switch``
     - sets restored after a reset, an enable onto the clk/4 set and a
       commit back to clk/2, which loads and verifies the restored clk/2 set
       without a training
   * - ``drift_fixed``, ``drift_variable`` and ``drift_fixed_s2`` to
       ``drift_fixed_s8``, ``drift_variable_s2`` to ``drift_variable_s8``
     - one device per channel at clk/2, latency 6, fixed and variable, at
       seeds 1 to 8, on eye edges with sampling jitter (2% to 98% pass over
       2 taps): drift unseen by the sensor plus sensor steps, with the strobe
       kept within 2 taps of the centre on every burst, probes under 2% of
       channel time (each probe counted at its channel time as the probe
       allowance defines it) and no miscompare
   * - ``drift_fixed_flat``, ``drift_variable_flat`` and their ``_s2`` to
       ``_s8`` targets
     - the same runs with the flat half-pass edge zone (TR-16), held to the
       same figures
   * - ``drift_onset``, ``drift_rate_change`` and
       ``drift_rate_change_s2`` to ``_s4``
     - drift that starts 30,000 cycles after each CS has ended its first
       acquisition, and drift that runs for 30,000 cycles, stops for
       20,000, resumes for 20,000 and reverses for 30,000, at seeds 1 to 4
   * - ``drift_set_noref``
     - both CS switched to clk/4 and back under traffic and drift, each
       time onto a stored set with the model's centre codes and REF_OK = 0:
       32 window reads at the loaded deskew codes before the first burst, a
       passed measurement reported as VERIFIED with both references taken,
       the first 20 bursts after it within 2 taps, and the measurement's
       reads left out of the probe share, which stays under 2%
   * - ``drift_acq_busy``
     - the first acquisition after training under traffic that keeps the
       channel over 80% busy: acquisition probes take burst boundaries after
       ``ACQ_STARVE``, no two readings of a CS lie further apart than
       ACQ_STARVE plus the allowance's pace, the longest burst and the take,
       and the drift target holds
   * - ``drift_two_devices``, ``drift_quarter``, ``drift_tap28``,
       ``drift_tap52``, ``drift_rungs``
     - the same figures with two devices per channel at clk/2, one device
       at clk/4, fixed tap sizes of 28 and 52 ps, and DQ0 and DQ7 trained
       near the ends of the deskew range so that their rungs are left out
   * - ``drift_clk4``
     - two devices per channel at clk/4, measured against the same figures
       (TR-4)
   * - ``drift_two_devices_signs``, ``drift_clk4_signs``
     - the two-device runs with the drift direction of each eye drawn from
       the seed, a new transaction offered every 20 to 280 cycles (150 on
       average) and up to 8 in flight on both ports together. The other
       drift runs move every eye late and offer one every 20 to 200 cycles
       with up to 4 in flight. These two are swept by name with
       ``run_seeds.sh`` and are not part of ``make test``
   * - ``drift_clk4_offered``, ``drift_clk4_offered_flat``
     - ``drift_clk4`` with the drift direction of each eye drawn from the
       seed and its first step at a drawn cycle of the first 5,000, and a
       transaction offered with probability 1/150 in every cycle. An offer
       that finds 8 in flight waits, and offers still waiting at the end of
       the 100,000 cycles are withdrawn. ``_flat`` also holds the sensor code
       at its start value. Swept by name, outside ``make test``
   * - ``drift_temp_step``
     - sensor steps of 12 to 24 codes during tracking
   * - ``drift_dpd_step``, ``drift_wake``
     - deep power-down of at least 15,000 cycles with unseen drift and a
       temperature step, every burst after the verify within 2 taps, and a
       wake after 3 taps of unseen drift (TR-5)
   * - ``drift_probe_word``, ``drift_train_centre``, ``drift_residuals``
     - reads right behind probes with every probe word sampled with the
       probe's own codes (TR-1), the trained centre estimate (strobe plus
       ``TRK_EST.OFFSET``) within 0.25 tap of the model's centre over 8 eye
       draws at each of 28, 40 and 52 ps, 8 with fractional skews and the
       eyes of every CS in the drift runs of seeds 1 to 8 (TR-6, TR-14),
       and so is the centre at which the stored width and references keep
       the probes of a loop model on a still eye, and residual skews of +1 and -1 tap that must not bias the
       strobe, from stored sets without references measured at the switch
       before the first burst, and from training (TR-3, TR-9)
   * - ``drift_sensor``
     - drift that follows a temperature ramp, tracked by the predictor with
       a longer probe period
   * - ``drift_rules``
     - enabling the predictor or loading a table moves no trained strobe
       (DR-18), table access rules, and persistent errors once the rate of
       a drift of one tap per 5,000 cycles is learned, read through
       ``TRK_EST.ACQ`` and the rate in ``TRK_LOOP``. A step of 3 taps with
       the drift starts an acquisition that keeps V. A reversal of the
       drift starts one that clears V to 0 and holds it there until the
       rate window ends, which then gives the new rate to within two
       whole-tap steps over the window. Without drift, an eye narrowed by
       1.5 taps on each side with W held gives every reading an error over
       a THRESH of 1.25 taps, of alternating sign as the position steps
       show, and no acquisition starts, because the test takes the mean of
       both sides
   * - ``drift_trk_error``
     - an eye below ``MIN_EYE`` raises ``TRK_ERR``, automatic retraining only
       where enabled
   * - ``drift_starve``
     - probes take burst boundaries under saturating traffic and are counted
   * - ``drift_starve_rules``
     - under traffic that keeps the channel over 80% busy, with
       ``ACQ_STARVE`` 64 and ``STARVE`` 65,535 the acquisition after a
       training starves probes and the 38,000 cycles after it starve none,
       and with ``ACQ_STARVE`` 4,095 and ``STARVE`` 64 the next acquisition
       starves at most one probe per 4,095 cycles and the cycles after it
       starve more. Under light traffic with SHARE 16 the probes wait about
       20,000 cycles each for the allowance, and none is counted as starved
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
   * - ``pwr_untracked``
     - a hybrid sleep of four CS with firmware codes written after reset,
       which the wake must keep with their data, TR_STATUS and ERR
   * - ``pwr_probe``, ``pwr_probe_s2``, ``pwr_probe_s3``
     - ``pwr_req`` raised at random offsets around probe due times, during
       acquisitions and while probes starve, 24 scenarios per seed, with no
       probe's CS# falling later than the specification's bound after the
       request, taken with HMIN of the CS that ended the burst before the
       probe
   * - ``pwr_relock``
     - re-lock after deep power-down at 28, 40 and 52 ps and after hybrid
       sleep, against the 4,000-cycle target. The n-th CS verified on a
       channel must be done within n times ``72 + 9 * T_pat + 160`` cycles
       of the end of its wake time, and the exit within its bound under
       Exit in the interface specification. A sensor step during the sleep
       must be applied as one predicted offset at the wake, so the verify's
       first round of ladder probes lies at the moved edge estimates
   * - ``pwr_relock_long``
     - a deep power-down of 1,000,000 cycles after the rate has been
       learned, with 5 taps of unseen drift early in the sleep and a sensor
       step half way. By half way through the sleep the rate has carried
       between SLEEP_CAP less 0.25 tap and SLEEP_CAP plus 2/256 tap into
       the estimate, each CS re-locks by its verify within 4,000 cycles
       and within ``72 + 9 * T_pat + 160`` cycles, with at most 9 reads and
       no training, the exit keeps to its bound, and traffic after the wake
       keeps every burst within 2 taps
   * - ``pwr_sleep_cap``
     - ``SLEEP_CAP`` written to 1 and 0 on two CS after the rate has been
       learned: over a 200,000-cycle deep power-down the estimate moves by
       the cap of each CS, with the same margins as ``pwr_relock_long``,
       and both wakes pass their verify
   * - ``pwr_fw_codes``
     - codes written by firmware after reset (strobe 0, every deskew 16,
       VALID) on the default eye, through a hybrid sleep cycle: the codes are
       kept, no ``ERR`` bit is set and the data reads back with OKAY
   * - ``pwr_sparse``
     - sparse reads with tracker and predictor at their defaults, clock
       enables against the 95% target
   * - ``pwr_xip``
     - an XIP line of a CS in deep power-down read again after the wake
       reaches the device and returns its new contents, lines kept through
       hybrid sleep hit with their data

Seed sweeps of the stress tests (``make test-stress_random STRESS=1
SEED=N`` and the like) are too long for CI. They were run on 34 seeds of
random traffic, 8 corner knobs, 9 XIP-heavy seeds, 7 firmware seeds and 4
reseeded traffic runs. Every failure came from one design fault, the XIP wrap
revisit case above: the return to the first line looked the line up again
after a system write had made it stale, refilled it and mixed old and new
bytes of one line. The XIP buffer now keeps the line held from the first
visit and rebinds it on the return (``xip_unit.wrap_revisit``,
``stress_xip_line``).

The mixed sweep (``make test-mixed_random STRESS=1 SEED=N``) runs four
devices for 40,000 cycles with a reset halfway. The runs of seeds 21 to 27,
30 to 37, 40 to 42, 50 and 51 also drew fixed or variable latency and a
latency count of 3 to 8. The sweep was run on 42 seeds (1 to 37, 40 to 42,
50 and 51) and found two design faults, both fixed since and kept as
``mixed_found`` cases:

* a sleep request while a commit holds its channel hangs (seeds 7 and 9);
* a ratio switch to a ratio whose stored set is not VALID reports
  RETRAINED (seeds 1, 3, 12, 13 and 14).

With ``MIXED_AVOID=commit,switch`` the sweep keeps sleep requests out of
commits and only logs the path bits, so it looks past both. Every seed passed
in that mode (1, 3, 12, 13, 18 to 37, 50 and 51). Seeds 2, 4 to 6, 8, 10 and
40 to 42 passed without it, and seeds 11 and 15 to 17 with sleep requests
kept out of commits only.

Those seeds ran before the two fixes. On the RTL of this release, after the
tracker redesign and before only the last timing change of the tracker's
loop offset (which keeps its function), seeds 1 to 52 all pass, in 47 to
82 s each. One failure of seed 70 on an earlier tree was a testbench fault
(a sleep request withdrawn before the run's only entry left the end-of-run
check without a completed sleep cycle), fixed in the bench. Eight seeds (6,
9, 13, 27, 33, 39, 41 and 42) run in CI as ``mixed_random_s6`` to
``mixed_random_s42``. Between them they draw fixed and variable latency at
counts 3, 4, 6 and 8 and every action and sleep kind. A run checks about 30
to 180 transactions and 5 to 15 actions, because retraining four devices
after the reset takes about half of its 40,000 cycles.

Register-file macro build
~~~~~~~~~~~~~~~~~~~~~~~~~

The read and write buffers are delivered on the register-file macro, which
synthesis and layout select with ``ELS_RAM_MACRO``. The other tests build the
buffers from flops. ``make lint`` runs Verilator ``-Wall`` and slang on both
builds, the macro build with the macro's simulation model
(``dv/macros/fakeregfile_128x64.v``) in place of the macro.

Five tests of ``make test`` run on the macro build with that model, four of
them through the file lists in ``dv/tests/macro``:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Runs
   * - ``bufs_unit_macro``
     - ``bufs_unit``
   * - ``top_smoke_macro``
     - ``top_smoke``, from four-state values, so that the model's unknown
       words after an idle cycle or a clashing write would reach the checks
   * - ``traffic_ports_macro``
     - ``traffic_ports``
   * - ``top_mixed_hmin_macro``
     - ``top_mixed_hmin``
   * - ``top_reset_return_macro``
     - ``top_reset_return``, with the model added to the top-level file list

Cover points
~~~~~~~~~~~~

The points of the plan are ``cover property`` statements in the checkers,
and ``make coverage`` fails unless each of them is reached in at least one
instance.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Point
     - Cover property
   * - a chained read and a chained write
     - ``els_sched_issue_chk``: ``c_chain_read``, ``c_chain_write``
   * - a chain candidate that continues the burst but is refused for an odd
       join, a wrap command, a page start or no CS# room left
     - ``c_chain_refused_odd``, ``c_chain_refused_wrap``,
       ``c_chain_refused_page``, ``c_chain_refused_room``
   * - a skipped piece of a failed read, a maintenance op between bursts, a
       traffic op or maintenance op taken as a stop arrives
     - ``c_skip``, ``c_mt``, ``c_stop_taken``, ``c_stop_mt``
   * - a full channel queue, a head entry waiting on its dependency row
     - ``els_sched_table_chk``: ``c_full``, ``c_dep_wait``
   * - a promoted write, a write on age and one on the watermark, each while
       reads wait
     - ``c_write_promoted``, ``c_write_age``, ``c_write_watermark``
   * - a piece ended by each split rule, and a wrap command split at the CS#
       limit and resumed
     - ``els_split_chk``: ``c_split_page``, ``c_split_container``,
       ``c_split_cs``, ``c_split_buffer``, ``c_split_words``,
       ``c_split_wrap_resumed``
   * - a refresh collision in variable mode, and on the first burst after a
       wake
     - ``els_seq_chk``: ``c_collision``, ``c_collision_after_wake``
   * - a read cut at the CS# limit, a read time-out, reset asserted with a
       burst on the PHY
     - ``c_cut_read``, ``c_timeout``, ``c_reset_in_burst``
   * - a resume that holds CK at a page end, one that clocks on after a
       hold, and one that reads the last byte of the page with a beat past it,
       also with words in flight
     - ``c_resume_hold``, ``c_resume_hold_then_period``, ``c_resume_tail``,
       ``c_resume_tail_in_flight``
   * - a resume that starts at its lead, at clk/4 too, a lead burst that
       still holds at the page end, and a resume that takes no lead after one
       that got no byte of its range
     - ``c_resume_lead``, ``c_resume_lead_quarter``, ``c_resume_lead_hold``,
       ``c_resume_no_lead_after_empty``
   * - a read cut after RWDS pauses and resumed with its count, a cut with
       no byte whose resume times out
     - ``els_rdp_chk``: ``c_cut_paused_resumed``, ``c_cut_empty_timeout``
   * - the last byte of a lead dropped, and a word of lead bytes alone that
       leaves a running count as it is
     - ``c_lead_dropped``, ``c_lead_word_count_kept``
   * - a commit refused at each rule stage (ranges, one data period, time-out
       against the room), a commit applied with SEND, an ``MNT`` write
       refused while busy, reset asserted with a commit pending
     - ``els_regs_chk``: ``c_refuse_range``, ``c_refuse_fit``,
       ``c_refuse_timeout``, ``c_apply_send``, ``c_mnt_refused_busy``,
       ``c_reset_pending``
   * - an XIP line marked stale while allocated, while filling and while
       being read out, a stale line read, a flush with a reader and with a
       pin, an old allocation and a stale revisit
     - ``els_xip_buf_chk``: ``c_stale_alloc``, ``c_stale_fill``,
       ``c_stale_reader``, ``c_stale_read``, ``c_flush_reader``,
       ``c_flush_pin``, ``c_old_alloc``, ``c_stale_revisit``
   * - a prefetch dropped by the decoder, four XIP reads outstanding, a wrap
       revisit
     - ``c_drop``, ``els_xip_port_chk``: ``c_four_out``, ``c_revisit``
   * - eight system reads and eight writes outstanding
     - ``els_sys_port_chk``: ``c_eight_reads``, ``c_eight_writes``
   * - a same-ID hold across channels for a read and for a write, a local
       error held behind same-ID traffic, AR open under a close while a
       write is owed data
     - ``c_same_id_hold_read``, ``c_same_id_hold_write``,
       ``c_local_error_held``, ``c_close_with_w_owed``
   * - a system read and an XIP fill each passed by two entries of other
       sources before their own
     - ``els_addr_dec_chk``: ``c_rd_passed_twice``, ``c_fill_passed_twice``

The checkers of the training engine, arbiter, tracker, predictor, power
manager, stored sets, buffers and FIFO control add their own ``c_*`` points,
among them a withdrawn offer (``els_mnt_arb_chk``), a starved probe taken
(``els_trk_chk``), a rate at its limit (``els_trk_cs_chk``), a disable with
predictions in flight (``els_pred_chk``), both handshake crossings
(``els_pwr_chk``) and a set write clash (``els_tset_chk``). The per-CS
tracker checker also covers a rate held back by the sleep cap
(``c_sleep_capped``), an acquisition started against the sign of V
(``c_reversal``), a starved probe of an acquiring CS (``c_acq_starved``)
and a move that only the lead makes (``c_lead_move``). The training checker
covers a load from a measurement at the live codes (``c_measure_load``) and a
failed measurement after a firmware write (``c_write_measure_fail``), the
register checker a
``TRK_LIMIT`` write with unused bits set (``c_limit_write``), and the
arbiter checker a probe taken after it had waited out a burst
(``c_probe_after_burst``).

The commit points are reached in ``regs_unit``. The first range rule
covers latency, wrap, page, a zero time-out and the wake pulse together,
because the commit unit checks them in one stage. ``c_reset_pending`` is
counted while reset is asserted, so it is not disabled by it.

A full buffer cannot take a push request, because ``a_push_not_full`` of
both buffer checkers forbids it. ``els_fifo_ctrl_chk.c_full`` and
``c_full_pop`` therefore count the full state and a pop from it, and
``bufs_unit.fill_then_pop_full`` fills both buffers with 128 words before it
pops. The arbiter's ``c_pm_over_probe`` (a power manager op granted while a
probe is eligible) is reached by ``train_slot_unit.pm_op_over_eligible_probe``,
which lets the probe's allowance fill while an ``MNT`` op holds the slot,
because a probe is eligible only with its allowance there. The arbiter's
``c_probe_held_training`` (a probe request held while training holds the
channel, ``train_unit.probe_waiting_held_by_training``) replaces the point of
a waiting probe offer taken back as training starts. A probe offer is now
shown only with the sequencer idle, so the scheduler can refuse it only in
the cycle it hands a traffic op to that idle sequencer, and training would
have to start in exactly that cycle, which no test times. The window checker's ``c_range`` (a window step that ends in
DESKEW_RANGE) is reached by ``train_unit.window_edge_outside_zone``. The
allowance checker's ``c_probe_high_min`` counts a probe's channel
time ended by the CS# high minimum one cycle after its last word was already
back, since a time that ends with CS# high always has its last word back and
the point could not be met as first written.

Line and branch coverage
~~~~~~~~~~~~~~~~~~~~~~~~

``make coverage`` runs the tests of ``make test`` on Verilator, built with
line, branch and cover-point counting and with the checkers compiled in. A
model is built once for each top and set of source files and shared by the
tests that use it, so all top-level tests share one model, and two file lists
that name the same files share theirs. A changed source file gives a new
model. Plusargs of a test (the tap size of ``train_time_28`` and the like)
are passed as in ``make test``. Every run starts from zero state, and random
start states run on the simulator only, in ``top_smoke``, ``top_dev_order``,
``top_reset`` and ``pred_unit``. ``COV_TESTS`` picks a subset. The
target first counts the test cases like ``make test`` and then writes the
report, and it fails if either fails. CI runs it as ``make -j8 coverage``.

The seed and flat-edge repeats of ``drift_fixed`` and ``drift_variable``, the
seed repeats of ``drift_rate_change``, ``drift_tap28``, ``mixed_random_s6``,
``_s9`` and ``_s33``, and ``pwr_probe_s3`` (``COV_REPEATS`` in the Makefile)
run in ``make test`` only, to shorten CI. Each runs the testbench of a test
that stays in the coverage step with another seed, eye edge model or tap size.
We ran all 38 of them on Verilator, and every line, branch and cover point
they reached was also reached by runs that stay in the coverage step. For the
first 31 these were ``drift_onset``, ``drift_starve``, ``pwr_probe`` and
others. For the last seven, eleven runs were enough: ``drift_rate_change``,
``drift_fixed``, ``drift_tap52``, ``mixed_ci``, ``mixed_found``,
``top_smoke`` and the ``mixed_random`` seeds 13, 27, 39, 41 and 42. Each of
seeds 39, 41 and 42 reached a point that no other run of that set did, so
they stay.

``dv/coverage_report.py`` merges the runs and counts the shipped RTL only,
without the checkers. A line is hit when any instance runs it. A branch is an
arm of an ``if``, a ``?:`` or a ``case``, counted once per place in the
source however many instances and parameter sets share it. The report fails
unless:

* every run left a coverage file;
* line and branch coverage are each at least 90%;
* every cover point of the checkers was reached in some instance;
* every exclusion has a reason and still names a coverage point.

Exclusions go in ``dv/coverage_exclusions.txt``, one ``rtl/FILE:LINE`` and
the reason the line cannot be reached per line. An exclusion removes the
line and its branches. The report lists every missed line and branch per
file.

Two behaviours of Verilator 5.052 made assertions fail there in runs that pass
on the simulator. Neither was a design fault, and the checkers now state the
same rules in a form that holds in both:

* ``disable iff`` is judged only at clock edges. A test that starts with a
  reset pulse shorter than a clock period does not stop an attempt already
  running, so ``els_trk_cs_chk.a_strobe_one_tap`` compared a strobe across
  the reset. The stopped attempt is what the language asks for. A checker
  whose properties span a cycle keeps a flop that reset clears
  (``settled_q``), and those properties are disabled until the first edge
  after reset (``span_off``).
* The sampled value of a name declared inside a generate loop, as used by
  ``$past``, ``$stable`` and the left side of ``|=>``, is taken from the first
  iteration. ``els_tset_chk`` judged every set by the hits of set 0
  (``a_hw_write`` at the top level, ``a_untouched`` in ``regs_unit``). Its
  sampled terms are now module-level vectors indexed by the set. Both of its
  assertions were shown to fire on a planted fault (an APB write that also
  lands in the neighbouring set, and a hardware write that loses a clash).
  ``els_pwr_chk`` had the same fault in ``a_op_chain`` and ``a_op_prompt``,
  which judged channel 1 by the op of channel 0. Their terms are now
  vectors indexed by the channel.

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
       ``a_chain_wrap``, ``a_mt_between``, ``a_stop_no_new``,
       ``a_cs_periods``), ``els_split_chk`` (``a_pos_next``,
       ``a_not_empty``, ``a_container``, ``a_room_next``, ``a_wrap_addr``,
       ``a_wrap_within``), ``formal/split``
   * - One CS# low at a time, CK only with a CS# low, CS# limit and high
       time, codes quiet during a burst
     - ``els_seq_chk`` (``a_one_cs_low``, ``a_ck_needs_cs``, ``a_cs_max``,
       ``a_cs_hmin``, ``a_codes_quiet``) and the PHY model
   * - Held periods only in a resume at its page end while a word is in
       flight, and a beat past the page only for the owed last byte of the
       page
     - ``els_seq_chk`` (``a_ck_gap_half``, ``a_ck_gap_quarter``,
       ``a_held_no_ck``, ``a_hold_resume_page_end``,
       ``a_hold_word_in_flight``, ``a_tail_page_end``) and the PHY model
   * - A resume starts at its lead (``G`` from the receive delay measured at
       the pins) or at its first missing byte's word as the rule gives, and
       the read path drops the lead
     - ``els_seq_chk`` (``a_lead_start``, ``a_lead_drop``), ``els_rdp_chk``
       (``a_drop_not_used``, ``a_drop_not_stored``), the PHY model and the
       TLM monitor
   * - The RWDS timeout steps on a word with no byte, restarts on a byte of
       the piece and keeps its count on a word of dropped bytes alone
     - ``els_rdp_chk`` (``a_pause_word_steps``, ``a_range_word_restarts``,
       ``a_drop_word_no_progress``, ``a_drop_word_count_kept``)
   * - Read path pushes stay within the reservation, releases come with the
       completion
     - ``els_rdp_chk`` (``a_push_in_reservation``, ``a_release_with_cpl``)
   * - FIFOs never overflow or underflow, reservations never exceed the free
       space
     - ``els_wbuf_chk``, ``els_rbuf_chk`` (``a_push_not_full``,
       ``a_pop_not_empty``, ``a_rsv_fits``, ``a_free_sum``),
       ``els_fifo_ctrl_chk`` (``a_count_range``, ``a_count_split``,
       ``a_pointers``, ``a_head_fill``, ``a_head_first``), ``formal/fifo_ctrl``
   * - Every buffer word leaves once, in push order, with its own data
     - ``els_wbuf_chk`` and ``els_rbuf_chk`` (``a_watch_order``,
       ``a_watch_held``), ``formal/fifo_ctrl``
   * - An XIP line has one owner, a stale line is never hit, a wrap returns
       to the fill it bound first
     - ``els_xip_buf_chk`` (``a_bind_not_stale``, ``a_fill_target``,
       ``a_free_unbound``, ``a_victim_free``, ``a_one_reader``,
       ``a_owed_filling``, ``a_revisit_same_line``, ``a_revisit_same_fill``),
       model ``xip_order``, ``formal/xip``
   * - No XIP line of a CS survives its deep power-down entry
     - ``els_xip_buf_chk`` (``a_flush_stale``, ``a_idle_flush_frees``),
       ``pwr_xip``
   * - The oldest XIP read is never held up by the XIP side alone for 6
       cycles
     - ``els_xip_chk`` (``a_progress``), ``formal/xip``
   * - Invalidation happens exactly with the write chunk's enqueue
     - ``els_addr_dec_chk`` (``a_inv_with_write``, ``a_inv_enqueued``)
   * - Each request enters its own channel once, in its source's order, and
       is taken by the third cycle its channel is open
     - ``els_addr_dec_chk`` (``a_rd_taken_once``, ``a_wr_taken_once``,
       ``a_xip_taken_once``, ``a_taken_count``, the ``*_fields`` and
       ``*_progress`` assertions), ``formal/addr_dec``
   * - Outstanding limits, R order and contiguity on both ports
     - ``els_sys_port_chk`` (``a_rd_max``, ``a_wr_max``, ``a_r_contiguous``,
       ``a_r_last``, ``a_r_local_order``),
       ``els_xip_port_chk`` (``a_out_max``, ``a_r_order``, ``a_r_last``),
       ``formal/sys_port``, ``formal/xip``
   * - System write chunks are neither lost nor duplicated, B follows the
       last chunk in AW order, AR closes only once no write is owed data
     - ``els_sys_port_chk`` (``a_wrq_words_present``, ``a_chunk_owed``,
       ``a_chunk_id``, ``a_b_after_chunks``, ``a_b_order``,
       ``a_close_ar_open``, ``a_close_ar_shut``), ``formal/sys_port``
   * - APB protocol and wait states, tracker register words and the
       fields they drive, ``TRK_LIMIT`` among them
     - ``els_regs_chk`` (``a_acq_fields``, ``a_limit_fields``,
       ``a_allow_share``, ``a_trk_read``)
   * - ``xp_idle`` is low while the XIP side has any read or fill open
     - ``els_xip_chk`` (``a_idle_after_ar``, ``a_idle_no_read``,
       ``a_idle_no_fill_word``)
   * - One maintenance op at a time, in priority, never to a blocked CS,
       no probe during training. Probes and verify reads are 8 bytes, and a
       result carries the compare, with no match count for a cut or
       timed-out read. A probe that holds its allowance is taken within the
       time of two bursts of its offer
     - ``els_mnt_arb_chk`` (``a_one_grant``, ``a_tr_not_blocked``,
       ``a_dt_not_blocked``, ``a_no_probe_in_training``, ``a_offer_stable``,
       ``a_one_completion``, ``a_no_grant_in_flight``, ``a_done_to_owner``,
       ``a_owner_held``, ``a_idle_to_first``, ``a_wait_own``,
       ``a_probe_len``, ``a_training_len``, ``a_probe_result``,
       ``a_training_result``, ``a_probe_boundary``), ``formal/mnt_arb``
   * - The codes at the PHY stay put from the cycle after a pattern read,
       probe or verify read is taken until its last word has returned, and
       no op starts before that
     - ``els_chan_chk`` (``a_pattern_codes_held``, ``a_pattern_no_next_op``)
   * - Every burst but a pattern read or wake starts with the codes its CS
       has in the cycle before CS# falls, a firmware write counted from the
       edge the register block takes it and a load from the edge the load
       stage takes it, and each reaches the live codes within 3 cycles
     - ``els_chan_chk`` (``a_live_codes``, ``a_codes_land``),
       ``els_seq_chk`` (``a_codes_taken``)
   * - The short verify reads probes at the edge codes with the ladder and
       its centre read at the live codes, takes at most 9 reads and 4 moves,
       fails on a cut or timed-out read, and passes only after a centre read
       that followed a settled round with an eye of 8 taps or more
     - ``els_train_verify_chk`` (``a_probe_codes``, ``a_centre_codes``,
       ``a_reads_max``, ``a_moves_max``, ``a_bad_read_fails``,
       ``a_pass_after_centre``, ``a_centre_needs_eye``), ``els_train_chk``
       (``a_short_in_verify``, ``a_shift_in_verify``)
   * - Training holds traffic, issues one read at a time and ends with
       exactly one outcome, loads only when nothing is in flight
     - ``els_train_chk`` (``a_reads_hold_traffic``, ``a_one_read``,
       ``a_done_or_fail``, ``a_done_reason``, ``a_no_load_in_flight``,
       ``a_invalidate_fails``)
   * - Codes with both references are verified and codes without them
       measured. A measurement at the live codes loads both references and
       writes no set, one queued by a firmware write never trains, a failed
       window loads nothing until its job ends or the retraining starts,
       and the channel stays held from a set load to the end of its switch.
       A training writes its set as it loads
     - ``els_train_chk`` (``a_verify_with_references``,
       ``a_measure_without_references``, ``a_measure_no_set``,
       ``a_measure_load_tracks``, ``a_write_measure_no_training``,
       ``a_set_load_holds``, ``a_failed_window_no_load``,
       ``a_training_set_window``),
       ``els_train_load_chk`` (``a_store_writes_both``)
   * - A firmware code write lost to a load of the same CS queues no
       measurement and leaves the running job's codes current
     - ``els_train_chk`` (``a_lost_write_ignored``)
   * - ``TRAIN.START[c]`` reads 1 from its write while the engine has the
       CS queued or running, and a start made in a sleep cycle holds it
       until the engine shows its request after the wake
     - ``els_regs_chk`` (``a_train_start_sets``, ``a_train_held_busy``,
       ``a_train_held_sleep``)
   * - Only a full training of the job's CS reports DONE without VERIFIED,
       which gives ``TR_CK`` and ``TR_EYE`` their values, and the window
       copies change only at its store. A job whose CS has no VALID codes
       at its decision state reports nothing
     - ``els_train_chk`` (``a_eye_report_trained``,
       ``a_eye_copies_at_store``, ``a_no_codes_no_report``,
       ``a_switch_done_ends``)
   * - Probes only in a legal slot and on a tracked CS with both references,
       one at a time, a starved probe offered as soon as the probe path is
       free, stale results dropped
     - ``els_trk_chk`` (``a_probe_slot``, ``a_probe_tracking``,
       ``a_one_probe``, ``a_starved_offered``, ``a_stale_at_take``,
       ``a_err_pulse``)
   * - Live strobe moves at most one tap per update and follows the rounding
       of the centre estimate, the rate stays within its limit, the drift
       term moves only with a tap between S and F, a set load or an apply,
       probe grid kept
     - ``els_trk_cs_chk`` (``a_one_action``, ``a_strobe_one_tap``,
       ``a_up_rounds``, ``a_down_rounds``, ``a_move_keeps_estimate``,
       ``a_rate_limit``, ``a_drift_moves``, ``a_drift_moves_down``,
       ``a_drift_sources``, ``a_grid_free_running``)
   * - Due probes only with both references. During a block, V carries at
       most SLEEP_CAP taps plus one cycle's V into F. A persistent error
       against the sign of V clears it and one with its sign keeps it, and
       V changes from no other source than a window end, a rate step, a
       firmware write or such a start. A due probe starves exactly when it
       has waited ACQ_STARVE cycles while acquiring or STARVE otherwise
     - ``els_trk_cs_chk`` (``a_due_tracking``, ``a_due_at_expiry``,
       ``a_sleep_cap``, ``a_reversal_clears_rate``, ``a_start_keeps_rate``,
       ``a_rate_sources``, ``a_starved_in_time``, ``a_starved_by_rule``)
   * - Moves round X plus the lead. The lead is on only while the rate window
       is open, is cleared by every start, stays on until the window closes,
       and turns on or changes sign only two cycles after an F step
     - ``els_trk_cs_chk`` (``a_up_rounds``, ``a_down_rounds``,
       ``a_no_move_inside``, ``a_lead_in_window``,
       ``a_lead_cleared_at_start``, ``a_lead_held``, ``a_lead_after_step``)
   * - Channel datapath gate open while the channel has work, a cycle before
       every descriptor push, and for buffer pushes, pops and held words, PHY
       return words and read path pulses. Write words are announced a cycle
       before their push
     - ``els_chan_chk`` (``a_gate_queue``, ``a_gate_op``, ``a_gate_buffers``,
       ``a_gate_stored``, ``a_gate_ahead``, ``a_load_ahead``,
       ``a_gate_return``, ``a_gate_pulses``)
   * - Predictor latency, no lost or spurious answer, tables idle while
       enabled, clock gate on when needed
     - ``els_pred_chk`` (``a_latency``, ``a_sensor_latency``,
       ``a_no_spurious``, ``a_channel_served``, ``a_table_disabled``,
       ``a_gate_pipe``)
   * - Sleep handshake order, drain before entry, full wake time, verify
       after apply
     - ``els_pwr_chk`` (``a_ack_rise_requested``, ``a_entry_drained``,
       ``a_wake_time_full``, ``a_enter_blocked``, ``a_verify_after_apply``,
       ``a_ack_fall_awake``, ``a_entry_completes``, ``a_sleep_blocked``,
       ``a_op_prompt``), ``formal/pwr``
   * - A hardware set write lands whole and leaves the other sets alone
     - ``els_tset_chk`` (``a_hw_write``, ``a_untouched``)
   * - No deadlock in the queue, the matrices or the XIP lines
     - models ``sched_pipe`` and ``xip_order``, cycle watchdogs in every test

Formal proofs
~~~~~~~~~~~~~

``make formal`` proves scheduler properties in SymbiYosys on a harness with a
fixed configuration, addresses below 256 and entries of at most 32 bytes.
Each property is also an assertion of ``els_sched_table_chk`` or
``els_sched_issue_chk`` in simulation, except the byte accounting and the
pipeline invariants of the ``bmc`` task. These need the tag the harness
gives every entry and the internal registers of the issue stage, and in
simulation the scheduler unit test's model checks the bytes instead. The results
in this section come from ``make formal``, and each task also runs alone as
``make formal-BLOCK-TASK`` (``formal-sched-chain``,
``formal-split-split_sched-bmc`` and so on).

The scheduler harness (``formal/sched``) gives ``els_sched`` this
environment in every task:

* Entries of 1 to 32 bytes from any start below 256, from the system port or
  either XIP source, at most seven in a run, each with its own tag. A wrap
  is a 16-byte read of its container, run as a device wrap command on CS0
  (16-byte device wraps) and as linear pieces on CS1. Pages are 128 bytes,
  and outside the split task both CS have latency 3 at clk/2 and a CS# limit
  of 46 clock cycles.
* A sequencer that takes a chained op only while its burst is open and any
  other op only between bursts. Its ready, burst state and idle signals are
  otherwise free.
* One completion per read, skip or pattern op, in issue order, at any cycle
  after the op, with any status other than the unused code 3 and any byte
  count. This holds for maintenance reads too.
* Read buffer space returned at any time, never above 128 words, and a free
  hold and free per-CS blocks.
* Free maintenance requests. ``mt_valid`` and every field of the request
  (kind, CS, template, address, length, destination, strobe and deskew) take
  any value in every cycle. A request need not be held until it is taken,
  because the arbiter hides a shown offer as soon as its owner drops it, and
  the scheduler copies the fields only in the cycle it takes one. Nothing
  else about the maintenance slot is assumed.

Maintenance ops therefore reach the op register, the completion FIFO and the
burst boundaries between the pieces of a split entry in every task below,
including a maintenance read cut short between two pieces of a traffic read.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Task
     - Properties
     - Result
   * - ``prove``
     - free entries plus allocated entries equal 8, idle means an empty
       queue, every dependency bit names a valid older entry, a traffic op
       taken under a hold or block was offered unchained before it, and a
       taken maintenance op is the next op issued, once, unchained, as one
       whole op with its own fields and no read buffer space, with no chain
       onto it, while every other op issued is a read, write or skip of an
       entry
     - proved, unbounded (PDR)
   * - ``bmc``
     - no issue with a pending dependency, reads and writes in order,
       nothing lost or duplicated (every piece starts at the first byte not
       issued, never runs past its entry, never follows its completion, and
       every entry taken is either done or still in the queue), a chain only
       onto the last piece of the running entry, the queue properties of
       ``prove`` and the traffic stops, with maintenance ops between any two
       ops
     - no failure to depth 24
   * - ``chain``
     - a chain only onto the last piece of the running entry (DR-20), with
       the queue properties of ``prove`` and the traffic stops, alone so that
       the bound reaches past the DR-20 case
     - no failure to depth 28
   * - ``cover``
     - a chained read and write, a skip, a completed read, a read behind an
       overlapping write, a chain onto another entry, a maintenance op
       between two pieces of an entry, the next piece of that entry right
       after it, a maintenance read cut short while a traffic entry is
       unfinished
     - all reached by depth 26 (the skip and the piece after a maintenance
       op at step 25)

The buffers, the maintenance-slot arbiter and the power manager have
harnesses of their own in ``formal/fifo_ctrl``, ``formal/mnt_arb`` and
``formal/pwr``. Each property is a one-expression assertion in the harness
and also a concurrent assertion of the unit's checker, so it runs in every
test that binds the checker. The wait bounds that depend on the timing of the
environment are the exception. In simulation the arbiter checks its own share
of the wait and the power manager checks that each step follows in the next
cycle once nothing outside holds it. The environment of each harness is
stated in its file:

* Buffers: both buffers at full size (128 words), with the RAM on the free
  clock, and reservations that stay within the free space and cover every
  push and release.
* Arbiter: free requesters that keep the CS and kind of a request while it
  waits, register writes and wake pulses only from the power manager and
  ``MNT``, and a scheduler that takes one op at a time, refuses an offer at
  most 3 cycles in a row and ends an op within 4 cycles.
* Power manager: ``els_pwr`` with its four CS engines, a free request,
  channel ops taken one at a time per channel and ended once, ``MNT`` only
  for a disabled CS and never granted to a blocked one, commit wake requests
  only outside the sleep cycle and held until answered, configuration stable
  during the sleep cycle and wake times of at most 3 cycles. The progress
  task uses channel 0 only, bounds of 1 cycle for wake times, refusals,
  op runs, verifies and the drain after the close, and trackers that report
  the offset applied within 2 cycles of the apply.
* Splitter: ``els_split`` alone, with latency, ratio, variable latency,
  page size and CS# limit taken in the reset cycle and held (latency 3 to
  16, pages of 2^7 to 2^15 bytes, any limit the commit accepts), one request
  at a time of 1 to 2,048 bytes from a start below 2,048, or a wrap of
  exactly its 2- to 128-byte container run as a device wrap command or as
  linear pieces, free read buffer space, flushes at any stage, pieces taken
  or dropped freely and chained only as the scheduler chains them, bursts
  that end at any time, and cut pieces resumed at any byte not yet returned.
  The scheduler harness of the split task takes latency, ratio and CS#
  limit per CS in the reset cycle and holds them, and otherwise gives the
  scheduler the environment of ``formal/sched`` above, free maintenance
  requests included.

The XIP port and line buffer, the system port and the address decoder have
harnesses in ``formal/xip``, ``formal/sys_port`` and ``formal/addr_dec``,
with their properties also in ``els_xip_chk``, ``els_xip_buf_chk``,
``els_xip_port_chk``, ``els_sys_port_chk`` and ``els_addr_dec_chk``. A few
checks rely on what only a harness knows: the system port harness puts a
serial number and a word index into every read buffer word and knows the
address, length and word count of every chunk it expects, and the decoder
harness compares entry addresses. In simulation the checkers compare
responses, beat counts, IDs, tags and chunk counts instead, and the
testbench model compares the data and the device writes. Their
environments:

* XIP side: ``els_xip`` at full size, with 8-byte beats from word starts,
  INCR or WRAP bursts of 1 or 16 beats, addresses below 256 (four lines), no
  close, a prefetch depth of 0 or 1, a decoder that answers within 2 cycles
  and drops only prefetches, fill words on either channel in any order but
  only for a line whose fill was taken and only once per word, and an R
  ready within 2 cycles. The bounded task leaves out flushes and error
  words, which mark lines stale the same way a write chunk does, so that it
  reaches the wrap revisit (step 15) in time. The covers keep them.
* System port: IDs 0 and 1, 8-byte beats from word starts, INCR bursts of 1
  to 4 beats and WRAP bursts of 2 or 4 beats, lookup answers taken from
  address bits (DECERR, SLVERR and the channel), start offsets at either end
  of a 512-byte block so that a write may need two chunks, W beats only for
  accepted writes, no read timeouts, and free decoder, buffer and master
  ready signals.
* Address decoder: four 4 KB regions, three sources that hold a request
  until it is taken, write chunks inside their 512-byte block, and free
  channel ready and hold signals.

These sizes leave out narrow and unaligned beats, other burst lengths, IDs 2
to 7 and read timeouts on the system port, and more than four XIP line
addresses, so the bounded XIP task never evicts a valid line. The unit tests
cover these cases (``victim_under_readout``, ``eight_outstanding``,
``long_unaligned_bursts``). The system port task is the shallowest: at depth
11 a write reaches its B only in the last few steps, and eight open reads or
writes are reached by its cover alone.

.. list-table::
   :header-rows: 1
   :widths: 14 50 18 18

   * - Block
     - Property
     - Kind
     - Result
   * - Splitter
     - every piece lies within one page, a linear-mode wrap piece within its
       container and a device wrap piece within its wrap, and a piece counts
       no more bytes than the room the burst has left
     - unbounded (k-induction, depth 8)
     - proved
   * - Splitter
     - no burst holds CS# low longer than ``CS_MAX``, counted as the
       sequencer counts it (up to four CA periods, the latency periods and
       one period per device word, chained pieces included), at latencies 3
       to 16, fixed and variable with or without a collision, at clk/2 and
       clk/4, for linear pieces and device wrap commands
     - unbounded (k-induction, depth 8)
     - proved
   * - Splitter
     - the pieces of a request cover its bytes exactly once and in order,
       also when a cut piece resumes at its first missing byte, and no piece
       is empty unless the read buffer or the burst has no room left
     - unbounded (k-induction, depth 8)
     - proved
   * - Splitter
     - a device wrap command cut at the CS# limit resumes at its next byte in
       wrap order, and its last piece ends exactly at the end of the wrap
     - unbounded (k-induction, depth 8)
     - proved
   * - Splitter
     - a piece ended by the page, the container, the CS# limit in a chained
       burst, the read buffer and the 128-word cap, a device wrap resumed
       after a cut, a chain onto another request, a burst that uses its whole
       CS# limit at clk/4 and latency 16 in variable mode
     - cover
     - all reached by depth 13
   * - Splitter in the scheduler
     - with latency, ratio and CS# limit chosen per CS and free maintenance
       ops between any two bursts, every burst the scheduler issues meets
       ``CS_MAX`` as the sequencer counts it with the scheduler's own room
       and chaining, no piece is empty, every piece starts at the entry's
       first byte not issued (in wrap order for a wrap) and never runs past
       the entry, and the last piece ends it
     - bounded, depth 24, which reaches a device wrap cut at the CS# limit
       and resumed to its end (step 23)
     - no failure. With the latency counted once in the scheduler's room
       the CS# property fails at step 14
   * - Splitter in the scheduler
     - a device wrap cut at the CS# limit and resumed to its end, a chained
       burst that uses its whole limit, a piece of an entry issued right
       after a maintenance op
     - cover
     - all reached by depth 26
   * - Buffers
     - a word picked at its push leaves after exactly the words that were
       ahead of it, with its own data and strobes or error flag (nothing
       lost, duplicated or reordered)
     - unbounded (k-induction, depth 3)
     - proved
   * - Buffers
     - the count is pushes minus pops and splits into RAM words and the
       head register, pointers and flags follow the count, a word in the
       RAM reaches an empty head register at once, and reserved plus held
       plus free words are always 128
     - unbounded (k-induction, depth 3)
     - proved
   * - Buffers
     - a watched word behind three others, a push into an empty buffer, a
       push and a pop with one word held, all read buffer space reserved
     - cover
     - all reached by depth 7
   * - Arbiter
     - at most one grant, only to a valid requester that was eligible
       against the block of the cycle before, none from
       a grant to its completion, the completion goes to the owner, the
       owner stays while the slot is busy, an idle slot goes to the highest
       eligible requester in the next cycle, probes and verify reads are 8
       bytes and training reads 16, a result carries the compare of the
       cycle before
     - unbounded (PDR)
     - proved
   * - Arbiter
     - a requester that stays eligible with none above it is granted within
       13 cycles (a probe within 10), of which the arbiter itself adds at
       most 2
     - unbounded (PDR)
     - proved, both bounds reached
   * - Arbiter
     - an offer withdrawn for a blocked CS, a probe withdrawn by training,
       each wait bound reached
     - cover
     - all reached by depth 16
   * - Power manager
     - ``pwr_ack`` rises only after a request and falls only after a
       release, an entry once started reaches ``pwr_ack`` (a withdrawn
       request completes it), at the rise every enabled CS is asleep and at
       the fall every enabled CS is awake and unblocked
     - unbounded (PDR)
     - proved
   * - Power manager
     - a CS is blocked from its sleep command to the end of its wake time,
       every op goes to a blocked CS, one op per channel and one verify per
       channel at a time, and each step that waits on nothing outside the
       unit is taken in the next cycle
     - unbounded (PDR)
     - proved
   * - Power manager
     - a request is answered within 27 cycles and ``pwr_ack`` falls within
       17 cycles of the release (23 and 16 were reached)
     - bounded, depth 60
     - no failure
   * - Power manager
     - both crossings, two CS of a channel through entry, an ``MNT`` wake
       during a sleep cycle, ``pwr_ack`` falling while a disabled CS is in
       its ``MNT`` wake time, an enable with verify
     - cover
     - all reached by depth 18
   * - XIP side
     - R beats come in AR order with their own ID and RLAST on the beat the
       AR asked for, and the port's count equals the reads open
     - bounded, depth 16
     - no failure
   * - XIP side
     - a line is allocated only when free or valid with no reader, pin or
       stale mark, a line owed fill words stays in its fill state, a bound
       or pinned line is never free, a segment binds a line nobody reads and
       releases the line it bound, and a stale line is never hit
     - bounded, depth 16
     - no failure
   * - XIP side
     - a wrap that returns to its first line binds the same line entry,
       which was not allocated again in between, stale or not
     - bounded, depth 16
     - no failure. With the rebind taken out of the buffer, as in the
       earlier fault, this and the one-reader property fail at step 15
   * - XIP side
     - the oldest read gets a beat within 6 cycles of its AR or of its last
       beat, not counting cycles that wait on a fill word, the decoder or
       the master
     - bounded, depth 16
     - no failure
   * - XIP side
     - four reads open, a stale line with a reader and one with fill words
       owed, a flush with a reader, a dropped prefetch, an error beat, a
       lookahead fill taken, and (task ``cover_wrap``) a 16-beat wrap back on
       a line made stale in between
     - cover
     - all reached by depth 7, the wrap at depth 15
   * - System port
     - every R beat belongs to the oldest open read of its ID: a read served
       by a channel carries its own words in order, a local error its own
       response, and RLAST comes on its last beat
     - bounded, depth 11
     - no failure
   * - System port
     - each chunk request is the next chunk of the oldest write that still
       owes one, with its address, length, CS and ID, all of its words are
       already in the write buffer, and no word is pushed that no write owes
     - bounded, depth 11
     - no failure
   * - System port
     - B comes in AW order with the response of its write, and only after
       the write's last chunk has entered the queue
     - bounded, depth 11
     - no failure
   * - System port
     - under a close AW is shut, AR stays open while an accepted write is
       owed W data, and shuts once none is
     - bounded, depth 11
     - no failure
   * - System port
     - eight reads and eight writes open, a write cut into two chunks, an
       error beat with a second read of its ID open, AR open under a close
     - cover
     - all reached by depth 11
   * - Address decoder
     - a request leaves its source exactly in the cycle its entry enters its
       own channel, once, with its ID or line, address, length, CS and
       source, so the order of each source is kept
     - unbounded (PDR)
     - proved
   * - Address decoder
     - a waiting request is taken by the third cycle in which its channel is
       ready and not held, and at most two entries of other sources pass it
       (prefetches take only idle slots and are not counted)
     - unbounded (PDR)
     - proved, both bounds reached
   * - Address decoder
     - three sources on one channel with a read passed twice, a fill passed
       twice, a read waiting through two open cycles, a dropped prefetch,
       entries on both channels in one cycle
     - cover
     - all reached by depth 11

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

``mnt_slot`` is a message model of one channel's maintenance slot with two CS:
the power manager's entry and wake, training and its short verify, a tracker
probe, ``MNT`` ops, a read, a write chunk whose master may wait for R data
before it sends the rest, and a commit with its write gate, drain, apply and
ratio switch (which may fail and clear ``VALID``), built from the conditions
of the RTL. It checks that no op reaches a sleeping or blocked CS, that no
state gets a message it does not expect, that a chunk whose data started
before the gate is queued before the apply and one that had not started is not
queued before the commit ends, that no read or chunk passes its ``VALID``
check on the codes of a failed switch, that nothing deadlocks, and that every
commit and every sleep cycle can finish. It explores 3,995,617 states in about
140 s with two threads, with at most three firmware, SoC or write requests
between two quiet points. What it leaves out is listed in the model notes,
section "Maintenance-slot protocol model". Eight planted faults are deliberate
test faults: a draining commit that keeps its hold through a sleep request
(the hang the RTL avoids), found as a deadlock, an arbiter that ignores the
power manager's block, an arbiter that keeps a waiting probe when ``pm_close``
rises, a commit that holds the channel without waiting for started chunks, a
first W beat taken behind the gate, reads held from the gate step on (found as
a commit that never finishes), ``AR`` closed during a sleep cycle while W data
is owed (found as a deadlock), and a failed switch that ends before its
``VALID`` clear lands.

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
   * - ``mnt_slot`` with a draining commit that keeps its hold
     - a commit drains while ``pwr_req`` rises, the entry waits for the
       commit to let go of its channel and the drain waits for the ports the
       entry has closed, so neither finishes
     - ``mixed_found.sleep_in_commit_traffic``,
       ``mixed_ci.mixed_sleep_crossings``
   * - ``mnt_slot`` with a hold that does not wait for started chunks
     - a write chunk takes its first beat, a commit of its CS stops new
       chunks and holds the channel at once, drains and applies while the
       chunk's request is still outside the queue, so the chunk runs with the
       new settings
     - ``sys_port_unit.buffered_chunk_across_switch``

Mutants
-------

``dv/mutants/draw.py`` draws one-line faults into ``dv/mutants/mutants.tsv``.
The design files are grouped into 23 functional units (the clock gate, the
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

A draw can be aimed at one part of a file. ``--lines FIRST-LAST`` keeps only
the lines in that range, and ``--match REGEX`` only the lines whose code
matches the pattern. Lines are still picked with ``shuf`` among those left,
and only the rows already in that part count against ``--per-file`` or
``--per-unit``. We use it to draw for logic that a change adds to a file
that already has its rows.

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
     - one data row and one control row for each of these units, drawn
       once its own tests passed
   * - M51 to M59
     - ``draw.py --seed 4 --per-file 1``, on the design files without a
       row
     - one row for each file, with the classes still alternating within
       its unit. A reset value is flipped only where the file has no other
       mutable line (``els_rst_sync``). ``els_sched``, ``els_wbuf``,
       ``els_sync2`` and ``els_pred_sie`` have no line that an operator
       changes
   * - M60 to M69
     - ``draw.py --follow``, then ``draw.py --seed 5 --per-file 1``
     - one row for each file of the split training and register units
       without a row, drawn after the rows of the moved lines had followed
       them
   * - M70 to M75
     - ``draw.py --seed 6``
     - two rows for the tracker's tap moves in ``els_trk_cs`` and one for
       each new file of the ladder-probe tracker (``els_trk_ladder``,
       ``els_trk_loop``, ``els_trk_reading``) and for ``els_train_side``
   * - M76 and M77
     - ``draw.py --seed 6 --per-file 1``, on ``els_mnt_allow`` and
       ``els_train_window``
     - one row for the probe allowance, a unit of its own judged by
       ``chan_allow_unit``, and one for the training's window step
   * - M78 to M81
     - not recorded in the table
     - two rows in the acquisition logic of ``els_trk_loop`` and two in
       the full-precision offset of ``els_trk_cs``, committed before their
       run with the part named in the note
   * - M82 and M83
     - ``draw.py --seed 6 --per-file 1 --match
       'acq|window|settle|thresh|run'``, then ``--match 'pend|offset'``, on
       ``els_trk_cs`` and ``els_trk_loop``
     - one row for each of the two parts in the file that had none there.
       The only line of the offset in ``els_trk_loop`` that an operator
       changes is a reset value, so M83 flips it
   * - M84 to M97
     - ``draw.py --seed 7 --per-file 1`` (or ``2``), with ``--lines`` and
       ``--match`` aimed at one part at a time, and ``--logic data``, then
       ``--logic control``, for the firmware-write queue and ``TRK_LIMIT``
     - rows for the tracker and training logic of this release: the sleep
       cap (M84) and the acquisition starvation time (M85) in
       ``els_trk_cs``, the run on the mean (M86, M87) and the reversal
       clear (M88) in ``els_trk_loop``, the measurement job (M89 to M92)
       and the firmware-write queue (M93 to M95) in ``els_train`` and
       ``els_train_load``, and ``TRK_LIMIT`` (M96, M97) in
       ``els_regs_trk``. The new logic holds only three data lines that an
       operator changes (``cs_free``, ``code_write`` and the lane mask of
       ``TRK_LIMIT``), so 3 of the 14 rows are data

The class column of the first 30 rows was set again by the corrected rule,
and the note of each changed row says so. M04, M11, M21, M25 and M29 (reset
values of pointers, a CS index, a length and a position) became data, and
M24 (a one-bit response check) became control. With M51 to M59 the table
holds 25 data rows and 34 control rows. M06, M28 and M30 widen a declaration or a
part-select, which the corrected draw never does. Their status stands, and
their notes say that the draw would not make them.

The split of the scheduler and the shared buffer control moved six rows.
M06, M27 and M28 followed their unchanged text. M05, M11 and M12 went into
``els_fifo_ctrl`` with their ``rb_`` and ``wb_`` names changed to ``fc_``,
so they were moved by hand, noted, and run again there (all still killed).

The tracker and training changes of this release moved the lines of 20 rows (M13, M45, M49,
M50, M60, M63, M64, M65, M67, M69, M70, M74, M77 to M83). Every one kept its
text and followed it, and each was run again where it now stands, M83 aside.
No line was lost. With M84 to M97 the table holds 97 rows.

A row names the make test that should catch it, or one case of that test
(``NAME.CASE``) where the whole test is slow to fail. A mutant is judged only
against a test that passes on the unmutated tree. ``dv/mutants/run.py`` takes
this baseline from ``make test`` when the build folder holds its verdict for
the same seed and tree (every result is stamped with the seed and a hash of
the tree outside ``dv/mutants``), and otherwise runs the test on an unmutated
copy. It then applies each row to its own copy in the build folder, checks
that it elaborates, runs its test and records the status. The longest rows
start first, by their last time in the build folder or else by their test's
time. A run stops at its first failing case or at the first error of the
simulator (a failed assertion of a checker), because one failure decides the
verdict, and under ``make -j`` the runs share make's job slots. A case
listed in ``dv/known_failures.txt`` fails on the design itself, so it is left
out of the baseline and of every mutant run of its test, and judges no
mutant.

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
       by SymbiYosys with PDR, unbounded. With ``--top`` the miter compares an
       enclosing module instead, flattened with the mutated file, so that
       input sequences the enclosing module never gives the mutated one
       cannot show a difference. ``--quiet`` names inputs that are assumed
       low in reset and for ``--quiet-cycles`` cycles after it
   * - waived
     - neither killed nor proved, kept with its reason below. At most two
       rows of the table may be waived

``make mutants`` runs every row that is neither equivalent nor waived
against its test, with as many jobs as there are cores. It fails on a
survivor and on a row that could not be judged (error, timeout or
nobaseline).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Outcome
     - Rows
   * - gone (4)
     - M14, whose line left ``els_chan`` when the channel's maintenance
       adapter was replaced by ``els_mnt_arb``, M43, whose line left
       ``els_pred_eval`` when the offset mask moved to stage 3 (DR-61), M46,
       whose line went when the tracker moved to ladder probes, and M71,
       whose line went in the tracker's redesign of this release. Each was
       killed until then
   * - nobuild (1)
     - M69 swaps a case label of the verify for ``VS_EARLY``, a state the
       verify rewrite removed. Its text is back in ``els_train_verify``, so
       it follows it and is run, and it still does not elaborate
   * - killed (82)
     - M01 to M05, M07 to M13, M15 to M18, M20, M23, M24, M27, M31 to M42,
       M44, M45, M47 to M68, M70, M72 to M82, M84 to M97. M60 to M69 were
       drawn
       for the files of the split training and register units. M67 survived
       ``train_unit`` until ``train_unit.switch_waits_for_reference`` held a
       reference request across two switches, and its row now names that
       case. M75 survived ``trk_unit``, whose ladder never leaves out the
       rung of DQ4, and is killed by ``trk_probe_unit``, added for it.
       M52 survived ``top_dev_order``, which cannot see a reset released
       one edge early, and is killed by ``common_unit``, added for it.
       M15 and M34 hung every case of ``chan_path_unit`` until its
       watchdog, and M39 every case of ``sys_port_unit`` until its wait
       limit, for more than 20 minutes each. A run now stops at its first
       failing case, ``chan_path_unit`` fails a hung path at 25,000 cycles
       (its longest case ends near 9,700), and M39 runs only
       ``sys_port_unit.same_id_order``, so each of the three is killed in
       under two minutes.
       M50 was killed only after the tracker's testbench checked that at
       most one reference request per CS is in flight. Before that its
       fault made the testbench run without end, a wall-clock time-out. M10 was
       killed only after a test of the template read ports in reset was
       added, M13 only after the channel checker's clock-gate assertions
       were added, and M41 only after ``xip_unit.prefetch_two_ahead`` was
       added (a second prefetch step went back to the demand line and no
       test counted the lines of a depth-2 prefetch).
       M86 and M87 survived ``trk_unit``, which has no run value exactly at
       THRESH, and are killed by ``trk_acq_unit.mean_at_threshold``, added
       for them (a mean of exactly -0.75 tap, and one of 0.75 tap from an
       even and an odd error). M90 and M94 survived their first cases and
       are killed by ``train_unit.measurement_queue``, added for them:
       codes written while W is 0 queue no measurement, and a measurement
       queued behind a training reads busy. M95 survived
       ``train_unit.full_training_40ps`` and is killed by
       ``train_unit.busy_while_queued``. Every training row names one case,
       because ``train_unit`` failed as a whole when they were run (its
       bench did not yet drive the tracker's limit inputs).
       M89 counts the wait of the measurement job down instead of up, which
       cuts it from 8 cycles to 2. The tracker shows a firmware write in its
       edge estimates 5 cycles after it, so the zones stay those of the
       write even when a second write meets the job as it is taken, and the
       mutant survived both ``train_fw_measure`` cases that pass. It is
       killed by ``train_unit.fw_write_waits_for_estimates``, added for it,
       which checks the wait of 8 cycles before the decision state that the
       architecture gives the job (the first window read is asked for 5
       cycles after the job takes the CS, against at least 9). An output
       miter on ``els_train`` fails at depth 6, because the mutant reaches
       its decision state 6 cycles early, so it is not equivalent at any
       scope that holds the job.
       M92 inverts the condition under which ``els_train_load`` copies the
       sweep's CK and common window for ``TR_CK`` and ``TR_EYE``, so the
       copies follow the sweep in every cycle but the store. It survived
       ``train_unit.full_training_40ps`` and
       ``train_fail.train_deskew_range``, and is killed by
       ``train_fail.switch_after_failure_keeps_tr_eye``, added for it.
       That switch ends without a report, so the register block keeps
       ``TR_EYE`` and the case's own checks pass on the mutant. The kill
       comes from ``els_train_chk.a_eye_copies_at_store`` in the same run,
       which fires when the copies change outside a training's store
   * - equivalent, eqy (3)
     - M06, M28 and M30 widen a wire or a part-select whose value is
       truncated where it is used
   * - equivalent, output miter (4)
     - M22, M25, M26 and M29 change only the reset value of a register that
       is loaded before it is used. M22, M25 and M26 were proved again on
       the files of this release
   * - waived (3)
     - M83 sets the reset value of the loop's registered offset ``C - S``
       to all ones. The register is loaded from F in every cycle, so the
       value lasts one cycle after reset. ``trk_unit`` passes, including
       ``trk_unit.outputs_after_reset`` and
       ``trk_unit.load_exact_estimate``, added for it. The output miter on
       ``els_trk_cs`` shows a difference only in the edge estimates, in the
       cycle after a load or firmware write that arrives in the second cycle
       after reset, inside the lag that every test allows an event, and the
       register and training paths bring no load or write to the tracker
       that early. The miter that assumes neither arrives in the first two
       cycles after reset ran for 15 minutes without a counterexample or a
       proof and was stopped. This third waiver is over the limit of two and
       stands until that proof is made.
       M21 changes the reset value of the commit's CS index, which every
       commit loads before it acts. Proved equivalent on the earlier RTL, it
       is no longer so under the output miter of this release, because the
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

* ``.ci/run`` in a clean clone with an empty ``HOME`` on 386626d, the RTL
  of an earlier release with the tests and known-failure list of its CI: lint
  (both buffer builds), elaboration, every test, coverage, every proof task
  and every mutant row of the table, in one job pool of 8. It ran for
  1,800 s (30.0 minutes), with short test runs of other branches beside it
  for part of the time. Lint, elaboration, test, formal and mutants passed.
  Coverage failed on one cover point, ``els_regs_chk.c_hold_waits_for_chunks``,
  which asked for an open write chunk in the cycle before the commit's hold
  rose, a cycle the commit's own rule excludes. It was rewritten to the
  cycles the RTL can show, and ``cov-regs_unit`` then reached it 46 times.
* This release: ``.ci/run`` in a clean clone with an empty ``HOME`` on
  d84ee84 (the RTL of 02cbd75), on a machine shared with drift sweeps,
  layout and gate-level runs: every step passed in 3,740 s. Tests 607
  passed, 0 failed, 10 known failures. Coverage lines 99.1% (4,643 of
  4,686), branches 98.0% (1,787 of 1,824), 174 of 174 cover points. All 23
  proof tasks passed. Mutants 90 killed, 7 equivalent, 3 waived, 4 gone,
  1 that no longer builds.
* The previous release: ``.ci/run`` in clean clones with an empty ``HOME`` on
  39de2dc and on 93a49b5, both with the RTL of 00e2ff6, on a machine shared
  with other simulations. The first was stopped during its coverage step
  once the second had started. Lint, elaboration, all 23 proofs and every
  mutant row passed in it (85 killed, 7 equivalent, 3 waived, 4 gone, 1
  that no longer builds). The tests it reported failing were those with
  listed cases (``chan_path_unit``, ``top_page_end_pause`` and the drift
  runs); its case-level summary had not been printed when it was stopped.
  The second was not finished at hand-in, and the CI run of that release
  passed in 3,416 s.
* ``.ci/run`` again in a clean clone with an empty ``HOME`` on f9c100c, the
  code of the release before the previous one, on an otherwise idle machine: every step
  passed in 1,837 s (30.6 minutes).
* ``make synth``, ``make pnr`` and ``make gls`` on 02cbd75, whose RTL the
  later commits leave unchanged, as a new layout: 177,514 cells, 40,315
  registers, 4 register-file macros, 28,278 um2 and a worst setup slack of
  +12.3 ps in synthesis, on the path from a CS's active settings into the
  system port's write event count that the previous release had at
  +153.2 ps. The resume lead added about 2,600 cells, and synthesis of its
  first two versions gave +194.7 and +183.9 ps with the worst path in the
  tracker. No path through the lead's registers has less than +571 ps.
  Layout of the whole block with every net routed and no DRC violation,
  setup +498.3 ps (WC) and +747.2 ps (BC), hold +36.9 ps (WC) and +6.3 ps
  (BC). The routed netlist is proved equal to the RTL with the macros
  compared at their pins, leaves reset with every control output known and
  passes ``top_smoke``.
* The mixed sweep: the eight seeds of ``make test`` pass on this release.
  Seeds 1 to 52 (``make test-mixed_random STRESS=1 SEED=N``) passed on the
  previous release's RTL and were not run again.
* ``make model`` on this release: the three models pass and each of the 11
  planted faults is found, the maintenance slot in 3,995,617 states.
* ``pwr_probe`` at seeds 1 to 3 in the CI run above. Seeds 4 to 20 passed on
  the previous release and were not run again.
* Every configuration held to the drift target, outside ``make test``
  with ``dv/tests/drift/run_seeds.sh NAME:SEED ...`` or the ``_sN`` targets, and tabled by ``seed_figures.py``.
  ``drift_fixed``, ``drift_variable``, their flat-zone runs and
  ``drift_rate_change`` ran at seeds 1 to 8, ``drift_quarter`` at 1 to
  10, ``drift_rungs``, ``drift_wake`` and ``drift_sensor`` at 1, the
  two-device runs as the next item gives, and the rest at 1 to 4. Seed 1
  is the seed of ``make test``. Each row gives the bursts past 2 taps and
  the worst of each seed that failed, or the worst over all seeds where
  none did. The two-device rows give totals instead. Probes
  took at most 1.89% of channel time in the 100,000-cycle windows, and
  every shorter window kept to its bound. ``drift_set_noref`` took at most
  1.84% over each run, and one of its 30,000-cycle stretches reached 2.07%
  at seed 4, within that stretch's bound. No data miscompared, and every
  end check other than the strobe band passed, the device write logs and
  probe counts included.
  The two-device runs ran on this release's RTL. The other runs outside
  ``make test`` ran on 35c4327, the RTL before this release's page-end and
  live-code holds, which do not enter them: every two-device run repeated on
  both RTLs gave the same figures, and so did the seeds of ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 26 18 56

   * - Test
     - Seeds passed
     - Misses
   * - ``drift_fixed``
     - 1 to 8
     - none, worst -1.95
   * - ``drift_variable``
     - 1 to 6, 8
     - 7: 7 of 1,332 bursts, -2.08
   * - ``drift_fixed_flat``
     - 2 to 8
     - 1: 2 of 1,260 bursts, -2.39
   * - ``drift_variable_flat``
     - 1, 2, 4, 6 to 8
     - 3: 5 of 1,321 bursts, -2.15. 5: 5 of 1,336 bursts, -2.35
   * - ``drift_rate_change``
     - 2, 3, 5, 6, 8
     - 1: 10 of 1,218 bursts, +2.24. 4: 2 of 1,273 bursts, +2.75. 7: 18
       of 1,246 bursts, -2.18
   * - ``drift_two_devices``
     - 3, 5, 6, 12 to 14, 16 (of 1 to 16)
     - 9 seeds, 52 of 20,311 bursts, worst -2.52 (seed 8, CS2). Seed 1: 1
       of 1,261 bursts, -2.12
   * - ``drift_two_devices_signs``
     - 32 of 64
     - 32 seeds, 276 of 68,957 bursts, worst -3.86 (seed 46, CS2)
   * - ``drift_quarter``
     - 1, 2, 4, 6, 8 to 10
     - 3: 1 of 745 bursts, -2.31. 5: 1 of 751 bursts, -2.44. 7: 1 of 770
       bursts, -2.46
   * - ``drift_clk4``
     - none (1 to 86 run)
     - every seed, 2,762 of 65,036 bursts, worst -4.63 (seed 35, CS3),
       then -3.95 (seed 42) and -3.70 (seed 48)
   * - ``drift_clk4_offered``
     - none of 300
     - every seed, 10,853 of 236,097 bursts, worst -4.01 (seed 101, CS3),
       then -3.95 (seed 131) and -3.78 (seed 250)
   * - ``drift_clk4_offered_flat``
     - none of 58
     - every seed, 2,258 of 45,739 bursts, worst -3.45 (seed 14, CS1)
   * - ``drift_clk4_signs``
     - none of 64
     - every seed, 1,830 of 50,415 bursts, worst +3.84 (seed 47, CS1)
   * - ``drift_onset``
     - 3
     - 1: 1 of 1,274 bursts, -2.11. 2: 1 of 1,244 bursts, -2.39. 4: 9 of
       1,255 bursts, -2.17
   * - ``drift_residuals``
     - 1, 4
     - 2: 1 of 651 bursts, -2.17. 3: 1 of 639 bursts, -2.06
   * - ``drift_temp_step``
     - 1, 3
     - 2: 1 of 628 bursts, -2.07. 4: 9 of 621 bursts, -2.15
   * - ``drift_acq_busy``
     - 1 to 4
     - none, worst -1.75. The readings kept their gap bound at every seed
   * - ``drift_set_noref``
     - 1 to 4
     - none, worst -1.62
   * - ``drift_dpd_step``
     - 1 to 4
     - none after the wake, worst -1.50. Before the sleep, where the strobe
       is only reported, seed 4 had 20 of 504 bursts past 2 taps (-2.15)
   * - ``drift_tap28``, ``drift_tap52``
     - 1 to 4
     - none, worst -1.94
   * - ``drift_rungs``
     - 1
     - none, worst +1.46
   * - ``drift_wake``
     - 1
     - none, worst -1.11
   * - ``drift_sensor``
     - 1
     - none, worst -1.23

* ``make test-top_page_end_pause`` at seeds 1 to 3 on 02cbd75 (the RTL of
  this release): all 11 cases pass. ``top_page_end_short_sweep`` on the same
  stimulus, with ``PAGE_END_RESUME_AT_WORD=1`` for RTL without the lead:

  .. list-table::
     :header-rows: 1

     * - RTL
       - reads timed out at seeds 1, 2, 3 (of 240)
     * - 29586bf, the previous release
       - 21, 18, 17
     * - 975a824, lead, tail period after its words
       - 12, 10, 11
     * - 02cbd75, this release
       - 2, 3, 3

  On 02cbd75 the reference model promised 184, 186 and 178 reads, and every
  one ended OKAY. No read that completed on an older RTL times out on a newer
  one. On 29586bf the three short-limit cases fail as before, and
  ``chan_path_unit.page_end_customer_case`` ends with completions CUT 16, CUT
  1, CUT 0 and TIMEOUT 0.
* The clk/4 two-device sweeps of this release with ``run_seeds.sh``, on
  969a25d and 7310c5c, whose RTL is that of the previous release:
  ``drift_clk4_offered`` at seeds 1 to 300, ``drift_clk4`` at 17 to 86 and
  ``drift_clk4_offered_flat`` at 1 to 58. Every run missed on the strobe band
  alone, with no miscompare and probes at most 1.91% of channel time. The
  offered runs issued a transaction every 186 to 243 cycles (213 on
  average) and withdrew 107 to 277 offers each at the end of the run.
  ``drift_clk4`` seed 35 and ``drift_clk4_signs`` seed 47 gave their
  published figures again, and ``drift_clk4`` seed 1 and
  ``drift_clk4_offered`` seeds 1 and 101 gave the same figures on this
  release's RTL. The resume lead changes nothing there, because no drift
  run pauses RWDS or cuts a read.
* The two-device drift runs on 00e2ff6, the RTL of the previous release,
  with ``run_seeds.sh``: ``drift_two_devices_signs`` and ``drift_clk4_signs`` at
  seeds 1 to 64, ``drift_two_devices`` and ``drift_clk4`` at 1 to 16, and
  ``drift_clk4`` again at 35 and 42. Every run that missed failed on the
  strobe band alone, with no miscompare and probes at most 1.88% of channel
  time. At clk/2 the ``_signs`` runs issued a transaction every 151 cycles
  on average. At clk/4 they issued one every 211, because an offer that
  finds 8 in flight is dropped, so that sweep ran a lighter load than it
  offered.

  The same runs on 35c4327, before the RTL changes that 00e2ff6 merges,
  gave the same figures at every seed run on both (1 to 16 of each default
  run, 1 to 20 of ``drift_two_devices_signs``, 35 and 42 of
  ``drift_clk4``). There seeds 1 to 64 of the default runs missed at 44
  seeds at clk/2 (469 of 81,189 bursts, worst -3.25 at seed 63) and at
  every seed at clk/4 (2,146 of 48,404 bursts, worst -4.63 at seed 35).
* The window measurements, switch and wake verifies and exits held to their
  stated times (see ``train_fw_measure``, ``train_tset`` and ``pwr_relock``
  above). Measurements took 1,702 to 1,766 cycles at clk/2 against 3,520,
  2,854 to 2,918 at clk/4 against 5,376, and 3,166 at fixed latency 16 with
  HMIN 15 against 5,216. The verifies of ``train_tset``'s switches took 182
  to 188 cycles at clk/2 against 1,132 and 290 to 513 at clk/4 against
  1,654. In ``pwr_relock`` the first CS of a channel was verified within 553
  cycles of the end of its wake time against 1,564 and the second within 797
  against 3,128, and the exit took 2,184 cycles against 4,516.
  ``pwr_relock_long`` re-locked in 345 cycles against 1,204 with an exit of
  1,646 against 2,502.

Known issues
------------

Each line is an open item of this release and its reason. A test that fails
stays in the suite and is listed here and in ``dv/known_failures.txt``.

A line of ``dv/known_failures.txt`` gives the case (``NAME.CASE``), its
expected failure as a regular expression between slashes, and the reason.
``make test`` and ``make coverage`` count a listed case as a known failure
only when the expression matches the start of its failure message. The run
fails when a listed case fails in any other way, when it is missing from the
results of its test, or when its simulator exits with an error. A listed case
that passes is printed, so that it can be taken off both lists.

The end-of-window check of the drift bench evaluates every check before it
fails: models, data, strobe band, dropped transactions, the device write logs,
``TRK_PROBES`` against the PHY and the probe share. The message names each
failed check on its own line, and a message with more than one starts with
their count. A listed drift miss therefore passes as known only when the
strobe band is the one check that failed. The traffic, power, mixed and
training benches report their end checks in the same way.

The drift target holds the strobe of every read and write burst within
2 taps of the eye centre. The table gives each configuration held to it, the
seeds run (on the RTLs that What was run gives), the seeds that missed and the worst burst over
all of them, in taps from the eye centre. The runs beyond the seed of
``make test`` are listed under What was run.

.. list-table::
   :header-rows: 1
   :widths: 44 14 20 22

   * - Configuration
     - Seeds run
     - Missed at
     - Worst burst
   * - one device per channel, clk/2, fixed latency (``drift_fixed``)
     - 1 to 8
     - none
     - -1.95 (seed 4)
   * - the same in variable latency (``drift_variable``)
     - 1 to 8
     - 7
     - -2.08 (seed 7)
   * - flat edge zone, fixed latency (``drift_fixed_flat``)
     - 1 to 8
     - 1
     - -2.39 (seed 1)
   * - flat edge zone, variable latency (``drift_variable_flat``)
     - 1 to 8
     - 3, 5
     - -2.35 (seed 5)
   * - drift that stops, resumes and reverses (``drift_rate_change``)
     - 1 to 8
     - 1, 4, 7
     - +2.75 (seed 4)
   * - two devices per channel, clk/2, drift direction drawn per device,
       up to 8 in flight (``drift_two_devices_signs``)
     - 1 to 64
     - 32 seeds
     - -3.86 (seed 46)
   * - the same with every eye drifting late, up to 4 in flight
       (``drift_two_devices``)
     - 1 to 16
     - 1, 2, 4, 7 to 11, 15
     - -2.52 (seed 8)
   * - two devices per channel, clk/4, drift direction drawn per device,
       up to 8 in flight (``drift_clk4_signs``)
     - 1 to 64
     - every seed
     - +3.84 (seed 47)
   * - the same with a transaction offered with probability 1/150 in every
       cycle, held while 8 are in flight (``drift_clk4_offered``)
     - 1 to 300
     - every seed
     - -4.01 (seed 101)
   * - the same with every eye drifting late, up to 4 in flight
       (``drift_clk4``)
     - 1 to 86
     - every seed
     - -4.63 (seed 35)
   * - one device per channel, clk/4 (``drift_quarter``)
     - 1 to 10
     - 3, 5, 7
     - -2.46 (seed 7)
   * - drift that starts after the first acquisition (``drift_onset``)
     - 1 to 4
     - 1, 2, 4
     - -2.39 (seed 2)
   * - residual skews (``drift_residuals``)
     - 1 to 4
     - 2, 3
     - -2.17 (seed 2)
   * - sensor steps of 12 to 24 codes (``drift_temp_step``)
     - 1 to 4
     - 2, 4
     - -2.15 (seed 4)
   * - first acquisition under saturating traffic (``drift_acq_busy``)
     - 1 to 4
     - none
     - -1.75 (seed 4)
   * - stored sets without references (``drift_set_noref``)
     - 1 to 4
     - none
     - -1.62 (seed 1)
   * - deep power-down with a sensor step, after the wake
       (``drift_dpd_step``)
     - 1 to 4
     - none
     - -1.50 (seed 2)
   * - tap sizes of 28 and 52 ps (``drift_tap28``, ``drift_tap52``)
     - 1 to 4
     - none
     - -1.94 (seed 4)
   * - DQ0 and DQ7 rungs left out (``drift_rungs``)
     - 1
     - none
     - +1.46
   * - wake after 3 taps of unseen drift (``drift_wake``)
     - 1
     - none
     - -1.11
   * - drift that follows a temperature ramp (``drift_sensor``)
     - 1
     - none
     - -1.23

* The drift target is missed at one of the sixteen target runs of the
  tracker's fourth design. ``drift_fixed`` passes at every seed from 1 to 8
  (worst 1.95 taps), and ``drift_variable`` at every seed but 7, where 7
  bursts of CS2 reach 2.08 taps. The provisional rate, a window restart
  against A or V, a lower threshold after a window, a position step from
  the mean of both sides and a banked allowance did not lower the misses in
  the loop model, so none was built.
* ``drift_rate_change`` misses at three seeds of eight: 1 (10 bursts, +2.24
  taps), 4 (2 bursts, +2.75) and 7 (18 bursts, -2.18).
* ``drift_train_centre`` misses in 4 of 64 trainings. In two the estimate
  itself lies past 0.25 taps (+0.275 taps on the drift eye of seed 4, CS3,
  and -0.297 on seed 7, CS1), and in two the references keep the probes of
  its loop model past it (-0.407 taps on seed 6, CS0, and +0.306 on seed 7,
  CS3). Which trainings miss follows the draws of the noisy zones, which
  every training read takes, and at ``SEED=2`` the run misses in 2 of 64.
  The common reference error (the probes' centre less the estimate) reaches
  0.241 taps and exceeds the 0.1 tap of the error budget in 15 trainings.
  Most of it is the noise of the ladder
  reading taken from two reads per code. The rest comes from the reference
  rule, which reads the ladder at the two codes around each edge while the
  probes read at the rounding of ``E + K``, so an eye with one DQ left a
  whole tap off keeps a bias (-0.18 tap on the drift eye of seed 2, CS2). A
  rule that takes each reference at the code the probes settle on removed
  that bias but did no better over 384 trainings of a model (0.126 against
  0.117 tap rms, as it reads one code where the present rule reads two), so
  it was not built.
* The flat half-pass edge zone (TR-16), held to the same figures, misses at
  one seed of eight in fixed latency (seed 1, 2 bursts at 2.39 taps) and at
  two in variable latency (seeds 3 and 5, 5 bursts each, worst 2.35 taps).
  No number of reads places such an edge closer than a whole tap.
* Two devices per channel miss the drift target at both CK ratios. The
  figures below are the worst bursts seen over the runs of the table above,
  not bounds.

  At clk/2 the worst burst lies -3.86 taps from the eye centre (seed 46 of
  ``drift_two_devices_signs``, CS2). 32 of its 64 seeds miss, 0.40% of all
  bursts lie past 2 taps, and the worst burst of a seed has a median of
  2.0 taps and a 90th percentile of 2.54. Two unseen whole-tap steps fit
  between two readings of a CS there (one every 5,300 cycles within the
  allowance). With every eye drifting late the worst is -2.52 taps over
  seeds 1 to 16.

  At clk/4 (TR-4), measured against the same figures, the worst burst lies
  -4.63 taps off (seed 35 of ``drift_clk4``, CS3, every eye drifting late),
  with a reading every 8,000 to 10,000 cycles, and seeds 36 to 86 stay under
  it. Under the offered load of ``drift_clk4_offered`` every seed of 300
  misses, 4.60% of all bursts lie past 2 taps and the worst is -4.01 taps
  (seed 101, CS3). Seeds 151 to 300 stay under the worst of 1 to 150 (their
  own worst is -3.78). That load is more than the channels carry: with 8 in
  flight they issue a transaction every 213 cycles on average, so the
  offered load keeps them saturated for the whole run. With the sensor code
  held the worst over 58 seeds is -3.45.

  The loop model holds neither configuration within 2 taps with any of the
  remedies tried or with a banked allowance.
* The other configurations held to the drift target miss at some of their
  seeds too, as the table above gives: one device at clk/4 at seeds 3, 5
  and 7 of ten (worst 2.46 taps), the drift onset at three seeds of four,
  and the residual skews and temperature steps at two. The misses on the
  present RTL have not been traced. Those traced before had a whole-tap
  step in them that no reading had seen yet.
* ``.ci/run`` misses the half hour it aims at. It took 3,740 s on this
  release with drift sweeps, layout and gate-level runs sharing the machine,
  3,416 s on the previous release and 1,837 s (30.6 minutes) on the release
  before it on an otherwise idle machine with 8 cores, after two attempts (the drift
  repeats, then more repeats, the first-error stop of the mutant runs and
  the start order). The coverage step's Verilator runs of the tests come
  last and set the end. Meeting the half hour with a margin would take a
  coverage step chosen by a set cover over per-run coverage data, faster
  testbench models or more cores.
* After a long sleep in which the drift stopped, V keeps moving the
  estimate after the wake until a persistent error starts an acquisition.
  In the loop model this misses in 88 of 200 runs of two devices per
  channel at clk/2 within 20,000 cycles of the wake (none at one device).
  Starting an acquisition at a wake whose sleep reached the cap would cut
  this, and was not built.
* The window measurement of codes without references takes up to
  ``32 * T_pat + 64`` cycles (5,216 at fixed latency 16), so a wake of such
  codes is not covered by the 4,000-cycle re-lock budget. Only codes written
  by firmware with a known eye width whose measurement failed reach a wake's
  measurement. Codes written while W was 0 are kept as they are at a wake.
* Codes written by firmware after a reset, or to a disabled CS, are not
  measured (W is 0 or the CS is off) and stay untracked until a training
  or a set load, as the specification says.
* A read that never sees RWDS is cut at the 8-byte probe length before the
  RWDS timeout, so a window measurement of a silent device ends with
  ``DESKEW_RANGE`` rather than ``TIMEOUT``. It still fails, and after a
  load the CS is retrained.
* When S sits at code 0 or 255, the apply of the whole estimate moves REF
  by every whole tap of the pending offset although S cannot take them, so
  the centre estimate loses those taps. The specification states this rule,
  and a one-tap move at a code limit keeps the tap in the pending offset
  instead.
* Three mutant rows are waived, one over the limit of two: M83, a reset
  value of the tracker loop's offset register, is neither killed nor proved
  (see the mutation section).
* Between ``pwr_req`` falling and ``pwr_ack`` falling, verify reads and
  tracker probes look alike at the pins, so the rule that no probe is picked
  before ``pwr_ack`` falls is checked by assertion only in that interval.
* ``drift_starve`` runs at a PERIOD of 400 cycles, which asks for far more
  probes than the allowance pays for, so it now expects the probe count that
  the allowance allows rather than one probe per PERIOD.
* ``els_regs_chk.c_refuse_range`` counts the latency, wrap, page, timeout
  and wake-pulse rules together, because the commit checks them in one
  stage, so the plan's point of a refusal per rule is met only for the
  range group as a whole.
* The XIP and system port proofs are bounded and shallow (depths 16 and 11),
  and PDR gave no answer for either within several minutes. Runs of 15
  minutes aimed at depths 20 and 14 got one step past the task depths, with
  no failure. At depth 11 the system port completes only the first few
  writes, and the XIP task never evicts a valid line. Their unbounded
  counterparts are the checker assertions in simulation.
* Per-channel sleep is not offered: ``pwr_req`` puts every enabled device to
  sleep.
* The scheduler property for chaining order (DR-20) is bounded. Checked
  without the other ``bmc`` properties it holds to depth 28 in the
  ``chain`` task, past the depth of 25 that the case needs, and to depth 31
  in a run of 15 minutes. PDR gave no answer in 15 minutes.
* The power manager's progress bounds are checked to depth 60, on one
  channel and with environment bounds of one cycle. A run of 15 minutes
  reached depth 82 with no failure, and PDR found no proof in five minutes.
  Every step that waits on nothing outside the unit is proved to follow in
  the next cycle, unbounded.
* The splitter is proved unbounded on its own, with the room of a burst
  formed from the configuration as the specification gives it. Inside the
  scheduler, with the scheduler's own room and chaining, the CS# limit and
  the pieces of an entry are checked to depth 24 only.
* ``els_pwr_chk.a_ack_fall_awake`` now applies to enabled CS only. A
  disabled CS can be in the wake time of an ``MNT`` pulse when ``pwr_ack``
  falls, because ``MNT`` runs outside the handshake, and the proof found that
  case.
* The buffer proofs run the RAM on the free clock, and a full buffer is
  covered in simulation only (``c_full``), because reaching it takes 128
  cycles.
* Two-state random start: a register whose reset net already starts low is
  reset only at the first clock edge, so the system port checker does not
  judge that first edge.
* XIP reads accepted between the APB write to ``COMMIT`` and the commit's
  apply still decode with the old map, so firmware changes a region only with
  no traffic to it outstanding, as the specification says.
* Step 1 of training cannot measure taps per CK for a wide eye in the middle
  of the tap range at the shortest taps. In the PHY model only the late edge
  of the next beat and the early edge of the previous beat carry the beat
  length, and deskew codes 0 and 31 add 16 and 15 taps of reach. At 28 ps an
  eye wider than about 55% of a beat (the model's default eye is 80%), and at
  30 ps one wider than about 70%, fails with NO_CK at some centres (an 80%
  eye at centres 120 to 140 at 28 ps). ``train_mid_eye`` and
  ``train_step1_unit`` cover 55% eyes at 28 and 30 ps, and 150 trainings of
  55% eyes from 28 to 52 ps passed outside ``make test``. The specification
  states the limit with the step.
* Reads that end at a page end under a short CS# limit. A resume near the
  page end whose device pauses ``P`` beats right after its first data beat
  needs ``(G + P + 1)/2`` data periods, rounded down (Interface, Read data
  window and timeout). Where a CS# limit that a commit accepts leaves fewer,
  or a pause comes later in a burst and leaves the device closer to the page
  end than the lead allows for, a read can still end in SLVERR and
  ``ERR.TIMEOUT`` although no pause reaches ``TIMEOUT`` words. In
  ``top_page_end_short_sweep`` (``D`` 12 to 20, pauses of 2 to 22 beats after
  1 to 6 data beats, receive delay 10) 2, 3 and 3 of 240 reads a seed end so
  at seeds 1 to 3, each with a long pause right after the first data beat at a
  small ``D``. On the same stimulus the RTL before the lead timed out 21, 18
  and 17 reads. A burst that brings the page's last bytes after such a pause
  needs about that many periods whatever its start, because without the
  lead's room the device can only be clocked at the pace of the returned
  words.
* The TLM monitor checks the exact start of every resume, lead or none,
  only in tests that run one read of a CS at a time and set
  ``strict_resume``, which ``top_page_end_pause`` alone does. Elsewhere it
  checks that a burst that starts at no byte a read waits for is a lead of
  exactly ``G`` bytes, and ``els_seq_chk.a_lead_start`` checks every start.
* A code change of a CS that is decided shortly before a burst of that CS
  lets its CS# fall holds CS# high for a few cycles (Interface,
  Maintenance operations and commits). Only traffic bursts and register-write
  ops are held. Pattern reads and wake pulses never are, so the probe
  allowance, a probe's channel time and the stop of probes at a sleep entry
  are unchanged. The stated times that involve a register-write op (sleep
  entry, ``MNT`` and commit templates) were not derived again for the hold.
* ``els_chan_chk.a_live_codes`` sees firmware writes and loads from their
  decision, but an apply of the tracker's estimate only when it reaches the
  live codes. ``chan_unit.code_write_two_cycles_before_cs`` covers writes and
  loads, not applies.
* The maintenance arbiter still selects live codes for power-manager and
  ``MNT`` ops (register writes and wakes), which the sequencer no longer
  reads, since a register write takes the live codes itself and a wake pulse
  keeps the codes of the last burst. Synthesis removes that logic.
* A known failure is matched on the kind of its failure message, not on its
  figures, so a listed drift miss that grows still counts as known, and a
  listed case that passes is printed but does not fail the run.
