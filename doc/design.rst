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
would make flops costly (the sequencer's status queue and latest rates).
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

Loop processor
--------------

The loop processor runs one job at a time for all sixteen channels. A job
is a fixed sequence of steps chosen by its type and flags, and every
arithmetic step goes through one of three shared units: the accumulator's
adder, the multiplier and the CORDIC. Per-channel values live in the state
memory, not in flops.

Datapath
~~~~~~~~

====================  ========================================================
Part                  Contents
====================  ========================================================
Accumulator           64-bit register and adder with load, add, subtract,
                      negate, shift-add and the saturating, limiting and
                      wrapping writes of a 32-bit result
                      (dgn_loop_accumulator)
Operand select        one operand per clock from the state memory's read
                      data, the job's rates and start values, a product, the
                      CORDIC angle or a working register
Multiplier            17 by 17 signed, two pipeline stages, one product issued
                      per clock (dgn_multiplier)
CORDIC                16 iterations of one clock each, circular vectoring for
                      atan2 and the folded atan, linear vectoring for the code
                      discriminator (dgn_cordic)
Sum select            one coherent sum per clock, shifted and clamped for the
                      multiplier, with the spread of the sums seen
                      (dgn_loop_select)
State memory port     one-port 512 by 32 memory shared with the host window
                      (dgn_loop_regs), rows and write data per step
                      (dgn_loop_rows)
Step control          job sequence (dgn_loop_proc), with the CUSUM steps
                      (dgn_loop_cusum) and the lock and C/N0 steps
                      (dgn_loop_status) decoded in modules of their own
====================  ========================================================

A 32 by 32 product is formed from four digit products, low digits first,
each added into the accumulator as it leaves the multiplier. A step that
needs a product in the accumulator is held until the multiplier has
drained. The sum select is registered a clock ahead from the next step,
and the early-minus-late difference of the code discriminator is formed
from two registers at the multiplier's input, so neither the step decode
nor a subtraction sits on a path through the sums. The square root of the
C/N0 estimate takes two bits per clock through the accumulator and a
36-bit remainder register.

State rows
~~~~~~~~~~

The state memory holds 32 rows per channel. Rows 16 to 31 are the
channel's loop registers of the interface specification, rows 14 and 15
the active aiding pair.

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
13     GENERATION         generation of the channel's current jobs
14     ACTIVE_CARRIER     committed carrier aiding
15     ACTIVE_CODE        committed code aiding
=====  =================  ====================================================

Rows 13 to 31 are zeroed on the channel's first access after reset. Rows
0 to 12 read as zero until the channel's first INIT job, which a flag per
channel records. A TRACK, FLL or COSTAS job reads the generation row first
and ends at once when it is stale. INIT, STOP and RESUME write the row as
their last step. The two aiding rows are read in consecutive clocks ahead
of any host access, so an AIDING_COMMIT is seen whole. The integrators are
read when the filter adds them and written back as they are formed.

The flops that remain are the accumulator, the multiplier and CORDIC
registers, the outgoing rates, the aiding pair (which holds the lock and
C/N0 settings after the rate write), the CUSUM and C/N0 working values
(den, coef, hold, late, angle and the two moment registers) and the lock
fields.

Steps and clocks
~~~~~~~~~~~~~~~~

The table gives the steps of each job type in order and its largest clock
count over loop_seed1 and loop_seed2, from the job's valid to its ready
with no back-pressure. It must stay below 1,000 clocks, so sixteen jobs
fit one 1,023-chip test period.

==========  ================================================================  ======
Job         Steps                                                             Clocks
==========  ================================================================  ======
TRACK       generation, aiding pair, lock row, pilot atan2, in dual mode      364
            the data atan and the CUSUM, carrier filter (two or three long
            products), code discriminator (spread, den, num, linear
            CORDIC), code filter, code aiding product, rate write, lock
            test, moments, every N jobs the C/N0 estimate (square root and
            two logarithms), state write-back, result
FLL         as TRACK with the half-period dot and cross products and a        172
            second atan2 in place of the pilot atan2, first-order filter,
            no lock test
COSTAS      as TRACK with the folded pilot atan and the pull-in               146
            coefficients, no lock test
INIT        aiding pair, start integrators, code aiding product, state        26
            rows zeroed, generation
RESUME      lock and C/N0 rows cleared, generation                            11
STOP        generation                                                        3
==========  ================================================================  ======

Area
~~~~

Cells per part from synthesis of dgn_loop_proc alone (SDC syn/unit.sdc).
The budget of the unit is 4,500 cells.

==================  ======
Part                Cells
==================  ======
Step control        3,491
Accumulator         1,204
Multiplier          1,185
CORDIC              1,209
Sum select          280
State memory port   396
Total               7,765
==================  ======

Step control contains the operand select, the working registers (439
flops) and the decode of every step, which synthesis flattens into one
block. In the whole block the unit takes 7,807 cells.

The G table of the C/N0 logarithm is a constant table generated by
rtl/dgn_loop_log_table.py.
