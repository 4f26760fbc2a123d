dgn verification
================

The block is verified at the top level by replaying sample streams and host
operations through dgn_top and comparing every record of the output FIFO
with the reference model in dv/model/dgnmodel. The model and the cases are
written from doc/interface.rst alone. Invariants are carried by bound
checkers in dv/checkers, which run in every simulation. The lane is also
verified on its own by a unit testbench, and the model has its own tests.

Flow
----

A case is a Python script in dv/tests/cases. It builds a scenario with the
model library and writes a case folder, which dv/tests/run_case.py then runs
through the testbench:

.. code-block:: sh

   python3 dv/tests/run_case.py sixteen_channels [--seed N] [--out DIR]

The runner checks that dv/tb/tb.f names every file of dv/checkers, runs the
case script into build/cases/<case>, calls the simulator with the file list
dv/tb/tb.f and top dgn_tb, and prints one line, ``PASS <case>`` or
``FAIL <case>: <reason>``. The simulator command comes from DGN_SIM and the
random start option from DGN_SIM_RANDOM_INIT, both set by tools/tools.mk. A
case passes only when the testbench prints a passing summary line and the
simulator exits with status 0, so an assertion that fires fails the case
even when every record matched. The whole simulator output is kept in
sim.log in the case folder.

Case folder
~~~~~~~~~~~

============  ================================================================
File          Contents
============  ================================================================
stream.hex    one line per fe_clk cycle, three hex digits CIQ: C bit 0 is
              s_sample_valid, bit 1 the tic_in level, bit 2 fe_rst_n asserted
              (low); I and Q are the 4-bit samples
host.txt      host operations in order, ``<cycle> <op> <args>``, addresses and
              data in hex, counts and cycles in decimal
expect.txt    expected records, ``<type> <source> <length> <w1>[/<m1>] ...``
              in hex, payload words only, each with an optional mask
case.cfg      ``cycles``, ``allow_drops`` (0 or 1), ``reader`` (always,
              bursty or late) and ``seed``
============  ================================================================

Blank lines and lines starting with ``#`` are skipped in host.txt and
expect.txt. A line that cannot be read fails the case before the run. An
expected record whose line starts with ``?`` is optional, for a record whose
arrival the specification leaves open. It may be missing without a failure,
and with ``allow_drops=1`` RECORD_DROPS may count it or not.

Where the specification allows two outcomes and the design's speed picks
one, a line may start with ``A:g`` or ``B:g``, which puts its record in
branch A or B of group g, a decimal number. Each branch is one span of
lines, and such a record cannot be optional. The first record that matches
the head of one branch and not the other decides the group, the other
branch's records are dropped from every queue and the log names the branch
taken. A record that matches the heads of both takes both and leaves the
group open, and one that matches neither fails the case. A group still open
at the end takes the branch with fewer records left, which then count as
missing. Case.join_branches in common.py writes a group from two copies of
a case that took the two outcomes.

============  ================================================================
Operation     Meaning
============  ================================================================
W a d [s]     write d to a, expect no error; s is PSTRB (default f)
WE a d [s]    write, expect PSLVERR
R a d [m]     read a, expect no error and (data and m) equal to (d and m)
RE a          read a, expect PSLVERR and zero data
CORE_RESET n  hold core_rst_n low for n core clocks; the next operation
              starts on the first clock the block is out of reset
READER on     FIFO reader on
READER off    FIFO reader off
WAIT n        the host stays idle for n core clocks
POLL a d m n  read a until (data and m) equals (d and m), with no error; a
              read that starts n core clocks or more after the first fails
LIMIT n       every later host access must complete within n core clocks
              (64 until set)
============  ================================================================

An operation starts on the first core clock after the testbench has driven
stream line ``<cycle>``, and never before the previous operation has
completed. The case library's command helper follows every COMMAND write of
a handoff with a POLL of CHANNEL_STATUS[14], so the command has been carried
out, within the specification's 1,000 clocks, before the next operation.
With its outcome option the same POLL also waits for the state, generation
and missed arm bits of the model. Any read that follows COMMAND writes is
preceded by the same POLL for every channel written, because the model
carries a command out at once. Commands written back to back to one
channel are polled the same way after every second write, because a
channel holds two commands not yet carried out. A cycle past the end of the stream is
allowed, because the testbench keeps driving idle lines. Host reads of FIFO_DATA take words from
under the reader, so they belong only in cases that hold the reader off.

Testbench
---------

dgn_tb drives the block from the case folder and checks what the host
sees. It contains a stream driver, one APB master shared by the host
operations and the FIFO reader, a scoreboard and a watchdog.

Clocks and reset
~~~~~~~~~~~~~~~~

core_clk has a period of 2.444 ns and fe_clk exactly ten times that. The
phase of fe_clk is drawn from the seed, and it is kept off every core_clk
edge, so no driven input changes on a sampling edge. Both resets fall 0.6 ns
into the run, so that asynchronous resets see an edge. fe_rst_n is released
after eight fe_clk cycles and core_rst_n eight cycles later, so the core never
sees a front-end reset of its own at start-up. Stream line 0 is driven eight
fe_clk cycles after that. Samples are counted from this core reset.

Stream
~~~~~~

One line is driven on every falling edge of fe_clk. After the last line the
driver continues with idle lines (valid low, tic_in low, fe_rst_n high). A
stream shorter than ``cycles`` fails the case.

APB master
~~~~~~~~~~

Every APB signal changes on the falling edge of core_clk. An access has a
setup and an access phase and is extended by wait states until PREADY. An
access that has not completed after 64 core clocks ends the run with a
failure. Reads drive PSTRB to zero and random PWDATA, and every access
drives a random PPROT. Between two accesses the bus stays idle for 0 to 3
clocks, drawn from the seed, so back-to-back transfers occur too. A host
operation waits for the reader's current access only, and the reader never
starts an access while the host waits.

FIFO reader
~~~~~~~~~~~

The reader reads FIFO_LEVEL and then that many words of FIFO_DATA. A
FIFO_DATA read that returns an error after FIFO_LEVEL said the word was
there fails the case, as does a FIFO_LEVEL above 1,024. Once a header has
been read, the rest of the record must be readable within its LENGTH plus
four core clocks.

=======  ====================================================================
Mode     Behaviour
=======  ====================================================================
always   on from the start; polls every 0 to 15 clocks while the FIFO is
         empty and reads every word it finds
bursty   on from the start; reads a random 1 to FIFO_LEVEL words, then
         pauses 0 to 2,999 clocks
late     off until the stream and the host operations are done
=======  ====================================================================

READER on and off override the mode for the rest of the run. At the end the
reader is switched on in any mode and reads until the FIFO has stayed empty
for 4,096 core clocks (``+quiet_clocks`` changes this).

Records are reassembled from the header's LENGTH. A core reset empties the
output FIFO, so a record that was read in part when the reset came is
dropped, and the sequence count restarts at zero.

Scoreboard
~~~~~~~~~~

Expected records are kept in one queue per (TYPE, SOURCE), because the
interleaving between sources is free. A received record is compared with
the head of its queue: TYPE, SOURCE, LENGTH and every payload word under its
mask. SEQUENCE must be the previous record's plus one, modulo 2^16, and zero
after a core reset. With ``allow_drops=1`` the records of each queue must
arrive as an in-order subsequence of the expected ones, and at the end
RECORD_DROPS must equal the number of expected records that never arrived.
Without it every queue must be empty at the end and RECORD_DROPS must read
0. RECORD_DROPS is cleared by a core reset, so a case with
``allow_drops=1`` must not lose records before a CORE_RESET.

