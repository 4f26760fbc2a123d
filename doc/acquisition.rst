Acquisition engine
==================

The engine captures one code period of the sample stream at two samples per
chip and replays it many times within the next period. Each replay covers
one Doppler bin and one block of 64 half-chip offsets, and produces the
data and pilot I and Q correlations of all 64 offsets at once. The
correlations are squared into cell energies and summed over M captures in
the accumulator memory.

The datapath is dgn_acq_core, built from four units:

==============  ==================  ==================================================
Unit            Module              Contents
==============  ==================  ==================================================
Capture         dgn_acq_capture     pair sums, requantization, two capture banks
Replay          dgn_acq_replay      bank reader, carrier NCO and wipe, secondary sign,
                                    64-tap line, data and pilot code generators
Tap sums        dgn_acq_taps        256 partial counters, spill rotation, two tap-sum
                                    banks, window sums
Drain           dgn_acq_drain       correlations, scaling, squares, accumulator memory
==============  ==================  ==================================================

Capture
-------

Samples arrive on the frame bus. The samples at positions 2k and 2k+1 of a
period are added into one pair (I and Q each from -16 to 14). Each
component is requantized to two bits, the sign and a large flag that is set
when the magnitude of the pair sum reaches the capture threshold. The
values are -3, -1, +1 and +3.

A capture word holds eight pairs, pair k in bits 4(k mod 8) + 3 to
4(k mod 8), with the I magnitude, I sign, Q magnitude and Q sign from the
lowest bit up. Pair k is in word k / 8. The last word of a period is
written with zeros in its unused nibbles. A period fills 2L pairs in
ceil(2L / 8) words, at most 2,558 of the 2,560 words of a bank.

The capture of period p is written to bank p mod 2. A capture is complete
when its last word is written, and only if the writer saw the first sample
(position 0) of that period. The bank port belongs to the writer while the
bank fills and to the replay otherwise.

Replay
------

A replay is given a bank, a start address s, a carrier rate r and a phase
at address zero (both in 2^-32 cycles per capture sample), the data and
pilot LFSR start states, and for the pilot-only mode two secondary chips.
It runs 2L + 63 steps. Step n reads the pair at address a = (s + n) mod
2L. The carrier phase of address a is (phase + a r) mod 2^32, so the phase
restarts at the wrap and every tap sees the same phase for the same pair.
The start phase is formed by a shift-and-add over the 15 address bits
during the replay's set-up.

The wipe uses the eight-state table of the tracking channel in the
interface specification, giving Iw and Qw from -9 to 9. In the pilot-only
mode both are negated when the secondary chip is 1, using the first chip
before the read address wraps and the second chip after it. The wiped
pair enters a 64-deep line, so tap j holds the pair of step n - j.

After 63 steps the code generators start from chip 0 and advance one chip
every two steps, using the global taps, code length and short cycle. For
code sample m (0 to 2L - 1) with data chip value d and pilot chip value q
(+1 for bit 0, -1 for bit 1), tap j accumulates

==========  ================
Sum         Term
==========  ================
DI          d Iw
DQ          d Qw
PI          q Qw
PQ          -q Iw
==========  ================

Tap j therefore correlates the code with the capture starting at address
s + 63 - j, which is the cell offset of that tap in half chips.

Tap sums
--------

A full-width register per sum costs too much area, so each sum is split
into an 8-bit partial counter and a 19-bit sum in a two-port register file.
The counters add the gated value b w, where b is 1 when the chip value is
+1 and 0 otherwise. The correlation is then 2A - W, where A is the gated
sum and W the plain sum of the same 2L wiped values. In the dual mode W is
the same for every tap, because the window of every tap covers every
address once, and two window sums (I and Q) are kept per bank. In the
pilot-only mode the secondary sign makes W differ between taps, so the data
counters add every value and hold W instead of the data sums.

The 256 counters are arranged as 13 rows of 20 (five taps a row, the last
row holding four). One row spills per clock in rotation, so a counter
spills every 13 clocks and never holds more than 13 x 9 = 117. A spill
reads the row's sums, adds the 20 partials and writes the row back in the
next clock, and the spilling counters restart from the current value. The
first spill of each row in a replay writes without reading. After the last
code sample every row spills once more (13 clocks). The two tap-sum banks
alternate between replays, so one replay's sums drain while the next
accumulates.

The partial counters have no reset. A spill pass without writes runs for
13 clocks after reset and leaves them at zero, and every later flush does
the same. Every other bit of a counter is stored complemented, which lets
synthesis use the inverting full adders and flops of the library without
inverters.

Drain and accumulator
---------------------

A drained bank is read one cell per two clocks, data first and pilot
second, from tap 0 to tap 63. Each correlation is shifted right
arithmetically by the job's scale and clamped to -32,767 to 32,767. The
term energy is DI^2 + DQ^2 + PI^2 + PQ^2 in the dual mode and PI^2 + PQ^2
in the pilot-only mode, which is below 2^32.

The accumulator memory (dgn_ram_1r1w, 608 words of 64 bits) holds the cells
of one group, cell k of pair slot g at word 32 g + (k mod 32) and half
k / 32, where k = 63 - j is the offset within the block. The first term of
a group writes the energy, later terms add it with saturation at 2^32 - 1.
After the last term the cell's energy, pair slot, offset and tag are
presented on the cell output for the peak list.

Replay requests and the period budget
-------------------------------------

dgn_acq_core takes one replay request at a time on its s_replay port. A
request names the capture period it uses. The core holds a request while
that period is still being captured, starts it when its capture is complete
and the budget allows, and otherwise skips it and pulses skip_event. At
most two replays are between start and the end of their drain.

