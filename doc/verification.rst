=======================================
Pathankot-PHY Verification Environment
=======================================

1 Overview
==========

The slice is verified in a C++ harness around the Verilated top level. The
same harness is built by Verilator, which also measures line and branch
coverage, and by the simulator's Verilator-compatible mode. Three models stand
for the world outside the slice: a channel model per lane, a DRAM model, and a
transaction-level reference model of the codec, the sequencer's decisions and
the monitor. A controller model drives the DFI. Assertions are concurrent SVA
in checkers bound to the top level and to the units. The tests and the
requirement or review finding each one covers are listed in the test plan.

The hardest units also have testbenches of their own: the lane codec, the
alignment unit, the update controller and the timing lane. The update protocol is model-checked
in Murphi, as the Pathankot-PHY Update Protocol describes.

2 Channel and DRAM Models
=========================

2.1 Line code, CRC and PRBS
---------------------------

The code model is an implementation of the line code and burst CRC that
shares no source with the RTL. It reads the pair table, the illegal pair, the
CRC width, polynomial and initial value and the EDC hold pattern from the
localparam include file when the testbench starts, so one binary serves the
house table and the second table of the codec tests. The file is taken from
the ``+code=`` option, else from the ``PK_CODE_VH`` environment variable,
else from ``rtl/include/pk_code.vh``. The reader evaluates sized and plain
numbers, earlier names, concatenation, replication, part selects and the
bitwise and arithmetic operators. A table is refused unless its eight pairs
and the illegal pair are the nine bubble-free pairs, each once.

The CRC is computed bit by bit exactly as the interface specification
describes it. A byte-wide version built from the same step function is used
for speed, and the self-test holds the two equal for every table. The
ternary generator follows the recurrence of the specification, so a seed
load leaves s(8) as the next trit.

2.2 Receive channel
-------------------

Each RX lane carries the levels that the DRAM model drives, delayed by the
lane's skew. A symbol is a flat pulse with linear edges, and its level is
mixed with a fraction of the previous symbol (post-cursor) and of the next
symbol (pre-cursor). Gaussian noise is added once per sample, so both
slicers of a sample see the same noise. A DAC code *k* compares at
(*k* - 64) LSB plus the slicer's offset, and each slicer has its own offset.

Sample *n* is taken at *n* + PI/64 UI and the samples of pin interval *x* are
returned for ``afe_rx_sym`` in clock *x* + 1, as the interface specification
states. A change of a lane's RX PI code or of either threshold code makes the
samples of that lane random 2-bit codes, bubbles included, for SETTLE clocks
starting with the clock of the change. A UI that the DRAM does not drive sits
at the middle level when the lane's termination is on, and samples at random
when it is off. A closed lane has zero amplitude and reads the middle level
plus noise on every sample. The injection interface replaces chosen samples
of chosen lanes with a given code after slicing.

A lane can also be given pair errors. A share of the pairs of every burst
that the DRAM drives on it, spread evenly over the bursts, is then replaced
by the illegal pair, and the pairs replaced in each burst are kept for the
test. The harness enables them only while ``dfi_init_complete`` is high and
no retrain or eye-scan request is up. ``dfi_init_complete`` stays high
through a retrain, so the slice's own training bursts would otherwise carry
the errors too.

2.3 Transmit channel
--------------------

Symbol *i* of a lane's ``afe_tx_sym`` word in clock *y* is launched at
40(*y* + 1) + *i* + PI/64 UI and arrives after the lane's TX skew, with the
pulse shape, ISI and noise of the receive channel. The DRAM samples it with
ideal slicers at +24 and -24 LSB. A clock with ``afe_tx_en`` low leaves the
lane undriven, which the DRAM sees as the middle level. After a change of a
TX PI code, the lane's symbols of that clock and of the next SETTLE - 1
clocks reach the DRAM as random levels. A bubble on ``afe_tx_sym`` is sent
as the middle level and counted. Injection replaces a chosen DRAM sample.

2.4 Parameters
--------------

The channel parameters and their defaults are listed in the table below. The
defaults are the moderate channel of the training-accuracy target. Skew and
offsets are drawn per lane from the seed, RX and TX independently, and a test
can set any lane's values directly.

==========================  =========  ============================================
Parameter                   Default    Meaning
==========================  =========  ============================================
``skew_ui``                 4.0        Skew drawn uniformly in plus or minus this
``offset_codes``            20.0       Slicer offset drawn uniformly in plus or
                                       minus this, per slicer
``level_lsb``               48         Level spacing
``precursor``               0.05       Share of the next symbol's level
``postcursor``              0.05       Share of the previous symbol's level
``edge_ui``                 0.6        Transition time of the pulse edges
``noise_lsb``               1.4        Noise sigma at the slicers
``contour``                 1e-3       Error probability of the published eye
``open_contour``            1e-12      Error probability of the open check
``settle_clocks``           4          Clocks of garbled symbols after a code
                                       change
``drift``                   off        Timing and threshold drift
``timing_drift_clocks``     10,000     Clocks per PI step of skew drift
``threshold_drift_clocks``  20,000     Clocks per code of offset drift
``float_unterminated``      on         Undriven lanes without termination float
==========================  =========  ============================================

The ideal channel has no skew, offset, ISI, edge time or noise. Drift moves
every lane's skew by one PI step per period and every slicer's offset by one
code per period, each in a direction drawn per lane and per slicer, with the
lanes' steps spread over the period.

2.5 Analytic eye
----------------

A point of the eye is open when the worst data pattern still leaves a margin
of z sigma at both slicers, z being the Gaussian tail point of the contour
(3.09 for 1e-3, 7.03 for 1e-12). The noise-free value of a sample is linear in
the levels of five symbols, so the worst pattern is found in closed form. The
published RX eye gives, per lane, the threshold centres at the middle of the
upper and lower eyes (offsets included, in DAC codes), the read instant at the
middle of the open run at those thresholds, and the run's edges. The TX eye is
found in the same way at the DRAM's slicers. With the symmetric ISI of the
defaults every centre lies at the middle of the symbol, so the centres do not
depend on the contour.

The centres are turned into lane settings with the formulas of the interface
specification, with the middle of the symbol in place of skew + 0.5:

    P = 64 (40 (RL - GATE + 6) + c_rx),   Q = 64 (8.5 - c_tx)

where c_rx and c_tx are the centre instants after the start of the DRAM
symbol, skew included. The open check used by the data-integrity invariant
takes a lane's live read phase, RL, GATE and threshold codes, or its write
phase, and applies the 1e-12 contour, so no error is expected over a test
wherever it holds. The eye of the moderate channel is given in the table
below, for every RX and TX lane.

===================  ============  ============  =============
Contour              Width         Upper eye     Lower eye
===================  ============  ============  =============
1e-3 (published)     0.596 UI      29.7 codes    29.7 codes
1e-12 (open check)   0.523 UI      18.7 codes    18.7 codes
===================  ============  ============  =============

2.6 DRAM model
--------------

The DRAM model takes the command port every clock and follows the timing of
the interface specification. An RD or RDTR drives its 40 symbols from
40(c + RL) on every lane at once, with each group's EDC word on its EDC lane.
A WR or WRTR is sampled at 40(c + WL) + 8.5 + j in the clock c + WL, after
the TX words of that clock are known, and an illegal received pair is stored
as 0. A WR stores the decoded burst and drives the EDC word of the received
data from 40(c + WL + WCRCL). RL, WL and WCRCL apply to commands issued after
their MRW. Memory is a sparse map of 960-bit bursts, and an unwritten
address reads a fixed hash of the address and lane.

Every generator steps 40 trits on every RDTR. In FIFO mode the DQ lanes
return the oldest WRTR burst, or the middle level when the FIFO is empty, and
the EDC lanes return their pattern source. A WRTR enters the FIFO in the
clock of its last sample, and a ninth entry is dropped and counted. The mode
registers start at RL 8, WL 2 and WCRCL 4, with every other listed register
at 0 (own PRBS, zero seed, fixed pattern of level -1).

A REF makes the array busy for tRFC clocks. From the first command on, the
model requires a REF within every 2 x tREFI clocks. Rule breaks are recorded
with their clock and kind, and the harness fails a test on any that the test
did not provoke. The kinds are listed in the table below.

====================  =======================================================
Kind                  Cause
====================  =======================================================
RefreshInterval       No REF within 2 x tREFI clocks
ReadInRefresh         RD before tRFC has elapsed
WriteInRefresh        WR before tRFC has elapsed
RefreshInRefresh      REF before tRFC has elapsed
ModeValue             RL outside 4 to 16, or WL or WCRCL outside 1 to 8 (old
                      value kept)
EdcCollision          Write CRC word meets a read burst (the read burst is
                      driven)
DqConflict            A write sampled while the DRAM drives a DQ lane
====================  =======================================================

The model keeps a log of every command and reports every driven and every
received burst through callbacks, so tests can check refresh times and the
data that reached the DRAM.

2.7 Self-test
-------------

The test ``models`` runs the code, channel and DRAM models, and the monitor
and escalation parts of the transaction-level model, against cases worked
from the interface specification, without the RTL. Its groups are listed in
the table below.

======================  =====================================================
Group                   Checks
======================  =====================================================
House table             Pair table, CRC fields and hold pattern of the
                        specification, encode and decode, illegal pairs and
                        bubbles
CRC                     Check value 0x29B1 of "123456789", group CRC against
                        a separate byte-wise CRC-16, EDC word layout
Code reader             A table written another way, a refused table, and the
                        shared and second tables
PRBS                    First 15 trits worked by hand, seed field 3, one cycle
                        of 6,560 through distinct states
Channel                 Sampling at skews of 0, +2.25 and -3.5 UI, slicer
                        offsets against noise, termination, settle windows on
                        RX and TX, injection, drift
Eye                     Moderate eye size, a read-phase sweep and an upper
                        threshold sweep of sampled data centred within 1.5
                        steps and 1.5 codes of the analytic centres, no error
                        where the open check holds
Round trip              100 writes and reads through the moderate channel at
                        the centres placed by P and Q, all data and EDC words
                        correct
DRAM                    RD and WR timing, write CRC, illegal pairs written as
                        0, MRW range, RDTR sources, FIFO mode, refresh rules,
                        EDC collision
Pair errors             Pairs replaced at rates of 0.25 and 0.1 only while
                        enabled, the slicer reading them, other lanes clean
Monitor all-clear       16 quiet boundaries, restart by an alarm, wait for the
                        first burst result before training is done and after
                        a retrain, however long the link is idle
Escalation              Stop at RETRAIN_LIMIT, count kept through an
                        all-clear inside a retrain or eye scan, restart,
                        software retrain not counted, limit 0
======================  =====================================================

3 Harness
=========

3.1 Clock loop
--------------

