===========================================
Pathankot-PHY Slice Interface Specification
===========================================

1 Design
========

The slice ``pk_slice`` is the digital half of one PAM3 graphics-DRAM PHY slice
with 16 DQ lanes and 2 EDC lanes. Every lane runs at 32 Gb/s, which is 40
ternary symbols per lane in each clock of the PHY logic clock ``pk_clk``
(533 MHz, 1.875 ns). One clock of symbols on every lane is one burst, so the
slice moves 960 data bits per clock in each direction.

Toward the memory controller the slice presents a DFI-style command, write
data, read data and PHY-update interface. Toward the analog front end (AFE)
it drives symbol words, phase-interpolator (PI) codes, slicer threshold codes
and termination enables, and it receives sampled symbol words. Toward the
DRAM it drives a command port. Software reaches it through APB3.

The slice has one clock and one reset domain. ``pk_rst_n`` asserts
asynchronously and is released through a two-flop synchronizer, so the logic
leaves reset on the second rising edge of ``pk_clk`` after ``pk_rst_n`` rises.

2 Ports
=======

2.1 Port list
-------------

The ports of ``pk_slice`` are listed in the table below. A lane-indexed bus
holds lane *l* in bits ``[w*l + w-1 : w*l]`` for a field of width *w*. RX lanes
0 to 15 are DQ lanes and RX lanes 16 and 17 are the EDC lanes of byte groups
0 and 1. TX buses cover the 16 DQ lanes only.

=====================  =====  ======  ==========================================
Port                   Dir    Width   Function
=====================  =====  ======  ==========================================
``pk_clk``             in     1       PHY logic clock
``pk_rst_n``           in     1       Reset, active low, asynchronous assert
``dfi_cmd_valid``      in     1       Command valid
``dfi_cmd_op``         in     3       Command opcode (section 4.1)
``dfi_cmd_addr``       in     32      Burst address or MRW payload
``dfi_wrdata_en``      in     1       Write burst valid
``dfi_wrdata``         in     960     Write burst, lane-major
``dfi_rddata_en``      in     1       Read enable, with every RD
``dfi_rddata_valid``   out    1       Read burst valid
``dfi_rddata``         out    960     Read burst, lane-major
``dfi_rddata_err``     out    1       Read burst error flag
``dfi_phyupd_req``     out    1       PHY-update request
``dfi_phyupd_type``    out    2       PHY-update type
``dfi_phyupd_ack``     in     1       PHY-update acknowledge
``dfi_init_complete``  out    1       Training done, controller owns the bus
``dram_cmd_valid``     out    1       DRAM command valid
``dram_cmd_op``        out    3       DRAM command opcode
``dram_cmd_addr``      out    32      DRAM burst address or MRW payload
``afe_rx_sym``         in     18x80   Sampled symbols, 40 per lane
``afe_tx_sym``         out    16x80   Transmit symbols, 40 per lane
``afe_tx_en``          out    1       Transmit drive enable
``afe_rx_pi``          out    18x6    RX PI code per lane
``afe_tx_pi``          out    16x6    TX PI code per lane
``afe_thr_upper``      out    18x7    Upper slicer threshold DAC code
``afe_thr_lower``      out    18x7    Lower slicer threshold DAC code
``afe_term_en``        out    18      Receiver termination enable
``psel``               in     1       APB select
``penable``            in     1       APB enable
``pwrite``             in     1       APB write
``paddr``              in     16      APB byte address
``pwdata``             in     32      APB write data
``prdata``             out    32      APB read data
``pready``             out    1       APB ready
``pslverr``            out    1       APB error
``irq``                out    1       Interrupt, level, active high
=====================  =====  ======  ==========================================

2.2 Build parameters
--------------------

Two parameters of ``pk_slice`` leave units out of a build. The table below
lists them.

==================  =======  =================================================
Parameter           Default  Effect when 0
==================  =======  =================================================
``PK_EYESCAN_EN``   1        No eye scanner and no result RAM
``PK_TRACKER_EN``   1        No drift tracker. Refresh gaps are not used and
                             shadow settings change only by register overrides.
==================  =======  =================================================

2.3 Registers of a reduced build
--------------------------------

A build without the eye scanner or the tracker keeps the whole register map
of section 9, and every access completes as in the full build. The registers
and requests that belong to an absent unit behave as listed in the table
below.

==================  ===========================  ==============================
Parameter at 0      Register or request          Behaviour
==================  ===========================  ==============================
``PK_EYESCAN_EN``   CTRL.EYE_START,              Ignored. No request is raised,
                    CTRL.EYE_ABORT               STATUS.EYE_BUSY stays 0 and
                                                 EYE_DONE is never raised.
``PK_EYESCAN_EN``   EYE_CFG                      Read and written as usual, no
                                                 effect
``PK_EYESCAN_EN``   EYE_STATUS                   Reads zero
``PK_EYESCAN_EN``   Eye-scan RAM window          Reads zero, writes ignored,
                                                 no error
``PK_TRACKER_EN``   TRACK, VERIFY                Read and written as usual.
                                                 TRACK.ENABLE acts as clear.
``PK_TRACKER_EN``   CTRL.UPDATE_REQ              Tracking request and window as
                                                 in the full build. The swap is
                                                 never verified or rolled back.
``PK_TRACKER_EN``   LANE_CLAMP, LANE_LIMIT,      Read zero
                    LANE_STAT bits 8 and 9
``PK_TRACKER_EN``   CLAMP, LIMIT and ROLLBACK    Never raised
                    interrupts
``PK_TRACKER_EN``   Controller REF               Holds the controller off for
                                                 tRFC as in the full build. No
                                                 engine uses the gap.
==================  ===========================  ==============================

3 Symbols, Line Code and CRC
============================

3.1 Symbols
-----------

A symbol is two bits in thermometer form, the upper slicer bit over the lower
one. Symbol *i* of a lane word sits in bits ``[2i+1:2i]`` and symbol 0 is the
earliest in time.

=========  ======  ======================================================
Code       Level   Meaning
=========  ======  ======================================================
``2'b00``  -1      Both slicers low
``2'b01``  0       Lower slicer high, upper low
``2'b11``  +1      Both slicers high
``2'b10``  none    Bubble, upper high and lower low. Never transmitted.
=========  ======  ======================================================

3.2 Line code
-------------

Three data bits map to one pair of symbols. Pair *k* of a lane word is
symbols 2k and 2k+1 and carries bits ``[3k+2:3k]`` of the lane's 60-bit word.
DFI data is lane-major, so bits ``[60p+59:60p]`` belong to DQ lane *p*. The
pair for each 3-bit value and the ninth, illegal pair are defined in the
localparam include file ``pk_code.vh``, which can be replaced without a change
to any logic. The house table is given below as (first, second) levels.

=======  ========  =======  ========
Value    Pair      Value    Pair
=======  ========  =======  ========
0        (-1, -1)  4        (0, +1)
1        (-1, 0)   5        (+1, -1)
2        (-1, +1)  6        (+1, 0)
3        (0, -1)   7        (+1, +1)
illegal  (0, 0)
=======  ========  =======  ========

A received pair that is the illegal pair or holds a bubble is an illegal
pair. It decodes to value 0 and is counted.

3.3 Burst CRC and EDC word
--------------------------

Each byte group *g* (DQ lanes 8g to 8g+7) has its own CRC over its 480 data
bits, which are bits ``[480g+479:480g]`` of the burst. The register starts at
``PK_CRC_INIT`` and takes one data bit per step, bit 0 of the group first:
the feedback is the register's top bit XOR the data bit, the register shifts
left by one and, when the feedback is 1, is XORed with ``PK_CRC_POLY``. There
is no reflection and no final inversion. The house CRC is 16 bits wide with
polynomial 0x1021 and initial value 0xFFFF. The house hold pattern is
0xA5C3A5C3A5C in bits [59:16].

