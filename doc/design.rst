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

Memories
--------

dgn_ram_1p and dgn_ram_1r1w take DEPTH and WIDTH, and dgn_ram_1r1w also
MACROS, which maps a smaller array to macros where its read multiplexer
would make flops costly (the sequencer's status queue and context).
An array of more than 4,096 bits is built from ASAP7 fake macros (fakeram7 for one port,
fakeregfile for one read and one write port with a write mask), tiled in
depth and width. A smaller one is built from flops. Both have one clock of
read latency. Simulation models of the macros are in rtl/macros/.

Sequencer
---------

The sequencer is one serial event processor. Every per-channel field
lives in a context row of its channel, and one event at a time is read,
computed and written back. Events of one channel are served in the order
they arrived, so a channel never sees a later event before an earlier
one. The only per-channel flops are the generation numbers, which the
dump, event and result checks need in the clock an item appears, and
they have one writer, the processor.

Context row
~~~~~~~~~~~

Word 0 of a channel's context holds its state and positions. The other
three words hold the start rates, the latest rates and the counters, so a
channel's context is four 64-bit words.

=====  =======  ====================================================
Bits   Width    Field
=====  =======  ====================================================
2:0    3        state (0 Idle, 1 Armed, 2 Pull-in, 3 NH sync, 4 Track,
                5 Reacquire, unused until aided reacquisition is built)
4:3    2        pending job kind (0 INIT, 1 STOP, 2 RESUME, 3 reserved
                for the acquisition job of a reacquisition)
5      1        job pending
6      1        Track or Pull-in record pending
7      1        missed arm
8      1        late rate write
9      1        locked
10     1        inverted
11     1        pilot synchronized
12     1        data synchronized
19:13  7        interval TP from CONFIG
20     1        records enable
21     1        loop enable
22     1        start in pull-in
23     1        symbols enable
28:24  5        job flags (carrier aided, order 3, code order 2, mode)
35:29  7        period within the interval
36     1        interval aligned
37     1        first half seen
38     1        period skipped after a mode change
43:39  5        next symbol index
44     1        symbol open
45     1        symbol counted
46     1        pull-in progress valid
47     1        sync progress valid
48     1        interval waiting for read-out
63:49  15       spare
=====  =======  ====================================================

=====  ====================================================
Word   Contents
=====  ====================================================
1      start carrier rate [31:0], start code rate [63:32]
2      latest carrier rate [31:0], latest code rate [63:32]
3      arm period [15:0], loop jobs since the last periodic
       status record [31:16], latest C/N0 [47:32]
=====  ====================================================

Events
~~~~~~

The processor takes one event when it is idle, in this order of
priority:

1. a host command (ARM, STOP, mode change), a host RATE_CODE write or a
   STATUS read from the configuration bus
2. a lane event (START, MISSED, LATE), lane 0 first
3. a loop result
4. a dump, lane 0 first
5. a pending loop job (INIT, STOP, RESUME)
6. a finished interval to issue as a loop job and a correlation record

A lane event is held in one register per lane until it is served, so the
lane's event port keeps its one-clock handshake. A dump is held by its lane
until the processor raises s_dump_ready. A host command and a STATUS read
go first because the configuration bus must answer within 48 clocks. Items
stamped with an old generation are dropped by the generation flops in
the clock they are taken.

Datapath
~~~~~~~~

An event reads the channel's context word 0 in its first clock and
writes it back in its last. Between them the processor steps through the
event's microcode with one 32-bit adder and one 32-bit magnitude
comparator. Operands come from the context, the staging memory, the
event payload or a constant, and products (the margin times the second
energy) are formed by shift and add over eight clocks. A dump adds its
twelve sums, negated by the secondary chip and the channel's inversion,
into the sums memory one word per clock through a read, add and write
pipeline of three clocks. An NH sync dump updates the pilot and then the
data hypotheses one per clock through the same adder and one 16-bit
squarer, ranks them with the comparator and writes the component's
progress row. Every stage is registered for the 2,444 ps period, and
the controls of every macro come from flops.

A finished interval is read out once. The loop job port carries the
twelve sums and four half-period prompts in parallel, so they are loaded
one word per clock into the job payload register, and the correlation
record is streamed to the arbiter word by word from the sums memory with
one word read ahead.

Memories
~~~~~~~~

==============  ===========  ========  ===========================================
Memory          Words        Ports     Macro
==============  ===========  ========  ===========================================
staging         512 x 32     1p        2 fakeram7_256x32 (host rows 0 to 15 of
                                       each channel, 16 to 31 spare)
written flags   16 x 16      1r1w      1 fakeregfile_32x46 (MACROS=1)
context         64 x 64      1r1w      1 fakeregfile_64x64 (MACROS=1)
sums            256 x 64     1r1w      2 fakeregfile_128x64, two 32-bit words a
                                       row under the write mask
hypotheses      1,024 x 64   1r1w      8 fakeregfile_128x64
status queue    32 x 116     1r1w      3 fakeregfile_32x46 (MACROS=1)
==============  ===========  ========  ===========================================

A host row that was never written since reset reads as its reset value.
Its written flag is kept in a register file row per channel, beside one
flop per channel that marks the row valid. The first host write to a
channel after reset replaces the whole row, and every later one sets its
flag through the write mask. Only configuration bus writes set a flag,
because the sequencer itself writes only its own rows and row 0 (the job
count), and it writes them before it reads them.

A channel's sums take rows 0 to 9 of its 16 sums rows: the twelve
coherent sums, the epoch and index words of the interval, the symbol sum
and count, and the four first-half prompts. Row 10 holds the period
within the interval and the next symbol index, which a dump reads before
its sums and writes back after them. The hypotheses memory holds
twenty pilot and ten data hypotheses of each channel ({energy, last
window negative, sum}) and one progress row per component.

Cycle budget
~~~~~~~~~~~~

=====================  =========  ==============================================
Event                  Clocks     Notes
=====================  =========  ==============================================
Track dump             24         context, 16 sums rows, context write-back
Pull-in dump           30         adds the progress row and the job kind
NH sync dump           100        two components, 20 and 10 hypotheses, margin
loop result            20         counter, latest rates, status push, move
ARM                    40         8 staging reads, lane ARM, Armed record
STOP or mode change    30         lane operation, Idle or Track record
finished interval      24         16 words to the job register, record start
=====================  =========  ==============================================

With sixteen channels in NH sync the worst case is every channel's dump
in one epoch, about 1,600 clocks of work. A lane holds one pending dump
per channel and an epoch that finds its channel's dump still pending loses
it, so a dump must be served within one code period of its channel. On
the shortest test codes (1,023 chips at ten clocks per sample) a period
is more than 10,000 clocks.

Area
~~~~

============================================  ======
Part                                          Cells
============================================  ======
processor control and microcode             1,100
adder, comparator, operand and result muxes 600
generation flops and item checks            250
lane event registers and dump selection     500
job payload register                        1,100
record stream and status queue head         400
configuration registers and STATUS          550
============================================  ======

The estimate is 4,500 cells. The job payload register is the largest
part, because the job port is parallel and its payload must stay stable
until the loop processor finishes the job.

A channel's state changes, and its fallbacks, act when the loop result
of the deciding job arrives, so their status records carry that job's
rates.

Loop processor state
--------------------

The loop processor's state memory holds 32 rows per channel: the loop
integrators, the CUSUM and lock state, the C/N0 sums, the active aiding
and the channel's registers. Its datapath is one 64-bit accumulator, one
multiplier and one CORDIC, and the G table of the C/N0 logarithm is a
constant table generated by rtl/dgn_loop_log_table.py.

