=======================================
Pathankot-PHY Slice Top-Level Test Plan
=======================================

1 Approach
==========

Every top-level test drives the whole slice ``pk_slice`` through its ports
in the C++ testbench. A controller model issues DFI traffic and answers
PHY-update requests, a channel model per lane and a DRAM model stand on the
AFE and DRAM sides, and a transaction-level model gives the expected codec,
sequencer, monitor and retrain escalation results. Expected values come from
these models and from the interface specification, never from the RTL.

Three invariants are checked in every clock of every test, in addition to
what each test checks itself:

1. No RX PI code, threshold code or TX PI code of a lane changes while a burst
   of that lane is in flight or within the settle time before it is sampled.
   A burst is in flight over the clocks that it holds (interface
   specification, section 8). The bound checker ``pk_upd_hold_chk`` also
   checks the positions and symbol delays, which are not ports, and the
   position clock of every frame.
2. Read data equals written data whenever the channel model reports the eye
   open at the slice's AFE settings, and ``dfi_rddata_err`` is then low.
3. Every tracking request ends in a grant or in a withdrawal that leaves the
   AFE codes unchanged. A granted window changes the codes in one clock at
   most, and it is counted as a swap only when it changes them, because a
   window that ends at its deadline or on an early acknowledge keeps live.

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
train_accuracy             1 to 16    Training from reset with the default sweep      Target 1
                                      settings, on channels with skew up to 4 UI,
                                      offsets up to 20 codes and moderate noise.
                                      Every read and write phase within 2 PI steps
                                      and every threshold within 2 codes of the
                                      analytic centre, read phase at the centre of
                                      its reported edges and run at least
                                      MIN_WIDTH wide, all lanes passed, training
                                      within 400,000 clocks, then traffic
train_noise                1, 2, 3,   Training from reset with the default sweep      Target 1
                           5, 6, 20,  settings and the aggressor pattern on (VICTIM
                           24, 31     0x31E4B), on channels whose levels are joined
                                      by straight lines between symbol centres, with
                                      no other ISI. Skews up to 4 UI, receive and
                                      transmit drawn apart, offsets up to 20 codes,
                                      Gaussian noise at the slice's and the DRAM's
                                      slicers. Noise of 1.5, 1.7, 1.85, 1.98, 2.2,
                                      2.4, 2.6 or 2.8 LSB, seed s taking entry
                                      (s - 1) mod 8 from 0. Every read and write
                                      phase within 2 PI steps and every threshold
                                      within 2 codes of the centres of the lane
                                      settings formulas, all lanes passed,
                                      training within 400,000 clocks, every lane's
                                      error printed
train_offset_corner        1, 5, 10,  As train_noise at 2.2 LSB with the aggressor    Target 1,
                           79, 106,   pattern off, one lane (7s mod 18) with upper    thresholds
                           109        and lower slicer offsets of -19.5 and +19.5     at the range
                                      codes. Its eyes are centred at codes 107.5 and  ends
                                      20.5, with the +1 level past code 127 and the
                                      -1 level below code 0, and its thresholds are
                                      judged against these centres like every other
                                      setting.
dead_lane                  1          One lane with both eyes closed: LANE_DEAD and   Dead lane
                                      LANE_PASS as the model's step outcome gives
                                      them, LANE_STAT, the DEAD_LANE interrupt and
                                      ``irq``, training completes, the other lanes'
                                      phases within 2 steps and thresholds within
                                      4 codes, their data correct under traffic
train_all_dead             1          Every lane closed before training. Each is      Dead lane
                                      dead at step 3 as the model's step outcome
                                      gives it, TRAIN_DONE, DEAD_LANE and ``irq``,
                                      and ``dfi_init_complete`` rises. RDTR and
                                      WRTR after step 3 are printed.
cmd_in_init_step           1          An MRW from the controller in each of the 64    Rule break
                                      clocks after TRAIN_START, over the DRAM
                                      initialization step. All 64 reach the DRAM,
                                      PROTO bit 0 and its interrupt, TRAIN_DONE, RL,
                                      WL and WCRCL at the DRAM as programmed, every
                                      lane passed within 2 steps and 2 codes.
restore_refresh            1          tREFI 2 and tRFC 1, then the restore sequence.  Refresh
                                      REF at most tREFI apart while the slice owns
                                      the bus, RL, WL and WCRCL at the DRAM as
                                      programmed, live, shadow and previous equal
                                      to the restore values.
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
reg_reset                  1 to 6     Every global register at its reset value from   Reset,
                                      the first access after reset, the               registers
                                      slice-set registers zero through 3,000 idle
                                      clocks, AFE ports at the reset settings, no
                                      DFI output or ``irq`` raised and no DRAM
                                      command but REF. Repeated after every RW
                                      register was written away from its reset
                                      value.
latency_reset              1          LATENCY zero until ``dfi_init_complete``,       Reset,
                                      then GATE as restored                           registers
reg_access                 1          Every RW field at all ones, zero and random     Registers
                                      values reads back as written and unused bits
                                      read zero, TIMING and REFRESH writes outside
                                      the field ranges refused, RO registers keep
                                      their value, W1C and W1S read zero, lane
                                      registers (write phase zero on EDC lanes),
                                      ``pslverr`` and zero data outside the map
reg_term                   1          ``afe_term_en`` equal to TERM in every clock    Termination
                                      before training, at every STATUS poll outside
                                      the offset step during training with lanes
                                      unterminated, and after training. Lanes that
                                      pass are within 2 steps and 2 codes, the
                                      others are dead.
cmd_in_training            1          A controller RD in each of 16 clocks during     Bus rules,
                                      the offset step and the threshold step.         restart
                                      PROTO bit 0 and its interrupt, training
                                      completes within 400,000 clocks, every lane
                                      passed or dead, passing lanes within 2 steps
                                      and 2 codes.
