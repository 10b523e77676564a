Minnow-RC top-level verification
================================

We verify ``mrc_top`` at its ports against the bit-exact C reference model,
which is called from the testbench through DPI-C. The testbench, the model and
the tests are written from the Minnow-RC interface specification alone.

Testbench
---------

The testbench is module-based SystemVerilog with tasks (``dv/tb``). One
process runs every clock edge. It first observes the handshakes of the cycle
that has just ended and reports them to the model in the specification's
in-cycle order (frame end, requests from port 0 up, feedback from port 0 up,
APB), then checks the responses, and only then drives the next cycle. A test
is a task that queues work for this process and waits on its counters, so the
test thread never races the clock edge.

* Clock and reset. ``rst_n`` changes on the falling edge. Cycle 0 starts at the
  second rising edge after ``rst_n`` rises, where ``mrcm_init`` is called. The
  testbench counts ``TIMESTAMP`` itself from there.
* APB. ``apb_write`` and ``apb_read`` follow APB4 with any number of wait
  states. ``apb_pprot`` carries arbitrary values. Every completed access is
  reported to the model in its completion cycle, and PSLVERR and the read bits
  the model predicts are compared. An access on the bus when ``rst_n`` falls
  is held through the reset and completes after release. Where the model
  reports a value as unknown (a PSLVERR or an interrupt level it cannot fix in
  that cycle), the compare is skipped and counted in the summary.
* Pipelines. Each port sends on a fixed slot grid (48 cycles by default, phase
  12 cycles per port) with optional bursts, so acceptance never depends on
  response timing. Streams are bound to ports and send frames of N blocks in
  coding order. A frame end goes out only once every response of the frame
  has arrived. The frame-end control either ends every stream with traffic in
  one transfer, no earlier than ``GUARD_CYCLES`` after the last one, or ends
  each stream as soon as it may. Directed requests and frame ends can be
  placed in an exact cycle.
* Statistics. MAD, VOD and P0 come from a hash of the seed, stream, frame and
  block, with letterbox bars (rows of zero MAD and VOD and P0 of 255), a
  fade to black and the random walk of ``accuracy_small`` as options.
  Because no draw depends on the order of others, a fault on one stream
  cannot change another stream's stimulus.
* Seed. Every draw of the testbench is a hash of the ``+seed`` plusarg: the
  statistics and plant noise with the stream, frame and block, and the
  response backpressure and reset noise with the clock edge. One list seed
  therefore gives the same stimulus in the simulator and in Verilator. Only
  the start state of ``+random_start`` tests is drawn by each simulator in
  its own way. In ``make test-top`` and ``make test-verilator-top`` over the
  whole list, every test printed the same lines in both, apart from the
  simulators' own messages.
* Entropy-coder plant. Each response gets one feedback with its tag, sent a
  fixed number of cycles after the request's acceptance (the lag in request
  slots times the slot spacing). The bits follow
  S = xi1 * sqrt((sigma * sqrt(VOD) + sqrt(MAD)) / Q) + xi2 with
  Q = 2^((QP - 4) / 6). Sigma drifts within 0.85 to 1.15, xi1 within 102 to
  154 and xi2 within 3 to 9 bits per block along slow sines, and each block
  has 15% noise. ``accuracy_small`` replaces the sines by a random walk and
  sends each feedback a drawn 5 to 40 cycles after its response.
  A test can drop a feedback or every feedback of a stream, hold it until a
  chosen cycle, or inject feedback with a bogus tag or an unknown block,
  either in a free cycle or ahead of the port's scheduled feedback. The bits
  fed back are summed per stream and frame for the accuracy test.
* Scoreboard. Each port keeps a queue of expected responses. Every response is
  checked for QP, status, stream, frame and block, exactly once and in port
  order, and its tag is then bound in the model. The testbench numbers each
  port's accepted requests from reset, as the block does for the age of its
  entries, and a tag given again while its entry is live (its feedback not
  sent, and the request that ends its life not yet accepted) is an error. The
  latency from acceptance to the first cycle the response is valid is measured
  on every response and bounded at 40 cycles in tests that run at the
  specified load. Where a test asks for it, the QP of every served response is
  also compared with the model's real-valued twin.
* Turn order. Where a test asks for it, a reference of the round-robin rule
  follows the requests of every port and the cycle from which the oldest
  unserved one is eligible. A request answered in cycle a was served in cycle
  a - 24, so at each answer the reference counts the services of the other
  ports from that cycle to the request's own service. The first response out
  of turn is printed with its cycle, port and stream.
* Quiet-point checks. Once nothing has been in flight for 16 cycles, STATUS,
  ERROR, FULLNESS and the four LEDGER registers of each stream, both
  IRQ_SUMMARY words and ``mrc_host_irq`` are compared with the model.
* Reset noise. A test can drive every valid, ``apb_psel`` and ``apb_penable``
  high with random payloads while ``rst_n`` is low. Anything the block
  accepted in reset would then show up as a difference from the model.
* Watchdog. A test that runs past its clock-edge limit (``+watchdog=N``,
  2,000,000 by default) ends with TEST FAILED. Every test ends with a summary
  and exactly one of TEST PASSED or TEST FAILED. A test also fails when the
  model counts calls it could not accept (``mrcm_protocol_faults``), because
  the testbench then reported an impossible sequence.

The checker ``mrc_top_checker`` is bound to ``mrc_top`` and holds concurrent
assertions on the ports:

* every ready and valid output, ``apb_pready`` and ``mrc_host_irq`` are low
  while the block is in reset, including the two edges of the synchronizer,
  from the second clock edge of the simulation on;
* ``mrc_ec_fb_ready`` and ``mrc_pipe_fe_ready`` are high outside reset;
* on every handshake, valid stays high and the payload stable until ready;
* a response is valid only while the port has an accepted request without a
  response;
* APB4 phases: enable only with select, setup followed by access, the access
  held through wait states, and known read data and PSLVERR at completion
  (read data of the shadow words excepted, see the readings below).

Tests
-----

Tests are selected with ``+test=NAME`` and listed with their seeds in
``dv/tests/list``. Tests known to fail are listed in
``dv/tests/known_issues`` with their reasons.