The DRAM returns the CRC on the group's EDC lane as a 60-bit EDC word. The CRC
occupies bits ``[PK_CRC_W-1:0]`` and bits ``[59:PK_CRC_W]`` are the hold
pattern ``PK_EDC_HOLD``. The EDC word is line-coded like a DQ lane. A CRC
failure is any difference between the received EDC word and the expected one,
hold bits included.

4 DFI Interface
===============

4.1 Commands
------------

A command is taken in every clock in which ``dfi_cmd_valid`` is high. The
opcodes are listed in the table below. A valid command with opcode NOP or 7
is ignored.

======  ======  ==============================================================
Code    Name    Use
======  ======  ==============================================================
0       NOP     None
1       RD      Read burst from address ``dfi_cmd_addr``
2       WR      Write burst to address ``dfi_cmd_addr``
3       REF     All-bank refresh, the DRAM is busy for tRFC
4       MRW     Mode-register write, ``addr[23:16]`` register, ``addr[15:0]``
                data
5       RDTR    Read-training burst from the DRAM's training source
6       WRTR    Write-training burst into the DRAM's training FIFO
======  ======  ==============================================================

A command from the controller passes the slice's DFI input register and the
command delay, and appears unchanged on the DRAM command port exactly
CMD_DELAY + 1 clocks later. A command that the slice issues itself appears
CMD_DELAY clocks after its issue. ``CMD_DELAY`` is 1 to 8 (TIMING register,
default 4).

4.2 Write timing
----------------

The controller drives ``dfi_wrdata_en`` and ``dfi_wrdata`` exactly tWRLAT
clocks after the clock of its WR, where

    tWRLAT = CMD_DELAY + WL - 5

and WL is the DRAM write latency in the TIMING register. The slice publishes
tWRLAT in the LATENCY register once ``dfi_init_complete`` is high. A TIMING
write that would make tWRLAT negative (CMD_DELAY + WL below 5) is refused and
the old timing kept (section 9.9). ``dfi_wrdata_en`` in clock *t* puts the
burst on ``afe_tx_sym`` in clock *t*+5, so it leaves the pins in the interval
of clock *t*+6, which is the DRAM's write interval for a WR taken in clock
*t* - tWRLAT (section 6.2).

4.3 Read timing
---------------

The controller raises ``dfi_rddata_en`` in the clock of each RD and in no other
clock. The burst returns with ``dfi_rddata_valid`` exactly tRDLAT clocks after
the RD, where

    tRDLAT = CMD_DELAY + GATE + 6

and GATE is the trained slice gate delay. Both tRDLAT and GATE are published in
the LATENCY register once ``dfi_init_complete`` is high, and LATENCY reads
zero before that. Read bursts return in issue order and back-to-back RD
commands return back-to-back bursts.

``dfi_rddata_err`` is high with a burst that held an illegal pair on any DQ
lane or a CRC failure in either byte group. The data of an illegal pair reads
as value 0.

4.4 Controller rules
--------------------

There is no backpressure. The slice checks the rules in the table below and
sets the named bit of the PROTO register and the PROTO interrupt when one is
broken. It keeps running in every case.

====  ==========================================================  ===============
Bit   Rule                                                        On violation
====  ==========================================================  ===============
0     No command while the slice owns the bus (section 4.5)       Command passed
                                                                  through, the
                                                                  slice's command
                                                                  in that clock
                                                                  is held and its
                                                                  step abandoned
1     ``dfi_rddata_en`` high exactly with every RD                Flag only
2     ``dfi_wrdata_en`` high exactly tWRLAT clocks after every    Burst sent as
      WR                                                          given, see
                                                                  below
3     A write's returned CRC never meets a read burst on the      Both words
      EDC lanes                                                   framed as the
                                                                  read, write
                                                                  CRC counted as
                                                                  one failure in
                                                                  each of
                                                                  CRC_WR0 and
                                                                  CRC_WR1
4     ``dfi_phyupd_ack`` high only while ``dfi_phyupd_req`` is    Ignored
      high (section 5)
====  ==========================================================  ===============

Write data without a WR leaves an expected write CRC with no return. The
slice discards every expected write CRC once both EDC lanes have been idle
(section 8) for 4 clocks and sets PROTO bit 2 again, so the write CRC check
recovers at the first pause in writes. A WR without write data returns a CRC
that is counted as one failure in each of CRC_WR0 and CRC_WR1.

4.5 Bus ownership
-----------------

The slice owns the command bus, and the controller must issue no command, in
these cases:

- from reset until ``dfi_init_complete`` rises;
- while ``dfi_phyupd_ack`` is high, and from a grant until the request falls
  (section 5.6);
- from a REF issued by the controller until tRFC clocks after it, the refresh
  gap, which the drift tracker uses.

While the slice owns the bus for initial training, a restore, a retrain or an
eye scan, it issues REF itself, so that REFs on the DRAM port from any source
are no more than tREFI clocks apart and never less than tRFC clocks apart. For
a retrain or an eye scan this holds from the grant. With tREFI below tRFC the
slice's own REFs are tRFC clocks apart.

The slice hands the bus back, by raising ``dfi_init_complete`` or by dropping
an acknowledged retrain or eye-scan request, only once tRFC has elapsed since
the last REF that it issued, so the controller's first command never meets a
refresh it cannot see. It also leaves the controller time for the next REF.
The request falls only in a clock in which the next REF is due no sooner than
ACK_LATENCY + 4 clocks later, and ``dfi_init_complete`` rises only when it is
due no sooner than 4 clocks later. A controller that issues a REF with its
first command after the hand-back therefore keeps the spacing within tREFI.
With tREFI below tRFC + ACK_LATENCY + 4 (tRFC + 4 for ``dfi_init_complete``)
no clock meets both rules. The slice then hands the bus back as soon as tRFC
has elapsed since its last REF, and the spacing across the hand-back can reach
tRFC + ACK_LATENCY + 4 clocks. Where that is more than 2 x tREFI, no slice can
keep the DRAM's own refresh need (section 6.2) across a hand-back, so such
settings serve only to test the slice.

The slice issues no REF in a tracking window, which blocks traffic for at most
32 clocks under the condition of section 5.3. A controller that needs a REF
within that time issues it before its grant.

5 PHY-Update Handshake
======================

5.1 Types
---------

The type on ``dfi_phyupd_type`` is stable while ``dfi_phyupd_req`` is high.
The table below lists the types.

====  ==========  ===========================================================
Type  Name        Window
====  ==========  ===========================================================
0     Tracking    Drain, swap of shadow into live, release. At most 32 clocks
                  of blocked traffic under the condition of section 5.3.
1     Retrain     Training from the programmed restart step
2     Eye scan    One eye scan (section 9.7)
====  ==========  ===========================================================

5.2 Rules
---------

A grant is ``dfi_phyupd_ack`` sampled high in a clock in which
``dfi_phyupd_req`` is high. A request that is neither granted nor withdrawn
for a retrain (section 5.4) is high for exactly RESP_TIMEOUT clocks, and an
acknowledge sampled in the last of them is a grant.

The controller answers within ACK_LATENCY clocks (PHYUPD register, default 4,
at most 8). It drops ``dfi_phyupd_ack`` within ACK_LATENCY clocks after the
request falls and issues commands again from the first clock in which its
acknowledge is low. The acknowledge may stay high continuously for up to ACK_LATENCY clocks
after a granted request falls. Any other acknowledge sampled high while the
request is low, such as a late acknowledge of a withdrawn request, is ignored
and sets PROTO bit 4.