cmd_in_late_step           1          A controller RD in each of 16 clocks during     Bus rules,
                                      the threshold step only. PROTO bit 0 and its    restart
                                      interrupt, training completes within 100,000
                                      clocks, so the abandoned step's drain ends,
                                      and passing lanes within 2 steps and 2 codes.
wrdata_rule                1          After a restore, write data with no WR, alone   Write-data
                                      and two clocks behind the data of a WR, and a   rule
                                      WR with no write data, each followed by a
                                      round of writes read back. Each break sets
                                      PROTO bit 2 alone and its interrupt, every
                                      round reads back correctly with CRC_WR0 and
                                      CRC_WR1 at zero, and the WR without data
                                      counts one failure in each of them.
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
update_cost_max        1      CMD_DELAY 8, RL 16, WL 8, WCRCL 4, SETTLE 4,      Target 3
                              GATE 21, TRACK.ENABLE clear, MIN_INTERVAL 16.
                              The controller issues a RD in every clock in
                              which it owns the bus, grants in the clock
                              after it first sees the request, and drops its
                              acknowledge and issues a RD in the first clock
                              with the request low. 60 UPDATE_REQ, each with
                              overrides on two lanes, written between
                              refresh gaps. Every window granted and swapped
                              in one clock, and its blocked traffic, from the
                              last command before the grant to the first
                              after it, at most 32 clocks. The AFE change,
                              the fall and the blocked clocks of every window
                              equal those of the swap clock and hold of the
                              interface specification, section 5.3, for the
                              controller's last RD and WR before the grant
                              (28 clocks here). Every read checked
                              against the settings and changes of its sample
                              interval, no error counted, no interrupt.
                              Maximum and mean printed.
update_cost_max_write  1, 2   As update_cost_max with a WR in every clock in    Target 3
                              which the controller owns the bus, at WCRCL 4
                              (seed 1) and 8 (seed 2). No TX lane changes
                              within SETTLE of a data word and no EDC lane
                              within SETTLE of a CRC word, and every address
                              reads back. Specified cost 24 and 28 clocks.
update_cost_settle     1 to   As update_cost_max at H = 11, the largest that    Target 3
                       3      TIMING accepts. SETTLE 15 and GATE RL + 5 with
                              CMD_DELAY 3, RL 16, WL 2, WCRCL 8 (seed 1),
                              CMD_DELAY 1, RL 16, WL 4 (seed 2) and CMD_DELAY
                              1, RL 4, WL 4 (seed 3). The first command after
                              every other window is a WR, judged as in
                              update_cost_max_write. Specified cost 32, 30
                              and 18 clocks.
update_timeout_zero    1      RESP_TIMEOUT 0, controller never acknowledges.    Zero values
                              Three requests each high for exactly 1 clock,
                              withdrawn with UPD_TIMEOUT, live and shadow
                              kept, each retry ACK_LATENCY + BACKOFF after the
                              fall. Three more at RESP_TIMEOUT 1 with the same
                              timing. A grant in the rise clock at
                              RESP_TIMEOUT 0 is taken and swaps the overrides
                              in.
update_deadline_zero   1, 2   WIN_DEADLINE 0, ACK_LATENCY 0, acknowledge in     Zero values
                              the rise clock. Seed 1 has a RD in every clock
                              in which the controller owns the bus: each
                              window ends without a swap, the request falls 2
                              clocks after the grant, UPD_DEADLINE, live and
                              shadow kept, retry 1 + BACKOFF after the fall,
                              and with the reads stopped the retry swaps.
                              Seed 2 has no traffic: AFE change 3 clocks and
                              request fall H + 2 clocks after the grant, no
                              UPD_DEADLINE. Three windows at 0 match three at
                              WIN_DEADLINE 1 and ACK_LATENCY 1.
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
monitor_saturate       1      BUCKET_LOG2 10, both alarm levels 0xFFFF,         Target 4
                              RETRAIN_LIMIT 0. Every pair of one byte group's
                              lanes illegal in 3,400 back-to-back reads. Its
                              WINDOW registers and SLICE_WINDOW read 0xFFFF,
                              not a wrapped count, ILLEGAL and CRC_RD0/1 equal
                              the injected counts, ALARMS, LANE_STAT, the
                              ALARM and ESCALATION interrupts and retrain
                              state 3 with no retrain request. Then MON_CLEAR
                              written three times into back-to-back reads of 1
                              to 20 illegal pairs a lane. Each counter holds
                              exactly the events from one burst on, the same
                              burst for every counter and at the same distance
                              from the write in each of the three clears.
monitor_ends           1      RETRAIN_LIMIT 0, BUCKET_LOG2 8. Both alarm        Target 4
                              levels 0 with no event: every bit of ALARMS and
                              the LANE_STAT alarms, the ALARM and ESCALATION
                              interrupts and retrain state 3. With ALARM_EN 0
                              no alarm, and state 0 after one window with no
                              alarm. Then both levels 0xFFFF and every pair of
                              every lane illegal in back-to-back reads that
                              return within one bucket, so the slice bucket
                              passes 0xFFFF, with MON_CLEAR written among
                              them. Each ILLEGAL restarts at one burst, the
                              same on every lane, and each CRC_RD at a burst
                              returned within 4 clocks plus the read pipeline
                              of the write. Random illegal pairs, EDC changes
                              and write CRC failures for 18 buckets after it,
                              with every WINDOW, SLICE_WINDOW, ALARMS and
                              exact counter equal to the reference in each
                              bucket, while the saturated bucket is in the
                              window and after it has left.
alarm_retrain          1      LANE_ALARM 8, then SLICE_ALARM 24 over all        Target 4
                              lanes. Retrain request (type 1) within 1,024
                              clocks of the crossing, ALARMS, LANE_STAT and
                              the ALARM interrupt, after the retrain windows
                              and ALARMS zero and exact counts kept.
