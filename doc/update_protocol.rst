=============================
Pathankot-PHY Update Protocol
=============================

1 Design
========

The update controller ``pk_upd`` changes lane settings while the memory
controller keeps running. It holds the settings store (live, shadow and
previous copies of every lane setting), drives the AFE control outputs, and
runs the PHY-update handshake that borrows the command bus for a swap, a
retrain or an eye scan. The drift tracker measures and rolls back inside
refresh gaps, and the sequencer runs retrains and scans, but the rules that
make a change safe meet in this unit and are collected here.

The protocol guarantees the four properties below, which the models of
section 7 check:

1. No AFE code of a lane changes in a clock that a burst of that lane holds
   (interface specification, section 8), and no burst reaches a pin within
   SETTLE clocks of a change of its lane.
2. Every update request ends in a grant and a swap, or in a timeout or
   withdrawal that leaves live unchanged.
3. A rollback restores exactly the live code that the last swap replaced.
4. One party at a time issues commands, and the controller never issues a
   command inside tRFC of a REF that it cannot see.

All times below are in clocks of ``pk_clk``. Register fields are those of the
interface specification, section 9.

2 Handshake
===========

2.1 Signals and timing
----------------------

``dfi_phyupd_req`` and ``dfi_phyupd_type`` are registers. The type is written
only in the clock before the request rises and is stable while the request is
high. A grant is ``dfi_phyupd_ack`` sampled high in a clock in which the
request is high, and a grant in the clock in which the response timeout
expires counts.

The controller's response latency is defined on the sampled signals. An
acknowledge that is high in clock *t* may answer the request in any of the
clocks *t* - ACK_LATENCY to *t* - 1, and an acknowledge may fall in the first
clock in which the request is low. When the request falls in clock *f*, the
acknowledge is therefore low from clock *f* + ACK_LATENCY on. The controller issues its first command in
the first clock in which its acknowledge is low, which is clock *f* at the
earliest.

2.2 Rules
---------

The rules of the handshake are listed in the table below.

===  ======================================================================
No.  Rule
===  ======================================================================
H1   A tracking, retrain or eye-scan request rises only after the
     acknowledge has been low for ACK_LATENCY consecutive clocks with the
     request low. The count starts in the clock in which the request falls,
     for every fall, whether it ends a grant, a timeout or a withdrawal.
H2   The release tail of a grant is the acknowledge staying high
     continuously after the request falls, for at most ACK_LATENCY clocks.
     It is not flagged.
H3   Any other acknowledge sampled high while the request is low is ignored,
     raises ``upd_evt`` bit 2 and so sets PROTO bit 4. This includes a late
     acknowledge of a withdrawn request and a tail longer than ACK_LATENCY
     clocks.
H4   No grant within RESP_TIMEOUT clocks of the request rising withdraws the
     request, keeps live and shadow, and raises ``upd_evt`` bit 0. The next
     request waits BACKOFF clocks after the quiet interval of H1, except a
     retrain request that follows the withdrawal of a tracking or eye-scan
     request, which waits only for the quiet interval.
H5   The slice owns the command bus while a request is granted and in every
     clock in which the acknowledge is high (``upd_bus_own``).
===  ======================================================================

H1 covers more than withdrawals. If it held only after a withdrawal, an alarm
in the last clock of a retrain or tracking window would raise the next request
while the old acknowledge is still high, and the slice would take that
acknowledge as the grant of a request that the controller never saw.

3 Tracking Window
=================

3.1 Request
-----------

A tracking request is raised from idle when all of the conditions in the
table below hold.

=====================================  ===================================
Condition                              Reason
=====================================  ===================================
Shadow differs from live on a lane     Something to swap. With
that is not dead, with TRACK.ENABLE    TRACK.ENABLE clear only UPDATE_REQ
set, or UPDATE_REQ was written         asks, so software can write several
                                       fields before the swap.
MIN_INTERVAL clocks since the last     Bounds the update rate
tracking request ended
No refresh gap active                  The tracker may own the gap
(``seq_gap_active`` low)
No verify due (section 4.2)            The rollback baseline must belong
                                       to the swap it judges
No retrain or eye-scan need            Those go first
Quiet interval of H1 complete          Stale acknowledge
=====================================  ===================================