The harness holds the Verilated ``pk_slice`` with the bound checkers,
the channel model, the DRAM model, the APB driver and the controller model.
Clock *x* is the interval after rising edge *x*, and an input driven in
clock *x* is sampled by the slice at edge *x* + 1. Each clock is run in the
order below, and simulation time advances by one unit at each clock edge.

1. The outputs of clock *x* are read. The TX symbols, ``afe_tx_en`` and the
   TX PI codes go to the channel model, the DRAM command port goes to the
   DRAM model, and the channel model returns the samples of pin interval *x*
   at the RX PI and threshold codes of clock *x*.
2. The controller model drives the DFI inputs of clock *x*, the APB driver
   its pins, and ``afe_rx_sym`` takes the samples of pin interval *x* - 1.
3. The model is evaluated, the APB outputs are captured for the driver, and
   the test's monitors and the per-clock invariants run.
4. The rising edge ends the clock.

A test fails on its first assertion, on any DRAM model rule break, on 20
errors, and on the clock watchdog. While ``pk_rst_n`` is low the DRAM model
sees no command, because before the first clock edge in reset the outputs
still hold their random start values. The
makefile adds a wall-clock limit per run.

3.2 Bring-up
------------

Tests that do not exercise training program TIMING and REFRESH and then use
the restore sequence of the interface specification. Each lane's
RESTORE_RX and RESTORE_TX and the RESTORE_GATE register take the channel
model's analytic eye centres at a gate delay of RL + 5. After
``dfi_init_complete`` the harness reads LATENCY, checks tWRLAT and tRDLAT
against the formulas of the specification and hands them to the controller
model. Training tests write TRAIN_START instead and read LATENCY when
training ends.

3.3 Controller model
--------------------

The controller model issues directed commands in order and, when enabled,
random traffic. Random traffic comes in runs of 1 to 8 back-to-back bursts
of one direction, separated by idle gaps sized for the programmed bus
occupancy (70% by default). Gaps are dropped while the measured occupancy
is below the target, so turnarounds do not lower it. A REF is issued every
tREFI clocks ahead of other traffic.

The rules the model keeps are listed in the table below.

=======================================  =============================================
Rule                                     Reason
=======================================  =============================================
No command before ``dfi_init_complete``  Bus owned by the slice
No command while its acknowledge is      Bus owned by the slice
high
No command until tRFC clocks after its   Refresh gap used by the drift tracker
own REF
No RD whose EDC interval meets a         EDC collision, PROTO bit 3
returned write CRC, and the reverse
No RD whose DQ interval meets a WR's     DQ conflict at the DRAM
sampled intervals, and the reverse
No RD of an address within 40 clocks of  Read and write order at the DRAM
a write to it, and no write within 40
clocks of a read of it
``dfi_rddata_en`` with every RD,         Controller rules of the specification
``dfi_wrdata_en`` tWRLAT after every WR
=======================================  =============================================

A test breaks these rules only on purpose. A raw command goes out in the
next clock whatever the rules, and stray write data goes out in a given
clock with no WR behind it.

Every RD expects its burst exactly tRDLAT clocks later. The data is checked
against what was written when every lane's eye is open and settled at the
AFE codes of the sampled interval, and ``dfi_rddata_err`` must then be low.
A write whose TX eye was open must reach the DRAM unchanged. A write made
with a closed eye leaves the DRAM's stored data as the expected value, so
the read path is still checked. Tests that inject errors take over the
check of each burst through a hook.

The answers to ``dfi_phyupd_req`` are listed in the table below. The
acknowledge is dropped a programmable 0 to ACK_LATENCY clocks after the
request falls.

=============  =================================================================
Answer         Acknowledge
=============  =================================================================
Prompt         In the clock the request is first seen
Late           A programmed number of clocks after the request rose
Deny           Never
AtTimeout      In the clock RESP_TIMEOUT after the request rose, with an offset
AfterWithdraw  In the first clock after a withdrawal, a rule break
AfterWrite     A WR in the clock the request is seen, the grant in the next
=============  =================================================================

For every window the model records the request, grant, fall and release
clocks and its last command before the grant and first command after the
release. Their difference is the blocked traffic of the window.

3.4 Invariants
--------------

The in-flight check follows the DRAM command port. An RD or RDTR protects
the RX codes of all 18 lanes from the clock after its command entered the
command delay (CMD_DELAY clocks before the port) to the last pin interval that
holds one of its samples, taken from the channel model at the lane's skew and PI code. A
WR or WRTR protects the TX PI codes until its last TX word, and a WR also
protects the EDC lanes until its returned CRC word has been sampled. A code
change within SETTLE clocks before a protected sample fails as well. The
update check follows ``dfi_phyupd_req``. A granted tracking request may
change the AFE codes in one clock only, and to the expected shadow values
when the test gave them. A withdrawn request must leave the codes as they
were, unless a refresh gap ran while it was pending.

3.5 Transaction-level model
---------------------------

The transaction-level model is written from the interface specification. Its
codec encodes and decodes lane words with the code model's table, flags
illegal pairs and bubbles, computes the byte-group CRC and EDC word, and
gives for a burst of received symbols the read data, the per-lane illegal
counts, the CRC failure of each group and the error flag. Its sequencer part
finds the longest passing run of a sweep (the earliest of equal runs), its
centre with both roundings and the pass decision against the minimum width,
the lanes retried and marked dead over a step's attempts, and the steps of a
restart. Its monitor keeps the exact saturating counters and a 16-bucket
window that includes the bucket in progress, with alarms that leave out dead
lanes and the CRC failures of their byte groups. It also keeps the quiet
count of bucket ends with no alarm, up to the 16 of the all-clear. Before
training is done, and from the end of a retrain, the count is held at zero
until the monitor takes in the next result of a controller burst (the data
of a RD or the CRC word of a WR). Its escalation part counts the completed
retrains caused by an alarm, stops escalation at a crossing that finds the
count at RETRAIN_LIMIT, and clears the count and a stop on the all-clear
except while a retrain or eye scan runs. It gives the retrain state as
STATUS reports it.

3.6 Builds and runs
-------------------

One testbench binary is built per code table, with assertions on and random
initial values, and takes a test name and a seed (``Vtb +test=traffic
+seed=3``). The second code table is built with its include folder ahead of
the RTL's, and the code model reads the same file. ``make test`` builds both
binaries and the model self-test once, runs every entry of the test list in
parallel, prints one line per run with its wall time and ends with the line
``N passed, M failed``. The runs named in DV_LONG start first.

The model's clocked code and the harness are compiled at -O1, the code that
runs once when a model is built at -O0, and the simulator library at -O2.
The binary of the second code table serves one short run, so its clocked
code is compiled at -O0. The full and the minimal build compile the harness
alike, so with ccache on the path their harness objects go through a cache
in ``build/ccache`` and are compiled once. The make variables are listed in
the table below.

============  ===========  ===================================================
Variable      Default      Use
============  ===========  ===================================================
DV_SIM        verilator    ``simulator`` builds the same harness with the
                           simulator's Verilator-compatible mode
DV_TESTS      full list    Runs as ``name.seed``
DV_TIMEOUT    600          Seconds before a run is stopped and counted failed
DV_JOBS       cores        Parallel builds and runs
DV_OPT_FAST   -O1          Clocked code and harness (DV_ALT_OPT_FAST for the
                           second code table, -O0)
DV_OPT_SLOW   -O0          Code that runs once when a model is built
DV_LONG       long runs    Runs started ahead of the rest of the list
DV_BUILD      build/dv     Objects, logs and status files
DV_TRACE      0            1 adds waveform dumping, and a run given
                           ``+trace=FILE`` writes every signal to FILE
============  ===========  ===================================================

4 Formal Proofs
===============

4.1 Method
----------

Seven units are proved with SymbiYosys on small configurations: the gate
delay line, the write-CRC queue, the command path, the update handshake, the
settings store, the monitor's sliding window and the drift tracker's gap
sequencer. The training sequencer's refresh gaps are proved as an eighth,
and its REF spacing and bus hand-back as a ninth. A
formal wrapper instantiates each unit, drives every input freely, holds the
settings in small ranges and checks every property as an immediate assertion
against a reference written from the specification. The wrapper starts in
reset, and reset may assert again in any later clock. The same properties are
written as concurrent assertions in a checker bound to each unit, which the
simulator runs with the top-level tests.

Where a wrapper assumes the behaviour of a neighbouring unit, that unit's
proof asserts the same rule on its outputs and its bound checker asserts it
in simulation. The assumptions that no unit guarantees are listed in section
4.6.

Every proof is unbounded, by PDR or by k-induction, so no property rests on a
bounded check. Cover runs show that the wrappers reach the cases that matter,
so no proof holds only because its assumptions exclude them.

``make formal`` runs every proof and cover run, two at a time, and prints
``N passed, M failed``. A run passes only when the tool reports PASS, so a
failed, undecided or timed-out proof fails. The wrappers, the bound checkers,
the proof scripts and the fault table are in ``dv/formal``.

A change that must keep the behaviour of a module, such as a split into
smaller modules, is proved by ``make rev-equiv REV=revision MODULE=module``.
It proves the module of the working tree equal to the module in the earlier
revision, with the miter and PDR proof of the mutant proofs (section 7.1),
for every parameter set of the full and the minimal build. It passes only
when every set is proved, and a set found to differ, an undecided proof or a
tool error fails it. Registers without a reset start free on each side, so a
module whose outputs show such a register before it is written, as the head
of the write-CRC queue does, is found to differ even from itself.

A split that PDR does not decide in time can be proved with
``REV_METHOD=matched``, which pairs the registers of the two sides by their
names and proves each pair and each output equal by induction (``equiv_make``,
``equiv_simple -seq``, ``equiv_induct -seq``). It assumes that every
register keeps its name across the change, apart from the instance path that
a move into a submodule adds, and any pair left unproved fails the run with
no verdict. ``REV_LATER=revision`` takes the later side from a revision
instead of the working tree.

The configurations are listed in the table below.

==============  ==================================================  ============
Unit            Configuration                                       Proof
==============  ==================================================  ============
pk_aln_gate     GATE 0 to 5, RL 4 to 7, WL 1 to 3 and WCRCL 1 to    PDR
                3, each free to change in any clock, which gives
                frame depths of 1 to 7 clocks
pk_cod_wq       4 entries of two 3-bit banks                        PDR
pk_seq_cmd      CMD_DELAY 1 to 8 and tREFI 1 to 6, held from        k-induction,
                reset, with full command and address widths         depth 12
pk_upd_ctl      RESP_TIMEOUT 6, WIN_DEADLINE 4, ACK_LATENCY 2,      PDR
                BACKOFF 3, MIN_INTERVAL 2 and RETRAIN_LIMIT 2.
                SETTLE 0 to 8, CMD_DELAY 1 to 8, RL 4 to 16 and WL
                1 to 8 are held from reset, so H is 2 to 8