alarm_mid_update       1      The crossing pair arrives while a granted         Finding 13
                              tracking window drains. The controller issues
                              a RD in every clock that it owns the bus and
                              grants 8 clocks after the request, and the
                              pair is placed in the RD on the DRAM port in
                              the clock the request rises. The lane window
                              crosses 11 clocks after the grant and 4 before
                              the fall. Window finished with its swap, then
                              the retrain request within 1,024 clocks of the
                              crossing.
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
escalation_idle_link   1      RETRAIN_LIMIT 1, BUCKET_LOG2 4. A crossing and    Escalation
                              its retrain, which outlasts many windows, then
                              eight windows with no controller burst. The
                              first reads after them cross again and stop
                              escalation, with no second retrain, and with
                              the errors stopped state 0 returns within four
                              windows.
retrain_refresh        1      Retrains under traffic at tREFI 1024, 613 and     Finding 7,
                              397. The controller's first command after the     S1, C7
                              request falls is a queued RD or WR at that
                              clock. Slice REF at most tREFI apart, the
                              first command reaches the DRAM at least tRFC
                              after the last slice REF, no DRAM rule break,
                              data written before each retrain reads back.
retrain_in_gap         1      Trained with the tracker on. A retrain request    Corner case
                              held until the controller's next REF and granted
                              20 clocks into its gap. TRAIN_DONE, PROTO clear,
                              retrain state 0, every lane passed within 2
                              steps and 2 codes, and the request falls no
                              sooner than tRFC after the slice's last REF.
cmd_in_tracker_gap     1      Trained, tracker on, traffic. An MRW from the     Rule break,
                              controller while the tracker probes in the gap    tracker
                              of a controller REF: one MRW on the DRAM port,
                              PROTO bit 0 and its interrupt, AFE codes back at
                              live after the gap, live, shadow and previous
                              unchanged. A later gap is probed, and 20,000
                              clocks of traffic follow with no ALARM and
                              every read correct.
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
update_deadline        1      A controller that keeps issuing reads through a   Deadline
                              granted tracking window, at WIN_DEADLINE 64 and
                              20, then one that also drops its acknowledge 10
                              clocks after the grant. The request falls in the
                              clock after the deadline clock or after the
                              clock of the dropped acknowledge, no AFE change,
                              live, shadow and previous kept, UPD_DEADLINE and
                              PROTO bit 0. The retry rises ACK_LATENCY +
                              BACKOFF after the fall and swaps the overrides
                              in. Then two swaps in a row with TRACK.ENABLE
                              clear: the second request follows MIN_INTERVAL
                              after the first, with no refresh gap between.
update_deadline_write  1      As update_deadline with WR in place of RD. The    Deadline
                              controller issues WR to fresh addresses from
                              the request's rise through the granted window,
                              at WIN_DEADLINE 64 and 20. Only WR in the
                              window, the request falls in the clock after
                              the deadline clock, no AFE change, live, shadow
                              and previous kept, UPD_DEADLINE and PROTO bit
                              0. The retry rises ACK_LATENCY + BACKOFF after
                              the fall and swaps the overrides in, and every
                              write of the window reads back.
update_refresh         1      A tracking request high across a controller REF   Corner case
                              and granted 20 clocks into its gap: swap inside
                              the gap, the request falls H clocks after the
                              swap, no other AFE change in the gap.
                              UPDATE_REQ 20 clocks into a gap: the request
                              rises no sooner than tRFC + 2 after the REF.
                              UPDATE_REQ written from 6 clocks before to 6
                              after a REF: every request rises at most 2
                              clocks after the REF or tRFC + 2 or more after
                              it, both cases are seen, and an early one is
                              swapped in inside the gap. A grant in the clock
                              of a REF: REF passed to the DRAM, PROTO bit 0,
                              swap taken.
update_refresh_verify  1      Trained, tracker on. A request high across a      Corner case
                              REF and granted in its gap: no AFE change in the
                              gap but the swap, where the gap before it holds
                              probes. An upper threshold 32 codes above live
                              swapped in by a grant in the clock of a REF: not
                              rolled back in that REF's gap, rolled back in
                              the gap of the next REF to the exact pre-swap
                              value, no tracking request before that gap has
                              ended, ROLLBACK and PROTO bit 0.
bad_override_alarm     1      Trained, tracker on, LANE_ALARM 8, BUCKET_LOG2    Second review
                              8. An upper threshold 32 codes above live raises  S3
                              the lane alarm and the controller denies the
                              retrain request. Rollback inside the first
                              refresh gap with that request high, ROLLBACK,
                              live, shadow and previous equal to the pre-swap
                              value, retrain state 1, the lane alarm clear
                              within 18 buckets of the rollback and no
                              further errors, then the retrain granted.
both_eyes_closed       1      Trained with both eyes of one DQ lane closed,     Finding 8,
                              tracker on. LANE_DEAD, LANE_PASS, LANE_STAT with  corner case
                              failing step 3 and DEAD_LANE. Then 500,000
                              clocks of traffic at the default alarm levels:
                              the lane's AFE codes and live settings never
                              change, no tracker flag, no ALARMS bit, no
                              retrain request, SLICE_WINDOW zero, the lane's
                              errors and its group's CRC failures counted, and
                              the other lanes' data correct. A healthy lane of
                              the other group then gets a retrain and the lane
                              stays dead.
ref_rules              1 to   Training or a restore, tracking windows, a        Bus ownership
                       16     retrain and an eye scan, one REFRESH and PHYUPD   (interface
                              setting per seed: the defaults, and tREFI one     section 4.5)
                              above, at and one below tRFC + ACK_LATENCY + 4
                              with ACK_LATENCY 1, 4 and 8. The controller
                              drops its acknowledge at the latest clock and
                              sends REF first. A checker on the DRAM port
                              holds every pair of REFs at least tRFC apart,
                              at most tREFI apart while the slice owns the
                              bus, the hand-back margin and its bound, and no
                              slice REF in a tracking window.