If no grant arrives within RESP_TIMEOUT clocks of the request rising, the slice
withdraws the request, keeps its live settings and its pending shadow, raises
the UPD_TIMEOUT interrupt, and requests again after BACKOFF clocks. After every
fall of the request, granted or not, the request stays low until the
acknowledge has been low for ACK_LATENCY consecutive clocks, so a stale
acknowledge is never taken as the grant of the next request.

5.3 Tracking window
-------------------

With TRACK.ENABLE set, a tracking request is raised when a shadow setting of a
lane that is not dead differs from live. With it clear, only UPDATE_REQ raises
one. A request is raised no sooner than MIN_INTERVAL clocks after the last one
ended, or after ``dfi_init_complete`` rose when there was none, never while a refresh gap is in use, and never between a swap and the
end of the first refresh gap after it, which verifies the swap. After the
grant the slice waits for the swap clock *s*, copies live into previous and
shadow into live for every lane in that one clock, and holds the request for
H clocks after *s*, where

    H = max(2, SETTLE + 1 - CMD_DELAY - min(RL, WL)).

H is taken in each clock of the hold from the TIMING value in force, and the
request falls in the clock after the first clock *s* + *k* with *k* at least
H. The swap clock is the first clock after the grant in which the
acknowledge is high, no burst command (RD, RDTR, WR or WRTR) is issued, and
no burst command issued before it holds the codes of its lanes in clock *s*
+ 2 or later (section 8). A controller command driven on the DFI in clock *t*
is issued in clock *t* + 1. The AFE outputs change in clock *s* + 2, and a
controller command in the first clock with the request low reaches its pin
after the settle time. An acknowledge that is low in a clock after the grant,
up to and including the clock that would have been the swap clock, ends the
window without a swap. So does a window with no swap clock up to and
including the clock WIN_DEADLINE clocks after the grant (section 5.6). The
detailed rules, and the protocol models that check them, are in the
Pathankot-PHY Update Protocol, sections 2 to 4.

The traffic blocked by one window is counted from the controller's last
command before the acknowledge, or from the clock before the request rose if
that is later, to the first clock in which the request is low. It is at most
32 clocks when

    CMD_DELAY + (L - c) + H <= 31

for every burst command that the controller issues, where *L* - *c* is the
distance from the command's DRAM port clock *c* to its last held clock *L*
(section 8). With a gate of RL + 4 to RL + 6, as training sets it, *L* - *c*
is at most max(RL + 1, WL + WCRCL + 1, WL + 3), and the condition holds at
every TIMING value that software may write. A window after a RD driven in
the clock before the acknowledge can block no fewer than RL + SETTLE -
min(RL, WL) + 3 clocks, because the read is sampled up to the pin interval
of clock *c* + RL + 1 and a WR issued after the window must reach its pin
after the settle time of the change. That floor is above 32 only at RL 16,
WL 1 and SETTLE 15, where such a window blocks 33 clocks at every CMD_DELAY
and WCRCL, so TIMING must not be written with that value (section 9.9). A
restored gate above RL + 6 adds GATE - RL - 6 clocks to the distance of a
RD and of a WR.

The first refresh gap after a swap measures every setting that the swap
changed, and a lane whose errors exceed the baseline measured before the swap
by more than ROLLBACK_MARGIN is rolled back in that gap: previous is copied
into live and into shadow, so the same value is not requested again. The check
runs even while a request is pending. Swaps are verified only with
TRACK.ENABLE set, and a swap made with it clear is never rolled back. Such a
swap makes no verify due, so with TRACK.ENABLE clear, or in a build without
the tracker, the next request waits only for MIN_INTERVAL and the quiet
interval of section 5.2.

5.4 Retrain and escalation
--------------------------

A monitor alarm on the slice or on a lane that is not dead, or a TRAIN_START
written after ``dfi_init_complete``, makes the slice request a retrain. A
tracking window in progress is finished first and a pending tracking request is
withdrawn, with no backoff, so the retrain request rises within 1,024 clocks of
the alarm crossing. After the grant the sequencer trains from RESTART_STEP and
drops the request when done (section 4.5). At the grant the drift tracker
drops every step that it holds and has not yet posted, so no step measured
before the retrain is posted after it. A swap not yet verified at the grant
is never verified or rolled back. A retrain request that itself times
out is requested again after the quiet interval and BACKOFF.

Each completed retrain that an alarm caused adds one to the retrain count. A
retrain started by TRAIN_START adds nothing. An alarm crossing that finds the
count at RETRAIN_LIMIT or above stops escalation, so no retrain is requested,
and raises the ESCALATION interrupt. The count is cleared, and a stopped
escalation restarts, in the clock after a clock in which the monitor's
all-clear condition (section 5.5) holds and no retrain or eye scan runs. A
retrain or eye scan runs from the clock after its grant up to and including
the clock in which it completes, which is the last clock before its request
falls. The count is never cleared in those clocks, whatever the all-clear
condition.

STATUS.RETRAIN reports the retrain state one clock after it changes, with the
values given in the table below. Value 3 takes precedence and lasts until the
retrain count is cleared.

=====  ========================================================
Value  State
=====  ========================================================
0      No retrain needed
1      Retrain needed or requested, not yet granted
2      Retrain granted and running
3      Escalation stopped
=====  ========================================================

5.5 Error monitor
-----------------

The monitor keeps exact counters and windowed counts. A window is 16 buckets
of 2^BUCKET_LOG2 clocks, and its count includes the bucket in progress.
Buckets end on a free-running count of clocks from reset. A lane's window
counts that lane's illegal pairs. The slice window counts the illegal pairs of
every lane that is not dead and each CRC failure of a group that holds no dead
lane. A lane alarm is raised while a lane window is at LANE_ALARM or more, and
the slice alarm while the slice window is at SLICE_ALARM or more. A dead
lane's window raises no alarm, and its ALARMS bit stays clear. The windows
count, and alarms are
evaluated, only while ``dfi_init_complete`` is high. The windowed counts and
alarms of every lane and the slice are cleared when a retrain or eye scan
completes, and the exact counters are kept. CTRL.MON_CLEAR clears every exact
counter within 4 clocks of its write, so a read that starts sooner can return
the value before the clear.

A window adds a count to the bucket in progress in the clock in which it takes
the count. For a burst returned with ``dfi_rddata_valid`` in clock *v*, the
lane windows take its illegal pairs in clock *v* + 1, and the slice window
takes its illegal pairs in clock *v* + 3 and its CRC failure in clock *v* + 6.
A write CRC failure is taken as the CRC failure of a read whose
``dfi_rddata_valid`` falls WL + WCRCL - RL clocks after that of a RD issued
in the clock of the WR. A burst near the end of a bucket can so be counted in
one bucket of its lane window and in the next bucket of the slice window.

The all-clear condition of section 5.4 is kept by a quiet count of bucket
ends. The quiet count is restarted in the clocks listed below.

- Every clock in which the window of a lane that is not dead, or the slice
  window, is at its alarm level with alarms enabled. The alarm shows in
  ALARMS one clock later.
- Every clock before ``dfi_init_complete`` rises
- The clock in which a retrain or eye scan completes
- After either of the last two, every clock up to and including the one in
  which the monitor takes in the first framed result of a controller burst,
  which is the data of a RD or the returned CRC word of a WR

In every other clock the quiet count adds one at each bucket end, up to 16,
and the all-clear condition holds while it is 16. The condition is low in the
clock after a restart, rises 15 x 2^BUCKET_LOG2 + 2 to 16 x 2^BUCKET_LOG2 + 1
clocks after the last restart, depending on the bucket phase, and holds until
the next restart. The monitor sees no controller traffic while a retrain or
eye scan runs, nor before the controller's first burst after it, so those
clocks never count towards the all-clear, however long the retrain and
however short the window.

