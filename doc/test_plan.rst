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

4 Update, Retrain and Monitor Tests
===================================

4.1 Set-up
----------

These tests check safe change in operation at the slice ports: the
PHY-update handshake, the tracking window, rollback, retrain escalation and
the error monitor. Most of them start from a restore at the channel model's
centres. The drift tracker sizes its probes and its verify from the trained
eye edges, which a restore does not load, so the tests that need probes or a
rollback train from reset first, and so does the dead-lane test, because only
training marks a lane dead.

A port watch runs in every test. It records the handshake, every AFE code
change and every command, and it fails a test when an AFE code of a lane
changes while a command for that lane waits in the command delay. The
harness checks a burst only from the clock its command reaches the DRAM port,
so this check closes the gap of up to CMD_DELAY clocks before it.

Errors are injected through the channel model at the slice's sample instants
of a controller read or of a returned write CRC word. The expected read data
and error flag come from the codec model, and the expected counts from the
transaction-level monitor. The monitor reference is held twice, once for the
exact counters since MON_CLEAR and once for the windows since the last
retrain, which clears them.

The bucket boundaries of the monitor window are tied to no port event, so
``monitor_exact`` measures them first. One illegal pair is injected and the
lane's WINDOW register is read until it falls to zero, which also shows that
the pair stayed counted for 15 to 16 buckets. Errors are then placed at least
a third of a bucket, and at most 24 clocks, from a boundary, and window
registers are read at least 4 clocks from one, so every windowed count has a
single expected value.

4.2 Tests
---------

The tests are listed in the table below. Every test also runs the
invariants of section 1 and the port watch, and fails on any DRAM model rule
break.

=====================  =====  ================================================  ==============
Test                   Seeds  Stimulus and checks                               Covers
=====================  =====  ================================================  ==============
update_cost            1      RL 8, tREFI 256, random traffic at 70%. 1,000     Target 3,
                              tracking updates, each an override of one to      finding 2
                              four lanes (every lane in every 50th) to
                              settings inside the open eye, then UPDATE_REQ
                              once the verify gap of the last swap has ended.
                              Swap to the overrides in one clock, live,
                              shadow and previous registers, every read
                              checked, no error counted, no interrupt but
                              TRAIN_DONE. Blocked traffic per window at most
                              32 clocks, from the controller's last command
                              before the grant (or the clock before the
                              request, if it was idle) to its first command
                              after the window, with a read queued at every
                              request. Maximum and mean printed.
update_cost_rl16       1      As update_cost at RL 16                           Target 3,
                                                                                finding 2
update_timeout         1      Controller never acknowledges, RESP_TIMEOUT       Handshake,
                              200, BACKOFF 300. Three withdrawals after         timeout
                              exactly RESP_TIMEOUT clocks, retry ACK_LATENCY
                              + BACKOFF clocks after each, UPD_TIMEOUT and
                              ``irq`` each time, live and AFE codes kept,
                              shadow kept. Then a grant in the last clock of
                              the request is taken and swaps the override in.
update_denied          1      Six denied rounds at the default RESP_TIMEOUT     Handshake,
                              and BACKOFF under traffic, a new override while   denial
                              backed off, then a grant 100 clocks after the
                              request rises. The newest shadow is swapped in
                              and previous holds the old live value.
late_ack_withdrawn     1      Acknowledge from the withdrawal clock for         Second review
                              ACK_LATENCY clocks, after a timeout and after a   S2, C1
                              withdrawal for an alarm crossing. No window,
                              PROTO bit 4 and the PROTO interrupt, next
                              request only after ACK_LATENCY low clocks (and
                              BACKOFF after a timeout), the retrain request
                              not taken as granted until a fresh grant.
rollback_once          1      Trained, tracker on. An upper threshold 32        Finding 11
                              codes above live, then a write phase 32 steps
                              off, each outside the eye. Rollback inside the
                              first refresh gap after the swap, ROLLBACK
                              interrupt, live, shadow and previous equal to
                              the pre-swap value, and the rejected value
                              never on the AFE outputs again in six refresh
                              intervals.
monitor_exact          1, 2   BUCKET_LOG2 8 and 6, alarms out of reach. Random  Target 4
                              illegal pairs, bubbles and EDC pair changes on
                              30% of reads and corrupted write CRC words on
                              15% of writes. ILLEGAL, CRC_RD0/1, CRC_WR0/1,
                              every WINDOW, SLICE_WINDOW and ALARMS equal to
                              the reference at 20 points, read data and
                              ``dfi_rddata_err`` of every injected burst, and
                              zero in the first read after MON_CLEAR.