3.2 Drain, swap and release
---------------------------

After the grant the window waits until ``aln_pin_busy`` is zero and no burst
command is issued. A lane's bit is high from the clock after a burst
command's issue clock up to two clocks before the burst's last held clock *L*
(interface specification, section 8), which is the last clock in which the
burst's samples or its position clock use the lane's codes. The issue clock
must be included because a controller that breaks H5 can issue a command in
the very clock in which the swap is decided.

The swap is decided in clock *s* and copies shadow into live and live into
previous for every lane at the end of that clock. The AFE output registers
follow in clock *s* + 2, the clock after the last held clock of every burst
issued before *s*, and the alignment takes the new positions for the bursts
whose position clock is *s* + 2 or later. Live changes in clock *s* + 1,
which can be the last held clock of a burst, but live acts on no burst
before the AFE outputs do. The request stays high for H clocks after *s*,
where

    H = max(2, SETTLE + 1 - CMD_DELAY - min(RL, WL))

A controller command in the first clock with the request low, *s* + H + 1, is
then issued after the AFE outputs have changed, so no burst is in flight at the
change, and it reaches its pin no sooner than *s* + 2 + SETTLE. The earliest
pin arrival of a command, CMD_DELAY + min(RL, WL) clocks after its issue clock,
uses the fact that the write data of a WR issued in clock *c* leaves the pins
in clock *c* + CMD_DELAY + WL. With the defaults H is 2 and the request falls
in clock *s* + 3.

A burst command driven on the DFI in the clock before the acknowledge, and
issued in the grant clock *g*, has its DRAM port clock at *c* = *g* +
CMD_DELAY and its last held clock at *L*. The swap then comes in clock *g* +
CMD_DELAY + (*L* - *c*) - 1, and the request falls H + 1 clocks later, so
the window blocks

    CMD_DELAY + (L - c) + H + 1

clocks of traffic. For a RD, *L* - *c* is the larger of RL + 1 and GATE - 5.
For a WR it is the largest of WL + WCRCL + 1, WL + WCRCL - RL + GATE - 5 and
WL + 2 (WL + 3 with a symbol delay). With a gate of RL + 4 to RL + 6 the
frame terms never decide, and a window after a RD blocks RL + CMD_DELAY + H
+ 2 clocks, 28 at CMD_DELAY 8, RL 16 and H 2. Where H is above 2 that is RL
+ SETTLE - min(RL, WL) + 3, the least that any window can block.

3.3 Deadline and early release
------------------------------

If there is no swap clock up to and including clock *g* + WIN_DEADLINE, the
window ends without a swap. Live and shadow are kept, the request falls,
``upd_evt`` bit 1 is raised, and a new request follows the quiet interval
and BACKOFF. A burst driven in the clock before the acknowledge puts the
swap CMD_DELAY + (*L* - *c*) - 1 clocks after the grant (section 3.2), so a
WIN_DEADLINE below that can end the window of a controller that keeps every
rule without a swap. With the default WIN_DEADLINE of 64 and a gate of RL +
4 to RL + 6, a window ends at the deadline only if the controller broke H5.
An acknowledge that is low in a clock after the grant, up to and including
the clock that would have been the swap clock, ends the window the same
way.

4 Refresh Gaps and Verify
=========================

4.1 Requests that meet a refresh gap
------------------------------------

The controller may issue REF while a request is pending and not yet granted.
The cases are given in the table below.

=======================================  ====================================
Case                                     Outcome
=======================================  ====================================
Tracking request pending when the REF    Request stays high and its response
is issued                                timer keeps running. The tracker
                                         sees ``upd_trk_hold`` and skips its
                                         dither probes in that gap.
Tracking request rising in the clock     Allowed. The tracker samples
of the REF                               ``upd_trk_hold`` in every clock of
                                         its drain and skips the probes.
Grant of a tracking request inside a     Normal window. No engine owns the
gap                                      gap, so the drain and swap run
                                         inside it.
Grant of a retrain or eye scan inside a  The sequencer starts the job only
gap held by the tracker                  after ``dft_gap_done``. The
                                         request stays high meanwhile.
Retrain need during a gap                Request raised at once. The verify
                                         of that gap still runs.
=======================================  ====================================

4.2 Verify
----------