ref_short              1 to   As ref_rules with tREFI below tRFC (100 and       Bus ownership
                       6      160, 1 and 3). Every job ends, and the slice's
                              REFs are tRFC apart.
ref_corner             1 to   As ref_rules at tREFI 2 and tRFC 1, CMD_DELAY 1   Bus ownership
                       5      and 4, ACK_LATENCY 1, 4 and 8
ref_phase              1 to   After a restore, 2 x max(tREFI, tRFC) + 4         Bus ownership
                       3      commit-only retrains, each started one clock
                              later than the last, so the commit step meets
                              every phase of the REFs. tREFI at tRFC +
                              ACK_LATENCY + 4 (10, 4 and 2), at ACK_LATENCY +
                              5 with tRFC 1 (6, 1 and 1), and below both rules
                              (6, 3 and 4), with the checker of ref_rules
ref_init_phase         1 to   A restore at tREFI 8, tRFC 4, ACK_LATENCY 4,      Bus ownership
                       8      with RESTORE_START delayed by the seed in
                              clocks, so the seeds give its commit every phase
=====================  =====  ================================================  ==============

The tests from update_cost_max to update_deadline_zero run a watch of their
own in place of the port watch. It measures each window from the
controller's last command before the grant to its first command after the
acknowledge falls, predicts its swap clock from the last held clocks of
section 8, and it judges every controller read and write against
the AFE changes of its lanes in the SETTLE clocks up to its pin interval and
in the interval after it.

4.3 Minimal Build
-----------------

The tests below run on a second build of the slice with ``PK_EYESCAN_EN`` and
``PK_TRACKER_EN`` at 0. A test whose name ends in ``_min`` runs on that build.

=====================  =====  ================================================  ==============
Test                   Seeds  Stimulus and checks                               Covers
=====================  =====  ================================================  ==============
train_min              1      Training from reset. Every lane passed, phases    Target 1
                              within 2 PI steps and thresholds within 2 codes
                              of the analytic centre, then traffic with no
                              request and no AFE change.
traffic_min            1      Restore with TRACK at its reset value, then       Reduced build
                              50,000 clocks of traffic with refresh. No
                              request, no AFE change, no RDTR, no tracker flag
                              or interrupt, PROTO zero.
update_min             1      As update_cost with 100 updates                   Target 3
monitor_exact_min      1      As monitor_exact                                  Target 4
alarm_retrain_min      1      As alarm_retrain                                  Target 4
absent_units_min       1      EYE_CFG kept, EYE_START and EYE_ABORT ignored     Reduced build
                              (no request, EYE_BUSY and EYE_STATUS zero), the
                              RAM window reads zero without error after a
                              write. TRACK and VERIFY kept, and an override
                              with TRACK.ENABLE set raises no request. A bad
                              override swapped in by UPDATE_REQ stays live
                              through three refresh gaps with no AFE change,
                              and a second UPDATE_REQ straight after a swap is
                              served after MIN_INTERVAL.
=====================  =====  ================================================  ==============

4.4 Long Retrains
-----------------

A retrain takes about 25,800 clocks, many alarm windows at a small
BUCKET_LOG2. In these tests the channel model replaces every fourth pair of
one lane's read bursts while the controller has the link, so each retrain
trains clean and the lane crosses its alarm level again after it. As each
retrain ends, the test queues one RD and holds back random traffic until
RL - WL - WCRCL + 1 clocks after it, because a WR's CRC word comes back that
much ahead of the data of a RD issued with it. The controller issues its REF
first, then that RD, so the failing lane's read is the first burst result
after the retrain.

A transaction-level escalation model runs in every clock on the monitor
reference's alarms, on every burst result of the controller and on the
retrain grant and end seen on the ports. It follows the interface
specification, sections 5.4 and 5.5. The model counts each completed retrain
caused by an alarm and stops escalation at a crossing that finds the count
at RETRAIN_LIMIT. The count is cleared on the all-clear, but never while a
retrain runs. The all-clear needs 16 bucket ends with no alarm, counted from
the first burst result after the end of a retrain. The bucket phase is not
measured, so a crossing that an all-clear could decide must lie at least one
bucket and 16 clocks from it, or the run fails as undecided. A crossing whose
burst is the first result after a retrain is decided, since that burst also
raises the alarm.

The tests are listed in the table below.

============================  =====  ==============================================  ==============
Test                          Seeds  Stimulus and checks                             Covers
============================  =====  ==============================================  ==============
escalation_long_retrain_log9  1      RETRAIN_LIMIT 2, BUCKET_LOG2 9 (a window of     Escalation,
                                     8,192 clocks, under a third of a retrain),      long retrain
                                     LANE_ALARM 4, brought up by restore. The
                                     retrain requests, irq (ESCALATION alone
                                     enabled), IRQ_STATUS and STATUS.RETRAIN, read
                                     every 256 clocks, against the escalation
                                     model: a request within 1,024 clocks of each
                                     crossing that the model retrains on and no
                                     other, exactly two retrains, then ESCALATION
                                     within 64 clocks of the third crossing. While
                                     the stop holds, for 20,000 clocks, no request,
                                     retrain state 3 and at least one read of the
                                     other lanes checked per 50 clocks. LANE_DEAD
                                     zero after every retrain, ILLEGAL and CRC
                                     counts equal to the monitor reference.
