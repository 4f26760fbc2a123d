Design review
=============

The plan was reviewed twice by reviewers who had no part in it, working
concrete cases through it. Each row below is a fault that held for the
plan, with the change made and the test or run that covers it.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - At 1,023 chips a period is 40,920 clocks and 19 replays of 2,046 +
       63 + 64 clocks need 41,287, so the last replay reads a bank while it
       refills.
     - high
     - R is a job field checked at the job's start against R (2L + 63 +
       set-up) <= 40L; drains overlap the next replay; a replay that cannot
       finish is skipped and counted.
     - search_target (1,207 chips, R = 19, 400 periods, no skip),
       search_refused, engine unit testbench (a job at the budget and one over
       it, with skips counted)
   * - 2
     - A loop job, dump or search result of a channel that is handed off
       or stopped arrives after the change and overwrites the new state.
     - high
     - A per-channel generation is stamped on dumps, jobs and results and
       every stale item is dropped; a handoff sets the pending rates equal
       to the start rates.
     - handoff_stop_inflight; lane unit testbench (stale rate on both
       ports); loop processor checker
   * - 3
     - A front-end reset alone resets the write pointer while the core
       synchronizer samples it, so the core can read stale entries.
     - high
     - The raw reset of each domain holds the other side at once; the
       pointers are cleared only under a request and acknowledge flush,
       never by the reset itself.
     - fe_reset_midtraffic, fe_reset_flowing, core_reset_midtraffic;
       sample front checker property on reads during a flush
   * - 4
     - A peak found early in a 5.56 s cold search has drifted 12 chips by
       the time the job ends.
     - high
     - Peaks are checked after every group; a job can stop on detection;
       otherwise the host runs a refine job before a handoff.
     - search_stop (stop on detection after the first group); the
       handoff from a peak is not built yet
   * - 5
     - Before NH sync a sign-free discriminator on 1 ms prompts has a
       range of 250 Hz, so a signal 260 Hz off settles 500 Hz away.
     - high
     - The lane dumps at the half period in pull-in and the FLL uses a
       four-quadrant discriminator across the two halves (1 kHz).
     - pullin_250hz, pullin_260hz
   * - 6
     - One shared 10 ms window for NH10 sync lets a data symbol change
       make a wrong phase win.
     - high
     - Every hypothesis squares its sum at its own boundary.
     - nh10_symbols, nh20_threshold
   * - 7
     - 256 full-width tap accumulators cost about 20,700 cells and break
       the 45,000-cell target.
     - high
     - 9-bit partial counters spill in rotation into 19-bit sums held in
       two-port register files.
     - synthesis of the tap sums alone: 11,460 cells against 13,000
       (doc/acquisition.rst); make synth: the engine at 24,577 cells
   * - 8
     - A 1,000-bit lane row needs 16 to 22 two-port macros per lane.
     - medium
     - Capture banks hold eight samples a word; arm-time values are written
       into a stopped channel's state fields.
     - make synth: 25 fakeregfile_32x46 per lane
   * - 9
     - A 40-group window at full length is 164 million core clocks.
     - medium
     - The simulator's speed was measured first; tracking tests run on
       1,023-chip codes.
     - doc/verification.rst, simulator speed

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - With the front end silent or in reset no frame starts, so a write to
       a lane context never finds a spare slot and the APB access hangs.
     - high
     - With no frame for ten clocks and the pipeline drained, every clock
       is a spare slot, and the wait after clearing enable counts clocks.
     - apb_no_samples; lane unit testbench (silent stretches)
   * - 2
     - A spare access can read or write the row the other port is writing
       or reading, which a two-port macro does not define.
     - high
     - A spare access goes only to a slot where the other port addresses
       another row; the memory wrapper's checker asserts it.
     - dgn_ram_1r1w checker in every top-level case and the lane unit
       testbench
   * - 3
     - A queued reacquisition job has no time reference, so its NH phase
       and code offset are stale when it starts late.
     - high
     - Every job carries a reference period and is advanced by the periods
       elapsed when it starts.
     - reacquire_behind_host (the channel's job waits behind a host job,
       its code start moving less than a tenth of a half chip);
       search_two_wraps (a start advanced 60 periods from its reference);
       engine testbench
   * - 4
     - When the code start drifts across the capture boundary the NH wipe
       switches one chip late for most of the capture.
     - high
     - The code start is kept unwrapped and the NH index steps at every
       crossing of the boundary.
     - reacq_k100 (K = 100, the code start drifting across the capture
       start); search_two_wraps (a secondary chip change at the second
       wrap); engine testbench
   * - 5
     - A handoff that lands after its arm position starts a period late
       with the old secondary index.
     - high
     - The arm time holds the period as well as the position; a passed arm
       time is reported as a missed arm.
     - missed_arm; lane unit testbench (missed arm)