.. list-table::
   :header-rows: 1

   * - test
     - set-up
     - what it checks
   * - ``smoke``
     - one stream, N = 16, four frames, guard 2,000
     - the first TIMESTAMP read against the testbench count, ID and reset
       values, an unlisted address, a request one cycle before and one exactly
       at the cycle the stream turns ACTIVE, latency bound
   * - ``reset_registers``
     - right after reset
     - the reset value of every global register and of STATUS, JOB_FRAME,
       ERROR and ERROR_ENABLE of every stream
   * - ``register_scope``
     - streams 1 and 2, guard 1,000
     - writes that must not reach other registers: the debug address read
       back, an error bit left alone by writes elsewhere with that bit in
       their data, and a flush written together with enable
   * - ``debug_reads``
     - streams 0 and 1 of 16 blocks, guard 2,000, FB_TIMEOUT 1,500, a cycle
       watchdog of 60,000 edges
     - a context debug read of the low 16 words of every bank, while both
       streams are ACTIVE and again between their frames, finishes and
       leaves the QPs matching the model
   * - ``random_init``
     - four streams, three frames, started from a random state of
       ``mrc_top``
     - nothing the block returns depends on its state before reset
   * - ``backpressure``
     - eight streams, ``pipe_mrc_rsp_ready`` random at 30% to 75%
     - responses correct and in order under backpressure
   * - ``burst_same_stream``
     - one stream, requests back to back, then bursts of four
     - correct QPs when one stream's requests come closer than 24 cycles,
       latency reported but not bounded
   * - ``letterbox``
     - eight streams with one or two rows of black bars
     - zero complexity blocks, the zero share denominator and QP at
       ``qp_min``
   * - ``fade_to_black``
     - eight streams fading to black over two to four frames, six frames
     - whole frames of zero complexity
   * - ``full_load``
     - 64 streams on four ports at one request per 48 cycles, N = 40, three
       frames, guard 30,000
     - every frame end carries all 64 streams, latency at most 40, no request
       stall, each job of the last frame end finished within 30,000 cycles and
       in ascending stream order (JOB_FRAME, JOB_TIME), every job ready after
       the one before within 480 cycles of its ready cycle or 262 of the
       previous finish, whichever is later, with the whole-job times of that
       frame printed
   * - ``full_load_aligned``
     - as ``full_load`` with all four ports sending in the same cycle, one
       frame
     - the specified worst case of the latency bound (40 cycles on the fourth
       port)
   * - ``refit_bound``
     - as ``full_load`` with feedback exactly 256 blocks behind, two frames
     - no request stall, latency at most 40, and every job of the last frame
       end finished within 30,000 cycles and in ascending stream order
       (JOB_FRAME, JOB_TIME), every job ready after the one before within 480
       cycles of its ready cycle or 262 of the previous finish, whichever is
       later, with the whole-job times of that frame printed
   * - ``big_frame``
     - two streams with N = 138,240, the first and last 64 blocks of three
       frames
     - both ends of the block index, the last blocks' feedback matched
       (LEDGER registers), block indices at and beyond N clamped
   * - ``reset_mid_traffic``
     - eight streams, reset in mid-frame a cycle after an APB read
     - an APB access and a request both accepted in cycle 0 after the reset,
       then full service after a new start
   * - ``reset_random_start``
     - ``reset_mid_traffic`` from a random state of ``mrc_top``
     - the same, with the first reset taken from an arbitrary state
   * - ``reset_quiet``
     - four streams, three resets: with every input valid in reset, with only
       an APB write in its access phase, held through the reset, and with only
       feedback in flight
     - no port ready in reset (top checker), no transfer taken in reset,
       reset values after each reset, full service after a new start
   * - ``apb_reset_hold``
     - reads of ID and writes of MAD_MAX and FALLBACK_QP, each either in its
       access phase when ``rst_n`` falls or set up in the last cycle of reset
     - the access completes after release, the read returns the reset state
       and the write reads back, each within 200 clock edges of release
   * - ``errors_isolation``
     - ``full_load`` twice from reset, the second time with a dropped
       feedback, a wrong-port request, a MAD above ``MAD_MAX``, feedback for
       an unknown block and a bogus tag, all on stream 5
     - every other stream's QP sequence identical in both runs, both runs
       matching the model, errors charged to stream 5 only
   * - ``isolation``
     - eight streams, stream 5 alone on port 1, twice from reset; in the
       second run stream 5 is flushed with a request in flight, rewritten
       while DISABLED with twice the rate and G = 8, restarted, sent MAD, VOD,
       P0 and a block index out of range, and sent feedback with an unused
       tag and with a live tag and an unknown block
     - every other stream's QP sequence identical in both runs, both runs
       matching the model, ERROR set on stream 5 only, IRQ_SUMMARY and
       ``mrc_host_irq`` showing stream 5 only
   * - ``isolation_collide``
     - as ``isolation`` with streams 1 and 5 sharing port 1 and feedback
       landing one cycle before a request slot; in the second run two bogus
       feedbacks of stream 5 take 24 of stream 1's feedback cycles
     - the same compare. Stream 1's feedback then counts one request later,
       which rule 2 lets change its QPs, so a difference here is the known
       limitation of a coder that delays one stream's feedback for another's
   * - ``error_table``
     - streams 0 to 3 and the DISABLED stream 10, guard 1,000, every
       ERROR_ENABLE bit set
     - each error of the table raised alone (18 cases: MAD, VOD, P0 and block
       index clamped, NOT_ACTIVE, WRONG_PORT, BAD_FRAME, unknown feedback with
       a tag beyond the pool, a retired entry, another block, frame, stream or
       port, FE_IGNORED on a DISABLED stream and too early, BUF_OVERFLOW,
       BUF_UNDERFLOW, FB_TIMEOUT), then seen in the response status, ERROR,
       IRQ_SUMMARY and ``mrc_host_irq``, and cleared by W1C with the interrupt
       falling. Live entries stay untouched by the unknown feedback.
   * - ``no_record``
     - one stream, GUARD_CYCLES 160 and FB_TIMEOUT 150 after the start, every
       frame waiting for its timeout, a frame end and a request in the cycle
       the guard allows
     - a NO_RECORD response with its error bit
   * - ``meetings``
     - streams 0 and 1, guard 1,000, directed transfers
     - each row of the specification's meetings table in an exact cycle (frame
       end and request, request and feedback, request and flush write,
       feedback in the timeout cycle, frame end and feedback with an empty
       buffer), with a failure if the meeting is not reached
   * - ``buffer_clamp``
     - stream 0 alone on port 0 with watermarks 200 bits above and 600 below
       its initial fullness, frames ended in fixed cycles, three runs: quiet,
       ports 1 to 3 loaded at one request per 12 cycles, and watermarks out of
       reach
     - stream 0's QPs identical quiet and loaded, and different from the run
       without reachable watermarks, so the clamp was used
   * - ``levels``
     - two streams each at G = 4, 8 and 16, six frames, from a random state of
       ``mrc_top``
     - the first frame of every level after the start, whose record comes from
       level state written only by the start
   * - ``commit_quiet``
     - one stream at G = 4 with one HGOP per intra period, twice from reset; a
       commit lowering ``qp_max`` to 25 and doubling the rate, written two
       cycles before the frame end of frame 1 and then just after it
     - both commits land on frame 4: no QP above 25 from frame 4 on and some
       before, all matching the model, CTRL.commit and a refused shadow write
       while the commit is pending
   * - ``commit_load``
     - as ``commit_quiet`` on stream 63 of 64 streams under full load, whose
       job is the last of every frame-end transfer
     - the same, with the job of the deciding frame end running long after
       the commit
   * - ``commit_structure``
     - three streams at G = 4 with N = 8 and two HGOPs per intra period,
       guard 2,500, four runs from reset with a commit on one stream in frame
       1, 6, 7 or 3 that takes it to G = 8, 8, 1 or 16, N = 12, QP 12 to 40,
       fewer HGOPs, three times the rate, a smaller buffer and new weights,
       22 frames
     - every response against the model through the commit, whose limits
       land at an HGOP start and its rate and structure at a later intra
       period start, with CTRL, JOB_FRAME and FULLNESS read every 700 cycles
   * - ``commit_sensitivity``
     - three streams at G = 4 with two HGOPs per intra period, a commit on
       stream 1 in frame 1 that takes it to G = 8 with one HGOP per period,
       34 frames
     - the level 3 targets from record 24 on, the first after the commit
       that use ``Javg[3]``, which the commit restarted with every
       ``seeded[l]``
   * - ``accuracy``
     - one stream each at G = 4, 8 and 16 with intra periods of 32 frames, N =
       99 (QCIF), 10 intra periods per stream (``+periods=N`` sets the
       count), the drifting plant with 15% noise
     - error ratio and twin QP of the closed loop and the ``LOOP_CTRL``
       bounds on every record, see Closed-loop accuracy
   * - ``accuracy_small``
     - one stream on port 1 with N = 8, three runs from reset at G = 4, 8
       and 16, 10 intra periods each, the random-walk plant, guard 480 and
       timeout 400
     - as ``accuracy``, see Small frames under Closed-loop accuracy
   * - ``loop_limits``
     - one stream at G = 4, two HGOPs per period, 32 blocks, weights I 8.0,
       P 2.0 and B 1.0, ``LOOP_CTRL`` at qp_step 2, fit_spread 2,
       xi2_share 12 and target_spread 2, 48 frames with rate commits in
       frames 12 (to 1/64 of the rate) and 28 (back)
     - every response against the model, through forced ``qp_max`` records
       and the model records after them. The records are checked as in
       ``accuracy`` at these limits, and the test fails if no record was
       forced or no model record followed a forced one in its slot
   * - ``identical_q``
     - one stream at G = 1 with the same statistics in every frame, held at
       QP 30 by ``qp_min = qp_max`` for 20 frames, then released to 10 to 51
       by a commit
     - every held QP is 30, the records prepared from the held history keep
       the default sigma, xi2 and log2 xi1 (less the offset), QPs move after
       the release and a later record carries a fit
   * - ``regs_header``
     - right after reset, before any write
     - every address in ``sw/include/mrc_regs.h`` and a set of unlisted ones
       read once, judged by ``dv/tests/cases/regs_header_check.c`` (reset
       value, decode or PSLVERR) and by the model
   * - ``gating``
     - streams 0 to 2, guard 1,000
     - status codes INACTIVE (DISABLED, STARTING, FLUSHING), PORT, FRAME and
       CLAMPED with their order of precedence, frame ends ignored on a
       DISABLED stream and too early, refused shadow writes, W1C of ERROR,
       flush to DISABLED and restart, feedback of an old generation, writes
       to read-only and unlisted addresses
   * - ``timeout``
     - two streams, guard 3,000, FB_TIMEOUT 1,000, five frames
     - a feedback that never comes, one accepted in the timeout cycle (does
       not count) and one a cycle earlier (counts), the FB_TIMEOUT error bit,
       later QPs, and the history entry through the debug window
   * - ``timeout_edges``
     - streams 0 and 1 of 16 blocks, guard 1,500, eight frames
     - frames closed by their last feedback under FB_TIMEOUT 1,000, timeouts
       of 0, 1 and 2 cycles, and under FB_TIMEOUT 400 a held feedback
       released one cycle before the timeout and in its cycle, each judged
       by the later QPs and registers, latency bound
   * - ``age_edges``
     - stream 0 and a filler stream alone on port 0, guard 2,000, five held
       entries of stream 0 at port requests 31, 32, 64, 96 and 128, the last
       two gated
     - the request that ends each entry's life placed in an exact cycle, with
       the feedback one cycle before it (counts), in its cycle and one cycle
       after it (unknown feedback, UNKNOWN_FB, LEDGER registers and FULLNESS
       unchanged), the same for gated entries, and the frame with dead blocks
       ending only through its timeout; the test checks these registers
       against its own expectations as well as the model's
   * - ``flush_generations``
     - stream 3 alone on port 3, guard 1,000, FB_TIMEOUT 600, nine flushes
       with restart, every generation leaving held feedback on blocks of its
       own
     - each flush's end from a request one cycle before the stream is ACTIVE
       again (INACTIVE) and one in that cycle (OK), a request accepted in the
       cycle of each flush write, feedback in the cycle a flush takes effect,
       a flush in the cycle of a frame's timeout (no FB_TIMEOUT) and one cycle
       after it (FB_TIMEOUT); after the last restart the held feedback of all
       nine generations retires stale entries without an error and changes
       no LEDGER register or FULLNESS, a repeated one is unknown, the current
       generation's counts, and three frames of traffic follow
   * - ``lost_feedback``
     - eight streams, streams 1 and 5 on port 1, N = 300, four frames, every
       port 255 blocks behind, reset values of GUARD_CYCLES and FB_TIMEOUT,
       twice from reset; in the second run every feedback of stream 5 is
       dropped (about 1,200 blocks, eight entry lives of the port)
     - every other stream's QP sequence identical in both runs, both runs
       matching the model, latency at most 40 and no request stall, errors
       charged to stream 5 only (FB_TIMEOUT), the number of lost feedbacks
       and the testbench's count of live entries on port 1 printed
   * - ``port_turns``
     - 64 streams with 16 on each port and N = 8,192, each stream sending
       again only once its request is answered, responses taken without
       backpressure. Backlogs begin from idle on two, four and three ports,
       ports join and leave one at a time and in the same cycle, and then 60
       random joins and leaves come 16 to 400 cycles apart
     - the turn order of the interface specification, Load and latency (and
       the row of requests on several ports in Where transfers meet): from
       the cycle a port's oldest unserved request is eligible until it is
       served, every other port is served at most once. Every response is
       checked against the model, and the
       test fails if no response was judged with two, three or four ports
       waiting or no port joined a running backlog
   * - ``late_feedback``
     - streams 0 and 4 alone on port 0, reset values of GUARD_CYCLES and
       FB_TIMEOUT, every feedback dropped unless the test sends it, age group
       0 of the port all of stream 0, then stream 0 repeating block 40 of
       frame 0 until an index comes back to a repeat at its old reuse count
       (about 2,000 requests)
     - late feedback (Entry age, Feedback) of a dead entry sent to an index
       nobody took again, to an index taken by stream 4, by a repeat of the
       same block at another reuse count and by stream 0 in frame 1 (all
       unknown feedback, UNKNOWN_FB on stream 0 only, FULLNESS and the LEDGER
       registers of both streams unchanged), and to a repeat at the same
       reuse count (counts for the owner's block without an error), then the
       owner's own feedback (unknown). Each case is found from the tags of
       the responses and fails if it is not reached
   * - ``timeout_queue``
     - 64 streams on four ports at one request per 48 cycles, N = 32, three
       frames ended by all streams in one transfer, feedback 256 blocks
       behind, reset values of GUARD_CYCLES and FB_TIMEOUT, twice from reset
       with every feedback of stream 0 and then of stream 63 lost
     - every frame end after the first exactly at the guard and taken by all
       64 streams (STATUS frame, no FE_IGNORED), each job of the last frame
       end finished within 30,000 cycles and in ascending stream order as in
       ``refit_bound``, the jobs from the lost stream on finished after its
       timeout, FB_TIMEOUT on the lost stream only (Frame end, Timeout and
       guard, Where transfers meet)
   * - ``job_time_mixed``
     - streams 3, 13, 23, 33, 43 and 53 on ports 0 to 3 in turn, N = 2, one
       HGOP, G = 16 and G = 1 alternating, 22 frames, MAD, VOD and P0 drawn
       over their ranges, 60 to 240 bits per block whatever the QP, each frame
       complete before one frame end of all six, GUARD_CYCLES 3,500 and
       FB_TIMEOUT 500
     - each job's JOB_FRAME after every frame end, every job ready no later
       than the one before finished at most 262 cycles after it, and every
       other job within 480 cycles of its ready cycle or 262 of the previous
       finish, whichever is later (Timeout and guard)
   * - ``job_time_full``
     - streams 1, 8, 15, 22, 29, 36, 43 and 50 at G = 1, N = 4, one HGOP,
       BITS_PER_FRAME 600, 22 frames, feedback from a model with xi1 120,
       xi2 -30 and 5% noise, so every fit takes three steps and bounds xi2,
       GUARD_CYCLES 4,000 and FB_TIMEOUT 500, seeds 76 and 77
     - as ``job_time_mixed``, and a mean gap of at most 200 cycles over each
       of frames 15 to 21, whose fits read 16 history entries, and over all
       seven
   * - ``job_time_nofit``
     - streams 4, 11, 18, 25, 32, 39, 46 and 53 set up as in
       ``job_time_full``, 28 frames, from frame 16 some frames with no
       request from one or more streams (the first of the mask in eight of
       them), so their jobs run no fit ahead of a job that fits 16 entries,
       and stream 60 flushed after frame 21 and started again in frame 23
       between a frame end of streams 4 to 25 and one of streams 32 to 53
     - as ``job_time_mixed``, with stream 32's job of frame 23 held to two
       job times after stream 25's, because the restart's start work runs
       between them
   * - ``job_time_cross``
     - streams 2, 20, 38 and 56 at G = 16 on the uniform plant with lags of
       0, 4, 8 and 12 frame ends, alternating in the queue with streams 9,
       27, 45 and 63 at G = 1 on the steady plant, 40 frame ends, from frame
       end 16 each G = 16 stream without requests in two frame ends of four,
       so a job with no fit or a short fit opens the run or sits between two
       jobs that fit 16 entries
     - as ``job_time_mixed``, and every pairing named in the test (a first
       job with no fit, no fit or a short fit ahead of a 16-entry fit, a
       16-entry fit ahead of no fit) seen at least once
   * - ``job_time_commit``
     - five G = 1 streams with 16 entries, each committing every fourth frame
       end from frame end 16 (rate, limits, limits, rate), behind G = 16
       streams at short levels that fit or send no request, or behind a
       G = 1 stream that sends no request in half of those frames, and
       stream 3 opening every run from frame end 23
     - as ``job_time_mixed``, and CTRL.commit set after each commit write and
       clear once JOB_FRAME shows the job after the commit job (Commit)
   * - ``job_time_split``
     - four pairs of G = 16 streams and streams 10 and 42 at G = 1, 55 frame
       ends. The second stream of each pair prepares a record that begins an
       HGOP at frames 14, 30 and 46 (a split over five levels, with fits of
       7, 15 and 16 entries of level 4), right behind its pair's first
       stream, which fits a short level or sends no request, at the head of
       the run or in the middle of it
     - as ``job_time_mixed``, with every named pairing seen
   * - ``job_time_late``
     - streams 2, 9, 16, 23, 30, 37, 44 and 51 set up as in
       ``job_time_full``, 25 frames, GUARD_CYCLES 5,000 and FB_TIMEOUT
       1,800, run twice from reset. The first run holds nothing and gives
       each job's finish after its frame end. In the second, the last
       feedback of one stream in each of frames 16 to 23 is held past the
       frame end and released so that its job is ready 1, 50, 100 or 200
       cycles before the finish of the job ahead of it, in the same cycle,
       or 1 cycle after it
     - as ``job_time_mixed`` in both runs, with the mean over frames 15 to 24,
       and each held job's ready cycle within 10 cycles of its aim and on the
       same side of the finish ahead
   * - ``job_time_hgop``
     - streams 6, 22, 38 and 54 at G = 16 with one HGOP, N = 2,
       BITS_PER_FRAME 300, on the steady plant, 272 frames, each complete 40
       cycles before one frame end of all four, started under the guard of
       30,000 and then run at GUARD_CYCLES 600 and FB_TIMEOUT 300, the jobs
       read once FB_TIMEOUT + 480 + 3 * 262 cycles have passed
     - as ``job_time_mixed``, and from frame 241, when every level holds 16
       entries, a mean gap of at most 200 cycles over each frame end, over
       the frame ends whose records begin an HGOP (frames 254 and 270) and
       over the others
   * - ``frame_end_flush``
     - eight streams of 16 blocks, guard 30,000, FB_TIMEOUT 1,500, free frame
       ends; streams 2 and 6 alone on port 2 with directed frames whose last
       feedback is held
     - the row of Where transfers meet (Minnow-RC interface specification)
       for a frame end meeting an ``enable`` clear (stream 2) and a flush
       with ``enable`` (stream 6) in one cycle, a failure if the meeting is
       missed: no FE_IGNORED, FLUSHING before and DISABLED after the guard
       (STATUS), the restart of stream 6 from a request one cycle before and
       one in the cycle it is ACTIVE again, the old frame's feedback released
       after the flush and after the restart counting nothing (FULLNESS,
       LEDGER registers, no UNKNOWN_FB), both streams serving new frames,
       every other stream's later frame ends taken and the job of each
       stream's last frame end finished within the guard (JOB_FRAME,
       JOB_TIME); a cycle watchdog of 400,000 edges
   * - ``guard_writes``
     - four streams of four blocks, one per port, feedback 40 cycles after
       each request
     - ``GUARD_CYCLES`` written during each kind of wait (Frame end and
       Streams), every checked wait begun under 30,000 or more: starts under
       30,000, 32,767 and 31,000 followed by writes up to 32,767 and down to
       0, frame-end spacings under 30,000, 32,767 and 30,000 raised, lowered
       and set to 0, flushes under 30,000 and 31,000 raised and lowered, and
       restarts from FLUSHING with a write accepted in the cycle before the
       restart (taken) and in its cycle (not taken). Each spacing is tried a
       cycle before its end (ignored, FE_IGNORED, a request of the next frame
       gated as FRAME) and at its end (taken, the request served). Starts and
       restarts are timed by a request one cycle before ACTIVE (INACTIVE) and
       one in that cycle, and the end of a flush without ``enable`` by STATUS
   * - ``buffer_limits``
     - five streams of 16 blocks at G = 4, guard 30,000, four frames, buffer
       step 6
     - the signed fullness of Buffer (Minnow-RC interface specification):
       feedback of 2^20 - 1 bits that saturates the fullness at 2^31 - 1 with
       no drain and with ``BUF_SIZE`` at 2^31 - 2 and 2^32 - 1, PF = F + I
       past 2^31 - 1 against ``BUF_HIGH`` 2^31 - 1, ``BUF_INIT`` of -2^31 and
       -100,000 against ``BUF_LOW`` of -1,000, ``BUF_HIGH`` of -1 and
       ``BUF_SIZE`` of 2^31; FULLNESS, BUF_OVERFLOW and BUF_UNDERFLOW at the
       quiet point of every frame
   * - ``flat_fit``
     - one stream at G = 1, N = 8, guard 30,000, ``DEF_SIGMA`` of level 0 at
       0, blocks with VOD 0 and a MAD of 2, 8 or 14 by frame, no plant noise,
       nine frames
     - the fit of Model fit (Minnow-RC interface specification) with SD = 0,
       which goes on with g1 = g0 = 0 and stores xi2 and log2 xi1: the QPs of
       the later frames, the records printed, and a failure if no record
       carries a stored fit. Run with a copy of the model that refuses this
       fit, the records from 3 on and their frame QPs differ, so the test
       tells the two outcomes apart

