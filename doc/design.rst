======================================
Pathankot-PHY Slice Design Description
======================================

1 Structure
===========

The slice is one synchronous block on ``pk_clk``. The top level ``pk_slice``
holds only the unit instances and their wiring. The reset synchronizer, the
DFI command input register and the termination enable sit in the glue unit
``pk_glue``, so layout can place them like any other unit. Every
unit has a prefix that starts the names of the signals it drives, and
pipeline registers carry a stage suffix (``_s1``, ``_s2``). The units are
listed in the table below.

======  ========================  ============================================
Prefix  Unit                      Contents
======  ========================  ============================================
cod     Lane codec                Encoder (16 lanes), decoder (18 lanes), read
                                  and write CRC, write-CRC queue, read output
aln     Alignment                 RX input register, 3-word window, position
                                  select, gate delay line with tags, TX
                                  pattern mux and symbol delay, busy bits
pat     Pattern engine            Ternary PRBS generators and checker, DRAM
                                  pattern-register loading, WRTR data
thr     Threshold calibration     Offset cancellation, threshold sweeps
tim     Timing training           Read gate, read phase, write phase
eye     Eye scanner               Threshold-by-phase scan into a RAM
mon     Error monitor             Exact counters, windowed counts, alarms
dft     Drift tracker             Refresh-gap probing, shadow steps, verify
upd     Update controller         Settings store, PHY-update handshake,
                                  retrain escalation
seq     Training sequencer        Step order, retries, dead lanes, command
                                  path with delay and ownership
reg     Registers                 APB slave, configuration, status, interrupts
======  ========================  ============================================

2 Internal Interfaces
=====================

2.1 Command path
----------------

Every command, from the controller or from an engine, is taken at the head of
the command path. A controller command reaches the head one clock after the
DFI, through the input register of the top level, and its legality is judged
against the bus ownership of its DFI clock. The clock in which it is taken is its issue clock, shown on
``seq_iss_valid`` and ``seq_iss_op``. It reaches ``dram_cmd_*`` exactly
CMD_DELAY clocks later. The alignment unit uses the issue clock to set busy
bits and the DRAM-port clock to time the gate delay line.

An engine offers a command on ``X_cmd_valid``, ``X_cmd_op`` and
``X_cmd_addr`` and holds it until ``X_cmd_ready``. The command is issued in
the clock in which both are high. The sequencer raises ready only for the
owner and only when no command of higher priority takes the clock. The order
is controller, slice REF, pattern-register MRW, sequencer MRW, owner. The
slice issues at the head only in a clock in which a controller command there
would break the bus rules, that is with ownership taken from the DFI clock
before, so ``dfi_phyupd_ack`` reaches no ready signal in its own clock.

For a WRTR issued in clock *i*, the sequencer pulses ``seq_txpat_req`` in
clock *i* + CMD_DELAY + WL - 4 and the pattern engine drives ``pat_tx_valid``
and ``pat_tx_sym`` in the next clock. This is the clock in which the encoder
would present a controller burst for the same slot.

2.2 Write data
--------------

``dfi_wrdata_en`` in clock *t* gives ``cod_tx_valid`` and ``cod_tx_sym`` in
clock *t* + 3 (input register and two encoder stages). The alignment unit
takes ``cod_tx_*`` or ``pat_tx_*`` in clock *z* into its pattern mux register
and drives ``afe_tx_sym`` from its output register in clock *z* + 2, with each
lane's symbol delay applied there. Symbols that a delay pushes past symbol 39
go out in the next clock, and ``afe_tx_en`` covers both clocks.

2.3 Framed bursts
-----------------

``aln_rx_valid``, ``aln_rx_tag`` and ``aln_rx_sym`` carry one framed burst of
all 18 lanes in the clock *f* = *c* + GATE for a read or RDTR on the DRAM port
in clock *c*, and *f* = *c* + WL + WCRCL - RL + GATE for the returned CRC of a
WR. The tag is DATA for RD, TRAIN for RDTR and WCRC for a write CRC.
``aln_raw_sym`` is the AFE input register, every clock.

The codec decodes DATA and WCRC bursts. For each it gives ``cod_ill_valid``
with the number of illegal pairs per lane (DQ lanes are zero for WCRC) and
``cod_crc_valid`` with ``cod_crc_write`` and a failure bit per group.

The pattern engine checks TRAIN bursts. For each it pulses ``pat_res_valid``
in frame order, with per-lane counts of symbol errors (0 to 40), of upper-bit
errors and of lower-bit errors.

2.4 Pattern modes
-----------------

An engine sets the pattern mode by holding ``X_pat_valid`` with
``X_pat_mode`` until ``pat_mode_done`` pulses. The pattern engine serves only
the owner. It issues the MRW writes that the mode needs through its own
command port, and pulses done once they are issued, so every RDTR issued after
the pulse returns the new mode. It offers at most one write in two clocks,
because the next write is chosen in the clock after a take and not from the
ready, which arrives late from the PHY-update acknowledge. A request for the current mode is done at once.

The LOOP mode sets the DRAM's FIFO mode. Each WRTR then sends every DQ lane's
next 40 trits of the pattern engine's own TX generator, and the checker
compares each RDTR burst on the DQ lanes with the matching sent burst, in
order. The EDC lanes keep their PRBS.

