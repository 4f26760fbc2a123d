dgn design
==========

Samples enter in the fe_clk domain and cross into the core through an
asynchronous FIFO. The sample front pops one sample per frame of ten core
clocks and broadcasts it on the frame bus to the two tracking lanes and
the acquisition engine. Each lane correlates eight channels. At every code
epoch a lane hands a dump to the channel sequencer, which forms the
coherent sums, runs the channel states and issues loop jobs. The loop
processor writes new rates back into the lanes as pending rates. Every
record the host sees leaves through the output FIFO in the host port.

::

   fe_clk                core_clk (409.2 MHz)
  +-----------+   +-----------------------------------------------------+
  | input reg |   | sample  |--> lane 0 (ch 0-7)  --+--dumps--> channel  |
  | tic sync  |-->| front   |--> lane 1 (ch 8-15) --+           sequencer|
  | fifo write|   |         |--> acquisition engine   jobs |  ^ results  |
  +-----------+   |         |          ^ rates            v  |           |
                  |         |          +------------ loop processor      |
                  | host port: apb, configuration bus, measurement latch, |
                  |            record arbiter, output fifo, interrupt     |
                  +-----------------------------------------------------+

Units
-----

==================  ====================  ==================================================
Unit                Module                Contents
==================  ====================  ==================================================
Sample front        dgn_sample_front      sample FIFO, reset hold, TIC tag, frame timing,
                                          global counters, blanker, histogram
Code generator      dgn_code_gen          LFSR next-state and chip logic, secondary chips
Tracking lane       dgn_lane              context register file, ten-clock pipeline, NCOs,
                                          correlators, dump bank, TIC fields, command port
Channel sequencer   dgn_chan_seq          channel states, staging registers, coherent sums,
                                          loop jobs, correlation and status records
Loop processor      dgn_loop_proc         CORDIC, multiplier, discriminators, filters, rates
Host port           dgn_host_port         APB slave, global registers, configuration bus,
                                          measurement latch, record arbiter, output FIFO,
                                          interrupt
Wrappers            dgn_ram_1p,           memories (over 4,096 bits in ASAP7 macros,
                    dgn_ram_1r1w,         smaller in flops) and synchronizers
                    dgn_sync,
                    dgn_reset_sync
==================  ====================  ==================================================

Shared widths, field positions and codes are in rtl/dgn_defs.vh.

Internal interfaces
-------------------

All interfaces below are in the core_clk domain. A valid/ready pair
transfers on a cycle where both are high, and a source holds its payload
stable while valid is high and ready is low.

Configuration bus
~~~~~~~~~~~~~~~~~

The host port decodes the APB address and raises one unit's valid with
write, address (the full 12-bit APB address) and write data. It holds them
until the unit pulses ack for one cycle, with error and read data valid in
that cycle. A unit must answer within 48 clocks whether or not frames are
running. The sequencer owns channel offsets 0x00 to 0x3F, the loop
processor offsets 0x40 to 0x7F, the sample front the 0x100 window and the
engine the 0x200 window. The host port itself answers the global window
and unmapped addresses.

Frame bus
~~~~~~~~~

m_frame_valid is high for one clock at the start of each frame, never
closer than ten clocks to the previous one. Sample, TIC tag, position and
period are valid in that clock and held until the next frame. Position and
period are those of the sample carried.

Word streams
~~~~~~~~~~~~

The lane control operation, the loop job and the reacquisition request
move as word streams of 32-bit words with valid, ready and last. The
first word is a header, last marks the final word, and the length
follows from the header's type. The receiver keeps ready registered. A
sender raises valid with the header only in a clock where ready is high,
and from then on presents one word a clock until last. A receiver that
raises ready promises room for the longest payload of that stream, so
it takes the header and may hold ready low after it only while its own
memory port is taken by a host access, at most two clocks in a row. It
never lowers ready because of its own work in progress. A sender that
finds ready low does not wait for it: it keeps the work pending and
tries again later. A receiver acts on an operation only when its last
word has been taken, so nothing downstream ever sees half of one.

Lane control port
~~~~~~~~~~~~~~~~~

The sequencer drives one stream (m_ctl_data, m_ctl_last) to all lanes
with a valid and a ready per lane. The header holds the operation, the
channel's slot in the lane, the generation, the half-period dump flag,
the secondary mask, SPACING and the period (DGN_CTL_* in
rtl/dgn_defs.vh). SPACING and the period share bits [17:16]. The period
is sent only in RATE and SECONDARY headers, SPACING in the others, and a
lane reads each only from those operations.

==========  =====  ==================================================
Operation   Words  Words after the header
==========  =====  ==================================================
ARM         8      carrier rate, code rate, code phase, data states,
                   pilot states, secondary indices, arm time
STOP        1
RATE        3      carrier rate, code rate
HALF_DUMP   1
SECONDARY   2      secondary indices
SPACING     1
==========  =====  ==================================================

ARM makes the lane clear the channel's enable, wait at least ten clocks
so that any pipeline write-back of the row has landed, then write the
start values of the interface specification with the new generation,
SPACING and the arm time. If the arm time has passed, the lane emits a
MISSED event and leaves the channel stopped, otherwise a START event when
the channel processes its first sample. Ready rises a clock after the ARM
write, or after a missed arm once the MISSED event is at the event port,
so the sequencer takes that event before it can carry out the channel's
next command. STOP clears enable, writes the
new generation and cancels a pending dump. RATE writes the pending rates
when the generation matches and is otherwise dropped, and both rates
take effect at the same epoch. HALF_DUMP sets or clears the half-period
dump of a running channel and writes the operation's generation, which a
fallback or mode change uses to renew a running channel's generation
(indices recorded by SECONDARY and not yet taken are then discarded). ARM
sets the half-period dump of a channel that starts in pull-in. SECONDARY
records data or pilot indices (selected by the secondary mask) that the
channel takes at its next epoch instead of the usual advance. It is
checked against the generation like RATE, and when the channel's latest
epoch is not the header's period the index is taken one period further
on and a LATE event is emitted. SPACING writes a running channel's
early-late spacing when the generation matches, taking effect from the
next sample. Operation codes 6 and 7 are dropped. The LFSR state words
hold the first LFSR in bits [12:0] and the second in [25:13], and the
secondary word the data index in [4:0] and the pilot index in [9:5].

Loop rate port
~~~~~~~~~~~~~~

The loop processor raises the rate valid of the lane that holds the
channel (the channel's upper bit). A write with a stale generation is dropped. s_rate_period is the
period of the epoch that ended the job's interval. When the channel's
latest epoch is not that one, the write is still applied and the lane
emits a LATE event and pulses late_event.

Dumps and events
~~~~~~~~~~~~~~~~

A lane presents one dump at a time. The twelve sums are packed in the
order of DGN_SUM_* in rtl/dgn_defs.vh, 22 bits each. An epoch that finds
the channel's previous dump still pending loses the new dump and pulses
overrun_event. A dump's chip bits are the secondary code bits (1 stands
for -1). Events (START, MISSED, LATE) carry the channel and
generation.