The records of one channel are also checked in order across types. Each
expected correlation and status record has the generation of its header
fields, and a soft symbol record takes that of the channel's record before
it in expect.txt. A correlation or soft symbol record must not arrive after
a status record of the same channel with another generation that follows it
in expect.txt, and a status record must not arrive after such a record that
follows it. A correlation record of a channel after its Idle record
therefore fails the case, while records of one generation keep the free
order of their types. Observables records are left out, because they come
from the measurement latch.

End of run
~~~~~~~~~~

The run ends when the stream, the host operations and the final drain are
done. The testbench prints one summary line, ``dgn_tb summary: PASS ...``
with the counts of records, operations, accesses, lines and core clocks, or
``dgn_tb summary: FAIL errors N first: ...``, and exits with status 1 on a
failure. The run stops at the twentieth error. A watchdog ends the run with
a failure when it exceeds its budget, which is computed from the stream
length, the operations, their waits and the drain (``+watchdog_clocks``
overrides it), so a stalled block is reported as a failure.

Random initial state and seeds
------------------------------

The runner passes the simulator's option for a random two-state start of
dgn_top, taken from DGN_SIM_RANDOM_INIT with ``SEED`` replaced by the case's
seed, so every register of the block starts from a value drawn from the
seed and only the resets clear it. The same seed sets the fe_clk phase, the
idle clocks between accesses, PPROT and the reader's pauses through a
xorshift generator of the testbench, so a run is repeatable in each
simulator. ``--seed N`` is handed to the case script, which writes it into
case.cfg.

Checkers
--------

dv/tb/tb.f names every checker file, and the runner fails a case when a
file in dv/checkers is missing from the list. Each file ends with its own
bind statement. The top-level checker, dgn_top_checker, is bound to the
ports of dgn_top:

=========================  =================================================
Property                   Check
=========================  =================================================
a_setup_then_access        an access phase follows every setup phase with
                           the request unchanged
a_wait_holds               the request stays unchanged during wait states
a_enable_ends              PENABLE falls after the completing cycle
a_enable_selected          PENABLE is never high without PSEL
a_read_strobe              PSTRB is zero on reads
a_request_known            the request has no unknown bits
a_response_known           PREADY, PSLVERR and read data have no unknown
                           bits when they are used
a_access_bound             an access completes within 64 core clocks
a_channel_bound            an access to a channel register completes within
                           48 core clocks
a_global_two_cycles        a global register access that began out of reset
                           has no wait state
a_ready_low_in_reset       PREADY is low in reset, from the second clock of
                           the reset until the block is out of it
a_irq_low_in_reset         irq is low over the same window
a_strobe_error             a write with PSTRB other than 4'b1111 errors
a_unmapped_error           an unmapped address errors
a_read_only_error          a write to a read-only register errors
a_write_only_error         a read of a write-only register errors
a_read_good                a read of a readable register other than
                           FIFO_DATA does not error
a_empty_read_zero          an erroring FIFO_DATA read returns zero
a_id                       ID reads 0x4447_4E01
a_capability               CAPABILITY gives 16 channels, 2 lanes and zero
                           reserved bits
a_level_range              FIFO_LEVEL is at most 1,024
a_position_reserved        SAMPLE_POS bits 31:16 are zero
a_enable_readback          IRQ_ENABLE reads back its last written value
a_status_reserved          IRQ_STATUS bits 31:14 are zero
a_status_sticky            an IRQ_STATUS bit seen set stays set until a
                           one is written to it
a_irq_follows_status       irq is high from the second clock after a read
                           shows IRQ_STATUS and IRQ_ENABLE sharing a bit
a_status_explains_irq      after irq was high, the next IRQ_STATUS read
                           shows an enabled bit
a_sample_known             the sample port has no unknown bits
a_tic_low_time             tic_in stays low for two fe_clk cycles
=========================  =================================================

The block is taken to be out of reset from the third rising edge of
core_clk after core_rst_n rises. The search window counts as unmapped once
a CAPABILITY read shows no engine, and it is not checked before that. The
interrupt checks start afresh at any write to IRQ_STATUS or IRQ_ENABLE,
from the cycle the write appears on the bus, because a slave may apply a
write before its completing cycle. Cover points count wait states, error
responses, irq and TIC pulses.

The unit checkers (dgn_acq_engine_checker, dgn_acq_jobs_checker,
dgn_acq_sched_checker, dgn_acq_terms_checker, dgn_chan_seq_checker,
dgn_host_port_checker, dgn_lane_checker, dgn_lane_phase_checker,
dgn_loop_proc_checker, dgn_ram_1p_checker, dgn_ram_1r1w_checker and
dgn_sample_front_checker) are described in their own files.
dgn_acq_terms_checker holds the concurrent form of the proof that every
search cell gets exactly M terms, and dgn_lane_phase_checker that of phase
continuity across a rate commit.

Cases
-----

The cases use 1,023-chip codes unless they say otherwise, so a code period
is 4,092 samples.

==============================  ====================================================
Case                            Checks
==============================  ====================================================
registers                       reset values, read-write registers, read-only,
                                write-only and unmapped addresses, illegal values,
                                and writes with PSTRB other than 4'b1111, which
                                must error and change no register, counter, status
                                bit or channel. Missed-arm handoffs overfill the
                                output FIFO first, so the case runs with
                                allow_drops.
one_channel_track               one channel tracking with closed loops, its
                                correlation, status and observables records
sixteen_channels                all sixteen channels running together, half in open
                                loop with rate writes and half in closed loop
missed_arm                      handoffs whose arm time has passed by one period,
                                by 32,767 periods or within the period, MISSED_ARM
                                and the Idle status record, and arm times 32,768
                                periods behind or later in the period, which wait
handoff_stop_inflight           handoff and stop while a dump or loop job of the
                                channel is in flight
rate_epoch_tic                  TICs on and beside epoch samples, with RATE_CODE
                                writes landing just before and just after the
                                frame of the epoch sample
tic_overrun                     a TIC three samples after the previous one while
                                sixteen channels are read out, TIC_OVERRUN, and a
                                later TIC that is taken again
fifo_full                       a full output FIFO, dropped records and
                                RECORD_DROPS, with allow_drops
core_reset_midtraffic           a core reset while channels run, the registers
                                after it, and counters and channels that restart
                                from zero and a new handoff
fe_reset_midtraffic             a front-end reset with the port quiet while
                                channels run, SAMPLE_GAP, and channels and signal
                                that continue where they stopped
fe_reset_flowing                samples that run straight into a front-end reset,
                                with every expected word masked to the bits on
                                which all counts of samples lost in the crossing
                                agree
apb_no_samples                  reads, rate writes, a stop and a handoff while no
                                sample reaches the core, once with the front end
                                held in reset and once with the port idle
blanking_histogram              blanking of pulse pairs and of strong tone bursts
                                beside a weak tone that passes, the hold,
                                BLANK_COUNT and both histograms, with blanking on,
                                off and on again
random_channels                 one to sixteen channels on a random code of 300 to
                                1,023 chips with random taps, secondary codes and
                                loop settings, rate writes, stops, restarts and
                                TICs, under a random reader mode (seed 5)