Review of the area plan
-----------------------

The plan's Area section was reviewed against rates and budgets before the
units were changed.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - A1
     - Shifting code chips instead of samples through the engine's tap line
       gives tap 63 only 1,983 of its 2,046 products at 1,023 chips and
       R = 19, or needs 41,268 clocks against a period of 40,920, or wipes up
       to 63 samples with the previous secondary chip.
     - high
     - The sample shift register, the pre-roll and the secondary wipe at
       the capture wrap stay as built.
     - search_nh_wrap (1,023 chips, R = 19, a secondary transition at the
       wrap, bit-exact)
   * - A2
     - The histogram's 18 bins of 24 bits in two banks stay under the
       4,096-bit macro threshold, so they remain flops with an 18-way read
       multiplexer, about 3,700 cells, and the sample front cannot meet a
       2,000-cell budget.
     - high
     - Counting and host banks go into one small macro through the
       wrapper's MACROS parameter, with one read-modify-write per sample
       and component, and the budget is 2,500 cells.
     - make synth per-unit table; histogram_repeat (one bin on consecutive
       samples, host reads during counting)
   * - A3
     - An adder shared by a data and a pilot partial counter needs an
       operand multiplexer and two 9-bit hold multiplexers without flop
       enables, 27 cells to save 9 adder bits.
     - medium
     - No adder is shared between counters that run every clock. The
       engine's budget is 17,000 cells, with the saving taken from partial
       width, spill selection, drain and scheduler.
     - make synth per-unit table
   * - A4
     - With a pipeline latency of four, channel 0 is read in slot 0 and
       written back in slot 4. A dump-pending bit cleared by the reader in
       spare slot 2 is restored by the write-back, so the dump is sent twice
       or the next epoch counts an overrun.
     - medium
     - A field changed by two agents is written through the row's bit mask
       only by the agent that changes it.
     - lane unit testbench (a dump read between a channel's read and its
       write-back, no duplicate, no overrun)

Review of the changed units
---------------------------