TIC readout
~~~~~~~~~~~

After a frame with the TIC tag, each lane presents all its channels in
order on the tic port, each with an active flag and the TIC fields, and
marks the last one. Every field of an inactive channel's item is zero. The host port turns the active ones into observables
records in channel order and keeps tic_block high from the TIC frame until
the last record is written or dropped. The sample front removes a TIC tag
that arrives while tic_block is high and pulses tic_overrun_event.

Loop jobs and results
~~~~~~~~~~~~~~~~~~~~~

Loop jobs move as a word stream (s_job_data, s_job_last). The header
holds the type, channel, generation, flags from CONFIG and the period of
the interval's last epoch (DGN_JOB_HDR_* in rtl/dgn_defs.vh).

=======  =====  ===================================================
Type     Words  Words after the header
=======  =====  ===================================================
TRACK    13     the twelve coherent sums, DGN_SUM_* order
COSTAS   13     as TRACK
COAST    13     twelve zero sums
FLL      17     the twelve full-period sums, then the first-half
                prompts PI, PQ, DI, DQ (DGN_HALF_* order)
INIT     3      start carrier rate, start code rate
STOP     1
RESUME   1
=======  =====  ===================================================

INIT jobs reset the channel's loop state and set its generation. STOP
jobs set the generation only. RESUME follows a fallback or mode change:
it sets the generation and clears the CUSUM, lock and C/N0 sums but
keeps the integrators. FLL, COSTAS and COAST jobs end like TRACK jobs, and
INIT, STOP and RESUME write nothing. TRACK, FLL, COSTAS and COAST jobs
are the TRACK-class jobs. The full-period sums of an FLL job are
first half plus second half. A TRACK-class job whose generation differs
from the channel's GENERATION row when it starts ends at once with no
outputs. The job also compares its generation with the sequencer's
generation of its channel (channel_generation) until its commit step near
the end, and when they differ it writes no state row and gives no rate
write or result. The new integrators and the lock row are written only
after the commit step, so a job whose channel moves to a newer generation
while it waits or runs leaves the state as it found it, apart from the
CUSUM and moment rows that the following RESUME or INIT clears.

A job and a command of its channel never meet across the commit step.
From the clock a TRACK-class job stands at its commit step until it
ends, the loop processor names the job's channel on commit_valid and
commit_channel, unless the job has already seen its channel move. The
sequencer takes no command of that channel meanwhile, nor a rate write
of the channel queued behind that command, though it still takes
results, dumps, lane events and other channels' work. The commit step in
turn waits while the sequencer holds a command of the job's channel
(command_held and command_channel). It reads them through a flop that
only a clock already spent at the step can set, so it takes at least two
clocks and still sees a command taken in the clock before it began. A
command taken before the job reached its commit step is therefore
carried out first, and when it moves the generation the job is dropped
whole. Its window is then closed, so a second command of the channel can
be taken while it still stands at the commit step, which it passes
without effect. A command that comes later follows the job's result. The
sequencer moves a generation only in a command or in the fallback of a
loop result, so after the commit only the fallback of the job's own
result can move the channel. All four signals are decoded from flops.

The loop processor writes each job into its own memory as the words arrive and
runs a channel's jobs in arrival order. Each TRACK-class job ends with one rate write and then one
result carrying the new rates, the job's period, the lock state, whether
the job changed it, and the latest C/N0. A job reads both active aiding
values as one pair, so an AIDING_COMMIT is seen whole or not at all.
The loop processor picks the lane of a rate write itself, with a valid
and a ready per lane.

Reacquisition requests
~~~~~~~~~~~~~~~~~~~~~~

The sequencer's request to the engine is a word stream of five words
(m_reacq_data, m_reacq_last). The header holds the channel, the
generation, the pilot index and the period of the reference epoch
(DGN_REACQ_HDR_* in rtl/dgn_defs.vh). It is followed by the latest
carrier rate, the reference epoch's sample position in bits [15:0], and
the data and pilot LFSR states as in the lane control port. The engine
raises ready when its channel request slot is free, and drops a request
whose generation is no longer the channel's.

Records
~~~~~~~

A source streams a whole record, header first, with last on the final
word, and leaves the sequence field zero. The arbiter fills it in. The
granted source holds its header until the arbiter takes it, so the
arbiter reads the length straight from the source, compares it with the
output FIFO's free space, then either writes every word or drops every
word, each word reaching the FIFO one clock after the arbiter takes it.
Sources are served in rotation, beginning after the source granted last,
in the order given by the interface specification.

Tracking lane
-------------

Each lane keeps its eight channels in two register files beside a few
flags per channel. The context rows hold the running state (NCOs, code
generator states, running sums, secondary indices, symbol count), the
active and pending rates, the start values written by ARM, the recorded
secondary indices and the TIC fields. The dump banks sit in a memory of
their own whose read port belongs to the dump reader, so a dump is
presented straight from the read data and stays there until it is taken.
Enable, start, generation, the period of the latest epoch, dump pending,
TIC active and the secondary take flags stay in flops, because the
generation and late checks must be atomic and memories have no reset.

=============  ===========  ======  =========================  ============================
Memory         Rows, bits   Macros  Read port                  Write port
=============  ===========  ======  =========================  ============================
context rows   8 x 825      18      pipeline, TIC walker       pipeline write-back, command
                                    in spare slots             port
dump banks     8 x 313      7       dump reader                pipeline at an epoch or half
                                                               period
=============  ===========  ======  =========================  ============================

Every address, enable and mask input of both memories comes from a
register through at most one gate, and so does the pipeline's write data.
A data bit that both the pipeline and ARM write passes one multiplexer
whose select is one of 16 copies of a register, and every other bit has a
single writer. The command port's data comes from the control words it has
taken, or from the loop rate port's payload, which is held until the write
is answered. Requests are therefore decided one clock before they reach a
memory. To keep the phase carry out
of a 32-bit increment, a row holds the carrier cycle count one sample
behind together with that sample's step (0, +1 or -1).

ASAP7 flops have only an inverted output. The pipeline therefore registers
its sums and carrier cycles inverted, and the row holds the TIC chip,
fraction and phase inverted, so that these registers drive the memories
without an inverter on each bit. The TIC walker keeps the same three fields
inverted and inverts them again at its port.

Slot timing
~~~~~~~~~~~

Slots 0 to 7 of a frame read channels 0 to 7 and slots 8 and 9 are spare
read slots. Clocks are counted from the frame strobe.

==============================================  =========
Step for channel k                              Clock
==============================================  =========
read request registered                         k
context read (slot k)                           k+1
row data in the pipeline, dump or overrun       k+2
write-back of the row, and of the dump bank     k+3
==============================================  =========