Two rules bind the engines that use the pattern engine. A mode is requested
only when none of the engine's RDTR bursts is in flight, because the checker
reloads its copy of a generator in the clock the seed MRW is taken. In LOOP
mode no WRTR is issued while a LOOP RDTR is in flight, and an RDTR is issued
only after the WRTR bursts it reads back have left the pins, because the sent
queue is pushed at ``seq_txpat_req`` and popped at framing.

2.5 Engine step control and probes
----------------------------------

The sequencer starts an engine with a one-clock ``seq_X_start``, and holds
``seq_step`` and ``seq_lanes`` (lanes to train) until the engine's one-clock
``X_done``, which carries ``X_pass``. ``seq_abort`` ends the owner's step at
once without done. The engine then drops all probe enables.

While ``seq_owner`` names an engine, the settings store drives each lane
setting from that engine's probe where its enable is high and from live
elsewhere. An engine changes a probe of lane *l* only while ``aln_busy[l]`` is
low. ``X_ld`` loads, for every lane whose probe enable is high, the probe value
into live, shadow and previous in one clock. Timing training also loads the
gate delay with ``tim_prb_gate_en``.

The store registers ``aln_pin_busy`` once, and each lane's AFE registers
keep their value while that copy is high. A probe written on an idle lane reaches
the AFE two clocks after its write. A probe dropped by an abandoned step, or
by a change of owner, while a controller burst keeps the lane busy reaches
the AFE only once that burst has ended (interface specification, section 8),
so the engines need not follow the controller's bursts. The sequencer
restarts the step only after 32 idle clocks, by which time every held code
has been released.

2.6 Refresh gaps and tracking
-----------------------------

A REF from the controller starts a refresh gap at its issue clock. The
sequencer pulses ``seq_gap_start``, holds ``seq_gap_active`` and counts
``seq_gap_left`` down to the clock in which the controller may issue its next
command. A REF issued while the slice owns the bus reloads the count without
``seq_gap_start``, so no engine uses that gap and the update controller does
not count it as the verify gap of a swap. With tracking enabled the tracker owns the bus and the probes during
the gap until it pulses ``dft_gap_done``. It must have restored every probe
and framed every burst early enough that a controller burst issued when
``seq_gap_left`` reaches zero meets settled lanes.

The tracker posts shadow steps with ``dft_sh_we_*`` when its gap ends, and
rolls a lane back with ``dft_rollback``. ``upd_trk_hold`` is high while a
tracking request is pending or a window runs, and the tracker then skips its
dither probes but still verifies the last swap. ``upd_swap_evt`` marks the
clock of a swap. The timing rules that bind an engine in a gap, and the order
of writes in the settings store, are in the Pathankot-PHY Update Protocol,
sections 4.3 and 6.

2.7 Update controller and sequencer
-----------------------------------

``upd_bus_own`` is high while a granted window gives the slice the bus.
``upd_retrain_go`` and ``upd_scan_go`` pulse at the grant of a retrain or an
eye-scan request, and ``seq_retrain_done`` pulses in the clock after that job
ends, which is timed against the slice's REFs (section 3.9). The sequencer
issues its own REF from the clock after such a grant, before the job itself
starts, and until the job has ended. ``mon_retrain_req`` is high while any
alarm that may cause a retrain is raised, and ``mon_all_clear`` is the
all-clear condition of the interface specification, section 5.5. The
swap waits on ``aln_pin_busy`` (section 3.1) and on the command of its own
clock, and the window deadline counts from the grant while that wait lasts.

The update controller reports one-clock events on ``upd_evt`` and its retrain
state on ``upd_retrain_state``, as the two tables below list.

===  =====================================================
Bit  Event on ``upd_evt``
===  =====================================================
0    Response timeout, request withdrawn
1    Tracking window ended without a swap, with no swap
     clock up to and including the clock WIN_DEADLINE
     clocks after the grant or with the acknowledge low
     before the swap
2    Acknowledge sampled while the request was low
3    Escalation stopped at RETRAIN_LIMIT
4    Swap
7:5  Reserved, zero
===  =====================================================

=====  ==============================================
Value  ``upd_retrain_state``
=====  ==============================================
0      No retrain pending
1      Retrain requested, no grant yet
2      Retrain granted and running
3      Escalation stopped
=====  ==============================================

3 Units
=======

3.1 Alignment
--------------

The alignment unit registers ``afe_rx_sym`` (also driven as ``aln_raw_sym``)
and keeps the last three words of every RX lane. A coarse stage selects 48
symbols at a multiple of eight and a fine stage shifts by 0 to 7, so
``aln_rx_sym`` in clock *f* holds samples 40(*f* - 6) + position + *j*. The
position of a burst is the value of ``upd_rx_pos`` two clocks before the
clock in which the burst's newest word is on ``afe_rx_sym`` (clock *f* - 5,
the position clock of the interface specification, section 8). Two registers
delay ``upd_rx_pos`` on its way to the window, and the position is then
carried through both stages with the data, so a change never splits a
burst. The delay puts the position clock of a read with a trained gate
inside its pin interval, so the hold that protects the pins also protects
the framing.