pk_upd_store    Full size, 18 receive and 16 transmit lanes         k-induction,
                                                                    depth 1
pk_mon_win      4 buckets of 4 bits and 3-bit events, so a bucket   k-induction,
                saturates within three clocks                       depth 1
pk_dft_ctl      Any tRFC, the gap inputs free under the refresh     PDR
                gap rules, every other input free
pk_seq          Full unit with its command path, every input free,  PDR
                settings included
pk_seq (REF)    Full unit with its command path, every input free,  k-induction,
                settings within the register ranges in any clock,   depth 4
                tREFI and tRFC 1 to 65535, ACK_LATENCY 0 to 15
==============  ==================================================  ============

4.2 Properties
--------------

4.2.1 Gate delay line
~~~~~~~~~~~~~~~~~~~~~

The reference keeps one line of frames per kind. A RD or RDTR on the DRAM
port in clock *c* is due in clock *c* + GATE, and a WR in clock
*c* + WL + WCRCL - RL + GATE, with the settings of clock *c* - 1, at least one
clock later, and never before the clock after the youngest frame of its kind.
The properties are listed in the table below.

==================  ==========================================================
Assertion           Property
==================  ==========================================================
a_frame_clock       Every RD, RDTR and WR gives exactly one frame, in its due
                    clock, and no frame appears in any other clock, with
                    settings that change while frames are in flight
a_frame_order       Each frame carries the tag of its command, in issue order
a_collision         A write CRC due in the clock of a read frame is framed
                    once, as the read with ``aln_tag_err``
a_rd_pending        ``rd_pending`` is high exactly while a read frame is in
                    flight
a_wcrc_pending      ``wcrc_pending`` is high exactly while a write CRC frame is
                    in flight
==================  ==========================================================

The wrapper assumes no command on the DRAM port in the first clock after
reset, because the port register is cleared by reset. The command path's
proof asserts this rule as ``a_port_reset``, and its bound checker asserts it
in simulation.

4.2.2 Write-CRC queue
~~~~~~~~~~~~~~~~~~~~~

The reference is a queue of the same depth. A pop takes the oldest entry only
when the queue held one at the start of the clock, and a push fills the first
free entry after the pop. A flush empties the queue, and a push in the same
clock is discarded with it. The properties are listed in the table below.

==================  ==========================================================
Assertion           Property
==================  ==========================================================
a_fifo_order        The head is the oldest entry whenever the queue holds one
a_empty             The queue is empty exactly when the reference is, so no
                    entry is lost or duplicated
a_overflow          A push into a full queue without a pop is dropped and
                    flagged, and no other push is flagged
a_underflow         A pop of an empty queue is ignored and flagged
==================  ==========================================================

4.2.3 Command path
~~~~~~~~~~~~~~~~~~

The properties of the command path are listed in the table below.

==================  ==========================================================
Assertion           Property
==================  ==========================================================
a_delay_valid       A command taken at the head is on the DRAM port exactly
                    CMD_DELAY clocks later, and the port carries nothing else
a_delay_op          Its opcode is unchanged
a_delay_addr        Its address or MRW payload is unchanged
a_ctrl_taken        Every controller command other than NOP and 7 is taken
a_ctrl_wins         The controller's command takes the head, and no ready is
                    raised in its clock
a_one_owner         At most one of the controller and the three slice
                    sources issues in a clock
a_slice_owns        A slice command is issued only while the slice owns the
                    bus
a_pat_taken,        Ready is raised only in the clock in which the command is
a_mrw_taken,        taken, and the command issued is the one offered
a_eng_taken
a_ref_first,        A slice REF is issued when due, enabled and owned, and
a_ref_taken         only then
a_pat_order,        Ready follows the order slice REF, pattern MRW, sequencer
a_mrw_order,        MRW, owner, and a free head is never left unused
a_eng_order
a_ref_due           A REF is due tREFI clocks after the last REF from any
                    source, so with ``a_ref_taken`` an owned, enabled slice
                    issues REF within tREFI clocks
a_port_reset        The DRAM port is quiet in the first clock after reset
==================  ==========================================================

4.2.4 Update handshake
~~~~~~~~~~~~~~~~~~~~~~

The handshake is proved against any controller. Progress is proved in a
second run against a controller that answers within ACK_LATENCY clocks, holds
the acknowledge to the end of the window and drops it within ACK_LATENCY
clocks after, on idle lanes and with no retrain or eye scan asked. The
properties are listed in the table below. The controller does not hold live,
so live unchanged means no swap, and the store's proof ties every change of
live to a swap, a rollback or a load.

==================  ==========================================================
Assertion           Property
==================  ==========================================================
a_type_stable       The type is stable while the request is high
a_quiet             A request rises only after ACK_LATENCY clocks with the
                    request and the acknowledge low (H1)
a_backoff           After a timeout or a deadline the next request waits
                    ACK_LATENCY + BACKOFF clocks, except a retrain after a
                    tracking or eye-scan request (H4)
a_swap_window       A swap happens only in a granted tracking window with the
                    acknowledge high
a_swap_idle         No swap with a bit of ``aln_pin_busy`` high or a burst
                    command in its clock
a_swap_once         At most one swap in a request
a_response_bound    A request without a grant is withdrawn within
                    RESP_TIMEOUT clocks
a_timeout_event     ``upd_evt`` bit 0 marks exactly the falls of requests that
                    timed out
a_window_bound      A granted tracking window swaps within WIN_DEADLINE clocks
                    of the grant or ends
a_hold              The request stays high H clocks after the swap
a_hold_end          and falls in the clock after them
a_deadline_event    ``upd_evt`` bit 1 marks exactly the granted tracking
                    windows that ended without a swap
a_swap_event        ``upd_evt`` bit 4 marks the clock after each swap
a_run_end           A granted retrain or eye scan ends only after
                    ``seq_retrain_done``
a_bus_own           ``upd_bus_own`` is high through a granted window and
                    whenever the acknowledge is high (H5)
a_progress          With the prompt controller a tracking request swaps
                    within ACK_LATENCY + 1 clocks of its rise, so the window
                    lasts at most ACK_LATENCY + H + 2 clocks
a_no_timeout        With the prompt controller no request times out and no
                    window reaches its deadline
a_count_kept        From the clock after a retrain or eye-scan grant to the
                    clock of ``seq_retrain_done``, the retrain count and the
                    escalation stop are kept, and the end of a retrain that
                    an alarm caused adds one, whatever ``mon_all_clear``
a_count_clear       The count and the stop clear only in the clock after
                    ``mon_all_clear`` is high outside such a run, and then
                    both clear
==================  ==========================================================

Every request therefore ends: in a swap and its hold, in a timeout or
withdrawal without a swap, in a flagged deadline, or for a retrain or eye
scan when the job is done. The bounds are taken from the acting values of
RESP_TIMEOUT, WIN_DEADLINE and ACK_LATENCY, and the run ``prove_zero`` proves
the same wrapper with all three at 0, which act as 1. A cover run reaches a swap exactly ACK_LATENCY + 1
clocks after the rise, so the progress bound is tight. Another reaches a run
with ``mon_all_clear`` high and a count above zero.

The two count assertions read the controller's count and stop registers and
are the controller's half of the escalation rule (interface specification,
section 5.4). The monitor's half is the quiet period of section 5.5, which
its bound checker asserts in every top-level run. ``a_all_clear_wait``
allows no all-clear while the quiet count waits for traffic after a
completed job or before training is done, and ``a_all_clear_early`` and
``a_all_clear_late`` hold its rise between the two bounds of that section,
counted from the last restart. The bounds are not checked from a BUCKET_LOG2
write to the next restart, because the write moves the bucket ends. The
update controller's checker (``pk_upd_ctl_chk``) repeats the two count
assertions for its unit testbench, which binds no copy of a formal property.

4.2.5 Settings store
~~~~~~~~~~~~~~~~~~~~

The store is proved at full size against the write order of the Pathankot-PHY
Update Protocol, section 6. Each lane setting takes the first row that applies
in its clock. The properties are listed in the table below and hold for every
read phase, both thresholds and every write phase.

==================  ==========================================================
Assertion           Property
==================  ==========================================================
a_restore           A restore load writes the RESTORE value into live, shadow
                    and previous
a_load              A training load writes the owner's enabled probe into all
                    three
a_rollback          A rollback copies previous into live, and shadow takes
                    previous or an override of the same clock
a_swap              A swap copies shadow into live and live into previous,
                    and shadow takes an override of the same clock, else a
                    tracker step, else keeps its value
a_override          An override writes shadow and wins over a tracker step
a_step              A tracker step writes shadow
a_keep              Without a write no copy changes
a_afe               The AFE register takes the owner's probe where enabled and
                    live elsewhere, one clock later, and keeps its value in a
                    clock after one in which its lane was busy
a_prev_kept,        After a swap, previous holds the replaced live code until
a_rollback_exact    a restore or training load, so a rollback restores
                    exactly that code
a_gate              The gate register takes the timing probe where enabled,
                    else the gate written by restore and training loads
a_track_diff        ``track_diff`` is high one clock after any lane that is
                    not dead has shadow apart from live
a_train_load        ``train_load`` marks every restore and training load
a_live_cause        Live changes only in a clock with a swap, a rollback, a
                    training load or a restore
==================  ==========================================================

The internal gate register and the store's copy of the busy bits have no
port, so assertions (a_gate_register, a_busy_register) tie them to the
reference to keep the induction at depth 1.

4.2.6 Monitor window
~~~~~~~~~~~~~~~~~~~~

The reference keeps the window's buckets apart, each with its own events
saturated at the bucket's largest value. A boundary shifts them and starts
the bucket in progress with the events of its clock, and a clear empties
them all. The sum trails the buckets by one clock. The properties are
listed in the table below.

==================  ==========================================================
Assertion           Property
==================  ==========================================================
a_sum_total         The sum equals the reference total of the bucket in
                    progress and the 15 (here 3) closed buckets, so no event
                    is lost or counted twice and an event that a saturated
                    bucket refuses is never counted
a_bucket_current,   The unit's buckets equal the reference buckets
a_bucket_done
a_sum_pending       The sum with the terms in flight equals the reference
                    total of the current clock
==================  ==========================================================

The buckets have no port, so the last three tie them to the reference and
keep the induction at depth 1.

4.2.7 Tracker gap release
~~~~~~~~~~~~~~~~~~~~~~~~~

The proof takes the tracker's gap control with its gap sequencer and tag
queue. The tracker's gap inputs (``own``, ``seq_gap_start``, ``seq_gap_active``,
``seq_gap_left`` and ``seq_abort``) are free, and the wrapper assumes only
the refresh gap rules of section 4.2.8, which the sequencer's proof asserts.
Every other input of the gap sequencer is free, so bursts may never be
accepted, lanes may stay busy and results may never return. The properties
are listed in the table below.

