dgn interface specification
===========================

dgn is a 16-channel GPS L5 baseband. It takes complex baseband samples at
40.92 Msps, correlates the data and pilot components of up to sixteen
channels with early, prompt and late replicas, closes the carrier and code
loops, searches code and Doppler cells, and reports everything through one
output FIFO that the host reads over APB.

This document is the contract at the block's ports and registers. A
reference model and a testbench can be written from it alone. Where two
requests can meet on one address or resource, the outcome is given, or the
order is stated to be free.

Parameters used below:

=========  ==============================================  ========
Symbol     Meaning                                         Value
=========  ==============================================  ========
L          code truncation length in chips (CODE_LENGTH)   16 to 10,230
N          samples per code period, N = 4L                 64 to 40,920
C          channels                                        16
=========  ==============================================  ========

Ports
-----

================  =====  =====  =========  ==========================================
Port              Dir    Width  Clock      Description
================  =====  =====  =========  ==========================================
fe_clk            in     1      .          front-end clock, 40.92 MHz
fe_rst_n          in     1      async      front-end reset, active low
core_clk          in     1      .          core clock, 409.2 MHz, also APB PCLK
core_rst_n        in     1      async      core reset, active low, also APB PRESETn
s_sample_valid    in     1      fe_clk     a sample is present
s_sample_i        in     4      fe_clk     in-phase sample, two's complement
s_sample_q        in     4      fe_clk     quadrature sample, two's complement
tic_in            in     1      async      measurement epoch from the timebase
s_apb_psel        in     1      core_clk   APB4 select
s_apb_penable     in     1      core_clk   APB4 enable
s_apb_pwrite      in     1      core_clk   APB4 write
s_apb_paddr       in     12     core_clk   byte address, bits 1:0 ignored
s_apb_pwdata      in     32     core_clk   write data
s_apb_pstrb       in     4      core_clk   write strobes
s_apb_pprot       in     3      core_clk   protection, ignored
s_apb_prdata      out    32     core_clk   read data
s_apb_pready      out    1      core_clk   transfer done
s_apb_pslverr     out    1      core_clk   transfer error
irq               out    1      core_clk   interrupt, active high level
================  =====  =====  =========  ==========================================

Both clocks come from one 10.23 MHz reference, so their ratio is exactly
ten, but their phase is unknown and the block treats them as asynchronous.

Sample port
~~~~~~~~~~~

A sample is taken on every rising edge of fe_clk at which s_sample_valid is
high. There is no ready signal. One sample per fe_clk is the nominal rate,
and the port keeps that rate indefinitely. Gaps (s_sample_valid low) are
allowed and simply delay the processing of the next sample. Every processed
sample advances every active channel by exactly one sample.

tic_in is sampled by fe_clk through a two-stage synchronizer. When tic_in
is low at fe_clk edge n-1 and high at edge n, the TIC is attached to the
first sample taken at edge n+3 or later. At most one TIC is attached to a
sample, and a TIC pulse must stay high for at least two fe_clk periods and
low for at least two before the next one. TICs that wait for the same
sample, while samples are held, are merged into one TIC, and TIC_OVERRUN
is not set.

Samples are counted from the core reset. The sample position is the count
modulo N, and the period count is the number of completed periods modulo
2^32. Records carry the low 16 bits of the period count.

Resets
~~~~~~

Each domain has its own reset. Both are asserted asynchronously at the pin
and released through a synchronizer, so a domain leaves reset on the third
rising edge of its clock after the pin is released. A port accepts no
transfer while the logic behind it is in reset. fe_rst_n must stay low for
at least eight fe_clk cycles, which the flush of the sample FIFO needs.
core_rst_n must stay low for at least two fe_clk cycles, so that a sample
that arrives as it falls is still dropped. At power-up both resets must be
asserted together, and core_rst_n must stay low until fe_rst_n has been
low for eight fe_clk cycles, so that the flush handshake starts from a
known state. Samples presented in the first four fe_clk cycles after a
core reset ends may be dropped. A TIC is ignored when the front end is in
reset at any of edges n-1 to n+2, that is while fe_rst_n is low and at
the first two edges after its release.

==============  ============================================================
Reset           Outcome
==============  ============================================================
core_rst_n      Every register, record and counter is cleared. s_apb_pready
                is low from the second core_clk edge after core_rst_n falls
                until the core leaves reset. An access whose setup phase
                comes before the core leaves reset is held and completes
                once it has, and the first access after the reset ends
                completes normally. Samples arriving during a core reset
                are dropped and are not counted.
fe_rst_n        Samples presented during the reset are dropped. Samples that
                were in flight in the crossing are flushed and never
                processed, at most the eight newest taken before the reset.
                Samples are taken again from the fourth fe_clk edge after
                fe_rst_n is released. Samples already past the crossing,
                such as those in the blanker's look-ahead, are kept and
                processed in order once later samples follow. The core
                keeps every channel, count and register, no channel is
                advanced, and the SAMPLE_GAP status bit is set.
Both            As a core reset.
==============  ============================================================

A sample is never processed twice and never processed out of order.

APB port
~~~~~~~~

The port is an APB4 slave. Accesses take at least two cycles and can be
extended by wait states. s_apb_pslverr is valid with s_apb_pready and marks
an access that had no effect. An access returns an error when:

- the address is not mapped;
- a write has s_apb_pstrb other than 4'b1111;
- a register is written that is read-only, or read that is write-only;
- a written value is illegal for its field (given with the register);
- FIFO_DATA is read while the output FIFO is empty (the read returns zero).

A read of an error-free address returns the register's value. Reserved bits
read as zero and ignore writes.

The longest access completes within 64 core clocks, whether or not samples
are arriving. Once the core is out of reset, accesses to global registers
complete in two cycles. An access to a unit window that gets no answer
within 64 clocks completes with an error. An access to a channel register
completes within 48 core clocks, whatever the channel or the loop processor
is doing.

Register map
------------

Addresses are byte offsets. All registers are 32 bits wide.

======================  ======  =====  =====================================
Window                  Offset  Size   Contents
======================  ======  =====  =====================================
Global                  0x000   0x100  identification, code, counters, FIFO,
                                       interrupt
Front end               0x100   0x100  blanking and histogram
Search                  0x200   0x100  acquisition job staging and status
Channel c               0x800   0x80   channel c = 0 to 15, at 0x800 + 0x80 c
======================  ======  =====  =====================================

Global registers
~~~~~~~~~~~~~~~~

==============  ======  ====  ========================================================
Register        Offset  Type  Fields
==============  ======  ====  ========================================================
ID              0x000   RO    0x4447_4E01
CAPABILITY      0x004   RO    [7:0] channels (16), [11:8] lanes (2), [16] engine built,
                              [17] aided reacquisition built