alarm_retrain          1      LANE_ALARM 8, then SLICE_ALARM 24 over all        Target 4
                              lanes. Retrain request (type 1) within 1,024
                              clocks of the crossing, ALARMS, LANE_STAT and
                              the ALARM interrupt, after the retrain windows
                              and ALARMS zero and exact counts kept.
alarm_mid_update       1      The crossing pair arrives while a granted         Finding 13
                              tracking window drains. Window finished with
                              its swap, then the retrain request within
                              1,024 clocks of the crossing.
alarm_in_denial        1      Crossing while a tracking request is denied,      Finding 13
                              then in the BACKOFF after its timeout.
                              Tracking request withdrawn at once, backoff cut
                              short, retrain request within 1,024 clocks. The
                              denied retrain request times out, UPD_TIMEOUT,
                              retry after BACKOFF, then a grant.
retrain_window_clear   1      BUCKET_LOG2 13. After a retrain, WINDOW, ALARMS   Second review
                              and SLICE_WINDOW are zero, seven further pairs    S6
                              (one below the level) bring no retrain in
                              20,000 clocks, and the eighth does.
dead_lane_alarm        1      Lane closed before training and marked dead,      Finding 8
                              then 150,000 clocks of traffic at the default
                              alarm levels: no ALARMS bit, no ALARM or
                              ESCALATION interrupt, no retrain request, the
                              lane's errors counted. Then a lane of the other
                              byte group crosses its level and gets a
                              retrain request within 1,024 clocks.
escalation             1      RETRAIN_LIMIT 2, BUCKET_LOG2 11, a lane that      Escalation
                              fails after every retrain. Exactly two
                              retrains, then ESCALATION, retrain state 3 and
                              no request. With the errors stopped, state 0
                              within one window after the alarm clears, and
                              a new crossing gets a retrain.
retrain_refresh        1      Retrains under traffic at tREFI 1024, 613 and     Finding 7,
                              397. The controller's first command after the     S1, C7
                              request falls is a queued RD or WR at that
                              clock. Slice REF at most tREFI apart, the
                              first command reaches the DRAM at least tRFC
                              after the last slice REF, no DRAM rule break,
                              data written before each retrain reads back.
retrain_drain          1      WR in the clock before the retrain grant,         C6
                              restart at step 2 and at step 7. No EDC probe
                              before the WR's CRC word is sampled, no TX
                              probe before its burst has left, exact CRC
                              counts.
probe_in_delay         1      Trained, tracker on, 30 refresh gaps at CMD       C8
                              DELAY 8 (RL 8 and RL 16) and 7. No AFE change
                              under a command in the command delay, every
                              RDTR sampled SETTLE clocks or more after a
                              change, rule 3 margin of section 4.3 of the
                              Update Protocol, PROTO zero.
gap_last_restore       1      As probe_in_delay with the controller's first     C10,
                              command after every gap a RD or WR at exactly     finding 12
                              tRFC, at RL 16, at CMD_DELAY 1 with SETTLE 8
                              and at RL 4 with SETTLE 8.
probe_then_rdtr        1      As probe_in_delay at SETTLE 4, 8 and 12. Least    C11
                              settle margin of every tracker RDTR printed.
=====================  =====  ================================================  ==============

5 Tests Not Yet Written
=======================

The tests below wait for the drift tracker to be verified at the top level.
They are part of the plan.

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
track_range                Drift pushing one threshold to code 127 and     Finding 6,
                           another to code 0. Limit flags and interrupts,  case S5
                           no probe outside the DAC range.
track_gap_step             A refresh gap in which a shadow step is due.    Finding 5
                           The update follows the gap.
track_rl16                 Tracking at RL 16 with the default tRFC, every  Findings 9,
                           probe restored before the first controller      12
                           burst after refresh, with a RD and a WR as
                           that burst
update_deadline            A controller that breaks the bus rules inside   Deadline
                           a window. UPD_DEADLINE, no swap.
update_refresh             An update request meeting a refresh gap.        Corner case
bad_override_alarm         A bad swap that raises an alarm is rolled back  Case S3
                           in the next gap while the retrain request is
                           pending.
=========================  ==============================================  =============
