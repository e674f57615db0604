===========================
Pathankot-PHY Design Review
===========================

1 Findings
==========

The plan of the slice was reviewed against the requirements before design
work began, and again later by reading the plan alone. Each finding below was
shown with a concrete failing case. The table gives the case, its severity,
the fix that the design adopted and the test that covers it. A test named as
not yet written is listed in the known issues of the README.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test
   * - 1
     - A write eye centred at TX PI 5 passes only codes 0 to 25 when one symbol
       delay is swept, so the centre lands 7 steps off, and drift pins the
       write phase at code 63.
     - Serious
     - The write phase is the TX symbol delay and TX PI with a carry, held in
       live, shadow and previous and swept over 1.5 UI.
     - ``write_wrap`` (training) and ``track_wrap`` (tracking across a wrap)
   * - 2
     - Counting only acknowledge to dropped request, the window with an
       in-window verify blocks traffic for 43 to 52 clocks at 70% occupancy.
     - Serious
     - The window is drain, swap and release only. The verify is the first
       training burst of the next refresh gap.
     - ``update_cost`` (RL 8) and ``update_cost_rl16``
   * - 3
     - A write's CRC still on the EDC lanes at the swap gives a false CRC
       failure or pushes the window past its deadline.
     - Serious
     - A WR holds the codes of both EDC lanes until its returned CRC has been
       sampled and its position taken, and the swap waits for that.
     - ``edc_busy``
   * - 4
     - With a five-register write path and a command that reached the DRAM
       after one register, write data had to enter before its command.
     - Serious
     - A programmable command delay and a published controller write latency
       that is never negative.
     - ``min_wrlat``
   * - 5
     - A tracker step posted in mid-gap raises an update request while the
       tracker still owns the bus.
     - Serious
     - Shadow steps are posted when the gap ends and no request is raised
       while a gap is in use.
     - ``track_gap_step``
   * - 6
     - Tracker probes at centre 118 plus 15 run past code 127.
     - Serious
     - Both sides use the smaller of D and the distance to the range end, and
       below a floor the setting is probed on its inward side, steps only
       away from the end and sets the limit flag.
     - ``track_range``
   * - 7
     - A retrain holds the acknowledge for tens of thousands of clocks with no
       REF, so the array loses data.
     - Serious
     - The sequencer issues REF every tREFI while it owns the bus.
     - ``refresh_during_training``
   * - 8
     - A dead lane keeps tripping the slice alarm, so retrains repeat until
       escalation stops for good.
     - Serious
     - Dead lanes and the CRC of a group that holds one feed no alarm, and the
       retrain count clears once alarms clear.
     - ``dead_lane_alarm`` (150,000 clocks), ``both_eyes_closed`` (500,000
       clocks) and ``escalation`` (the retrain count)
   * - 9
     - The refresh-gap schedule overflows tRFC at RL 16 when each probe waits
       for the settle time before its command.
     - Serious
     - Commands are timed so that the burst follows the settle time, and the
       write phase has gaps of its own.
     - ``probe_in_delay`` and ``gap_last_restore`` at RL 16, ``track_rl16``
   * - 10
     - Three kept words cannot serve a word delay of 2 with a non-zero slip.
     - Minor
     - The position is a start of 0 to 80 and the read phase saturates at both
       ends.
     - ``align_positions``
   * - 11
     - A rollback left the rejected value in the shadow, so the same update was
       requested and rolled back after every interval.
     - Minor
     - A rollback copies previous into shadow and clears the lane's
       accumulators.
     - ``rollback_once``
   * - 12
     - A WR issued at the end of tRFC reaches the pins within the settle time
       of a probe that was restored for reads only.
     - Minor
     - Probes are restored early enough for the controller's first read or
       write.
     - ``gap_last_restore`` (a RD or WR at exactly tRFC) and ``track_rl16``
   * - 13
     - The retrain bound did not say which window it waits for, and a tracking
       backoff could delay it.
     - Minor
     - The window in progress is finished, a pending tracking request is
       withdrawn, and no backoff applies.
     - ``alarm_mid_update`` and ``alarm_in_denial``

2 Second Review
===============

The cases below came from a second reading of the plan. The table gives the
outcome for each.

.. list-table:: Second review cases
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test
   * - S1
     - The slice hands the bus back while the DRAM is still in a refresh that
       the slice issued, so the controller's first RD or WR is lost.
     - Serious
     - ``dfi_init_complete`` rises, and a retrain or eye-scan request is
       dropped, only once tRFC has elapsed since the slice's last REF.
     - ``refresh_during_training``
   * - S2
     - A late acknowledge of a withdrawn tracking request is taken as the grant
       of the retrain request raised in the next clock.
     - Serious
     - After any withdrawal the request stays low until the acknowledge has
       been low for ACK_LATENCY clocks.
     - ``late_ack_withdrawn``
   * - S3
     - A pending retrain request suppresses the refresh-gap check that would
       roll back a bad swap.
     - Serious
     - The first gap after a swap always verifies and rolls back, with a
       request pending or not. Only the dither probes are skipped.
     - ``bad_override_alarm``
   * - S4
     - Forced write gaps after every write-phase change starve read-phase and
       threshold tracking.
     - Serious
     - The four-gap cycle is fixed. A receive gap after a write-phase change
       measures its centre with WRTR then RDTR.
     - ``track_drift``
   * - S5
     - Near the end of the DAC range the clipped probes both land inside the
       eye, so tracking stops long before the limit flag is set.
     - Serious
     - A side closer to its range end than D is not probed. Both probe points
       go to the other side, and their sum is compared with a reference summed
       by the pairs of that parameter.
     - ``track_range``
   * - S6
     - Errors from before a retrain remain in a long monitor window and
       trigger further retrains of a healthy link.
     - Serious
     - The windowed buckets and alarms of every lane and the slice are cleared
       when a retrain completes. The exact counters are kept.
     - ``retrain_window_clear``