==================  ==========================================================
Assertion           Property
==================  ==========================================================
a_release           In every gap that it owns, the tracker pulses
                    ``dft_gap_done`` no later than the clock in which
                    ``seq_gap_left`` is 1, so the sequencer never has to take
                    the bus back at the gap's end
a_cmd_owned         The tracker offers a command only after a clock in which
                    it owned the gap and did not hand it back, and never in
                    the clock of the hand-back
a_retrain_post      Nothing is posted from a retrain grant up to the next
                    tracked gap
a_retrain_drop      The first tracked gap after a retrain grant starts with
                    no step pending in the lanes
a_retrain_forget    The lanes forget votes and baselines from a retrain grant
                    up to the next tracked gap
a_retune_post       Nothing is posted from the clock after ``retune`` (a
                    change of D_MARGIN, D_FLOOR or RANGE) up to the next
                    tracked gap
a_retune_drop       The first tracked gap after ``retune`` starts with no
                    step pending, or drops it in its first clock
a_retune_revote     The revote strobe is high from the clock after
                    ``retune`` up to the next tracked gap
a_disable_post      Nothing is posted from the clock after a clear
                    TRACK.ENABLE up to the next tracked gap
a_disable_verify    A verify runs only for a swap made with TRACK.ENABLE set
                    after the last clear TRACK.ENABLE or retrain grant
a_disable_drop      The first tracked gap after a clear TRACK.ENABLE starts
                    with no step pending, or drops it in its first clock
a_disable_forget    The lanes forget votes and baselines from the clock after
                    a clear TRACK.ENABLE up to the next tracked gap
==================  ==========================================================

The wrapper counts a lane's step as pending from the decide strobe until a
post or a drop, as the lanes do. ``retune`` and ``cfg_trk_en`` are free in
every clock, so TRACK may change at any point of a gap.

The tracker's hand-back is registered, so it needs a gap with at least two
clocks left at ``seq_gap_start``. The sequencer grants no shorter gap
(``a_start_room``), which leaves the proof without a bound on tRFC. Without
that rule the proof fails in the first clock after reset, on a gap of tRFC 2.

4.2.8 Refresh gap rules
~~~~~~~~~~~~~~~~~~~~~~~

The rules between the sequencer and the tracker are written once, in
``pk_seq_gap_rules.sv``. The tracker's wrapper instantiates them as
assumptions and the sequencer's wrapper as assertions. The sequencer's
wrapper holds the whole unit with its command path, and every input is free,
the settings and ``dft_gap_done`` included. The tracker owns the gap while
``seq_owner`` names it. The rules are listed in the table below.

==================  ==========================================================
Assertion           Property
==================  ==========================================================
a_reset             In reset no gap is open, starting, owned or aborted
a_flag              ``seq_gap_active`` is high exactly while ``seq_gap_left``
                    is not 0
a_own_gap           The tracker owns the bus only inside a gap
a_abort             ``seq_abort`` never comes while the tracker owns the gap
a_own_rise          Ownership begins only with ``seq_gap_start``
a_start_count       An owned gap starts with ``seq_gap_left`` at tRFC - 1,
                    from the tRFC of the REF's clock
a_start_room        An owned gap starts with ``seq_gap_left`` at 2 or more
a_count             While the tracker keeps the gap, ``seq_gap_left`` falls
                    by one every clock
a_done              After ``dft_gap_done`` the tracker owns no gap until the
                    next ``seq_gap_start``
==================  ==========================================================

The bound checker ``pk_seq_gap_prop_sva.sv`` asserts the same rules on the
sequencer in every top-level test.

4.2.9 REF spacing and hand-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The wrapper holds the whole sequencer with its command path, and every input
is free in every clock. The settings take any value that the register unit
lets through (Pathankot-PHY Slice Interface Specification, section 9.9), so
tREFI, tRFC and ACK_LATENCY may change in any clock. The reference counts the
clocks since the last REF at the head from any source, starting at reset, and
since the slice's own last REF. The slice's own REF is the one of its
refresh timer. The request falls in the clock after ``seq_retrain_done``,
and ``dfi_init_complete`` rises with ``seq_init_complete``. The hand-back
rules are checked in every such clock in which REFRESH and PHYUPD have held
since the job ended, and no controller command, engine REF or second grant
came in between, because the slice cannot foresee any of these. The
properties are listed in the table below.

==================  ==========================================================
Assertion           Property
==================  ==========================================================
a_ref_trfc          A slice REF comes at least tRFC clocks after the last REF
                    from any source
a_ref_trefi         A slice REF comes at least tREFI clocks after the last REF
                    from any source
a_ref_kept          While a job holds the bus, a slice REF is issued in every
                    clock in which tREFI and tRFC have both passed, unless the
                    controller takes the clock, so slice REFs are max(tREFI,
                    tRFC) apart
a_hand_trfc         The request falls at least tRFC clocks after the slice's
                    last REF
a_hand_margin       With tREFI at least tRFC + ACK_LATENCY + 4, the request
                    falls with the next REF due ACK_LATENCY + 4 clocks later
                    or more
a_hand_late         With a smaller tREFI, the request falls no more than tRFC
                    + 3 clocks after the last REF
a_init_trfc,        The same three rules for the rise of
a_init_margin,      ``dfi_init_complete``, with a margin of 4 clocks
a_init_late
a_timer_ref,        The command path's timers since any REF and since the
a_timer_own         slice's own REF match the reference
a_job_state,        The sequencer's state matches its job, and retrain and
a_job_init,         scan jobs and grants exist only after
a_train_init,       ``dfi_init_complete``, training and restore only before
a_pend_init
==================  ==========================================================

The last two rows also make the proof inductive at depth 4. The bound
checker ``pk_seq_ref_prop_sva.sv`` asserts every row on the sequencer in
every top-level test.

4.3 Results
-----------

The runs of ``make formal`` on two cores are listed in the table below. Each
run proves every assertion of its wrapper together.

==========================  ============  ========  ========
Run                         Kind          Result    Time (s)
==========================  ============  ========  ========
pk_aln_gate.prove           PDR           Pass      29
pk_aln_gate.cover           Cover         Pass      3
pk_cod_wq.prove             PDR           Pass      5
pk_cod_wq.cover             Cover         Pass      1
pk_seq_cmd.prove            k-induction   Pass      8
pk_seq_cmd.cover            Cover         Pass      3
pk_upd_ctl.prove            PDR           Pass      7
pk_upd_ctl.prove_zero       PDR           Pass      9
pk_upd_ctl.progress         PDR           Pass      6
pk_upd_ctl.cover            Cover         Pass      4
pk_upd_ctl.progress_cover   Cover         Pass      2
pk_upd_store.prove          k-induction   Pass      36
pk_upd_store.cover          Cover         Pass      14
pk_mon_win.prove            k-induction   Pass      4
pk_mon_win.cover            Cover         Pass      1
pk_dft_ctl.prove            PDR           Pass      4
pk_dft_ctl.cover            Cover         Pass      3
pk_seq_gap.prove            PDR           Pass      4
pk_seq_gap.cover            Cover         Pass      3
pk_seq_ref.prove            k-induction   Pass      160
pk_seq_ref.cover            Cover         Pass      50
==========================  ============  ========  ========

The first 18 runs pass in 69 seconds, with a load average of about 3 on the
machine. With the two retrain count assertions added, ``pk_upd_ctl.prove``
took 29 seconds and ``pk_upd_ctl.progress`` 48 seconds, at a load average
of about 12, and all 20 runs passed. After the position clock moved to *f* - 5, the
update controller's five runs and the gate line's two were run again one at
a time and passed, ``pk_aln_gate.prove`` in 37 seconds. The two REF runs were timed with a load average of about 40, and
the proof took 9 seconds of processor time when run alone. The times vary
with the load, the gate line proof from 10 to over
170 seconds. The store run spends about 25 seconds reading the full-size
unit.

4.4 Fault Check
---------------

``make formal-faults`` applies each fault of ``dv/formal/faults.txt`` to a
copy of the RTL under ``build/formal/faults`` and reruns the proof named for
it. A fault is caught only when that proof fails on one of the assertions
named for it, and the counterexample is kept with the run. The store faults
run a 4-clock bounded check of the same wrapper, and the window and REF
faults a 12-clock one, because a depth-1 induction reports a failure without a trace
from reset. Every assertion of section 4.2
fails under at least one fault. The faults and the counterexamples found are
listed in the table below, with the clock of the failure counted from the
reset clock as 0.