random_channels_seed7           the same with seed 7
interrupts                      set, keep, mask and clear of every interrupt source
                                that the block's own events raise, FIFO_LEVEL
                                against its threshold, and the sources that no
                                event of this build can raise staying 0
interrupts_fifo                 FIFO_OVERFLOW and a clear of FIFO_LEVEL written
                                while the FIFO stays full, with allow_drops
interrupts_overrun              DUMP_OVERRUN and LOOP_LATE under sixteen channels in
                                pull-in on a 16-chip code, then two channels that
                                lose nothing
interrupts_lock                 LOCK_CHANGE when lock is gained and when it is lost
pullin_250hz                    a handoff 250 Hz off with START_PULLIN through FLL,
                                Costas, NH sync and Track to the true frequency
pullin_260hz                    the same 260 Hz off, past the sign-free range
nh20_threshold                  NH20 sync passing exactly at the threshold with a
                                strong secondary lobe, and a margin one unit short
                                that makes the component try again
nh10_symbols                    NH10 sync with symbol changes in most windows, then
                                soft symbol records
cusum_pi_slip                   a Doppler step that pushes the data error past a
                                quarter cycle in TRACK_MODE 1, corrected by the
                                CUSUM while the pilot error stays small
modes_and_fallback              every mode entered and left by COMMAND 3 and by
                                fallback, loss of lock by a dropout, lock and C/N0
handoff_in_pullin               a handoff and a stop with a FLL or Costas job in
                                flight
search_cold                     a cold search that finds a signal, energies and
                                peaks bit-exact
search_quarter_chip             a signal a quarter chip and 250 Hz from the nearest
                                cell, straddling two offset blocks
search_straddle                 the same over twelve terms with the signal at 250 Hz,
                                the true cell within 1 dB of the model's
                                zero-Doppler figure
search_straddle_4khz            the same at 4 kHz, where the rounded start steps
                                back a half chip within the terms
search_two_wraps                a pilot-only job whose block 0 starts on half chip
                                -1, so its replays wrap twice, with a secondary chip
                                change at the second wrap
search_nh_wrap                  a pilot-only search of three bins over 1,023 chips
                                at R = 18 with the signal's period and secondary chip
                                ending at the capture wrap, after R = 19 is refused
reacq_k100                      pilot reacquisition at K = 100 and M = 2 on 1,023
                                chips at +4.6 kHz, the code start drifting across
                                the capture start
search_refused                  every refusal rule, each seen on the next read, a
                                refused push while jobs run and wait, and job
                                numbers that count refused pushes
search_stop                     stop on detection with a job queued behind it
search_cancel                   JOB_CANCEL during replays, then a new job with
                                nothing stale
search_cancel_restart           JOB_CANCEL in mid-group and a new job pushed at once,
                                whose record equals that of the same job run alone
search_queue_full               fifteen waiting jobs and a refused sixteenth push
search_target                   target 1: a 40-group window at M = 10 on a
                                1,207-chip code, 1,216 cells a period, 400 periods
record_contention               sixteen channels with records every period, TICs
                                and search jobs, so the record sources contend
reset_sequences                 core and front-end resets back to back, nested and
                                long, with samples presented during them
core_reset_at_fe_release        core resets of 29, 31 and 33 clocks that fall one
                                fe_clk edge before the front end leaves its own
                                reset (seed 13 sets the clock phase for this), an
                                APB access right after each, and SAMPLE_POS and
                                PERIOD_COUNT counting every sample presented after
                                the three quiet lines that follow the core reset
arm_during_jobs                 handoffs of six channels on a 200-chip code at
                                swept clocks through their Track, FLL and Costas
                                loop jobs, two of them repeated 0 to 92 clocks
                                later while the init job waits, and every channel
                                still running afterwards
busy_sequencer_access           sixteen channels in pull-in and NH sync with one
                                epoch sample on a 300-chip code, with register
                                reads, handoffs and stops swept over the 2,000
                                clocks after the epoch
stop_at_epoch                   stops of channels 0, 1, 7 and 8 on a 150-chip code
                                at every clock of the lines around the epoch
                                sample, then at later lines past the dump's
                                delivery
search_long_code_refused        CODE_LENGTH writes above 10,230 chips refused, and
                                at 10,230 chips a job of R = 19 queued and one of
                                R = 20 refused
core_reset_at_fe_release_seed1  the same core resets in another clock phase (seed
                                1), with resets of 2 and 12 clocks added
record_rotation                 record_contention's channels in two bursts of eight
                                a period, with the TIC stepped through every sample
                                of the period, so that two or three record sources
                                wait at once and the host port checker's rotation
                                assertion sees each order of waiting sources
reset_both_fe_last              resets of both domains with the front end released
                                last, the core reset before or inside the front-end
                                reset, its length swept in steps of three core
                                clocks; SAMPLE_POS, PERIOD_COUNT, SAMPLE_DROPS and
                                SAMPLE_GAP against the model, the first sample on
                                the fourth fe_clk edge after the front end's release
                                (also with seed 13)
reset_both_core_last            the same with the core released last, the front end
                                before or inside it, the first sample on the fifth
                                fe_clk edge after the core's release, the first four
                                being allowed to drop (also with seed 13)
search_auto_handoff             a cold search with stop on detection and automatic
                                handoff, the signal found in a later group; the
                                channel's INIT registers and ARM_TIME against the
                                model and against the case's own calculation from
                                the peak record, then Armed, Pull-in, NH sync and
                                Track
search_refine_handoff           a cold search without stop at a Doppler of a few
                                kHz, a refine job at a third of the cold step around
                                the early peak with the cold job's reference and
                                automatic handoff, then pull-in and Track
reacquire_found                 a locked channel with fallback 2 loses its signal,
                                goes to Reacquire, its job's peak record bit-exact;
                                the signal returns, the job detects and the channel
                                goes through Armed and Pull-in back to Track
reacquire_not_found             a reacquisition job that finds nothing (its window
                                from block -3) stops the channel with an Idle record
reacquire_stop_restart          a stop while the channel's job runs gives no record,
                                SEARCH_DONE or handoff; a new handoff, a second loss
                                and a bit-exact second job; a host job's automatic
                                handoff dropped by a COMMAND to its channel
reacquire_behind_host           a channel's request while a host job runs and
                                fifteen wait starts right after the running job, and
                                JOB_CANCEL leaves it running
reacq_long_wait                 on a 16-chip code, a channel's request waits more
                                than 65,536 periods behind a host job of 258 groups
                                at M = 255; the job's peak list holds the offsets at
                                its reference Q, and the handoff registers read back
                                are those projected from Q
nh_fail_fallback2               a channel with fallback 2 whose NH sync fails its
                                one try takes pull-in again, twice, and no engine
                                job is formed
mode_change_spacing             four mode changes of two open-loop channels, each
                                to a new SPACING, with the early and late sums of
                                the periods after each change bit-exact and each
                                command's outcome polled
pullin_no_periods               a handoff with START_PULLIN and both pull-in counts
                                at 0 gives Pull-in and NH sync records of one period
                                and no half dump, then NH sync to Track, beside a
                                channel with one Costas period
rate_write_status               RATE_CARRIER and RATE_CODE writes to open-loop
                                channels followed by a stop or a mode change, whose
                                Idle or Track record carries the written rates