Every swap makes a verify due. The first refresh gap that starts after the
swap measures the live centre of every setting and rolls back each lane that
got worse (interface specification, section 5.3). The verify is due until
that gap ends, and no tracking request is raised before. A retrain, eye scan
or restore load clears it, because previous then holds the new trained value.
Only a gap that starts with ``seq_gap_start`` counts. A REF that the
controller issues while the slice owns the bus, such as one in the clock of
its acknowledge, holds the controller off for tRFC but opens no gap for the
tracker, so it neither verifies the swap nor ends its verify.

Without this rule a software override written after a swap can raise a second
request before the gap. The second swap then overwrites previous, and a
rollback restores the first swap's value, whose quality was never measured.
If instead the second request is granted inside the verify gap, the window
waits for the tracker's bursts and ends at its deadline.

4.3 Engine timing in a gap
--------------------------

Engines change the AFE codes through their probe registers and the store's
output register, so a code changes two clocks after the clock in which the
engine decides. The rules that follow are binding on the drift tracker and on
any engine that owns a gap.

1. A probe of lane *l* changes only in a clock in which ``aln_busy[l]`` is
   low.
2. The settle time of a probe is counted from the change of the AFE output,
   two clocks after the probe write. An RDTR issued in the clock after a
   probe write lands inside the settle time.
3. The last change of a gap, including the restore of every probe and a
   rollback, is decided in a clock with ``seq_gap_left`` at least
   max(3, SETTLE + 2 - CMD_DELAY - min(RL, WL)). A later change meets the
   controller's first command after tRFC in flight or its burst inside the
   settle time.

5 Retrain, Eye Scan and Escalation
==================================

5.1 Retrain request
-------------------

A rising edge of ``mon_retrain_req`` after ``dfi_init_complete`` is an alarm
crossing. It sets the retrain need unless a retrain is already needed or
granted, or escalation has stopped. A TRAIN_START written after
``dfi_init_complete`` sets it as well, and is not counted for escalation. The
need is cleared by the grant.

A pending tracking or eye-scan request is withdrawn at once, a granted
tracking window is finished, any tracking backoff is cut short, and the retrain
request rises after the quiet interval of H1. The bound from the crossing to
the rising request is

    WIN_DEADLINE + H + 2 x ACK_LATENCY + 4

which is 78 clocks with the defaults and 286 with the largest register
values, inside the 1,024 of the requirement. A retrain request that times out
is retried after BACKOFF, while the link keeps running on live.

5.2 Retrain and eye-scan window
-------------------------------

The grant pulses ``upd_retrain_go`` or ``upd_scan_go``. The sequencer starts
the job once the tracker has released any gap it holds, so a verify in
progress ends first. Controller bursts issued before the grant can still be in
flight, so every engine of the job moves a probe only on an idle lane, as in
section 4.3. The request falls in the clock after
``seq_retrain_done``, which the sequencer raises only once tRFC has passed
since its own last REF, because the controller cannot see that REF. Alarm
crossings while a retrain is granted are discarded, since the monitor's
windowed counts are cleared at its end.

5.3 Escalation
--------------

The retrain count and the escalation stop follow the interface
specification, section 5.4. A stop raises ``upd_evt`` bit 3. The controller
clears both in the clock after ``mon_all_clear`` is high outside the RUN
state, which holds from the clock after a retrain or eye-scan grant to the
clock of ``seq_retrain_done``. The monitor's all-clear can still be high in
that last clock, because the restart of its quiet count shows only in the
next one, and it may have risen during a run that outlasts a monitor window.
``upd_retrain_state`` reports the state as listed in the table below.

=====  ================================================
Value  State
=====  ================================================
0      No retrain needed
1      Retrain needed or requested, no grant yet
2      Retrain granted and running
3      Escalation stopped
=====  ================================================

6 Settings Store
================

Every lane setting has a live, a shadow and a previous register, and the slice
gate delay has one register. The writes that can meet in one clock on one
setting are resolved in the order of the table below, first row first.

=====================  =========================================================
Write                  Effect
=====================  =========================================================
Restore load           Live, shadow and previous take the RESTORE value
Training load          Live, shadow and previous take the owner's probe, on
                       every setting whose probe enable is high
Rollback of the lane   Live takes previous. Shadow takes previous, or an
                       override in the same clock.