===================  ============================================  =====  ========================
Fault                Edit                                          Clock  Failed assertions
===================  ============================================  =====  ========================
gate_late            Read depth one clock long                     4      a_frame_clock, a_frame_order, a_rd_pending
gate_wcrc_late       Write CRC depth one clock long                3      a_frame_clock, a_frame_order
gate_overtake        New read ignores the youngest read            5      a_rd_pending
gate_meet            New read may share the youngest read's slot   3      a_rd_pending
gate_tag_swap        DATA and TRAIN tags swapped                   3      a_frame_order
gate_no_collision    Collision flag never set                      11     a_collision
gate_pending         Write CRC pending drops one clock early       3      a_wcrc_pending
wq_full_pop          Push into a full queue refused despite a pop  5      a_overflow
wq_head              Head read at the write pointer                2      a_fifo_order
wq_pop_empty         Pop of an empty queue moves the pointers      2      a_empty
wq_underflow         Underflow not flagged with a push             1      a_underflow
wq_flush_ignored     Flush ignored                                 2      a_empty
seq_delay            Delay tap one clock short                     2      a_delay_valid
seq_addr             Sequencer MRW sends the owner's address       2      a_delay_addr
seq_ctrl_loses       Owner ignores the controller's command        1      a_ctrl_wins, a_eng_order, a_one_owner
seq_priority         Sequencer MRW ignores a pattern MRW           1      a_mrw_order, a_mrw_taken, a_one_owner
seq_ready_early      Sequencer MRW ready while not taken           1      a_mrw_order, a_one_owner
seq_wrong_op         Sequencer MRW issued as WR                    1      a_mrw_taken
seq_ref_late         REF due one clock late                        2      a_ref_due
seq_ctrl_op7         Controller opcode 7 taken                     1      a_ctrl_taken
seq_op_slice         Port opcode taken one bit off                 2      a_delay_op
seq_no_owner         Pattern MRW taken without ownership           1      a_pat_order, a_slice_owns
seq_pat_op           Pattern command issued as MRW                 1      a_pat_taken
seq_eng_op           Owner command issued as RD                    1      a_eng_taken
seq_ref_op           Slice REF issued as NOP                       2      a_ref_first
seq_ref_skipped      Slice REF skipped for a pattern MRW           2      a_pat_order, a_ref_taken
seq_pat_with_ref     Pattern MRW taken in a REF clock              2      a_pat_order, a_ref_taken
ctl_swap_on_issue    Swap ignores a burst command in its clock     5      a_swap_idle
ctl_no_quiet         No quiet interval before a request            3      a_quiet
ctl_backoff_short    Backoff of one clock                          10     a_backoff
ctl_timeout_late     Response timeout one clock late               9      a_response_bound
ctl_deadline_late    Window deadline one clock late                9      a_window_bound
ctl_hold_long        Hold one clock long                           9      a_hold
ctl_swap_twice       Window stays open after the swap              8      a_deadline_event, a_hold_end
ctl_silent_end       Early acknowledge fall not flagged            7      a_deadline_event
ctl_run_early        Retrain ends without done                     6      a_run_end
ctl_bus_lost         Bus ownership ignores the acknowledge         1      a_bus_own
ctl_no_window        Grant never opens the window                  8      a_progress
ctl_type_moves       Type changes to retrain while high            4      a_type_stable
ctl_swap_no_ack      Swap without the acknowledge                  5      a_swap_window
ctl_timeout_silent   Timeout not flagged                           9      a_timeout_event
ctl_hold_short       Hold one clock short at H = 2                 7      a_hold_end
ctl_swap_silent      Swap not flagged                              6      a_swap_event
ctl_early_timeout    Response timeout of 2 clocks                  6      a_no_timeout, a_timeout_event
ctl_clear_in_run     All-clear clears the count inside a run       6      a_count_kept
ctl_clear_on_start   TRAIN_START clears the count                  8      a_count_clear
ctl_zero_timeout     RESP_TIMEOUT 0 taken as 65,536 clocks         4      a_response_bound
store_restore        Restore keeps previous                        2      a_restore
store_load           Training load keeps previous                  2      a_load
store_rollback       Rollback restores shadow                      3      a_rollback, a_rollback_exact
store_rollback_ov    Rollback drops an override                    2      a_rollback
store_rollback_step  Tracker step wins over a rollback             2      a_rollback
store_swap_prev      Swap copies shadow into previous              3      a_prev_kept, a_swap
store_swap_first     Swap wins over rollback and load              2      a_load
store_step_wins      Tracker step wins over an override            2      a_rollback
store_afe_live       AFE register ignores the probe                2      a_afe
store_afe_busy       AFE register ignores its lane's busy bit      3      a_afe
store_gate_probe     Gate output ignores the probe                 2      a_gate
store_dead_lane      Dead lanes ask for an update                  3      a_track_diff
store_ov_field       Override takes the wrong field                2      a_swap
store_step_source    Tracker step takes the wrong lane field       2      a_swap
store_live_drift     Live follows shadow without a swap            3      a_live_cause, a_step
store_load_flag      Load flag misses a restore                    1      a_train_load
store_gate_load      Gate load takes the restore value             2      a_gate_register
win_sat_lost         Saturated bucket's refused events counted     4      a_sum_pending
win_no_expiry        Oldest bucket never leaves the sum            6      a_sum_pending
win_raw_events       Sum adds the events, not what the bucket      2      a_sum_pending, a_sum_total
                     took
win_bucket_order     Closed buckets shift the wrong way            3      a_bucket_done
win_bucket_wraps     Bucket in progress wraps instead of           4      a_bucket_current
                     saturating
dft_late_release     Gap end seen at 1 clock left instead of 5     12     a_release
dft_cmd_unowned      Command offered after the hand-back           10     a_cmd_owned
dft_retrain_held     Retrain grant keeps held steps                65     a_retrain_drop
dft_retrain_post     Gap ending in the grant clock posts           12     a_retrain_post
dft_retrain_forget   Lanes never told to forget                    2      a_disable_forget
dft_retune_post      TRACK change leaves the gap in hand posting   8      a_retune_post
dft_retune_held      Steps held in the clock of a change kept      49     a_retune_drop
dft_retune_votes     No revote after a TRACK change                2      a_retune_revote
dft_disable_verify   Verify due kept over a clear TRACK.ENABLE     15     a_disable_verify
dft_disable_post     Clear TRACK.ENABLE leaves the gap in hand     8      a_disable_post
                     posting
dft_disable_held     Steps held in the clock of a clear            52     a_disable_drop
                     TRACK.ENABLE kept
dft_disable_forget   Lanes keep their votes over a clear           2      a_disable_forget
                     TRACK.ENABLE
dft_retrain_keep     Lanes keep their votes over a retrain grant   2      a_retrain_forget
seq_gap_skip         Gap count falls by two a clock                6      a_flag
seq_gap_kept         Ownership kept after the hand-back            7      a_done
seq_gap_empty        Gap granted at any tRFC                       6      a_own_gap, a_start_room
seq_gap_no_abort     Ownership kept through a controller command   8      a_abort, a_count, a_own_gap
seq_gap_reset        Gap active in reset                           0      a_reset
seq_gap_unstarted    Gap start never pulsed                        6      a_done, a_own_rise
seq_gap_long         Gap counted from tRFC - 2                     7      a_start_count
seq_port_reset       DRAM port valid in reset                      1      a_delay_valid, a_port_reset
ref_trfc_short       Slice REF waits only tRFC - 1                 2      a_ref_trfc
hand_trfc_short      Hand-back tRFC threshold one clock short      6      a_init_trfc
hand_margin_short    Request margin one clock short                8      a_hand_margin
init_margin_short    Initialization margin one clock short         4      a_init_margin
late_before_trfc     Small-tREFI hand-back ignores tRFC            6      a_init_trfc
late_too_long        Small-tREFI hand-back one clock late          8      a_hand_late
hand_tail_lost       No REF after a job that ends before one       8      a_hand_margin
===================  ============================================  =====  ========================

4.5 Simulation
--------------

The bound checkers ran with the unit testbenches of the alignment unit (10
tests), the codec (16 tests) and the update controller (14 tests) under
Verilator and under the simulator, and every test passed. The alignment
testbench now has 13 tests and the update controller's 17, which were run
under Verilator only.

The held clocks of the interface specification, section 8, are asserted at
two levels. The alignment checker (``pk_aln_chk``) checks both busy vectors
and the position timing against the issued commands and the gate line, in
the alignment testbench and in every top-level run. The slice checker
``pk_upd_hold_chk`` checks the AFE outputs and positions of every top-level
run against the issued commands and the frames. Their assertions for this
rule are listed in the table below.

===========================  ====================================================
Assertion                    Property
===========================  ====================================================
a_pos_window                 The window uses the position of three clocks
                             before, which with its word two clocks later
                             makes the position clock *f* - 5
a_pos_rd_pins,               No position change two clocks after a clock in
a_pos_crc_pins               which a read or write CRC is still more than two
                             clocks from the end of its pin interval
a_pos_rd_frame,              The last position change up to clock *f* - 5 of a
a_pos_crc_frame              frame comes before clock *i* + 3 of its command
a_iss_rd_pin, a_iss_tx_pin,  ``aln_pin_busy`` high from the clock after the
a_iss_wr_pin, a_tx_pin       issue clock and while write data is in flight
a_rd_pins_pin,               ``aln_pin_busy`` high up to two clocks before the
a_crc_pins_pin               end of a read's or write CRC's pin interval
a_rd_frame_pin,              ``aln_pin_busy`` high while a frame is more than
a_wcrc_frame_pin             six clocks from leaving the gate line
a_dq_pin_cause,              ``aln_pin_busy`` high only for one of the causes
a_edc_pin_cause              above
a_pin_in_busy                Every bit of ``aln_pin_busy`` is also set in
                             ``aln_busy``
a_tx_dly_idle                A symbol delay changes only two clocks after a
                             clock with no TX burst in flight, the store's rule
a_rx_pins_held,              No AFE code of a lane changes from clock *i* + 3
a_crc_pins_held,             of a read, WR or WRTR up to its last sampled or
a_tx_pins_held               transmitted interval (``pk_upd_hold_chk``)
a_rd_position_held,          No RX code changes from clock *i* + 3 of a burst
a_wcrc_position_held         up to its position clock (``pk_upd_hold_chk``)
===========================  ====================================================

The alignment tests ``pin_busy``, ``swap_clock`` and ``pos_clock`` and the
update test ``zero_fields`` are described with the rules they pin down in
the Pathankot-PHY Update Protocol, section 8. ``pos_clock`` moves positions
under a read on purpose, so it runs with the position assertions of
``pk_aln_chk`` switched off by a plusarg and relies on its own framed-data
check. With the position taken in the same clock as the PI code, in a copy
of the RTL, ``pos_clock``, ``pos_sweep``, ``pos_skew`` and ``pos_range``
fail, and with the checker bound ``a_pos_window`` stops them first. With a fault in a
copy of the RTL, the simulator stopped on the checker's assertion
(``a_collision`` for a dropped collision flag, ``a_rollback`` and
``a_rollback_exact`` for a rollback that restored shadow).

The proof found one case that the unit tests miss. A swap output that ignores
a burst command issued in its own clock (fault ``ctl_swap_on_issue``) passes
``swap_with_command`` and every other unit test, because that test keeps
lanes busy from earlier traffic.

``make formal-faults-sim`` applies the faults of
``dv/formal/faults_sim.txt`` to a copy of the RTL in the same way, builds the
top-level testbench from that copy with every checker bound, and runs the
test that the table names for the fault. A fault is caught only when the
run fails and its log names one of the assertions given for it. A hand-back
window is often one clock wide, so the margin faults show only where a job
reaches its commit step in that clock. ``ref_phase`` and ``ref_init_phase``
move the commit step through every phase of the REFs for that reason. Every
fault was caught, by the runs listed in the table below.

===================  ==================  ======================================
Fault                Run                 Assertion that fired
===================  ==================  ======================================
ref_trfc_short       ref_short.1         a_ref_trfc
hand_trfc_short      ref_short.1         a_init_trfc
hand_margin_short    ref_phase.1         a_hand_margin
init_margin_short    ref_init_phase.1    a_init_margin
late_before_trfc     ref_short.1         a_init_trfc
late_too_long        ref_phase.3         a_hand_late
hand_tail_lost       ref_phase.2         a_hand_margin
===================  ==================  ======================================

The controller rules of the interface specification, section 4.4, are
asserted in the checker of the unit that raises each PROTO event, as listed
in the table below. The sequencer sees the command and the write enable
after the DFI input register, which delays both by one clock, so tWRLAT
holds between them unchanged. The write-data assertions judge only clocks
at least 24 clocks after reset and after a change of CMD_DELAY or WL.

==================  ==========  ==================================================
Assertion           Checker     Property
==================  ==========  ==================================================
a_violation_flag,   pk_seq_chk  PROTO bit 0 event in the clock after a controller
a_flag_violation                command while the slice owns the bus, and only
                                then