reacquire_many                  three channels with epochs a quarter period apart
                                lose their signals behind a host job; one holds the
                                engine's request slot and the others claim it at
                                their first dumps after each take; coasting on the
                                aiding with a commit in Reacquire, seen by a TIC;
                                every job detects and hands its channel off
reacquire_coast                 a channel held in Reacquire by a long host job,
                                with seven TICs whose observables show the lane on
                                the aiding, on a commit made in Reacquire from the
                                next coast job, and on a RATE_CODE write for one
                                period until the next coast job
coast_keeps_cn0                 a locked channel with fallback 2 on a 64- to
                                100-chip code loses lock to a LOCK_CONFIG that no
                                job meets, makes twelve coast jobs behind a long
                                host job and returns to Track by a mode change.
                                Every status record carries the kept C/N0 estimate
                                until four TRACK jobs close a new one
coast_keeps_cn0_minimum         as coast_keeps_cn0 with a C/N0 minimum equal to the
                                kept estimate, so the lock after the mode change
                                rests on the kept estimate
coast_keeps_cn0_periodic        as coast_keeps_cn0 after six coast jobs, with a
                                status record from every job
reacquire_refused_at_take       CODE_LENGTH cut to 32 chips while a channel's
                                request of R = 9 waits, then JOB_CANCEL; the job is
                                refused at the take with JOB_REFUSED and without
                                JOB_STATUS[10], record or SEARCH_DONE, and the
                                channel stops
reacquire_code_end              the signal returns 460 samples earlier, so a window
                                from block -1 finds it 30 half chips before the
                                code start, reported at 2L - 30; the handoff arms
                                the channel just before the period start and it
                                reaches Track again
reacquire_queue_full            row S1: a reacquisition request while a host job
                                runs and fifteen wait, with the other fifteen
                                channels tracking in closed loop with records; no
                                DUMP_OVERRUN, LOOP_LATE or dump loss, and the
                                channel's job goes ahead of the fourteen left
command_answer_time             row S2: sixteen channels in pull-in and NH sync on a
                                403-chip code, the shortest at which no loop result
                                is late, with one epoch sample; handoffs of two
                                channels back to back and a staged aiding write,
                                swept over the 2,000 clocks of dumps and loop jobs
                                after the epoch, every access within 48 clocks
                                (LIMIT), each command carried out and its outcome
                                shown within 1,000 clocks
staged_write_commit             row S3: CARRIER_AIDING and CODE_AIDING written 0 to
                                46 clocks after the AIDING_COMMIT of their channel,
                                applied by the next commit, seen in the rates of
                                every loop job
staged_write_held               aiding written 0 to 46 clocks after a commit and
                                not committed: the commit copied the values staged
                                when it completed, so the next loop job uses them
rate_write_straddle             row S5: RATE_CODE writes to two channels placed by
                                polling SAMPLE_POS five samples before or two after
                                their common epoch and swept over ten clocks, so the
                                lane's rate words straddle the epoch's frame from
                                either side, with handoffs of two more channels
                                whose epochs lie half a period away; bit-exact
worst_event_load                sixteen channels in pull-in and NH sync on the
                                specification's shortest code for sixteen channels
                                (128 chips), every channel and half dump on one
                                sample, a status record from every job, and the
                                output FIFO full for 24 periods; no DUMP_OVERRUN or
                                dump loss. All filter coefficients are zero, so a
                                late loop result changes no sample, and LOOP_LATE is
                                left open as the specification allows below 403
                                chips
apb_at_core_release             a read of CODE_NOMINAL whose setup phase starts on
                                the first core clock after core_rst_n rises, after a
                                six-clock core reset: PREADY low up to the third
                                edge after the release, then the reset value
search_staging_reset            JOB_BINS to JOB_REFERENCE read zero after power-up
                                and after a core reset that follows writes to all
                                of them, and a push of the reset values is refused
                                for R = 0
stop_idle_channels              stops of channels 2 to 15, never handed off since
                                power-up, one at a time: generation + 1 and nothing
                                else
code_length_shorter             a CODE_LENGTH write from L = 22 to L = 17 with the
                                samples held at position 77: the next sample takes
                                position 0 of the next period, and a channel armed
                                afterwards is bit-exact
missed_arm_then_stop            twenty bursts of stop, stop, handoff with a passed
                                arm time and stop, written back to back on channel
                                13 in Track at 100 chips with the samples paused 0
                                to 19 lines before each: Idle, Armed, Idle with the
                                missed arm bit, MISSED_ARM, and no record for the
                                last stop
lock_loss_fallback_record       a channel in Track on a 300-chip code with the
                                code-only fallback locks, then loses its signal and
                                its lock after two misses; the fallback's status
                                record is the only one after the locked record
fallback_drops_period           the same with a correlation and a status record of
                                every period; the period under way when the
                                fallback is decided gives no record and no loop job
mode_change_stale_job           a mode change 16 lines after an epoch whose loop
                                job is still running, on a 300-chip code with a
                                second-order code loop; the job is discarded, so
                                the mode change record keeps the rates before it
                                and the later rates leave it out
pullin_last_job_late            four channels on a 32-chip code arm on one sample,
                                so their last pull-in jobs queue at one epoch; the
                                first NH sync Costas job of each uses the whole
                                period, with no DUMP_OVERRUN or LOOP_LATE
nh_inversion_data_try           four channels on one signal, a 128-chip code and
                                secondary codes of 5 (data) and 4 (pilot) chips,
                                one of them armed half a cycle off so that its
                                pilot is accepted inverted inside the data's first
                                try; a TIC shows every channel on the signal's
                                data index
mode_change_before_period       a mode change of a channel in Track on a 300-chip
                                code, with a correlation and a status record of
                                every period, while the samples are held behind an
                                epoch for a quarter period, so the next period
                                begins after the change and gives the first records
                                of the new generation
fallback_before_period          the same with a code-only fallback on a lock loss,
                                decided by the job of an epoch behind which the
                                samples are held
fallback_behind_epoch           sixteen channels on a 100-chip code armed on one
                                sample, where the code-only fallback of the channel
                                whose loop job ends last is carried out in a hold
                                behind the next epoch while that epoch's dumps
                                queue, so the period after that epoch gives the
                                first records of the new generation
mode_change_behind_epoch        sixteen open-loop channels in Track on a 116-chip
                                code with a uniform random input, armed on one
                                sample, and a mode change of channel 14 written two
                                clocks after the samples stop behind their first
                                epoch, while the sixteen dumps are on their way.
                                The next period gives the first record of the new
                                generation
mode_change_epoch_sweep         the same on a 104-chip code with one mode change
                                at each of 21 epochs, written 0 to 40 clocks after
                                the look-ahead samples, on every channel in turn
mode_change_commit_sweep        a mode change of a channel in Track on a 100 to
                                110-chip code with uniform random samples, a
                                second-order code loop, C/N0 over two jobs and a
                                status record from every job. The samples are held
                                behind an epoch whose TRACK job closes an estimate,
                                and the command is written 460 to 620 core clocks
                                after that epoch's sample was taken, one clock more
                                for each of 161 fresh handoffs. Each delay is a
                                group whose branches are the job standing whole and
                                the job discarded whole
mode_change_stop_commit         the same with a stop written right behind each mode
                                change, every third clock from 470 to 557, so the
                                stop can be taken while a job whose channel the mode
                                change moved still stands at its commit step