5.6 Bus rules inside a window
-----------------------------

From the grant until the request falls, and in every clock in which
``dfi_phyupd_ack`` is high, the slice owns the command bus (section 4.5). The
ways in which a controller can break this inside a tracking window, and their
outcomes, are listed in the table below. Each is judged on the DFI signals of
the clock in which the controller drives them.

=========================================  ==================================
Controller behaviour                       Outcome
=========================================  ==================================
Any command (RD, WR, REF, MRW, RDTR or     PROTO bit 0 and its interrupt. The
WRTR) in a clock in which the slice owns   command is passed to the DRAM
the bus                                    (section 4.4). A burst command
                                           holds the codes of its lanes
                                           (section 8) and so delays the
                                           swap. REF and MRW do not.
Acknowledge low in a clock after the       The window ends without a swap in
grant and before the swap                  that clock
Burst commands that leave no swap clock    The window ends without a swap in
(section 5.3) up to the clock              that clock
WIN_DEADLINE clocks after the grant
=========================================  ==================================

A window that ends without a swap keeps live, shadow and previous unchanged,
makes no verify due, drops the request in the next clock and raises the
UPD_DEADLINE interrupt. The next request waits for the quiet interval of
section 5.2 and then BACKOFF clocks, and is raised only if a shadow setting
still differs from live with TRACK.ENABLE set or an UPDATE_REQ has not yet been
served by a swap. A burst command driven in the clock before the acknowledge
allows the swap at most CMD_DELAY + (L - *c*) - 1 clocks after the grant
(section 5.3), which is at most 24 clocks with a gate of RL + 4 to RL + 6, so
with the default WIN_DEADLINE only a controller that keeps issuing bursts
reaches the deadline. A WIN_DEADLINE below CMD_DELAY + (L - *c*) - 1 can end
the window of a controller that keeps the rules without a swap. An
acknowledge that falls after the swap does not end the window early, and the
request falls H clocks after the swap as usual.

5.7 Tracking requests and refresh
---------------------------------

A REF from the controller while it owns the bus opens a refresh gap of tRFC
clocks, which the drift tracker uses. A tracking request is never raised while
a gap is in use, but a request that is already high can meet a REF. The
outcomes are listed in the table below, where clock *t* is the DFI clock of the
REF.

=========================================  ==================================
Case                                       Outcome
=========================================  ==================================
REF with the request high and the          Rules kept. The gap opens, the
acknowledge low in clock *t*               request stays high and its
                                           response timer keeps running. The
                                           tracker makes no probe in the gap.
A request rising in clock *t*, *t* + 1 or  As the row above
*t* + 2
A request that would rise after clock      Raised no sooner than clock
*t* + 2                                    *t* + tRFC + 2, once the gap has
                                           ended
Grant inside the gap                       Normal window. The swap is taken
                                           inside the gap and the request
                                           falls H clocks later. The
                                           controller issues its next command
                                           once the gap has ended and its
                                           acknowledge is low.
REF in a clock in which the acknowledge    Bus rule broken, PROTO bit 0. The
is high, including an acknowledge that     REF is passed to the DRAM and holds
arrives in clock *t*                       the controller off for tRFC, but
                                           opens no gap for the tracker. A
                                           grant in clock *t* opens a normal
                                           window and the swap is taken.
=========================================  ==================================

A swap is verified by the first gap opened after it by a REF that keeps the
rules (section 5.3). A gap that was open at the swap, or that was opened by a
REF that broke the rules, neither verifies it nor ends its verify, and no
tracking request is raised until the verifying gap has ended.

The tracker uses the training FIFO only for its own write-phase probes. Its
RDTR bursts in FIFO mode pop only entries that it has written, so none of them
finds the FIFO empty.

5.8 Tracking settings changed in operation
------------------------------------------

Software can write TRACK at any time. A field counts as changed when a write
gives it a new value, and a write that changes no field has no effect. In the
rules below, clock *a* is the access phase of the write. A change of
HYSTERESIS, D_MARGIN, D_FLOOR or RANGE is used by the drift tracker from
clock *a* + 3.

The votes that the lanes have counted are kept over a change of any of these
four fields. A vote is the sign of the difference of two error sums and stays
a valid estimate of the direction of the centre under any level, probe
distance or limit. Where one side of a setting lies closer to its range end
than D, both points are placed on the other side, and their sum votes when it
differs from the reference of the parameter by more than two. A sum of no
errors votes away from the end against any reference, except a sum that is
averaged into a new reference. A setting closer than D_FLOOR to an end is
probed on its inward side in the same way, and steps only away from that
end. A one-sided sum with no reference to meet becomes the reference only if
it exceeds two.
Otherwise it casts no vote, and the next one-sided points of that parameter
are placed one step further from the setting, past D, until a sum exceeds two.
The next two one-sided sums after a reference is taken this way cast no vote
and are averaged into it, each weighing one half.
A setting steps only when a vote in the direction of the step brings its count
to HYSTERESIS. A count left at or past a lowered level is cut to the new level
less one, with its sign kept, at the next decision of its parameter, so it
moves the setting at the next vote in its own direction and a vote against it
counts down from there. The swap baselines and a verify still due are kept
too.

A change of D_MARGIN, D_FLOOR or RANGE also acts on the steps not yet
written, because the probe points, the limit test and the clamp window of a
gap in hand may have been formed partly from the old values:

- A refresh gap handed back in clock *a* + 4 or earlier writes its steps into
  shadow as usual.
- A gap that the tracker started in clock *a* + 3 or earlier and hands back
  after clock *a* + 4 writes no step into shadow. It otherwise runs as usual
  and verifies a pending swap.
- Every step decided in an earlier gap and not yet written is dropped.

The effect of each field is given in the table below.

==========  ====================================================================
Field       Effect of a change
==========  ====================================================================
ENABLE      Cleared: the tracker takes no further refresh gap. A gap in use
            that is handed back after clock *a* + 2 writes no step into shadow
            and verifies nothing, so no lane is rolled back from clock *a* + 3
            on. Every step not yet written is dropped, a verify still due is
            cancelled, and the votes and baselines of every lane are cleared.
            The references of the one-sided probes are kept. Set again: the
            tracker resumes from the next refresh gap.
HYSTERESIS  The votes are kept and counted toward the new level, a count
            past a lowered level being cut to that level less one. Steps not
            yet written are kept.
D_MARGIN    The probe distance D is sized anew. D is half the width between
            the parameter's edges (section 9.6) plus D_MARGIN. Where exactly
            one edge lies on the end of its range, D is the distance from the
            live setting to the other edge plus D_MARGIN, if that is larger,
            and once the parameter holds a reference, D is the distance at
            which that reference was summed, whatever D_MARGIN.
            A reference that one-sided probes are compared with keeps the D
            it was summed at, and their points stay at that D until a pair
            at the new D that casts no vote and counts at least one error
            replaces it. No reference is
            taken from clock *a* + 4 up to the first gap started in clock
            *a* + 4 or later. The votes and references are kept.
D_FLOOR     The limit flag is judged at the new floor from the next probe, and
            a flag already set stays set. The votes and references are kept.
RANGE       No setting is moved by the change. A setting that lies outside its
            trained value plus or minus the new RANGE steps only toward that
            range, and a step away from it is not posted and sets the clamp
            flag (CLAMP interrupt). The votes and references are kept.
==========  ====================================================================

6 DRAM Command Port and DRAM Behaviour
======================================

6.1 Command port
----------------

``dram_cmd_valid``, ``dram_cmd_op`` and ``dram_cmd_addr`` carry one command a
clock in the encoding of section 4.1. The slice expects the DRAM behaviour in
the rest of this section, which the DRAM model of the testbench implements.

6.2 Burst timing
----------------