a_rddata_rule       pk_seq_chk  PROTO bit 1 event in the clock after
                                ``dfi_rddata_en`` differs from a RD
a_wrdata_rule,      pk_seq_chk  PROTO bit 2 event in the clock after
a_flag_wrdata                   ``dfi_wrdata_en`` differs from a WR tWRLAT clocks
                                earlier, and only then
a_wq_discard        pk_cod_chk  With both EDC lanes idle in the 4 clocks before
                                and an expected write CRC held, the write CRC
                                queue is empty and ``cod_wq_err`` high in the
                                next clock
a_wq_err_cause      pk_cod_chk  ``cod_wq_err`` only in the clock after such a
                                discard, a queue overflow or an underflow
==================  ==========  ==================================================

PROTO bit 2 is the OR of the sequencer's event and ``cod_wq_err``. Write
data without a WR raises both, so a fault that drops one of them leaves the
register bit set by the other, which a register check cannot see. The cover
points ``c_wrdata_stray`` and ``c_wrdata_missing`` of the sequencer checker
and ``c_wq_discard`` of the codec checker are hit by ``wrdata_rule``, and
the last also by the codec unit test ``queue_stale``.
Under the simulator, ``wrdata_rule.1`` and ``smoke.1`` pass with these
assertions bound, and the copy of row m51 (section 7.2) stops on
``a_wrdata_rule`` as under Verilator.

Every checker in ``dv/sva`` and every simulation copy of a formal property
in ``dv/formal`` is bound into every top-level build (the full build, the
minimal build and the build of the second code table) and into the coverage
build, so every run of ``make test`` checks the unit rules and the proved
properties at full size. The list is taken from the two folders by
``dv/checkers.mk``, which the testbench and coverage makefiles and lint
read, so a new checker file needs no makefile change. The minimal build
does not elaborate the eye scanner and the drift tracker, and Verilator and
slang leave out a bind whose target module is not in the design. The unit
testbenches bind only the checker of their own unit. The command path and
refresh gap checkers have no unit testbench, so they run only with the
top-level tests.

The checkers slow the plain test model by about a quarter. The table below
gives the wall time of three runs before and after every checker was bound.
Before, the build held the port checker, the drift tracker's checker, the
checkers of ``dv/formal`` and the test plan's cover points. Each pair ran
side by side on a loaded machine, so the ratio means more than the times.

====================  ==========  ==========  =====
Run (seed 1)          Before      After       Ratio
====================  ==========  ==========  =====
``train_accuracy``    11.9 s      14.7 s      1.24
``update_cost``       98.3 s      119.7 s     1.22
``track_drift``       224.5 s     279.9 s     1.25
====================  ==========  ==========  =====

Under the simulator, seven top-level runs were made with the seven
checkers of ``dv/formal`` that existed then (seed 1 of ``traffic``,
``update_cost``, ``rollback_once``, ``monitor_exact``, ``track_drift``,
``alarm_mid_update`` and ``update_refresh``). Six passed and no checker
assertion fired. ``track_drift`` reached the 600-second run limit in its
tracking phase, with no assertion up to then.

4.6 Limits
----------

The proofs leave out the following:

- Gate depths above 7 clocks, which the bound checker covers in simulation at
  every setting
- A change of CMD_DELAY while commands are in flight
- The WRTR data request of the command path, which the sequencer's bound
  checker asserts in every top-level run
- The controller write-data check (PROTO bit 2), which the sequencer's and
  the codec's bound checkers assert in simulation
- The hand-back where REFRESH or PHYUPD is written, the controller issues a
  command, an engine offers a REF or a second grant arrives between the
  job's end and the hand-back. A controller command there breaks the bus
  rules, the update controller gives no second grant while a request is
  high, and no engine issues REF. A write there can move the REF that the
  hand-back was timed against (Pathankot-PHY Slice Design Description,
  section 3.9).
- A bound on the time from a job's last step to its hand-back, for which the
  interface specification gives no figure
- MIN_INTERVAL, the verify rule, the escalation limit and the retrain
  request bound of the update controller, which its unit tests cover. The
  proof covers only when the retrain count is kept and cleared.
- Progress of a retrain or eye-scan window, whose end is the sequencer's
- The monitor window above 4 buckets of 4 bits, which its bound checker
  covers in simulation at the full 16 buckets of 16 bits
- The tracker's probe timing and lane decisions inside a gap
- Settings that change after reset. The command path and update handshake
  proofs hold CMD_DELAY, tREFI, SETTLE, RL, WL and TRACK.ENABLE from reset,
  while software may write them at any time (Pathankot-PHY Slice Interface
  Specification, section 9.9). A change is checked only by the bound checkers
  in simulation, which also assert that each setting stays within the
  register's range (``a_settings_range``).
- The progress run's prompt controller, idle lanes and absent retrain and
  eye-scan requests, which are the conditions of that claim and not the
  behaviour of another unit

The Pathankot-PHY Update Protocol, section 6, does not state the shadow after a
swap and a tracker step of one clock. The proof takes the tracker step, as the
row order implies.

5 Netlist Checks
================

5.1 Equivalence
---------------

The routed netlist of every layout unit (``make pnr-equiv``) is proved equal
to the RTL register by register, from the first clock on. A register may hold
the complement of its partner, because the ASAP7 flip-flops with an
asynchronous reset have an inverted output only. Synthesis removes register bits that keep their reset value in
every reachable state, such as the unused bits of a masked register field,
and registers that no output reads. The same bits are removed from the
reference by an independent proof before the comparison, and the two counts
of constants are logged side by side. Only a proof
passes. A difference, no answer or a run that ends at its time budget of
one hour fails.

The same check of the whole slice fails on this revision, both on the
synthesized netlist (``make equiv``) and on the routed flat layout (``make
pnr-top-equiv``). Each ends with no answer and registers left without a
partner, the rows of the codec's write queue among them, and both are listed
among the known issues. The routed flat layout is proved equal to the
synthesized netlist that it started from (``make pnr-top-net-equiv``).

5.2 Netlist simulation
----------------------

Two runs take the netlist of ``make synth`` with the platform's cell models
and the RAM model, as listed in the table below.

==============  ==================================  ===========================
Target          Stimulus                            Pass
==============  ==================================  ===========================
``pnr-reset``   Reset held for 8 clocks from        Every control output known
                unknown register values, four       in each of the 64 clocks
                states                              after reset
``pnr-gate``    ``train_accuracy`` seed 1 in the    Exit 0, as in
                C++ harness: full training, then    ``make test``
                5,000 clocks of traffic
==============  ==================================  ===========================

The bound checkers read internal signals that synthesis flattens, so the
``pnr-gate`` build leaves them out.

5.3 Layout
----------

Every unit, and the top glue (reset synchronizer, DFI input register and
termination) as ``pk_glue``, is laid out alone at the slow (WC) and fast (BC)
corners with the slice's clock and a clock tree of its own. Every port but
the clock carries separate maximum and minimum delays. A port of the slice
keeps the slice's budget. A port between units takes the arrival budget A of
its net from ``syn/budgets.tcl`` and the wire allowance W, which is 0.05 T.
A net through a gate of the top level has a larger W, 0.11 T through the
owner compares and 0.20 T through the edge select. T is the clock period
and U the setup uncertainty of 50 ps. The delays are listed in the table
below.

==================  ==========  ==========
Port                Maximum     Minimum
==================  ==========  ==========
Slice input         750 ps      30 ps
Slice output        750 ps      -20 ps
Unit input          A + W       30 ps
Unit output         T - U - A   -10 ps
==================  ==========  ==========

An output that feeds both a port of the slice and other units
(``dram_cmd_valid``, ``dram_cmd_op`` and ``seq_init_complete``) takes the
unit maximum and the slice minimum.

The asynchronous reset of the slice (``pk_rst_n``) reaches only the reset
synchronizer and is not timed. A unit passes with every net routed, no router
violation, no negative setup or hold slack at either corner, and its routed
netlist proved equal. ``make pnr-report`` collects these figures into one
table and fails on a missing report or section, or on a unit that does not
pass.

The routed netlist is proved against the RTL of the tree as it stands when
the check runs, so a layout made before an edit to other units still counts.
The report finds each unit's source files from its module hierarchy and
includes, and fails a unit whose proof read a different text of them. It
prints a digest of each unit's sources and says whether the layout was made
from the same text.

6 Coverage
==========

6.1 Method
----------

``make coverage`` builds the full slice with Verilator's line and user
coverage, runs the coverage list on it and runs the unit testbenches of the
alignment unit, the update controller and the codec (both code tables) with
the same flags. A bound module writes the counts of each run when its model
finishes. Only runs that pass add their counts, and the counts of one source
location are joined over every instance and build.

The coverage list (``dv/coverage_tests.mk``) is a subset of the top-level test
list on the full build. It was chosen from the counts of single runs on the
instrumented build with every checker bound, merged with the counts of the
unit testbenches. Runs were added cheapest first, by processor time for the
points still missing, until every unit reached its limit and every cover point
that a passing run reaches was hit. A run was then left out when the merged
counts of the other runs and the unit testbenches hit every point that it hit,
which took out ``escalation.1``, ``alarm_retrain.1``,
``rollback_read_phase.1`` and ``update_timeout.1``. The sequencer's drain
after an abandoned training step or scan and the eye scanner's settle wait are
reached only by ``cmd_in_late_step.1``, ``eye_scan_restart.1`` and
``eye_scan_abort_wait.1``, which were added to keep those two units well above
the limit. ``wrdata_rule.1`` was added for the sequencer checker's cover
points of the write-data rule, which no other run breaks. ``monitor_ends.1`` hits no point that the other runs miss, and is
kept so that the monitor's saturated bucket and a MON_CLEAR among events are
each hit by two runs rather than by ``monitor_saturate.1`` alone. Every listed
run must also be in the test list, which the target checks. No test leaves
``make test``, where every run, the soak runs at full length among them, is
made with every checker bound.

A soak run repeats the same tracking and update steps for its whole length,
so its coverage is reached early, while its pass criteria (the tracking
error over the whole drift, or a dead lane that never moves) need the full
length. Such a run can take ``+soak=N`` in the coverage list only, and then
runs its soak for N clocks (N updates for ``update_cost``). The soak tests
are ``track_drift``, ``track_drift_max``, ``train_latency``,
``update_cost``, ``update_cost_rl16`` and ``both_eyes_closed``. The scans
of ``eye_scan_abort``, ``eye_scan_denied`` and ``eye_scan_training`` that
read a whole eye map take N bursts a point instead of 15. N must be 4 or
more, because the edges of a map are checked only from 4 bursts a point,
and a smaller N fails the run. The shortened run of the coverage list is
listed in the table below. The other soak tests added no point that the
listed runs miss (``track_drift`` at 100,000 clocks, ``track_drift_max``
at 50,000, ``both_eyes_closed`` at 100,000 and the scans of
``eye_scan_training`` at 4 bursts a point were measured), so they are not
in the list.