tic_fifo_full                   sixteen channels and TICs with the reader off, so
                                the sixteen observables records of a TIC meet a
                                fifo with room for two, for none (two words free)
                                and for exactly one. FIFO_LEVEL, RECORD_DROPS,
                                FIFO_OVERFLOW and TIC_LATCHED are read after each,
                                and the host reads every word back
tic_lane_mix                    TICs on sixteen open-loop channels while subsets of
                                them are stopped and handed off with the samples
                                held: both lanes, lane 1 alone, channel 15 alone,
                                channels 7 and 15, channel 0 alone, none, and the
                                odd channels. A TIC on the last sample processed
                                before a stop shows the channel, one on a sample
                                held in the look-ahead during the stop does not,
                                one on the arm sample shows the start values and
                                one on the sample before it leaves the channel out
search_peak_ties                three jobs with a bin step of zero, so that the bins
                                of a group see equal energies: one group of two
                                bins and two blocks, two groups of two bins, and
                                the first again in the pilot-only mode with a
                                threshold of zero. Equal energies are listed side by
                                side with the lower bin first
search_peak_threshold           JOB_THRESHOLD set to the second, the fourth and the
                                highest energy of the same job run on a copy of the
                                scenario, so a cell exactly at the threshold stays
                                out: one peak, three peaks with the fourth zero,
                                and with stop on detection a job that runs all
                                three groups undetected with the noise floor alone
search_peak_edges               five jobs whose best cell is the first or the last
                                cell of blocks 5 and 6, the last cell below 2L or
                                cell 0 of the whole code, and a cell past the code
                                end of a job from block 30, reported less 2L
channel_writes_busy             sixteen closed-loop channels in Track on a 450-chip
                                code with one epoch sample and a status record from
                                every job. Over the 6,000 clocks after the epoch,
                                registers that a running channel does not read are
                                written, read back and read on another channel
                                back to back, within 48 clocks (LIMIT), with an
                                illegal CONFIG refused. Registers that every loop
                                job reads are written again with their own values. The last sixteen rounds
                                stage every channel's next handoff this way, and
                                the handoffs, carried out later, use those values
tic_spacing                     pairs of TICs 4 to 154 lines apart with sixteen,
                                two (channels 7 and 15) and one channel active. Each
                                pair is a group whose branches are the second TIC
                                taken whole and ignored whole, and a single TIC at
                                the end is taken without TIC_OVERRUN
search_floor_wide               a noise job over the whole code at M = 40 on
                                uniform samples requantized to +-3, whose noise
                                floor sums 2,046 cells past 34 bits, then a strong
                                signal whose own cell saturates at 2^32 - 1: one
                                peak above a threshold of 2^32 - 2, and none at
                                2^32 - 1
search_job_file                 one job running and fifteen waiting on a 64-chip
                                code, each staged with every field drawn over its
                                range within the job checks (both modes, K up to 4,
                                scale shifts up to 14, stop on detection) and a
                                reference up to 2^31 - 2^20 periods behind, every
                                record bit-exact and the job numbers in order
mode_cycle_orders               one channel with a third-order carrier filter, a
                                second-order code filter, soft symbols, correlation
                                records and a status record from every loop job,
                                moved by mode changes through every pair of
                                TRACK_MODE values at TP of 1, 2, 5 and 10, then
                                through Pull-in (FLL, then Costas) and NH sync to
                                Track in mode 1
tic_merged                      two or three TIC pulses while no sample is presented,
                                one of them rising two lines before the last sample
                                and two of them 200 lines apart, each group taken as
                                one TIC on the first sample after the pause without
                                TIC_OVERRUN, also with no channel active
rate_write_armed                RATE_CARRIER and RATE_CODE written while a channel
                                is Armed: the Track or Pull-in record at the arm
                                sample carries them and the first epoch applies
                                them (TICs in the first two periods), the later of
                                two writes wins, a stop gives an Idle record with
                                them, and a new handoff starts from its own initial
                                rates
status_interval_change          STATUS_INTERVAL of three closed-loop channels on one
                                epoch sample (Track at TP 1 and 2, and one in
                                Pull-in and NH sync) rewritten at quiet points below
                                and above the count under way, to 0, to 1 and to
                                65,535, then a mode change in the middle of a count
tic_pullin_dumps                channels 7, 8 and 15 in pull-in on a 128-chip code
                                with a status record from every job, and one TIC a
                                period on, one sample before and one sample after
                                the half-dump sample and the epoch sample of each
tic_stop_readout                a TIC on the last sample processed before the
                                samples stop, with sixteen channels active, and
                                stops of channels 15 and 7 written 13 to 44 lines
                                later, while the TIC may still be read out, 32
                                times. Every channel keeps its record
cn0_config_change               CN0_CONFIG of a channel in Track, with a status
                                record from every job, rewritten at quiet points: N
                                cut below the count under way, N of 0, 1, 2 and 255,
                                a wider shift with a negative offset, and the same
                                value again while a count runs
lock_config_change              LOCK_CONFIG of a channel in Track rewritten at quiet
                                points: a hit count of 40 set once the hit run has
                                passed 63 with lock turned off locks at the next
                                hit, and on noise alone a miss count of 5 set once
                                the miss run has passed 12 with loss turned off
                                drops the lock at the next miss, with the code-only
                                fallback
coefficient_change              every filter, FLL, Costas and CUSUM coefficient of
                                two channels on one epoch sample (one in TRACK_MODE
                                1 with higher-order filters, one in pull-in through
                                FLL and Costas) rewritten at quiet points within
                                half and twice its start value, with a status
                                record from every job
zero_input_loops                a channel in each TRACK_MODE with higher-order
                                filters and one in pull-in, fed samples of exactly
                                zero for ten periods and again for three and a
                                third, so the discriminators see sums of zero and
                                the FLL count ends inside the stretch, with a status
                                record from every job
loop_rate_limits                four channels with zero coefficients whose aiding,
                                committed at quiet points, drives the carrier rate
                                into both limits of sat32 (with carrier aiding of the
                                code rate at the top) and the code rate into both
                                limits of its clamp, a status record from every job
                                and TICs at the limiting rates
==============================  ====================================================

The rows S1, S2, S3 and S5 of the design review of the serial sequencer are
covered by reacquire_queue_full, command_answer_time, staged_write_commit
with staged_write_held, and rate_write_straddle, and worst_event_load runs
the load that sets the shortest code for sixteen channels.

dv/tests/cases/common.py is not a case. It holds the register names and
the Case class that the scripts share.

``make search-full`` runs dv/tests/long/search_full.py, which is kept out
of the suite because of its length: 16.5 million stream lines, about 24
minutes of CPU time for the case script and as long again for the
simulation. It searches the 40-group window at M = 10 on the 10,230-chip
code and checks that the 40 groups of 19 replays take exactly 400 periods
without a skip.

Lane unit testbench
-------------------

dv/unit/lane/dgn_lane_tb.sv drives one dgn_lane through its frame bus,
control port and loop rate port, with random ready on its dump, event and
TIC ports. lane_stim.py builds the scenario for a seed with the lane model
of dgnmodel and writes the stimulus and the expected items into a case
folder, whose files are described in dv/unit/lane/README.rst. run.py runs
both and prints ``PASS lane seed N`` or ``FAIL lane seed N``:

.. code-block:: sh

   python3 dv/unit/lane/run.py --seed 1 [--build DIR]

The scenario contains eight channels on a 100-chip code whose period count
wraps through zero. It has silent stretches on the frame bus with
operations inside them, rates on both ports, a stale generation on both
ports, a late loop rate, a handoff of a running channel, an arm time that
has passed, a stop with a dump held, and dumps held over two epochs of
every channel. Every operation is placed so that its outcome does not
depend on where it lands within 12 frames, and an operation that takes
longer fails the run.

===============  ============================================================
Item             Check
===============  ============================================================
dumps            every field, per channel in order, with the exceptions for
                 held dumps below
events           type and generation, per channel in order
TIC items        channel, active and last flags in order, and every field of
                 an active channel
overrun events   as many as the dumps missing, and none while dumps are not
                 held
late events      as many as the model expects
dump port        valid and payload held until ready
===============  ============================================================

The model delivers every dump, and the testbench holds dumps by keeping
ready low. A dump can be lost only when its delivery is held past the
channel's next epoch, and which of the held dumps is lost depends on the
lane's buffering. The delivered dumps of a channel must therefore be an
in-order subsequence of the model's. A dump may be missing only if it was
made during a hold that spans two or more epochs of its channel, and such
a hold must deliver at least one of them, because the last was not held
past an epoch. A stop during a hold cancels the held dump of the channel,
which must then never arrive.

Model self-tests
----------------

The model's tests in dv/model/tests run under pytest. They compare the
model with hand-worked values and with rules of the specification, and
the fast path with the per-sample reference on random scenarios.

.. code-block:: sh

   python3 -m pytest -q -p no:cacheprovider dv/model/tests

===============  ============================================================
File             Checks
===============  ============================================================
test_block.py    reset values, access errors, illegal values, reserved bits,
                 counters, records of handoff, track and stop, missed arm,
                 generations, interval alignment, FIFO overflow, blanker,
                 histogram, front-end and core reset
test_code.py     LFSR steps and short cycle, chip values, the L5 secondary
                 codes and the balance of a full-length code
test_lane.py     dumps of a constant input, the late chip before the first
                 boundary, TIC fields, a TIC with an epoch and a rate change
                 on one sample, loop results one epoch later, and the fast
                 path against the per-sample reference
test_loop.py     the CORDIC atan2 and divide, the normalizing shift, the code
                 discriminator, saturation, carrier aiding, the filters and
                 the code rate clamp
test_records.py  the header and the correlation, observables and status
                 layouts
test_signal.py   the test signal generator: quantization, tone frequency,
                 noise level, code and carrier Doppler, handoff alignment
                 and pull-in of the closed loops
test_status.py   status records at rate writes, stops, handoffs and missed
                 arms, STATUS_INTERVAL read at every job, and the first
                 interval
test_stream.py   the mapping of stream lines to samples: TIC placement, the
                 front-end reset and its crossing loss, and the core reset
===============  ============================================================

Test suite
----------

``make test`` runs dv/tests/run_suite.py, which runs the model self-tests,
the lane testbench with seeds 1, 2 and 3, and every case, each with its
log in build/suite. It prints one line per test and ends with ``tests: N
passed, N failed``. ``--only NAME`` runs one test, and ``--jobs N`` sets
how many run at once. A test that fails and is listed in
dv/tests/known_failures.txt, with its reason, is reported as a known
failure and does not fail the suite.

Simulation speed
----------------

The speed was measured on the top level with sixteen channels tracking,
from the case folder of sixteen_channels (61,197 stream lines, 616,402 core
clocks with the start-up and the final drain) and from a 100-line idle
folder, which gives the fixed cost of compiling and starting. The file list
was that of dv/tb/tb.f with the files of rtl/ in place of rtl/dgn.f, which
did not exist yet. The command was:

.. code-block:: sh

   /usr/bin/time $DGN_SIM -f <file list> --top dgn_tb $DGN_SIM_RANDOM_INIT \
       +case=build/cases/sixteen_channels +cycles=61197 +reader=always +seed=1

==================================  ==========  ============
Run                                 Wall time   Core clocks
==================================  ==========  ============
sixteen_channels                    3.75 s      616,402
idle folder                         0.36 s      5,428
sixteen_channels, Verilator build   26.5 s      616,402
==================================  ==========  ============

The simulator runs about 180,000 core clocks per second, so a 1,023-chip
code period (40,920 core clocks) takes about 0.23 s and a full-length period
(409,200 core clocks) about 2.3 s. The first two rows are medians of three
runs on a shared machine, and they vary with its load. The Verilator build
used for coverage (--binary --timing --assert, one run, 75 s to build) is
about eight times slower.

The design has grown since, and the coverage build of the current block
was measured again on the same case folder, one run each:

===================================================  ==========  ============
Coverage build                                       Wall time   Core clocks
===================================================  ==========  ============
-Os, as Verilator compiles by default                96.2 s      616,407
-O2                                                  50.4 s      616,407
-O2, row loops unrolled, no zero-delay scheduling    31.5 s      616,407
===================================================  ==========  ============

The profile of the -Os build spent 21% of its time in signed divides
called from two loops over a lane row, which Verilator left rolled, and
21% in the runtime's check of whether assertions are enabled, which every
assertion makes each time it is evaluated. The testbench's own processes
took about 2% with their scheduling. In a pull-in case on the last build
the enable check takes 38%, because the runtime function is compiled apart
from the model and is not inlined.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs of dv/formal/ at small sizes:
the sample FIFO, the record arbiter with the output FIFO, a lane of two
channels (including phase continuity across a rate commit) and the search
scheduler on an abstract core (exactly M terms a cell). dv/formal/README.rst
lists every property with the checker property it repeats, its size, its
engine and whether it is a full proof or a bounded check with its depth.
``make ci`` runs it.

Mutants
-------

``make mutants`` runs dv/mutants/run.py on the rows of
dv/mutants/mutants.tsv whose unit is listed in dv/mutants/enabled.txt.
dv/mutants/draw.py drew the 30 lines across the units and took each fault
from a fixed list of operators. A row keeps the line's old text, its new
text and the tests that must catch the fault. For each row the runner
copies the repository without build/ and .git, replaces the line (found by
its text when it has moved), lints the copy with Verilator and runs the
row's tests there one at a time, in the order of the table, until one of
them fails on a check. The copies take their case files from the cache of
generated cases in build/case_cache, because a case script does not read
the RTL. Rows with a waiver, which run every test, start first. Lint
warnings do not stop a mutant, but an error counts it as not built. ``python3 dv/mutants/run.py UNIT...`` runs the rows of the
named units only, with the simulator variables of tools/tools.mk in the
environment.

A row is killed when one of its tests fails on a check (a record or read
that differs from the model, or an assertion). A failure of the cycle
watchdog, a simulation without a summary line, a wall-clock time-out and a
case script that fails before the simulation are no verdict on the design,
so a row with only such failures counts as an error. A row may
name an equivalence proof, a target of dv/formal/formal.mk, in place of
tests. The runner runs it on the mutated copy, and the row is proved
equivalent when it passes. A survivor with a reason in the waiver column
counts as waived, and at most two rows may be waived.

The whole table was run with ``make mutants JOBS=4`` on the merged design
with every unit enabled, and the four rows of chan_seq again after row 45
was drawn.