The gate line is a shift register of 93 tags. A RD or RDTR on the DRAM port
in clock *c* is placed so that it leaves in clock *c* + GATE, and a WR so that
its WCRC frame leaves in clock *c* + WL + WCRCL - RL + GATE. The depths are
taken from the settings in the clock before the port clock. A depth below one
clock is served at one clock. Every frame kind keeps the remaining time of its
youngest frame, and a new frame goes no earlier than the clock after it. If
GATE, WL, WCRCL or RL change with frames in flight, frames already in the line
keep their clock and a new frame that would meet or pass the youngest frame
of its kind is framed in the clock after it. No frame is lost, doubled or
reordered.

A WCRC frame and a read frame that fall in one clock are framed once, with
the read's tag (DATA or TRAIN) and ``aln_tag_err`` high in the same clock as
``aln_rx_valid``. The codec then pops the head of its write-CRC queue and
counts it as a failed write CRC compare. No separate WCRC frame follows.

The TX path registers ``cod_tx_*`` or ``pat_tx_*`` with ``upd_tx_dly`` in
clock *z* and drives ``afe_tx_sym`` in clock *z* + 2. Burst symbol *j* goes to
index *j* + *d*, and symbols past 39 go out in clock *z* + 3, where the next
burst starts. Symbols that carry no burst are the middle level.
``afe_tx_en`` is high in every clock whose word carries a burst symbol.

The unit keeps two busy vectors, both rising in the clock after the issue
clock. ``aln_busy`` is the busy lane of the interface specification, section
8. It ends when the burst's result has returned and the burst has left the
pins, and the codec, the engines, the eye scanner, the tracker and the
sequencer wait on it. ``aln_pin_busy`` ends two clocks before the last held
clock of the same section, after which an AFE code may change, and the
update controller and the settings store use it. The table below gives the
last clock of each. No bit clears early and none is late.

==============  ==========  ===================================  ===================================
Command         Lanes       ``aln_busy`` (port clock *c*)        ``aln_pin_busy``
==============  ==========  ===================================  ===================================
RD, RDTR        0 to 17     The later of the frame clock *f*     The later of *c* + RL - 1 and
                            (*c* + GATE) and *c* + RL + 1        *f* - 7
WR, WRTR        0 to 15     One clock after the last             As ``aln_busy``
                            ``afe_tx_sym`` word of the burst
                            (*c* + WL, or *c* + WL + 1 when any
                            lane has a delay)
WR              16, 17      The later of the WCRC frame clock    The later of *c* + WL + WCRCL - 1
                            *f* and *c* + WL + WCRCL + 1         and *f* - 7
==============  ==========  ===================================  ===================================

A read loads a counter with CMD_DELAY + RL + 1 at the issue, and a WR loads
one for the EDC lanes with CMD_DELAY + WL + WCRCL + 1. Each keeps
``aln_busy`` while it is not zero and ``aln_pin_busy`` while it is above 2.
The frame terms come from the gate line's tail of each kind, which holds the
clocks left to the youngest frame, so they follow a frame that was pushed
back behind an earlier one. ``aln_busy`` keeps a lane's bit while the tail
is not zero and ``aln_pin_busy`` while it is above 7. Every bit of
``aln_pin_busy`` is therefore also set in ``aln_busy``, and an engine that
moves a probe only on an idle lane never meets the store's hold.

3.2 Lane codec
--------------

The table below gives the codec's latencies for dfi_wrdata_en in clock t and a
framed burst in clock f.

====================================  ================================================
Output                                Clock
====================================  ================================================
cod_tx_valid, cod_tx_sym              t + 3
Write CRC pushed into the queue       end of t + 3 (usable by a WCRC frame from t + 4)
cod_ill_valid, cod_ill_cnt            f + 2 (DATA and WCRC frames)
cod_crc_valid (main result)           f + 5 (DATA, WCRC, and a collision on TRAIN)
dfi_rddata_valid, _err, dfi_rddata    f + 5
cod_wq_err                            one clock after the overflow or underflow
====================================  ================================================

A collision (aln_tag_err with aln_rx_valid) pops the write-CRC queue head. On a
TRAIN frame it is reported as the frame's own result (write 1, fail 2'b11). On
a DATA frame the read result keeps its slot and the write failure follows in
the first later clock that carries no other result (normally f + 6).

The queue holds 128 entries of two CRCs. An entry lives from t + 3 to its WCRC
frame at f = t + PK_LAT_WR_AFE + 1 + WCRCL - RL + GATE, where WL and CMD_DELAY
cancel. With WCRCL 8, GATE 63 and RL taken as 0, back-to-back writes keep at
most 74 entries, rounded up to a power of two. Entries left after the EDC
lanes have been idle for 4 clocks came from write data without a WR, and the
queue is flushed. A push in the clock of a flush is dropped with the rest and
raises no overflow.

3.3 Error monitor
-----------------

A report from the codec in clock c reaches the exact counters at c + 2, the lane
windows and lane alarms at c + 4, and the slice window and slice alarm at c + 6.
Buckets end every 2^BUCKET_LOG2 clocks on a free-running count from reset.
seq_retrain_done in clock d clears every window, the slice adder and every
alarm, and mon_retrain_req is low from clock d on.

The quiet count of the interface specification, section 5.5, is ``quiet_q``
in ``pk_mon_quiet``, and ``mon_all_clear`` is high while it is 16. An alarm restarts it through
``alarm_next``, the input of ``mon_alarm``, one clock before the alarm shows.
The wait for traffic is ``heard_q``, which is cleared with the windows and
restarts the count while it is low. A report from the codec in clock c sets
it in c + 2, so the last restart of the wait is in c + 1.