3 Review of the Release Source
==============================

The cases below came from a reading of the release 1.0 source and from the
unit checkers once they were bound into every top-level build. The table
gives the outcome for each.

.. list-table:: Release source review cases
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test
   * - R1
     - The checkers of six units were compiled by no build and those of three
       more only by their unit benches, so their assertions never ran at the
       top level.
     - Serious
     - Every checker file of the two checker folders is bound into every
       top-level build, the coverage build and lint from one wildcard list.
     - every run of ``make test``
   * - R2
     - TRACK.HYSTERESIS lowered from 7 to 2 leaves a vote count past the new
       level, and the lane steps on its next decision even against its vote.
     - Serious
     - A lane steps only when the vote that reaches the level points the same
       way. A change of D_MARGIN, D_FLOOR or RANGE drops the steps of the gap
       in hand, and a cleared ENABLE acts as a retrain grant.
     - ``track_config_change``
   * - R3
     - A controller command abandons an engine's step, the engine drops its
       probe, and the lane's AFE code falls back to live while the
       controller's burst is in flight.
     - Serious
     - The settings store keeps a lane's AFE codes while a burst holds the
       lane, and a read holds its lanes until its burst has left the pins,
       whatever the gate delay holds.
     - ``eye_scan_command``, ``cmd_in_training``
   * - R4
     - The tRFC and hand-back thresholds of the command path had no proof,
       and their assertions had never been shown to fire.
     - Minor
     - A proof of the sequencer with free inputs, the same properties as
       bound assertions, and seven planted faults caught by both.
     - ``make formal`` (``pk_seq_ref``), ``ref_phase``, ``ref_init_phase``
   * - R5
     - After a TRACK change a threshold within D of a DAC end settles up to
       4.6 codes toward the middle of the range. A clear ENABLE or a D_MARGIN
       change clears the one-sided reference, the vote at the trained edge
       against PASS_TOL then balances about two codes from the centre toward
       the middle, and a pair taken there fills the reference with an
       off-centre sum.
     - Serious
     - The reference takes only pairs that cast no vote, keeps the D it was
       summed at over TRACK changes, and is dropped only at a retrain. A
       parameter without one takes its first one-sided sum as the reference.
     - ``track_config_change``, ``dft.mk dft-model-ends``
   * - R6
     - CMD_DELAY 4, WL 1, RL 16, WCRCL 4, GATE 21: a WR driven in DFI clock
       100 pushes its expected CRC at the end of clock 103. With no busy lane
       defined in the interface, "idle for 4 clocks" read as no burst at the
       pins flushes it, and a legal WR counts as a failed CRC.
     - Serious
     - The interface specification defines a busy lane beside the held
       clocks (section 8), and the write-CRC flush and the eye-scan restart
       refer to it. A WR keeps the EDC lanes busy at least to its CRC's pin
       interval, so no held lane is idle.
     - ``edc_busy``, ``traffic`` (exact CRC counts), ``a_pin_in_busy``
   * - R7
     - CMD_DELAY 8, RL 16, GATE 21: the swap after a RD at 99 changes live in
       126, while the read is framed at 129 and returned at 134, against
       "no live setting changes while a burst is in flight".
     - Serious
     - No change to the swap. Section 8 of the interface specification judges
       both requirement invariants on the AFE outputs and the position that
       the alignment uses, over the clocks that a burst holds, and says what
       "in flight" and "the pin's pipeline" mean there.
     - ``pk_upd_hold_chk`` in every top-level run, ``update_cost_max``
   * - R8
     - CMD_DELAY 4, RL 16, WL 1, SETTLE 13, GATE 22: a window after a RD
       blocks 33 clocks, two above the floor RL + SETTLE - min(RL, WL) + 3,
       because the position was taken at *f* - 3. Twelve reachable settings
       missed 32.
     - Serious
     - The position is taken two clocks after the PI code, so a read with a
       trained gate holds its lanes only to *c* + RL + 1. Every TIMING value
       that software may write meets the bound. The floor is 33 clocks
       only at RL 16, WL 1 and SETTLE 15, a value that section 9.9 of the
       interface specification forbids software to write.
     - ``swap_clock``, ``pos_clock``, ``update_cost_max``,
       ``update_cost_settle``, pipeline model rules C12 and C13
   * - R9
     - CMD_DELAY 8, RL 16, WL 8, WCRCL 4, GATE 22: a WR before the grant
       allows the swap at *g* + 22, which the text called "no sooner than"
       *g* + 26. The window's end without a swap was worded "with a lane
       busy".
     - Minor
     - "At most", and "no swap clock up to and including *g* +
       WIN_DEADLINE" in the protocol and in ``upd_evt`` bit 1.
     - ``swap_clock``
   * - R10
     - RESTORE_GATE 49, RL 4, WL 8, WCRCL 8, CMD_DELAY 8: a WR before the
       grant puts the swap at *g* + 65, so every window reaches the default
       deadline with a controller that keeps every rule.
     - Minor
     - The claim is made only for a gate of RL + 4 to RL + 6.
     - ``pin_busy`` (gates up to 40)
   * - R11
     - RESP_TIMEOUT 256: a request withdrawn for a retrain after 11 clocks
       contradicts "high for exactly RESP_TIMEOUT clocks".
     - Minor
     - The rule covers a request that is neither granted nor withdrawn for a
       retrain.
     - ``zero_fields``, ``retrain_bound``