escalation_long_retrain_log0  1      As escalation_long_retrain_log9 at BUCKET_LOG2  Escalation,
                                     0. The stop holds only until 32 clocks pass     buckets of one
                                     without a failing read, at a refresh gap or a   clock
                                     pause in the reads, where the all-clear
                                     restarts escalation. The run ends there and is
                                     judged up to a bucket and 16 clocks before
                                     that all-clear.
============================  =====  ==============================================  ==============

5 Drift Tracking Tests
======================

5.1 Set-up
----------

These tests run the drift tracker on the whole slice. Each one trains from
reset, so the tracker starts from trained eye edges, and then switches on the
channel model's drift. Read and write timing drift by one PI step per 10,000
clocks and both thresholds of every lane by one DAC code per 20,000 clocks.
The direction is drawn for every lane and parameter, a threshold whose centre
would leave codes 12 to 115 drifts the other way, and about a third of the
lane parameters reverse at a random clock in the middle half of the run. The
controller runs random reads and writes at 70% occupancy, issues REF every
tREFI and grants every request at once.

Every 1,000 clocks the test reads LIVE_RX and LIVE_TX of every lane and
compares the read phase, write phase and both thresholds with the channel
model's analytic eye centre at that clock. A setting more than 3 steps or
codes from its centre fails the test. Each run prints the largest error of
each kind, the number of tracking requests and swaps, the reads checked, and
the reads and writes lost, which must be zero.

5.2 Tests
---------

The tracking tests are listed in the table below.

====================  ======  ================================================  =============
Test                  Seeds   Checks                                            Covers
====================  ======  ================================================  =============
track_drift           1, 2,   500,000 clocks of drift and traffic at CMD_DELAY  Target 2,
                      3       4, RL 8 and WL 2. Every setting within 3 of its   case S4
                              centre at every sample, no read or write lost,
                              every read with an open eye correct, at least
                              one swap, no PROTO bit, timeout, deadline, alarm
                              or escalation.
track_drift_max       1       As track_drift for 200,000 clocks at CMD_DELAY    Target 2
                              8, RL 16, WL 8 and WCRCL 8
train_latency         1       Training and 120,000 clocks of tracking at        Targets 1
                              CMD_DELAY 1, RL 4, WL 4, WCRCL 1, at CMD_DELAY    and 2
                              4, RL 4, WL 1, WCRCL 1 and at CMD_DELAY 8, RL
                              16, WL 8, WCRCL 8, each from reset. Trained
                              settings within 2 of the centre, all lanes
                              passed, training within 400,000 clocks, then
                              the checks of track_drift.
track_restore         1       Training, then every lane's live settings, the    Restore
                              eye edges and the gate read out, reset, edges
                              written back, restore. Edges and live settings
                              read back as written, data written before the
                              reset reads back, then 150,000 clocks with the
                              checks of track_drift.
track_range           1       One lane's upper centre starts at code 108 and    Finding 6,
                              another lane's lower centre at code 20, and       case S5
                              both drift one code per 20,000 clocks past the
                              ends of the DAC range. The limit flags of these
                              two lanes and no other, the LIMIT interrupt and
                              ``irq``, no threshold code on the ports crossing
                              the middle of the range, every setting within 3
                              of its centre while the centre lies within the
                              range, data correct while the eye is open.
track_wrap            1       Write eyes of every other DQ lane start 4 steps   Finding 1
                              from a TX PI wrap and drift 11 steps across it,
                              half down and half up. Each live write phase
                              carries into the symbol delay, and the checks
                              of track_drift hold.
track_gap_step        1       Shadow overrides written at clocks 0 to tRFC - 2  Finding 5
                              of refresh gaps. No tracking request rises in a
                              gap, and each override is requested after its
                              gap ends and before the next REF.
track_rl16            1       RL 16 and tRFC 160. The controller's first burst  Findings 9
                              after each of 30 REF is a RD, and after 30 more   and 12
                              a WR, issued at exactly tRFC. The AFE codes its
                              samples or words meet are the settings before
                              the REF or the live ones after it, never a
                              probe, in gaps where those lanes were probed.
track_flags_reset     1       Restore with one lane's upper threshold at code   Section 9.2
                              122 and another lane's read phase 12 steps off
                              its centre, edges on those two parameters only,
                              D_FLOOR 15 and RANGE 0. The limit flag of the
                              first lane, the clamp flag of the second and no
                              other, their LANE_STAT bits and both
                              interrupts, then a reset with both flags set.
                              Every flag reads zero after the reset.
rollback_read_phase   1       A read phase outside the eye swapped in alone by  Section 5.3
                              an override, once late and once early. The
                              first refresh gap after the swap rolls the lane
                              back to its previous code.
reset_after_swap      1       Reset and restore, once with no swap pending and  Section 5.3
                              once right after an unverified swap. The first
                              two gaps after each restore are of one kind and
                              their first tracker burst meets a probe point.
tracker_fifo          1       60,000 clocks of tracking under traffic. No RDTR  Section 5.7
                              of the tracker finds the training FIFO empty,
                              and the tracker writes training bursts.
track_retrain_hold    1, 2    CMD_DELAY 8, RL 16, WL 8, WCRCL 8. Every channel  Section 5.4
                              centre moved at once, one hold cycle watched,
                              then TRAIN_START after the second (seed 1) or
                              first (seed 2) holding gap. No tracking request
                              and shadow equal to live for four gaps after
                              the hand-back, then 60,000 clocks of reversed
                              drift with the checks of track_drift.
track_config_change   1, 2,   300,000 clocks of drift and traffic as in         Target 2,
                      3       track_drift while TRACK is rewritten before,      section 9.2
                              inside, just after and between refresh gaps in
                              turn. HYSTERESIS is held at 7 for 12 gaps and
                              set back to 2, then raised and lowered between
                              0 and 7, D_MARGIN moved between 3 and 5,
                              D_FLOOR between 0 and 8 and RANGE between 36 and
                              255, and ENABLE cleared for at most 2,048
                              clocks. The AFE codes within 3 of the centre in
                              every clock outside the gaps, the live settings
                              at every sample and after every swap, then the
                              checks of track_drift. From the raise to 7
                              until 16 gaps after the return to 2 the lag is
                              not judged, and no step may leave a setting over
                              3 from its centre and further from it.