The changed microarchitecture of the sequencer, loop processor, lane,
sample front, host port and engine was written into the design documents
and reviewed against rates and budgets before the units were rebuilt. The
sequencer kept its parallel form in the end, so the findings against its
planned serial processor (R2, R3, R8) were checked against the sequencer
as built.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - The units' own estimates add up to about 48,300 cells with the
       engine at its measured 23,662, over the limit of 45,000 before the
       code generators and the top level are counted.
     - high
     - The engine's tap sums, drain and scheduler were reduced and every
       other unit was changed. The limit is still missed, with the
       sequencer and the engine holding most of the excess.
     - make synth (the README gives the figure)
   * - R2
     - In the planned serial sequencer a STATUS read or an ARM that
       arrives just after a 100-clock NH sync dump has started is answered
       after more than 48 clocks.
     - high
     - The sequencer as built serves the configuration bus beside its dump
       and result processing, so the rule holds. The 48-clock bound is
       asserted in the sequencer checker.
     - busy_sequencer_access (sixteen channels in pull-in and NH sync on
       one epoch, reads, handoffs and stops swept over 2,000 clocks)
   * - R3
     - In the planned serial sequencer an ARM of a channel whose loop job
       is in flight waits for the job while the loop processor waits for
       the sequencer to take the job's result.
     - high
     - Not present in the sequencer as built, where results are taken
       by their own unit. The case was added for the design as built.
     - arm_during_jobs
   * - R4
     - A RATE, SECONDARY or STOP for lane slot 0 can land between the
       row's read and its write-back in the frame of the channel's epoch,
       so the rate takes effect a period late without a LATE event or the
       secondary index stays a period behind.
     - high
     - No fault in the lane as built. The latest-epoch flop and the take
       flags change at the row's read, so a RATE or SECONDARY landing
       before the write-back already sees the epoch in flight and takes
       the late rule, and STOP and ARM finish only after a ten-clock drain.
       Lane checker assertions hold both.
     - lane unit testbench (slot sweep of RATE, SECONDARY and STOP over
       the frame of an epoch on slots 0, 1 and 7); stop_at_epoch
   * - R5
     - A HIST_WINDOW write that meets a histogram read-modify-write in
       flight lets a count of the old window into the new one.
     - high
     - A restart cancels the update in flight unless that update ends the
       window, and clears the live bank's valid bits in the same clock.
     - the sample front checker's shadow copy of the counts, in every
       simulation; histogram_repeat restarts the window with the sample
       port paused, because the model cannot place a restart against
       flowing samples
   * - R6
     - A code length written while a job runs can make one slot skip in
       every period, which restarts the group forever. A second skip at an
       earlier slot in a restarted last capture would release cells that
       were already delivered.
     - medium
     - The specification says that such a job may not end and that
       JOB_CANCEL ends it. The scheduler keeps the highest slot already
       delivered and marks every slot up to it ignored.
     - engine unit testbench (job-restart); the scheduler proof of exactly
       M terms a cell through skips
   * - R7
     - The job checks have no upper bound on L, and a code longer than
       10,240 chips would overrun a capture bank.
     - medium
     - No fault: CODE_LENGTH accepts 16 to 10,230 chips only, and a write
       outside that range is refused.
     - search_long_code_refused
   * - R8
     - The planned sequencer memories (hypotheses and staging) take twice
       the macros their rows need.
     - medium
     - The sequencer as built has 18 macros, listed in its section of
       doc/design.rst.
     - make synth macro list
   * - R9
     - The documents left open the withdrawal of an offered replay request
       on a stop, the shortest code length for sixteen channels, the
       arbitration of the sums memory's read port and the order of the two
       aiding rows of AIDING_COMMIT.
     - low
     - The acquisition document states the withdrawal as the one exception
       to the request rule, and the design document gives the code lengths
       at which sixteen channels keep their dumps and results in time. The
       sums memory's read arbitration and the order of the two aiding rows
       belonged to the planned serial sequencer and loop processor, and
       the design document describes the units as built.
     - none (documentation)

Review of aided reacquisition and automatic handoff
---------------------------------------------------