===  ============  =======================  =======  ====================  ========  ================================
Row  Unit          Line                     Kind     Fault                 Result    Test or proof
===  ============  =======================  =======  ====================  ========  ================================
3    sample_front  dgn_blanker:84           data     zero to ones          killed    fe_reset_midtraffic,
                                                                                     blanking_histogram, tic_overrun
4    sample_front  dgn_sample_front:267     data     zero to ones          killed    fe_reset_midtraffic,
                                                                                     blanking_histogram, tic_overrun
5    code_gen      dgn_code_gen:30          control  ``||`` to ``&&``      killed    sixteen_channels, lane_seed1
6    code_gen      dgn_code_gen:34          data     ``^`` to ``&``        killed    sixteen_channels, lane_seed1
7    host_port     dgn_irq:95               control  zero to ones          killed    registers, fifo_full,
                                                                                     tic_overrun
8    host_port     dgn_record_arbiter:60    control  ``|`` to ``&``        killed    record_contention,
                                                                                     record_rotation
9    host_port     dgn_irq:84               control  ``1'b0`` to ``1'b1``  killed    registers, fifo_full,
                                                                                     tic_overrun
11   host_port     dgn_meas_latch:149       data     zero to ones          killed    registers, fifo_full,
                                                                                     tic_overrun
13   loop_proc     dgn_loop_regs:132        control  ``==`` to ``!=``      killed    loop_seed1, loop_seed2
14   loop_proc     dgn_loop_regs:164        data     ``1'b1`` to ``1'b0``  killed    one_channel_track,
                                                                                     random_channels
16   sample_front  dgn_histogram:140        control  ``||`` to ``&&``      killed    fe_reset_midtraffic,
                                                                                     blanking_histogram, tic_overrun
17   lane          dgn_lane:514             control  ``!`` removed         killed    lane_seed1, sixteen_channels
18   lane          dgn_lane:475             control  ``!`` removed         killed    lane_seed1, sixteen_channels
19   lane          dgn_lane_pipe:374        control  ``1'b0`` to ``1'b1``  killed    lane_seed1, sixteen_channels
20   lane          dgn_lane_reader:179      data     zero to ones          killed    lane_seed1, sixteen_channels
22   lane          dgn_lane:546             data     ``1'b0`` to ``1'b1``  killed    modes_and_fallback,
                                                                                     handoff_in_pullin
28   acq_engine    dgn_acq_replay:147       control  ``==`` to ``!=``      killed    engine_seed1, search_cold
30   acq_engine    dgn_acq_core:287         data     ``1'b0`` to ``1'b1``  killed    engine_seed1, search_cold
31   acq_engine    dgn_acq_peaks:116        data     zero to ones          waived    engine_seed1, search_cold
32   loop_proc     dgn_cordic:173           control  ``1'b0`` to ``1'b1``  waived    one_channel_track,
                                                                                     random_channels, loop_seed1
34   host_port     dgn_meas_latch:133       control  ``!`` removed         killed    registers, fifo_full,
                                                                                     tic_overrun
35   acq_engine    dgn_acq_core:105         data     zero to ones          proved    formal-acq_core-latest
37   lane          dgn_lane_command:270     data     ``&&`` to ``||``      killed    lane_seed1, lane_seed2,
                                                                                     modes_and_fallback,
                                                                                     nh10_symbols, handoff_in_pullin,
                                                                                     nh20_threshold
38   acq_engine    dgn_acq_drain:96         control  ``==`` to ``!=``      killed    engine_seed1, search_cold
40   chan_seq      dgn_seq_dump:130         control  ``!`` removed         killed    one_channel_track,
                                                                                     handoff_stop_inflight,
                                                                                     modes_and_fallback,
                                                                                     nh20_threshold
41   chan_seq      dgn_seq_result:168       data     ``1'b1`` to ``1'b0``  killed    seq_seed1, seq_seed2
42   chan_seq      dgn_seq_flow:276         data     ``1'b0`` to ``1'b1``  proved    formal-lane_stop-half
43   sample_front  dgn_sample_fifo:228      data     ``1'b1`` to ``1'b0``  killed    core_reset_at_fe_release_seed1,
                                                                                     core_reset_midtraffic,
                                                                                     fe_reset_midtraffic,
                                                                                     reset_sequences,
                                                                                     reset_both_fe_last,
                                                                                     reset_both_fe_last_seed13
44   loop_proc     dgn_loop_block_adder:18  data     zero to ones          killed    one_channel_track,
                                                                                     random_channels, loop_seed1
45   chan_seq      dgn_seq_dump:210         control  ``==`` to ``!=``      killed    one_channel_track,
                                                                                     handoff_stop_inflight,
                                                                                     modes_and_fallback,
                                                                                     nh20_threshold
===  ============  =======================  =======  ====================  ========  ================================