3.4 Drift tracker
-----------------

Refresh gaps alternate between receive and write gaps. A receive gap probes
the read phase with one pair of points and both thresholds with another,
because the upper and lower slicers err independently and the pattern
checker counts their bit errors apart. A write gap probes the write phase.
The tracker sets the gap's pattern mode while the reads issued before the
REF drain, and changes no probe before every lane is idle. A WRTR likewise
waits for every lane, so it never meets a returning read.

The first gap after a swap first measures the live centre with two bursts:
RDTR in PRBS mode in a receive gap, and WRTR then RDTR in LOOP mode in a
write gap. A receive gap that follows a swap of any write phase measures the
LOOP centre only, because those bursts cross the TX and RX settings of every
DQ lane, and keeps its receive baseline. The measurement verifies the swap
and becomes the baseline of the next verify, so a gap with no swap to verify
spends its time on the dither. Only lanes whose live setting differs from
previous are judged by the verify. Until a gap has measured it, a baseline
is that of the trained centre, taken as no errors, so a bad swap straight
after training is rolled back too. A rolled-back lane keeps its old
baseline, clears its accumulators and skips that gap's dither. The verify
also runs while ``upd_trk_hold`` is high, when the dither is skipped.

The verify RDTR of a receive gap waits for the controller's bursts to drain
only when WL + WCRCL is more than RL. Otherwise no write CRC can be framed
after a burst issued in the gap, so the RDTR follows the controller's last
reads at once.

D is half the trained eye width plus D_MARGIN, from the trained edges, so
both probe points sit just outside the eye, where the error count of a burst
changes steeply with the offset of the centre. Each point takes four bursts. A
pair votes toward the side with fewer errors when the two sums differ by more
than one, and the votes of successive gaps meet HYSTERESIS before the setting
moves. Probes at D less margin, inside the eye, saw almost no errors until the
centre had moved by that margin, so the setting wandered by more than three
steps before it was pulled back. The trained value for RANGE is the midpoint
of the edges.

An edge on the end of its range (threshold 0 or 127, read phase 0 or 5,183,
write phase 0 or 1,023) marks where the sweep stopped and not where the eye
closes, so half the measured width undersizes the eye. When exactly one edge
lies on its range end, D is the distance from the live value to the other
edge plus D_MARGIN, if that is more than half the width plus D_MARGIN. The
one-sided points that form the first reference then lie D_MARGIN outside
the uncut edge, in the error slope, where half the cut width would put them
inside the eye with a sum of zero. Once that parameter holds a reference, D
is the distance at which the reference was summed, for pairs and one-sided
points alike. A setting that follows its eye away from the range end passes
the middle of the cut width, and half that width would then place a pair
inside the eye, where both sums are zero and no vote is cast. The rule is
applied in the point unit, so every parameter takes it.

A side closer to its range end than D is not probed, because a symmetric clip
would put both points inside the eye and vote nothing. Both probe points then
go to the other side, and their sum of eight bursts is compared with a
reference. More errors than the reference plus two move the setting toward the
rail, and fewer than the reference less two, or none at all, move it away. A
setting closer than D_FLOOR to an end is probed in the same way on its inward
side, even where a pair would fit, and only a vote away from that end is
counted, so it can follow an eye that moves back toward mid-range. Such a
probe sets the limit flag. Where D reaches past both ends, the setting is not
probed, its accumulator holds and the limit flag is set too. A step is posted
at the end of the gap as live plus or minus one, and a step outside trained
plus or minus RANGE or the code range is not posted and sets the clamp flag.

The reference stands for the sum of a pair at the centre. It is the running
average of the sums of the pairs of that lane and parameter that cast no vote
(each new sum weighs one half), and it keeps the D at which they were summed,
where the one-sided points are then placed. A pair off the centre by *e* sums
the errors at D + *e* and D - *e*, which grow steeply with *e*, so a pair that
votes is left out. On the testbench channel with D at 18, pairs of an upper
threshold 3.6 codes below its centre summed 14 to 23 errors against about 4 at
the centre, and an average that took them held the threshold there. Where the
eye is wide for its D, the quiet pairs sum few errors and the average can
settle at one or two. No one-sided sum lies more than two below such a
reference, which is why a sum of no errors also votes away from the rail. A
quiet pair of no errors starts no reference, because even that sum could not
undercut a reference of zero. Every reference can therefore move its setting
both ways. Leaving the quiet pairs of two errors or fewer out of the average
would also do that, but it raises every reference, and thresholds drifting
toward a rail then lag further. In the estimator model over 24 seeds (``make
-f dv/unit/dft/dft.mk dft-model-seeds``) the thresholds stay within 2.76 codes
and the phases within 2.84 steps of their centres. Without the two rules
(``DFT_ARGS=release=128``) quiet pairs leave references of two errors in seeds
9 and 19, and three thresholds that then turn one-sided are held while their
eyes move away, up to 19.84 codes from their centres. The reference describes
the eye and not the setting, so it is kept over a change of D_MARGIN, a clear
TRACK.ENABLE and new edges. A retrain grant drops it, because the alarm behind
a retrain may come from a changed eye. A parameter without a reference takes
its first one-sided sum as the reference and casts no vote, and after a
retrain that sum is taken at the trained setting. The next two one-sided
sums of that parameter cast no vote either and are averaged into the
reference as quiet pairs are. One sum of eight bursts can lie two or three
errors below its mean, and a reference that low holds the setting toward
the rail. The count of sums still to be averaged is kept per parameter and
is written whenever a reference is taken, so a retrain need not clear it.

