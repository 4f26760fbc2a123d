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

================  ====================  ==================================================
Unit              Module                Contents
================  ====================  ==================================================
Sample front      dgn_sample_front      sample FIFO, reset hold, TIC tag, frame timing,
                                        global counters, blanker, histogram
Code generator    dgn_code_gen          LFSR next-state and chip logic, secondary chips
Tracking lane     dgn_lane              context register file, ten-clock pipeline, NCOs,
                                        correlators, dump bank, TIC fields, command port
Channel sequencer dgn_chan_seq          channel states, staging registers, coherent sums,
                                        loop jobs, correlation and status records
Loop processor    dgn_loop_proc         CORDIC, multiplier, discriminators, filters, rates
Host port         dgn_host_port         APB slave, global registers, configuration bus,
                                        measurement latch, record arbiter, output FIFO,
                                        interrupt
Wrappers          dgn_ram_1p,           memories (over 4,096 bits in ASAP7 macros,
                  dgn_ram_1r1w,         smaller in flops) and synchronizers
                  dgn_sync,
                  dgn_reset_sync
================  ====================  ==================================================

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

Lane control port
~~~~~~~~~~~~~~~~~

The sequencer drives one payload to all lanes with a valid per lane.
s_ctl_ready is high in the clock the lane finishes the operation, so the
sequencer knows the row is written. A COMMAND write completes on APB only after
the lane has finished its ARM or STOP and a missed arm is known, two
clocks after the ARM. ARM makes the lane clear the
channel's enable, wait at least ten clocks so that any pipeline write-back
of the row has landed, then write the start values of the interface
specification with the new generation and the arm time. If the arm time
has passed, the lane emits a MISSED event and leaves the channel stopped,
otherwise a START event when the channel processes its first sample. STOP
clears enable, writes the new generation and cancels a pending dump. RATE writes the pending rates
when the generation matches and is otherwise dropped. HALF_DUMP sets or
clears the half-period dump of a running channel and writes the
operation's generation, which a fallback or mode change uses to renew a
running channel's generation (indices recorded by SECONDARY and not yet
taken are then discarded). ARM sets the half-period dump of a channel
that starts in pull-in. SECONDARY records data or pilot indices (selected
by s_ctl_secondary_mask) that the channel takes at its next epoch instead
of the usual advance. It is checked against the generation like RATE, and
when the channel's latest epoch is not s_ctl_period the index is taken
one period further on and a LATE event is emitted. Operation codes 5 to
7 are dropped. The LFSR state buses
hold the first LFSR in bits [12:0] and the second in [25:13], and the
secondary bus the data index in [4:0] and the pilot index in [9:5].

Loop rate port
~~~~~~~~~~~~~~

The loop processor's rate write goes to the lane selected by the channel's
upper bit. A write with a stale generation is dropped. s_rate_period is the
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

Job types are TRACK, INIT, STOP, FLL, COSTAS and RESUME. TRACK jobs
carry the twelve coherent sums (32 bits each, DGN_SUM_* order),
the flags from CONFIG and the period of the interval's last epoch. INIT
jobs carry the start rates and flags, reset the channel's loop state and
set its generation. STOP jobs set the generation only. FLL jobs also
carry the first-half prompt sums on s_job_half_sums, the full-period sums
being first half plus second half. RESUME follows a fallback or mode
change: it sets the generation and clears the CUSUM, lock and C/N0 sums
but keeps the integrators. FLL and COSTAS jobs end like TRACK jobs;
INIT, STOP and RESUME write nothing. A result also carries the lock
state, whether the job changed it, and the latest C/N0. A TRACK job whose
generation is not the channel's current one is discarded. Each TRACK job
ends with one rate write and then one result carrying the new rates and
the job's period. The
loop processor raises s_job_ready when the job has finished, so the
sequencer holds the job's payload until then, and the rate write and the
result come before the job handshake. A job reads both active aiding
values as one pair, so an AIDING_COMMIT is seen whole or not at all. In the
sequencer, INIT and STOP jobs wait in a pending flag per channel (the
latest command wins) and hold back that channel's TRACK jobs, and an
Armed record waits while an older job of its channel is still on the job
port, so no record or job of an old generation follows the Armed record.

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

Sample frame and slots
----------------------

In each lane, slots 0 to 7 of a frame read channels 0 to 7 from the
context register file, and slots 8 and 9 are spare read slots. Slot k is
read k+1 clocks after the frame strobe. A channel's write-back lands two
clocks after its read, well before the channel's slot in the next frame,
so the pipeline needs no forwarding. Enable, start, generation and the
period of the latest epoch sit in flops beside the register file, because
the generation check must be atomic and memories have no reset. The write port's free
slots are the two that its write-back does not use. A spare access to a
row is issued only in a slot where the other port does not address that
row. Of the two spare slots one always qualifies, and dgn_ram_1r1w asserts
that its two ports never address one row in the same clock. When no frame
has started for ten clocks and the pipeline has drained, every clock is a
spare slot, so configuration and readout complete while the front end is
silent or in reset.

Sample front
------------

The sample front registers each sample in the fe_clk domain, tags it with
a pending TIC and writes it into an eight-entry asynchronous FIFO. The core
side pops one entry per frame of ten clocks into the blanker's look-ahead
line, and the sample leaving the line is zeroed or passed, counted into
the histogram and put on the frame bus with its position and period.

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

SAMPLE_POS and PERIOD_COUNT are read from the frame bus, which holds the
latest frame's position and period until the next frame. PRDATA is zero
outside the access cycle that completes a read.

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

In the whole-block synthesis the host port takes 3,307 cells and four
256x32 macros (1,376 um2), against a budget of 3,000 cells. About 550 of
the record arbiter's 950 cells are the record word multiplexers of the
sequencer and the engine, which synthesis merges into the arbiter's
source select.

Memories
--------

dgn_ram_1p and dgn_ram_1r1w take DEPTH and WIDTH, and dgn_ram_1r1w also
MACROS, which maps a smaller array to macros where its read multiplexer
would make flops costly (the sequencer's status queue and latest rates, and
the histogram).
An array of more than 4,096 bits is built from ASAP7 fake macros (fakeram7 for one port,
fakeregfile for one read and one write port with a write mask), tiled in
depth and width. A smaller one is built from flops. Both have one clock of
read latency. Simulation models of the macros are in rtl/macros/.

Sequencer state
---------------

The sequencer keeps its staging registers, start rates, arm time, pending
rates and the latest status rates in one small memory per purpose, the
coherent sums with the symbol sum and the half-period prompts in a
two-port memory, and the NH sync hypotheses (running sums, energies and
progress for twenty pilot and ten data phases per channel) in a
1,024 by 64 two-port memory that is updated one hypothesis per clock with
a single squarer. A channel's state changes, and its fallbacks, act when
the loop result of the deciding job arrives, so their status records
carry that job's rates.

Loop processor state
--------------------

The loop processor's state memory holds 32 rows per channel: the loop
integrators, the CUSUM and lock state, the C/N0 sums, the active aiding
and the channel's registers. Its datapath is one 64-bit accumulator, one
multiplier and one CORDIC, and the G table of the C/N0 logarithm is a
constant table generated by rtl/dgn_loop_log_table.py.