The specification of aided reacquisition, automatic handoff and the block
walk modulo B was reviewed against the engine's request arithmetic,
scheduler, job checks and queue before the engine and sequencer link was
built.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - H1
     - A reacquisition window that crosses the code end takes its blocks
       modulo B, so every cell on the far side of the wrap from the replica
       gets the replica's NH index. At L = 1,023 with o = 1 and the signal
       three half chips earlier, the true start is pair 2,044 of capture Q,
       where the code period of pilot index n + 2 begins, but the cell is
       wiped with n + 1. With NH20 and K = 10 a term keeps 12.8 % of its
       energy on average (36 % at best), so the job ends undetected and the
       channel stops. At L = 16 (B = 1) every window wraps.
     - high
     - Reacquisition blocks are signed and taken without the modulo, so a
       cell past either end of the code keeps its wrap count w in the
       start and the NH index follows it. Peak offsets are reported modulo
       2L, and a cell 2L or more above the window's first cell is a
       duplicate and left out.
     - engine unit case job-reacq (block -1, p + 1 = N); model self-tests
       test_window_across_the_code_end_keeps_the_nh_index and
       test_start_of_a_block_before_the_code_keeps_its_wrap;
       reacquire_not_found (window from block -3). No top-level case
       has a signal across the code end.
   * - H2
     - The first block floor((o + 32) / 64) - floor(c / 2) rounds o to the
       nearest block edge, which suits even c only. With c = 1 and
       o = 64 m + 40 the job searches offsets 64 m + 64 to 64 m + 127 and
       misses the replica's own offset, as it does whenever o mod 64 is 32
       or more. With c = 3, o can sit 32 half chips from the window's edge.
     - high
     - The first block is floor((o + 32 - 32 c) / 64). This is the present
       value for even c and places o in the middle block for odd c.
     - model self-tests test_window_is_centred_on_the_offset and
       test_window_middle_is_within_half_a_block_of_the_offset; engine
       unit case job-reacq
   * - H3
     - The automatic handoff writes the channel's INIT registers, ARM_TIME
       and LFSR states, which the host may be filling for a handoff of its
       own. The host writes channel 5's registers for PRN 9, the channel's
       reacquisition job detects and its handoff is carried out, and then
       the host's COMMAND 1 arrives. That handoff carries the newer
       generation and is valid, so channel 5 restarts on the job's LFSR
       states, rates and arm time. The same happens when both arrive within
       one clock and the automatic handoff goes first.
     - high
     - None in the design. The registers are written so that the host can
       read where the channel was armed. The specification states this
       outcome and that a handoff the host stages for the channel is
       written after the automatic one has been carried out or dropped.
     - reacquire_stop_restart reads the INIT registers after a dropped
       handoff; no case stages a host handoff against an automatic one
   * - H4
     - A host job with automatic handoff is compared with the channel's
       4-bit generation only when its handoff is carried out. Job J for
       channel 3 is pushed at generation 6 behind a 5.56 s cold search.
       The host hands channel 3 to another PRN, which fails NH sync and
       takes fallback 0 fifteen times. When J ends detected the generation
       is 6 again, so J's handoff replaces the host's channel.
     - high
     - A host job's handoff is dropped when the channel's generation
       advances at any time between the push and the handoff, and the job
       still writes its record. A running channel job is compared with the
       channel's generation on every clock, so the first advance drops it
       and no wrap can bring it back.
     - engine unit cases job-advance-wait, job-advance-run and
       job-advance-other; model self-test
       test_host_handoff_is_dropped_after_any_generation_advance
   * - H5
     - The reacquisition job takes INIT_DATA_STATES and INIT_PILOT_STATES,
       which the host may rewrite while the channel runs to stage its next
       handoff. Channel 4 tracks PRN 2 and the host stages PRN 9. Channel 4
       loses lock with fallback 2, and the job searches PRN 9 around PRN 2's
       replica. It ends undetected and stops the channel, or finds PRN 9
       and hands channel 4 over to it.
     - medium
     - None in the design, because the lane's copy of the states has no
       read path to the sequencer. The specification states that the job
       takes INIT_DATA_STATES and INIT_PILOT_STATES at the request and that
       the host must not stage other states there while the channel can
       fall back to 2.
     - model self-test test_job_takes_the_lfsr_states_at_the_request; no
       top-level case
   * - H6
     - A channel whose NH sync fails takes its fallback with the pilot
       index it was handed off with, which is not synchronized. With
       fallback 2 the job's NH phase n + 1 is then off by an unknown shift,
       and with NH20 and K = 10 a term keeps 12.8 % of its energy for a
       shift of one and 4 % for a shift of seven. A signal that pull-in had
       found is missed and the channel stops.
     - medium
     - While CHANNEL_STATUS[12] is clear, fallback 2 is taken as fallback 0,
       pull-in again from the current rates.
     - model self-tests test_failed_nh_sync_takes_fallback_0_for_2 and
       test_track_without_nh_sync_takes_fallback_2; the sequencer
       checker asserts that no channel goes from NH sync to Reacquire.
       No top-level case fails NH sync with fallback 2.
   * - H7
     - The arm period Pa = p_last + 4 leaves two periods and 20 a clocks
       after the last replay of capture p_last, which may end when the
       writer returns to its bank in period p_last + 2. At L = 16 and a = 0
       that is 1,280 clocks. The spill and drain take about 150, the floor
       32 and the handoff arithmetic about 158 as for a request, and the
       sequencer may take 1,000 to carry out a handoff, about 1,330 in all,
       or 2,330 when a host command to the channel goes first. The channel
       then reports a missed arm. At 1,023 chips (81,840 clocks) and 10,230
       chips (818,400 clocks) the lead is ample.
     - medium
     - Pa = p_last + 8, which leaves about 3,800 clocks at L = 16 and costs
       8 ms at full length.
     - search_auto_handoff and search_refine_handoff check ARM_TIME at p_last
       + 8 on 1,023-chip codes; no case runs the handoff at L = 16
   * - H8
     - Automatic handoff forms t from the register JOB_REFERENCE. A
       reacquisition job's reference is Q, and the host may stage a new
       JOB_REFERENCE after it pushes a job. With job A pushed at reference
       1,000 and job B then staged at 50,000, a literal reading moves A's
       arm offset by 49,000 D, 213 half chips at 250 Hz and L = 10,230.
     - medium
     - t = (Pa - the job's reference period) modulo 2^32, the reference
       being JOB_REFERENCE at the push for a host job and Q for a channel's
       reacquisition job.
     - search_refine_handoff (the refine job keeps the cold job's reference);
       record_contention and record_rotation (JOB_REFERENCE restaged while
       earlier jobs wait or run, none of which hands off); no case
       restages JOB_REFERENCE behind a job that hands off
   * - H9
     - At L = 16 (B = 1) the reset REACQ_CONFIG (c = 2) walks block 0 twice,
       so peaks 1 and 2 are the same offset, the floor counts every cell
       twice and twice the replays run. A c of 5 or more at L = 16
       (5 x 159 = 795 > 640 clocks), or c = 9 below L = 52, fails the
       period budget, so every fallback 2 ends as a stop with no record
       that gives the reason.
     - low
     - R = min(c, B), which fits the period budget at every legal L, so a
       reacquisition job is refused only when L changes between the request
       and the take.
     - engine unit case job-reacq-short (R = min(9, 1)); model self-test
       test_short_code_takes_one_block
   * - H10
     - A JOB_CANCEL that meets the record of a finishing job with automatic
       handoff lets the record complete, but a cancelled job hands nothing
       off, so the handoff is undefined. In the same way a peak list record
       that has begun when the channel is handed off carries the old
       generation and can follow the Armed record, against the rule that
       no record of the old generation does. The engine document still has
       JOB_CANCEL stop the running job, which it may not do to a channel's
       job.
     - low
     - A job whose record has begun is no longer cancelled or dropped. Its
       record completes and its handoff is offered, and the generation
       check decides. The engine document's JOB_CANCEL row leaves a
       channel's job running.
     - none
   * - H11
     - The order among several channels' requests is free, so a fixed
       priority conforms. With enough channels cycling through Reacquire,
       Pull-in and loss of lock, one channel's request waits without bound
       while its lane coasts, and the host queue never starts.
     - low
     - Every waiting channel is served before any channel is served
       twice, and a host job waiting at the queue head is taken after at
       most one channel job.
     - model self-test
       test_channels_in_rotation_and_the_queue_head_after_one_channel_job;
       engine unit case job-reacq-busy. The specification now asks
       only that every waiting channel is served before any is served
       twice, because the sequencer picks a channel when its request
       slot frees, not when the engine takes it.
   * - H12
     - The state table says Reacquire coasts on aiding and the text says the
       lane keeps the rates of the Reacquire status record. Neither says
       what a RATE_CODE write or an AIDING_COMMIT does to a channel in
       Reacquire or to its job's bin.
     - low
     - The channel coasts at its latest rates. A RATE_CODE write applies to
       the lane as in Track and leaves the job's bin, and committed aiding
       is used from the handoff on.
     - none
   * - H13
     - A front-end reset between the job's last capture and the arm time
       stops the sample count while the signal moves on by at least the
       eight samples of the reset, so the channel starts two chips or more
       off and pull-in cannot recover it. A job that spans the gap sums
       captures from both sides of it.
     - low
     - None in hardware, as for every running channel. The specification
       states that channel jobs and automatic handoffs are not corrected for
       a sample gap and that the host stops its channels after SAMPLE_GAP.
     - none

Review of the serial sequencer
------------------------------

The design of the sequencer as one serial event processor over one context
memory was written into the design document and reviewed against its
budgets and against concrete cases before and while the RTL was written.
The reviewer found the stated budgets correct (135 clocks for the longest
NH sync dump, 3,392 clocks for the heaviest period, the 128-chip and
403-chip figures).

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A one-bit rate toggle loses two RATE_CODE writes that both land
       before the processor serves the first, because the toggle returns
       to its applied value.
     - high
     - A per-channel pending bit, set by the host side and cleared by the
       processor in the clock it reads words 10 and 11; a set in the clock
       of a clear wins.
     - none yet (the write pairs of random_channels and rate_epoch_tic
       are one at a time)
   * - R2
     - A move noted at a dump (to NH sync, to Track, or a fallback) is
       carried out only by the result of that dump's job. If the job is
       dropped for lack of room, or a mode change makes its result stale,
       no result comes and every later dump is dropped.
     - high
     - A job that carries a noted move is never dropped: it stays pending
       and goes out through the retry event as soon as the loop processor
       has room. Every microsequence that renews the generation clears the
       positions word, and with it the noted move.
     - busy_sequencer_access, sixteen_channels (one-job loop receiver)
   * - R3
     - Lane operations and control jobs (HALF_DUMP, SPACING, STOP, INIT,
       RESUME) could be refused by a receiver without room and lost, so
       the lane or the loop processor keeps an old generation and every
       later dump or job is dropped.
     - high
     - A command is taken only when its lane has room, and its INIT or
       STOP job goes pending when the loop processor has none. A pending
       job is sent by its own retry event as soon as there is room. A
       pending HALF_DUMP, SPACING or STOP is sent at the channel's next
       dump whatever that dump's generation, because the lane keeps the
       old one until it takes the operation.
     - registers, interrupts_fifo (commands back to back); sequencer
       unit testbench
   * - R4
     - The move to Track would be carried out one period early, by the
       result of the dump that accepts the second component.
     - high
     - No fault in the sequencer as built: an accepted component is marked
       taken at the next dump, and the move to Track is noted at the dump
       where both are taken, after its Costas job. A SECONDARY that reaches
       the lane late is still marked taken one dump after its acceptance,
       so in that case the channel enters Track a period early.
     - nh10_symbols, nh20_threshold; sequencer unit testbench (indices
       checked against the signal's after sync)
   * - R5
     - A RATE_CODE write that completes just before an epoch frame reaches
       the lane only when the processor serves the rate event, up to the
       length of the microsequence under way later, so the rates apply an
       epoch late.
     - medium
     - None in this version. The host side would have to send the lane
       RATE itself.
     - none
   * - R6
     - The 403-chip figure leaves out the time the sequencer holds each loop
       result (25 clocks, up to 73 with two record waits).
     - medium
     - The specification states 430 chips for loop results of sixteen
       channels in time.
     - none (documentation)
   * - R7
     - A loop job queued before a mode change or fallback still runs,
       because the loop processor checks a job against the generation set
       by its own INIT and RESUME jobs.
     - medium
     - The loop processor compares each loop job with the sequencer's
       generation flops of its channel, which the engine already reads. The
       integrators and the lock row are written after a commit step, and a
       job whose channel has moved before that step writes no state row
       and sends no outputs.
     - mode_change_stale_job, loop_seed1 and loop_seed2 (generation moves
       while jobs wait or run)
   * - R8
     - A host access in the middle of a stream would leave the stream
       without its next word.
     - medium
     - No host access takes the memory while a stream runs, and the
       processor never waits for the host side.
     - the sequencer checker's stream assertions in every simulation
   * - R9
     - The reacquisition request would carry the latest carrier rate,
       which RATE_CODE writes and coast results change.
     - medium
     - The request carries the rates of the latest status record (words 22
       and 23), which only the Reacquire record sets while in Reacquire.
     - reacquire_found, reacquire_not_found
   * - R10
     - A coast job is an ordinary TRACK job, so the loop processor runs its
       lock test and C/N0 estimate on zero sums.
     - medium
     - Coast jobs have a job type of their own (COAST). The loop processor
       runs them in TRACK_MODE 2 without the lock test, the moments, the
       estimate and the lock row write, and the sequencer writes only the
       latest rates from their results, so no record, lock change or
       fallback follows.
     - loop_seed1 and loop_seed2 (coast channel), sequencer unit testbench
       (Reacquire with coast jobs)
   * - R11
     - With every channel given a stop and a handoff at once and the output
       FIFO full, the last command's outcome shows after more than 1,000
       clocks.
     - medium
     - None. The bound of 1,000 clocks holds for commands that do not queue
       behind those of every other channel.
     - none
   * - R12
     - A host write to an INIT register between the reads of one handoff
       tears the handoff.
     - low
     - None. The host must not stage a handoff while one of the same
       channel is pending, as for automatic handoffs.
     - none
   * - R13
     - A host that writes RATE_CODE every 12 clocks keeps the processor
       busy with rate events, which outrank dumps, so dumps are lost.
     - low
     - None in this version.
     - none
   * - R14
     - Sixteen stops of a channel while its loop job waits in the loop
       processor bring the generation back to the job's, and the job's
       result is taken.
     - low
     - None in this version.
     - none

Review of the serial sequencer plan
-----------------------------------

Before the serial sequencer, the microsequenced loop processor and the
word streams were built, the plan was reviewed against rates and budgets
in ordinary operation. Rows S1 to S5 are its findings, and the fix of each
is part of the units as built.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - The engine's job queue is full of cold searches when a channel
       falls back to aided reacquisition. Its request stream waits on
       ready for up to 5.56 s, so no dump of any channel is taken and
       every loop runs open.
     - high
     - A stream starts only when its receiver's ready promises room for
       the whole payload. Otherwise the channel's context keeps the work
       pending and a later dump tries again.
     - reacquire_queue_full (a request behind a full host queue while
       fifteen channels track, no DUMP_OVERRUN, no LOOP_LATE)
   * - S2
     - Handoffs of two channels written back to back, with NH sync dumps
       and loop jobs running, keep the second write waiting past the
       configuration bus's 48 clocks, and an aiding write can wait out a
       1,000-clock loop job.
     - medium
     - Host writes, commands included, are answered once in memory, and a
       command sets a pending bit (CHANNEL_STATUS[14]) that the processor
       clears. The loop processor's state memory gives the host its port
       ahead of a running job.
     - command_answer_time (every channel register access within 48
       clocks, a_channel_bound in the top checker), loop unit testbench
       (host reads and aiding writes during every job), sequencer unit
       testbench
   * - S3
     - The processor reads a staged word, copies it and clears its new
       bit, and a host write between the read and the clear is answered
       and never applied.
     - medium
     - Every context word has one writer. Staged words are written by the
       host side only, active copies by the processor only, and a commit
       is requested by a count (a pending bit for RATE_CODE) that the
       processor copies when it applies the words.
     - staged_write_commit, staged_write_held
   * - S4
     - At L = 63 with a set-up of 20, R = 12 passes the job check, but one
       squarer needs about 262 clocks for a replay's 256 squares against
       a 209-clock replay, so a bank is reused before it drains.
     - medium
     - A replay waits for its bank to drain, and a job is refused when
       R (max(2L, D) + 63 + 64) > 40 L, with D = 264 clocks in either
       mode, because the peak list takes one cell every four clocks.
     - search_refused (the largest R admitted and the next refused),
       engine unit cases job-drain and job-drain-pilot (exactly M terms a
       cell checked by the terms checker)
   * - S5
     - A carrier rate lands in spare slot 9 of frame n and the code rate in
       slot 8 of frame n + 1, so the channel's epoch in frame n + 1 runs a
       period with the new carrier and the old code rate.
     - medium
     - A receiver acts on a streamed operation only at its last word.
     - rate_write_straddle (RATE_CODE writes swept over a frame around
       two channels' epochs, bit-exact to the model), lane slot
       testbench (streamed RATE straddling the epoch read)

Review of the commit window and the change frame
------------------------------------------------

The commit window between the loop processor and the sequencer, and the
change frame that ends a skipped period, were reviewed from their RTL
against the rules of the specification by a reviewer who had no part in
them. No fault was found in the change frame. Rows C1 to C3 are the
findings on the commit window.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - A mode change and a stop are written back to back. The mode change
       moves the channel before its job's commit step, the window closes,
       and the stop is taken while the job still stands at the step. The
       loop checker's commit check fires although the job is dropped and
       the records are right.
     - medium
     - The check holds only for a job whose window is open, and the design
       document says that a moved job passes its commit step without
       effect.
     - mode_change_stop_commit
   * - C2
     - The sequencer checker compared command_held and command_channel with
       the expressions they are assigned from, so it could not fail.
     - low
     - The check is gone.
     - none needed
   * - C3
     - A command held back by the window waits for its job's result, which
       ranked below every channel's commands and rate writes. A burst of
       stops and handoffs to all channels holds that command about 1,600
       clocks, past the 1,000 clocks of the specification.
     - medium
     - A result goes ahead of host work while a command of its channel
       waits.
     - none, worked out by hand only (Known issues)