DATA_TAPS       0x010   RW    [12:0] first LFSR taps, [28:16] second LFSR taps
PILOT_TAPS      0x014   RW    as DATA_TAPS, pilot component
CODE_LENGTH     0x018   RW    [13:0] truncation length L, [29:16] short cycle S
SEC_DATA        0x01C   RW    [19:0] data secondary code, [28:24] length (1 to 20)
SEC_PILOT       0x020   RW    [19:0] pilot secondary code, [28:24] length (1 to 20)
CODE_NOMINAL    0x024   RW    [31:0] nominal code rate, reset 0x4000_0000
SAMPLE_POS      0x030   RO    [15:0] position of the latest processed sample
PERIOD_COUNT    0x034   RO    [31:0] period count of the latest processed sample
IRQ_STATUS      0x040   W1C   status bits, see Interrupt
IRQ_ENABLE      0x044   RW    enable mask, same layout as IRQ_STATUS
FIFO_THRESHOLD  0x048   RW    [11:0] output FIFO level threshold, reset 512
FIFO_DATA       0x050   RO    next output FIFO word, popped by the read
FIFO_LEVEL      0x054   RO    [11:0] words in the output FIFO
RECORD_DROPS    0x058   RW    [31:0] records dropped, saturating, any write clears
SAMPLE_DROPS    0x05C   RW    [31:0] samples lost to a full sample FIFO, saturating,
                              any write clears
DUMP_LOSSES     0x060   RW    [31:0] epoch dumps lost to overrun, saturating,
                              any write clears
==============  ======  ====  ========================================================

When a clearing write and a count meet in one cycle, RECORD_DROPS,
SAMPLE_DROPS and DUMP_LOSSES keep that count, and BLANK_COUNT loses it.

Reset values are 0 except for these:

==============  ============  ==========================================
Register        Reset         Meaning
==============  ============  ==========================================
CAPABILITY      0x0003_0210   16 channels, 2 lanes, the acquisition
                              engine, aided reacquisition
DATA_TAPS       0x18ED_1B00   L5 taps
PILOT_TAPS      0x18ED_1B00   L5 taps
CODE_LENGTH     0x1FFE_27F6   L = 10,230, S = 8,190
SEC_DATA        0x0A00_02B0   NH10
SEC_PILOT       0x1407_2B20   NH20
CODE_NOMINAL    0x4000_0000   a quarter chip per sample
FIFO_THRESHOLD  0x0000_0200   512 words
==============  ============  ==========================================

Every channel's CONFIG resets to 0x0000_0110 (SPACING 16, TP 1, every
switch off).

CODE_LENGTH is legal for 16 <= L <= 10,230 and S >= 1, and other values
return an error. The code registers, CODE_LENGTH and CODE_NOMINAL must only
be written while every channel is stopped and no search job runs. A write
at another time takes effect at once, and the records of a running channel
are undefined until its next handoff. The sample position counter wraps at
the first sample whose position would reach N under the new length.

Channel registers
~~~~~~~~~~~~~~~~~

Offsets are within the channel's window.

=================  ======  ====  =====================================================
Register           Offset  Type  Fields
=================  ======  ====  =====================================================
COMMAND            0x00    WO    [1:0] 1 handoff, 2 stop, 3 mode change; 0 is illegal
CONFIG             0x04    RW    see below
STATUS_INTERVAL    0x08    RW    [15:0] intervals between status records, 0 off
ARM_TIME           0x0C    RW    [15:0] sample position, [31:16] period (low bits)
INIT_CARRIER_RATE  0x10    RW    [31:0] carrier rate at the start, signed
INIT_CODE_RATE     0x14    RW    [31:0] code rate at the start, unsigned
INIT_CODE_PHASE    0x18    RW    [31:0] chip fraction at the start
INIT_DATA_STATES   0x1C    RW    [12:0] first LFSR, [28:16] second LFSR initial state
INIT_PILOT_STATES  0x20    RW    as INIT_DATA_STATES, pilot component
INIT_SECONDARY     0x24    RW    [4:0] data index, [12:8] pilot index at the start
RATE_CARRIER       0x28    RW    [31:0] carrier rate to apply, staged
RATE_CODE          0x2C    WO    [31:0] code rate; the write applies both rates
CHANNEL_STATUS     0x30    RO    [2:0] state, [7:4] generation, [8] lock,
                                 [9] missed arm, [10] loop late, [11] inverted,
                                 [12] pilot synchronized, [13] data synchronized,
                                 [14] command pending
PULLIN_CONFIG      0x34    RW    [7:0] FLL periods, [15:8] Costas periods,
                                 [17:16] fallback, [23:20] synchronization tries
SYNC_CONFIG        0x38    RW    [7:0] windows W (1 to 255), [15:8] margin in 1/16,
                                 [19:16] shift
SYNC_THRESHOLD     0x3C    RW    [31:0] energy threshold
CARRIER_COEF0      0x40    RW    [31:0] carrier filter coefficient c0, signed
CARRIER_COEF1      0x44    RW    c1
CARRIER_COEF2      0x48    RW    c2
CODE_COEF0         0x4C    RW    [31:0] code filter coefficient k0, signed
CODE_COEF1         0x50    RW    k1
CODE_COEF2         0x54    RW    k2 (reserved for a third-order code loop, unused)
CARRIER_AIDING     0x58    RW    [31:0] carrier rate aiding, signed, staged
CODE_AIDING        0x5C    RW    [31:0] code rate aiding, signed, staged
AIDING_COMMIT      0x60    WO    write any value: staged aiding becomes active
CUSUM_DRIFT        0x64    RW    [23:0] CUSUM drift in 2^-24 cycles
CUSUM_THRESHOLD    0x68    RW    [30:0] CUSUM threshold in 2^-24 cycles
LOCK_CONFIG        0x6C    RW    [11:0] phase lock threshold in 2^-12, [17:12] hits,
                                 [23:18] misses, [31:24] C/N0 minimum in dB-Hz
FLL_COEF           0x70    RW    [31:0] FLL gain f0, signed
PULLIN_COEF0       0x74    RW    [31:0] Costas filter coefficient p0, signed
PULLIN_COEF1       0x78    RW    p1
CN0_CONFIG         0x7C    RW    [7:0] intervals per estimate (0 off), [11:8] shift,
                                 [31:16] offset in 2^-4 dB, signed
=================  ======  ====  =====================================================

CONFIG fields:

=======  ===============  ============================================================
Bits     Field            Meaning
=======  ===============  ============================================================
[4:0]    SPACING          early-late spacing in 1/16 chip, 4 to 16 (0.25 to 1 chip)
[14:8]   TP               predetection interval in periods: 1, 2, 5, 10, 20, 30 ... 100
[17:16]  TRACK_MODE       0 pilot PLL with dual DLL, 1 dual carrier with CUSUM,
                          2 code only on the aided carrier, 3 illegal
[19]     START_PULLIN     1 starts in pull-in, 0 starts in track
[20]     RECORDS          1 emits a correlation record every interval
[21]     LOOP             1 closes the loops, 0 leaves the rates to RATE_CODE writes
[22]     CARRIER_AIDED    1 adds the carrier rate over 115 to the code rate
[23]     CARRIER_ORDER3   1 third-order carrier filter, 0 second-order
[24]     CODE_ORDER2      1 second-order code filter, 0 first-order
[25]     SYMBOLS          1 emits a soft symbol record every data symbol in track
=======  ===============  ============================================================

A CONFIG value with an illegal SPACING, TP or TRACK_MODE returns an error
and is not written. PULLIN_CONFIG's fallback is 0 pull-in again, 1 code
only, 2 aided reacquisition through the engine, 3 stop. CONFIG, the INIT registers, ARM_TIME and the LFSR
states are read when a handoff is carried out. Changing them later has no
effect on a running channel until its next handoff. The filter
coefficients are read by every loop job and can change at any time.
INIT_SECONDARY's indices must be below the lengths of their secondary
codes. SYNC_CONFIG resets to W = 0, which cannot be written, so a channel
must not reach NH sync before SYNC_CONFIG has been written.