Against a reference of two or less only a sum of zero votes away from the
rail, so a first one-sided sum becomes the reference only when it exceeds two.
The error slope just outside an edge is shallow, and an edge written from an
eye contour lies inside the onset of errors, so the first sum can be two or
less even D_MARGIN outside the edge. Such a sum casts no vote and drops the
reference of its parameter, and the next one-sided points of that parameter
are placed one step further out, at a seek distance kept in the register of
the reference's D, until a sum exceeds two. The seek distance is used only
where it lies past D and the points fit in the range, and it stops at the end
of the range. A lane writes the distance of a new reference or seek step one
clock after the decision, so the step and its limit stay off the decision
path. A vote away from the rail on a first sum of zero cannot stand in for the
seek, because it holds the setting at the reference's D from the onset of
errors, which lies outside a contour edge by more than D_MARGIN.

A vote at the trained eye edge against PASS_TOL cannot stand in for the
reference. Four bursts at the trained edge mostly pass, and they fail as
often as they pass only one to two codes further out, so such a vote held
thresholds near a DAC end two to three codes toward the middle of the range.
In the estimator model (``make -f dv/unit/dft/dft.mk dft-model-ends``) the
thresholds whose centre lies within D of a DAC end sit 0.26 codes toward the
middle of the range on average and at most 2.44 codes from the centre,
against 0.90 and 4.73 codes when every pair feeds the reference, a reference
is cleared by a TRACK change, a parameter without one votes at its trained
edge and any first one-sided sum becomes the reference.

With the thresholds restored at eyes centred at codes 123.5 and 4.5, whose
sweeps stop at the DAC ends, and drifting into the ends at one code per
20,000 clocks (``make -f dv/unit/dft/dft.mk dft-model-cut``), the model
keeps every threshold within 2.50 codes of its centre clipped to 0 to 127,
and all 288 thresholds whose centre passed an end carry the limit flag.
With D sized from half the cut width and any first sum taken as the
reference, the error reaches 4.00 codes and 113 of the 288 carry the flag.

When the same eyes drift from the ends toward mid-range instead (``make -f
dv/unit/dft/dft.mk dft-model-cut-inward``), every threshold stays within
2.50 codes of its centre. With the first one-sided sum alone as the
reference (``DFT_ARGS=release=256``), 11 of the 288 thresholds stray more
than three codes from their centres at some sample, by 3.50 codes at most.
Each of them holds a single first sum of three to six errors, low draws that
move the balance of its votes up to a code and a half toward the rail, on
top of the half code by which the restore puts the setting toward the end.
A setting held at D_FLOOR, as before the inward probe
(``DFT_ARGS=release=320``), leaves an upper threshold at code 126 while its
eye moves to 116.5, 9.50 codes off, and 12 of the 288 stray over three
codes. With any first sum
taken as the reference (``DFT_ARGS=release=272``) the count is 34. Over 24
seeds the averaging cuts the thresholds that stray from 30 of 864 to 3.

A one-sided reference is still the sum at the setting where it was taken,
so an offset of the setting at that moment stays in it, and the averaging
removes only the noise of the first sum. Nothing places the centre of an eye
cut by its range end.

For a read phase the one-sided sum also rises when the lane's thresholds
lag their own drift, because an offset threshold narrows the read eye.
Thresholds one to two codes behind their centres raise the count at the far
point two- to threefold, which votes the read phase toward the rail.

The edges come from the last training run of each step. For a lane and
parameter whose step has not run since reset, the edges written to the EDGE
registers are used instead, so a restored slice tracks like a trained one.
Edges of zero width leave the lane unprobed.

Every lane holds two probe-point pipelines. The first serves the parameter
in hand and takes its range end from the staged parameter select. The second
is built at the DAC width and always works on the lower threshold, which is
probed together with the upper one. The edges of the parameter in hand are
registered from the sequencer's select, beside the lane's copy of the select,
so the width subtracter starts at flops. A lane forms the votes and the
accumulator steps of both pipelines every clock from registers. It registers
the gap's decide strobe, decides the parameter in hand one clock after the
strobe and the lower threshold one clock later, so neither the strobe nor an
adder lies on the path to a step target. The lower threshold's step can so
fall in the clock that ends the gap, and it is then posted with the pending
steps. The burst results are registered where they enter the tracker,
because their valid strobe reaches the sums of every lane.

No output of the tracker depends on an input of the same clock, so a layout
of the unit alone has no path from port to port. Each lane registers its
clamp and limit flags (``dft_clamp``, ``dft_limit``) after the dead mask.
A flag therefore rises one clock after the CLAMP or LIMIT event of its lane,
and falls one clock after ``seq_lane_dead`` marks the lane dead. The limit
bit of a parameter is kept until reset once a probe has set it, because a
setting at the floor can step back from its end before software reads the
flag.
``dft_cmd_valid`` is not gated by ``own``, so it may still be high in the
clock in which the sequencer takes the bus away. The sequencer takes
commands from the owner only and ignores it, and the tracker is back in idle
in the next clock.