Swap                   Live takes shadow and previous takes live. Shadow keeps
                       its value, or takes an override or else a tracker step
                       in the same clock.
Override               Shadow takes the register value
Tracker step           Shadow takes the tracker value
=====================  =========================================================

The AFE outputs and the positions and symbol delays to the alignment unit are
registers loaded every clock from the owner's probe where its enable is high
and from live elsewhere, and they keep their value while ``aln_pin_busy``
of the lane was high in the clock before. They change only when live or a
probe changes. A lane's PI code and its position, and a TX PI code and its
symbol delay, come from one register each and always change in the same
clock. The alignment takes the position two clocks later, at the position
clock of the interface specification, section 8.

7 Model Check
=============

7.1 Models
----------

Two Murphi models check the protocol at the smallest sizes at which its
requests collide. ``make -C dv/model`` builds and runs both, then removes each
rule of section 8 in turn and expects its counterexample. CI runs it as
``make model``, and it took 190 seconds on one thread (``MODEL_THREADS=1``)
on a loaded machine. Each verifier is generated by
rumur and compiled with ``-O2 -mcx16``, and a run longer than 300 seconds
fails. Idle fields are left undefined, and reading one is an error.

The handshake model steps the update controller, a controller that may
acknowledge promptly, late, in the withdrawal clock or never, two lanes (a DQ
lane and its EDC lane), refresh gaps with a verify or probe engine, register
and tracker shadow writes, alarms and escalation. A controller that breaks H5
may issue RD or WR inside a tracking window. An acknowledge that a state does
not expect is an error.

The pipeline model steps the issue-clock busy and pin busy bits, the command
delay, bursts to their pins, position clocks and frames, the swap decision,
the store's live, shadow and previous, the probe registers and the AFE output
register with its hold. It checks every burst against the settle time at its
pin and against a code change up to its last pin interval and its position
clock, which is *f* - 5, or *f* - 3 with rule C13 removed. The pin busy bits
follow the last held clock of the interface specification, section 8.

The sizes and results of the two models are listed in the table below. The
run times are for one thread.

=============  ============================================  ========  ===========
Model          Sizes                                         States    Time
=============  ============================================  ========  ===========
Handshake      ACK_LATENCY 2, RESP_TIMEOUT 3, WIN_DEADLINE   323,962   44 s
               4, H 1, BACKOFF 2, tRFC 6, read held 2
               clocks, write CRC held 3, retrain up to 4
               clocks, RETRAIN_LIMIT 2, two setting values
Pipeline       CMD_DELAY 2, RL 2, WL 1, WCRCL 1, GATE RL +   733,044   100 s
               5, SETTLE 4, H 2, tRFC 15, ACK_LATENCY 2,
               two setting values
=============  ============================================  ========  ===========

7.2 Checks
----------

The checks of the two models are listed in the table below.

=================================================  ===========  ===========
Check                                              Handshake    Pipeline
=================================================  ===========  ===========
Live changes only outside the held clocks          yes          no
No AFE code change in a clock that a burst holds   no           yes
No burst at its pin within SETTLE of a change      no           yes
No controller command before a pending AFE change  no           yes
No acknowledge that a state does not expect        yes          yes
No stray-acknowledge flag on a release tail        yes          no
Rollback restores the code before the swap         yes          yes
Deadline reached only with a controller            yes          no
breaking H5, with a gate of RL + 4 to RL + 6
Controller command never inside a slice tRFC       yes          no
Retrain engine moves no probe on a busy lane       yes          no
Retrain request within its bound of the crossing   yes          no
Request held no longer than its bound              yes          no
Probe restored before the gap ends                 no           yes
Deadlock                                           yes          yes
=================================================  ===========  ===========

7.3 What the models leave out
-----------------------------

The models leave out lane counts above two, setting values beyond two, the
eye-scan type (a retrain stands for it), MIN_INTERVAL, tREFI and the slice's
periodic REF (one REF at any clock of a retrain stands for them), dead lanes,
the monitor's windows (an alarm is a level set and cleared at any clock), and
the tracker's dither steps (a shadow write at any clock stands for them). The
handshake model has one engine burst per gap and held spans of fixed length,
and the pipeline model has no timeouts, retrain or escalation. The pipeline
model has one gate, RL + 5, the smallest at which a position taken with the
PI code falls after the last sampled interval, and no TIMING or gate change.
The gates RL + 4 and RL + 6 and the largest latencies are covered by the
alignment unit tests of rules C12 and C13. A controller that breaks H5 issues no REF in
either model. That case is covered by the ``update_refresh`` test, and its
rule (section 4.2) opens no gap, so it adds no state that the models check.