The budget is counted in clocks until the writer returns to the bank, at
ten clocks a frame, from frames_left of the capture. A replay needs 2L + 84
clocks of it (set-up, reads and pipeline). One replay, with its drain
overlapped, occupies the replay unit for 2L + 80 clocks when the previous
drain has finished, so R replays fit a period when
R (2L + 63 + 64) <= 40 L, which is the rule the job start applies.

Job parameters
--------------

The scheduler, which is not built yet, forms each request from the job
with this arithmetic. Bin b of a job has the
frequency F = first + b step in hertz. Its rate is (F x 53,740) >>> 8 and
its carrier cycles per period C = rate x 2L. Its code Doppler in 2^-32 half
chips per period is (C x 37,347,542) >>> 31, and a positive Doppler moves
the code start to earlier addresses. With t the periods elapsed from
JOB_REFERENCE, the unwrapped code start of block k is 64 k minus t times
the code Doppler. Its floor modulo 2L is the start address, and the number
of 2L wraps w is subtracted from the secondary index NH + t. The start
phase is t C modulo 2^32.

Ports
-----

dgn_acq_engine, the unit as seen by the top level:

======================  =====  =====  ==================================================
Port                    Dir    Width  Description
======================  =====  =====  ==================================================
clk, rst_n              in     1      core clock and synchronous reset
s_frame_valid           in     1      frame bus, as in dgn_top
s_frame_i, s_frame_q    in     4      sample
s_frame_tic             in     1      TIC tag, not used
s_frame_position        in     16     sample position
s_frame_period          in     32     period count
data_taps_a, _b         in     13     global code settings
pilot_taps_a, _b        in     13
code_length             in     14
short_cycle             in     14
sec_pilot               in     20
sec_pilot_length        in     5
s_cfg_valid             in     1      configuration bus slave, 0x200 window
s_cfg_write             in     1
s_cfg_addr              in     12
s_cfg_wdata             in     32
s_cfg_ack               out    1
s_cfg_error             out    1
s_cfg_rdata             out    32
m_rec_valid             out    1      peak list records
m_rec_ready             in     1
m_rec_data              out    32
m_rec_last              out    1
search_done_event       out    1      a job ended
search_skip_event       out    1      a replay was skipped
job_refused_event       out    1      a job was refused at its start
======================  =====  =====  ==================================================

dgn_acq_core adds to the frame bus and code settings these ports:

======================  =====  =====  ==================================================
Port                    Dir    Width  Description
======================  =====  =====  ==================================================
capture_threshold       in     5      requantization threshold
capture_valid           out    1      a capture is complete
capture_period          out    32     its period
s_replay_valid, _ready  in/out 1      replay request
s_replay_period         in     32     capture to replay
s_replay_pair           in     5      pair slot within the group (0 to 18)
s_replay_first_term     in     1      first term of the group
s_replay_last_term      in     1      last term of the group
s_replay_pilot_only     in     1      pilot-only mode with secondary wipe
s_replay_scale          in     4      correlation shift
s_replay_tag            in     18     bin [17:10] and block [9:0]
s_replay_address        in     15     start address
s_replay_rate           in     32     carrier rate
s_replay_phase          in     32     carrier phase at address zero
s_replay_sec_first      in     1      secondary chip before the wrap
s_replay_sec_second     in     1      secondary chip after the wrap
s_replay_data_states    in     26     data LFSRs, A in [12:0]
s_replay_pilot_states   in     26     pilot LFSRs, A in [12:0]
skip_event              out    1      a request was skipped
idle                    out    1      nothing in flight
m_cell_valid            out    1      one cell after the last term
m_cell_pair, _offset    out    5, 6   pair slot and offset within the block
m_cell_tag              out    18     the request's tag
m_cell_energy           out    32     accumulated energy
m_cell_last             out    1      last cell of the replay
======================  =====  =====  ==================================================

Job fields
----------

The job fields are the registers of the search window in the interface
specification. JOB_CONTROL mode 0 is the dual search and mode 1 the
pilot-only search with the secondary code wiped. The capture threshold is a
global setting of the engine.

The peak list record follows the interface specification. A peak's bin is
the bin number within the job and its offset is 64 k plus the cell offset
at JOB_REFERENCE, in half chips. Cells whose offset reaches 2L are
duplicates and are left out of the peaks and the noise floor.

Verification and area
---------------------

The unit testbench in dv/unit/engine drives dgn_acq_core with frames and
replay requests and compares against a NumPy implementation of this
document. Each case checks every capture word read, the first replay's
correlations, every cell energy after the last term, the number of terms
written to each cell, and the skip count.

=========  =====  ==  ==  ============================  ===============
Case       L      R   M   Mode                          Skips expected
=========  =====  ==  ==  ============================  ===============
dual       64     3   2   dual                          none
pilot      100    2   3   pilot only, scale 2           none
extreme    100    2   2   pilot only, full-scale input  none
budget     16     4   2   dual, R at the budget limit   none
overrun    16     5   2   dual, R over the budget       at least one
=========  =====  ==  ==  ============================  ===============

Synthesis for ASAP7 at the slow corner with a 2,444 ps clock gives these
standard-cell counts, macros excluded:

==============================  ======  ======
Part                            Cells   Budget
==============================  ======  ======
dgn_acq_capture                  1,161
dgn_acq_replay                   2,595
dgn_acq_taps                    11,460  13,000
dgn_acq_drain                    2,081
dgn_acq_core (all four)         17,025  17,500
==============================  ======  ======

Each figure comes from synthesizing that module alone, which meets the
clock with 44 ps or more to spare. The core leaves 475 cells of the
engine's budget for the scheduler, the job queue and its registers, and the
peak list.

The scheduler, the job queue with its registers and the peak list are not
built, so dgn_acq_engine does not exist yet and the engine is not part of
dgn_top.