The pipeline adds the correlator terms, steps both NCOs and advances the
indices in the clock after the read, and its stage-two registers are the
write-back data. At an epoch the secondary indices and the data symbol
count take their advanced values, which stage two picks from two
registers each, because the epoch comes late from the code NCO's carry.
A write-back lands long before the channel's slot in the next frame, so
the pipeline needs no forwarding. The pipeline writes rows
in clocks 3 to 10. A command port write is accepted one clock before it
lands, in one of the two other clocks and only on a row that the read port
does not address in that clock. One of the two always qualifies.
s_rate_ready is high in the landing clock, while the payload is still held. When no frame has started for ten clocks and the pipeline
has drained, every clock is a spare slot, so configuration and readout
complete while the front end is silent or in reset.

Rows 1 to 7 take a command before their read, but row 0 can only take one
in clock 2, between its read in clock 1 and its write-back in clock 3. The
pipeline has then read the old pending rates and recorded indices. The
latest epoch and the take flags move at the read, not at the write-back,
so a RATE or SECONDARY landing there is judged against the epoch in flight.
One that names the previous epoch takes the late path, with a LATE event
and the rate or index taken at the following epoch. STOP and ARM never
land between a read and its write-back, because they clear enable first
and finish only after the drain, by which time any dump of the row is
pending and can be cancelled. The late check of a loop rate and that of a
SECONDARY read the latest epoch of the row being written in the landing
clock, so one read of the latest epochs serves both ports.

Control words
~~~~~~~~~~~~~

The command port takes control words into registers of its own, one per
word position (header, carrier rate, code rate, code phase, data states,
pilot states, secondary indices, arm time). The indices word of SECONDARY
goes to the register of the ARM indices word. The operation is held from
the clock after its last word until it is answered, and only then does the
lane clear an enable, write a row or check a generation, so a RATE whose
words straddle the channel's epoch read is applied whole at one epoch.
The row cannot take the words as they arrive, because the pipeline holds
the write port in eight clocks of every ten while the stream delivers a
word every clock.

s_ctl_ready is high while no operation is held, through every word of one
being received, and in the clock that answers a held operation, so a
sender can start the next header there. An operation is answered in the
clock of its row write (ARM, RATE, HALF_DUMP, SECONDARY, SPACING), at the
end of the drain (STOP) or one clock after it was found stale or unknown.
The lane reads the header's SPACING field only for ARM and SPACING and
its period only for RATE and SECONDARY, because the two fields share bits
16 and 17 of the header.

SPACING writes only the spacing field of the row, so the pipeline uses the
new spacing from the first sample it reads after the landing clock.

Field ownership
~~~~~~~~~~~~~~~

Every field is written by one agent, and the bit mask of a write covers
only the fields that agent changes.

==================  ==========================================================
Agent               Fields
==================  ==========================================================
pipeline            running state, active rates at an epoch, TIC fields on a
                    TIC frame, the dump bank
command port        pending rates, half-period dump, spacing, recorded indices,
                    and the start values of ARM
==================  ==========================================================

ARM writes the running state and rates only after the drain, while the
channel is disabled, so it never meets a write-back of the same row. After a
dump the running sums restart through a one-bit restart field, which the
pipeline reads as zero sums, so the sum registers feed both memories
without a multiplexer.

The dump-pending flag is set by the pipeline in the write-back clock and
cleared by the dump reader when it issues the bank read. The pipeline
chooses between a dump and an overrun in clock k+2 from that flag, and the
reader never reads the bank of the channel that is in clock k+2, because
that bank can be written in the next clock. A bank read issued between a
channel's context read and its write-back has cleared the flag before the
choice, so the new dump is written without an overrun and the old one is
sent once.

After the last write-back of a TIC frame the TIC walker reads each active
channel's TIC fields in spare slots and presents them from its output
register.

Lane area
~~~~~~~~~

The dump reader has no output buffer, the write-data multiplexer covers
only the bits that ARM and the pipeline share, the adders sit ahead of the
stage-two registers, and the context memory has no output multiplexer.
make synth on the whole block and the lane's own layout measured:

======================================  ======================
Figure, per lane                        Lane 0 / 1
======================================  ======================
standard cells (budget 5,500)           5,777 / 5,693
macros (fakeregfile_32x46)              25 (18 + 7)
worst lane path before buffering        above -136 ps
layout setup slack, slow corner         450 ps
======================================  ======================

The worst lane path is not among the 1,000 worst endpoints of that run,
which end at -136 ps. The layout is that of the lane alone (make pnr),
routed with no DRC violation and passing the equivalence check. Synthesized alone with the unit constraints
(syn/unit.sdc), the lane takes 5,992 cells and its worst path has 68 ps
of slack before buffering.

The lane misses its budget by two groups of held registers. The control
word registers (210 flops) hold what the sender used to hold on the wide
port. The latest epochs (128 flops) must stay in flops because a RATE or
SECONDARY is judged against them in its landing clock, and the context
rows have only 3 spare bits. Each held bit costs a flop, an inverter and a
load multiplexer, so the two groups take about 1,000 cells.

Sample front
------------

The sample front registers each sample in the fe_clk domain, tags it with
a pending TIC and writes it into an eight-entry asynchronous FIFO. The core
side pops one entry per frame of ten clocks into the blanker's look-ahead
line, and the sample leaving the line is zeroed or passed, counted into
the histogram and put on the frame bus with its position and period.

Resets of the crossing
~~~~~~~~~~~~~~~~~~~~~~

A front-end reset is answered by a flush. The core sees the raw front-end
reset within three core clocks and stops reading, raises its request, and
clears its read pointer once the front end has acknowledged with its write
pointer cleared. Reads resume after the front end drops its acknowledge
and the reset is no longer seen.

A core reset alone starts no flush, because a handshake costs about five
fe_clk edges after the reset ends and the interface allows three. The
front end sees the raw core reset through a reset synchronizer and one
more flop, so a write is still possible on the first fe_clk edge after the
pin falls, and writes resume on the fourth edge after it rises. The read
side also takes the core reset through a flop of its own. Neither side
lets an asynchronous clear reach a pointer or its enable, because a clear
that falls in the setup window of the pointer's edge could update the
binary copy and not the Gray one. The core's synchronizers and flush state
run on through its reset. At the end of the reset the core takes the write
pointer it sees and steps its read pointer up to it, one entry a clock,
before reads open, so what was written before the reset is skipped and the
front end only ever sees the read pointer count. A sample written as the
reset falls is skipped with the rest if the pin stays low for two fe_clk
cycles, which the interface requires. The flush starts again in a core
reset only when the front-end reset is seen too, as at power-up.

Histogram memory
~~~~~~~~~~~~~~~~

The counts live in one two-port memory (dgn_ram_1r1w with MACROS set) of
32-bit words addressed as {bank, component, bin}. Two banks of nine I and
nine Q bins are used. One bank counts the running window and the other
holds the last complete one, and the two exchange roles at a window end.
The 64 addresses map to two 32x46 register file tiles, one per bank.

Each counted sample makes one read-modify-write for I and one for Q:

=====  ==================================  ===============================
Clock  Read port                           Write port
=====  ==================================  ===============================
0      I bin of the live bank
1      Q bin of the live bank              I count plus one
2      free                                Q count plus one, banks swap at
                                           a window end