All times are in unit intervals (UI), 40 to a clock, counted from the start of
clock 0 at the DRAM's pins. The table below gives the DRAM's burst timing for a
command on its port in clock *c*.

=======  ====================================================================
Command  Timing
=======  ====================================================================
RD       Symbol *j* of the burst is driven during [40(c+RL)+j, 40(c+RL)+j+1)
         on every DQ lane, and the EDC word of each group on its EDC lane.
RDTR     As RD, from the training source of each lane (section 6.4)
WR       Symbol *j* is sampled at 40(c+WL) + 8.5 + j on every DQ lane. The
         EDC word of the received data is driven as a read burst starting at
         40(c+WL+WCRCL).
WRTR     As WR, the 40 sampled symbols of every DQ lane are pushed into the
         training FIFO. No CRC is returned.
REF      The array is busy until clock c+tRFC. RD, WR and REF are illegal
         then; MRW, RDTR and WRTR are served.
=======  ====================================================================

When no burst is driven, the DRAM drives no lane, so a lane sits at the middle
level through its termination (section 7.2). When a write CRC word and a read
burst fall on the EDC lanes in one interval, the DRAM drives the read burst.
The DRAM decodes an illegal received pair as value 0 before it computes a write
CRC or stores the data. From its first command on, the DRAM requires a REF at
least every 2 x tREFI clocks.

6.3 Mode registers
------------------

The DRAM's mode registers are listed in the table below. Every register
powers up as zero except the three latencies, which power up at their
defaults. Unlisted addresses are ignored, and an RL, WL or WCRCL outside its
range is refused and the old value kept.

=========  =======================================================================
Address    Contents
=========  =======================================================================
0          RL, 4 to 16 (default 8)
1          WL, 1 to 8 (default 2)
2          WCRCL, write-CRC latency, 1 to 8 (default 4)
3          Bit 0: RDTR returns the training FIFO on DQ lanes
4 to 8     Fixed pattern, symbols 8(a-4) to 8(a-4)+7 of the 40, two bits
           each in the symbol code of section 3.1, symbol 8(a-4) in bits
           [1:0]
9          Aggressor PRBS seed
16 to 33   Source of lane a-16: bits [1:0] source (0 own PRBS, 1 aggressor
           PRBS, 2 fixed pattern, 3 constant), bits [3:2] constant symbol code,
           bit 4 invert (level negated)
48 to 65   PRBS seed of lane a-48
=========  =======================================================================

6.4 Training source
-------------------

Each lane has its own ternary PRBS generator and the DRAM has one aggressor
generator. A generator is the recurrence s(t) = s(t-3) + s(t-8) mod 3, whose
polynomial x^8 + 2x^5 + 2 is primitive over GF(3), so a non-zero seed repeats
after 6,560 trits. A seed write loads s(0) to s(7) from seed bits ``[2i+1:2i]``
for s(i), a field value of 3 being read as 0. The m-th RDTR after the load
returns s(8+40m+j) as symbol *j*. Trit 0, 1 and 2 are levels -1, 0 and +1. Every
generator advances 40 trits on every RDTR whatever its lane's source.

A fixed-pattern or constant symbol of code 2'b10 is driven as the middle
level, and the invert bit negates every source but the FIFO.

In FIFO mode (MR3 bit 0) an RDTR pops the oldest entry of the 8-entry training
FIFO onto the DQ lanes and the EDC lanes return their pattern source. A WRTR
entry can be popped from the clock after its last symbol is sampled. An empty
FIFO returns the middle level. A WRTR into a full FIFO is dropped.

7 AFE Interface
===============

7.1 Symbol timing
-----------------

Symbol *i* of a lane's ``afe_tx_sym`` word in clock *y* is launched at
40(y+1) + i + PI/64 UI, where PI is the lane's ``afe_tx_pi`` code in clock
*y*, and reaches the DRAM after the channel's own skew. ``afe_tx_en`` is high in every clock in
which a TX word carries a burst symbol.

The symbols sampled in the pin interval of clock *x* are presented on
``afe_rx_sym`` in clock *x*+1. Sample *n* of an RX lane (symbol *n* mod 40 of
interval floor(*n*/40)) is taken at *n* + PI/64 UI, where PI is the lane's
``afe_rx_pi`` code in clock floor(*n*/40). Thresholds act in the same way.

7.2 Thresholds, termination and settling
----------------------------------------

A DAC code *k* sets its slicer at (k - 64) LSB. The nominal levels -1, 0 and
+1 are at -48, 0 and +48 LSB, so the nominal thresholds are codes 88 and 40.
With its termination enabled and no driver, a lane sits at the middle level.
With its termination disabled and no driver, its samples are random.

After a change of a lane's RX PI code or of either threshold code, that lane's
samples are not valid for SETTLE clocks (TIMING register, default 4). After a
change of a TX PI code, the lane's transmitted symbols are not valid for SETTLE
clocks. Positions and symbol delays are digital and need no settle time. The
clocks in which they act on a burst are given in section 8.

8 Lane Settings
===============

Every RX lane has a read phase and two thresholds, and every TX lane has a
write phase. The table below gives their formats.

============  =====  =========================================================
Setting       Bits   Format
============  =====  =========================================================
Read phase    13     {position 0 to 80, RX PI 0 to 63}, 0 to 5,183 PI steps
Upper thr.    7      DAC code
Lower thr.    7      DAC code
Write phase   10     {TX symbol delay 0 to 15, TX PI 0 to 63}
Gate          6      Slice gate delay in clocks, one for the slice, 0 after
                     reset
============  =====  =========================================================

A read-phase step past PI 63 carries into the position, so the phase is a
plain 13-bit count, and it saturates at 0 and 5,183. A lane's framed symbol *j*
of a burst framed in clock *f* is its sample

    n = 40(f - 6) + position + j

taken at n + PI/64 UI. A read issued on the DRAM port in clock *c* is framed in
clock *c* + GATE, so a lane with skew s UI (its symbols arrive s UI late) has
its eye centre at read phase

    P = 64 (40 (RL - GATE + 6) + s + 0.5).

The write phase is a plain 10-bit count with the same carry. A lane with
transmit skew s has its write eye centre at Q = 64 (8 - s).

The settings store keeps three copies of every lane setting. Live drives the
AFE and the alignment. Shadow holds the next value, written by the drift
tracker and by register overrides. Previous holds the value before the last
swap. The AFE outputs take a change of live, or of the owning engine's
probe, one clock later. A lane's position changes together with its PI code
on ``afe_rx_pi``, and the alignment uses it two clocks later. A burst framed
in clock *f* is framed with the position that went with the lane's
``afe_rx_pi`` code in clock *f* - 5, its position clock.

A read on the DRAM port in clock *c* is framed in clock *f* = *c* + GATE, and
the returned CRC of a WR in clock *f* = *c* + WL + WCRCL - RL + GATE, with
the values of clock *c* - 1 and at least one clock after *c*, so a gate of 0
acts as 1. A frame that would meet or pass an earlier frame of its kind after
a change of these values is framed in the clock after it.

A burst command issued in clock *i* (section 5.3), and so on the DRAM port
in clock *c* = *i* + CMD_DELAY, makes its lanes busy from clock *i* + 1 to
its last busy clock, and holds the codes of its lanes from clock *i* + 3 to
its last held clock *L*. Both are given in the table below, whose terms
other than *f* take the latencies in force in clock *i*. A lane is idle in a
clock in which no burst makes it busy. A WR or WRTR has a symbol delay when
any DQ lane has a non-zero symbol delay in clock *c* + WL - 3, the clock in
which its data takes the delays.

=========  ========  ================================  ================================
Command    Lanes     Last busy clock                   Last held clock *L*
=========  ========  ================================  ================================
RD, RDTR   0 to 17   The later of *f* and *c* + RL +   The later of *c* + RL + 1 and
                     1                                 *f* - 5