Commands are timed from the programmed CMD_DELAY, RL and WL. A read is
sampled from CMD_DELAY + RL - 1 clocks after its issue and a write leaves the
TX register CMD_DELAY + WL - 1 clocks after it, and the AFE code follows a
probe write by two clocks. An RDTR or WRTR therefore leads its probe write by
max(2, SETTLE + 2 - its pin latency) clocks, and every change is decided with
``seq_gap_left`` at least max(4, SETTLE + 4 - CMD_DELAY - min(RL, WL)), so
the controller's first RD or WR at the end of tRFC meets settled codes. A pair
of points that does not fit the remaining gap is dropped, and the order of the
two pairs of a receive gap alternates. The fit is judged with the idle times
of the gap's own bursts, measured from the last command to the last framed
burst. Until a burst of its kind has been measured, an idle time is taken as
its pin latency plus 16 clocks. The fit counts a pair up to its decisions,
which the lanes make five and six clocks after the pair's last idle wait,
because a gap whose ``seq_gap_left`` falls to that bound before them is
abandoned with every step it holds.

At the largest latencies (CMD_DELAY 8, RL 16, WL 8, WCRCL 8) a gap of the
default tRFC has room for one pair of points, and the gap after a swap has
room for its verify but for no pair. If every gap that probed posted its
steps, every other gap would only verify, and because the gap kinds
alternate, one kind would never be probed. The tracker therefore keeps the
gap kind over a gap that only verified a swap, and the next two gaps hold
their steps in the lanes instead of posting them. The third gap posts its
own steps together with the held ones. A receive gap with room for one pair
leaves the other pair to the next gap, which is then a receive gap too. At
these latencies every fourth gap verifies a swap and the three gaps between
probe the write phase, the read phase and the thresholds, one each, so a
swap carries at most one step of every setting. Held steps are dropped when
a swap happens or tracking is disabled before they are posted, and together
with the gap's own steps when a gap is abandoned.
At smaller latencies the gap after a swap has room for a pair, no gap only
verifies, and every gap posts its steps.

A retrain grant (``upd_retrain_go``) drops the held steps. A gap in
progress at the grant ends as after a swap, with its own steps dropped and
no verify, and a verify still due from an earlier swap is cancelled, because
the retrain loads new live values. From the grant until the next tracked gap
starts, every lane clears its votes, its references and both baselines, so
the tracker resumes as it does after the first training.

A lane steps only when the vote of the decision points the same way as the
step and brings the count to HYSTERESIS. At a fixed level this is the plain
sign-sign rule, because a count below the level reaches it only with a vote
in its own direction. After the level is lowered, a count gathered at the
old level can stand past the new one (up to six at HYSTERESIS 7), and the
rule keeps such a lane from stepping on a decision with no vote or a vote
against it. The same decision cuts the count to the level less one, with its
sign kept, because a count of minus six kept whole after HYSTERESIS went
from 7 to 2 would need eight votes up before the setting could follow a
drift upward. The votes are therefore kept over every TRACK change but a clear
ENABLE, and only their excess over a lowered level is dropped.

The tracker registers HYSTERESIS, D_MARGIN, D_FLOOR and RANGE twice on entry
and compares the two copies of the last three, so the change strobe
(``retune``) is a flop and rises in the clock in which the lanes take the
new values. Before that clock every probe of a lane was formed from the old
values, and a gap that ends then posts its steps. From the clock after it
the gap in hand posts nothing, because its probe points, limit test and
clamp window may mix both values. It otherwise runs to its end as usual, so
it verifies a pending swap and the gap kinds keep their order. Held steps
are dropped at the change, and steps that a gap ending in the clock of the
change keeps for later are dropped in the clock after it. After a change of
D_MARGIN the lanes take no reference until the next tracked gap starts
(``revote`` with the D_MARGIN flag), because a pair in hand may have one
point at each D. A change of RANGE moves no setting, because the clamp
window is compared with the live value afresh at every probe.

A clear TRACK.ENABLE acts as a retrain grant: the gap in hand ends as after
a swap, a pending verify is cancelled, and every lane clears its votes and
baselines until the next tracked gap. The references are kept.

3.5 Threshold calibration
-------------------------

The offset step forces the termination of every lane in training and
searches each slicer's code by successive approximation, in seven trials of
640 samples. A trial bit is kept when the slicer reads the undriven middle
level high in at least half of the samples, so the result is the highest
code at or below the middle level. It is stored as the slicer's OFFSET. A
search that ends at code 0 or 127 fails the lane, and every passing lane is
loaded with OFFSET + HALF_LEVEL (upper) and OFFSET - HALF_LEVEL (lower),
saturated at the range ends.

The threshold step moves both slicers of every lane in training to the same
code, from 0 to 127, and reads BURSTS_PER_POINT RDTR bursts at each code. For
every slicer the step keeps two runs of codes. The error-free run holds the
codes with at most PASS_TOL errors. It gives the edges in EDGE_THR and must be
MIN_WIDTH codes wide for the lane to pass. The crossing run holds the codes
whose error count is at most 5/32 of the symbols probed (40 per burst), which
lies near the middle of the one level that fails at each edge of the eye. Both
edges of the crossing run move with the bulk of that level's samples, not with
its rarest patterns, so noise moves them by a fraction of a code.