=====  ==================================  ===============================

A word holds a count only when its valid bit (one per word, in flops) is
set, and an invalid word reads as zero. A window end clears the valid bits
of the bank that becomes live, and a HIST_WINDOW write clears those of the
live bank, so no clearing pass over the memory is needed. The valid bit
of a word is registered in the clock its read is issued, so the valid
multiplexer stays out of the incrementer's path, and a write in clock 1
or 2 sets the bit.

A bin hit by two consecutive samples is safe by ordering alone. Frames are
at least ten clocks apart and a sample's last write lands in clock 2, so
the next read of that word always sees the new count and no forwarding
path is built. The checker asserts that a frame never meets an unfinished
read-modify-write.

A host read of HIST_I or HIST_Q takes the read port in a clock where no
sample uses it, reads the bank that is not live, and answers the
configuration bus in the next clock. It waits while a read-modify-write is
in flight (at most three clocks), so a read that meets the last sample of
a window returns that window.

In the whole-block synthesis the sample front takes 2,061 cells and two
32x46 register files (165 um2), against a budget of 2,500 cells.

Host port
---------

The host port contains the APB slave with the global registers, the
configuration bus master, the measurement latch, the record arbiter, the
output FIFO and the interrupt logic.

APB decode
~~~~~~~~~~

The address is decoded in the setup cycle, and the answer (PREADY,
PSLVERR and PRDATA) is registered there, so a global access completes in
two cycles as specified. A global write is not applied in the setup cycle.
Its decoded register select and the write data are registered, and the
write lands in the access cycle, at the same edge as the completion, so
no path runs from the APB inputs through the write decode into the
counters and status bits (SAMPLE_DROPS, RECORD_DROPS, DUMP_LOSSES and
IRQ_STATUS). A read that follows the write sees the new value, because
its setup cycle comes after that edge. No wait state is added.

The configuration bus registers (write, address and write data) load the
APB bus on every clock and are not held from the setup cycle. APB keeps
PWRITE, PADDR and PWDATA stable until the transfer completes, and a unit's
valid falls at the edge that registers PREADY, so the unit sees the same
request throughout. PRDATA and the record arbiter's output word are
registered inverted, because their loads (the APB port and the FIFO
memories) want the true value and the ASAP7 flop offers only the inverted
output.

SAMPLE_POS and PERIOD_COUNT are read from the frame bus, which holds the
latest frame's position and period until the next frame. PRDATA is zero
outside the access cycle that completes a read.

Measurement latch
~~~~~~~~~~~~~~~~~

A frame with the TIC tag starts a readout when none is in progress. The
latch keeps the frame's position and the low half of its period, then
reads the items of lane 0 and lane 1 in turn, each lane up to the item
marked last. An active item is streamed to the record arbiter as an
observables record, word by word from the fields that the lane holds, and
the lane's item is taken with the final word. An inactive item is taken in
the clock after it is presented and gives no record.