Channel states, as reported in CHANNEL_STATUS and status records:

=====  ===========  ==============================================
Code   State        Activity
=====  ===========  ==============================================
0      Idle         stopped
1      Armed        waiting for the arm time
2      Pull-in      FLL, then Costas PLL, on half-period dumps
3      NH sync      searching the secondary code phases
4      Track        tracking in TRACK_MODE
5      Reacquire    coasting at its latest rates while an engine job runs
=====  ===========  ==============================================

Search and front-end registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==================  ======  ====  ==================================================
Register            Offset  Type  Fields
==================  ======  ====  ==================================================
BLANK_CONFIG        0x100   RW    [3:0] magnitude threshold (0 off), [23:8] hold samples
BLANK_COUNT         0x104   RW    [31:0] samples blanked, saturating, any write clears
HIST_WINDOW         0x108   RW    [31:0] samples per histogram window, 0 off
HIST_I0 to HIST_I8  0x140     RO  [31:0] samples with abs(I) = 0 to 8 in the last
                                  complete window, 4-byte stride
HIST_Q0 to HIST_Q8  0x170     RO  as HIST_I, for Q
JOB_BINS            0x200   RW    [15:0] first bin, signed, [23:16] bin count
JOB_BIN_STEP        0x204   RW    [15:0] bin step in Hz
JOB_BLOCKS          0x208   RW    [9:0] first block, [25:16] block count
JOB_COUNTS          0x20C   RW    [4:0] R, [15:8] M, [22:16] K (captures summed
                                  coherently per term, 1 in mode 0, up to 100 in mode 1)
JOB_THRESHOLD       0x210   RW    [31:0] detection threshold
JOB_CONTROL         0x214   RW    [1:0] mode (0 dual-component search, 1 pilot
                                  reacquisition), [4] stop on detection, [5] auto handoff,
                                  [11:8] channel, [20:16] NH phase, [27:24] scale shift
JOB_DATA_STATES     0x218   RW    as INIT_DATA_STATES
JOB_PILOT_STATES    0x21C   RW    as INIT_PILOT_STATES
JOB_REFERENCE       0x220   RW    [31:0] period count at which the NH phase and the
                                  first block hold
CAPTURE_THRESHOLD   0x224   RW    [4:0] requantization threshold, reset 4
JOB_PUSH            0x230   WO    write any value: push the staged job
JOB_CANCEL          0x234   WO    write any value: cancel the running and queued jobs
JOB_STATUS          0x238   RO    [3:0] queue level, [8] busy, [9] skip seen,
                                  [10] a push was refused by the job checks; bits 9
                                  and 10 clear on JOB_CANCEL
REACQ_CONFIG        0x240   RW    [3:0] blocks c (1 to 9), [15:8] M (1 to 255),
                                  [22:16] K (1 to 100), [27:24] scale shift;
                                  reset 0x000A_0102
REACQ_THRESHOLD     0x244   RW    [31:0] detection threshold of aided reacquisition
==================  ======  ====  ==================================================

A REACQ_CONFIG value with c, M or K outside its range returns an error and
is not written.

These windows belong to the acquisition engine, the blanker and the
histogram. Their behaviour is given in Acquisition and Front end below.

Interrupt
~~~~~~~~~

Every bit of IRQ_STATUS is set by an event and cleared by writing a one to
it. irq is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE.
When an event and a clearing write meet in one cycle, the bit stays set.

====  ===============  ===========================================================
Bit   Name             Set when
====  ===============  ===========================================================
0     FIFO_LEVEL       the output FIFO level is at or above FIFO_THRESHOLD
                       (set again on every cycle while it stays there)
1     FIFO_OVERFLOW    a record is dropped for lack of room
2     SEARCH_DONE      a search job ends
3     TIC_LATCHED      every observables record of a TIC has been written or dropped
4     LOCK_CHANGE      a channel gains or loses lock
5     STATE_CHANGE     a channel changes state
6     SAMPLE_OVERFLOW  a sample is lost to a full sample FIFO
7     SAMPLE_GAP       a front-end reset is seen by the core
8     DUMP_OVERRUN     an epoch finds the previous dump still pending
9     LOOP_LATE        a loop result reaches its lane after the epoch it was meant for
10    TIC_OVERRUN      a TIC arrives before the previous one is read out
11    MISSED_ARM       a handoff's arm time had passed when it was carried out
12    SEARCH_SKIP      the engine skipped a replay that could not finish in time
13    JOB_REFUSED      a search job was refused at its push
====  ===============  ===========================================================

Code generation
---------------

Each component (data and pilot) has two 13-bit Fibonacci LFSRs, A and B.
A state is a 13-bit value x[12:0]. The output bit is x[12]. One step is

  feedback = XOR over k of (x[k] AND taps[k]),  x' = {x[11:0], feedback}

The chip bit of chip index j is out(A_j) XOR out(B_j), and the chip value
is +1 for bit 0 and -1 for bit 1. At chip 0 both registers hold their
initial states. For 0 < j < L, A_j is the initial state of A when j = S,
and step(A_(j-1)) otherwise, and B_j is step(B_(j-1)). After chip L-1 the
code restarts at chip 0. A restarts only at j = S, so S >= L means no
short cycle within a period. For the L5 codes, the first LFSR has taps at
stages 9, 10, 12 and 13 (taps = 0x1B00), the second at stages 1, 3, 4, 6,
7, 8, 12 and 13 (taps = 0x18ED), L = 10,230 and S = 8,190.

The secondary code of a component is a sequence of its length, chip k
being bit k of its register. Chip k's value is +1 for bit 0 and -1 for
bit 1. For L5 the registers hold 0x2B0 (NH10, length 10) and 0x72B20 (NH20,
length 20). Tests use other codes too.

Tracking channel
----------------

A running channel keeps this state, advanced once per processed sample:

=============  ======  ==================================================
Field          Width   Meaning
=============  ======  ==================================================
phase          32      carrier phase in 2^-32 cycles, unsigned
cycles         32      whole carrier cycles, signed, wraps
carrier rate   32      signed, 2^-32 cycles per sample
fraction       32      chip fraction in 2^-32 chips, unsigned
chip           14      prompt chip index, 0 to L-1
code rate      32      unsigned, 2^-32 chips per sample
data index     5       data secondary index, 0 to data length - 1
pilot index    5       pilot secondary index, 0 to pilot length - 1
symbols        16      completed data secondary periods, wraps
=============  ======  ==================================================

For each sample (I, Q), in this order:

1. The carrier state k is phase[31:29]. The table gives (cos, sin) for k
   = 0 to 7 as (2, 1), (1, 2), (-1, 2), (-2, 1), (-2, -1), (-1, -2),
   (1, -2), (2, -1), which are the odd multiples of 22.5 degrees. The
   wiped sample is Iw = I cos + Q sin and Qw = Q cos - I sin.
2. The pilot sample is rotated by -90 degrees: Ip = Qw and Qp = -Iw. A
   pilot in phase lock lies on the positive I axis, as does a data symbol
   of value +1.
