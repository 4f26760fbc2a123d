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
                                    banks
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
pilot LFSR start states, and for the pilot-only mode three secondary chips.
It runs 2L + 63 steps. Step n reads the pair at address a = (s + n) mod
2L. The carrier phase of address a is (phase + a r) mod 2^32, so the phase
restarts at the wrap and every tap sees the same phase for the same pair.
The start phase is formed by a shift-and-add over the 15 address bits
during the replay's set-up.

The wipe uses the eight-state table of the tracking channel in the
interface specification, giving Iw and Qw from -9 to 9. In the pilot-only
mode both are negated when the secondary chip is 1, using the first chip
before the read address wraps, the second after the first wrap and the
third after the second. A replay wraps twice when its start address is
2L - 62 or more. The wiped pair enters a 64-deep line, so tap j holds the
pair of step n - j. A wiped value w is always odd, so the line keeps
u = (w - 1) / 2 (-5 to 4) in four bits, and the complement of u stands
for -w.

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
into a 7-bit partial counter and an 18-bit sum in a two-port register file.
A counter adds u when its chip value is +1 and the complement of u,
(-w - 1) / 2, when it is -1 (PQ the other way round, for the sign of
-q Iw). Over the 2L terms of a replay a counter therefore adds
(C - 2L) / 2, where C is the correlation of its sum, and because the first
spill of each row starts the row's sums from L, a tap sum holds C / 2 in
either mode. No window sum is needed.

The 256 counters are arranged as 13 rows of 20 (five taps a row, the last
row holding four). One row spills per clock in rotation, so a counter
spills every 13 clocks. A spill reads the row's sums, and in the next clock
the row's counters are added to them and written back, and the counters
restart from the term of that clock. A spilled value holds at most 13
terms and lies within -65 to 52. The counters keep it modulo 128, and the
adder reads 63 to 127 as -65 to -1. The first spill of each row in a replay
adds the counters to L without reading the sums. After the last code
sample every row spills once more (13 clocks) with no term, which leaves
every counter at zero for the next replay. The two tap-sum banks alternate
between replays, so one replay's sums drain while the next accumulates.

The counters have no reset. A spill pass runs for 13 clocks after reset
and writes nothing, which clears them, so every replay starts from zero
and a simulation started from unknown values resolves after the pass.
Every other bit of a counter is stored complemented, which lets synthesis
use the inverting full adders and flops of the library without inverters.
The memory ports of the tap sums and the drain are held off while reset is
asserted, because the flops that drive them clear only at the first clock
edge.

Drain and accumulator
---------------------

A drained bank is read one sum a clock through one lane select, DI, DQ,
PI and PQ of tap 0 first, up to tap 63, so a cell takes four clocks in
either mode. Each correlation, twice its tap sum, is shifted right
arithmetically by the job's scale and clamped to -32,767 to 32,767, and then squared in the one
pipelined squarer. The term energy is DI^2 + DQ^2 + PI^2 + PQ^2 in the
dual mode and PI^2 + PQ^2 in the pilot-only mode, which is below 2^32. In
the pilot-only mode the data correlations are taken as zero.

A drain takes 256 clocks of reads and six of pipeline, 263 clocks from the
clock that takes the bank to the clock that takes the next, within the D
of 264 clocks that the job check counts. The pilot-only mode keeps the
same four-clock cell, because the peak list takes one cell every four
clocks.

