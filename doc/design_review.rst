Design review
=============

The architecture was reviewed against the customer requirements before any
RTL was written. Each finding below was shown with a concrete failing case,
and the design was changed as stated. A second pass over the revised plan
added DR-15 to DR-18. Tests are named by their ``make test-NAME`` target and,
after a dot, the test case. "Not yet run" means no test exercises the case in
this landing, usually because the unit is not built. Those entries also stand
in the known-issues list of the verification plan.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 29 28

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - An XIP line is invalidated when the AW is accepted. A fill that then
       wins the enqueue arbitration ahead of the write reads old data into a
       fresh, non-stale line, and every XIP read after B hits old data
     - high
     - invalidate at the write chunk's enqueue. Lines that are allocated,
       filling or being read become stale, serve their waiting readers and
       are freed after the last one
     - model ``xip_order`` and its early-invalidation fault run,
       ``xip_unit.invalidation_races``,
       ``addr_dec_unit.prefetch_and_invalidation``,
       ``traffic_xip.invalidation_races``
   * - DR-02
     - Single-byte writes to 0x100 and 0x101 are chained. The second byte is
       sent in the next data period, which is device word 0x102, so it lands
       at 0x103
     - high
     - chain only at an even byte join
     - ``sched_unit.odd_join_no_chain``, ``traffic_chain.odd_byte_joins``,
       ``chan_path_unit.odd_edges``
   * - DR-03
     - R1 runs, W2 is queued, and R3 (after W2's B, overlapping W2,
       contiguous with R1) is chained onto R1. R3 returns the data from
       before W2
     - high
     - a chain candidate needs an empty dependency row, and a chained write
       has no older overlapping read pending
     - model ``sched_pipe`` and its chain fault run,
       ``sched_unit.hazard_chain_blocked``,
       ``traffic_chain.read_write_read``
   * - DR-04
     - A 256-beat write at 0x003 capped at 1,024 bytes spans 129 buffer
       words of a 128-word buffer. It never completes and every later write
       hangs
     - high
     - caps and reservations count buffer words of the aligned span, and
       narrow beats are packed by address
     - ``sched_unit.buffer_word_caps``,
       ``sys_port_unit.long_unaligned_bursts``,
       ``traffic_chain.long_and_narrow_bursts``, ``bufs_unit.random_traffic``
   * - DR-05
     - ``pwr_req`` drops every READY while a write owes W beats, so the
       queue never drains. A prefetch queued after the drain check reaches a
       device in deep power-down
     - high
     - only AWREADY and ARREADY fall, the decoder closes to internal sources
       and the channel refuses ops to a sleeping CS
     - ``sys_port_unit.close_with_partial_write`` and
       ``addr_dec_unit.arbitration_random`` for the closing rules. The sleep
       case is not yet run
   * - DR-06
     - Deskew can only move a sample earlier, so every DQ passes at deskew 0
       and every window touches code 0, which counts as a failure
     - high
     - per-DQ edges from the strobe sweep, strobe 16 taps past the common
       centre, deskew ``16 + common - own`` and a confirming sweep
     - not yet run
   * - DR-07
     - In wrap mode, an INCR read of 0x000 to 0x047 is chained with a WRAP
       read at 0x048. The device continues linearly and the wrap's last
       bytes come from 0x080
     - high
     - never chain into or out of a device wrap command
     - ``sched_unit.wrap_chain_rules``, ``traffic_chain.wrap_mode_joins``,
       ``chan_path_unit.device_wrap``, ``chan_unit.device_wrap_and_xip``
   * - DR-08
     - After 200,000 cycles at clk/4 with 40 taps of drift, a switch to
       clk/2 loads the set from training time and reads wrong bytes with
       OKAY
     - high
     - a per-device drift term added to any loaded set, live codes written
       back to the set being left, and a short verify after the switch
     - not yet run
   * - DR-09
     - clk/4, latency 16, a 1 us CS# maximum and a 64-period timeout. A
       silent device is cut at the limit with no byte, and the splitter
       resumes at the same byte forever
     - high
     - the timeout count carries across resumed pieces, and a commit
       refuses limits and timeouts that cannot meet
     - ``top_no_rwds.top_no_rwds_slow``, ``chan_path_unit.never_toggles_cut``,
       ``chan_unit.never_toggles_slow``, ``regs_unit.commit_refusals``
   * - DR-10
     - Two probes per round at fixed latency 6 cost 2.25%, and clk/4 or two
       devices per channel cost up to 3.7%
     - high
     - one probe at a time holding CS# for CA, latency and one data period.
       The target is measured on one device per channel at clk/2, and other
       configurations are reported
     - not yet run
   * - DR-11
     - A tracker that probes at a guard band around the centre lets the
       strobe sit 3 taps off, or fails both probes together
     - medium
     - one up/down loop per edge, strobe at the midpoint, pending offsets
       applied at every burst boundary
     - not yet run
   * - DR-12
     - With a 35 ps nominal tap, 256 taps do not hold two beat boundaries at
       166 MHz at the short corner
     - medium
     - 40 ps nominal tap, boundaries of the same polarity wholly in range,
       and the model's insertion offset range stated
     - not yet run
   * - DR-13
     - Re-lock of two devices at latency 16 with up to 20 verify reads each
       takes 3,920 of the 4,000 cycles
     - medium
     - binary search over 8 taps, at most 9 reads per device
     - not yet run
   * - DR-14
     - After a reset during deep power-down the first access drives CS#
       and CK on a sleeping device
     - medium
     - every CS is treated as possibly asleep after reset, and enabling it
       sends the wake pulse and waits the wake time
     - firmware's wake through MNT in ``traffic_reset.reset_in_mid_traffic``
       and ``top_mnt.top_mnt_reg_wake``. The automatic wake is not yet run
   * - DR-15
     - Firmware changes a CS's latency and writes the device register while
       acknowledged posted writes are still queued. They run with a latency
       that no longer matches the device, or the device changes under them
     - high
     - a commit is one step per channel: hold new entries, drain, send the
       configuration template when COMMIT.SEND asks, then apply
     - ``regs_unit.commit_sequence``, ``top_latency.top_fixed_latency``
   * - DR-16
     - Writes whose W data has not arrived fill the channel queue. A master
       that sends W only after a read's R then hangs both ports
     - high
     - a write enters the queue per 512-byte chunk only once its data is in
       the write buffer, and B follows the last chunk. After ``pwr_req``,
       ARREADY falls only once accepted writes have their data
     - ``traffic_chain.write_data_withheld``,
       ``sys_port_unit.close_with_partial_write``
   * - DR-17
     - The tracker moves the strobe code right after a probe's CS# rises,
       before the probe's word has returned, so the probe's data is captured
       with the new code
     - medium
     - codes change only while both CS# are high and every emitted word has
       returned. A probe holds its codes until its word is back, and the
       default probe period is 2,200 cycles to stay under 2%
     - the code-change check of the PHY model in every top-level test. The
       probe case is not yet run
   * - DR-18
     - Enabling the predictor, or loading new tables, changes the prediction
       from which the pending offset is taken, so a freshly trained strobe
       is moved by the whole prediction
     - medium
     - every live code and stored set keeps the sensor code it was aligned
       at. After an enable or a table load the reference predictions are
       recomputed from those codes before any offset is applied
     - not yet run