3. The prompt chip is chip index chip. The early chip is chip + 1 when
   fraction + 2^27 SPACING >= 2^32, and otherwise the prompt chip. The late
   chip is chip - 1 when fraction < 2^27 SPACING, and otherwise the prompt
   chip. Indices wrap modulo L. For every sample before the channel's first
   chip boundary after its start, chip - 1 stands for chip 0.
4. The twelve sums add the chip value times the sample: data E, P and L
   on (Iw, Qw) and pilot E, P and L on (Ip, Qp).
5. phase and cycles advance by the carrier rate. With the rate signed,
   (phase + rate) is formed in 34 bits, cycles adds its arithmetic shift
   right by 32 (-1, 0 or +1), and phase keeps its low 32 bits.
6. fraction advances by the code rate modulo 2^32. On a carry the chip
   index advances by one modulo L.
7. When the chip index wraps to 0 this sample is the epoch sample, and
   the steps under Epoch follow.

The sums are 22-bit two's complement. A period cannot overflow them.

Epoch
~~~~~

At the epoch sample the twelve sums, which include this sample, are
dumped and cleared. The dump carries the secondary chips of the period
that ended (data chip at data index, pilot chip at pilot index), the two
indices, the epoch sample's position and period count, and the generation.
Then the data index advances modulo its length, the symbol count advances
when the data index wraps to 0, and the pilot index advances modulo its
length. Finally the pending rates become the active rates, so the first
sample of the next period uses them. A rate change never changes phase,
cycles or fraction.

While the sequencer has a channel in pull-in, the channel also dumps at
the sample on which the chip index becomes L/2 (rounded down). Such a dump
carries the same secondary chips and indices as the full-period dump that
follows it. Its sums cover the first half of the period, and it clears
them, so the full-period dump then covers the second half. Secondary
indices, symbols and rates do not change at a half dump.

A lane delivers every dump to the sequencer within a small part of a
period in normal operation. Sixteen channels are served without a lost
dump at code lengths of 128 chips and more, in every state and with the
output FIFO full. A loop job takes at most 1,000 core clocks, so the
loop results of sixteen channels reach their lanes before the next epoch
at code lengths of 430 chips and more. A loop job still waiting for the
loop processor when the channel's next full-period dump arrives is
dropped with its periodic status record, and LOOP_LATE is set, which
happens only below 430 chips. If delivery is held off past the channel's
next epoch, a dump can be lost. Each lost dump sets DUMP_OVERRUN and
counts in DUMP_LOSSES, the dumps that are delivered keep their order,
and which of the held dumps is lost depends on the lane's buffering.

Start and stop
~~~~~~~~~~~~~~

A handoff writes the channel's start values: phase 0, cycles 0, fraction
INIT_CODE_PHASE, chip 0, LFSRs at their initial states, secondary indices
from INIT_SECONDARY, symbols 0, sums 0, and both the active and pending
rates from INIT_CARRIER_RATE and INIT_CODE_RATE. The channel then waits
for the first sample whose position equals ARM_TIME[15:0] and whose period
count's low 16 bits equal ARM_TIME[31:16]. That sample is the first the
channel processes. If, when the handoff is carried out, the arm time has
passed, the channel does not start: the handoff reports a missed arm. The
arm time has passed when (current period - ARM period) modulo 2^16 is
from 1 to 32,767, or the periods are equal and the current position is
at or past ARM position, where current means the latest processed sample.
Before the first processed sample the current period is 0 and no
position has passed, so an arm time in period 0 waits. Otherwise the channel waits, for up to 32,768 periods.

A stop ends the channel before its next sample and cancels any dump not
yet delivered. Every handoff and every stop advances the channel's 4-bit
generation number. A dump, loop job or search result stamped with an
older generation is discarded wherever it is found, so nothing in flight
from before a handoff or stop reaches the channel after it.

Meeting requests
~~~~~~~~~~~~~~~~

=============================================  ===========================================
Requests                                       Outcome
=============================================  ===========================================
TIC, epoch and rate change on one sample       The TIC fields hold the state used for that
                                               sample (before its update). The epoch's
                                               dump includes the sample. The new rate is
                                               used from the next sample on.
Host RATE_CODE write and the channel's epoch   A write that completes on APB before the
                                               frame of the epoch sample begins is applied
                                               at that epoch. One that completes after
                                               that frame ends is applied at the next.
                                               Within that frame the order is free.
Loop result and the next epoch                 A result computed from an interval that
                                               ended at epoch e is applied at the next
                                               epoch e+1 in normal operation. If it is
                                               written after epoch e+1, it is applied at
                                               e+2 and LOOP_LATE is set. A job dropped
                                               as given under Epoch has no result.
Host RATE_CODE write and a loop result         Both write the pending rates. The later
                                               write wins, and their order is free.
Handoff or stop while a dump, loop job or      The in-flight item carries the old
search job of the channel is in flight         generation and is discarded. No record of
                                               the old generation is emitted after the
                                               handoff's Armed status record.
A command and a loop job of the same channel   The job either stands in full, its periodic
                                               record ahead of the command's outcome, or
                                               is discarded whole, leaving no loop state,
                                               rate or result. Which of the two happens is
                                               free.
Handoff while the channel runs                 The channel stops first, then arms, with
                                               one Armed status record.
Automatic handoff and a host command to the    Each is a handoff or stop, carried out in
same channel                                   turn. An automatic handoff formed with an
                                               older generation than the channel holds when
                                               it is carried out is dropped. Which of the
                                               two is carried out first is free when they
                                               arrive within one clock.
A channel's reacquisition request and host     The request starts once no job runs or
jobs                                           drains, before any queued host job, except
                                               that a host job at the head of the queue
                                               is taken after at most one channel job.
                                               The host queue keeps its order, and a full
                                               queue does not hold the request back.
Commands to one channel back to back           They are carried out in order. An APB
                                               write to COMMAND completes when the command
                                               has been written, within 48 clocks, and
                                               sets CHANNEL_STATUS[14]. The bit clears
                                               when every command written has been
                                               carried out. A channel holds two commands
                                               not yet carried out. A COMMAND write while
                                               two are pending waits for one of them to be
                                               carried out, and returns an error without
                                               being written if none is within 36 clocks.
                                               Its outcome (state, generation, missed
                                               arm) shows in CHANNEL_STATUS within
                                               1,000 core clocks.
=============================================  ===========================================

Loop processor
--------------

When LOOP is set, each predetection interval ends with a loop job, unless
the job is dropped as given under Epoch. The job
computes the discriminators, filters and new rates exactly as below, and
writes the new rates as the channel's pending rates. A channel's loop
state is the carrier integrators w1c and w2c and the code integrator w1d,
all signed 32-bit. Multiplication results are exact. x >>> s is the
arithmetic shift right, which rounds toward minus infinity. sat32 clamps
to the signed 32-bit range.

Coherent sums
~~~~~~~~~~~~~

Each full-period dump of a tracking channel is multiplied by its secondary
chip values: the six pilot sums by the pilot chip, the six data sums by
the data chip. The interval is TP periods long. Its first period is the
first period of the channel, counting from the one that begins at its
start sample, whose data index is a multiple of min(TP, 10). Intervals
then follow one another with no gap. The pilot sums cover the whole interval. The data sums
cover its last min(TP, 10) periods, which form one data symbol or an
aligned part of one. Coherent sums are signed 32-bit.