The accumulator memory (dgn_ram_1r1w, 608 words of 64 bits) holds the cells
of one group, cell k of pair slot g at word 32 g + (k mod 32) and half
k / 32, where k = 63 - j is the offset within the block. The first term of
a group writes the energy, later terms add it with saturation at 2^32 - 1.
One read a cell, at the walk of its PI, brings the old energy (and in
the coherent mode the cell's sums), and the old energy starts the sum of
the cell's squares, which saturates once at the end. The first term
starts from zero instead and reads nothing. The sum write of the coherent
mode and the energy write fall on the other phases of the four-clock
cell, so the one-read one-write memory serves every access. After the last term the
cell's energy, pair slot, offset and tag are presented on the cell output
for the peak list.

Coherent reacquisition
~~~~~~~~~~~~~~~~~~~~~~

When s_replay_coherent is set (pilot reacquisition with K > 1), each term
is the coherent sum of K captures and the accumulator holds one cell per
word, with this layout at word 64 g + k:

=========  ==============================================
Bits       Contents
=========  ==============================================
[31:0]     energy
[47:32]    CI, signed
[63:48]    CQ, signed
=========  ==============================================

R is at most 9 in this mode, so the cells fit the 608 words. For every
capture the scaled and clamped PI and PQ of a cell are written into CI and
CQ at the first capture of a K block (s_replay_block_first) and added with
saturation to -32,767 to 32,767 at the others. At the last capture of the
block (s_replay_block_last) the term energy CI^2 + CQ^2 of the new sums is
written into the energy field for the first term and added with
saturation at 2^32 - 1 for later terms. Cells are presented to the peak
list at the last capture of the last term.

Counted in clocks from the walk of a cell's DI, the drain reads the
cell's word at clock 2 (the walk of PI), writes the new sums at clock 6,
reads the energy at clock 7 and writes it at clock 9. The two reads fall
on different clocks of the four-clock cell, and so do the two writes, so
the one-read one-write memory serves both. The word of a cell is not used
again until the next capture of its pair, whose drain starts only after
this drain has finished.

Replay requests and the period budget
-------------------------------------

dgn_acq_core takes one replay request at a time on its s_replay port. A
request names the capture period it uses. The core holds a request while
that period is still being captured, starts it when its capture is complete
and the budget allows, and otherwise skips it and pulses skip_event. At
most two replays are between start and the end of their drain.

The budget is counted in clocks until the writer returns to the bank, at
ten clocks a frame, from frames_left of the capture. A replay needs 2L + 84
clocks of it (set-up, reads and pipeline). A replay starts only when the
tap-sum bank it will fill has drained, that is when the drain of the
replay two before it has read its last row. One replay, with its drain
overlapped, occupies the replay unit for 2L + 80 clocks, and a drain
occupies the drain for 263 clocks, so R replays fit a period when
R (max(2L, 264) + 63 + 64) <= 40 L, which is the rule the job start
applies.

Scheduler
---------

dgn_acq_sched walks the job's (bin, block) pairs bin by bin, each bin from
the first block to the last, and packs R pairs into a group across bin
boundaries. Block numbers are not wrapped into the code. A channel's job
can start below block 0 or end past the code, and its starts, wrap counts
and NH indices follow from the request arithmetic as they stand. Before
the first request the division forms 64 times the first block modulo 2L,
the offset of the job's first cell, which the peak list adds to every
cell's offset within the job. Pair slot s of a group accumulates in pair slot s of the
accumulator memory. A term is K consecutive captures, and a group is
replayed on the K M captures of its M terms, every pair of the group once
a capture. The next group starts with the period after the group's last
capture, so a job of G groups uses G K M captures when nothing is skipped.
The first group uses the period after that of the first frame seen once
the job has started and its set-up (about 20 clocks) is done.

Every request carries four flags beside its pair slot:

===========  ===========================================================
Flag         Set on
===========  ===========================================================
first term   every capture of the group's first term
last term    every capture of the group's last term
block first  the first capture of a K block, which writes CI and CQ
block last   the last capture of a K block, which forms the term energy
===========  ===========================================================

For K = 1 both block flags are set on every request. s_replay_coherent is
set for the whole of a job with K > 1 and selects the layout with one cell
per accumulator word.

The scheduler keeps the job's first period, and when the last request of
a group's last capture is taken it keeps the period after that capture.
Their difference, formed once as the drain ends, is the capture count of
the peak record. Record word 2, the group's first period, is the kept
period less K M, which the multiplier forms while the core drains at the
end of the job. The scheduler and the peak list read CODE_LENGTH through
one register stage in the engine, which keeps the input port off the
division and the offset reduction.

A request is offered once its period has begun on the frame bus, so the
core holds it while that period is captured. Only the low eight bits of
the two periods are compared, which is enough because a request never runs
more than a few periods from the frames. The next request is formed while
the core works on the one before. Its arithmetic is serial. Every product
(the bin frequency, the rate, C, L times 37,347,542, D, t D and t C) is
formed by repeated addition in the one 33-bit adder of a shift-and-add
multiplier, one multiplier bit a clock, and the division by 2L is a
restoring division, one quotient bit a clock. C is the product of the rate
and L shifted left by one. It waits in the phase register while the adder
forms D and t D, and t C follows once the division is done. The bin values
start from F, which the multiplier forms as b step with its sum preset to
the first bin. A request is ready 204 clocks after the one before it was
taken, as measured in the engine cases. The period budget of the job
checks gives every replay at least D + 127 clocks, 391, so the scheduler
keeps up with every job that passes the checks.

Job checks
~~~~~~~~~~

A job is checked when JOB_PUSH is written, against the staging registers
and the code registers at that moment, and a refused job never reaches the
scheduler. The job is refused when any of these holds, with L the
CODE_LENGTH at the push:

- R is 0 or above 19,
- R (max(2L, D) + 127) > 40 L, with D the drain of one replay's 64 cells
  (DGN_DRAIN_CLOCKS_DUAL and DGN_DRAIN_CLOCKS_PILOT, 264 clocks in either
  mode),
- M, the bin count or the block count is 0,
- the mode is 2 or 3,
- K is 0 or above 100,
- K is above 1 in mode 0, or above 1 with R above 9.

The left side of the budget rule less 40 L falls as L grows, so the rule
holds exactly when L reaches a least length for R. The check compares L
with a table of these lengths instead of forming the product. The checks
sit in dgn_acq_job_check, which the job file uses for a push and for the
take of a channel's job. The least lengths are:

======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
R       1     2     3     4     5     6     7     8     9     10    11    12    13
======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
L       10    20    30    40    49    59    69    79    88    98    108   118   128
======  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

and 149, 191, 254, 360, 572 and 1,207 for R from 14 to 19, where 2L
reaches D and the least length is ceil(127 R / (40 - 2R)).

A channel's job is checked when it is taken, with its R and L at that
moment. The register ranges of REACQ_CONFIG leave only the period budget
to fail, which the same table decides, and only when L has shrunk since
the request arrived.

A refused push still completes without an error and takes a job number,
because job numbers count every push since reset, modulo 16. The job is
not queued, job_refused_event pulses, and JOB_STATUS bit 10 is set. Both
are visible to the next read. A push to a full queue (15 waiting) is
answered with an error, takes no job number and is not checked.

A queued job starts when the scheduler is idle. The host must not write
the code registers (CODE_LENGTH, SHORT_CYCLE, the taps and the secondary
codes) while a job is queued or runs. If it does, every later replay uses
the values present at its set-up and the job is not checked again. A
replay that no longer fits its period is then skipped and flagged as any
skip. A slot that is skipped in every period restarts its group each
time, so such a job may never end. JOB_CANCEL ends it, and the record of
a job that does end is specified only in its format.

Request arithmetic
~~~~~~~~~~~~~~~~~~

Bin b has the frequency F = first + b step in hertz. For a request on the
capture of period p, with t = (p - the job's reference period) modulo
2^32, the periods since that reference, and t D the exact product:

==================  ===============================================================
Quantity            Value
==================  ===============================================================
rate                ((F x 53,740) >>> 8), low 32 bits, signed
C                   (rate x 2L) modulo 2^32
D                   ((rate x 2L x 37,347,542) >>> 31), low 32 bits, signed
phase               (t C) modulo 2^32
start               floor(64 k + 1/2 - t D / 2^32), with t D the exact product and
                    k the block number
address             start modulo 2L
wraps w             floor(start / 2L)
NH index n          (NH + t - w) modulo Lp, Lp the pilot secondary length
==================  ===============================================================

D is the code Doppler in 2^-32 half chips per period, so the start of
every bin moves by D each period and keeps its fraction through t D. The
start is rounded to the nearest half chip. At two samples per chip a
fraction below one half chip cannot move a chip edge of the replayed code,
so the fraction only decides the rounding. The start is kept unwrapped and
signed. It goes below zero or past 2L when D drifts it there, and w
follows it in both directions.

The start is 64 k - h - c, where h is the integer part of t D / 2^32 and
c is 1 when its fraction is above one half. The multiplier's adder forms
it in one step as the complement of h plus 64 k + 1 - c, and it is
sign-extended to 35 bits. A restoring division by 2L runs over its bits, one a clock, and leaves the
address as the remainder. Each quotient bit enters a second register that
doubles and reduces modulo Lp, so it ends with w modulo Lp, which is all
that the NH index needs. The sign bit weighs -2^34 and enters as a
remainder of 2L - 1 and a quotient of Lp - 1, both congruent to -1, so a
negative start needs no correction.

In the pilot-only mode a replay of 2L + 63 reads from address s crosses
the capture wrap once, or twice when s is 2L - 62 or more. The reads before
the first wrap use chip n of the pilot secondary code, those after it chip
(n - 1) modulo Lp and those after the second wrap chip (n - 2) modulo Lp.
The pairs read after a wrap come from the code period before the one that
starts at the address, which is why the index steps back there. The three
chips go to the core as s_replay_sec bits 0, 1 and 2, and are formed one a
clock from n.

Skips
~~~~~

When the core skips a request, search_skip_event pulses, JOB_STATUS bit 9
is set and the group restarts from the first capture of its first term,
with the period after the skipped request's. Every cell of the group
therefore still gets exactly M terms of K captures each. Cells leave the
core only in the group's last capture, so only a skip there can find slots
that have already delivered their cells. Those slots are marked ignored in
the restarted last capture, and the peak list takes each cell once.

The core tag carries two flags beside the bin and block:

=======  ==========================================================
Bits     Meaning
=======  ==========================================================
[9:0]    block index within the job, k less the first block
[17:10]  bin number within the job
[18]     ignore, a slot of a restarted last capture that already ended
[19]     group end, the last pair of the group's last capture
=======  ==========================================================

Peak list
---------

dgn_acq_peaks takes every cell presented after the last capture of a
group. A cell whose offset above the job's first cell, 64 times its block
index plus j (j the offset within the block), reaches 2L is a duplicate,
and it and every ignored cell are left out. The offset kept for a peak is
that of the first cell plus the cell's, less 2L when the sum reaches 2L.
Every other cell adds its energy to the noise-floor sum and counts once,
and enters the four-entry peak list when its energy is above
JOB_THRESHOLD. The list is kept in decreasing energy in four rank
registers, and a cell enters behind entries of equal energy, so the
earlier cell wins a tie. A taken cell is held as the candidate and
compared with one rank a clock through one comparator, from the lowest
rank up. An empty rank holds JOB_THRESHOLD as its energy, which passes
through the candidate register into every rank in the clock after the job
starts, so an empty rank compares as the threshold. When the candidate
beats the lowest rank that entry drops out, every rank it beats moves
down one, and the candidate is written below the first rank it does not
beat. The drain presents a cell at most every four clocks, which is what
the four comparisons need. Offsets are below 2L and a job counts fewer
than 255 times 2L cells, so a peak's offset is kept in 15 bits and the
cell count in 23.

At the last cell of a group the list is checked once that cell's
insertion has ended. When it holds a peak and
the job has stop on detection, the job stops. The scheduler withdraws its
offered request, waits until the core is idle and discards the cells of
the group that had already started. This withdrawal is the one exception
to the rule that a request stays offered until it is taken. Otherwise the job ends after its last
group.

At the end of a job the floor (the sum divided by the number of cells,
rounded down, 0 for no cell) is formed by a 32-step shift-subtract
division, the record is streamed on m_rec with last on its final word and
the sequence field zero, and search_done_event pulses when the last word
is taken. The peaks are streamed in rank order, each rank read through one
multiplexer, and the list keeps its order for the handoff. The record is
the peak list record of the interface specification with these contents:

======  ===============================================================
Word    Contents
======  ===============================================================
1       [3:0] job number (host pushes since reset, modulo 16) or the
        generation of a channel's job, [4] detected
2       first period of the last group taken into the list, the period
        of its first capture after any restart
3       noise floor
4       captures used, counted from the job's first period to that group's
        last capture
5-12    four peaks, [31:16] bin and [15:0] offset, then the energy
======  ===============================================================

Job queue and registers
-----------------------

dgn_acq_jobs answers the 0x200 window of the configuration bus within four
clocks, and a push that passes its checks within 13. Either answer comes up
to five clocks later while a channel request streams in. The staging
registers, up to 15 queued jobs, the reacquisition settings and the
channel request slot are kept in a 32-row register file (dgn_ram_1r1w,
rows 0 to 15 the queue, row 16 the staging registers, row 17
REACQ_CONFIG and REACQ_THRESHOLD, row 18 the channel request), which is
built from five 32 x 46 macros. The queue is this memory with a flop
head: the job at the head is read once when it starts, and the
scheduler's job registers hold it from then on. Row 17 holds its
settings in the fields of the job they form: c, M and K in the
JOB_COUNTS field and the threshold in the JOB_THRESHOLD field, so their
accesses use the field decode of those registers. The scale shift and a
copy of c are kept in flops. A queue row also holds the generation of
the channel named in JOB_CONTROL[11:8], read from channel_generation
while the push copies the row. Reserved bits are not stored and read as
zero.

Every control of the register file comes from a flop. A write places its
32-bit word, registered with the decision to write, in every field of the
row, and the mask picks the fields it belongs to. The mask is a one-hot
field select registered with the write, written once per 46-bit macro
column, so every mask pin is driven from a flop and the bus decode never
reaches the macro pins. Synthesis may merge the copies, which leaves the
pins driven from flops all the same. A push reads row 16 once and copies
it one register a clock through the same path, with the job number and the
generation written beside the last register. Row 17 takes its reset values
through the write port, REACQ_CONFIG while reset is asserted and
REACQ_THRESHOLD in the first clock after it, so the first access after a
reset is answered one clock later than others.

==================  ===================================================================
Access              Outcome
==================  ===================================================================
staging write       the row 16 field is written under its mask
JOB_PUSH            row 16 is checked, and copied behind the queue with the job number
                    when it passes; an error when 15 jobs wait
JOB_CANCEL          the queue is emptied, JOB_STATUS bits 9 and 10 are cleared and a
                    running host job stops as on detection, without a record or
                    search_done_event; a channel's job runs on
REACQ_CONFIG        row 17 and the flops are written when c, M and K are in range,
                    and otherwise the write is an error and changes nothing
REACQ_THRESHOLD     row 17 threshold field
CAPTURE_THRESHOLD   a flop, reset 4, used by the capture from the next pair
JOB_STATUS          [3:0] jobs waiting, [8] a job runs or drains, [9] a skip and
                    [10] a refusal since reset or the last JOB_CANCEL
other offsets       error, as are reads of JOB_PUSH and JOB_CANCEL and writes of
                    JOB_STATUS
==================  ===================================================================

A job leaves the queue when the scheduler is idle. Because a later job
starts only after the core is idle, and the first term of every group
writes its cells and every first spill writes its tap sums, nothing of a
cancelled or stopped job is read by a later one. A cancel
that meets the record of a finishing job lets the record complete.

Channel jobs and handoffs
~~~~~~~~~~~~~~~~~~~~~~~~~

A channel's reacquisition request arrives on s_reacq as a stream of five
32-bit words with valid, ready and last (the reacquisition request of the
design document). s_reacq_ready is registered and is high while the
request slot is free, so a header taken there always has room for the
whole request. The words are written into row 18 as they arrive, one a
clock, and the write port is theirs in those clocks: a host access or a
push copy step waits for the clock after. Ready never falls in the middle
of a request. The channel, the generation and R are kept in flops from
the header, and the request is acted on only once its last word has been
taken, after which ready stays low until the request leaves the slot.

==========  ============================  ==================================
Word        Contents                      Row 18 field
==========  ============================  ==================================
0           header: channel [3:0],        JOB_THRESHOLD, as received
            generation [7:4], pilot
            index n [12:8], period P
            [31:16]
1           carrier rate r                JOB_REFERENCE
2           epoch position p [15:0]       JOB_BIN_STEP
3           data LFSR states, A in        JOB_DATA_STATES, in the staging
            [12:0], B in [25:13]          layout
4           pilot LFSR states             JOB_PILOT_STATES, as word 3
==========  ============================  ==================================

A request in the slot waits until the scheduler is idle, which it is
only when no job runs, drains, writes its record or waits for its
handoff to be taken. It then goes ahead of the queue. dgn_acq_jobs reads
row 18, and the scheduler loads the request's fields from the read port
(job_load) while the request's generation is compared with the
channel's entry of channel_generation. Row 17 is read next, and two
clocks after the load the request is taken and leaves the slot. A
request of an older generation is dropped there. Otherwise the job
starts at once (job_start), with the settings of row 17 on the read
port and these fields:

==============  ==============================================================
Field           Value
==============  ==============================================================
bins            one, at rate 2 r, so no bin frequency is formed
blocks          R = min(c, B) signed blocks from floor((o + 32 - 32 R) / 64)
R               as the block count
M, K, scale     M and K of row 17 and the scale flop
threshold       REACQ_THRESHOLD
mode            1, with stop on detection
NH phase        n + 1, reduced below the pilot length at the set-up
reference       the low bits of P, plus one when p + 1 = N
LFSR states     the request's
==============  ==============================================================

Here o = floor(q / 2) with q = p + 1, or q = 0 when p + 1 = N, and the
first block is formed as floor((q + 64 - 64 R) / 128) without forming o.
R is fixed from c and L in the clock the header arrives, from a copy of
c kept beside row 17. The reference's upper 16 bits are those of the
first frame that the set-up sees, less one when the low bits are ahead of
that frame's, so the reference is the latest period with those low bits.

An advance is any change of a channel's whole 4-bit generation from the
clock before, seen against a registered copy of channel_generation in the
job file, so nothing depends on how far a generation moves in one step.
The job file compares a job's generation with the channel's up to the
load, and the scheduler, which keeps the channel and the generation of
the job, watches the channel's advances from the clock after it. An
advance while a channel's job runs stops the job as a cancel does: no
record, no search_done_event and no handoff. JOB_CANCEL does not reach a
channel's job. A job that goes stale while its record is written
completes the record and its handoff, and the sequencer drops that
handoff. A host job with automatic handoff loses its handoff, while its
record is written as usual, when its generation at the start differs from
the one kept at the push or when the channel advances after the start.

A compare at the start misses advances that add up to a multiple of 16, so
a waiting host job also loses its handoff to any advance of its channel.
The queue is in push order, so the jobs that an advance reaches are those
from the head up to the tail at that advance. Each channel has a flag and
that tail in flops beside the register file. An advance sets the flag and
takes the tail, and the flag clears when the head reaches the tail it
holds, or at JOB_CANCEL. A host job keeps its handoff only if, when it
starts, its channel's flag is clear or holds the head as its tail. A job
takes the generation in the clock of its push and the tail moves past it
at the end of that clock, so an advance from the next clock on reaches
the job.

After a channel's job a host job
waiting at the head of the queue goes next, ahead of any other request.
The record of a channel's job carries the channel as SOURCE and the
generation in word 1, and the job takes no job number.

A detected channel's job, and a detected host job with JOB_CONTROL[5]
set, hand off from the best peak (bin b, offset o) once the record is
written. The values are formed serially in the scheduler's multiplier and
division:

#. Seven increments of the period after the last capture give
   Pa = p_last + 8.
#. Bin b's rate and code Doppler D follow as for a request (for a channel's
   job, from its rate), and the request arithmetic runs with the reported
   offset o in place of 64 k at period Pa. Its remainder is a.
#. (r x 37,347,542) >>> 32 takes 26 steps with r = rate >>> 1 as the
   multiplicand, and one more step adds CODE_NOMINAL. The sum is clamped
   to [0, 2^32 - 1].

This takes about 200 clocks. The handoff then waits on m_handoff until it
is taken, and the scheduler starts no job before that.
A channel's job that ends undetected, and a refused one, send a handoff
with m_handoff_detected low at once, and a host job that ends undetected
or is cancelled sends none. A refused channel's job pulses
job_refused_event and sets JOB_STATUS bit 10 as a refused push does.

============================  ================================================
Port                          Value
============================  ================================================
m_handoff_channel             the request's channel, or JOB_CONTROL[11:8]
m_handoff_generation          the request's generation, or the one kept at
                              the push
m_handoff_detected            1 for a detected job
m_handoff_carrier_rate        r = rate >>> 1
m_handoff_code_rate           CODE_NOMINAL + ((r x 37,347,542) >>> 32), clamped
m_handoff_arm_time            [31:16] Pa, [15:0] 2 a
m_handoff_data_states         the job's data LFSR states
m_handoff_pilot_states        the job's pilot LFSR states
============================  ================================================

Ports
-----

dgn_acq_engine, the unit as seen by the top level:

======================  ======  =====  ==================================================
Port                    Dir     Width  Description
======================  ======  =====  ==================================================
clk, rst_n              in      1      core clock and synchronous reset
s_frame_valid           in      1      frame bus, as in dgn_top
s_frame_i, s_frame_q    in      4      sample
s_frame_tic             in      1      TIC tag, not used
s_frame_position        in      16     sample position
s_frame_period          in      32     period count
data_taps_a, _b         in      13     global code settings
pilot_taps_a, _b        in      13
code_length             in      14
short_cycle             in      14
sec_pilot               in      20
sec_pilot_length        in      5      the engine uses the pilot secondary code
s_cfg_valid             in      1      configuration bus slave, 0x200 window
s_cfg_write             in      1
s_cfg_addr              in      12
s_cfg_wdata             in      32
s_cfg_ack               out     1
s_cfg_error             out     1
s_cfg_rdata             out     32
m_rec_valid             out     1      peak list records
m_rec_ready             in      1
m_rec_data              out     32
m_rec_last              out     1
search_done_event       out     1      a job ended
search_skip_event       out     1      a replay was skipped
job_refused_event       out     1      a pushed job or a channel's job was refused
code_nominal            in      32     CODE_NOMINAL, for the handoff's code rate
channel_generation      in      64     every channel's generation, 4 bits each
s_reacq_valid, _ready   in/out  1      channel request stream, ready while the slot
                                       is free
s_reacq_data            in      32     request words, as in Channel jobs and handoffs
s_reacq_last            in      1      last word of a request
m_handoff_valid         out     1      handoff, held until m_handoff_ready
m_handoff_ready         in      1      the sequencer takes the handoff
m_handoff_channel       out     4      values as in Channel jobs and handoffs
m_handoff_generation    out     4
m_handoff_detected      out     1
m_handoff_carrier_rate  out     32
m_handoff_code_rate     out     32
m_handoff_arm_time      out     32
m_handoff_data_states   out     26
m_handoff_pilot_states  out     26
======================  ======  =====  ==================================================

dgn_acq_core adds to the frame bus and code settings these ports:

======================  ======  =====  ==================================================
Port                    Dir     Width  Description
======================  ======  =====  ==================================================
capture_threshold       in      5      requantization threshold
capture_valid           out     1      a capture is complete
capture_period          out     32     its period
s_replay_valid, _ready  in/out  1      replay request
s_replay_period         in      32     capture to replay
s_replay_pair           in      5      pair slot within the group (0 to 18)
s_replay_first_term     in      1      first term of the group
s_replay_last_term      in      1      last term of the group
s_replay_pilot_only     in      1      pilot-only mode with secondary wipe
s_replay_scale          in      4      correlation shift
s_replay_tag            in      20     flags [19:18], bin [17:10] and block [9:0]
s_replay_address        in      15     start address
s_replay_rate           in      32     carrier rate
s_replay_phase          in      32     carrier phase at address zero
s_replay_sec            in      3      secondary chips before the first wrap (bit 0),
                                       after the first (bit 1), after the second (bit 2)
s_replay_block_first    in      1      first capture of a K block, 1 when K is 1
s_replay_block_last     in      1      last capture of a K block, 1 when K is 1
s_replay_coherent       in      1      K > 1, one cell per accumulator word
s_replay_data_states    in      26     data LFSRs, A in [12:0]
s_replay_pilot_states   in      26     pilot LFSRs, A in [12:0]
skip_event              out     1      a request was skipped
idle                    out     1      nothing in flight
m_cell_valid            out     1      one cell after the last term
m_cell_pair, _offset    out     5, 6   pair slot and offset within the block
m_cell_tag              out     20     the request's tag
m_cell_energy           out     32     accumulated energy
m_cell_last             out     1      last cell of the replay
======================  ======  =====  ==================================================

JOB_CONTROL mode 0 is the dual search and mode 1 the pilot-only search
with the secondary code wiped.

Verification and area
---------------------

The unit testbench in dv/unit/engine has two parts. dgn_acq_core_tb drives
the core with frames and replay requests, starting the core from a random
state, and checks the capture words on every replay read, the first
replay's 256 correlations, every coherent sum written and every cell. dgn_acq_engine_tb drives the
engine through the configuration bus, streams channel requests and changes
channel generations at set frames, with random back-pressure on the record
and handoff ports, and compares the records and handoffs with
engine_model.py, a NumPy implementation of this document. The terms
checker is bound in the engine cases, so every cell of every job is seen
to get exactly M terms. Both check every access's answer within
48 clocks. The engine cases force a skip through the core's budget check
where the table says so.

==============  =====  ==  ==  ========================================================
Case            L      R   M   Checks
==============  =====  ==  ==  ========================================================
dual            64     3   2   core: capture words, correlations, cells, terms per cell
pilot           100    2   3   core, pilot only, scale 2
extreme         100    2   2   core, pilot only, full-scale input of both signs
budget          64     6   2   core, R at the budget limit, no skip
overrun         16     5   2   core, R over the budget, at least one skip
wrap            100    2   3   core, pilot only, start addresses from 2L - 62, so
                               that every replay wraps twice
coherent        1,100  2   3   core, K = 3 coherent terms on a strong pilot, CI
                               saturating both ways and the energy saturating
unknown         64     3   2   core as in dual, started from unknown values instead
                               of a random state
job-window      1,207  19  10  3 groups across bin boundaries, 19 replays (1,216
                               cells) in each of the 30 periods, 30 captures, record
job-pilot       64     3   2   a refused job first, then a pilot-only job with t = 37,
                               register read-back, record
job-restart     64     3   3   a skip in the last term, restart and ignored cells
job-stop        64     2   2   stop on detection after the first group, t = 100,000
job-short       20     2   2   one block a bin, so every request changes bin, no skip
job-drain       64     6   3   the largest R that the budget admits with the drain,
                               R = 7 refused first, R replays in every period
job-drain-      64     6   2   the same in mode 1, R = 7 refused first
pilot
job-refused     98     2   2   one push breaking each refusal rule, then a job
job-full        64     3   2   fifteen waiting, a push to the full queue, JOB_CANCEL
job-cancel      64     2   2   JOB_CANCEL in mid-run, then a job
job-handoff     100    3   2   blocks 6 to 8, past B = 4, offsets modulo 2L, stop on
                               detection, automatic handoff of channel 9
job-advance     64     2   2   the channel's generation advances while the job runs,
                               record and no handoff
job-reacq       64     2   2   REACQ registers at reset, refused and written, a
                               channel's job with K = 2 and R = min(3, B) from block
                               -1, the period's low bits wrapping and p + 1 = N,
                               record and handoff
job-reacq-      32     1   1   R = min(9, B) = 1, then a new REACQ_CONFIG with K = 2,
short                          two jobs ending undetected, two undetected handoffs
job-reacq-      64     2   3   a request of an old generation dropped, a job
drop                           stopped by a generation change, then one that ends
job-reacq-      64     2   2   a request while a host job runs with fifteen waiting,
busy                           taken ahead of them, JOB_CANCEL during the channel's
                               job, low period bits rebuilt across 0x10000
==============  =====  ==  ==  ========================================================

Synthesis of dgn_acq_engine alone for ASAP7 at the slow corner with a
2,444 ps clock gives these standard-cell counts per instance, macros
excluded:

==============================  ======  ======
Part                            Cells   Budget
==============================  ======  ======
dgn_acq_taps                    10,706
dgn_acq_replay                   2,427
dgn_acq_drain                    2,552
dgn_acq_capture                    713
dgn_acq_core, own logic            502
dgn_acq_sched                    3,090
dgn_acq_jobs                     1,607
dgn_acq_peaks                    1,732
dgn_acq_engine, own logic        1,136
dgn_acq_engine (all)            24,465  17,000
==============================  ======  ======

The engine meets the clock with 17 ps to spare by the layout estimate, and
exceeds its cell budget by 7,465 cells. The macros take 11,068 um2 (53
macros), 330 um2 less than with the base memory of the tap sums. With the
same synthesis settings the engine before the drain, tap and peak list
changes gave 23,295 cells (tap sums 8,898, drain 3,044, peak list 1,625).
The one squarer saves about 490 cells in the drain, whose accumulator
memory of 64 x 64 tiles also brings a ten-way read multiplexer. Clearing
the partial counters costs a gate on each of their 2,048 bits, about
1,800 cells more in the tap sums than the free-running counters with a
base memory. The peak list grew by about 110 cells, because its rank
registers take the candidate, the entry above and the entry below, where
the fixed slots took only the new cell.

The job file holds five 32 x 46 macros (412 um2), as before the request
slot moved into row 18. The scheduler lost about 350 cells when the phase
product and the code scale moved into the multiplier's adder. The job file
gained about 190 cells for the registered copy of channel_generation, the
request header flops, and the registered write word and field selects that
keep the bus decode off the macro pins.

The control of the engine was then reduced without a change at the ports
or in the macros. The scheduler holds 576 flops instead of 640, because
the schedule counter, the group start and the two record latches gave way
to the job's first period and the period after the latest group. The job
file keeps a flag and a tail for each channel instead of a flag and a
channel for each queue row, shares one lookup of channel_generation, and
loads its write row, word and selects every clock. The peak list lost
its threshold register and the rotation of its ranks, and keeps its
places and cell count only as wide as their ranges. The whole-block
synthesis (make synth) gives these cells, with the cells that synthesis
moves across the unit borders counted where they are placed:

==============================  ======  ======
Part                            Before  After
==============================  ======  ======
dgn_acq_sched                    3,080   2,872
dgn_acq_jobs                     1,587   1,007
dgn_acq_peaks                    1,763   1,626
dgn_acq_engine, own logic          814   1,182
dgn_acq_core                    17,155  17,233
dgn_acq_engine (all)            24,399  23,920
==============================  ======  ======

The engine's own logic grew because synthesis places the advance compare
and the handoff flags of the job file at the engine's top. Equivalent RTL
has given engine totals up to about 540 cells apart, so differences of
that size are not significant.

The datapath was reduced in the same way. The tap counters add
(w - 1) / 2 or its complement, so they are one bit narrower, the window
sums and the drain's window registers are gone, and a tap sum is one bit
narrower, which also saves two 32 x 46 macros (165 um2). The spilled row
is added one clock after its read, straight from the counters, so the
spill data register is gone. One adder of the replay forms the start
phase and then steps it. The drain reads each cell once and starts the
sum of its squares from the old energy, so the separate energy adder is
gone, and the first pair of a capture word clears the word register,
which is then the write data. The whole-block synthesis (make synth)
gives these cells:

==============================  ======  ======
Part                            Before  After
==============================  ======  ======
dgn_acq_taps                    10,953   9,758
dgn_acq_replay                   2,446   2,232
dgn_acq_drain                    2,451   1,995
dgn_acq_capture                    772     633
dgn_acq_core, own logic            533     543
dgn_acq_core                    17,155  15,161
dgn_acq_engine (all)            24,399  21,921
==============================  ======  ======

The engine still exceeds its budget of 17,000 cells by 4,921.