======================  ====================  ====================
Run                     make test             make coverage
======================  ====================  ====================
``eye_scan_denied.1``   15 bursts a point     4 bursts a point
======================  ====================  ====================

A shortened eye scan is checked point by point and at its edges against the
model at its own depth, as the full scan is.

A test that builds several models in turn (the latency loops, for example)
writes the counts of each model to a file of its own, and the merge takes
every file of a passing run.

The target fails when lines or branches of the RTL are under 90%, or when a
cover point of the test plan (section 7 of the test plan) is missing from
the build or never hit. The coverage build binds every checker, so the
cover points of the other checkers are held to the same rule. The report
gives the figures per file and per unit, every cover point with its count,
and a last line of the form ``coverage: lines L%, branches B%, test plan
cover points N of M hit, T s``.

6.2 Exclusions
--------------

Two kinds of coverage points are left out, each listed with its reason in
``dv/coverage_waivers.txt``: the constant functions that build the pattern
engine's tables during elaboration, and the default arms of state machines
whose every code is named and assigned. A waiver names its file, lines and
a word of its first line, so a waiver that an RTL edit has moved stops the
report.

6.3 Results
-----------

``make coverage`` with the list above gives the figures in the table below.
Every listed run and all 47 unit runs passed. On the instrumented model
``cmd_in_late_step.1`` took 11 s, ``eye_scan_abort_wait.1`` 9 s and
``eye_scan_restart.1`` 6 s.

=======================================  ===================  ==================
Figure                                   Measured             Target
=======================================  ===================  ==================
Lines of the RTL                         98.3%                90%
Branches of the RTL                      96.3%                90%
Least unit                               92.2% (threshold     90%
                                         unit branches)
Eye scanner lines and branches           100%, 98.4%          90%
Sequencer lines and branches             100%, 95.2%          90%
Cover points of every bound checker      35 of 35             all
Cover points of the test plan            19 of 19             all
=======================================  ===================  ==================

The coverage model's fast path stays at -O1, because at -O2 two of its eight
fast files alone took more than 25 minutes of processor time to compile. In
the six-core CI run of this revision the whole target took 1,212 s of
processor time and 738 s of wall time beside other runs.

7 Mutants
=========

7.1 Method
----------

The mutant table ``dv/mutants/mutants.tsv`` holds single-line faults of the
unit files, each a test bug that the suite must catch. ``draw.sh`` draws the
lines from a committed seed, half of them control and half data, and applies
one fault operator to each (an inverted condition, a swapped operator or
constant, a bound or index off by one, or a dropped reset assignment). Line
ranges given after the count (``FILE:FIRST-LAST``) limit the draw to the
lines of one change. A row names the test that kills it, a unit testbench
test as ``unit/UNIT:TEST``, or ``proof`` when the fault is argued equivalent.

``apply.sh`` copies ``rtl/`` to ``build/mutants/ID``, writes the row's new
text over its line and runs the named test on a testbench built from the copy.
Only a failing test kills. A build error, a wall-clock time-out, a line that
no longer reads as the row's old text or a test that the known failures list
gives no verdict, and a row without a verdict fails the target. A test that
fails on the unchanged RTL kills nothing, which is why such a test cannot
stand for a row.

``prove.sh`` elaborates the original and the mutated copy from the top and
proves, for every parameter set of the module that holds the line, that the
outputs are equal in every clock after a first clock in reset. Only the
default parameters of the top are elaborated, so a proof row covers the full
build. Each side's elaboration is read once, and every parameter set is
flattened from it. The two sides of a set share every input in a miter,
and a check module holds the reset of both low in the first clock and
asserts their outputs equal in every later clock. Registers without a reset
start free on each side. A row given as ``proof:MODULE:INPUT,...`` also has
the named inputs held low while the reset is asserted and in the first clock
after it. That is sound only for an input that the slice drives from a
register reset low, which cannot rise in its first clock out of reset, and
section 7.2 names the register for each such row.

The miter has one clock, so the proof model is written as AIGER with every
register a latch of that clock, and a register on another clock or edge
leaves the row without a verdict. Asynchronous resets are rebuilt as logic
on the register outputs (``async2sync``), and a register without an initial
value, like every undefined or undriven bit, gets a free input of its own.
The model must also hold exactly one property and no constraint. ABC then proves it in two steps. Signal correspondence
(``&scorr``) first merges the signals of the two sides that induction shows
equal in every reachable state, which leaves the logic that the fault
reaches. PDR (``pdr -nc``) then proves the output unbounded on what is left,
and an output that the merge has left without registers is proved by
``dprove``. Only ABC's status UNSAT counts as equivalent. SAT counts as a
trace on which the outputs part (kept in ``cex.aiw``), and anything else, an
undecided or timed-out proof included, gives no verdict. Every run proves
again from the sources, and no result is kept between runs.

A row that survives fails the target unless ``waivers.tsv`` gives its
argument. A waived row is known to survive, so ``make mutants`` does not run
it: it prints the row with its waiver's reason and counts it as waived, not
run. ``MUTANT_WAIVED=run`` runs the waived rows too.

After an RTL edit, ``follow.py`` moves every row to the nearest line of its
file that still reads as its old text. A row leaves the table only when it
no longer builds or its line is gone.

7.2 Runs
--------

``make mutants`` runs MUTANT_JOBS rows at a time and ends with the line ``N
killed, P proved equivalent, M survived, K without verdict, W waived, not
run``. Every row that names a test runs the shortest test of the test list
that kills it, by its run time on the mutated model. The candidates for a
row were its former test and the shorter tests that reach its unit, each run
on the mutated model, and only a failing check, a checker assertion or the
harness's cycle watchdog counted as a kill. A run stopped at the wall-clock
limit did not count. Rows whose verdict is a proof stay proofs. The rows
whose test changed are listed in the table below, with the run times
measured on a loaded machine. The former test's time is that of
``train_accuracy.1`` on row m09, which it kills.

=====  ======================  ========  ===========================  ========
Row    Former test             Time      Test                         Time
=====  ======================  ========  ===========================  ========
m08    ``reg_reset.1``         2 s       ``smoke.1``                  1 s
m15    ``train_accuracy.1``    330 s     ``rollback_read_phase.1``    4 s
m20    ``cmd_in_training.1``   190 s     ``cmd_in_late_step.1``       44 s
m22    ``train_accuracy.1``    330 s     ``rollback_read_phase.1``    38 s
m30    ``aggressor_victim.1``  124 s     ``cmd_in_init_step.1``       16 s
m32    ``train_accuracy.1``    330 s     ``rollback_read_phase.1``    65 s
=====  ======================  ========  ===========================  ========

Row m20 holds the drain counter of an abandoned training step, so training
never resumes. The directed test ``cmd_in_late_step.1`` was added for it. It
issues the controller RDs of ``cmd_in_training`` in the threshold step only,
which the unchanged RTL passes, and fails when training has not completed
100,000 clocks later. On row m30 the pattern engine writes 0 to mode
register 0 in place of the aggressor seed, which the DRAM model flags in the
first training step of any test.

Rows m33 to m36 were drawn with ``draw.sh 4`` on the lines of the monitor's
wait for traffic and of the controller's clear condition, and row m06 left
the table with its line, which now reads ``count_clear``. The results of the
rows on the two changed files are listed in the table below, each from one
run of ``apply.sh`` or ``prove.sh`` on a loaded machine.

=====  ============================  ====================================  ========
Row    Fault                         Verdict                               Time
=====  ============================  ====================================  ========
m33    Wait cleared in every clock   killed by ``escalation_idle_link.1``  69 s
       outside a restart             (``a_all_clear_late``)
m34    ``ill_valid_s1`` not reset    proved equivalent with                under 100 s
                                     ``seq_init_complete`` held low
m35    Wait never ends               killed by ``escalation_idle_link.1``  75 s
                                     (``a_all_clear_late``)
m36    Wait never starts             killed by ``escalation_idle_link.1``  227 s
                                     (``a_all_clear_early``)
m18    (unchanged row)               killed by ``monitor_exact.1``         52 s
m25    (unchanged row)               killed by ``escalation.1``            57 s
m28    (unchanged row)               proved equivalent                     93 s
m31    (unchanged row)               proved equivalent                     83 s
=====  ============================  ====================================  ========

Row m34 is equivalent in the slice. ``ill_valid_s1`` only sets ``heard_q``,
which is cleared in every clock with ``seq_init_complete`` low, and the
sequencer's register that drives that input is reset low and cannot rise in
the first clock out of reset. In a module alone the outputs part when the
input is high in the first clock after reset, so the row is proved with it
held low (``proof:pk_mon_quiet:seq_init_complete``). The proof of the whole
monitor did not pass frame 18 of PDR within 3,600 s, because signal
correspondence leaves most of the window registers of the two sides apart.
The quiet count and its wait were therefore placed in a module of their own
(``pk_mon_quiet``), with the same logic, and the proof of that module ends in
under 100 s. Rows m33, m35 and m36 followed their lines into it. The same
proof of m35 finds the outputs parting, as its fault requires.

Rows m41 to m50 were drawn with ``draw.sh 10`` and the line ranges of the
pin busy, position clock, seek, gap budget, crossing centre and offset
changes. Their results are listed in the table below, each from one run of
``apply.sh`` or ``prove.sh`` on a loaded machine. The 16 earlier rows on the
changed files that are not waived (m02, m09, m12, m14, m17, m22, m23, m24,
m27, m28, m29, m31, m32, m37, m38 and m39) were run again against their
named test or proof, and each was killed or proved again.

=====  ==============================  ====================================  ========
Row    Fault                           Verdict                               Time
=====  ==============================  ====================================  ========
m41    ``pair_prev`` not reset         proved equivalent                     55 s
m42    ``next_base_q`` not reset       proved equivalent                     314 s
m43    Longest crossing run never      killed by ``unit/tim:centre``         5 s
       kept
m44    Read sweep start loaded in the  killed by ``rollback_read_phase.1``   98 s
       other steps only                (lanes fail training)
m45    ``prev_err`` not reset          killed by ``unit/tim:centre``         5 s
                                       (sweep from reset without a clear)
m46    Write CRC position hold one     killed by ``unit/aln:pin_busy``       57 s
       frame early                     (exact pin busy check)
m47    A shorter crossing run leaves   killed by ``unit/tim:centre``         5 s
       the kept run open
m48    A retrain starts a seek on      killed by ``escalation.1``            52 s
       every parameter                 (``a_relearn_seek``)