The twelve coherent sums are named PEI, PEQ, PPI, PPQ, PLI, PLQ for the
pilot and DEI to DLQ for the data, in that order.

Carrier discriminator
~~~~~~~~~~~~~~~~~~~~~

The pilot phase error ec, in 2^-24 cycles, is a 16-iteration CORDIC
atan2(PPQ, PPI). With x = PPI and y = PPQ sign-extended to 34 bits:

- if x < 0, z = +2^23 when y >= 0 and -2^23 when y < 0, and x and y are
  negated; otherwise z = 0;
- for i = 0 to 15, with d = +1 when y >= 0 and -1 when y < 0:
  x' = x + d (y >>> i), y' = y - d (x >>> i), z' = z + d A[i];
- ec = z after the last iteration.

A[0..15] = 2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
10430, 5215, 2608, 1304, 652, 326, 163, 81, which are atan(2^-i) in
2^-24 cycles, rounded.

Code discriminator
~~~~~~~~~~~~~~~~~~

The dual-component dot-product discriminator ed is the ratio

  num = (PEI - PLI) PPI + (PEQ - PLQ) PPQ + (DEI - DLI) DPI + (DEQ - DLQ) DPQ
  den = PPI^2 + PPQ^2 + DPI^2 + DPQ^2

taken on the twelve sums shifted right by s, where s >= 0 is the smallest
shift for which every shifted sum lies in [-32768, 32767]. If den is zero,
ed = 0. Otherwise a 16-iteration linear CORDIC gives ed in 2^-16 units:
z = 0, y = num, x = den, and for i = 0 to 15, with d = +1 when y >= 0
and -1 otherwise, y' = y - d (x >>> i) and z' = z + d 2^(16-i). ed is
the final z, which lies within plus or minus 2^17 - 1. For a code error
of t chips inside the linear region ed is close to 2t 2^16.

Filters and rates
~~~~~~~~~~~~~~~~~

With tj = (cj ec) >>> 32 for the carrier coefficients c0 to c2 and
uj = (kj ed) >>> 32 for the code coefficients:

=================  ================================================================
Filter             Update
=================  ================================================================
Carrier, order 2   w1c = sat32(w1c + t1), out_c = sat32(w1c + t0)
Carrier, order 3   w2c = sat32(w2c + t2), w1c = sat32(w1c + w2c + t1),
                   out_c = sat32(w1c + t0)
Code, order 1      out_d = sat32(w1d + u0)
Code, order 2      w1d = sat32(w1d + u1), out_d = sat32(w1d + u0)
=================  ================================================================

Each update uses the values already updated on its left, and each sum is
formed exactly before it is clamped. Then

  carrier rate = sat32(carrier aiding + out_c)

  code rate = clamp to [0, 2^32 - 1] of (CODE_NOMINAL + code aiding
  + aid + out_d), with aid = (carrier rate x 37,347,542) >>> 32 when
  CARRIER_AIDED is set and 0 otherwise.

37,347,542 is 2^32 / 115 rounded, the ratio of the L5 carrier to the chip
rate. In code-only mode the carrier rate is the carrier aiding and the
carrier filter is not updated.

At a handoff the loop state is set so that the start rates are continuous:
w2c = 0, w1c = sat32(INIT_CARRIER_RATE - carrier aiding), and w1d =
sat32(INIT_CODE_RATE - CODE_NOMINAL - code aiding - aid0), where aid0 is
(INIT_CARRIER_RATE x 37,347,542) >>> 32 when CARRIER_AIDED is set and 0
otherwise. The active aiding values are kept across handoffs. An
AIDING_COMMIT copies both staged values to the active ones, and a job that
starts after the commit completes on APB uses them.

Dual carrier with CUSUM
~~~~~~~~~~~~~~~~~~~~~~~

TRACK_MODE 1 combines the pilot's four-quadrant error with the data's
two-quadrant error, which jumps by half a cycle whenever the carrier
error crosses a quarter cycle. A CUSUM step test on the difference finds
those jumps and corrects them. All angles are in 2^-24 cycles, and
wrap(v) maps v into [-2^23, 2^23) modulo 2^24.

1. ep = atan2(PPQ, PPI), as for TRACK_MODE 0.
2. The data prompt is folded into the right half plane: (x, y) = (DPI,
   DPQ) when DPI >= 0 and (-DPI, -DPQ) otherwise, and ea = atan2(y, x).
3. ed = wrap(ea + h), where h is the channel's correction, 0 or 2^23.
4. dd = wrap(ed - ep). With drift D = CUSUM_DRIFT and threshold H =
   CUSUM_THRESHOLD, gp = max(0, gp + dd - D) and gn = max(0, gn - dd - D),
   each clamped to 2^31 - 1.
5. If gp >= H or gn >= H, h is toggled between 0 and 2^23, gp = gn = 0,
   and ed and dd are formed again with the new h.
6. ec = ep + (dd >>> 1) when abs(dd) < 2^21, and ec = ep otherwise, so
   the pilot alone steers the carrier while the data disagrees. ec is
   the mean of the two errors, taken across the half-cycle wrap.

ec then drives the carrier filter as in TRACK_MODE 0, and the code loop is
unchanged. gp, gn and h are cleared at every handoff and fallback.

Pull-in
~~~~~~~

A handoff with START_PULLIN set starts the channel in Pull-in. The lane
then dumps at the half period too (see Epoch), and the half dump clears
the sums, so each period gives a first half and a second half with the
same secondary chip and data symbol. No secondary chip is wiped in
pull-in. Each period ends with one loop job of the channel, a FLL job for
the first FLL periods (PULLIN_CONFIG[7:0]) and a Costas job for the next
Costas periods (PULLIN_CONFIG[15:8]). The channel then goes to NH sync
and the half dumps stop. A half dump that the lane still makes after the
last pull-in period is added to the full-period dump that follows, so
every NH sync Costas job uses the whole period, and the secondary code
search takes the full-period dump's prompts alone. With both counts at 0 the channel enters Pull-in
and NH sync on the same sample, with a status record for each, and makes
no half dump.

A FLL job uses the prompt sums of the two halves, (PI1, PQ1, DI1, DQ1)
and (PI2, PQ2, DI2, DQ2). They are shifted right by the smallest s >= 0
for which all eight lie in [-16384, 16383]. Then

  cross = (PI1 PQ2 - PI2 PQ1) + (DI1 DQ2 - DI2 DQ1)
  dot   = (PI1 PI2 + PQ1 PQ2) + (DI1 DI2 + DQ1 DQ2)

and ef = atan2(cross, dot) is the carrier phase gained over half a period,
four-quadrant, so the range is plus or minus one cycle per period. The
carrier integrator becomes w1c = sat32(w1c + ((f0 ef) >>> 32)) with f0
= FLL_COEF, and the carrier rate is sat32(carrier aiding + w1c).

A Costas job takes the full-period pilot prompt folded as in step 2 of
the CUSUM above, ec = atan2(y, x), and runs a second-order filter with
p0 = PULLIN_COEF0 and p1 = PULLIN_COEF1: w1c = sat32(w1c + ((p1 ec) >>>
32)) and the carrier rate is sat32(carrier aiding + sat32(w1c + ((p0 ec)
>>> 32))).