track_range_end       1       Restore with lane 7's upper eye centred at code   Target 2,
                              123.5 and lane 2's lower eye at 4.5 (slicer       case S5,
                              offsets of 35.5 codes, noise 1.66 LSB), edges     section 9.5
                              cut at the range ends, TRACK at its reset value
                              and traffic at 50%. Both centres drift until
                              they are a code past the ends, and 8,192 clocks
                              more. Every setting within 3 of its centre
                              clipped to the range at every sample and swap,
                              no read or write lost or wrong, the limit flags
                              of these two lanes and no other, LIMIT and
                              ``irq``.
track_end_phase       1, 2    As track_range_end for lane 5's read eye and      Target 2,
                              lane 11's write eye, each centred 4.5 steps from  case S5,
                              an end of its range. Seed 1 takes the ends at     section 9.5
                              phase 0 with the gate at RL + 6 and the receive
                              skew of every other lane at 1 to 3.5 UI. Seed 2
                              takes the ends at 5,183 and 1,023 with the gate
                              at RL + 4 and the other skews at -3.5 to -1 UI.
track_end_trained     1       The channel of track_range_end brought up by      Target 2,
                              training, whose sweeps stop at codes 127 and 0.   case S5,
                              Every lane passes, then the checks of             section 9.5
                              track_range_end.
track_end_inward      1, 2    Restores as track_range_end and track_end_phase,  Target 2,
                              then drifts every cut-eye centre back toward the  case S5,
                              middle of its range until it has moved 10 codes   section 9.5
                              or steps. Seed 1 takes both thresholds of
                              track_range_end and the phases at 5,183 and
                              1,023 (gate RL + 4), seed 2 the phases at 0
                              (gate RL + 6). Every setting within 3 of its
                              centre clipped to the range, no read or write
                              lost or wrong, and no monitor alarm. A limit
                              flag is allowed only on a lane with a live or
                              shadow setting closer than D_FLOOR to an end, or
                              with D past both ends by the D_MARGIN rule, and
                              once set it stays set, because only a reset
                              clears it. LANE_STAT bit 9 equals the lane's
                              LANE_LIMIT bit, and LIMIT is in IRQ_STATUS
                              exactly when a flag was raised.
track_floor_inward    1, 2    Restore with lane 7's upper threshold at code     Target 2,
                              126, lane 2's lower at code 1, lane 5's read      case S5,
                              phase at 5,182 and lane 11's write phase at       section 9.5
                              1,022, each 5 from its eye centre (121, 6, 5,177
                              and 1,017, noise 1.66 LSB, gate RL + 4), sweep
                              edges cut at the range ends and TRACK at its
                              reset value. The eyes stand for 60,000 clocks
                              and then drift toward mid-range for 80,000
                              clocks under traffic at 50%. Every other setting
                              within 3 of its centre from the restore on, and
                              every named one from two drift periods of its
                              kind after it (20,000 clocks for a phase, 40,000
                              for a threshold), the time in which a tracker
                              that only keeps pace with the drift of section
                              5.1 closes the 2 steps or codes to the limit.
                              The limit flags of the named lanes within 8,192
                              clocks of the restore, and of any lane whose
                              live setting stays closer than D_FLOOR to an end
                              for that long, no flag without a cause as in
                              track_end_inward and none cleared, LANE_STAT bit
                              9, LIMIT and ``irq``. No read or write lost or
                              wrong and no monitor alarm. The worst distance
                              of each named setting is printed with its clock.
track_floor_restored  1, 2    Restore with lane 7's upper threshold at code     Target 2,
                              126, lane 2's lower at code 1, lane 5's read      case S5,
                              phase at 5,182 and lane 11's write phase at       sections 5.8
                              1,022, each on its eye centre and so closer than  and 9.5
                              D_FLOOR to its end, sweep edges cut at codes 127
                              and 0 and steps 5,183 and 1,023, noise 1.66 LSB,
                              gate RL + 4, every other lane on its centre and
                              TRACK at its reset value. The eyes stand for
                              20,000 clocks and then drift toward mid-range
                              for 140,000 clocks under traffic at 50%, which
                              moves each threshold centre 7 codes and each
                              phase centre 14 steps. Every setting within 3 of
                              its centre clipped to the range at every sample
                              from the restore on, with no settling time
                              because each named setting starts on its
                              centre. No named setting reaches its end code.
                              The limit flags of the named lanes within 8,192
                              clocks of the restore and still set at every
                              sample after the setting has stepped D_FLOOR or
                              more from its end, the other flag checks of
                              track_floor_inward, and LIMIT, written clear
                              once every named lane is flagged, not raised
                              again by a setting already flagged. No read or
                              write lost or wrong and no monitor alarm. The
                              worst distance of each named setting is printed
                              with its clock.
====================  ======  ================================================  =============

The range-end tests that restore write every lane's edges as a sweep would
measure them: the first and last whole code or step inside the channel
model's published eye, cut at the end of the range. Against a training of
the same channel these edges are about one code narrower (codes 110 and 18
where training measures 109 and 19). Every slicer that is not named keeps
its offset within 10 codes, so no other lane comes near a range end and a
limit flag on it fails the run.

The port checker adds one assertion for these tests. In a refresh gap while
``dfi_init_complete`` is high and no retrain or eye scan is requested, a
threshold code never moves more than 64 codes in one clock, except back to
the code it held before the last tracking swap. A probe wrapped past an end
of the DAC range would move further.