Closed-loop accuracy
--------------------

``accuracy`` runs the loop on three streams, one per port, at G = 4, 8 and 16
with 8, 4 and 2 HGOPs filling an intra period of 32 frames, N = 99 and 10
intra periods each, from the plant of slow sinusoidal drift with 15% noise
(Testbench). The requirement names no frame size, so ``accuracy_small``
(Small frames) scores a plant of 8 blocks per frame in the same way.
``accuracy`` writes ``LOOP_CTRL`` at its reset value (qp_step 16,
target_spread 8). For every intra period it prints the error ratio of
equation (58) and the bitrate deviation (see Readings of the
specification), and the specification asks for a ratio of at most 0.08 in
90% of the intra periods at each G. Every served block's QP is compared with
the model's real-valued twin, and the specification asks for a distance of
at most 1 on 99% of them.

Every record is also checked against ``LOOP_CTRL``. The frame QP moves by at
most ``qp_step`` from the previous model record of its slot (I frames apart
from level 0's P frames). Records forced to ``qp_max`` and records taken by
the initial rule (a level with no frame two or more frames earlier) are
neither checked nor taken as references. The targets of one level in one HGOP
lie within a ratio of (16 + b) / (16 - b) of each other, with b the target
spread, which makes 3.0 here. The largest step and spread per level are
printed, and each missed intra period is listed frame by frame with level,
target, bits, frame QP, mean block QP and the record's sigma, xi1 and xi2.

The figures below are from ``make test-top`` with the list seed 29. The step
column gives the I frames first and then the levels from 0 up.

.. list-table::
   :header-rows: 1

   * - G
     - periods within 0.08
     - missed periods (error ratio)
     - largest frame-QP step
     - largest target spread per level
   * - 4
     - 9 of 10
     - 0 (0.104)
     - 6, 11, 11, 15
     - 1.00, 1.00, 2.24
   * - 8
     - 9 of 10
     - 0 (0.128)
     - 8, 10, 11, 16, 15
     - 1.00, 1.00, 2.10, 2.20
   * - 16
     - 8 of 10
     - 0 (0.157), 2 (0.095)
     - 3, 6, 11, 16, 16, 16
     - 1.00, 1.00, 2.02, 2.59, 3.00

In all, 26 of 30 intra periods (86.7%) are within 0.08, and the QP is within
1 of the twin on 99.83% of 95,040 blocks (157 blocks further apart). The step
and target bounds held on every checked record, so the only mismatch of the
run is the G = 16 ratio, and ``accuracy`` is listed as a known issue. The
frame lists of the missed periods show two causes.

* Period 0 starts on records of the initial rule. At G = 16 frames 0 to 5
  run at frame QP 40 to 45 with the default sigma of 1.000 and xi2 of 0, and
  spend 53% of their targets (frame 0: 5,927 bits for a target of 19,584).
  Once model records take over, the frame QP falls to 14 at level 0 (frame
  16), 16 at level 1 (frame 17) and 20 to 41 at levels 2 to 4 (frames 6 to
  31). Frames 0 to 5 give 24,682 of the period's 37,907 bits of absolute
  error, and frames 10 to 31 alone have a ratio of 0.055. Period 0 is also
  the only miss at G = 4 and G = 8, where frames 0 to 9 give 54% and 61% of
  its error.
* In period 2 the records of levels 3 and 4 carry sigma at its floor of 0.25
  (21 of their 24 records, the other three 0.262 to 0.297), with xi2 of 14.00
  to 17.25 bits per block at level 3 and 11.69 to 13.12 at level 4, both
  outside the plant's range (Testbench), so these fits place more of the
  bits in the constant term than the plant does. The level 2 records of the
  period carry sigma of 1.363 to 1.571. The level 3 and 4 frames miss their
  targets by more than 10% on 11 of 24 frames (frame 76: 3,964 bits for
  5,007, frame 68: 5,349 for 6,643) and give 70% of the period's absolute
  error. Period 1, which missed at 0.080 before the fit rounded to nearest,
  now ends at 0.078.

This drift of sigma away from the plant resembles the ``recovery_loop`` known
issue of the fit testbench (Unit testbenches), in which successive fits move
along the sigma and xi1 valley instead of towards the plant.

Small frames
~~~~~~~~~~~~

``accuracy_small`` runs stream 1 on port 1 three times from reset, at G = 4,
8 and 16 with 8, 4 and 2 HGOPs per intra period of 32 frames, for 320 frames
each. It writes the registers below, and every other register keeps its
reset value.

.. list-table::
   :header-rows: 1

   * - register
     - value
   * - ``GUARD_CYCLES``
     - 480
   * - ``FB_TIMEOUT``
     - 400
   * - ``CFG0``
     - port 1, resolution class 0, gop_log2 2, 3 or 4, qp_min 10, qp_max 51,
       buf_step 2
   * - ``CFG1``
     - N = 8, hgops 8, 4 or 2
   * - ``BITS_PER_FRAME``
     - 880
   * - ``BUF_SIZE``, ``BUF_INIT``
     - 35,200 and 17,600
   * - ``BUF_HIGH``, ``BUF_LOW``
     - 0x7FFFFFFF and 0x80000000, so the buffer never clamps
   * - ``WEIGHTS_A``, ``WEIGHTS_B``
     - 0x10142030 and 0x0A0C (I 3.0, P 2.0, B1 1.25, B2 1.0, B3 0.75, B4
       0.625)
   * - ``ERROR_ENABLE``
     - 0x3FF

The plant keeps the model's form but replaces the sines by a random walk.
Each step below multiplies by 1 + k n, with n a standard normal draw (Box and
Muller on two hash draws) and k the step.

* A MAD base b starts at 90 in the units of ``mad`` (1/16) and steps by 3%
  per frame, held within 20 to 400.
* Each block's ``mad`` is b times a uniform draw from 0.7 to 1.3, its ``vod``
  is 1.2 b^2 / 16 times another such draw, and ``p0`` is uniform over 0 to
  255.
* xi1, sigma and xi2 start at 120, 1.0 and 5 bits per block and step by 2%
  per frame each, sigma held within 0.5 to 2.
* S = xi1 * sqrt((sigma * sqrt(VOD) + sqrt(MAD)) / Q) + xi2 with MAD and VOD
  in their real units, times 1 + 0.15 n with n drawn per block.

Requests go out back to back with at most 8 unanswered, so every request of
a frame can be in flight, and each feedback follows its response by 5 to 40
cycles, drawn per block. The periods, the twin and the ``LOOP_CTRL`` bounds
are scored as in ``accuracy``.

This guard and timeout break the rule of Timeout and guard (Minnow-RC
interface specification), and a frame job can end after the guard. The
block then ignores the frame end, as the specification allows, while the
model assumes that every job ends within the guard. The test therefore holds
each frame end until ``JOB_TIME`` shows that the previous job has finished,
and logs how many frame ends were held.

The figures below are from ``make test-top`` with the list seed 36. The step
column gives the I frames first and then the levels from 0 up.

.. list-table::
   :header-rows: 1

   * - G
     - periods within 0.08
     - missed periods (error ratio)
     - largest frame-QP step
     - largest target spread per level
     - frame ends held
   * - 4
     - 6 of 10
     - 0 (0.082), 5 (0.082), 8 (0.100), 9 (0.081)
     - 4, 4, 6, 10
     - 1.00, 1.00, 1.80
     - 0 of 319
   * - 8
     - 6 of 10
     - 0 (0.105), 3 (0.084), 6 (0.082), 8 (0.110)
     - 0, 4, 6, 13, 16
     - 1.00, 1.00, 2.05, 2.91
     - 0 of 319
   * - 16
     - 0 of 10
     - all, 0.093 to 0.169
     - 0, 0, 8, 13, 16, 16
     - 1.00, 1.00, 1.79, 2.43, 3.00
     - 0 of 319

In all, 12 of 30 intra periods (40.0%) are within 0.08, so the target is not
met on this plant, and ``accuracy_small`` is listed as a known issue. Every
period's bits lie within 3.7% of 32 times ``BITS_PER_FRAME``. The QP is
within 1 of the twin on all 7,680 blocks, and the step and target bounds held
on every checked record. No frame end had to be held, and each went out at
most 4 cycles after the guard. With seeds 1 to 5 the same target gave 4 to 8, 1 to 6 and 0 to 2
periods within 0.08 at G = 4, 8 and 16, and missed periods of 0.081 to
0.286.

Unit testbenches
----------------

The block QP pipeline, its square root, its divider, the iterative divider
with a short quotient and the model fit have testbenches of their own, run
by ``make test-bench`` and described in
``dv/unit/README.rst`` together with the fit's parameter recovery tests.
``recovery_loop`` is a known issue there (``dv/unit/fit/known_issues``):
successive fits from a stale sigma do not converge to the plant's model.

Readings of the specification
-----------------------------

Where the specification leaves a choice open, the testbench takes the reading
below.

* A TIMESTAMP read returns a value between the cycle of its setup phase and
  the cycle it completes in, because the specification does not say in which
  cycle of an access with wait states the register is sampled.
* The latency of a response is counted from its request's acceptance cycle to
  the first cycle in which the response is valid at the head of its port.
* Every response, gated or not, gets its feedback, since every response takes
  a ledger entry.
* A frame may be sent with some of its block indices left out, and one block
  index may be requested twice in a frame.
* APB accesses have no bound on wait states beyond the watchdog. An access
  stalled for 64 cycles is reported.
* Streams are started with ``GUARD_CYCLES`` at 30,000 whenever many start
  together, because the cycle a stream turns ACTIVE is not predictable when
  its start work outlasts the guard.
* The four tests of the guard, the meeting of a frame end with a flush, the
  buffer limits and the flat fit keep every wait they check at 30,000 or
  more, because below the refit bound the end of a start or flush and
  whether a frame end is taken are not specified (Minnow-RC interface
  specification, Frame end). The other tests run at smaller guards with at
  most eight streams.
* ``MAD_MAX`` and the other limits read when a request is served are written
  only while no request is outstanding.
* A shadow word read before its first write may return X in simulation,
  because the shadow RAM is not reset. Its PSLVERR must still be known.
* The error ratio of an intra period is that of "Efficient Bit Allocation and
  Rate Control Algorithms for Hierarchical Video Coding", Section VIII-A,
  equation (58): the sum over its frames of abs(T - S) divided by the sum of
  T, with T the target of the frame's record, read from the model at the
  frame's first served request, and S the bits fed back for the frame. The
  bitrate deviation, printed beside it, is the difference between the bits
  of the period and ``BITS_PER_FRAME`` times its 32 frames, over the latter.
  Only the error ratio is judged.
* A request becomes the oldest of its port in the cycle after the answer to
  the request ahead of it, or after its own acceptance on an idle port. The
  answers of other ports are counted from the first cycle in which it is both
  eligible and the oldest, and an answer in the cycle of its own answer does
  not come before it. The round-robin rule is judged only while every
  response is taken in its first valid cycle, and a response held back fails
  the test.
* Under a random start state the port checker skips the first clock edge,
  and the unit checkers stay off while their reset input is low. A flop
  whose asynchronous reset starts low sees no edge on it in a two-state
  simulation and clears only at that edge, where real flops would already be
  clear.

Running
-------

The testbench file list is ``dv/tb.f``, the top module is ``tb`` and the
model is compiled in through DPI-C. ``regs_header`` also needs
``dv/tests/cases/regs_header_check.c`` among the C sources of
``dv/model.list``. Without it the test stops at its first call into C and
fails. ``make test`` runs every line of ``dv/tests/list``. The lines of
``random_init``, ``reset_random_start`` and ``levels`` carry
``+random_start``, for which the run script gives ``mrc_top`` a random start
state in the simulator.

Design review cases
-------------------

.. list-table::
   :header-rows: 1

   * - case
     - tests
   * - buffer predictions of one stream depending on arbitration
     - ``buffer_clamp``
   * - record of a level's first frame prepared from stale RAM
     - ``levels``
   * - letterbox frame and the zero share
     - ``letterbox``, ``fade_to_black``
   * - fit and alloc on one level word, consecutive jobs of one stream
     - ``full_load``, ``refit_bound`` (jobs in order and within the bound)
   * - a lost feedback making later feedback unknown
     - ``error_table``, ``errors_isolation``, ``timeout``
   * - a bogus feedback moving another stream's feedback
     - ``isolation_collide``
   * - a held stream blocking its port
     - ``errors_isolation``, ``isolation``
   * - entropy coder exactly 256 blocks behind
     - ``refit_bound``
   * - a target at or below xi2
     - ``target_xi2``
   * - block path latency
     - latency bound in ``full_load``, ``full_load_aligned``, ``refit_bound``,
       ``letterbox``, ``fade_to_black``
   * - the frame record in one word
     - ``full_load``
   * - two blocks of one stream close together
     - ``burst_same_stream``
   * - 138,240 blocks per frame
     - ``big_frame``
   * - commit landing on a frame that depends on load
     - ``commit_quiet``, ``commit_load``
   * - flushing a held stream, a request after a flush
     - ``gating``, ``isolation``, ``meetings``
   * - a timeout depending on other streams' jobs
     - ``timeout``, ``meetings``, ``timeout_queue``
   * - lost feedback filling a port's entries
     - ``lost_feedback``, ``age_edges``
   * - a flushed generation's feedback counting for a later generation
     - ``flush_generations``
   * - a frame end and a flush or ``enable`` clear of one stream in one cycle
     - ``frame_end_flush``
   * - the ``GUARD_CYCLES`` value a wait takes
     - ``guard_writes``
   * - the ``FB_TIMEOUT`` value a frame takes, and a timeout of 0
     - ``timeout_edges``
   * - signed, saturating buffer fullness and signed buffer registers
     - ``buffer_limits``
   * - a fit with SD = 0 from a zero sigma
     - ``flat_fit``

Not yet checked
---------------

* ``accuracy`` does not reach the error ratio at G = 16 (Closed-loop
  accuracy) and is listed in ``dv/tests/known_issues``.
* ``accuracy_small`` does not reach the error ratio at any G on frames of 8
  blocks (Small frames) and is listed in ``dv/tests/known_issues``.
* Successive fits from a stale sigma do not converge (``recovery_loop`` in
  ``dv/unit/fit/known_issues``).
* Feedback sent before its response has left is not checked, because the
  model cannot tell when the block produces a response.
* ``isolation_collide`` shows the accepted limitation that a coder delaying
  one stream's feedback for another's changes the first stream's QPs.
* Late feedback matching a later owner is reached only with a block
  repeated within one frame (``late_feedback``). A later owner of the same
  stream, frame and block after a flush and restart is not tried.
* History contents are compared only where the model predicts them.
* No test of the list runs 64 aligned streams whose records all begin an
  HGOP. ``job_time_hgop`` runs four. A run of the 64-stream batch outside
  the list (seed 1, 272 frames) gave a mean of 179.0 cycles at the frame ends
  whose records begin an HGOP.
* No top-level test gives the HGOP split a dividend of 2^46 or more, where
  the short divide starts from a partial remainder that is not zero. With
  ``BITS_PER_FRAME`` near its largest value every target saturates, so the
  model comparison could not see a wrong share there. The ``split`` test of
  the ``div_iter`` bench runs those widths.
* The longest run of the fit engine is measured (178 cycles in the fit
  testbench), not bounded from its state sequence, and the job-time margins
  rest on it.
* NO_RECORD is not reached. A frame end is taken only once the stream's
  previous job has finished, and that job writes the record of the frame after
  next, so every frame has its record when it begins. ``no_record`` is listed
  as a known issue until the specification says how the status can arise.

Formal proofs
-------------

``make formal`` proves the ordering, ownership and progress rules of the
arbiter and the ledger with SymbiYosys, by k-induction at two ports and four
streams, each unit in a harness that stands in for its neighbours.
``dv/formal/README.rst`` lists every property, environment rule, invariant
and size, and pairs each assertion with its twin in the bound checkers, which
run in ``make test``. Every task passed in the last run of ``make formal``.

* The arbiter answers each request once, in order and with its tag, and
  meets its occupancy and progress bounds, for any pipeline that returns each
  port's responses in order.
* The ledger offers only free entries, advances the reuse count, keeps the
  live set, retires exactly by the specified match rule and offers a free
  entry within two cycles, for writebacks in any order at least one cycle
  after the issue, with entry ages and stale takes driven. The entry's life,
  the stale flags of a flushed stream, the rule that no feedback of a
  flushed generation counts and the slot counts of one freely chosen stream
  are proved as well.
* The per-stream balance of in-flight allocations is proved at two entries
  per port with the entry ages driven, on a chain of slot and member
  invariants. The allocation sums are proved with at most one nonzero
  allocation in a trace. This covers every trace because no control path of
  the ledger reads an allocation, a fact taken from reading the RTL and not
  proved.

Coverage
--------

``make coverage`` builds the top-level testbench once with Verilator, with
line and branch coverage (``--coverage-line``) and covergroups
(``--coverage-user``), runs every line of ``dv/tests/list`` on that build and
merges the data with ``verilator_coverage``. No other coverage is collected.
Only points in ``rtl/`` count towards the line and branch figures, because
``dv/coverage/rtl_only.vlt`` turns coverage off in the testbench, the checkers
and the macro models. ``dv/coverage/coverage_check.py`` applies the
exclusions, takes the figures of each unit and of the total from
``verilator_coverage --report summary``, and writes them with every unhit
point to ``build/coverage/report/report.txt``.

We count Verilator's points. A line point is a block of statements and a
branch point is one arm of an ``if``, ``case`` or ``?:``. Each parameter set of
a module has points of its own, so the three request, sample and response FIFO
shapes of ``mrc_arb`` are counted apart. A module belongs to the unit whose
instance tree reaches it, and modules reached from several units are counted
as shared.

The target is the specification's 90% of the RTL's lines and of its branches,
taken on the totals. ``make coverage`` fails when either total is below it,
when a cover point below is unhit, when a test fails that is not a known
issue, when a listed test left no data file, when a line of the data cannot be
parsed, when an exclusion no longer matches its source line and when an
excluded point is hit. The data of a test counts once the test reaches its
end, known issues included, so a test that fails on QPs still adds the lines
it ran.

Cover points
~~~~~~~~~~~~

The covergroups are in ``dv/tb/tb_coverage.svh``. They sample the ports at the
edge that completes each transfer, once the block has left reset. Beside them,
the summary of every test counts the response status codes, the frame ends,
dropped feedback, request stall cycles and the latency per port. ``meetings``
prints each meeting of transfers it reaches and fails on one it misses,
``error_table`` prints each error case it sees, ``buffer_clamp`` prints how
many QPs the watermarks changed and ``isolation_collide`` how many feedbacks
it moved.

.. list-table::
   :header-rows: 1

   * - covergroup
     - bins
   * - ``cg_status``
     - the status of every response: OK, CLAMPED, INACTIVE, PORT, FRAME,
       NO_RECORD and STREAM
   * - ``cg_meeting``
     - a frame end and a request of one stream in one cycle, a frame end and
       a feedback of one stream in one cycle, a request in the cycle of its
       stream's flush write, and in the cycle of a CTRL write without flush
   * - ``cg_request_fifo_full``
     - ``mrc_pipe_req_ready`` low outside reset, per port
   * - ``cg_buffer_error``
     - BUF_OVERFLOW and BUF_UNDERFLOW read back from a stream's ERROR
       register

Coverage tests
~~~~~~~~~~~~~~

The tests below (``dv/tests/cases/tests_coverage.svh``) reach points that
the test plan's tests leave open. Like every test they compare each response
and register read with the model, and the checks they add are listed with
them.

.. list-table::
   :header-rows: 1

   * - test
     - set-up
     - what it reaches and checks
   * - ``global_registers``
     - eight streams in all four resolution classes at G = 2, 4 and 8, four
       frames, guard 2,000
     - writes with partial strobes and read-back of every global register the
       other tests leave at reset, the unmapped fourth word of each ``DEF_*``
       group, JOB_TIME before and after a job, initial QPs with 0 to 5
       thresholds met, ``FALLBACK_QP`` on gated responses, P0 at both ends of
       the INV1P0 table and above ``P0_MAX``, ``BLOCK_CAP`` of 1 and 0
   * - ``target_xi2``
     - ``DEF_XI2`` of level 0 at 16 x 1,600, four streams at G = 1 with one
       HGOP per intra period
     - frame and block targets exactly at xi2, one bit below and one bit
       above it; QP equal to ``qp_max`` in frames 0 and 1 at and below xi2 and
       different from it above
   * - ``bounds``
     - five streams, six frames
     - zero-complexity blocks whose level's previous complexity is zero, also
       with one block per frame, ``qp_min`` equal to ``qp_max``, and buffer
       bounds pushed past both QP limits by a step of 15
   * - ``ctrl_meetings``
     - streams 0 to 4, guard 1,000
     - a request in the cycle of an enable write on a DISABLED and on an
       ACTIVE stream, of a commit write, of a write clearing enable and of a
       flush write, each a failure if missed; flush on a DISABLED, a STARTING
       and a FLUSHING stream; a start with shadow accesses of another stream
       queued behind it
   * - ``stale_job``
     - one stream, guard 1,000
     - a flush while the stream's job waits for a held feedback, which then
       comes for the old generation before the timeout, and a restart
   * - ``full_fifos``
     - eight streams, two per port
     - twelve back-to-back requests of one stream fill every port's request
       FIFO (a failure if a port never stalls), twelve requests per port with
       no response taken (a failure if fewer are accepted), then bursts of six
       against ports ready one cycle in five
   * - ``budget_limits``
     - four streams, six frames
     - the budget carried into an intra period clamped at minus and plus one
       period, uniform and weighted targets above 2^31 - 1, ``qp_max`` above
       51 at a start
   * - ``long_fit``
     - four streams of 13 blocks with directed statistics, 18 frames
       (``+frames=N``)
     - scenes up to eight times calmer or busier from frame to frame, a fade
       to black and back, VOD zero; history rings that wrap, negative
       predictions, singular fits, the sigma step without a VOD term and
       weighted targets on every frame job; a failure if a frame end is
       ignored

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions`` gives each excluded point with its source line and
reason. It holds the ``default`` arm of the stream state case, whose two-bit
state has an arm for each value, and the out-of-range arms of the stream index
checks in ``mrc_regs`` and ``mrc_ledger``, which a 64-stream build cannot
reach. The STREAM status bin is excluded for the same reason.

The NO_RECORD bin is excluded as well. A frame end is taken only once the
stream's previous job has finished, and that job prepares the record of the
frame after next, so every frame has its record when it begins (Minnow-RC
interface specification, section Frame end). Lowering ``GUARD_CYCLES`` does
not change this, and ``no_record`` stays a known issue until the
specification says how the status can arise.

Results
~~~~~~~

The figures below are from ``make coverage``
(``build/coverage/report/report.txt``), in the run of ``.ci/run`` that
passed on the RTL of this tree. All 64 tests of the list reached their end,
the 60 outside the known issues passed, the four known issues
(``accuracy``, ``accuracy_small``, ``no_record`` and ``isolation_collide``)
failed as listed, and every cover point was hit apart from the two excluded
bins.

.. list-table::
   :header-rows: 1

   * - unit
     - line
     - branch
   * - ``mrc_regs``
     - 99.4% (172/173)
     - 99.2% (118/119)
   * - ``mrc_arb``
     - 97.7% (43/44)
     - 100.0% (56/56)
   * - ``mrc_blk``
     - 100.0% (322/322)
     - 98.6% (146/148)
   * - ``mrc_ledger``
     - 100.0% (77/77)
     - 98.3% (118/120)
   * - ``mrc_ctx``
     - 100.0% (33/33)
     - 100.0% (24/24)
   * - ``mrc_fit``
     - 94.4% (337/357)
     - 96.6% (537/556)
   * - ``mrc_alloc``
     - 97.1% (265/273)
     - 97.4% (304/312)
   * - shared
     - 100.0% (699/699)
     - 100.0% (142/142)
   * - top
     - 100.0% (1/1)
     - 100.0% (2/2)
   * - total
     - 98.5% (1949/1979)
     - 97.8% (1447/1479)

Both totals meet the target.

These 62 points were left unhit:

* Saturating arms of the fit (``mrc_fit_engine``, ``mrc_fit_log``,
  ``mrc_fit_predict``, ``mrc_fit_sigma_pass``, 32 points): the xi2 bound, a
  held xi2 outside it, ``log2_xi1``, sigma, U and the predictor's correction
  at their limits, a fit of xi1 alone with no rest left and a sigma step that
  computes a zero sigma. The plant's bits follow the model's own form, so its
  fits stay far from these limits.
* A frame whose bits are negative as a signed 32-bit value
  (``mrc_fit_average`` line 36), which takes more than 2^31 bits in one frame.
* The count divider of the fit engine (``mrc_div_count``): its reciprocal
  table function (lines 36 and 41), which runs only at elaboration, and the
  quotient of a zero count (line 108), which the engine never asks for.
* The clamps of the allocation: the sensitivity difference
  (``mrc_alloc_budget`` lines 308 and 310) and the scaled sensitivity
  (``mrc_alloc_qp`` lines 244 and 246), which need a log2 sensitivity or a
  change of it beyond 8, and the slope taken from ``log2_xi1`` and the model
  offset (``mrc_alloc_qp`` lines 216 and 217). A record of a level with no
  frame left in its HGOP (``mrc_alloc_budget`` line 602) is not reached
  either.
* The shadow handshake between the allocator and the registers
  (``mrc_alloc`` lines 188 to 195, and the wait of an APB shadow access in
  ``mrc_regs`` line 530). ``ctrl_meetings`` queues shadow accesses of
  another stream behind a start, and still the allocator's read was never
  held off nor answered in its request cycle.
* Two arms of the folded QP bounds in ``mrc_blk_ratio`` (lines 254 and 255),
  which ``bounds`` aimed at with ``qp_min`` equal to ``qp_max`` and steps of
  15 without reaching them.
* The out-of-range arms of the stream index checks in ``mrc_arb`` (line 184)
  and ``mrc_ledger`` (lines 436 and 456). Like the excluded ones, a 64-stream
  build cannot reach them, and they are not yet in the exclusions.
* The ``default`` arms of six state cases (``mrc_alloc``,
  ``mrc_alloc_budget``, ``mrc_alloc_split`` and ``mrc_fit`` three times) and
  of the register select in ``mrc_regs``, and the start or rate arm of one
  transition in ``mrc_alloc`` (line 267). Whether these can be reached
  depends on encodings inside the units, which we have not read, so they are
  neither tested nor excluded.

Limits
~~~~~~

* Verilator is a two-state simulator. Top-level tests start from zeros, and
  ``+random_start`` tests from a random state.
* A test that stops at its thousandth error, crashes or runs past the time
  limit writes no data, and the check then fails the target.
* The hole list and the exclusions read the current sources, so a file that
  changes between the build and the check shows the wrong text, and its
  exclusions may match no point.

Mutation
--------

``make mutants`` plants the one-line faults of ``dv/mutants/mutants.tsv`` in
copies of the RTL, one per copy, and runs the test that each row names. These
are deliberate test bugs, never a switch in the product. The rows were drawn
by ``dv/mutants/draw.py`` on seeded random sources, half in control lines,
with every unit holding a share in proportion to its lines of logic. A row is
killed when its test fails by a checker, a model compare or the testbench's
cycle watchdog. A surviving row passes only with a waiver or with a
k-induction proof that the fault changes no output of its unit, recorded in
its result column, and the run fails on any other survivor. At most two rows
may be waived, and the two waivers (M28 and M34) are behaviour that the
specification leaves open.

The last whole run of the table by ``make mutants`` left no row open. Of 63
rows, 53 were killed, M28 and M34 were waived, and M04, M09, M13, M14, M21,
M35, M52 and M56 are proved equivalent. M14, which changes the frame bits of a
ledger answer, is proved in the ledger's formal harness on the invariants of
the ledger proofs. ``dv/mutants/README.rst`` gives the draw, the kill rule,
each proof with the facts it rests on, and the waivers.

The mutants added these checks to the test plan:

* ``commit_sensitivity``, for averages left seeded by a commit;
* ``port_turns``, for a fixed order of the ports;
* ``long_fit`` as the named test of two allocator rows, because its 18
  frames reach the sensitivity targets and the fitted frame QP;
* a context checker assertion that no client touches the padding level words
  5 to 7 of a stream;
* 400 fits in the fit testbench whose entries have a single nonzero VOD, so
  that the sigma step sums one term.