FLL and Costas jobs run the code loop as a TRACK job does, on the twelve
full-period sums (first half plus second half) with no secondary chip
wiped, which the dot-product discriminator does not need. w2c is left
unchanged.

NH sync
~~~~~~~

In NH sync each period gives one Costas job, as in pull-in but on
full-period dumps, and its dump feeds the secondary code search of both
components. Periods are counted from k = 0, the first full period in NH
sync. For the pilot, with length Lp, hypothesis j (0 to Lp - 1) states
that period k has pilot index (j + k) mod Lp. Its running sum adds the
period's PPI times the value of that index's chip. At the period where
its index is Lp - 1 the hypothesis closes a window: the sum is shifted
right by SYNC_CONFIG[19:16], clamped to [-32768, 32767], squared, added
to the hypothesis's energy (clamped to 2^32 - 1) and cleared. A
hypothesis's first close only clears its sum, so every energy holds
whole windows. The data search does the same on DPI with the data code
and its length Ld.

After (W + 1) L periods, where W is SYNC_CONFIG[7:0] and L the
component's length, every hypothesis holds W windows and the component
decides. The best hypothesis has the largest energy (the lowest j among
equals), the second best the largest of the others. The best is
accepted when its energy is at least SYNC_THRESHOLD and 16 times its
energy is at least the margin (SYNC_CONFIG[15:8]) times the second
energy. Otherwise every hypothesis is cleared, k restarts at 0 and the
component tries again. A component that fails its tries
(PULLIN_CONFIG[23:20], 0 for no limit) counts as a loss of lock.

When a component is accepted in the period with count k, its index in
the period after the next epoch is (j + k + 2) mod L. The sequencer
sends that index to the lane, which takes it at the channel's next epoch
in place of the usual advance. An index that reaches the lane after that
epoch is taken at the following one, advanced by one more period, and
sets LOOP_LATE. For the pilot, the channel is inverted
when the last window of the accepted hypothesis had a negative sum, and
every later pilot and data sum of the channel is negated before use,
except in a data try already under way. A data try keeps for all its
periods the inversion that the channel had at its first period (k = 0),
so a pilot accepted inverted during a data try negates the data search's
sums from the next try on.
Once both components are accepted, the channel goes to Track in
TRACK_MODE at the epoch that takes the last corrected index, after that
dump's Costas job, and the first interval follows the alignment rule of
Coherent sums. The symbol count counts advances of the data index from
Ld - 1 to 0; a corrected index never counts as one.

Pull-in and NH sync jobs run whether or not LOOP is set. Lock, C/N0,
correlation records and soft symbols come from Track only. Entering
Pull-in clears the synchronized and inverted bits and the lock.

Lock and C/N0
~~~~~~~~~~~~~

Every TRACK job measures phase lock on its pilot prompt, shifted by s as
for the code discriminator: with a = PPI^2 and b = PPQ^2, the job is a
hit when (a - b) 2^12 >= T (a + b), where T = LOCK_CONFIG[11:0], and
the latest C/N0 is at least LOCK_CONFIG[31:24] dB-Hz (C/N0 / 16 rounded
down). An unlocked channel locks after LOCK_CONFIG[17:12] hits in a row,
and a locked one loses lock after LOCK_CONFIG[23:18] misses in a row. A
count of 0 turns that change off, so with the reset LOCK_CONFIG a channel
never locks. The job updates the C/N0 estimate first and then
tests lock against it.

The C/N0 estimate uses the moments of the pilot prompt power over N =
CN0_CONFIG[7:0] TRACK jobs (FLL and Costas jobs neither add to it nor
change it). CN0_CONFIG is read by every TRACK job, so an estimate closes
when its count reaches the N then in force, and D uses that N. A handoff
sets the estimate to 0 and clears S2, S4 and the
job count; a fallback or mode change clears S2, S4 and the count and
keeps the estimate. While N is 0 no estimate is made and the sums stay
cleared. Each job adds P = u^2 + v^2, where u and v are PPI
and PPQ shifted right by CN0_CONFIG[11:8] and clamped to [-2048, 2047],
to S2 and P^2 to S4. After N jobs, D = 2 S2^2 - N S4. When D <= 0 the
estimate is 0. Otherwise r = floor(sqrt(D)) and e = S2 - r. When e <= 0
the estimate is 65535. Otherwise

  estimate = clamp to [0, 65535] of (((lg(r) - lg(e)) x 49321) >>> 18)
             + CN0_CONFIG[31:16]

in 2^-4 dB-Hz, and S2 and S4 restart. lg(v) for v >= 1 is 256 p + G[m],
where p is the position of the leading one, m the six bits below it
(padded with zeros), and G[m] = round(256 log2(1 + m/64)). The offset
holds -10 log10 of the interval length in seconds, computed by the host.

A lock change, like a state change, writes a status record and sets
LOCK_CHANGE, except that a loss of lock in Track writes only the record
of the fallback that it takes. A handoff or a stop clears the lock
without LOCK_CHANGE, so the Armed and Idle records show lock 0. A mode
change clears it as a fallback does, and sets LOCK_CHANGE when the channel
was locked.

Fallback and mode change
~~~~~~~~~~~~~~~~~~~~~~~~

A channel in Track that loses lock, or whose synchronization fails, takes
its fallback (PULLIN_CONFIG[17:16]): pull-in again from its current rates
(0), code-only tracking on the aided carrier (1), aided reacquisition
through the engine (2), or a stop (3). A fallback advances the
generation like a handoff, clears the coherent sums, the hypotheses, the
CUSUM and the lock (a lock lost this way sets LOCK_CHANGE without a
record of its own), keeps the loop integrators and the lane's phases, and
writes a status record with the new state. A fallback or mode change
takes effect from the first period that begins after it, and dumps of
the period under way are dropped. A fallback to a stop ends the channel
as a stop does. A COMMAND of 3 (mode change) makes a
running channel read CONFIG again, as at a handoff, and move as a
fallback does: to pull-in when START_PULLIN is set, and otherwise to
Track in the new TRACK_MODE with its secondary indices as they are. A
mode change of a channel that is not running has no effect and writes no
record.

Aided reacquisition
~~~~~~~~~~~~~~~~~~~

Fallback 2 puts the channel in Reacquire, where the lane coasts on the
channel's aiding. Every full-period dump of the channel in Reacquire
gives one coast job, a loop job in code-only mode on twelve zero sums.
Its discriminators are zero, so it writes the carrier rate sat32(carrier
aiding) and the code rate of Filters and rates with out_d = w1d, and
those rates are applied at the next epoch as any loop result is. The
active aiding is that of the job, so an AIDING_COMMIT completed in
Reacquire takes effect from the next coast job. The Reacquire status
record carries the deciding job's rates. A coast job gives no status
record, lock change or fallback, does not count towards STATUS_INTERVAL, and the channel gives no correlation
record or soft symbol in this state. A RATE_CODE write applies to the
lane as for any running channel until the next coast job, and does not
change the reacquisition job. A channel that falls back from NH sync,
because its synchronization failed, has no valid pilot index, so it takes
fallback 0 in place of fallback 2. A channel in Track has one, whether it
came through NH sync or was handed off straight into Track with its
INIT_SECONDARY. The sequencer asks the engine for one pilot
reacquisition job, formed from the first full-period dump of the channel
in Reacquire at which the engine's channel request slot is free (a dump
that finds it taken leaves the request to the next one). With p the
dump's epoch position, P its period count and n its pilot index:

- q = p + 1 is the position of the first sample of the next code period,
  which lies in period Q = P, or q = 0 and Q = P + 1 when p + 1 = N.
- The job's reference period is Q, its NH phase is (n + 1) modulo the
  pilot length, and o = floor(q / 2) is the replica's half-chip offset at
  Q.
- Its one bin has the channel's carrier rate r (that of the Reacquire
  status record), so the request arithmetic of Acquisition uses rate =
  2 r, and no bin frequency is formed.
- Its blocks are the R = min(c, B) consecutive signed block numbers from
  k0 = floor((o + 32 - 32 R) / 64), where B = ceil(2L / 64), so the replica
  lies in the middle of the window. A block number below 0 or a cell at
  or past 2L is not wrapped into the code: its start is formed by the
  request arithmetic as it stands, so the wrap count w and the NH index
  follow it across the code end.
- c and L are read when the request reaches the engine, and K, M, the
  scale shift and the threshold of REACQ_CONFIG and REACQ_THRESHOLD when
  the engine takes the job. The mode is 1 with stop
  on detection, and the LFSR states are the channel's INIT_DATA_STATES
  and INIT_PILOT_STATES at the request, so the host must not stage other
  states there while the channel can fall back to 2.

The request waits until the engine has no job running or draining, and
then starts ahead of the host's queued jobs, except that a host job
waiting at the head of the queue is taken after at most one channel job.
Requests of several channels are taken one at a time, and every channel
that waits is served before any channel is served twice. Their order is
otherwise free. The engine checks the job when it takes it, by the job checks
of Acquisition with L at that moment. A job that fails them sets the
JOB_REFUSED interrupt bit (not JOB_STATUS[10], which counts host pushes),
writes no record, sets no SEARCH_DONE and ends as an undetected job.
While a channel job runs JOB_STATUS[8] is set, and JOB_STATUS[3:0] counts
host jobs only. With R = min(c, B) the period budget always holds, so
only a change of L between the request and the take can cause this.

The job writes a peak list record with SOURCE set to the channel and with
the generation the job was formed with in word 1 [3:0]. A detected job
hands the channel off as given under Automatic handoff, so the channel
goes through Armed to Pull-in. A job that ends without detection stops
the channel as a COMMAND of 2 does, with an Idle status record.

A stop, handoff or mode change of a channel in Reacquire advances its
generation, and a request or job formed with an older generation is
dropped wherever it is: a job not yet started never starts, a running one
stops without a record, SEARCH_DONE or handoff, and a handoff already on
its way is discarded by the sequencer. The engine compares a running
channel job with its channel's generation on every clock, so the first
advance drops it and no wrap of the 4-bit number can bring it back. A job
whose peak list record has begun is no longer dropped: its record
completes, and its handoff goes to the sequencer's generation check.
JOB_CANCEL does not affect a channel's request or job.

Channel jobs and automatic handoffs are not corrected for a sample gap.
After SAMPLE_GAP the host stops the channels it wants to restart.

Records
-------

Every record begins with a header word, followed by LENGTH payload words.

=======  ========  ==========================================================
Bits     Field     Meaning
=======  ========  ==========================================================
[31:28]  TYPE      1 correlation, 2 soft symbol, 3 observables, 4 status,
                   5 peak list
[27:23]  SOURCE    channel 0 to 15, or 31 for a search job of the host
[22:16]  LENGTH    payload words
[15:0]   SEQUENCE  number of records written to the output FIFO before this one,
                   modulo 2^16, counted from the core reset
=======  ========  ==========================================================

A record is written whole or dropped whole. A record that does not fit in
the free space of the output FIFO is dropped, RECORD_DROPS counts it and
FIFO_OVERFLOW is set. A dropped record does not use a sequence number.
Records of one channel and type, and peak lists, keep their order.
Records come from three sources: the channel sequencer (correlation, soft
symbol and status records), the measurement latch (observables records)
and the acquisition engine (peak lists). A record is never interleaved
with another. When records of more than one source are waiting, the
sources are served in rotation in that order, beginning with the source
after the one served last, so each waiting source is served before any
other is served twice. After a core reset the channel sequencer comes
first.

Correlation record, TYPE 1, LENGTH 14, one per interval when RECORDS is set:

======  ===================================================================
Word    Contents
======  ===================================================================
1       [31:16] period of the interval's last epoch, [15:0] its position
2       [6:0] TP, [11:8] generation, [20:16] data index and [28:24] pilot
        index of the interval's last period
3-14    the twelve coherent sums PEI, PEQ, PPI, PPQ, PLI, PLQ, DEI, DEQ,
        DPI, DPQ, DLI, DLQ
======  ===================================================================

Soft symbol record, TYPE 2, LENGTH 2, one per data symbol of a channel in
Track with SYMBOLS set: word 1 is [31:16] period of the symbol's last
epoch and [15:0] the number of soft symbol records of the channel since
its last handoff or fallback, before this one; word 2 is the sum of DPI
times the data chip value (negated for an inverted channel) over the
symbol's Ld periods, data index 0 to Ld - 1, signed. Only whole symbols
seen in Track are reported.

Observables record, TYPE 3, LENGTH 6, one per channel active on the TIC
sample, in channel order:

======  ===================================================================
Word    Contents
======  ===================================================================
1       [31:16] period and [15:0] position of the TIC sample
2       [13:0] chip, [20:16] data index, [28:24] pilot index
3       fraction
4       phase
5       cycles
6       [15:0] symbols, [19:16] generation
======  ===================================================================

The fields hold the channel's state as used for the TIC sample. The
measurement latch reads every channel for one TIC before it accepts the
next. A TIC that arrives earlier is ignored and sets TIC_OVERRUN. When
the records of a TIC are all written or dropped, TIC_LATCHED is set. A
TIC with no channel active writes no record and sets TIC_LATCHED.

Status record, TYPE 4, LENGTH 4:

======  ===================================================================
Word    Contents
======  ===================================================================
1       [31:16] period, [2:0] state, [7:4] generation, [8] lock,
        [9] missed arm, [10] loop late
2       carrier rate
3       code rate
4       [15:0] C/N0 in 2^-4 dB-Hz, zero until the first estimate
======  ===================================================================

A status record is written on every state change, and after every
STATUS_INTERVAL-th loop job of a channel. A channel counts its loop jobs
since its last periodic record, and a job that brings the count to
STATUS_INTERVAL or more writes a record and restarts the count. While
STATUS_INTERVAL is 0 the count stays at 0. The records of one channel, in order, for a handoff that starts on
time in track are: Armed, with the initial rates; Track, with the initial
rates and the period of the first sample; then the periodic records, whose
period is that of the interval's last epoch and whose rates are those
their loop job wrote. A handoff of a running or armed channel gives one
Armed record and no Idle record. A missed arm gives Armed, then Idle with
the missed arm bit, which stays set in CHANNEL_STATUS until the next
handoff. A stop of a running or armed channel gives Idle, and a stop of
an idle channel advances the generation and gives no record. The period
field of an Armed record, and of an Idle record after a stop or a missed
arm, is the period count when the event was handled, so only their order
is defined. An Idle record carries the rates of the channel's latest
status record, or those of a RATE_CODE write made after it.

