=======================================
Pathankot-PHY Slice Top-Level Test Plan
=======================================

1 Approach
==========

Every top-level test drives the whole slice ``pk_slice`` through its ports
in the C++ testbench. A controller model issues DFI traffic and answers
PHY-update requests, a channel model per lane and a DRAM model stand on the
AFE and DRAM sides, and a transaction-level model gives the expected codec,
sequencer and monitor results. Expected values come from these models and
from the interface specification, never from the RTL.

Three invariants are checked in every clock of every test, in addition to
what each test checks itself:

1. No RX PI code, threshold code or TX PI code of a lane changes while a burst
   of that lane is in flight or within the settle time before it is sampled.
2. Read data equals written data whenever the channel model reports the eye
   open at the slice's AFE settings, and ``dfi_rddata_err`` is then low.
3. Every tracking request ends in a grant and a swap that changes the AFE codes
   in one clock, or in a withdrawal that leaves them unchanged.

The bound checker on the top-level ports adds the APB protocol, the reset
state of the outputs, the command-port delay, the controller's DFI rules and
the PHY-update rules of the interface specification. Any assertion, model
rule break, data mismatch or watchdog expiry fails the test.

Tests that do not exercise training bring the slice up by the restore
sequence, with every lane's settings and the gate delay taken from the
channel model's analytic eye centres. The gate delay is RL + 5, which puts
every lane near the middle read position.

2 Seeds and Runs
================

Each run is named by test and seed and starts from random initial state
(``+verilator+rand+reset+2``). The seed sets the channel model's skews,
offsets and noise, the traffic and the random initial state. The committed
list is the ``DV_TESTS`` variable of the testbench makefile, run by
``make test``.

3 Tests
=======

The tests written so far are listed in the table below, with the
requirement targets and design-review findings they cover.

=========================  =========  ==============================================  =============
Test                       Seeds      Checks                                          Covers
=========================  =========  ==============================================  =============
smoke                      1          Reset values of ID and the configuration        Registers,
                                      registers, restore, live settings on the        restore
                                      registers and AFE ports, write and read back
codec_exhaustive           1          TX: every pair value in every pair position     Line code,
                                      of every lane on ``afe_tx_sym``, with           CRC, counters
                                      ``afe_tx_en``. RX: all 16 two-symbol
                                      combinations in every pair position of all 18
                                      lanes by channel injection. Read data and
                                      ``dfi_rddata_err`` against the codec model,
                                      ILLEGAL, CRC_RD, WINDOW, SLICE_WINDOW and
                                      ALARMS against the monitor model
codec_exhaustive_alt       1          As codec_exhaustive, built and run with the     Replaceable
                                      second code table                               code table
align_positions            1          Eleven restores that place two lanes at every   Finding 10
                                      read position 0 to 80, with per-lane skew of
                                      plus and minus 4 UI around common offsets
                                      that include a whole word from both sides of
                                      a word boundary. Every position is used and
                                      every read is correct.
traffic                    1, 2, 3    50,000 clocks of random RD and WR at 70%        Invariants,
                                      occupancy with runs of back-to-back bursts,     targets 2
                                      REF every tREFI, the tracker enabled and the    and 3
                                      channel drifting at the tracking target's       (partly)
                                      rates. Every 4,096 clocks an override of up
                                      to three lanes and UPDATE_REQ. After each
                                      swap LIVE matches the AFE ports and the
                                      override within one tracker step, PREV holds
                                      the codes before the swap. At most 32
                                      blocked clocks per window, at least 10,000
                                      reads checked, occupancy 0.6 to 0.8, no
                                      error counted, no PROTO bit, no update
                                      timeout, deadline or alarm interrupt, LIVE
                                      equals the AFE ports at the end.
errors_exact               1          Illegal pairs, bubbles and EDC changes          Target 4
                                      injected on reads, returned write CRC words     (counts)
                                      corrupted. Read data and ``dfi_rddata_err``
                                      per burst, ILLEGAL, CRC_RD0/1, CRC_WR0/1,
                                      WINDOW, SLICE_WINDOW and ALARMS exactly as
                                      the monitor model counts them, then
                                      MON_CLEAR
reset_mid_traffic          1          Reset in mid-traffic. In the first clock out    Reset
                                      of reset a RD (passed to the DRAM port
                                      CMD_DELAY later, PROTO bit 0 set) and an APB
                                      read of ID that completes normally. Data
                                      written before the reset reads back after a
                                      new restore.
random_init                11, 12,    Random initial state, reset, restore and        Reset
                           13         10,000 clocks of traffic