m49    ``pair_prev`` cleared to ones   proved equivalent                     57 s
m50    Crossing run restarts one       killed by ``unit/tim:centre``         5 s
       point late
=====  ==============================  ====================================  ========

The pair registers of m41 and m49 and the seek base of m42 are read only
after a load in the clock that also raises the strobe that reads them, so
their reset and clear values are never used. The count before a sweep
(m45) is used only when a point ends without the lane clear before it,
which ``pk_tim`` never does. The timing lane bench checks that a lane fresh
from reset stands as after a clear, with a sweep fed after a reset and no
clear, which kills the row.

Rows m43, m47 and m50 change which crossing run is kept or where it starts.
They survive ``train_accuracy.1``, and ``train_noise.24`` at 2.8 LSB passes
on their models, because the middle of the error-free run, which m43 always
falls back to, stays within the accuracy target on these channels. The
timing lane testbench (``dv/unit/tim``) was added for them. It drives 600
sweeps of point counts into ``pk_tim_lane`` and compares the runs, the
trained phase and the edges with a model written from the design
description and from the EDGE registers of the interface specification.
Row m48 survives ``escalation.1``, which retrains, because a stale seek
distance moves the probes only of a lane at its range end, so
``a_relearn_seek`` was added to the tracker lane checker for it.

Rows m51 to m54 were not drawn. They were written on the two lines that
raise PROTO bit 2, the sequencer's write-data event and the codec's flush of
stale write CRCs, one row for each write-data assertion of section 4.5.
Each row was run with ``apply.sh`` on a loaded machine and stopped on the
assertion given in the table below, the only one to fire. The same mutated
copies were also built without assertions and run once more, to show what
the test's own checks find.

=====  ===============================  ============================  ====  ======================
Row    Fault                            Verdict (``wrdata_rule.1``)   Time  Without assertions
=====  ===============================  ============================  ====  ======================
m51    Write data without a WR not      killed (``a_wrdata_rule``)    40 s  passes
       flagged by the sequencer
m52    Every clock with write data or   killed (``a_flag_wrdata``)    37 s  fails, PROTO bit 2
       a WR due flagged                                                     after clean writes
m53    Stale write CRCs never flushed   killed (``a_wq_discard``)     38 s  fails, CRC_WR counts
m54    Write CRC queue flushed          killed (``a_wq_err_cause``)   34 s  fails, CRC_WR counts
       whenever the EDC lanes have not                                      and PROTO bit 2
       been idle for 4 clocks
=====  ===============================  ============================  ====  ======================

Row m51 passes every check of ``wrdata_rule`` without assertions, because
the codec's flush still sets PROTO bit 2 and the stray write CRC is still
dropped.

Rows m55 to m62 were drawn with ``draw.sh 8`` on the changed statements of
the tracker's floor and zero-sum rules in ``pk_dft_lane`` and
``pk_dft_point``. Rows m63 and m64 were written by hand on the rail gate of
the one-sided vote and on the no-error term of the quiet pair, which the
draw did not reach. Like every row, each is a deliberate test bug applied to
a copy of the RTL. Rows m57 and m58 only change a reset value that is never
read. ``near_lo_s3`` is read only with ``ok_s3``, which is reset low, and
``floor_s4`` is read only when ``set_plus`` loads the rail and floor flops.
``set_plus`` is decoded from state 7 of the gap state register
``state_q``, which is reset to 0, so m58 is proved with ``set_plus`` held
low. The results are listed in the table below, each from one run of
``apply.sh`` or ``prove.sh`` beside two other rows.

=====  ==============================  =========================================  ========
Row    Fault                           Verdict                                    Time
=====  ==============================  =========================================  ========
m55    Upper side taken as shut        killed by ``track_flags_reset.1``          45 s
       exactly when it is open         (``a_probe_dac``)
m56    Limit bit set in every clock    killed by ``track_flags_reset.1``          40 s
       without a limit decision        (every lane's limit flag)
m57    ``near_lo_s3`` not reset        proved equivalent                          47 s
m58    ``floor_s4`` reset high         proved equivalent with ``set_plus`` held   252 s
                                       low
m59    A one-sided sum counted as      killed by ``track_wrap.1``                 96 s
       error-free when only its plus   (``a_zero_below``)
       half has errors, not when it
       has none
m60    A vote away from the lower end  killed by ``track_range_end.1``            47 s
       needs a reference or a smaller  (``a_lo_first_side``)
       sum, not both
m61    Floor flag set on every probed  killed by ``track_flags_reset.1``          35 s
       setting                         (limit flag of the clamped lane)
m62    Limit bit never set             killed by ``track_flags_reset.1``          43 s
                                       (limit flag missing)
m63    Rail gate ignores the floor     killed by ``track_floor_restored.1``       39 s
                                       (``a_floor_top``)
m64    A quiet pair of no errors       killed by ``track_end_phase.1``            41 s
       loads a reference               (``a_ref_nonzero``)
=====  ==============================  =========================================  ========

A mutated model is compiled at -O0, because the build of a row costs more
than the short tests that now kill most rows. Before the rows start, the
unchanged RTL is built once with the rows' flags (``apply.sh --base``), and
the rows that build the slice wait for it on a lock while the first proofs
run. The generated model is compiled one file per object, not in
concatenated groups, and every object goes through a compiler cache in
``build/mutants/ccache``, which keys on the preprocessed source and the
flags. The cache sits inside ``build/``, so a clean clone with an empty home
folder fills it in the same run. A one-line fault can still change most of
the generated files, so a row may compile most objects again (40 of 60 on
row m30, after row m20 had filled the cache).

Once a row has its verdict, ``run.sh`` deletes the row's copy of the RTL,
its built model and its proof netlists, and keeps its logs of up to 1 MB.
One built model takes about 240 MB, so the rows alone would otherwise leave
about 12 GB in ``build/mutants``.

The original side of the proofs is elaborated once, by the first proof row,
while the others wait on a lock. The rows named in MUTANT_FIRST start first,
because their proofs or runs are the longest. The scripts' environment
variables are listed in the table below.

======================  ==========================  ================================
Variable                Default                     Use
======================  ==========================  ================================
MUTANT_JOBS             4                           Rows run at the same time
                                                    (CI sets it from the cores)
MUTANT_FIRST            m19 m14 m42 m28 m30         Rows started ahead of the table
                        m27 m02 m20 m22 m12 m31     order
MUTANT_TIMEOUT          1800                        Seconds before a row's run is
                                                    stopped without a verdict
MUTANT_PROOF_TIMEOUT    3600                        Seconds before the proof of
                                                    one parameter set is stopped
                                                    without a verdict
MUTANT_WAIVED           skip                        ``run`` also runs the waived
                                                    rows
MUTANT_CFLAGS           -O0 -std=c++17              Flags of the mutated model
MUTANT_BUILD_JOBS       2                           Compile jobs of one row (CI
                                                    sets it from the cores)
MUTANT_KEEP             0                           ``1`` keeps every file of a
                                                    row after its verdict
======================  ==========================  ================================

8 Continuous Integration
========================

8.1 Lanes
---------

CI runs ``.ci/run`` in a fresh clone of the repository. The script installs
the packages that the testbench build and the protocol models need, checks
that the preinstalled tools are on the path, and then runs the seven targets
of the test command in lanes at once. Every target runs even after another has failed, and writes
its log to ``build/ci``. The lanes and every job count follow the number of
cores that ``nproc`` reports, which also follows a CPU affinity mask
(``taskset``), as listed in the table below.

==================  ====================================  ====================================
Cores               4 or more                             2 or 3
==================  ====================================  ====================================
Lanes               lint, elab, formal, model /           coverage, lint, elab, formal,
                    coverage / test / mutants             model / test, mutants
Coverage jobs       all cores                             all cores
Test jobs           all cores                             all cores
Mutant rows         half the cores                        all cores
Formal, elab and    half the cores                        one
model jobs
Priority            coverage, lint, elab, formal and      the first lane at nice 0, test at
                    model at nice 0, mutants at nice 2,   nice 5 and mutants at nice 2
                    test at nice 5
==================  ====================================  ====================================

Coverage has the longest chain of work, an instrumented build followed by runs
several times slower than those of the plain model, so it runs at the normal
priority and the other lanes take the cores that it leaves idle. With four
lanes, the mutant lane runs at nice 2, because its first rows are long chains
of a single process (a proof or a long run) that must not wait for the short
test runs. With two or three cores, four lanes would keep several compilers
and models resident on each core, so two lanes share the machine. Each is
started with every core as its job count, so that either takes the whole
machine once the other has ended. Within the test and coverage lanes the
runs of DV_LONG and COV_LONG start first, and within the mutant lane the rows
of MUTANT_FIRST do.

The run must end within 75 minutes on two cores (``taskset -c 0,1 bash
.ci/run``), and aims at 30 minutes on eight. The processor time of each
target in the CI runs of this revision is listed in the table below. The run
on six cores (``taskset -c 2-7``) ended in 1,768 s and the run on two cores
(``taskset -c 0,1``) in 4,018 s. The two ran at the same time, beside an
equivalence run, from clean clones with an empty HOME, and every target
passed. Processor time rises with the load on the rest of the machine, and
no run on an idle machine was made.

==========================  ==================  ==================
Target                      Six cores           Two cores
==========================  ==================  ==================
``make lint``               50 s                71 s
``make elab``               2 s                 4 s
``make test``               2,119 s             2,003 s
``make coverage``           1,332 s             1,335 s
``make mutants``            4,704 s             4,243 s
``make formal``             69 s                77 s
``make model``              208 s               213 s
All targets                 8,484 s             7,946 s
==========================  ==================  ==================

Before the lanes start and after they end, the run prints the free space of
its disk and the size of the build folder. Sampled every 15 s, the build
folder held at most 3.0 GB in the six-core run and 2.9 GB in the two-core
run, and 2.5 GB at the end. The mutant rows delete their built models once
they have a verdict (section 7), without which the folder grew to about
14 GB.

The proof of row m14 took about 2,000 s of processor time in an earlier CI
run, and 223 s with signal
correspondence before PDR (``dv/mutants/prove.sh m14``, at a load of about
20). The proof rows are listed in the table below, each measured by
``dv/mutants/prove.sh`` at a load of 15 to 23.

=====  ======================  ==================  ==================
Row    Verdict                 Parameter sets      Processor time
=====  ======================  ==================  ==================
m14    equivalent              2                   223 s
m19    equivalent              35                  260 s
m28    equivalent              1                   67 s
m31    equivalent              1                   71 s
=====  ======================  ==================  ==================

The summary gives each target's verdict, its wall time and its processor time,
which is the user and system time of every process that the target waited for.
The sum of the processor times, divided by the number of cores, is the
shortest wall time that the lanes can reach together. The top-level tests'
line ``N passed, M failed`` comes last.