s_tic_ready is formed from flops alone (the readout state, the word count
and the arbiter's grant), because the unit constraints leave no time for a
path from a unit input to a unit output. The active flag is therefore
registered before an inactive item is taken, which adds one clock for
every inactive channel of a TIC. tic_block stays high through the clock
that writes the last observables word to the output FIFO, and TIC_LATCHED
is set at the end of that clock.

Output FIFO memory
~~~~~~~~~~~~~~~~~~

The output FIFO keeps its 1,024 words in four one-port banks
(dgn_ram_1p, one 256x32 macro each), with word n in bank n mod 4 at row
n/4. A two-entry prefetch buffer holds the head, and a write skips the
memory while the memory holds nothing older and the buffer has room.

A write always takes its bank. A prefetch read is issued only when the
bank of the read pointer is not written in that clock. Because the arbiter
writes consecutive words into consecutive banks, one bank is busy at most
one clock in four, so the prefetch keeps up with APB reads, which are at
least two clocks apart. The memory is empty when its pointers, which carry
a wrap bit, are equal, and the free space is the capacity minus the level.

In the whole-block synthesis the host port takes 2,920 cells and four
256x32 macros (1,376 um2), against a budget of 3,000 cells:

==================================  =====  =====
Part                                Cells  Flops
==================================  =====  =====
APB slave and global registers      1,026    276
Record arbiter                        630     56
Interrupts and event counters         621    125
Output FIFO                           502    103
Measurement latch                     116     38
Between the parts                      25      1
==================================  =====  =====

Synthesis moves logic across the borders of the parts, so a part's figure
can change by some tens of cells when only another part's RTL changes.
Synthesized alone with the layout constraints
(syn/layout/unit.sdc), the host port takes 2,890 cells.

Memories
--------

dgn_ram_1p and dgn_ram_1r1w take DEPTH and WIDTH, and dgn_ram_1r1w also
MACROS, which maps a smaller array to macros where its read multiplexer
would make flops costly (the sequencer's written flags, the histogram and
the lane's dump banks). An array of more than 4,096 bits is built from
ASAP7 fake macros (fakeram7 for one port, fakeregfile for one read and one
write port with a write mask), tiled in depth and width. A smaller one is
built from flops. Both have one clock of read latency, and the read data
holds until the next read.

The tile is the one whose tiles cover the array in the least macro area,
with fewer tiles winning a tie. The areas are those of the platform's
Liberty files:

==================  ============  ==================  ============
One-port macro      Area (um2)    Register file       Area (um2)
==================  ============  ==================  ============
fakeram7_64x21      56.44         fakeregfile_32x46   82.41
fakeram7_64x25      67.19         fakeregfile_64x64   229.32
fakeram7_64x28      75.25         fakeregfile_128x64  275.19
fakeram7_128x64     343.99
fakeram7_256x32     343.99
fakeram7_256x34     365.48
fakeram7_64x256     1,517.41
fakeram7_256x256    2,751.88
fakeram7_2048x39    3,353.86
==================  ============  ==================  ============

A 1,024 by 32 array (the output FIFO) therefore takes eight 128x64 register
files instead of 32 of 32x46. The sequencer's 1,024 by 64 context memory
takes sixteen 64x64 register files, because the 128x64 tile is not used.
An array of a single tile row has no output
multiplexer. The choice is made by functions shared by both wrappers in
rtl/dgn_ram_tiles.vh. Simulation models of the macros are in
rtl/macros/.

Sequencer
---------

The sequencer is one serial processor. An arbiter takes one event at a
time, and a microsequence chosen by the event's kind reads the channel's
context from one memory, computes through one datapath and writes the
context back before the next event is taken. The configuration bus has
the memory ports ahead of the processor.

==================  =========================================================
Module              Contents
==================  =========================================================
dgn_chan_seq        event arbiter, context memory, per-channel flops, the
                    memory port select and the output streams
dgn_seq_host        configuration bus side: decode, checks, staged writes,
                    written flags, command and rate requests,
                    CHANNEL_STATUS, the engine's automatic handoff
dgn_seq_proc        temporaries, datapath (adder, shifter, dump sum
                    select), memory read path and stream words
dgn_seq_flow        microsequences of the prologue, write-back, streams,
                    lane events, commands and rate writes
dgn_seq_result      microsequences of loop results, fallbacks, entry to
                    Pull-in and to NH sync, pending loop jobs
dgn_seq_dump        microsequences of dumps (Pull-in, NH sync, Track,
                    Reacquire)
dgn_seq_words       word source and length of each output stream
dgn_seq_multiplier  shift-and-add multiplier
==================  =========================================================

Events
~~~~~~

When the processor is idle, the arbiter takes the first of these that is
waiting, in this order:

==========  =================================================================
Kind        Source
==========  =================================================================
lane event  START, MISSED or LATE of either lane, lane 0 first
command     a channel with a COMMAND not yet carried out, in rotation after
            the channel served last, unless the loop processor is at or
            past the commit step of a job of that channel
rate        a channel with a RATE_CODE write not yet applied, in rotation
result      a loop result (parallel port), ahead of commands and rate
            writes when a command of its channel is waiting
job         a channel with a loop job left pending, once the loop processor
            has room, in rotation, except that a channel whose half dump
            waits at a lane goes first
dump        a half or full dump of either lane (parallel port), the lanes
            in rotation
==========  =================================================================

A command held back by a commit waits for the rest of the job and then
for the result's microsequence. The rest of the job is about 22 clocks
after the commit step plus the wait for the lane's ready, and the
result is taken ahead of host work while a command of its channel
waits, so the hold adds one result's microsequence and at most a lane
event or another microsequence already under way.

The dump, result and lane event ports are held by their sender
until the microsequence ends, so the payload is read straight from the
port and no copy is made. A lane presents one dump at a time and its
dumps keep their order, and a loop result is taken before any dump that
waits, which puts a result before the next dump of its channel. Events of
one channel are therefore taken in the order of the periods they belong
to. Every event checks its generation against the channel's and an old
one is accepted and dropped in the prologue.

Context memory
~~~~~~~~~~~~~~

All per-channel fields are in one dgn_ram_1r1w of 1,024 rows of 64 bits,
64 rows a channel (row address {channel, row}). A row holds two 32-bit
words, each written alone through the write mask. Word w of a channel is
in row w / 2, in the low half when w is even.

=======  ==========================  ======================================
Words    Fields                      Writer
=======  ==========================  ======================================
0        command slots, two of 8     host side
         bits ([1:0] command, [2]
         automatic, [7:4]
         generation of an
         automatic handoff)
1-15     staged host registers at    host side (RATE_CODE at 11), the
         offset / 4                  engine's automatic handoff through
                                     the host side
16       status: CHANNEL_STATUS      processor
         [13:0] layout, [31:16] arm
         period while Armed and the
         latest C/N0 after
17       active CONFIG, the          processor
         TRACK_MODE in force in
         [6:5]
18       positions: period in        processor
         interval, alignment, next
         symbol index, skip period,
         request sent, first half
         seen, pending loop job and
         its type, move due,
         pending HALF_DUMP, SPACING
         or STOP, epoch seen
19       [15:0] jobs since the       processor
         periodic record, [31:16]
         soft symbol records in
         Track, pull-in jobs in
         Pull-in
20, 21   latest carrier and code     processor
         rates (results, RATE
         writes, handoff)
22, 23   rates of the latest         processor
         status record
24       soft symbol sum             processor
25       period of a pending loop    processor
         job
26, 27   pilot and data NH           processor
         progress: windows, k mod
         L, tries, best j,
         accepted, taken, best
         negative (pilot) or
         inversion of the try
         (data), index to send
         and its pending bit
28-31    pilot best and second,      processor
         data best and second
         energy
32-43    coherent sums,              processor
         DGN_SUM_* order
44-47    first-half prompts PI, PQ,  processor
         DI, DQ
48       [31:16] period and [15:0]   processor
         position of the latest
         full dump's epoch
49       [31:16] period and [15:0]   processor
         position of the frame bus
         at the latest fallback or
         mode change, the change
         frame
64-103   pilot hypotheses j = 0 to   processor
         19, row 32 + j = {energy,
         sum}
104-123  data hypotheses j = 0 to    processor
         9, row 52 + j
=======  ==========================  ======================================

The written flags (16 rows of 16 bits, MACROS=1) mark the host words
written since reset, and a host word never written reads as its reset
value, for the host and the processor alike. A flag is set through the
write mask, and a channel's first write after reset replaces its whole
flag row, so the flags need no read. The flags row is read with every
read of a host row. The processor's own words are written before they are
read, except words 16 to 19 (status, active CONFIG, positions and counts),
which the prologue of every event reads. A sweep after reset clears rows 8
and 9 of every channel, one row a clock, and ends 32 clocks after reset,
before the first event is taken. A CHANNEL_STATUS read waits for the sweep.
Word 48 can be read before its first write, and its value is then
ignored because the epoch seen bit is clear.

Hypothesis sums hold no start value. A hypothesis's first close (k below
L) writes a zero sum and a zero energy instead of adding, so entering NH
sync or restarting a component sets only the progress and best words.
Coherent sums are written, not added, by the first period of an interval
(a first half in pull-in or NH sync), and the data sums by the first of
the interval's last min(TP, 10) periods.

Per-channel flops
~~~~~~~~~~~~~~~~~

Only these bits are kept in flops, because other units or the arbiter
read them every clock:

====================  ====  ================================================
Field                 Bits  Writer
====================  ====  ================================================
generation            4     processor (read by the engine every clock)
commands written      2     host side
commands taken        2     processor
rate pending          1     host side sets, processor clears
loop job pending      1     processor
written since reset   1     host side
====================  ====  ================================================

A command is pending while the written and taken counts differ, which is
CHANNEL_STATUS[14]. A channel holds two commands. The host side writes a
COMMAND into slot (written count mod 2) and then advances the count, and
the processor reads the slot of its taken count and advances that count
at the end of the command. A COMMAND write to a channel with two commands
pending waits up to 36 clocks for one of them to be carried out, and
returns an error without writing if none is, so the answer stays within
48 clocks. A command is taken only when its lane has room for an
operation.

The engine's automatic handoff is taken by the host side, not the
processor, because it writes staged words. When the handoff's generation
is the channel's, a command slot is free and the processor is not in a
command of that channel, the host side writes ARM_TIME, INIT_CARRIER_RATE,
INIT_CODE_RATE, INIT_CODE_PHASE (0), INIT_DATA_STATES and
INIT_PILOT_STATES with their flags (four rows of two clocks each, see
Memory ports) and posts a command 1
with the automatic bit and the handoff's generation, or a command 2 for an
undetected job. Another generation is accepted and dropped. The processor
compares the slot's generation again when it takes the command and drops
a command whose generation has moved on meanwhile. A RATE_CODE write writes
word 11 and sets the channel's rate pending bit, which the processor
clears in the clock it reads words 10 and 11, a set in the same clock
winning, so a write that lands during the RATE microsequence is applied
by the next one. The loop job pending bit of each channel is copied from
its positions word at every write-back, so that the arbiter can raise the
retry event.

Memory ports
~~~~~~~~~~~~

Every write passes a register stage and reaches the context memory one
clock after it is issued. A write is decided late in the clock, partly
from the held event's port, and its mask and data go to all sixteen
tiles, so the stage keeps that fan-out off the event paths. Every write
mask is made of whole bytes, and the stage keeps one mask flop for each
pair of bits, so no mask net drives more than 32 tile pins. A read must
not meet the row whose write lands in the same clock, because the
register file does not define that read. The processor never reads a row
in the clock after it writes it. The one step that needs a row just
written, the change frame compare of a skipped period, waits a clock for
it.

A host access takes a memory port in a clock that the processor leaves
it free. A write is issued in a clock in which the processor does not
write, and it lands in the next. When the processor reads a host row of
the same channel in that clock, the write is withdrawn and issued again,
because the written flags of a channel are one row of their own memory
and are written with the word. The written flag, the command count and
the rate pending bit of a host write change only in the clock it lands. A
read is issued when the processor neither reads in that clock nor read in
the clock before, and no write of the same row lands. No read is issued
while a stream is under way, because the memory output then holds the
stream's next word. The processor never waits for the host side. Its
longest run of reads on one port is a pilot hypothesis sweep (21 clocks),
and the longest stream is 17 words, so a host access finds its port within
about 25 clocks. The unit testbench measured at most 27 clocks from valid
to answer, for a CHANNEL_STATUS read just after reset that waited for the
sweep.

Datapath
~~~~~~~~

================  ==========================================================
Part              Contents
================  ==========================================================
adder             32 bits with carry out, add or subtract, which also
                  compares (carry and zero) and clamps
operand select    dump sum (twelve of the held dump, chosen by the step),
                  memory word, temporaries, constants
shifter           arithmetic right shift by SYNC_CONFIG[19:16] with the
                  clamp to [-32768, 32767]
temporaries       status, active CONFIG, positions, progress, the
                  carrier and code rate (which hold the best and
                  second energy in an NH sync dump), the closing sum
                  and the header
multiplier        32 by 16 bits, one bit a clock, 48-bit product, with the
                  multiplicand taken from the temporaries while it runs
================  ==========================================================

A memory read is issued in one clock and its data pass through the adder
into the write port in the next, so a read-modify-write sweep takes one
row a clock. A stream word that is not read from memory (a rate, a
record field or a zero sum) is loaded into the header temporary when the
word before it moves, so every stream word comes from a register or the
memory output and none from the held event's port. The dump sum is
negated by the adder when its chip value and the channel's inversion call
for it.

The data search keeps the inversion that its try began with, which is
stored in the data progress word when a try restarts. A pilot accepted
inverted inside a data try would otherwise negate the data sums from its
deciding period on and mix plain and negated sums in that try's windows.
The pilot search ends at its own verdict, so it never runs inverted.

Microsequences
~~~~~~~~~~~~~~

Every microsequence starts with the prologue (reads of rows 8 and 9, 3
clocks) and ends by writing back the words it changed. The clocks below
are without host holds and record grant waits.

===================  ======  ===================================================
Event                Clocks  Steps
===================  ======  ===================================================
Track dump           14      six sum rows read, added and written, symbol
                             sum, positions
  at interval end    +31     loop job (13), correlation record (15), soft
                             symbol record (3)
half dump            12      six sum rows and two prompt rows written
pull-in dump         29      six sum rows added, FLL (17) or Costas (13) job
NH sync dump         135     config and progress rows (5), sums written (6),
                             Costas job (13), pilot sweep (21), data sweep
                             (11), two closes (2 x 22: shift and clamp,
                             square in 16, energy add, best and second), two
                             decisions (2 x 14: threshold, margin product in
                             8, compare, SECONDARY), write-back (4)
Reacquire dump       25      request (5 words) when not yet sent, coast job
                             (13)
loop result          25      job count, latest rates and C/N0, periodic and
                             transition records (2 x 5), lane operation and
                             loop job of a fallback
ARM                  30      eight staged words, lane ARM (8), INIT job (3),
                             Armed record (5), context writes
STOP                 14      lane STOP, STOP job, Idle record
mode change          16      CONFIG copy, HALF_DUMP, SPACING, RESUME job,
                             status record
rate                 10      words 10 and 11, lane RATE (3), latest rates
lane event           10      START or MISSED record, state
===================  ======  ===================================================

A pull-in or NH sync dump that decides a move (to NH sync, to Track, or a
fallback after failed tries) notes the move in the positions word, and
the loop result of the dump's job carries it out, so the status record
carries that job's rates as the specification requires. A move on loss of
lock is decided by the result itself. A full dump that arrives while a
move is noted is dropped. That happens only when the result is later than
the next epoch, which the lane reports as LATE.

The lane stops its half dumps only when the HALF_DUMP operation sent with
the result of the last pull-in job reaches it, so the first NH sync period
can still be cut at L/2. Such a half dump is kept, whether it is taken
while the move is noted or in NH sync, and the full dump after it goes
through the pull-in sweep, which adds the two halves before the Costas job.
The secondary code search takes the full dump's prompts alone, which
changes no energy at k = 0, because every hypothesis's first close only
clears its sum. Every full dump clears the first half seen bit, so a half
dump never pairs with a later period. An accepted component is
marked taken at the next dump, and the move to Track is noted at the dump
where both components are taken, after its Costas job. Entering Pull-in with both
pull-in counts at 0 writes the Pull-in and the NH sync records at once and
leaves the half dumps off.

A fallback or mode change drops the dumps of the period under way only
when that period has begun. Every full dump writes the period and
position of its epoch to word 48 and sets the epoch seen bit. The
fallback or mode change reads the word and compares it with the frame
bus, and it writes the frame bus to word 49 as the change frame. It sets
the skip bit when the frame has moved past the epoch in word 48, or when
the channel has had no full dump since it started. Word 48 is a period
old while the dump of the latest epoch is still in the lane or waits in
the arbiter behind other channels' dumps, and the bit is then set even
though the next period may not have begun. The change frame decides
which dumps the bit drops.

While the skip bit is set, every dump of the channel is dropped, whatever
its generation. A full dump then reads word 49 and subtracts the change
frame from its epoch in the processor's adder, which takes three more
clocks. The difference is taken modulo 2^32, and the epoch is at or
after the change frame when its bit 31 is clear. Such an epoch ends the
last period that began by the change, so its dump clears the skip bit
and the dump of the next period is the first of the new state. An
earlier epoch leaves the bit set, and so does a half dump. Note that the
frame bus shows a sample from the start of its frame, a few clocks
before the lane processes it, so a fallback or mode change handled in
those clocks drops the period.

Streams
~~~~~~~

The loop job, the lane control operation and the reacquisition request
are sent only when the receiver's ready was high in the clock before the
header's and no header was sent in it, one word a clock from the memory
output or from the temporaries. A receiver keeps ready high until it takes
a header, so ready is then still high, and no valid depends on a ready of
the same clock. When ready is
low the work is marked pending in the positions word. A pending loop job
goes out through its retry event as soon as the loop processor has room,
and otherwise first thing at the channel's next dump. A half dump of a
channel with a pending job is left at its lane until the job has gone,
because the half dump overwrites the sums the job streams, and that
channel's retry comes first, so the half dump waits for at most one loop
job. A coast job that finds no room is kept pending in the same way. One
still pending at the next dump is dropped without LOOP_LATE, because that
dump sends a coast job of its own. An interval job that
still finds no room there is dropped and the channel's loop late bit is
set, because the next interval's sums are about to replace it, unless it
carries a noted move, which keeps it pending. A pending HALF_DUMP, SPACING
or STOP goes out at the channel's next dump whatever the dump's
generation, because the lane keeps its old generation until it takes the
operation. The mode change waits up to 31 clocks for the lane to take
its SPACING after the HALF_DUMP, because the lane's ready is low for a
few clocks after a header, and a SPACING left to the next dump would
reach the lane after the first period at the new spacing had begun. A
pending SECONDARY keeps its
header period, so the lane takes the index one period further on and
emits LATE. A pending reacquisition request is formed from the dump at
which it is sent.

Records are the one stream that waits. The arbiter serves its sources in
rotation, and it drops a record that does not fit rather than holding it,
so a record's header waits at most for one observables record (7 words)
and one peak list (13 words), 24 clocks with arbitration.

In Reacquire every full dump sends a coast job, a COAST job with twelve
zero sums. The loop processor runs it as a TRACK job in TRACK_MODE 2
without the lock test and the C/N0 moments. Its discriminators are zero,
so it writes the rates of the aiding and the code integrator to the lane,
and an aiding committed in Reacquire takes effect from the job after the
commit. The lock runs and the C/N0 estimate stay as the fallback left
them, so the records after a mode change back to Track carry that
estimate until N TRACK jobs close a new one. A coast job left pending is
marked with the TRACK type in the positions word and goes out as a COAST
job while the channel is in Reacquire.

Worst load
~~~~~~~~~~

A lane holds one dump per channel, so a channel's dump must be taken
before its next one, a period (40 L clocks) later, or half a period in
pull-in. The heaviest period is sixteen channels in NH sync whose pilot
and data windows close and decide at one epoch of both lanes, each with
its loop result and two records behind a full output FIFO:

  16 x (135 + 25 + 2 x 24 + 4 host holds) = 3,392 clocks

Sixteen channels in pull-in load a half period with at most

  16 x (29 + 25 + 24 + 12) = 1,440 clocks

(a full dump, its result with a record, and the next half dump). With a
margin of a third, 40 L >= 1.33 x 3,392 and 20 L >= 1.33 x 1,440 give
L >= 113 and L >= 96, so the specification states that sixteen channels
are served without a lost dump from a code length of 128 chips.

Loop results are in time when the sixteenth job of an epoch ends before
the next epoch. With the loop job budget of 1,000 clocks, the first job
sent about 100 clocks after the epoch and each of the fifteen results
before the last held by the sequencer for up to 73 clocks (two records
behind a full output FIFO), 15 x 1,073 + 1,000 + 100 <= 40 L needs
L >= 430. The sequencer sends each job once and takes each result
whenever it comes, so a longer job makes a result late (LOOP_LATE) but
never a second job or a lost interval.

Area
~~~~

A synthesis of dgn_chan_seq alone with syn/unit.sdc (make -f tools/synth.mk
synth TOP=dgn_chan_seq SDC=syn/unit.sdc) gives 8,527 standard cells, 845 of
them registers, and 17 macros of 3,751.6 um2 (sixteen fakeregfile_64x64
for the context memory and one fakeregfile_32x46 for the written flags).
The layout estimate meets the clock with 8 ps. The budget of 4,500 cells
is not met. The microsequences' next-state logic and the temporaries are
most of the cells (3,221 in dgn_seq_proc and most of the 4,336 that
synthesis leaves without a name), the host side 551 and the context
memory's wrapper 166. The registers of the write stage are more than
made up for by the rotation encoders of the arbiter, the header temporary
in place of two word registers, the energies kept in the rate temporaries,
the multiplicand read from the temporaries rather than copied into the
multiplier, and the host side's read data register, which loads every
clock.

The sequencer testbench (dv/unit/seq) measured at most 145 clocks from a
dump's valid to its ready with sixteen channels dumping at one epoch, with
loop jobs of 1,000 clocks.

Loop processor
--------------

The loop processor runs the jobs of all sixteen channels one at a time
through one datapath: the accumulator, the multiplier and the CORDIC. A
table of steps sequences them for each job type. The channels' loop state,
their loop registers and active aiding, the words of the waiting jobs and
the working values of the running job all sit in the state memory, a
one-port 512 by 32 memory (two fakeram7_256x32 macros) shared with the
host window.

Job words
~~~~~~~~~

Jobs are received into two job slots in the state memory. The receiver
keeps these rules:

- s_job_ready is registered. It is high while a slot is free or a job is
  being received, and low otherwise.
- A header takes the next slot in turn, and ready stays high until the
  job's last word. Ready high therefore means room for the whole job.
- Each word is written into the state memory one clock after it is
  taken, ahead of every other user of the memory port, so ready never
  falls within a job.
- A job can start once its last word is in memory. Slots run in the
  order they were filled, which keeps the arrival order of all jobs and
  so of the jobs of one channel.
- A slot is freed by the last step of its job. For a TRACK-class job
  with outputs that is after its result has been taken.

Rows 12 to 15 of every channel form a job area of 64 words, in which area
word w is row 12 + (w mod 4) of channel w / 4 (rounded down).

=====================  ================================================
Area words             Contents
=====================  ================================================
0 to 16                slot 0: header, then the job's payload words
17 to 31               working values of the running job
32 to 48               slot 1, as slot 0
=====================  ================================================

State memory
~~~~~~~~~~~~

Each channel has 32 rows. Rows 16 to 31 are the channel's loop registers
of the interface specification, at their window offsets.

=====  =================  ====================================================
Row    Name               Contents
=====  =================  ====================================================
0      W1C                carrier integrator w1c
1      W2C                carrier integrator w2c
2      W1D                code integrator w1d
3      GP                 CUSUM flag h in bit 31, positive sum gp
4      GN                 negative sum gn
5      LOCK               locked, run length, C/N0 job count, C/N0
6      S2                 C/N0 second moment sum
7, 8   S4                 C/N0 fourth moment sum, low and high word
9      GENERATION         generation of the channel's current jobs
10     ACTIVE_CARRIER     committed carrier aiding
11     ACTIVE_CODE        committed code aiding
12-15  job area           see Job words
=====  =================  ====================================================

Rows 9 to 11 and 16 to 31 are zeroed on the channel's first access after
reset, and rows 0 to 8 read as zero until the channel's first INIT job,
which a flag per channel records. The memory port is given in this order:

1. the write of a job word;
2. the zero fill of a channel, one row a clock;
3. the remaining steps of an AIDING_COMMIT once it has started;
4. a job's read of ACTIVE_CODE, which follows its read of ACTIVE_CARRIER;
5. a host access;
6. a step of the running job.

A host access therefore waits only for job words being written and, on a
channel's first access, for its fill of 19 rows, however long the running
job is. A job reads the two aiding rows with nothing of the host between
them, so an AIDING_COMMIT is seen whole or not at all.

Datapath
~~~~~~~~

=====================  ========================================================
Part                   Contents
=====================  ========================================================
Read register          the latest word the job side read, kept while the host
                       uses the port, with the sum shifter and clamps in front
                       of the multiplier (dgn_loop_datapath)
Accumulator            64-bit register and adder in four blocks with a carry
                       select: load, add, subtract, reverse, shift-add and
                       left-add by 16 bits, saturate, wrap, limit, halve,
                       double, and a negation that depends on a sign
                       (dgn_loop_accumulator, dgn_loop_block_adder)
Working registers      E (32 bits: an angle, a second multiplier operand, the
                       square root, the carrier rate being sent) and H (17
                       bits: a shifted sum, the C/N0 job count, a logarithm),
                       the shift and spread of the sums
Multiplier             17 by 17 signed, three stages (operands, the products of
                       the low and high digits of one operand, their sum), one
                       product issued per clock (dgn_multiplier)
CORDIC                 x and y registers and their adders split with a carry
                       select, 16 iterations of one clock, circular or linear
                       vectoring, the angle of the next iteration registered
                       (dgn_cordic, dgn_loop_carry_select)
Square root            36-bit remainder, two bits a step, root in E, the
                       upper 34 bits of the remainder held in the CORDIC's x
                       register, which is idle meanwhile
Step control           step counter, step word register, conditions, job
                       header and lock fields (dgn_loop_control)
Step table             constant table of 373 step words of 83 bits
                       (dgn_loop_steps, generated by rtl/dgn_loop_steps.py)
=====================  ========================================================

A step word names at most one memory access, one accumulator operation,
one product, one CORDIC action and a few register loads, and how the step
counter moves on (next, jump, branch on a condition, wait for a condition,
dispatch by job type, end). The table is read every clock, with the
number of the step that follows when the current one proceeds and with the
current number while it waits, and the step word register loads its output
every clock. The memory port's grant therefore chooses between two step
numbers in front of the table, and the step word register needs no hold
multiplexer. Every control of the datapath comes from a flop, and the
accumulator's operation and operand are one bit each in the step word.
A step waits for its condition, for the multiplier to drain when it says
so, and for the memory port. A waiting step does not ask for the port.

Conditions are flops or single bits of the accumulator, because they sit in
front of the table. A test of a read word, of the whole accumulator or of
the C/N0 job count is therefore made by one step into a test flop and used
by the next. A rate write or result step ends in the clock after its
transfer, so the ready inputs only set a flop. Both send the carrier rate
from E and the code rate from the accumulator, clamped to 32 bits, which
the job reloads from its working words after its commit step. Their period
comes from the read register, because the step that reloads the code rate
reads the job header again.

A product carries the accumulator operation it was issued with and is
applied three clocks after its issue, whatever step is then running. The
table places no step that uses the accumulator in those clocks unless it
waits for the multiplier to drain, and the generator stops with an error
when it would. Whether the accumulator takes a product, a CORDIC angle or
the step's operation is decided a clock ahead into flops. While the CORDIC runs, its angle is added to
or subtracted from the accumulator each clock, so the final angle is left
in the accumulator. x and y are loaded from the accumulator in two steps,
after a step that negates x when it is negative and one that negates y
when x was, and the start loads the accumulator with the half turn of the
interface specification. y is read only while the CORDIC runs, so it loads
every clock. The square root keeps its remainder in x, which the first step
of the C/N0 estimate clears from a zero accumulator.

A 32 by 32 product is formed from four digit products, low digits first,
with the shift-add of the accumulator between them. The early-minus-late
products of the code discriminator are formed as the early product minus
the late one. The moments and the C/N0 estimate use 16-bit digits of the
memory words against E and H in the same way.

Steps and clocks
~~~~~~~~~~~~~~~~

The table gives the steps of each job type in order and its largest clock
count over loop_seed1 and loop_seed2, from the clock its header is taken
to the end of its last step, without the clocks in which the rate write or
the result was held back, as the testbench prints it. The counts include
the clocks taken by the testbench's host accesses during the jobs. A job
must stay below 1,000 clocks, so sixteen jobs fit one 1,023-chip test
period. Counted along the table, the longest TRACK job (dual mode,
third-order carrier, second-order code, carrier aiding, a C/N0 estimate
and 31 shifts in each logarithm) takes 551 clocks, and each job received
meanwhile and each host access can hold it for the clocks in which they
have the memory port. A command of the job's channel that the sequencer
holds when the job reaches its commit step holds the job there until the
command has been carried out.

==========  ================================================================  ======
Job         Steps                                                             Clocks
==========  ================================================================  ======
TRACK       header, generation, aiding pair, lock row, pilot atan2, in dual   488
            mode the data atan and the CUSUM, carrier filter (two or three
            long products), code discriminator (spread, den, num, linear
            CORDIC), code filter, code aiding product, code rate, lock
            test, moments, every N jobs the C/N0 estimate (square root and
            two logarithms), commit (waiting out a command of the
            channel), lock row and integrators, rates reloaded, rate
            write, result
COAST       as TRACK in TRACK_MODE 2 without the lock test, the moments,      142
            the C/N0 estimate and the lock row write
FLL         as TRACK with the two half-period prompt sets, their dot and      232
            cross products and a second atan2 in place of the pilot atan2,
            first-order filter, no lock test
COSTAS      as TRACK with the folded pilot atan and the pull-in               193
            coefficients, no lock test
INIT        header, aiding pair, start integrators, code aiding product,      38
            state rows cleared, generation
RESUME      header, lock row, CUSUM, lock and moment rows cleared,            17
            generation
STOP        header, generation                                                7
==========  ================================================================  ======

Area
~~~~

Cells per part from synthesis of dgn_loop_proc alone (SDC syn/unit.sdc).
The budget of the unit is 4,500 cells.

=======================================  ======
Part                                     Cells
=======================================  ======
Step control and step table              2,346
Multiplier                               962
Accumulator                              921
CORDIC                                   872
Working registers and selects            705
State memory port and RAM wrapper        471
Receiver                                 102
Total                                    6,379
=======================================  ======

The step table alone synthesizes to 777 cells, and about 180 of the
unit's flops are in the step control. These figures were measured before
the step word register was made to load every clock, the rates step took
its period from the read register and the square root moved into the
CORDIC's x register. After those changes the whole-block synthesis (make
synth) gives the unit 6,094 cells against 6,637 before them, so it still
misses its budget by about 1,600 cells, mostly in the step control and the
table.

The G table of the C/N0 logarithm is a constant table generated by
rtl/dgn_loop_log_table.py.
