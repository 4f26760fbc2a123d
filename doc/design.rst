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
word, and leaves the sequence field zero. The arbiter fills it in. It
registers the header when it grants a source, compares the length with
the output FIFO's registered free-space count, then either writes every
word or drops every word, each word reaching the FIFO one clock after the
arbiter takes it. Sources are served in rotation.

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
single writer. The command port's data comes from the operation's payload,
which is held until the operation is answered. Requests are therefore
decided one clock before they reach a memory. To keep the phase carry out
of a 32-bit increment, a row holds the carrier cycle count one sample
behind together with that sample's step (0, +1 or -1).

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
write-back data. A write-back lands long before the channel's slot in the
next frame, so the pipeline needs no forwarding. The pipeline writes rows
in clocks 3 to 10. A command port write is accepted one clock before it
lands, in one of the two other clocks and only on a row that the read port
does not address in that clock. One of the two always qualifies.
s_ctl_ready or s_rate_ready is high in the landing clock, while the payload
is still held. When no frame has started for ten clocks and the pipeline
has drained, every clock is a spare slot, so configuration and readout
complete while the front end is silent or in reset.

Field ownership
~~~~~~~~~~~~~~~

Every field is written by one agent, and the bit mask of a write covers
only the fields that agent changes.

==================  ==========================================================
Agent               Fields
==================  ==========================================================
pipeline            running state, active rates at an epoch, TIC fields on a
                    TIC frame, the dump bank
command port        pending rates, half-period dump, recorded indices, and the
                    start values of ARM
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

The dump reader's 317-bit output buffer is gone, the write-data
multiplexer covers only the bits that ARM and the pipeline share, the
adders sit ahead of the stage-two registers, and the context memory has no
output multiplexer. make synth on the whole block measured:

======================================  ==============  ==============
Figure, per lane                        Before          After
======================================  ==============  ==============
standard cells (budget 5,500)           6,637 / 6,612   5,359 / 5,380
macros (fakeregfile_32x46)              25              25 (18 + 7)
worst lane path before buffering        -945 ps         -13 ps
======================================  ==============  ==============

Memories
--------

dgn_ram_1p and dgn_ram_1r1w take DEPTH and WIDTH, and dgn_ram_1r1w also
MACROS, which maps a smaller array to macros where its read multiplexer
would make flops costly (the sequencer's status queue and latest rates,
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
files instead of 32 of 32x46, and the sequencer's 512 by 32 coherent sums
four instead of 16. An array of a single tile row has no output
multiplexer. The choice is made by functions shared by both wrappers in
rtl/dgn_ram_tiles.vh. Simulation models of the macros are in
rtl/macros/.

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