WR, WRTR   0 to 15   *c* + WL, or *c* + WL + 1 with a  *c* + WL + 2, or *c* + WL + 3
                     symbol delay                      with a symbol delay
WR         16, 17    The later of *f* and *c* + WL +   The later of *c* + WL + WCRCL +
                     WCRCL + 1                         1 and *f* - 5
=========  ========  ================================  ================================

A read's burst is driven in the pin interval of clock *c* + RL (section 6.2),
and a lane with late skew samples it up to the interval of clock *c* + RL +
1, which is the last that its PI code and thresholds act on. A trained gate
is RL + 4 to RL + 6 by the read phase formula above, so the position clock
is *c* + RL - 1 to *c* + RL + 1 and the read holds its lanes up to clock *c*
+ RL + 1. Only a gate above RL + 6 moves *L* to the position clock. The
returned CRC of a WR is sampled and framed in the same way on the EDC lanes.

The codes concerned are the RX PI code, the position and both thresholds of
every RX lane and the TX PI code and symbol delay of every DQ lane. A burst
is in flight on a lane, and in that lane's pipeline, in every clock that it
holds. The two invariants of the requirements, that no live setting changes
while a burst is in flight and that a new phase or threshold reaches a pin
only while no burst is in that pin's pipeline, are judged on the codes that
act on a burst: the AFE outputs, which follow live by one clock, and the
position that the alignment uses, which is the AFE output of the burst's
position clock. No AFE output of a lane changes in a clock that a burst of
that lane holds. Live itself can change in the last held clock of a burst,
one clock before the AFE outputs.

When a setting or probe changes while a burst holds its lane, the AFE code
keeps its old value and takes the new one in the clock after the last held
clock. This covers a probe that an engine drops when a controller command
abandons its step (section 4.4), whose lanes the controller's burst holds.
An engine that changes a probe only on an idle lane finds it on the AFE
outputs one clock after the probe change, because a lane is busy in every
clock up to two clocks before its last held clock.

9 Registers
===========

9.1 APB
-------

The port is APB3 with 32-bit data and a 16-bit byte address. Every access
completes with ``pready`` high in its access phase. An address outside the map
of this section, or a read of the eye-scan RAM while a scan runs, completes with
``pslverr`` high and reads zero. A write to a read-only register is ignored
without error. While the slice is in reset ``pready`` is low.