The trained code of a slicer is given by the first rule in the table below
that applies. A crossing run is cut when it reaches code 0 or code 127, and
an OFFSET is valid when it is neither 0 nor 127.

====  ==========================================  ==================================
Rule  Condition                                   Trained code
====  ==========================================  ==================================
1     Crossing run not cut and at least as long   Midpoint of the two crossings
      as the error-free run
2     Crossing run cut, OFFSET valid              OFFSET + HALF_LEVEL (upper),
                                                  OFFSET - HALF_LEVEL (lower)
3     Crossing run cut and at least as long as    Inner crossing moved inward by
      the error-free run, the other slicer's      half the other slicer's crossing
      crossing run neither cut nor empty          width
4     None of the above                           Middle of the error-free run
====  ==========================================  ==================================

In rule 1 each crossing is placed to half a code. An edge lies between a
failing and a passing code, and its crossing is taken in the half nearer the
passing code when the two codes' error counts add up to more than twice the
crossing level. The midpoint is rounded to the nearest code. A midpoint
exactly between two codes is moved away from the edge whose two counts have
the larger sum, because with error curves of equal slope that edge's
crossing lies further toward the passing codes. Rule 1 comes first because
it measures the lane's own level spacing.

Only the outer crossing of a slicer can be cut. With offsets within 20 codes
the middle level lies between codes 44 and 84, while the +1 level passes
code 127 for an upper offset below -15 codes and the -1 level passes code 0
for a lower offset above +16 codes. The middle level is the inner edge of
both eyes, so OFFSET plus or minus the nominal half level spacing is the
centre. OFFSET is measured on an undriven lane and is not moved by the noise
tails or by the ISI at the read phase of the step, which narrows the other
slicer's crossing width in rule 3. Because OFFSET is the code at or below the
middle level, rule 2 places a threshold up to one code below its centre.

OFFSET keeps the result of the last offset step and is zero after reset.
A retrain that starts after the offset step following a restore therefore
uses rule 3 or 4 for a cut crossing run. In rule 3 a result exactly between
two codes goes to the even code. The centres are registered one clock before
they are loaded.

3.6 Timing training
-------------------

The read-phase steps sweep every lane in training over READ_SPAN phases
centred on its live phase and read BURSTS_PER_POINT RDTR bursts at each
point. The write-phase step first sweeps the whole write-phase range in
steps of 16, and then sweeps WRITE_SPAN phases centred on the middle of the
passing run that the coarse sweep found. Each point of the write phase
writes min(BURSTS_PER_POINT, 8) WRTR bursts into the DRAM's training FIFO and
reads them back. Every lane keeps two runs of points from each sweep, as the
table below lists. Of equally long runs the first is kept.

==========  =============================================  =================================
Run         Points                                         Use
==========  =============================================  =================================
Error-free  At most PASS_TOL errors                        Pass at MIN_WIDTH, edge width,
                                                           fallback centre
Crossing    At most one eighth of the symbols probed       Trained phase
            (5 errors per burst)
==========  =============================================  =================================

The ends of the error-free run move with the rarest failing patterns, so
their spread grows with the noise. At one eighth of the symbols the count of
a point lies on the steep rise at each edge of the eye, so the ends of the
crossing run move with the bulk of the first patterns to fail. Each edge of
the crossing run lies between a passing and a failing point, whose counts p
and f are taken as joined by a straight line. The crossing is placed
(2q + 1)/8 of a step from the passing point, where q is the number of the
sums f + 3p, f + p and 3f + p that lie below four, two and four times the
level, so no divide is needed. The trained phase is the midpoint of the two
crossings, rounded to the nearest step, and a midpoint exactly between two
steps goes to the higher one.

A crossing run that starts at the first point or ends at the last point of
the sweep has lost an edge. The trained phase is then the middle of the
error-free run, rounded down, as it is when PASS_TOL is at or above the
crossing level.

The edges that the step writes for the drift tracker keep the width of the
error-free run and are placed about the trained phase, so that D keeps its
meaning and the midpoint of the edges is the trained phase. Each lane
registers the pair sums, the crossing fraction, the run update, the centre
select, the centre and the edges in turn, and the step leaves the end of a
sweep only when every lane's pipeline is empty. The start of a read sweep is
taken from the live phase while the step sets its pattern mode, at least one
clock before the first phase is loaded from it, which takes the subtracter
off the path from the live phase input to the phase registers.

Every burst of the timing steps leaves the pins after its command's own
latency, so a phase change leads the next RDTR by max(0, SETTLE + 3 -
CMD_DELAY - RL) clocks and the next WRTR by max(0, SETTLE + 3 - CMD_DELAY -
WL) clocks, both from the programmed TIMING register. The three extra clocks
cover the settings store register, a lane that runs early by up to one symbol
and one spare clock. The step waits for every busy bit of its lanes to fall
before a later phase change, so a longer latency costs time but never a
burst.

3.7 Eye scanner
---------------

