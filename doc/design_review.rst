Design review
=============

The architecture was reviewed against the customer requirements before any
RTL was written. Each finding below was shown with a concrete failing case,
and the design was changed as stated. A second pass over the revised plan
added DR-15 to DR-18, a review of the changes made while the RTL was
written added DR-19 to DR-33, and a review of the plan for training, stored
sets, tracking, prediction and power management added DR-34 to DR-53. A
review of the tracker, maintenance arbiter, power manager, stored sets and
predictor RTL before tape-out added DR-54 to DR-68, and a review of the 1.1 release's RTL added DR-69 to DR-77, and cases those repairs left open added DR-78 to
DR-81. A review of the redesigned tracker (ladder probes and one drift rate per CS) added TR-1 to TR-5, a review of its drift logs and of the revised plan added TR-6 to TR-16, and a read of the third design's RTL and logs with a review of the plan that followed added TR-17 to TR-21. Tests are named by their ``make test-NAME`` target and,
after a dot, the test case. Other runs are named by their make target.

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
     - ``sys_port_unit.close_with_partial_write``,
       ``addr_dec_unit.arbitration_random``,
       ``pwr_entry.partial_write_at_request``,
       ``pwr_entry.request_after_prefetching_hit``
   * - DR-06
     - Deskew can only move a sample earlier, so every DQ passes at deskew 0
       and every window touches code 0, which counts as a failure
     - high
     - per-DQ edges from the strobe sweep, deskew ``16 + common - own`` and
       a confirming sweep. The strobe sits at the common centre, because the
       sweep runs at deskew 16 (DR-34)
     - ``train_unit``, every full training checks each DQ at its eye centre,
       ``train_modes.train_skew_limits``, ``train_fail.train_deskew_range``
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
     - ``train_tset.tset_dr08``, ``train_tset.tset_switch``
   * - DR-09
     - clk/4, latency 16, a 1 us CS# maximum and a 64-period timeout. A
       silent device is cut at the limit with no byte, and the splitter
       resumes at the same byte forever
     - high
     - the timeout count carries across a resume that gets no byte, and a
       commit refuses limits and timeouts that cannot meet. A resume at a
       page end runs on until its count reaches ``TIMEOUT`` (DR-78)
     - ``top_no_rwds.top_no_rwds_slow``, ``chan_path_unit.never_toggles_cut``,
       ``chan_unit.never_toggles_slow``, ``regs_unit.commit_refusals``
   * - DR-10
     - Two probes per round at fixed latency 6 cost 2.25%, and clk/4 or two
       devices per channel cost up to 3.7%
     - high
     - one probe at a time holding CS# for CA, latency and one data period.
       The target is measured on one device per channel at clk/2, and other
       configurations are reported. Since TR-4 a probe reads four data
       periods, and the probe allowance of TR-10 bounds the share
     - ``drift_fixed.drift_fixed_latency``,
       ``drift_variable.drift_variable_latency`` (probe share measured),
       ``drift_clk4.drift_quarter_clock`` (reported, a known issue)
   * - DR-11
     - A tracker that probes at a guard band around the centre lets the
       strobe sit 3 taps off, or fails both probes together
     - medium
     - one loop per edge, strobe at the midpoint, pending offsets applied at
       every burst boundary. Since TR-1 and TR-7 a ladder probe reads each
       edge and the strobe follows one centre estimate
     - ``trk_unit.loop_readings``, ``trk_unit.follows_drift``,
       ``drift_fixed.drift_fixed_latency``
   * - DR-12
     - With a 35 ps nominal tap, 256 taps do not hold two beat boundaries at
       166 MHz at the short corner
     - medium
     - 40 ps nominal tap, boundaries of the same polarity wholly in range,
       and the model's insertion offset range stated
     - ``train_time`` at 28, 40 and 52 ps, ``train_step1_unit``,
       ``train_modes.train_low_window``
   * - DR-13
     - Re-lock of two devices at latency 16 with up to 20 verify reads each
       takes 3,920 of the 4,000 cycles
     - medium
     - binary search, at most 9 reads per device, and both wake timers of a
       channel run together (DR-39). Since TR-5 the verify reads ladder
       probes, still within 9 reads per device
     - ``pwr_relock`` at 28, 40 and 52 ps, ``pwr_unit.parallel_wake_relock``
   * - DR-14
     - After a reset during deep power-down the first access drives CS#
       and CK on a sleeping device
     - medium
     - every CS is treated as possibly asleep after reset, and enabling it
       sends the wake pulse and waits the wake time
     - ``pwr_reset.reset_in_deep_power_down``, ``top_reset.top_reset_sleep``,
       ``traffic_reset.reset_in_mid_traffic``, ``pwr_unit``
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
       default probe period is 2,400 cycles to stay under 2% (DR-33). The
       reset period is now 3,000 cycles, and the probe allowance bounds the
       share (TR-10)
     - the code-change check of the PHY model in every top-level test, and
       its probe-return check in the drift tests
   * - DR-18
     - Enabling the predictor, or loading new tables, changes the prediction
       from which the pending offset is taken, so a freshly trained strobe
       is moved by the whole prediction
     - medium
     - every live code and stored set keeps the sensor code it was aligned
       at. After an enable or a table load the reference predictions are
       recomputed from those codes before any offset is applied
     - ``drift_rules.drift_enable_keeps_strobe``, ``trk_unit.reference_wait``
   * - DR-19
     - A write held for the same-ID rule has its words in the write buffer, while a later write of another ID to the same channel is queued first and pops the held write's words
     - high
     - a held write is held at the AW stage, before any of its W data enters a buffer, and chunk requests leave each channel in the order of their words
     - ``sys_port_unit.held_write_keeps_buffer_order``, ``top_review.top_held_write_data``
   * - DR-20
     - An INCR read contiguous with the first piece of a linear-mode wrap is chained behind it, so the wrap's second piece lands after the other read's words
     - high
     - a chain candidate is the next piece of the running entry, or another entry's first piece only when the running piece is its entry's last
     - ``sched_unit.linear_wrap_order``, ``top_review.top_linear_wrap_join``
   * - DR-21
     - A pause late in a read leaves bytes owed after the last planned period, and waiting for the returned words would stop CK with CS# low or break the CS# limit
     - high
     - further periods only while bytes are owed in the burst's own page, otherwise the burst ends and the piece completes short and resumes. A resume burst clocks on while any of its bytes is missing inside the page (DR-74), and holds CK at the page end while its words are in flight (DR-78). The timeout counts from the latency actually used
     - ``chan_path_unit.late_pause_cut``, ``chan_path_unit.short_silent_piece_variable``, ``chan_path_unit.resume_without_progress``
   * - DR-22
     - A piece marked last is cut mid-word. Its partial word is pushed, and the resume pushes the same word again, so every later read of the channel is shifted
     - high
     - a word is pushed only when the entry owes no further byte in it. A kept word is reserved again by the next piece
     - ``chan_path_unit.cut_last_piece_keeps_word``
   * - DR-23
     - A piece chained behind a cut piece clears the carried partial word of the cut entry, and a piece chained behind a timeout inherits the timeout
     - medium
     - only the receiving piece takes the burst's short result. Pieces chained behind it complete as a cut with no byte and keep their entries healthy
     - ``chan_path_unit.chained_behind_cut``, ``chan_path_unit.chained_behind_timeout``, ``chan_unit.chained_cut_and_timeout``
   * - DR-24
     - A non-last piece that ends on a word boundary keeps the full word, so the next piece reserves fewer words than it pushes
     - medium
     - same push rule as DR-22
     - ``chan_path_unit.wrap_pieces_word_aligned``
   * - DR-25
     - A commit sends the configuration template and is then refused, leaving the device at a latency the controller does not use
     - medium
     - the commit is checked first. A refused commit sends nothing and never holds the channel
     - ``regs_unit.refused_commit_sends_nothing``
   * - DR-26
     - A commit that moves a region leaves XIP lines filled under the old map, which then hit with wrong data
     - medium
     - an applied commit that changes BASE, SIZE_LG or EN marks every XIP line stale
     - ``regs_unit.xip_flush_on_remap``, ``xip_unit.commit_flush``
   * - DR-27
     - MNT sends a sleep or configuration template to a device with posted writes still queued
     - medium
     - MNT is refused with PSLVERR for a CS that is enabled or has a commit pending. An enabled device is reconfigured through a commit with SEND
     - ``regs_unit.mnt_refused_on_enabled_cs``, ``top_rules.top_mnt_refused``
   * - DR-28
     - A write handed to the sequencer early leaves the queue, and a younger read of its bytes chains onto the running read
     - medium
     - an unchained op is handed over only once the running burst has ended, and the scheduler never chains onto a burst older than its last hand-off
     - ``sched_unit.write_handoff_chain``, ``top_review.top_promoted_write``
   * - DR-29
     - A burst cut at ``P`` periods holds CS# low for ``P*K + 1`` cycles, one cycle over the limit
     - low
     - at most ``(CS_MAX - 1) / K`` periods per burst
     - ``chan_path_unit.cs_limit_exact``
   * - DR-30
     - A commit with a wake pulse longer than the CS# limit lets a wake break the limit
     - low
     - the commit is refused when ``WAKE_PULSE >= CS_MAX``
     - ``regs_unit.commit_refusals``, ``top_rules.top_commit_wake_timeout``
   * - DR-31
     - An odd-start piece is counted with its dropped byte, so its resume skips one byte
     - low
     - a piece runs ``(A[0] + N + 1) / 2`` periods and counts only bytes of its own range
     - ``chan_path_unit.odd_start_pieces``
   * - DR-32
     - A timeout of zero has no defined outcome
     - low
     - the commit is refused when ``TIMEOUT`` = 0
     - ``regs_unit.commit_refusals``, ``top_rules.top_commit_wake_timeout``
   * - DR-33
     - A probe period of 2,200 cycles puts probes at exactly 2.0% of channel time
     - low
     - default probe period 2,400 cycles (1.8%), since replaced by a period
       of 3,000 cycles and the probe allowance (TR-10)
     - ``drift_fixed.drift_fixed_latency`` and
       ``drift_variable.drift_variable_latency``, which fail when probes take
       more than 2% of channel time
   * - DR-34
     - Training step 4 sets the strobe 16 taps past the common centre, but step 3 already swept at deskew 16, so every DQ is sampled 12 to 16 taps late and training reports success
     - high
     - strobe at the common centre, deskew ``16 + common - own``
     - ``train_unit`` full trainings, ``train_time``
   * - DR-35
     - A probe, training read or commit verify granted for a CS under the power manager's block holds the single maintenance slot, so the wake op of the other CS never runs and ``pwr_ack`` never falls
     - high
     - the arbiter never grants a blocked requester except the power manager, a due probe is withdrawn, training and ratio commits wait for the wake, and sleep entry waits for every training, verify or switch
     - ``train_unit.blocked_cs_not_granted``, ``trk_unit.withdrawn_probe``, ``pwr_unit.entry_waits_for_training``, ``pwr_entry.request_with_training_running``
   * - DR-36
     - A wake verify fails and its retraining fails too, yet the old codes stay VALID and reads return wrong bytes with OKAY
     - high
     - the live VALID and the VALID of the loaded set are cleared, and WAKE_ERR is set
     - ``train_unit.wake_retrain_fail_clears_valid``, ``train_unit.switch_retrain_fail_clears_valid``, ``train_tset.tset_retrain_fails``
   * - DR-37
     - A CS disabled for a long time and enabled again uses drifted codes without any check
     - high
     - an enable of a CS with tracked VALID codes applies the pending offset and runs the short verify first
     - ``pwr_unit.enable_with_verify``, ``regs_unit.commit_wake_and_switch``
   * - DR-38
     - Probes that wait for idle slots move each edge less than one tap per 5,000 cycles, so the strobe falls behind the drift
     - high
     - probe due times on a fixed grid, a starvation default of 256 cycles, and edge loops that carry a rate so a steady drift is followed faster than one tap per result. Since TR-1 one rate V per CS carries the estimate
     - ``trk_unit.probe_grid``, ``trk_unit.follows_drift``, ``drift_fixed.drift_fixed_latency``, ``drift_variable.drift_variable_latency``
   * - DR-39
     - The two devices of a channel wake one after the other, so the second wake time falls inside the first device's re-lock budget
     - high
     - both wake pulses back to back, both wake timers together, then both verifies
     - ``pwr_unit.parallel_wake_relock``, ``pwr_relock``
   * - DR-40
     - The verify corrects one edge only and searches 8 taps, so a drift of 10 taps during a long wake time always retrains
     - medium
     - a binary search over 32 taps that shifts both edges and the strobe, counted into the drift term. Since TR-5 and TR-15 ladder probes measure both edges, and each move goes into F
     - ``train_unit.wake_verify_shifts_late``, ``train_unit.wake_verify_shifts_early``
   * - DR-41
     - A short pattern read with no RWDS toggle never completes
     - medium
     - none needed: every read, pattern reads included, ends on the RWDS timeout, and a pattern read's timeout fails its training or probe without setting ERR.TIMEOUT
     - ``train_fail.train_timeout``
   * - DR-42
     - The edge estimates come from the common window measured before deskew, so the tracked eye starts narrower than MIN_EYE and retrains without end
     - medium
     - the edges start at the strobe plus and minus half the narrowest per-DQ window. Since TR-6 the window step of training measures W and both references
     - ``train_unit.edges_from_window``
   * - DR-43
     - A CS# maximum just above the commit's floor cuts every 16-byte training read
     - medium
     - a cut training read counts as a failing read, and the specification states the CS# maximum training needs
     - ``train_cs_floor``
   * - DR-44
     - A probe result that moves an edge and takes a pending predicted step moves the strobe two taps
     - medium
     - one move per update: either the midpoint follow or the pending step. Since TR-7 the strobe follows the rounding of the centre estimate, one tap per update
     - ``trk_unit.moves_follow_rounding``, assertions ``a_one_action`` and ``a_strobe_one_tap``
   * - DR-45
     - A sensor step in the middle of training stores codes under the wrong alignment code
     - medium
     - the alignment code is taken when step 1 ends, before the strobe sweep
     - ``train_unit.align_at_step3``
   * - DR-46
     - A ratio commit taken while the same CS trains mixes the two ratios in one sweep
     - medium
     - training latches its ratio, and a commit of a training CS waits
     - ``train_unit.training_keeps_ratio``, ``regs_unit.commit_wake_and_switch``
   * - DR-47
     - A sensor valid held high takes every predictor slot, so reference requests are never answered
     - medium
     - ``temp_valid`` is a one-cycle strobe, a sensor code takes its own cycle and requests use the free cycles
     - ``pred_rtl_unit.sensor_first``, ``pred_unit.pred_arbitration``
   * - DR-48
     - A prediction arriving between a load and its reference answer is taken against the old reference
     - low
     - the pending offset stays 0 until the answer
     - ``trk_unit.reference_wait``
   * - DR-49
     - The write-back at a ratio switch drops a pending offset not yet applied
     - low
     - the whole pending offset is applied before the write-back
     - ``train_unit.switch_applies_pending``, ``train_unit.switch_waits_for_reference``
   * - DR-50
     - A probe in flight when firmware writes the codes moves the new code
     - low
     - a probe result is dropped after a reload, and a firmware write takes the latest prediction as its reference
     - ``trk_unit.reload_at_take``, ``trk_unit.firmware_reference``
   * - DR-51
     - Sets restored by firmware after a reset carry a drift term relative to a drift accumulator that restarted at 0
     - low
     - firmware writes the saved DRIFT minus the saved accumulator, as the specification states
     - ``train_restore``
   * - DR-52
     - A full training needs up to 251 pattern reads, not the 220 of the budget
     - low
     - budget of 260 reads, and the neighbouring beat searched only where it can be. The repeated reads of TR-2 raise it to 289. The bound is now 291 reads, 259 of 16 bytes and 32 of 8 bytes (specification, Read budget)
     - ``train_time`` counts the reads
   * - DR-53
     - Confirm-sweep deskew codes below 0 wrap to 30 or 31 and shift the midpoint
     - low
     - a swept offset counted only while both of its codes stayed in 0 to 31. Since TR-2 the confirming sweep moves the strobe and holds the deskew codes, so no swept deskew code leaves 0 to 31
     - ``train_unit.confirm_sweep_clamped``
   * - DR-54
     - A probe waits for the arbiter behind a long training of the other CS,
       and firmware clears ``TRK_CFG.EN``, sets ``PERIOD`` to 0 or disables the
       CS meanwhile. The probe still runs afterwards and its result moves the
       edges of a CS that is not tracked (``els_trk.v``, withdraw term)
     - wrong behaviour in a corner
     - fixed. A waiting probe is withdrawn when its CS stops tracking, as it is
       when the power manager blocks the CS
     - ``trk_unit.untracked_probe_withdrawn``
   * - DR-55
     - ``PERIOD`` written from 4000 to 40 while the grid runs. The next probe
       comes only when the count of the old period has run out, up to 4000
       cycles later (``els_trk_cs.v``, period counter)
     - wrong behaviour in a corner
     - fixed. A count at or above the new period restarts the grid at that
       period
     - ``trk_unit.shortened_period``
   * - DR-56
     - The pending offset is a 19-bit subtract, and in the same cycle it feeds
       the add of the moved strobe, edges and reference and then the clamp to 0
       to 255 (``els_trk_cs.v``, predicted moves)
     - timing risk
     - fixed. The one-tap moves are formed from registers and only selected by
       the offset's sign, and a whole offset is registered and moved in the
       next cycle
     - ``trk_unit``, ``drift_sleep``, ``pwr_sparse``
   * - DR-57
     - An edge update chains the 6-bit rate add and its limit with the 13-bit
       position add and the range check in one cycle (``els_trk_cs.v``, edge
       loops)
     - timing risk
     - none. The adds are 6 and 13 bits wide, about 1.8 ns on the slow corner.
       If synthesis shows less slack, the two limited rates can be formed from
       the rate register ahead of the edge cycle
     - ``make synth``, which leaves no negative slack in the whole block
   * - DR-58
     - ``PRED_CTRL.EN`` rises in the last cycles of a wake time. The apply
       pulse finds the tracker's reference request out, the tracker defers the
       whole offset until the answer, and the verify is granted at once and can
       read the codes before the offset lands (``els_pwr_cs.v``, apply state)
     - wrong behaviour in a corner
     - fixed. After the apply pulse the power manager waits until the tracker
       of the CS owes no whole offset (``dt_applied``) before it asks for the
       verify, for at most 64 cycles
     - ``pwr_unit.verify_waits_for_offset``,
       ``trk_unit.apply_reported_after_move``, ``pwr_wake``, ``pwr_relock``
   * - DR-59
     - The slot offer and every ready of the maintenance arbiter depend on the
       requesters' valids, ``pm_block`` and the scheduler's ready in the same
       cycle, so paths run from the tracker through the arbiter into the
       scheduler and back (``els_mnt_arb.v``, withdraw and ready terms)
     - timing risk
     - changed. The slot fields are registered at the
       offer, and a block of the CS ends an offer one cycle later, so
       ``pm_block`` reaches neither the scheduler nor a ready. The offer still
       follows its owner's request in the same cycle, because the tracker
       drops a waiting probe by itself (DR-54) on conditions the arbiter does
       not see. ``ma_valid`` and the readies are the offer state and the
       owner's request, and a probe now waits at most one cycle longer
     - ``formal/mnt_arb`` prove and cover, ``chan_unit``, ``top_mnt``,
       ``make synth``, which leaves no negative slack in the whole block
   * - DR-60
     - Each channel reads a whole stored set through an 8-to-1 mux of flops
       addressed by its own index, a combinational path from the channel back
       into the channel (``els_tset.v``, channel reads)
     - timing risk
     - fixed. The channel read data is registered. A switch sets the index
       when it starts and keeps it through the apply and the write-back, so
       the set read finds the set there and the switch needs no added cycle
     - ``regs_unit.stored_sets``, ``train_tset``, ``train_modes``,
       ``top_smoke``, and ``a_read`` of the stored-set checker
   * - DR-61
     - In the fourth predictor stage the LG read from the segment RAM drives
       the mask shifter, the AND with the code and the 18x11 multiply
       (``els_pred_eval.v``, offset and first product)
     - timing risk
     - fixed. LG is held in 64 x 4 flops written with the table, and ``d`` is
       masked in stage 3 from the index register. Stage 4 holds the C2 read
       and the multiply, and the latency stays at 9. In
       ``make synth-unit-els_pred`` the worst path into the first product starts at ``d`` with
       +590 ps, where it started at the LG read with +574 ps, and the new
       stage 3 path keeps more than +1,703 ps
     - ``pred_rtl_unit`` (all 1,024 codes bit-exact), ``pred_unit``,
       ``make synth-unit-els_pred``
   * - DR-62
     - The C1 and C0 sums are three-operand adds followed by two signed
       compares for the saturation in the same stage (``els_pred_eval.v``, u
       and y terms)
     - timing risk
     - fixed. Both sums are 19 bits wide and cannot wrap, so the saturation
       takes the overflow from the sum's bits above the result width, which
       gives the compares' result for every sum. ``make synth-unit-els_pred`` builds both adds
       as ripple adders and leaves +1,436 ps on ``u`` and +1,129 ps on ``y``
       (+1,377 ps and +1,427 ps with the compares)
     - ``pred_rtl_unit``, ``pred_unit``, ``make synth-unit-els_pred``
   * - DR-63
     - The RAIL read from cell 1 forms the address of cell 2 in the same cycle,
       a RAM-to-RAM path (``els_pred_sie.v``, cell 2 address)
     - timing risk
     - checked, no change. Both cells are flops, also with the RAM macro
       selected, which only takes 128 x 64 arrays. ``make synth-unit-els_pred``
       leaves +1,693 ps on the cell 2 read after the changes of DR-61 and
       DR-62 and more than +1,712 ps before them, so the stage split is kept
     - ``make synth-unit-els_pred``
   * - DR-64
     - The per-channel op arbiter state of the power manager is declared as an
       array of registers rather than a vector (``els_pwr.v``, op port)
     - style
     - fixed. The state is one vector with a two-bit field per channel
     - ``pwr_unit``, ``formal/pwr``
   * - DR-65
     - Some tracker assertions restate the line they check and cannot fail on
       their own (``a_retrain_on_err``, ``a_take_keeps_grid``), and
       ``c_rate_limit`` covers only the upper rate limit, because the
       disjunction binds inside the consequent
     - style
     - fixed. ``a_retrain_after_err`` and ``a_retrain_per_err`` check each
       request against the error pulses raised with ``AUTO_RETRAIN``, a grid
       model in the checker drives ``a_due_at_expiry`` and
       ``a_due_only_at_expiry``, and ``c_rate_top`` and ``c_rate_bottom``
       cover both rate limits. Each new assertion fired on a planted fault
     - ``trk_unit``
   * - DR-66
     - No tracker assertion ties ``ERR.TRK_ERR`` to ``L - E`` below
       ``MIN_EYE``, or the probe, fail and starved counters to the probes
       issued and their results
     - style
     - fixed. ``a_trk_err_min_eye`` and ``a_trk_err_from_update`` tie the
       error to W below ``MIN_EYE``, and ``a_probes_count``,
       ``a_fails_count`` and ``a_starved_count`` tie each counter to its
       events. Each fired on a planted fault
     - ``trk_unit``, which also compares the counters with its model
   * - DR-67
     - Predictor and stored-set assertions that restate the code
       (``a_sensor_at_once``, ``a_sensor_only_code``, ``a_reload_rise``, and
       ``a_read`` of the stored sets)
     - style
     - fixed. The sensor assertions check each answer against the checker's
       model of the codes in flight (code, latency, and the drop on a
       disable), ``a_reload_rise`` checks against the checker's copy of the
       enable, and ``a_read`` checks a channel's read against the last record
       that channel wrote to the set. Each fired on a planted fault
     - ``pred_unit``, ``pred_rtl_unit``, ``regs_unit``
   * - DR-68
     - The stored-set checker spells the index widths as literals (2 and 3
       bits, word bits 4 to 2) rather than with the shared widths
     - style
     - fixed. The widths come from ``TSET_IDX_W``, ``NUM_CH`` and
       ``REG_TSET_STRIDE``
     - ``regs_unit``
   * - DR-69
     - CS0 on a strict eye, variable latency 4, ``CS_MAX`` 147, probes that take burst boundaries and a queue of 176-byte reads. A read cut at the CS# limit inside a buffer word is followed by a probe, then by its resume. The probe's bytes pass through the read path's single assembly word and clear it, so the resume returns zeros for the bytes the first piece delivered, with OKAY
     - high
     - ops bound for the comparator (probes, training, verify and window-measurement reads) leave the assembly word, its error bit and its fresh flag alone. No other op reaches the word between a cut and its resume
     - ``chan_path_unit.pattern_read_keeps_cut_word``, ``top_read_resume`` (probes and trainings between pieces of system reads, XIP fills and wrap pieces), ``els_rdp_chk.a_cut_word_kept``
   * - DR-70
     - CS0 trained at clk/2 and no VALID set at clk/4. An XIP read of 256 beats waits with ``xip_rready`` low while a COMMIT switches CS0 to clk/4, whose training fails. The read's later line fills were checked only when the read was accepted, so they run at clk/4 with the clk/2 codes and return wrong data with OKAY. A system read held behind its ID and a write waiting for its data do the same
     - high
     - the decoder checks EN and VALID again when a read, fill or write chunk reaches its queue and answers SLVERR for an unusable CS. A commit first stops new write chunks of the channel and waits until every chunk whose data has started is queued, so that chunk runs with the old settings. A failed switch ends only once VALID reads 0
     - ``traffic_ratio_fail``, ``xip_unit.refused_fills``, ``sys_port_unit.buffered_chunk_across_switch``, ``regs_unit.commit_waits_for_started_chunks``, ``addr_dec_unit`` refusal cases, assertions of ``els_addr_dec_chk`` and ``els_sys_port_chk``, the maintenance-slot model
   * - DR-71
     - Tap size 28 ps (107 taps per beat) and a 55% eye with its early edge between about 88 and 114. Step 1 needed the late edges of the intended and next beats or the early edges of the intended and previous beats, and neither pair lies in 0 to 255, so the training ends in NO_CK, also when a wake or enable retrains
     - high
     - step 1 reads the next beat with every deskew code at 0 and the previous beat at 31, which gains 16 and 15 taps of reach, and its neighbour sweeps run on a grid that ends at code 255 or 0. Wider eyes at the shortest taps still fail, as the known issues say
     - ``train_step1_unit``, ``train_mid_eye``, ``train_time_28`` and the other training timings
   * - DR-72
     - Firmware codes written after reset (W = 0, no references) on a CS, then one sleep cycle. The wake sends the CS to the window measurement, which cannot pass with W = 0, then to a full training that fails on the default eye, so the CS loses VALID and answers SLVERR
     - high
     - a wake, switch or enable keeps codes without references and without an eye width as they are, untracked, and reports nothing
     - ``pwr_untracked``, ``pwr_fw_codes``, assertions of ``els_train_chk``
   * - DR-73
     - Both sets of CS0 saved, reset, restored, the CS enabled at clk/4 and switched back to clk/2. The enable's write-back stores the reset's codes, which are not VALID, over the restored clk/2 set, and the switch back trains in full
     - medium
     - a write-back of live codes that are not VALID leaves the set as it is
     - ``train_restore_back``, ``train_restore_switch``, ``train_restore``, ``els_train_load_chk``
   * - DR-74
     - A read of a CS that has a pause of one data beat then ten beats in every burst, with ``TIMEOUT`` 12. Each piece shorter than the receive delay ends before its pause has come back, the count carries across every resume, and after four bursts the read gets SLVERR although no pause reaches 12 words
     - high
     - a burst that resumes a piece clocks on while any of its bytes is missing and the device stays inside the page. Every burst starts its count at zero, except a resume after a resume that got no byte
     - ``chan_path_unit.short_piece_pause``, ``chan_path_unit.resume_trailing_words``, ``top_rwds_short_pause``, ``els_rdp_chk.a_carry_from_empty_resume``, ``els_seq_chk.a_resume_runs_on``
   * - DR-75
     - A sensor step while the channel is idle, then a write and, a few cycles later, a read of the same CS. The scheduler copied the codes when it loaded the read's op, a burst before it started, so the read carried the strobe from before the tracker's move and the PHY saw two taps between two bursts. Firmware STROBE writes were missed the same way
     - high
     - every burst but a pattern read takes the live codes of its CS in the cycle before CS# falls. A change in that cycle delays CS# by one cycle and is taken
     - ``chan_unit.code_writes_follow_bursts``, ``chan_unit.code_write_at_burst_start``, ``top_burst_codes``, ``els_seq_chk.a_codes_taken``
   * - DR-76
     - CS0 with HMIN 15 and CS1 with HMIN 0 on one channel, alternating writes. The sequencer took HMIN of the next op's CS, so CS1 fell 11 cycles after CS0 rose
     - medium
     - the sequencer keeps the CS whose burst ended last and holds both CS# high for its HMIN, at least one cycle
     - ``chan_path_unit.hmin_of_ending_cs``, ``top_cs_high_time``, ``els_seq_chk.a_cs_hmin``
   * - DR-77
     - A read burst cut by reset with a receive delay of 10. The PHY returns a word of the cut burst after reset, which the design drops with the datapath gate closed, but the checker required the gate open for every returned word and failed
     - low
     - the checker counts the periods emitted since reset and checks the gate only for words the read path waits for
     - ``chan_unit.reset_stray_word``, ``top_reset_return``, ``top_reset_return_macro``, ``els_chan_chk.a_gate_return``
   * - DR-78
     - CS0 with fixed latency 6, ``PAGE_LG`` 9, ``TIMEOUT`` 12, a receive delay of 10 and CK at clk/2, and a device that pauses 3 beats after the first data beat of every read burst. An 8-byte read of the last 8 bytes of a page gets 5 bytes, and each resume at odd byte 0x9FD gets only the dropped even byte, since no burst was clocked past its own words at a page end. The count carries and the read ends in SLVERR and ``ERR.TIMEOUT`` although no pause reaches 12 words. A burst that stops at the page end brings its clocked beats less its pause beats, so no resume start could mend it
     - high
     - a resume burst whose periods reach the page end holds CK with CS# low while a word is in flight and clocks on as the returned words leave room in the page. When the page room, counting every word in flight as two bytes, leaves only the owed last byte of the page, one more period reads it and the first byte of the next page, which is dropped (without waiting for the words in flight since DR-81). Held periods count towards the CS# limit
     - ``chan_path_unit.page_end_pause_first_beat``, ``chan_path_unit.resume_without_progress``, ``chan_path_unit.short_silent_piece_variable``, ``top_rwds_short_pause``, ``els_seq_chk.a_hold_resume_page_end``, ``els_seq_chk.a_hold_word_in_flight``, ``els_seq_chk.a_tail_page_end``
   * - DR-79
     - CS0 and CS1 of channel 0 with firmware codes, short reads and writes to both back to back, and an APB write of CS0 ``STROBE`` every 30 to 200 cycles. A write whose access cycle is 3306 is taken by the register block at edge 3307, but the tracker's input register passes it to the live codes only at edge 3308. CS0's waiting burst compared its codes with the live codes alone, let CS# fall in cycle 3308 and carried the old strobe. A training result or stored-set load reached the live codes through the load stage and the tracker's input register in the same way
     - high
     - the tracker flags each CS whose codes a firmware write, load or apply in its registers will change, and the sequencer holds CS# of a burst of that CS while the flag is set
     - ``chan_unit.code_write_two_cycles_before_cs``, ``chan_unit.code_writes_follow_bursts``, ``top_burst_codes``, ``els_chan_chk.a_live_codes``, ``els_chan_chk.a_codes_land``
   * - DR-80
     - Channel 0 with CS0 at clk/4 and HMIN 15, CS1 at clk/2 and HMIN 4, tracker probes on and traffic to both. A CS1 probe is taken just after a CS0 write burst and ``pwr_req`` rises one cycle after CS0's CS# rises. The probe waits out HMIN 15 of CS0 and its CS# falls 19 cycles after ``pwr_req``, but the checker bounded it by HMIN of the probe's CS and stopped the run. The probe checks of ``pwr_probe`` and ``pwr_entry`` used the same rule
     - medium
     - the bound after ``pwr_req`` is ``6 + max(HMIN, 1)`` with HMIN of the CS that ended the last burst before the probe. The checker takes that CS from the PHY pins, and the top-level checks take it from the PHY model's bursts
     - ``chan_allow_unit.probe_after_close_hmin_of_ended_cs``, ``els_mnt_arb_chk.a_probe_start_after_close``, ``pwr_probe``, ``pwr_entry``
   * - DR-81
     - CS0 with fixed latency 6, ``PAGE_LG`` 9, ``CS_MAX`` 66 (``D`` 16), ``TIMEOUT`` 12, a receive delay of 10 and CK at clk/2, and a device that pauses 18 beats after the first data beat of every read burst. A 24-byte read ending at the page end 0xDFF is cut after 0xDF7. The resume at 0xDF8 may clock only as far as the page end ahead of its returned words, so it sits out the pause at the pace of the returned words and the limit cuts it one beat before the pause ends. The resumes at 0xDF9 get only the dropped byte 0xDF8 before the same pause, the count carries and the read ends in SLVERR and ``ERR.TIMEOUT`` although no pause reaches 12 words
     - high
     - a resume whose first missing byte lies within ``G = 2*ceil((R + 3)/K) + 2`` bytes of the page end starts ``G`` bytes before it, with ``R`` the receive delay the sequencer measures on every burst, so it clocks through a pause after its first data beat back to back. The lead bytes are dropped and leave the timeout count as it is. The period that reads the page's last byte and the dropped beat past it goes out as soon as the page room allows it, without waiting for the words in flight. A resume that follows one which got no byte of its range takes no lead, so a lead that the limit cannot carry never makes a piece resume for ever
     - ``chan_path_unit.page_end_customer_case``, ``chan_path_unit.page_end_pause_short_limit``, ``chan_path_unit.page_end_lead_fit``, ``chan_path_unit.page_end_lead_over_limit``, ``chan_path_unit.page_end_lead_not_counted``, ``chan_unit.page_end_customer_case``, ``top_page_end_pause.top_page_end_short_customer``, ``top_page_end_pause.top_page_end_short_sweep``, the three ``top_page_end_*_limit`` cases, ``els_seq_chk.a_lead_start``, ``els_seq_chk.a_lead_drop``, ``els_rdp_chk.a_drop_not_stored``, ``els_rdp_chk.a_drop_word_count_kept``
   * - TR-1
     - At clk/2, latency 6 and a receive delay of 10 cycles, the next read loads its codes one cycle after the probe's CS# rises, while the probe's last word is still on its way back. That word is sampled at the centre strobe with trained deskew, every rung passes and the edge reads 4 taps off
     - high
     - the next op's codes wait until the probe's last word has returned, as for any code change. The wait is part of the probe's cost
     - ``drift_probe_word.drift_probe_then_read``, assertions ``a_pattern_codes_held`` and ``a_pattern_no_next_op``
   * - TR-2
     - The model passes a sample half the time anywhere in the 2 taps outside an edge, so more reads at one code never find a crossing. Each trained edge lands on any of three codes and the centre is up to 1.5 taps off
     - high
     - an edge is the midpoint between the last code that passes every one of several reads and the first that fails every one. The repeats are in the deskew sweep, where the eight zones coincide
     - ``train_centre``, ``train_unit.confirm_sweep_clamped``, ``train_time_28``, ``train_time_40``, ``train_time_52``
   * - TR-3
     - Residual skews in whole taps, DQ0 at +1 and DQ1 to DQ7 at -1, centre 0. A thermometer over rotating rungs averages the DQs and settles at -0.75, and whole-tap steps and loop noise take the strobe past 2 taps
     - high
     - the rung pattern is fixed and the tracker follows the movement since its codes were set, against a reference taken by the first reading of each side, so the residuals cancel. Since TR-6 and TR-21 the references are measured by training or by the window measurement
     - ``drift_residuals.drift_residual_skews``, ``trk_unit.residual_bias``
   * - TR-4
     - At clk/4, fixed latency 6 and two devices, a probe holds CS# low 64 cycles, so 2% allows a probe of each device about every 6,700 cycles. A one-period probe places the edge to about 1.5 taps and the rate takes some 40,000 cycles to learn
     - medium
     - four data periods per probe, the rate kept through training, wake and switch, and acquisition probes after a load. This configuration is measured against the same figures
     - ``drift_clk4.drift_quarter_clock``, ``drift_quarter``
   * - TR-5
     - A device sleeps 15,000 cycles while drift the sensor cannot see moves its eye 3 taps. The wake adds only the predicted change, the side reads of the old verify sit in noisy zones, and traffic starts 3 to 4 taps off
     - high
     - the rate keeps accruing through sleep, and the verify measures both edges with ladder probes and recentres before traffic, within 9 reads per device
     - ``drift_wake.drift_wake_after_unseen_drift``, ``drift_dpd_step``, ``train_unit.wake_verify_shifts_late``, ``pwr_relock``
   * - TR-6
     - Seed 7 trains CS0 to strobe 80 with the eye centre at 80.9. The first reading of each side becomes its reference, so the loop follows the movement since training and the 0.9 tap stays for the whole run
     - high
     - training ends with flat reads at the final codes that place every DQ's edges to 1/16 tap. The common window sets S, its fraction, W and both references in one step, and the set stores them
     - ``drift_train_centre.drift_trained_centre``, ``train_unit``, ``trk_unit.measured_references_taken``
   * - TR-7
     - A sensor step of 0.3 tap gives a pending offset of round(P - REF) = 0. The eye has moved 0.3 tap and the estimate has not, so the next readings push F and V after it, and the next step flips the rounding back
     - high
     - the pending offset is kept in 1/256 tap and C = S + Pend + F. S follows the rounding of C, taking predicted taps first
     - ``trk_unit.sensor_steps_no_drift``, ``trk_unit.moves_follow_rounding``, ``trk_acq_unit.moves_follow_rounding``, ``drift_sensor``
   * - TR-8
     - While acquiring, probes come four times as often and the rate shift grows by ACQ_SHIFT, so the rate's gain per cycle falls. Every acquisition ends before the drift starts, and the onset is learned at the normal period
     - high
     - an acquisition sums the position corrections over a window of 2^LEN cycles and adds the sum, shifted by LEN, to V. It also starts on a persistent error
     - ``trk_unit.acquisition_learns_rate``, ``trk_acq_unit.window_learns_rate``, ``drift_onset.drift_onset``, ``drift_rate_change.drift_rate_change``
   * - TR-9
     - A reading's error is about 0.3 tap, and a side's reference is its first reading, so that error stays in the side for the whole run
     - medium
     - references come from training's flat reads (four ladder readings averaged), from the stored set, or from the first four readings of the side averaged. TR-21 removed the averaging of a side's first probe readings
     - ``trk_unit.measured_references_taken``, ``trk_unit.no_probes_without_references``, ``train_unit``
   * - TR-10
     - The reset period of 3,000 cycles gave 1.0% to 1.5% of channel time counting CS# low only, and nothing bounds acquisitions and starved probes together
     - medium
     - a per-channel allowance gains SHARE/4096 cycle per cycle and every probe pays its full channel time against a bound it cannot pass (a probe CS# limit of its own). The drift bench counts the same time
     - ``chan_allow_unit.probe_charge``, ``chan_allow_unit.no_probe_while_short``, ``chan_allow_unit.level_and_cap``, assertions of ``els_mnt_allow_chk``, every drift run
   * - TR-11
     - A burst just after an unseen drift step: whole code 0.5, step 1 and four other parts at a quarter tap each give 2.5 taps
     - high
     - the specification gives an error budget of 1 + b once acquired and 1.5 + b while acquiring, with each part of b, its figure and its test
     - the drift runs, ``drift_train_centre``, ``trk_unit.sensor_steps_no_drift``
   * - TR-12
     - With per-reading gains kept at a four times shorter period, the position settles on each step within two readings, each step kicks the rate by about the whole true rate, and an acquisition ended by quiet readings ends with a rate of 0
     - high
     - an acquisition lasts at least its window, the position follows the steps, and readings do not change V until the window ends
     - ``trk_unit.acquisition_learns_rate``, ``trk_acq_unit.window_learns_rate``
   * - TR-13
     - A reading just after a step is a tap off. Any threshold under 1.3 taps re-enters acquisition at most steps, at about 3% of channel time, and one above never sees a real rate change
     - high
     - an acquisition starts on RUN readings in a row of one sign over THRESH, never on one reading, and the allowance bounds every probe
     - ``trk_unit.persistent_error_acquires``, ``trk_unit.single_reading_no_acquisition``, ``trk_acq_unit.persistent_error_starts``
   * - TR-14
     - Residuals of DQ0 +1 and DQ1 to DQ7 -1 with the centre at 0: a fixed rung pattern reads both edges through DQ1 to DQ7 and centres 0.75 tap off. At fixed latency 16 a read costs about 150 cycles and 289 reads do not fit 40,000 cycles
     - high
     - training measures every DQ's own edges with flat reads and centres on the common window. The taps-per-CK sweep steps by 8 over the intended beat and by 4 over the neighbouring beats, and the read budget is counted at fixed latency 16
     - ``drift_train_centre``, ``train_time_fixed16_28``, ``train_time_variable16_52`` and the other latency-16 timings, ``train_unit``
   * - TR-15
     - A device sleeps 15,000 cycles while unseen drift moves its eye 3 taps. The rate carries F through the sleep and the wake also added rate times sleep, so the 3 taps were counted twice
     - medium
     - a wake applies the rounding of the whole estimate to S once. A verify move goes into F at full precision and is applied at once, never into V
     - ``drift_wake.drift_wake_after_unseen_drift``, ``drift_dpd_step``, ``trk_unit.verify_shift``, ``trk_unit.rate_through_sleep``, ``pwr_relock``
   * - TR-16
     - The model's edge passes a sample half the time anywhere in the 2 taps outside it, and every sample lies on a grid of whole taps, so no number of reads places an edge closer than a whole tap
     - high
     - the PHY model's edges have sampling jitter, so the pass rate falls smoothly across each zone. The flat zone stays as a stress run held to the same figures
     - the drift runs on jittered edges, ``drift_fixed_flat``, ``drift_variable_flat`` and their seeds 2 to 8
   * - TR-17
     - ``drift_variable`` seed 1: CS2 gets no idle slot for about 8,000 cycles late in its first acquisition, with a starvation time of 8,192. No rate carries the estimate yet, the eye moves 1.6 taps unseen, and the strobe ends 2.06 taps behind
     - high
     - while a CS acquires, a due probe takes the next burst boundary after ``TRK_LIMIT.ACQ_STARVE`` cycles without an idle slot, counted and charged to the allowance. Outside an acquisition STARVE holds
     - ``drift_acq_busy`` (no two readings of an acquiring CS further apart than the starvation time plus the allowance's pace), ``trk_unit.starved_while_acquiring``, ``els_trk_cs_chk.a_starved_by_rule``, ``els_mnt_arb_chk.a_probe_boundary``, the drift runs (boundary probes counted per run)
   * - TR-18
     - Readings 2,000 to 2,700 cycles apart: a rate read at a 4,096-cycle point spans one gap and 0 or 1 whole step, so it is 0 in about half the runs, and dividing by the nominal length reads up to a third low
     - medium
     - none built. The loop model (``dv/model/loop_model.py``) found that a rate scaled by the real span from the second to fourth reading of the window, through a 16-entry reciprocal table, changed the misses by -6 to +7 in 1,200 runs, and one from the first reading doubled them, so V still waits for the whole window. Once the window's sum A reaches a tap, S leads C by 3/16 tap in the sign of A until the window closes, which lowered the model's misses by 57, 102 and 77 of 8,400 runs at one device at clk/2, two devices at clk/2 and one device at clk/4
     - the loop model's figures in the specification's reset values, ``trk_acq_unit.lead_in_window``, ``els_trk_cs_chk.a_lead_held``
   * - TR-19
     - ``drift_rate_change`` after the reversal: the carried rate moves the estimate the wrong way, 0.54 tap per 2,700-cycle gap, while the eye steps the other way. The same-sign run keeps breaking, because the two sides' errors differ by half a tap
     - high
     - the persistent-error run is kept on the mean of the reading's error and the other side's latest error, and an acquisition started against the sign of V sets V to 0 as it starts
     - ``drift_rate_change`` and ``drift_rate_change_s2`` to ``_s4``, ``trk_unit.mean_error_sides_apart``, ``trk_unit.reversal_clears_rate``, ``trk_acq_unit.mean_of_sides``, ``trk_acq_unit.reversal_clears_rate``, ``trk_acq_unit.same_sign_keeps_rate``
   * - TR-20
     - A deep power-down of 1,000,000 cycles with an 18% rate error leaves the estimate 36 taps off. The verify cannot find the edges, a full training runs, and the re-lock takes up to 40,000 cycles
     - high
     - the offset the rate carries while the power manager blocks the CS is capped at ``TRK_LIMIT.SLEEP_CAP`` whole taps, and the wake's verify finds the rest
     - ``pwr_relock_long`` (a deep power-down of 1,000,000 cycles with 5 taps of unseen drift and a sensor step, re-locked by the verify), ``trk_unit.sleep_cap``, ``els_trk_cs_chk.a_sleep_cap``
   * - TR-21
     - ``drift_residuals``: references averaged over four readings per side take about 11,000 cycles with the loop frozen, keep the drift seen meanwhile, and the strobe runs 3 taps behind on average (worst 5.55)
     - high
     - a load of codes without references runs training's closing window measurement at the loaded codes before the CS takes traffic, outside the allowance, and loads centre, fraction, width and both references from it. The averaging path is gone
     - ``drift_residuals``, ``drift_set_noref``, ``train_tset.tset_firmware``, ``train_fw_measure``, ``train_no_window``, ``trk_unit.no_probes_without_references``, assertions of ``els_train_chk``