The access types used below are RW (read and write), RO (read only), W1S
(write 1 to start, reads 0) and W1C (write 1 to clear). The exact error
counters (CRC_RD0 to CRC_WR1 and every lane's ILLEGAL) saturate at
0xFFFFFFFF and are cleared together by CTRL.MON_CLEAR.

9.2 Global registers
--------------------

The global registers are listed in the table below. Reset values are in hex.

======  ==============  ====  ========  ============================================
Offset  Name            Type  Reset     Fields
======  ==============  ====  ========  ============================================
0x000   ID              RO    504B0100  Block identifier and version
0x004   CTRL            W1S   0         [0] TRAIN_START, [1] RESTORE_START,
                                        [2] UPDATE_REQ, [3] EYE_START,
                                        [4] MON_CLEAR, [5] EYE_ABORT
0x008   TRAIN_CFG       RW    000211FE  [8:1] STEP_EN, step *n* in bit *n* (all),
                                        [15:12] RESTART_STEP (1),
                                        [19:16] RETRIES (2)
0x00C   STATUS          RO    0         [0] INIT_COMPLETE, [1] TRAINING,
                                        [7:4] STEP, [8] UPD_WINDOW,
                                        [10:9] RETRAIN state, [11] EYE_BUSY
0x010   IRQ_STATUS      W1C   0         Interrupt causes, table in section 9.5
0x014   IRQ_ENABLE      RW    0         Same bits as IRQ_STATUS
0x018   LATENCY         RO    0         [3:0] tWRLAT, [13:8] GATE,
                                        [22:16] tRDLAT
0x01C   PROTO           W1C   0         Controller rule violations, section 4.4
0x020   TIMING          RW    04042084  [3:0] CMD_DELAY (4), [8:4] RL (8),
                                        [15:12] WL (2), [19:16] WCRCL (4),
                                        [27:24] SETTLE (4)
0x024   REFRESH         RW    00A00400  [15:0] tREFI (1024), [31:16] tRFC (160)
0x028   PHYUPD          RW    04400100  [15:0] RESP_TIMEOUT (256),
                                        [23:16] WIN_DEADLINE (64),
                                        [27:24] ACK_LATENCY (4)
0x02C   PHYUPD_TIME     RW    04000400  [15:0] BACKOFF (1024),
                                        [31:16] MIN_INTERVAL (1024)
0x030   TERM            RW    0003FFFF  [17:0] termination enable per lane
0x034   RETRAIN         RW    00000003  [3:0] RETRAIN_LIMIT
0x040   SWEEP           RW    0180800F  [3:0] BURSTS_PER_POINT (15),
                                        [11:4] PASS_TOL (0),
                                        [19:12] MIN_WIDTH (8),
                                        [26:20] HALF_LEVEL (24)
0x044   SPAN            RW    00800080  [9:0] READ_SPAN (128),
                                        [25:16] WRITE_SPAN (128)
0x048   PATTERN         RW    0         [0] AGGRESSOR_EN
0x04C   VICTIM          RW    0         [17:0] victim lanes
0x050   TRAIN_CLOCKS    RO    0         Clocks taken by the last training
0x054   RESTORE_GATE    RW    0         [5:0] gate delay loaded by RESTORE_START
0x060   TRACK           RW    00402035  [0] ENABLE (1), [3:1] HYSTERESIS (2),
                                        [11:4] D_MARGIN (3), [15:12] D_FLOOR (2),
                                        [23:16] RANGE (64), changes in operation
                                        in section 5.8
0x064   VERIFY          RW    2         [7:0] ROLLBACK_MARGIN
0x080   MON_CFG         RW    0000010A  [3:0] BUCKET_LOG2 (10), [8] ALARM_EN (1)
0x084   LANE_ALARM      RW    00000040  [15:0] lane alarm level (64)
0x088   SLICE_ALARM     RW    00000100  [15:0] slice alarm level (256)
0x08C   ALARMS          RO    0         [17:0] lane alarms, [18] slice alarm
0x090   SLICE_WINDOW    RO    0         [15:0] slice windowed count
0x094   CRC_RD0         RO    0         Read CRC failures, group 0
0x098   CRC_RD1         RO    0         Read CRC failures, group 1
0x09C   CRC_WR0         RO    0         Write CRC failures, group 0
0x0A0   CRC_WR1         RO    0         Write CRC failures, group 1
0x0C0   EYE_CFG         RW    0         [4:0] LANE, [8] LOWER, [15:12] BURSTS
0x0C4   EYE_STATUS      RO    0         [1:0] RESULT, [4] PENDING,
                                        [12:8] LANE, [13] LOWER
0x0E0   LANE_PASS       RO    0         [17:0] lane passed training
0x0E4   LANE_DEAD       RO    0         [17:0] lane dead
0x0E8   LANE_CLAMP      RO    0         [17:0] tracker clamp flag
0x0EC   LANE_LIMIT      RO    0         [17:0] tracker range-limit flag, kept
                                        until reset
======  ==============  ====  ========  ============================================

9.3 Per-lane registers
----------------------

Each RX lane *l* has a block of 16 registers at 0x100 + 0x40 *l*, listed in the
table below. Offset 0x3C is outside the map. Write-phase fields read zero on
the EDC lanes. LIVE, SHADOW, PREV and RESTORE reset to read phase 2,560,
thresholds 88 and 40 and write phase 512. EDGE, OFFSET, LANE_STAT, ILLEGAL and
WINDOW reset to zero.

======  ==========  ====  =========================================================
Offset  Name        Type  Fields
======  ==========  ====  =========================================================
0x00    LIVE_RX     RO    [12:0] read phase, [22:16] upper thr., [30:24] lower thr.
0x04    LIVE_TX     RO    [9:0] write phase
0x08    SHADOW_RX   RW    As LIVE_RX. A write sets the shadow (override).
0x0C    SHADOW_TX   RW    As LIVE_TX. A write sets the shadow (override).
0x10    PREV_RX     RO    As LIVE_RX
0x14    PREV_TX     RO    As LIVE_TX
0x18    RESTORE_RX  RW    As LIVE_RX, loaded by RESTORE_START
0x1C    RESTORE_TX  RW    As LIVE_TX, loaded by RESTORE_START
0x20    EDGE_RX     RW    Read eye [12:0] low edge, [28:16] high edge
0x24    EDGE_THR    RW    Upper eye [6:0] low, [14:8] high; lower eye
                          [22:16] low, [30:24] high
0x28    EDGE_TX     RW    Write eye [9:0] low edge, [25:16] high edge
0x2C    OFFSET      RO    DAC code at which each slicer switches with the lane
                          terminated and undriven, 64 for no offset. [6:0]
                          upper, [14:8] lower
0x30    LANE_STAT   RO    [0] pass, [1] dead, [7:4] failing step, [8] clamp,
                          [9] limit, [10] alarm
0x34    ILLEGAL     RO    Exact illegal-pair count, saturating
0x38    WINDOW      RO    [15:0] windowed illegal-pair count
======  ==========  ====  =========================================================

9.4 Eye-scan RAM window
-----------------------

The result RAM reads at 0x8000 to 0x9FFC, one 32-bit word per 4 bytes. Word
*w* holds four 8-bit saturating error counts. Count *k* (bits [8k+7:8k]) of
word *w* belongs to phase index w / 32 and threshold code 4 (w mod 32) + k.
Writes to the window are ignored without error.

9.5 Interrupts
--------------

``irq`` follows IRQ_STATUS and IRQ_ENABLE one clock later. It is high in the
clock after a clock in which any bit of IRQ_STATUS is set with its IRQ_ENABLE
bit, and low in the clock after a clock in which none is.
An event in the clock of a W1C write to its bit leaves the bit set. The causes
are listed in the table below.

===  ============  ==============================================================
Bit  Name          Cause
===  ============  ==============================================================
0    TRAIN_DONE    Training, a retrain or a restore completed
1    DEAD_LANE     A lane was marked dead
2    PROTO         A controller rule was broken (PROTO register)
3    UPD_TIMEOUT   A PHY-update request had no grant within RESP_TIMEOUT
4    UPD_DEADLINE  A window reached WIN_DEADLINE without a swap
5    CLAMP         A tracker shadow step was clamped at a range limit
6    LIMIT         At a probe, a tracked setting lay closer than D_FLOOR to an
                   end of its range, or D reached past both ends, for the first
                   time since reset
7    ALARM         A monitor alarm was raised
8    ESCALATION    Retrain escalation stopped at RETRAIN_LIMIT
9    EYE_DONE      An eye scan completed
10   ROLLBACK      A lane was rolled back after a swap
===  ============  ==============================================================

9.6 Software sequences
----------------------

Training starts only on CTRL.TRAIN_START, so software can program TIMING,
REFRESH and the training registers first. Before ``dfi_init_complete``
TRAIN_START trains from RESTART_STEP at once. After it, TRAIN_START requests a
retrain (type 1). A TRAIN_START while training runs is ignored.

A lane that fails a step after its retries is dead, and LANE_STAT gives that
step. A lane with both eyes closed normally fails at the read gate (step 3),
because its framing pattern cannot be read.

RESTORE_START, while ``dfi_init_complete`` is low and training is idle, loads
every lane's RESTORE_RX and RESTORE_TX and RESTORE_GATE into live, shadow and
previous, runs the DRAM initialization step and the commit step, and raises
``dfi_init_complete``. At other times it is ignored.

The EDGE registers read the eye edges that the drift tracker sizes its probes
from. For each lane and parameter these are the edges of the last training
run of its step, or, when that step has not run since reset, the value last
written to the register. All edges reset to zero, and a lane with zero-width
edges is not tracked.

The read-phase and write-phase edges are placed about the trained phase.
With *w* the width of the lane's longest run of phases with at most PASS_TOL
errors, the low edge lies floor((*w* - 1) / 2) steps below the trained phase
and the high edge *w* - 1 steps above the low edge, each saturated at the
ends of the phase range. The trained phase is therefore the midpoint of its
edges, rounded down.

To restore a slice so that it tracks, software writes the EDGE registers read
out after training along with RESTORE_RX, RESTORE_TX and RESTORE_GATE, and
then sets RESTORE_START.

OFFSET holds, for each slicer, the highest code at which the slicer reads
its terminated, undriven lane high in at least half of its samples, as found
by the last offset step (step 2). It reads zero after reset until that step
has run. Every lane that passes the offset step is loaded with OFFSET +
HALF_LEVEL and OFFSET - HALF_LEVEL, saturated at 0 and 127, as its upper and
lower thresholds. Where the threshold step (step 5) finds a slicer's outer
eye edge beyond code 0 or 127, it trains that slicer to the same value,
provided its OFFSET is neither 0 nor 127.

A write to SHADOW_RX or SHADOW_TX sets a lane's shadow. UPDATE_REQ then asks
for a tracking window that swaps it in. With TRACK.ENABLE set, a tracker step
of a setting taken before the swap replaces an override of that setting, so
software clears TRACK.ENABLE while an override must be kept. EYE_START asks for an eye-scan window
(type 2), as section 9.7 describes.

9.7 Eye scan
------------

A scan measures one slicer of one RX lane, the upper or the lower as
EYE_CFG.LOWER selects, at 64 read phases by 128 DAC codes. Phase index *p* is
the read phase LIVE_RX - 32 + *p*, saturated at 0 and 5,183, and code index
*k* is DAC code *k* of the scanned slicer. The other slicer and every other
lane stay at their live settings. At each point the scanner issues BURSTS
RDTR bursts (EYE_CFG.BURSTS, 0 read as 1) in PRBS mode (section 9.8), timed
so that each burst is sampled after the SETTLE time, and stores the count of
symbols whose scanned slicer bit differs from the expected pattern, saturated
at 255, in the word and byte given in section 9.4. A clean point reads 0.
The scan runs only inside a granted eye-scan window and never writes live,
shadow or previous settings, so the lane returns to its live settings when
the window ends. A window granted while the drift tracker uses a refresh gap
starts the scan only once the tracker has finished with that gap, so other
lanes can be away from their live settings until then.

EYE_START is accepted when ``dfi_init_complete`` is high, EYE_CFG.LANE is 0
to 17, the lane is not dead and no scan is pending or running. An accepted
EYE_START sets EYE_STATUS.PENDING and raises an eye-scan request, which is
cleared when the window is granted. A retrain has priority, so a scan request
made while a retrain is requested or running waits and is raised once the
retrain has ended. The scan uses EYE_CFG as it is at the grant, so a LANE,
LOWER or BURSTS written while the request waits applies to it. EYE_STATUS.LANE
and LOWER take the scanned lane and slicer at the grant, and STATUS.EYE_BUSY
is high from the grant until the outcome is set. EYE_STATUS.RESULT gives the
outcome of the last request that has ended, as the table below lists, and
keeps it while a new request is pending or running. Every outcome raises the
EYE_DONE interrupt when it is set.

======  ========  ==========================================================
RESULT  Name      Outcome
======  ========  ==========================================================
0       None      No scan has ended since reset
1       Complete  Every point was scanned and stored
2       Aborted   The scan ended early. The RAM holds the points stored
                  before the abort and the previous contents elsewhere.
3       Refused   No point was scanned and the RAM is unchanged
======  ========  ==========================================================

The cases that end a request early are listed in the table below. In every
case the live, shadow and previous settings are kept.

===========================================  ===================================
Case                                         Outcome
===========================================  ===================================
EYE_START with ``dfi_init_complete`` low,    Refused at once, no request
which includes the initial training
EYE_START for a dead lane or a LANE above    Refused at once, no request
17
EYE_START while a scan is pending or         Ignored, EYE_STATUS unchanged
running
EYE_CFG.LANE dead or above 17 at the grant   Refused at the grant, the window
(rewritten, or marked dead by a retrain,     ends without a scan
while the request waited)
CTRL.EYE_ABORT while a scan runs             Aborted, the request falls within
                                             128 clocks, or later only by the
                                             tRFC rule of section 4.5
CTRL.EYE_ABORT while the request waits       Aborted at the grant, the window
                                             ends without a scan
Retrain requested (monitor alarm or          Aborted as by EYE_ABORT, then the
TRAIN_START) while a scan runs               retrain is requested
No grant within RESP_TIMEOUT                 Request withdrawn, UPD_TIMEOUT
                                             interrupt, requested again after
                                             BACKOFF (section 5.2), PENDING
                                             stays set
Controller command during the window         Scan restarted from the first
                                             point once every lane has been
                                             idle (section 8) for 32 clocks
===========================================  ===================================

An eye scan holds the bus for about 8,192 x (BURSTS + CMD_DELAY + GATE + 6)
clocks, during which the slice issues REF itself (section 4.5). A
CTRL.EYE_ABORT with no scan pending or running has no effect.

9.8 Aggressor and victim patterns
---------------------------------

The aggressor pattern is a crosstalk stress. With PATTERN.AGGRESSOR_EN set,
every RDTR burst that the slice reads in PRBS mode returns the DRAM's
aggressor PRBS on the lanes whose VICTIM bit is clear and each lane's own
PRBS on the lanes whose VICTIM bit is set, and the pattern checker compares
every lane with its own copy of the matching generator. PRBS mode is used by
the offset, threshold and both read-phase training steps (steps 2, 4, 5 and
6), by the eye scan and by the drift tracker's receive probes. The gate step
uses the fixed pattern on every lane, the EDC lanes included, so it is not
changed by AGGRESSOR_EN. The write-phase step reads the training FIFO on the
DQ lanes, and its EDC lanes follow the same rule as PRBS mode. The registers
are sampled when an engine sets its pattern mode, so a change takes effect at
the next step or scan.

Training needs neither register and both are clear by default. A victim lane
trained or scanned with the aggressor on the other lanes has its eye measured
under the crosstalk of neighbours that all switch together.

9.9 Field ranges and zero values
--------------------------------

A field takes every value that its width allows unless the table below says
otherwise. A write to TIMING or REFRESH that would put a field of it outside
its range is refused as a whole: the register keeps its old value and the
access completes without error. A TIMING write is also refused when CMD_DELAY
+ WL is below 5, which would make tWRLAT negative. Every other field in the
table reads back as written, and the slice acts on it as stated. TIMING must
not be written with RL + SETTLE - min(RL, WL) + 3 above 32, which is RL 16,
WL 1 and SETTLE 15, because every tracking window there blocks 33 clocks
(section 5.3). A read phase above 5,183 must not be written to SHADOW_RX or
RESTORE_RX, because the slice does not handle it.

=============  ==================  ===========  =================================
Register       Field               Range        Effect of zero
=============  ==================  ===========  =================================
TIMING         CMD_DELAY           1 to 8       Write refused
TIMING         RL                  4 to 16      Write refused
TIMING         WL                  1 to 8       Write refused
TIMING         WCRCL               1 to 8       Write refused
TIMING         SETTLE              0 to 15      No settle wait
SHADOW_RX      Read phase          0 to 5,183   Read phase 0
RESTORE_RX     Read phase          0 to 5,183   Read phase 0
REFRESH        tREFI               1 to 65535   Write refused
REFRESH        tRFC                1 to 65535   Write refused
PHYUPD         RESP_TIMEOUT        all          Acts as 1
PHYUPD         WIN_DEADLINE        all          Acts as 1. A value below
                                                CMD_DELAY + (L - *c*) - 1
                                                (section 5.6) can end the
                                                window of a controller that
                                                keeps the rules without a
                                                swap.
PHYUPD         ACK_LATENCY         all          Acts as 1
PHYUPD_TIME    BACKOFF             all          No backoff
PHYUPD_TIME    MIN_INTERVAL        all          No minimum spacing of requests
TRAIN_CFG      STEP_EN             all          Only step 8 runs. The commit step
                                                runs whatever its bit.
TRAIN_CFG      RESTART_STEP        all          Acts as 1. Values 9 to 15 act
                                                as 8.
TRAIN_CFG      RETRIES             all          A failing lane is not retried
RETRAIN        RETRAIN_LIMIT       all          The first alarm crossing stops
                                                escalation and requests no
                                                retrain
SWEEP          BURSTS_PER_POINT    all          Acts as 1
SWEEP          PASS_TOL            all          A point passes only with no
                                                error
SWEEP          MIN_WIDTH           all          Acts as 1
SPAN           READ_SPAN           all          Acts as 1
SPAN           WRITE_SPAN          all          Acts as 1
TRACK          HYSTERESIS          all          Acts as 1
VERIFY         ROLLBACK_MARGIN     all          Any count above the baseline
                                                rolls the lane back
MON_CFG        BUCKET_LOG2         all          Buckets of one clock
LANE_ALARM     Lane alarm level    all          Every count meets the level, so
                                                the alarm is raised whenever
                                                alarms are evaluated
SLICE_ALARM    Slice alarm level   all          As LANE_ALARM
EYE_CFG        BURSTS              all          Acts as 1
=============  ==================  ===========  =================================

10 Requests that Meet
=====================

The outcome where two requests meet on one resource in the same clock is given
in the table below.

=====================================  ========================================
Requests                               Outcome
=====================================  ========================================
Controller command and slice command   Controller command sent, slice command
                                       held, slice step abandoned, PROTO bit 0
Slice REF and engine command           REF first, engine command next clock
Pattern-register MRW and engine        MRW first
command
Swap and shadow override of one lane   Live takes the old shadow, shadow takes
                                       the override
Tracker shadow step and override of    Override wins, tracker step dropped
one lane
Rollback and tracker shadow step of    Rollback wins, tracker step dropped
one lane
Rollback and override of one lane      Live takes previous, shadow takes the
                                       override
Counter event and its clearing write   Counter restarts at the clock's event
                                       count, no event lost
Interrupt event and W1C of its bit     Bit stays set
APB read and counter event             Read returns the value before the event
Grant and response timeout             Grant wins
Alarm and tracking window in progress  Window finished first, then retrain
                                       request
=====================================  ========================================

11 Reset
========

``pk_rst_n`` resets every register of the slice. While the slice is in reset,
``pready`` is low, ``dfi_init_complete``, ``dfi_phyupd_req``,
``dfi_rddata_valid``, ``dram_cmd_valid`` and ``afe_tx_en`` are low, and the
AFE control outputs hold the reset settings of the per-lane registers
(section 9.3) and every termination is on. The slice accepts
no DFI command before ``dfi_init_complete``, so a command in the first clock
after reset is passed through and flagged (PROTO bit 0). An APB access must
start its setup phase after reset ends. An access started during reset is not
completed, and the first access after reset completes normally.