8 Counterexamples and Tests
===========================

Each rule in the table below is needed. With the rule removed from its model
(the switch named in the second column set false), the model ends in the
failure named in the third column. The failing trace is the stimulus of the
test listed for it in the next table.

===  =================  ==================  ===================================
No.  Rule               Switch              Failure without the rule
===  =================  ==================  ===================================
C1   H1 after a         QUIET_WITHDRAW      Late acknowledge of a withdrawn
     withdrawal                             tracking request taken as the
                                            retrain grant, then falls
C2   H1 after a grant   QUIET_EVERY_FALL    Release tail of a retrain taken as
                                            the grant of the next retrain
C3   H2                 TAIL_IGNORED        Every completed window flagged as a
                                            stray acknowledge
C4   Section 4.2        VERIFY_FIRST        Second swap before the verify gap,
                                            rollback to the wrong code, or a
                                            window granted inside the verify
                                            gap reaching its deadline
C5   Busy from the      SWAP_BYPASS         Swap in the clock of a controller
     issue clock                            RD, live changes under the burst
C6   Busy rule for the  RETRAIN_DRAINS      Retrain engine moves a probe with a
     retrain engines                        write CRC in flight
C7   Request held for   RETRAIN_WAITS_RFC   Controller RD inside tRFC of the
     tRFC after a                           slice's last REF
     slice REF
C8   Busy set at the    BUSY_FROM_DFI       Probe written while an RDTR sits in
     issue clock, not                       the command delay, AFE code changes
     the DRAM port                          under it
C9   Hold of H clocks   HOLD_FULL           With H - 1, a controller WR reaches
                                            its pin inside the settle time
C10  Section 4.3 rule   GAP_DEADLINE        Probe restored in the last gap
     3                                      clock, the controller's first RD
                                            meets an unsettled lane
C11  Section 4.3 rule   SETTLE_AT_AFE       RDTR issued in the clock after a
     2                                      probe write, AFE code changes under
                                            it
C12  Pin busy to two    PIN_HOLD_END        Swap in clock *L* - 2 of a read,
     clocks before the                      AFE code changes in its last
     last held clock                        sampled interval
C13  Position clock     POS_AFTER_PI        Swap after a read's pins are free,
     *f* - 5                                the read framed with the new
                                            position
===  =================  ==================  ===================================

The tests are run once the update controller lands, C1 to C5 and C9 in the
unit testbench of the update controller (``make -f dv/unit/upd/upd.mk test``),
C12 and C13 in that of the alignment unit (``make -f dv/unit/aln/aln.mk
aln-test``) and the others at the top level. Their stimuli and expected results are
listed in the table below.

===  ==================  ===========================================  ===========================================
No.  Test                Stimulus                                     Expected
===  ==================  ===========================================  ===========================================
C1   late_ack_retrain    Tracking request, no grant, alarm crossing,  Withdrawal, no grant taken, ``upd_evt``
                         acknowledge from the withdrawal clock on,    bit 2, retrain request only after
                         held for ACK_LATENCY clocks                  ACK_LATENCY clocks of low acknowledge,
                                                                      then a normal grant
C2   tail_then_request   Retrain granted and done, alarm crossing as  Next request rises only after the tail has
                         the request falls, acknowledge tails of 1    fallen and ACK_LATENCY low clocks, no
                         to ACK_LATENCY clocks                        ``upd_evt`` bit 2
C3   release_tail        200 windows with tails of 0 to               No ``upd_evt`` bit 2, so no PROTO bit 4
                         ACK_LATENCY clocks
C4   verify_first        Swap, override written, UPDATE_REQ with      No second request until the first gap
                         MIN_INTERVAL 0, no REF for 200 clocks, then  after the swap has ended, rollback
                         REF and a rollback in the gap                restores the pre-swap code exactly