6 Eye-Scan and Pattern Tests
============================

6.1 Set-up
----------

These tests train from reset with the tracker off and request scans through
EYE_CFG and CTRL.EYE_START. A port watch records every PHY-update request and,
while a granted eye-scan window is open, fails the test when any lane other
than the scanned one, or the other slicer of the scanned lane, changes an AFE
code. The RAM is read through APB once the window has ended.

The expected count of every point comes from the channel model. At the
point's read phase and DAC code, with the other slicer at its live code, the
model gives the share of symbols whose scanned slicer bit is wrong, averaged
over all data patterns of the five symbols that reach the sample, and the
expected count is that share times the symbols probed. A point whose expected
count is below 10^-6 must read 0, one above 20 must read more than 0, and one
above 400 must read 255. A point passes with at most one error. The edges of
the passing region along the row of the model's threshold centre and along
the column of its phase centre must lie within 2 steps and 2 codes of the
model's own edges, where a pass is as likely as a fail (an expected count of
1.678). The edges of the published eye are printed beside them. At one burst
a point the expected count grows by only about half a count a code near an
edge, so a correct scan misses by 3 codes in a few percent of columns. Edges
are therefore checked only on scans of BURSTS 4 or more, and every such scan
in these tests runs at BURSTS 15.

Forced symbol errors flip the scanned slicer bit of chosen samples of every
RDTR burst through the channel model's injection. The pattern watch follows
the DRAM command port with generators of its own, loaded from the seed MRW
commands and stepped on every RDTR, and checks the source of every lane of
every RDTR: the lane's own PRBS on victims and the aggressor PRBS on the other
lanes, on all 18 lanes in PRBS mode and on the EDC lanes in the write-phase
step, and the fixed pattern on every lane in the gate step.

6.2 Tests
---------

The eye-scan and pattern tests are listed in the table below.

====================  ======  ================================================  =============
Test                  Seeds   Checks                                            Covers
====================  ======  ================================================  =============
eye_scan              1, 2    Upper and then lower eye of lane 10 (seed 1) or   Eye scanner
                              EDC lane 17 (seed 2) at BURSTS 15 under 70%
                              traffic. PENDING after EYE_START, EYE_BUSY,
                              EYE_STATUS lane and slicer and a RAM read
                              refused with ``pslverr`` while the scan runs,
                              exactly 8,192 x BURSTS RDTR, every PI code and
                              every DAC code of the scanned slicer used, REF
                              at most tREFI apart. Afterwards RESULT
                              complete, EYE_DONE and ``irq``, live, shadow and
                              previous unchanged, every point and both edges
                              against the model, every read correct, no error
                              counted.
eye_scan_abort        1       A complete lower-eye scan at BURSTS 0 (one        Eye scanner
                              burst). An upper-eye scan aborted by EYE_ABORT
                              and another by a monitor alarm (LANE_ALARM 0):
                              request down within 128 clocks or the tRFC
                              rule, RESULT aborted, EYE_DONE, settings kept,
                              every changed point consistent with the
                              aborted scan and no more of them than its RDTR
                              count, then the retrain request, ALARM and
                              TRAIN_DONE. A later scan at BURSTS 15 is
                              complete and correct.
eye_scan_denied       1       Controller never grants. Three withdrawals after  Eye scanner,
                              exactly RESP_TIMEOUT, retry ACK_LATENCY +         handshake
                              BACKOFF later, UPD_TIMEOUT, PENDING kept and no
                              result or EYE_DONE, a second EYE_START ignored,
                              no RDTR. EYE_ABORT while waiting ends the next
                              granted window without a scan, RAM and
                              settings unchanged. A later scan whose
                              EYE_CFG is rewritten to another lane's lower
                              eye at BURSTS 15 while it is denied scans that
                              eye.
eye_scan_dead_lane    1       EYE_START for the dead lane (both eyes) and for   Dead lane
                              lane 20: RESULT refused, EYE_DONE, no request,
                              no RDTR, RAM and settings unchanged. A request
                              for a live lane whose EYE_CFG names the dead
                              lane at the grant is refused there, with no
                              RDTR.
eye_scan_training     1       EYE_START during the initial training is          Eye scanner,
                              refused with no request. EYE_START during a       training
                              retrain stays pending with the refused result
                              kept, its request rises only after the retrain
                              and the scan at BURSTS 15 is complete and
                              correct.
eye_scan_command      1       One controller RD 60,000 clocks into a granted    Eye scanner,
                              scan at BURSTS 1, which breaks the bus rules.     bus rules
                              The RD reaches the DRAM port, PROTO bit 0 and
                              its interrupt are set, and exactly 8,192 RDTR
                              follow the RD, so the scan restarts from its
                              first point. RESULT complete, every PI and DAC
                              code used, settings kept and every point
                              against the model.
eye_scan_late_dead    1       EYE_START for a healthy lane while a retrain      Eye scanner,
                              waits for its grant, then the lane is closed.     dead lane
                              The retrain marks it dead with DEAD_LANE, no
                              scan request rises before the retrain ends, and
                              the request is refused at its grant with no
                              RDTR. RESULT refused, EYE_DONE, RAM, AFE codes
                              and settings unchanged.
eye_scan_abort_point  1       EYE_ABORT at BURSTS 15 once the first RDTR of a   Eye scanner
                              point is on the DRAM port, in point 0 and in
                              point 200. The point is left unfinished (fewer
                              than 15 of its RDTR), no more points changed in
                              the RAM than were finished, each consistent with
                              the model, RESULT aborted, EYE_DONE, request
                              down within 128 clocks or the tRFC rule,
                              settings and AFE codes kept, PROTO clear.