The record of a state change that a loop job decides (NH sync, Track, a
fallback) carries the period of the last epoch of that job's interval,
and a mode change's record the period count when it was handled. When
one loop job writes both its periodic record and a state change, the
periodic record comes first and shows the state before the change. A
RATE_CODE write while the channel is Armed sets its pending rates, which
the first epoch applies, and the Track or Pull-in record at the arm
sample carries them.

Peak list record, TYPE 5, LENGTH 12: word 1 holds [3:0] job number (the
generation for a channel's reacquisition job) and [4] detected, word 2 the period count at the start of the last group,
word 3 the noise floor, word 4 the number of captures, and words 5 to 12
four peaks in decreasing energy, each as [31:16] bin and [15:0] offset in
half chips, then the energy. A peak's bin is its number within the job (0
to the bin count - 1), and its offset is the half-chip offset at the
job's reference period. Missing peaks are all zero.

Output FIFO
~~~~~~~~~~~

The output FIFO holds 1,024 words. A read of FIFO_DATA returns and pops
the oldest word. Reading an empty FIFO returns zero with an error and pops
nothing. A record becomes readable as soon as its header is written, and
its remaining words follow within LENGTH core clocks.

Front end
---------

The blanker compares max(abs(I), abs(Q)) of every sample with the
threshold. A sample that reaches it, and every sample up to the hold
count after the last one that did, is replaced by zero for the lanes and
the engine. The blanker looks four samples ahead, so the four samples
before a blanked one are also zeroed. BLANK_COUNT counts zeroed samples.
When a sample is framed, it and the four samples after it are compared
with the threshold then in force, and the hold counts from the frame of
the sample that reached it. While the threshold is 0 no sample is zeroed,
a hold under way included, but the look-ahead delay stays.

The histogram counts abs(I) and abs(Q) of the samples after blanking over
HIST_WINDOW samples, then copies the counts to HIST_I and HIST_Q and
starts the next window. Each HIST register returns its count from the
latest complete window, so reads around the end of a window can come
from two windows. A
write to HIST_WINDOW clears the running counts and starts a new window,
and the last complete window stays readable.

Acquisition
-----------

The capture adds pairs of samples, giving two samples per chip, and
requantizes I and Q to +-1 or +-3: a sum whose magnitude reaches
CAPTURE_THRESHOLD becomes +-3, any other +-1, with the sum's sign (zero
counts as positive). A pair is requantized with the CAPTURE_THRESHOLD
in force when its second sample is captured.

A search job covers bins (first bin, step, count) and 32-chip offset
blocks (first block, count) of the code period captured at two samples per
chip. Each (bin, block) pair is replayed R times per period at most. Each
group of R pairs is replayed on M consecutive captures, so every cell gets
exactly M noncoherent terms. K > 1 periods are summed coherently per term
in pilot reacquisition. A job is refused at its push when R (max(2L, D) +
63 + 64) exceeds 40 L, where D is the drain of one replay's 64 cells, 264
clocks in either mode. A job's NH phase and first block hold at its
reference period. When the job starts later, both are advanced by the
periods that have passed, the code start by the bin's code Doppler and the
NH phase by one per period. JOB_REFERENCE must not be later than the
period of the job's first capture. Because period counts wrap, this means
that the first capture's period count less JOB_REFERENCE, modulo 2^32, is
below 2^31. A job takes its first capture in a period that begins after
the job starts. One more than a PERIOD_COUNT read before the push
therefore meets this unless the first capture comes more than 2^31 periods
after the read. Within a replay the NH index steps at every crossing of
the capture boundary, so an offset that drifts across the boundary keeps
the right secondary chip. The peak list and the noise floor leave out the
offsets past the code end. In mode 0 the replay joins the tail of one code
period to the head of the next, so a cell whose period spans a change of
secondary chip or data symbol loses energy, all of it at mid-capture, and
a signal can be missed at small M. Mode 1 with the NH phase has no such
loss.

A job's number is the count of pushes before its own that were not
answered with an error, refused ones included, modulo 16, so the first job
after a core reset is number 0. A job is checked at its push and refused
(JOB_REFUSED, no record) by the rules of the acquisition document's job
checks, among them R of 0, above 19 or above the period budget, K above 1
in a dual-component search and a mode of 2 or 3. A cell enters the peak
list only when its energy is strictly above JOB_THRESHOLD, and among equal
energies the earlier cell stays. The job is detected when its peak list is
not empty. Samples read after the capture wrap belong to the previous code
period and take the previous secondary index. A cancelled job writes no
record and sets no SEARCH_DONE. The queue holds up to 15 waiting jobs.

A job's cells are counted from its first cell, 64 times its first block.
A cell 2L or more above the first cell is a duplicate and is left out of
the peak list and the noise floor, and peak offsets are reported modulo
2L. For a host job, whose first block is 0 or more, this leaves out the
same cells as before whenever the first block is 0. A host job's number
counts host pushes only, and a channel's reacquisition job (see Aided
reacquisition) has none.

Automatic handoff
~~~~~~~~~~~~~~~~~

A host job with JOB_CONTROL[5] set hands channel JOB_CONTROL[11:8] off
from its best peak when it ends detected. The handoff is dropped if the
channel's generation advances at any time between the job's push and the
moment the handoff is carried out, however many times it advances. A job
that ends without detection, or is cancelled before its record begins,
hands nothing off. A channel's reacquisition job hands off in the same
way.

The handoff uses the best peak (bin b, offset o as reported), the bin's
rate and code Doppler D from the request arithmetic, the job's own
reference period (JOB_REFERENCE at its push for a host job, Q for a
channel's job), and p_last, the period of the last capture of the job's
last group (word 2 of its record plus K M - 1):

==================  ================================================================
Register            Value written
==================  ================================================================
INIT_CARRIER_RATE   r = rate >>> 1, the carrier rate per sample
INIT_CODE_RATE      CODE_NOMINAL + ((r x 37,347,542) >>> 32), clamped to
                    [0, 2^32 - 1]
INIT_CODE_PHASE     0
ARM_TIME            [15:0] 2 a, [31:16] the low 16 bits of Pa = p_last + 8
INIT_DATA_STATES    the job's data LFSR states
INIT_PILOT_STATES   the job's pilot LFSR states
==================  ================================================================

Here t = (Pa - the job's reference period) modulo 2^32 and a = floor(o +
1/2 - t D / 2^32) modulo 2L, the offset o projected to the arm period and
rounded to the nearest half chip, as the start of a request is. The eight
periods of lead cover the last replays, the handoff arithmetic and a
command to the channel ahead of the handoff at the shortest code. The
sequencer writes these registers of the channel and then carries out a
handoff, which reads them and CONFIG as a COMMAND of 1 does, except that
the channel starts in Pull-in whatever START_PULLIN holds, because its
secondary code phase is not known yet. The written registers then show
the host where the channel was armed, and a handoff that the host stages
for the channel must be written after the automatic one has been carried
out or dropped. The other registers of the channel are not changed. A
handoff carried out after the arm time is a missed arm.