min_wrlat                  1          CMD_DELAY 1 to 8, each with the smallest WL     Finding 4
                                      that keeps tWRLAT at or above 0. LATENCY
                                      register and random traffic.
edc_busy                   1          Six tracking windows by register override of    Finding 3,
                                      both EDC lanes and two DQ lanes, each granted   target 3
                                      one clock after a WR. Swap to the override      (partly)
                                      values, no CRC failure counted, at most 32
                                      clocks of blocked traffic per window.
train_accuracy             1 to 8     Training from reset with the default sweep      Target 1
                                      settings, on channels with skew up to 4 UI,
                                      offsets up to 20 codes and moderate noise.
                                      Every read and write phase within 2 PI steps
                                      and every threshold within 2 codes of the
                                      analytic centre, read phase at the centre of
                                      its reported edges and run at least
                                      MIN_WIDTH wide, all lanes passed, training
                                      within 400,000 clocks, then traffic
dead_lane                  1          One lane with both eyes closed: LANE_DEAD and   Dead lane
                                      LANE_PASS as the model's step outcome gives
                                      them, LANE_STAT, the DEAD_LANE interrupt and
                                      ``irq``, training completes, the other lanes'
                                      phases within 2 steps and thresholds within
                                      4 codes, their data correct under traffic
train_restart              1          Retrain from each step 1 to 8 after a first     Restart
                                      training. Steps seen in STATUS belong to the
                                      restart and run in order, TRAIN_DONE, data
                                      written before each retrain reads back,
                                      phases within 2 steps and thresholds within
                                      4 codes.
refresh_during_training    1          REF on the DRAM port at most tREFI apart        Finding 7
                                      during the initial training and during a
                                      retrain under traffic, bus returned at least
                                      tRFC after the last slice REF, data written
                                      before the retrain reads back
write_wrap                 1          Training with write eyes centred within 5 PI    Finding 1
                                      steps of a TX PI wrap on every other lane.
                                      Write and read phases within 2 steps of the
                                      centre, thresholds within 4 codes, traffic
                                      correct.
=========================  =========  ==============================================  =============

The model self-test ``models`` runs in the same list. It checks the code,
channel and DRAM models against each other before any test relies on them.

4 Tests Not Yet Written
=======================

The tests below wait for the drift tracker, the update controller and the
error monitor. They are part of the plan and are written when those units
run at the top level.

=========================  ==============================================  =============
Test                       Checks                                          Covers
=========================  ==============================================  =============
track_drift                Timing drift of one step per 10,000 clocks and  Target 2
                           thresholds of one code per 20,000 clocks,
                           500,000 clocks of traffic at 70% occupancy.
                           Every setting within 3 codes of the centre, no
                           data lost.
track_wrap                 A write eye drifting across a TX PI wrap is     Finding 1
                           followed.
track_range                Drift pushing one threshold to code 127 and     Finding 6
                           another to code 0. Limit flags and interrupts,
                           no probe outside the DAC range.
track_gap_step             A refresh gap in which a shadow step is due.    Finding 5
                           The update follows the gap.
track_rl16                 Tracking at RL 16 with the default tRFC, every  Findings 9,
                           probe restored before the first controller      12
                           burst after refresh, with a RD and a WR as
                           that burst
update_cost                1,000 tracking updates under traffic at RL 8    Target 3,
                           and RL 16. Blocked clocks per window at most    finding 2
                           32, no burst corrupted or dropped.
update_denied              Denied, late, withdrawal-clock and rule-        Handshake
                           breaking acknowledges. UPD_TIMEOUT, backoff,
                           live settings kept, PROTO bit 4, the quiet
                           interval before a new request.
update_deadline            A controller that breaks the bus rules inside   Deadline
                           a window. UPD_DEADLINE, no swap.
update_refresh             An update request meeting a refresh gap.        Corner case
rollback_once              A forced bad override is rolled back once and   Finding 11
                           not requested again.
monitor_window             Sliding window with the bucket in progress,     Target 4
                           alarm levels on lanes and slice, retrain
                           request within 1,024 clocks of the crossing.
alarm_mid_update           An alarm during a tracking window and during a  Finding 13
                           long denial, clocks from crossing to the
                           retrain request.
dead_lane_soak             One dead lane under traffic for 500,000 clocks  Finding 8
                           with no retrain, then a failure on a healthy
                           lane that does get one.
escalation                 Retrains without recovery up to RETRAIN_LIMIT,  Escalation
                           the ESCALATION interrupt, count cleared after
                           a clear window.
=========================  ==============================================  =============