Rows 2 and 23 to 26 left the table when their lines went with the new
sequencer and the sample FIFO's core reset. Rows 39 to 43 were drawn on
the new sequencer files and the sample FIFO and row 44 on the new loop
files, so that 30 rows stand with 15 in control logic. Row 39 did not
build (its fault gave ``if (index_reg = 5'd0)``) and left, and row 45 was
drawn in its place.

Rows 31 and 32 survive their tests and are waived as equivalent, with the
reasons in the table. cells_reg is cleared at every job start before the
job reads it, and a CORDIC that comes out of reset busy runs 16 idle steps
that a start always overrides.

Row 8 changes the record arbiter's rotation mask, so that the waiting
source with the lowest number is always served. Since its jobs were cut
to fit the drain rule, record_contention never has sources waiting
together in an order that the fault changes. record_rotation makes them meet, and the rotation
assertion of the host port checker fails on the mutant. Row 43 keeps the
core's flush request low while a core reset meets a front-end reset, so
the flush of a reset of both domains starts only when the core's reset
ends. With the front end released last within about three lines of the
core, the mutant drops the first samples that reset_both_fe_last counts.
Rows 8 and 43 were run again with
``dv/mutants/run.py host_port`` and ``dv/mutants/run.py sample_front``
after these cases were added.

Row 41 loses the pending STOP of a stop fallback that finds its lane
without room, so the lane keeps the channel running. The sequencer
testbench holds one lane's ready low while a channel in Track loses its
lock with fallback 3, and then requires the lane to have stopped the
channel with its new generation by the second period, after at most one
more dump. Both seeds fail on the mutant and pass on the design. Rows 41
and 42 were run one at a time with the runner, not in a run of the whole
table.

Row 42 sends the STOP of a host command with the half-period dump flag
set. The lane reads that flag only from ARM and HALF_DUMP, and the proof
formal-lane_stop-half (dv/formal/README.rst) shows that the lane's command
port gives the same outputs for a STOP with the flag set as with it clear.
The mutant therefore cannot be told apart at the block's ports. It still
differs on the sequencer's control stream, in a bit that the specification
does not define for STOP.

Row 35 changes the reset value of the core's latest capture period, which
is read only together with its valid flag. The proof formal-acq_core-latest
(dv/formal/README.rst) shows on the mutated core that the capture test, the
register's only reader, always equals the same test on a copy of the
register that resets to zero as in the design.

Coverage
--------

``make coverage`` builds the top-level testbench once in Verilator with
line and branch coverage, runs every top-level case on it, and reports
line and branch coverage per RTL file of rtl/dgn.f against the 90% goal.
dv/coverage/README.rst describes the run and dv/coverage/waivers.txt
lists every exclusion with its reason. The build unrolls the loops over a
lane row and compiles the model at -O2, which runs the cases two to three
times faster than the default -Os. search_target stays out, because it
still runs past the 1,800 s limit for a case. ``make ci`` runs it.

The points of an included header are reported in a row of the header, so
the field tasks of the sequencer (rtl/dgn_seq_fields.vh) are counted once
for each of the three sequencer blocks that include them. A task that a
block never calls is excluded in that block only. The simulation models of
the RAM macros are excluded, because synthesis keeps the macros as black
boxes.

A run of make ci in a fresh clone of this revision's RTL and cases gave
the figures below, over all 109 cases of the coverage run, every one
passing, with no known failure listed.

==========  ===================  =========
Kind        Hit of counted       Coverage
==========  ===================  =========
line        1,401 of 1,417       98.9%
branch      1,457 of 1,512       96.4%
==========  ===================  =========

The misses below were read from an earlier run on the sequencer as first
merged (97.1% of lines and 94.9% of branches, nine cases then failing),
and were not read again from the run above.
Most of the missed points are the sequencer's. No passing case reached
its branches for a full job or command queue and the pending job sent
again later (dgn_seq_dump, dgn_seq_flow and dgn_seq_result), the fallback
to code-only tracking, the missed arm, the mode change into Pull-in, a
stale handoff, a refused access or the time-out of the command wait
(dgn_seq_host). Of the failed cases, reacquire_queue_full,
worst_event_load and interrupts_overrun stopped on the checker's
pending_room assertion, whose count did not allow for a wrapped pointer,
and missed_arm, registers, interrupts, interrupts_fifo,
busy_sequencer_access and command_answer_time failed on register reads or
writes. The register file (dgn_apb_regs) missed the CAPABILITY,
CODE_NOMINAL, SAMPLE_DROPS and DUMP_LOSSES accesses and a write with part
of its strobes, which the registers case makes. The search job check
(dgn_acq_job_check) missed its least lengths for 5, 13 and 15 pairs,
which no search job of a case uses.

The report lists the cover points of the checkers with their counts but
does not score them. Four of the 13 were never hit in the earlier run: c_skip
(dgn_acq_terms_checker), c_hist_restart_at_swap, c_hist_restart_drop and
c_drop (dgn_sample_front_checker).

CI run
------

``make ci`` runs ``make lint`` first, then the proofs (``make
formal-all``), and then ``make coverage``, ``make test``, ``make mutants``
and ``make elab`` side by side under one make with ``-j JOBS`` and ``-k``.
The proofs run alone because sched:reach_stop, which took about 170 s on
a quiet machine, ran past its 300 s limit beside the coverage build. A
proof that does not end as expected fails make formal unless
dv/formal/known_failures.txt lists it with its reason, and then it is
reported as a known failure. Each runner takes a job slot
from that make's jobserver for every case, proof or mutant row it starts
(dv/jobserver.py), and each proof is a make target of its own, so no more
than JOBS items run at once and a stage with idle slots lends them to the
others. Every stage runs to its end, and make ci fails if any of them
failed. The coverage build is started first, because the longest coverage
cases end the run.

A case script's output depends only on the case and model sources and the
seed. dv/tests/run_case.py therefore writes it once into build/case_cache,
under a lock and named by a digest of those sources, and links the files
into each case folder. The suite, the coverage run and the mutant copies
share the cache, so each script runs once per make ci instead of once for
the suite, once for coverage and once for each mutant row that names the
case. A script takes about as much CPU time as the simulation of its case
on the simulator of the suite.

The mutant and proof stages were timed alone with ``JOBS=2`` on a shared
machine with a load of about 25 to 40 on 8 cores, before and after this
change (the cache empty at the start of the run after it, on the merged
design in which rows 17, 18 and 37 follow their moved lines):

===========================  =========  ==========  ==========================
Target                       Wall       CPU (user)  Longest item
===========================  =========  ==========  ==========================
make mutants, before         1,048 s    1,002 s     not recorded
make mutants, after          505 s      846 s       row 30, 101 s
make formal-all, before      278 s      246 s       sched:reach_stop, 127 s
make formal-all, after       375 s      652 s       sched:reach_stop, 166 s
===========================  =========  ==========  ==========================

The six lane proofs did not elaborate in the run before, because the lane
proof wrapper then still drove the lane's former wide control port. The
run after, on the merged design with the lane proofs on control words,
ended every task as expected at a load of about 10. On control
words, phase and reach_commit take 165 s to 235 s each at 48 steps
(dv/formal/README.rst). In the run above the sample FIFO's words took
121 s and flush 112 s. With one step per clock edge, words at its new bound
of 48 steps took 117 s and flush 26 s.

The coverage cases add up to about 9.7 million stream lines. The five
longest took 0.71 ms of CPU time a line on the coverage build, so all of
them take about 6,900 s of CPU time, and the longest (pullin_250hz) about
890 s. The build takes about 310 s of CPU time. The suite took 1,240 s on
2 jobs in an earlier run (at most 2,500 s of CPU time), make mutants took
1,002 s before the shared cache, and the proofs take about 1,000 s with
the lane's. With every item in one pool of eight slots that is at most
about 11,700 s, or 24 minutes, before the savings of the cache, and the
longest case starts within the first few minutes, after the build.

The first .ci/run of the merged design, in a fresh clone on 8 cores, took
about 37 minutes with the earlier split, in which coverage had 6 of the 8
jobs and elab, test, formal and mutants ran in turn on the other 2. That
branch ended last, with make mutants alone taking about 17 minutes, while
the coverage branch took about 32 minutes.

Loop accuracy
-------------

``make loop-accuracy`` runs dv/unit/loop/accuracy.py: 100 runs of 20 s
with C/N0 drawn uniformly from 25 to 40 dB-Hz and binned, 20 ms
predetection, a 10 Hz PLL and a 1 Hz DLL, following the Monte Carlo
method of A Software Receiver for GPS-IIF L5 Signal. Each run closes the
fixed-point loop (the model's loop, to which the loop processor is
bit-exact in dv/unit/loop) and the floating-point loop on interval sums
formed from their own carrier and code errors. The expected values are
the PLL and DLL variance expressions of that paper. Phase is in rad and
code in chips.

===========  ====  ==============================  ================================  =====
C/N0 dB-Hz   Runs  Phase: fixed, float, expected   Code: fixed, float, expected      Slips
===========  ====  ==============================  ================================  =====
25 to 28     16    0.2654, 0.2652, 0.2395          0.04636, 0.04652, 0.04857         0
28 to 31     17    0.1659, 0.1657, 0.1609          0.03040, 0.03023, 0.03161         0
31 to 34     30    0.1111, 0.1105, 0.1086          0.02121, 0.02118, 0.02096         0
34 to 37     17    0.0734, 0.0728, 0.0725          0.01367, 0.01364, 0.01386         0
37 to 40     20    0.0562, 0.0554, 0.0543          0.01060, 0.01049, 0.01036         0
===========  ====  ==============================  ================================  =====

Every bin is within 20% of the expressions (the lowest bin's phase is 11%
above) and within 5% of the floating-point loop. The interval sums are
formed from the errors, not from sample-level dumps, because a full-length
code at 20 ms would need about 10^9 samples a run.