C5   swap_with_command   Controller issues RD or WR in every clock    No swap while a command is issued, no AFE
                         in which its acknowledge is high             change with a lane busy, deadline reached,
                                                                      ``upd_evt`` bit 1
C6   retrain_drain       Alarm crossing with a WR issued in the       First probe of the retrain after the CRC
                         clock before the grant                       word is compared, exact CRC counts
C7   retrain_own_ref     Retrain long enough for slice REFs, done in  Request falls no sooner than tRFC after the
                         the clock after a slice REF, controller RD   slice REF, DRAM model sees no RD inside
                         at the first legal clock                     tRFC
C8   probe_in_delay      Tracker probe on a lane whose RDTR was       No AFE change while the lane's busy bit is
                         issued CMD_DELAY - 1 clocks before           low only because of the delay, invariant 1
C9   hold_settle         SETTLE 8, CMD_DELAY 1, WL 6, RL 4, and four  Request held H = 4 clocks after the swap
                         other latency sets, controller dropping the  (H of each set), no command before the
                         acknowledge and issuing WR or RD in the      AFE change, every burst at its pin after
                         first clock with the request low             the settle time
C10  gap_last_restore    Tracker restoring probes as late as          Restore decided with ``seq_gap_left`` at
                         allowed, RD at the first clock after tRFC    least the rule 3 margin, invariant 1
C11  probe_then_rdtr     Tracker issuing RDTR as soon as allowed      Every RDTR burst sampled at least SETTLE
                         after each probe write                       clocks after its AFE change
C12  pin_busy,           Every burst kind alone and in trains at      ``aln_pin_busy`` high exactly to two clocks
     swap_clock          CMD_DELAY 8, RL 16, WL 8 with gates 20, 21,  before the last held clock, swap clock *g* +
                         22, 28 and 40, random latencies, and one     CMD_DELAY + (*L* - *c*) - 1 after a burst in
                         burst in the grant clock *g* at eight        the grant clock, window within 32 clocks
                         latency sets                                 where section 5.3 says so
C13  pos_clock           A read at gates RL + 4 to RL + 6 with the    Read framed with the new position for a
                         position changed from a wrong to the right   change in clock *f* - 5 or earlier and with
                         value in clock *f* - 8 to *f* - 2            the old one for a change in *f* - 4 or later
===  ==================  ===========================================  ===========================================

The other tests of the unit testbench are listed in the table below. Every
test also runs the bound checker and compares the settings store and the AFE
outputs with a reference copy in every clock.

=========================  ==========================================================
Test                       Checks
=========================  ==========================================================
window                     20 windows under traffic, swap in one clock, previous
                           kept, request held H clocks
timeout                    RESP_TIMEOUT, quiet interval and BACKOFF before the retry,
                           live kept, grant in the timeout clock wins
retrain_bound              60 alarm crossings against pending, granted, denied and
                           backed-off requests, retrain request within the bound of
                           section 5.1
escalation                 RETRAIN_LIMIT, ``upd_evt`` bit 3, retrain state 3, clear by
                           ``mon_all_clear``, software retrain
escalation_long_retrain    Retrains of 1,536 clocks against a window of 256 clocks,
                           with ``mon_all_clear`` from a model of the quiet count of
                           the interface specification, section 5.5. A lane that
                           fails after every retrain escalates at crossing
                           RETRAIN_LIMIT + 1. A clean spell that ends 4 clocks
                           before the earliest all-clear keeps the count, and one
                           that ends 4 clocks after the latest clears it.
store                      Swap and override, rollback and override, rollback and
                           tracker step, override and tracker step in one clock,
                           probes, training load, eye-scan window
soak                       30,000 clocks of random traffic, answers, overrides,
                           alarms, refresh and eye scans
broken_ack                 Acknowledge dropped inside a window (ends it like the
                           deadline, no swap) and a tail longer than ACK_LATENCY
                           (``upd_evt`` bit 2)
reset_mid                  Reset inside a request, restore and a window after it
zero_fields                RESP_TIMEOUT 0 with no acknowledge (request high one
                           clock, timeout flagged, a grant in that clock taken),
                           WIN_DEADLINE 0 and ACK_LATENCY 0 with reads in every
                           clock (deadlines) and with none (swap)
=========================  ==========================================================
