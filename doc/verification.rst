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
alignment unit and the update controller. The update protocol is model-checked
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

The test ``models`` runs the code, channel and DRAM models against cases
worked from the interface specification, without the RTL. Its groups are
listed in the table below.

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
======================  =====================================================

3 Harness
=========

3.1 Clock loop
--------------

The harness holds the Verilated ``pk_slice`` with the bound port checker,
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
lanes and the CRC failures of their byte groups.

3.6 Builds and runs
-------------------

One testbench binary is built per code table, with assertions on and random
initial values, and takes a test name and a seed (``Vtb +test=traffic
+seed=3``). The second code table is built with its include folder ahead of
the RTL's, and the code model reads the same file. ``make test`` builds both
binaries and the model self-test once, runs every entry of the test list in
parallel, prints one line per run and ends with the line ``N passed, M
failed``. The make variables are listed in the table below.

============  ===========  ===================================================
Variable      Default      Use
============  ===========  ===================================================
DV_SIM        verilator    ``simulator`` builds the same harness with the
                           simulator's Verilator-compatible mode
DV_TESTS      full list    Runs as ``name.seed``
DV_TIMEOUT    600          Seconds before a run is stopped and counted failed
DV_JOBS       cores        Parallel builds and runs
DV_BUILD      build/dv     Objects, logs and status files
DV_TRACE      0            1 adds waveform dumping, and a run given
                           ``+trace=FILE`` writes every signal to FILE
============  ===========  ===================================================