eye_scan_settle       1       SETTLE 15 at CMD_DELAY 1, RL 4 and WL 4, so the   Eye scanner,
                              scanner waits after each probe change. Complete   settle time
                              scans at BURSTS 1 and 3 against the model. Then
                              EYE_ABORT within the wait after a probe change:
                              no RDTR after that change, RESULT aborted, no
                              more points changed than finished, settings
                              kept.
eye_scan_low_phase    1       One lane's eye moved to read phase 12 at gate RL  Eye scanner
                              + 6 and restored there. A scan at BURSTS 4 uses
                              exactly the PI codes of read phases 0 to 43, so
                              the first phase indices saturate at 0. RESULT
                              complete, 32,768 RDTR, every point and both
                              edges against the model.
eye_scan_refresh      1       tREFI 2 and tRFC 1 at CMD_DELAY 1 and RL 4,       Eye scanner,
                              trained, then a scan at BURSTS 15, so REF splits  refresh
                              the RDTR of each point. RESULT complete, every
                              point and both edges against the model, REF at
                              most tREFI apart in the window, and the request
                              falls only once tRFC has passed since the last
                              REF.
eye_scan_ref_end      1       tREFI 300 and tRFC 250 after a restore. Six       Eye scanner,
                              scans aborted at spread-out clocks and one        refresh
                              retrain: each request falls no sooner than tRFC
                              after the slice's last REF, RESULT aborted and
                              settings kept, TRAIN_DONE after the retrain.
eye_scan_in_gap       1       As retrain_in_gap with an eye-scan request at     Eye scanner,
                              BURSTS 1, the tracker switched off after the      refresh
                              grant. The clocks in which the tracker holds
                              other lanes off their live codes are printed,
                              and all 8,192 RDTR of the scan follow the last
                              of them. From the end of the gap on no lane but
                              the scanned slicer moves, RESULT complete,
                              every point against the model, PROTO clear and
                              the tRFC rule at the fall.
eye_scan_abort_wait   1       SETTLE 15 at CMD_DELAY 1, RL 4 and WL 4 after a   Eye scanner,
                              restore. EYE_ABORT at BURSTS 0 in the wait        settle time
                              after a probe change: no RDTR after the change
                              and no stored count above the 40 symbols of
                              one burst. EYE_ABORT at BURSTS 15 once the last
                              RDTR of a point is on the DRAM port: no RDTR
                              after the abort. Each abort gives RESULT
                              aborted, EYE_DONE, the request down within 128
                              clocks or the tRFC rule, no more points changed
                              than were finished, each consistent with the
                              model, settings and AFE codes kept and PROTO
                              clear.
eye_scan_restart      1       A controller RD about 100 points into a scan at   Eye scanner,
                              BURSTS 1 after a restore, then EYE_ABORT 60       bus rules
                              RDTR after the RD. One RD on the DRAM port,
                              PROTO bit 0 alone and its interrupt. The first
                              RDTR after the RD is issued more than 32 clocks
                              after the RD's last busy clock and probes the
                              first point (phase index 0, code 0). RESULT
                              aborted, EYE_DONE, no more points changed than
                              either pass finished, each consistent with the
                              model, settings and AFE codes kept.
aggressor_victim      1       AGGRESSOR_EN with one DQ and one EDC victim,      Pattern
                              from reset. Every RDTR of training and scans      engine,
                              carries the sources of section 9.8 of the         target 1
                              interface specification, all lanes pass within
                              2 steps and 2 codes, a victim-lane scan at
                              BURSTS 15 against the model, and a lower-eye
                              scan of an aggressor lane at BURSTS 2 with two
                              forced errors a burst on that lane and three
                              on both victims. Every point well inside the
                              eye reads exactly 4.
====================  ======  ================================================  =============

7 Cover Points
==============

The cover points below are ``cover property`` statements in checkers bound
to the units that make each event. Verilator counts them in every run of the
coverage build, and ``make coverage`` reports each count. A point that is
never hit, or whose checker is missing from the build, fails the target.
The points and the tests written to reach them are listed in the table
below.

=======================  ==================================================  ======================
Cover point              Event                                               Test
=======================  ==================================================  ======================
c_win_swapped            Tracking window granted and swapped                 update_cost, traffic
c_win_timeout            Tracking request withdrawn at RESP_TIMEOUT          update_timeout,
                                                                             update_denied
c_win_denied             Granted window ended by the acknowledge falling     late_ack_withdrawn,
                         before the swap                                     update_deadline
c_win_deadline           Granted window ended at WIN_DEADLINE with a lane    update_deadline
                         busy
c_escalation             Alarm crossing after RETRAIN_LIMIT retrains         escalation
c_alarm_mid_update       Alarm crossing while a granted tracking window      alarm_mid_update
                         drains or holds
c_update_refresh         Refresh gap starting while a tracking request is    update_refresh
                         high
c_retrain_in_denial      Alarm crossing while a tracking request waits for   alarm_in_denial
                         its grant
c_retrain_denied         Retrain request withdrawn at RESP_TIMEOUT           alarm_in_denial
c_gap_receive_upper      Tracker gap of the upper-threshold receive kind     traffic, track_drift
c_gap_write_first        Tracker gap of the first write kind                 traffic, track_drift
c_gap_receive_lower      Tracker gap of the lower-threshold receive kind     traffic, track_drift
c_gap_write_second       Tracker gap of the second write kind                traffic, track_drift
c_probe_clip             Probe decision with one side clipped at its range   track_range
                         end
c_threshold_range_end    Threshold flagged at the floor of its DAC range     track_range
c_rollback               Lane rolled back after a swap                       rollback_once
c_retrain_held           Retrain granted while the tracker holds steps       track_retrain_hold
c_track_config_change    TRACK changed while the tracker uses a refresh gap  track_config_change
c_lane_dead              Lane marked dead with both eyes closed              dead_lane,
                                                                             both_eyes_closed
=======================  ==================================================  ======================