The scanner holds one point at a time. It waits for the scanned lane to be
idle, writes the probe, issues BURSTS RDTR bursts once max(0, SETTLE + 3 -
CMD_DELAY - RL) clocks have passed, and stores the point's count when the
last result has returned. Four counts are packed into one RAM word, written
with the fourth. A stop (EYE_ABORT or a retrain request) is taken before the
next point or during the settle wait. During the issue of a point's bursts,
the offer is withdrawn and the results of the bursts already issued are
awaited before ``eye_done``, so no burst is in flight when the window ends.
A pattern-mode request in progress is finished first, so that the pattern
engine's copy of the DRAM registers stays true. The request, its outcome and
the lane and slicer of the last scan are held by the scanner and read in
EYE_STATUS. An EYE_START that the scanner does not accept never reaches the
update controller.

3.8 Registers
-------------

The register unit completes every APB access in its access phase, but the
address is already stable in the setup phase. A write decodes the address
registered in the setup phase. A read registers the global word in the setup
phase. For a per-lane register it registers every field of the addressed
lane, selected by the lane bits of the address alone, together with a one-hot
flag for the register offset, and picks the field in the access phase. The
lane fields are registered in every clock with no enable, which keeps the APB
inputs off their 293 flops, and the access phase reads the value of its
setup clock. A flag
registered from the setup phase of a read also gates ``prdata``, so only the
eye-scan RAM data reaches ``prdata`` from an input in the same clock, and
``prdata`` is zero outside the access phase of a read. Every register returns
the value it held in the setup phase of the read. A SHADOW write reaches the
settings store in its own access phase, so a read that follows it at once
returns the new value.

The unit is made of three modules, listed in the table below, which
``pk_reg`` instantiates under its own port list. They share the register
addresses and lane offsets through one include file, whose names follow the
software header.

==============  ===============================================================
Module          Contents
==============  ===============================================================
pk_reg_write    APB phases, write decode, configuration registers, requests,
                overrides, restore values and the clears of IRQ_STATUS and
                PROTO
pk_reg_irq      IRQ_STATUS, PROTO and ``irq``, and the STATUS and LATENCY
                words
pk_reg_read     Read decode, global and per-lane read select, eye-RAM window,
                ``prdata`` and ``pslverr``
==============  ===============================================================

3.9 Training sequencer
----------------------

The sequencer runs one job at a time: initial training, a restore, a retrain
or an eye scan. While a job owns the bus, and from the grant of a retrain or
eye scan, it issues a REF at the head of the command path once tREFI and
tRFC have both passed since the last REF from any source. With tREFI below
tRFC its REFs are therefore tRFC apart. Both counts are compared with the
live REFRESH fields. No REF is issued in a tracking window.

A job ends in the clock *t* in which the hand-back rules are met.
``seq_init_complete``, which drives ``dfi_init_complete``, rises in clock
*t* + 1. ``seq_retrain_done`` pulses in *t* + 1 and the update controller
drops the request in *t* + 2. Both rules are counted from the head clock of
the last REF, which reaches the DRAM port CMD_DELAY clocks later, as a
controller REF of the DFI clock before it does. The table below gives the
conditions in clock *t*, where *s* is the count of clocks since the last REF
from any source and *o* the count since the slice's own last REF.

============  ============================================  ===================================
Case          Retrain or eye scan                           Training or restore
============  ============================================  ===================================
Both rules    *o* >= tRFC - 2, *s* <= tREFI - ACK_LATENCY   *o* >= tRFC - 1, *s* <= tREFI - 5
              - 6
REF after t   *s* = tREFI - 1, tRFC of 1, REF in *t* + 1     None
REF in t      *s* = tREFI, tRFC of 2 or less                *s* = tREFI, tRFC of 1
Neither rule  *o* >= tRFC - 2, *s* <= tRFC + 1, or a REF    *o* >= tRFC - 1, *s* <= tRFC + 2,
              due in *t* with tRFC of 2 or less             or a REF due in *t* with tRFC 1
============  ============================================  ===================================

The first three rows apply when a clock meets both rules, that is when
tREFI is at least tRFC + ACK_LATENCY + 4 (tRFC + 4 for training and
restore). The next REF is then due no sooner than ACK_LATENCY + 4 clocks
after the request falls (4 after ``dfi_init_complete`` rises), and tRFC has
passed since the slice's last REF. The second and third rows let a job end
with a REF due. A tREFI near that bound with a tRFC of 1 or 2 needs them,
because there the only clock that meets both rules follows a REF too closely
for the job to end after it. The sequencer keeps the REF enabled for one
clock after *t*, so that the REF is issued. Where no clock meets both rules,
tRFC has passed and the last REF is no more than tRFC + 3 clocks back.

The thresholds are registered in two stages from the REFRESH and PHYUPD
fields, so that no add and compare follow each other in one clock. In the
clock of a write to either register and in the next, the thresholds lag the
write and no job ends. A REFRESH write in the clock after *t* can move a REF
that the hand-back was timed against.

Both rules are computed by one module, ``pk_seq_hand``, which the command
path instances twice. MARGIN is the fixed part of the clocks by which the
next REF must follow the hand-back, and an input adds ACK_LATENCY to it for
the request. OFFSET is the count of clocks from *t* to the hand-back, and the
module keeps one due clock for each of the OFFSET clocks before a REF in
which a job may end. The two instances are listed in the table below.

========  ======  ======  =====================  ==============================
Instance  MARGIN  OFFSET  Added margin           Output
========  ======  ======  =====================  ==============================
u_hand    4       2       ACK_LATENCY (0 as 1)   Request of a retrain or scan
u_init    4       1       None                   ``dfi_init_complete``
========  ======  ======  =====================  ==============================
