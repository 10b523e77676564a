Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was later worked through
the plan and the specification. Each row is a case that broke the plan, the
fix now in the specification, and the test or run that covers it. A test name
is a ``make test`` case of ``dv/tests/list``. A test listed as a known issue
is in ``dv/tests/known_issues`` with its reason, and the README's known-issues
list carries it too.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix
     - covered by
   * - HGOP 16 with equal weights: level budgets computed from the bits spent
       so far give the upper levels 27% too much
     - high
     - each lower level's whole budget is subtracted
     - ``accuracy`` (closed loop at HGOP 4, 8 and 16, a known issue for its
       error-ratio figure) and the model self-test's level budgets at HGOP 4,
       8 and 16
   * - two blocks of one stream 30 cycles apart saw different buffer
       predictions depending on arbitration
     - high
     - fullness and fed-back allocations sampled at acceptance, allocations
       read at issue under serialization
     - ``buffer_clamp``
   * - a commit written between frame end 30 and job 30 landed on frame 32
       or 64 depending on load
     - high
     - the first frame end taken after the commit write carries it, and it
       lands at the first boundary at or after f + 2
     - ``commit_quiet``, ``commit_load`` (known issues until the commit
       application is built)
   * - G = 8: record of frame 4 prepared while level 3 had no data, from
       stale RAM
     - medium
     - a record prepared before any frame of its level has completed uses the
       initial-QP rule, and the stream start writes every level's state
     - ``levels`` (from a random start state)
   * - letterbox frame: 0/0 share and the first textured block taking the
       whole frame
     - medium
     - zero divisor gives R/(N - v), B capped at k R/(N - v), zero numerator
       gives the minimum QP
     - ``letterbox``, ``fade_to_black``
   * - fit and alloc read-modify-write one level word of one stream
     - medium
     - one writing unit per ctx word (fit writes level state, alloc writes
       budgets in a bank of their own), and frame ends closer than
       ``GUARD_CYCLES`` are ignored, so two jobs of one stream never overlap
     - ``full_load``, ``refit_bound``, ``error_table`` (frame end too early),
       and the writer assertions of the fit and alloc checkers
   * - a lost feedback made every later feedback on its port unknown
     - high
     - feedback retires its own entry by tag and is checked against stream,
       frame and block
     - ``error_table``, ``errors_isolation``, ``timeout``
   * - a bogus feedback moving another stream's feedback by a cycle changes
       that stream's QPs
     - high, partly accepted
     - feedback and frame-end ports never stall, gated requests take the same
       slots; a pipeline that delays one stream's feedback for another's
       remains a known limitation
     - ``isolation_collide`` (a known issue, the limitation)
   * - entropy coder exactly 256 blocks behind: a 256-entry ring stalls the
       port
     - high
     - 384 entries per port
     - ``refit_bound`` (full load, 256 blocks of lag)
   * - a commit applied by job timing, or a whole period late
     - medium
     - as the commit row above
     - ``commit_quiet``, ``commit_load`` (known issues)
   * - scene cut leaves T < 0, and a fit with identical Q gives xi1 < 0
     - medium
     - a target at or below xi2 forces the maximum QP, non-physical fits keep
       the previous parameters
     - non-physical fits: the fit unit testbench and the model self-test;
       target at or below xi2: ``target_xi2``, the block unit testbench and
       the model self-test
   * - a 24-bit quotient divider made the block path 26 stages
     - high
     - normalized 16-bit mantissas, 13-bit quotient, multiply by R
     - latency on every response in ``full_load``, ``full_load_aligned`` and
       ``refit_bound``, and ``make synth``
   * - the frame record needed 341 bits in one word
     - high
     - frame parameter and frame sum banks read in the same phase
     - ``full_load``, ``full_load_aligned``
   * - two blocks of one stream 4 cycles apart miss 40 cycles
     - medium
     - 40 cycles promised at one request per 48 cycles per port, closer
       requests served correctly
     - ``burst_same_stream``
   * - 138,240 blocks do not fit a 17-bit index
     - medium
     - 18-bit block index and N
     - ``big_frame``
   * - refit job budget of 192 cycles was 225 when done serially
     - medium
     - 200 cycles per job for fit and alloc each, with prefetch
     - ``refit_bound``, and the alloc checker's job-time assertion

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix
     - covered by
   * - flushing a held stream deadlocks its port
     - high
     - requests are never held: frame ends closer than ``GUARD_CYCLES`` are
       ignored, and a frame without a record gets a gated response
     - ``gating``, ``meetings``
   * - lost feedback leaks ledger entries until the port stops
     - high
     - entries age by their port's accepted requests and die 289 to 320
       requests after their own, so a port holds at most 320 live entries
       (interface specification, Entry age)
     - ``lost_feedback`` (1,200 lost blocks on a shared port), ``age_edges``
       (feedback one cycle before, in and after a death)
   * - a held stream blocks its port and changes other streams' QPs
     - high
     - no head is ever blocked by a hold, as above
     - ``errors_isolation``, ``isolation`` (a known issue for a timeout of
       the flushed stream, every other stream matches)
   * - a request issued after a flush took the new generation
     - high
     - the generation is captured at acceptance, and a flush makes every
       entry of the stream stale
     - ``gating`` (old-generation feedback after a restart),
       ``flush_generations`` (a request in the cycle of each flush write, and
       the feedback of nine generations after the last restart)
   * - whether a frame times out depended on other streams' jobs
     - medium
     - the timeout runs in the ledger from the stream's own frame end
     - ``timeout``, ``meetings``
   * - consecutive jobs of one stream race between fit and alloc
     - medium
     - frame ends are at least ``GUARD_CYCLES`` apart and ignored while the
       previous job is pending, and budgets have their own bank
     - ``full_load``, ``refit_bound``, ``error_table``

Ledger aging review
-------------------

The entry aging and the flush rule that ends generation aliasing were
reviewed twice before their RTL, against the requirements and the changed
specification. The first version aged an entry 8 epochs of 2,048 cycles
after its request's acceptance and held a flush until the stream's older
entries were dead. The second aged entries by their port's requests and
marked a flushed stream's entries stale. The rows below are what broke each
version, and the specification now carries the fixes.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix
     - covered by
   * - first version: a port at one request per 96 cycles with its coder 200
       blocks behind gets every feedback after 19,200 cycles, past a
       16,384-cycle age, so a healthy stream's bits never count
     - high
     - entries age by their port's accepted requests (289 to 320), because
       the requirements bound the lag in blocks
     - ``age_edges``, ``lost_feedback``
   * - second version: the same slow port still loses bits to the frame
       timeout, which counts cycles, and a flush of another stream on the
       port stretches the lag
     - high
     - the specification bounds the coder's lag at 12,288 cycles as well as
       256 blocks, since a coder works at its pipeline's rate; this is a
       reading of the requirements' 256 blocks, stated in Load and latency
     - none, a reading of the requirements
   * - first version: a flushed stream with a lost feedback, the flush ends
       the frame's timer, the frame never closes, and its job holds up the
       queue
     - high
     - a flush drops the stream's queued jobs without waiting for their
       frames
     - ``flush_generations`` (the flushed stream's own jobs; the jobs of
       other streams queued behind them are not checked)
   * - second version: one stream's lost feedback delays the jobs of all 64
       streams ending a frame together by ``FB_TIMEOUT``, past another
       stream's next frame end
     - high
     - ``FB_TIMEOUT`` + 16,986 (the chain bound of 64 jobs) must be at most
       ``GUARD_CYCLES``, and the reset value of ``FB_TIMEOUT`` is lowered to
       13,000 to meet it
     - ``reset_registers`` and ``regs_header`` (the reset value); no test
       ends 64 frames together with a lost feedback
   * - first version: streams losing every feedback above the specified load
       fill the pool, and a healthy request waits past its own death
     - medium
     - with aging by requests a port holds at most 320 live entries, so no
       request waits for an entry at any load
     - ``lost_feedback``, the ledger checker's free-entry assertion
   * - first version: feedback delayed past a restart matches a reused index
       whose 3-bit reuse count has wrapped
     - medium
     - a flush marks the stream's entries stale by a flag, not by
       generation; feedback later than the entry's life is outside the
       protocol, and the remaining alias every eight takes of an index is
       stated in the specification
     - ``flush_generations`` (stale entries of nine generations); the alias
       of feedback later than its entry's life is not tested
   * - second version: the match rules still compared generations, so a
       stale entry of generation 0 matched again in generation 8
     - medium
     - the match rules are written with the stale flag alone
     - ``flush_generations``
   * - second version: a request issued before the flush whose response is
       produced after it was covered by no rule
     - medium
     - every entry of the stream is stale from the flush on, whenever it was
       taken
     - ``flush_generations``
   * - second version: a restart left the flushed generation's allocations
       in the in-flight total
     - medium
     - a start clears the stream's frame slots, counts and in-flight
       allocations
     - ``flush_generations``, ``gating``
   * - first version: epochs compared modulo 16 misjudge a request held for
       16 epochs
     - low
     - gone with aging by requests, because a request cannot be overtaken by
       more than its port's FIFO depth before it issues
     - the ledger checker's age assertion
   * - second version: a flush and a frame's timeout in one cycle, and the
       registers of a dropped job, were not specified
     - low
     - the flush wins, and the stream's context and job registers are not
       specified from the flush to its restart
     - ``flush_generations`` (a timeout one cycle before the flush), the
       model self-test (both in one cycle)
   * - wording in both versions: the age given as a range and as constants,
       an unreachable "dies before its response" case
     - low
     - reworded, the age named once as ``ENTRY_AGE``
     - none needed

Port order, guard, flush and buffer review
------------------------------------------

Four rules were added to the specification after a review of the RTL: the
round-robin order of the ports as seen at their responses, which guard value
a wait takes, a frame end meeting a flush in one cycle, and a signed,
saturating buffer fullness. A reviewer with no part in them broke them with
the cases below before the RTL changed, and the text was then settled. The
first row came from running the round-robin check on the design afterwards.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix
     - covered by
   * - a frame end and a flush of one stream in one cycle: the job took the
       generation after the flush, waited for a frame that never closes, and
       stopped the job queue of every stream
     - high
     - the job belongs to the generation of its frame end's cycle (Frame
       end), and the RTL takes it from a copy of the previous cycle's
       generations
     - ``frame_end_flush``, the fit checker's ``a_drop_is_stale``
   * - round robin as "exactly one answer between two of a port": a
       correct arbiter breaks it when a port's sample is four cycles late or
       its turn has just passed
     - high
     - "at most once", counted from the cycle the port's oldest unserved
       request is eligible
     - ``port_turns``
   * - round robin counted in answers: the ports already waiting answer up to
       six requests that were inside the block pipeline before a joining port
       became eligible
     - high
     - the rule counts services, and a request served in cycle s is answered
       in s + 24 without backpressure, so the order shows at the ports
     - ``port_turns``
   * - "distinct streams", "begins to wait" and gated requests left
       undefined, so a port holding two requests of one stream broke the rule
     - medium
     - eligibility waits for the answer to the last earlier request of the
       stream on any port, and a gated request counts under the stream it
       names
     - ``port_turns``
   * - BUF_OVERFLOW against the saturated or the exact sum
     - medium
     - the exact sum is compared with BUF_SIZE, then the fullness saturates
     - ``buffer_limits``
   * - BITS_PER_FRAME signedness and the width of the drain unstated
     - medium
     - BITS_PER_FRAME is unsigned and the drain is formed exactly, then
       clamped to zero
     - ``buffer_limits``
   * - the frame-end condition still read as the current GUARD_CYCLES
     - medium
     - the condition is written as t >= t0 + g0, with g0 the spacing its
       frame end began
     - ``guard_writes``
   * - FB_TIMEOUT is a wait too, and a value of 0 was undecided
     - medium
     - the value in force at the frame end applies, and 0 times the frame out
       in its frame end's cycle
     - ``timeout_edges`` (0, 1 and 2)
   * - below the refit bound, when STARTING and FLUSHING end depends on other
       streams' jobs
     - medium
     - the specification leaves those cycles open below 30,000, and the tests
       check only waits at or above it
     - ``guard_writes``
   * - a restart from FLUSHING read the guard one cycle early, missing a
       write that takes effect in the entering cycle
     - low
     - the RTL takes the value that includes the write of the deciding cycle
     - ``guard_writes``
   * - the meeting row overstated that the frame end is taken and the stream
       disabled
     - low
     - the frame end is decided on the state before the write, and every
       effect but the job stands
     - ``frame_end_flush``
   * - the range of I and the width of PF unstated
     - low
     - I is unsigned below 2^32 and PF a 34-bit signed value
     - ``buffer_limits``
   * - a negative BUF_INIT allowed without its effect
     - low
     - kept as written, the first taken frame end clamps it to zero and sets
       BUF_UNDERFLOW
     - ``buffer_limits``

RTL review
----------

A reviewer read every file of ``rtl/`` against the specification and the
unit contracts, but for ``mrc_fit_sigma_pass`` (not read) and the second
halves of ``mrc_fit_zpass`` and ``mrc_fit_predict`` (skimmed). These are the
findings and what was done.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - finding
     - severity
     - action
     - covered by
   * - the frame end and flush meeting above locked up the block
     - high
     - fixed in ``mrc_fit_queue``
     - ``frame_end_flush``
   * - GUARD_CYCLES written while a stream waits changed the wait against
       the specification and the model
     - medium
     - specified as the value in force when the wait begins, which the RTL
       did but for the restart from FLUSHING, now fixed, and the model follows
     - ``guard_writes``
   * - the fullness wrapped past 2^31 - 1 and the buffer registers had no
       stated signedness
     - medium
     - specified, the RTL saturates and declares the registers signed, and
       the model follows
     - ``buffer_limits``
   * - a fit from a sigma of 0 with SD = 0 was dropped, while the
       specification stores it
     - low
     - the zero test applies only to the ratio branch
     - ``flat_fit``, a directed case of the fit testbench
   * - paths between units are timed only against the port delays of each
       unit's layout, and the top level is not laid out
     - medium
     - not changed, listed in the README's known issues
     - none
   * - the synchronized reset in the frame-end fire term, and the ready
       outputs gated by it
     - low
     - the fire term no longer carries the reset. The ready gate stays,
       because a flop cannot be high in the first cycle after release
       without taking the first synchronizer stage, and the specification
       now states it (Ports)
     - ``reset_registers``, ``make gates`` (``reset_x``)
   * - a bypass adder of the allocation total at issue could never be used
     - low
     - removed, and the arbiter checker asserts that no stream issues in the
       cycle after its writeback (``a_issue_after_writeback``)
     - every top-level test through the checker
   * - the fit's unused inputs and status fields, and the ``gen`` fields of
       the writeback and block records, which nothing reads
     - low
     - left as they are, since they cost a few flops and lie on no timed
       path, so a later change can take them out
     - none
   * - a misleading name (``min_frame_cycles``) and two comments
     - low
     - renamed to ``guard_cycles`` and the comments corrected
     - none needed

Loop stability review
---------------------

The fit conditioning, the frame-QP step limit and the target bound were
worked through the specification by hand and with a short script of the
fit's integer formulas, without the RTL or the model. The rows below are the
faults found, and the ambiguities whose two readings gave different numbers.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix
     - covered by
   * - a ``fit_spread`` of 4 made a history near-singular at a relative
       spread of Z up to 25% (about 9 QP between two clusters), so steady
       histories held xi2 and sigma and the fit reduced to xi1 alone
     - high
     - reset 8, near-singular at 6.25% (about 2 QP)
     - model self-test (register reset, sigma clamp after a near-singular
       step at k = 8), ``accuracy`` at the reset value (a known issue for
       its error-ratio figure)
   * - a record forced to ``qp_max`` set the step reference to 51, so after
       an overspent HGOP level 0 took three HGOPs to come back
     - medium
     - forced and initial-rule records leave ``qprev`` and ``qvalid``
     - model self-test (a forced record, an initial-rule record, and a
       stream of G = 4 with both), ``loop_limits``
   * - I and P frames shared level 0's step reference, so an I frame whose
       target is several times a P frame's lost up to half its target in
       every intra period
     - medium
     - six slots, one per level and one for I frames
     - model self-test (I against I with the P slot apart, the I slot of a
       stream's intra period), ``loop_limits`` with I 8.0 and P 2.0,
       ``accuracy``
   * - ``LOOP_CTRL`` is global, and a write while streams run has no
       defined outcome
     - medium, accepted
     - the firmware contract of the default registers is stated, and
       per-stream tuning is a known limitation
     - none, because the contract binds firmware and no test writes the
       register while a stream runs
   * - XMAX could exceed the s19.4 range of xi2 at a large ``xi2_share``
     - medium
     - XMAX capped at 2^23 - 1
     - model self-test (XMAX at its cap at m = 15 with bits near 2^20 per
       block). The top level cannot reach it, because the plant's bits stay
       far below that mean, and the fit testbench has no such case yet
   * - field values with no stated range (``qp_step`` 0, ``fit_spread`` 10
       and above)
     - low
     - the ranges and what their ends do are stated, no change of behaviour
     - model self-test (``qp_step`` 0 and 51, ``target_spread`` 0 and 15)
   * - the frames of one level were said to lie 2 to 16 frames apart
     - low
     - 1 to 16
     - none needed
   * - the rationale cited a document by its number
     - low
     - cited by title only, and the default change of 4 checked against the
       reference software's configuration table
     - none needed
   * - the sigma clamp read as part of the skipped sigma step
     - ambiguity
     - the clamp ends step 3 in every case
     - model self-test (g0 of 8.0 and 0.125 after a near-singular step)
   * - the held xi2 of step 4 read as the xi2 that step 2 produced
     - ambiguity
     - h is the xi2 stored before the job, in both linear steps
     - none. The held-xi2 cases of the model self-test are near-singular in
       both steps, so they do not tell the two readings apart
   * - whether a forced record sets ``qprev``
     - ambiguity
     - it does not (as the second fault)
     - as the second fault

Mode-decision engine plan review
--------------------------------

The mode-decision engine's plan was reviewed before its specification and RTL
by one reviewer who had only the requirements and the plan. The fixes are in
the engine's interface specification. Tests named here are cases of
``dv/tests/md_list``.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix
     - covered by
   * - stream 3 alone on bank 0 commits to bank 1, and the first block of its
       next frame applies the commit while the last candidate of the previous
       block has not yet made its rate lookups; a table write to bank 0 is
       accepted and that candidate is rated with a mix of old and new entries
     - high
     - a block holds its bank from its first beat until 16 cycles after its
       closing beat, and a table write to a bank in use is refused
     - ``md_bank_drain`` (writes swept across the end of the hold)
   * - stream 7 stops sending while on bank 0 with a commit to bank 1
       pending, every other stream is on bank 1, both banks are in use and
       every table write is refused for good
     - high
     - enable and disable act at once, a disable applies the pending commit,
       and the port is written only while the stream is disabled
     - ``md_stuck_bank``
   * - a block tagged stream 5, frame 0 arrives on the wrong port while
       stream 5 is in frame 10 with a commit pending, applies the commit in
       mid-frame and resets the frame tracking
     - medium
     - only a block whose header passes every check updates the frame index
       or applies a commit
     - ``md_commit_frames`` (wrong-port and bad-header blocks with a commit
       pending), ``md_isolation``
   * - blocks of eight candidates take 96 cycles at one beat per cycle, so a
       port carries 4.0 M blocks/s against a pipeline's 7.8 M
     - medium
     - the target is one beat per cycle, 32 M candidates/s per port, and the
       specification says that blocks of more candidates are served at the
       same beat rate
     - ``full_load`` (four candidates), ``one_and_eight`` (beat rate
       measured)
   * - a merge candidate with a few levels of magnitude 1 is charged its
       coded residual, and an intra candidate wins where skip should
     - medium
     - a skip kind whose levels are forced to zero, whose distortion is the
       sum of its squared residual and whose rate is its side bits alone
     - ``skip_vs_coded``

Fit rounding review
-------------------

The fit's rounding to nearest (square roots, ratios, the mean x of the linear
step and the right shifts of P, U, T and g1) was reviewed after its RTL,
model and tests had been written. A reviewer with no part in the change read
the requirements and the changed specification, and worked cases with a
script of the text's integer formulas and a real-valued fit, without the
RTL, the model or the tests. The two histories of the first rows have 16
entries at sigma 1.0, xi1 128 and xi2 6, with S taken from the 1/Q of
EXP2_TAB. The reference model, run on them by hand, gives the review's
figures. The RTL was not changed, and neither were the tests.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix
     - covered by
   * - the 200-fit limits failed on a history that the text's convergence
       rule called convergent: at about 21 bits per block (QP 48 to 50) sigma
       settles at 0.877 by fit 50 with xi1 8.6% high, because the 1/16-bit
       step of S moves the fixed point, and a real-valued fit ends near 0.85
       too
     - medium
     - text fixed: the rule is gone, the limits are stated for the named
       histories of the ``steady`` test (parameters, QP, MAD and VOD ranges,
       how S and Q are formed, seeds), and the history is given as an
       example outside them (interface specification, Model fit, Rounding)
     - ``steady`` of the fit testbench on its own histories. The review's
       history is in no test, and was not added as a known issue because
       the testbench was left as it was
   * - the xi2 limit failed at the first fit at larger S: at about 258 bits
       per block (QP 10 to 12) xi2 is 0.3125 low, and 13 of 310 random
       histories at QP 0 to 51 missed it
     - medium
     - text fixed: the limit is claimed only for the ``steady`` histories,
       whose mean S is about 50 to 160 bits per block, and this history is
       an example outside them. The limit was not made relative to S
     - ``steady``. The review's history is in no test
   * - the mean-drift limit failed through scatter and missed drift with
       freely chosen parameters
     - medium
     - text fixed: the 20 histories of each seed and their parameters are
       named and the mean is signed. On them the floor arithmetic fails the
       mean in all three seeds (-0.022, -0.013 and -0.011 after the last
       fit), as the unit testbench note records
     - ``steady``, seeds 1 to 3. The run on the floor version is not part
       of ``make test``
   * - sv reaches 65536 for a ``vod_avg`` of 16,776,961 or more, past the
       stated u10.6
     - medium
     - text fixed: sv is u11.6 and at most 65536, and sv and sm are in Value
       ranges with the largest A and B (106,336,256 and 6,646,016). The RTL
       already holds sv in 17 bits and the model in 64, and A and B keep to
       their 27 and 23 bits
     - ``fit`` of the fit testbench, whose entries at ``vod_avg`` 0xFFFFFF,
       ``mad_avg`` 0xFFFF and mean QP 0 check A and B against the golden
       model. No case at 16,776,960 and 16,776,961, and no top-level frame
       of such blocks
   * - Block QP step 2 and Preparing record step 4 floor sv and sm while the
       fit rounds them, so a block's NM can lie below the fitted basis
     - low
     - left in the RTL, and the text states the choice and its bound: at
       sigma 1.0, 0.39 QP at ``mad`` = ``vod`` = 2 and at most 0.02 QP with
       sm and sv of 450 or more
     - ``accuracy`` (QP against the real-valued twin, with the floors in
       place). No directed Block QP case at ``mad`` = ``vod`` = 2
   * - LOG2 drops the bits of the rounded xi1 mantissa below its 8 table
       bits, a one-sided error in ``log2_xi1``
     - low
     - left in the RTL, and the text states the floor and its bound: less
       than 23 units of ``log2_xi1`` (0.39% of xi1) and less than 0.07 in
       the raw QP, with no build-up because the fit never reads it back
     - the fit testbench's check of ``log2_xi1`` on every job against the
       golden model, which truncates as the text does. No directed case at
       qx = 4095
   * - outside the change: Block QP step 6 gave 2048 < q, but q = 2048
       occurs (mn = 32768, md = 65535)
     - low
     - text fixed: 2048 <= q < 8192, which is what the divider computes
     - the divider testbench (``make test-bench-div``), whose edge operands
       include 32768 against 65535
   * - with g1 rounded, a non-physical sigma step needs SN/SD below 2^-13
       instead of 2^-12, and the text did not say so
     - low
     - text fixed in Rounding: a fit between the two is now stored with
       sigma at 0.25
     - none directed
   * - whether the tested histories take S from the 1/Q of EXP2_TAB or from
       the exact Q, and which parameters, QPs, statistics, block count and
       rounding of S they use
     - ambiguity
     - the text gives the ``steady`` test's exact Q, its ranges, 16 entries
       and the floor of 16 * S, on the fit unit alone
     - ``steady``
   * - which real-valued fit decides that a history converges, with or
       without the clamps and the near-singular rule
     - ambiguity
     - the rule no longer bounds the limits. The text says that the test
       redraws a history by a real-valued fit of its stored entries with the
       exact Q and the rules of steps 1 to 4
     - ``steady``
   * - whether the mean error of sigma is signed or a mean of magnitudes
     - ambiguity
     - signed
     - ``steady``

Fit job pipeline review
-----------------------

The fit's job pipeline was changed so that the engine restarts one cycle
after it finishes while the job before waits for ``mrc_alloc``, and the
divides by the entry count take three cycles instead of fifteen. A reviewer
with no part in the change read the requirements and the changed plan, with
the figures measured on the RTL before it, and worked cases through it
without the RTL. The plan was fixed before the RTL of its stages was
written. The divider's RTL was written while the review ran.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix
     - covered by
   * - the tie-to-even rule of the linear step needs the remainder, which a
       multiply by the reciprocal does not give (n = 2, SS - P = 5)
     - high
     - none needed: the engine tests the tie from the quotient
       (quotient * n equal to the dividend) and only needs the exact
       quotient, which the plan now says
     - the fit testbench's golden model, bit for bit on every job (the
       ``fit``, ``recovery`` and ``steady`` runs take ties 22, 94 and 798
       times)
   * - the dividend of the linear step is signed and up to about 2^44, and
       the divider is exact only for 0 to 2^30 - 1
     - medium
     - none needed: the engine divides the magnitude, rounded toward minus
       infinity and capped at 2^28, and SS is below 2^30. The
       microarchitecture note states the range, and the fit checker asserts
       a count of 1 to 16 and a dividend of at most 2^28 at every divide
     - ``mrc_fit_checker`` in every top-level test and the fit testbench,
       and the ``div_count`` unit test against integer division
   * - a job that fits 16 entries right behind a job that runs no fit
       finishes about E + 167 cycles after it (over 262), and with the
       first job's latency of up to 458 cycles the guard rule no longer
       follows from 64 job times of 262
     - medium
     - the interface (Timeout and guard) states a bound of 480 cycles from
       ready on the first job of a run, and the guard rule as
       ``FB_TIMEOUT`` + 16,986 <= ``GUARD_CYCLES``. The per-job 262 stays
       the specified figure, and the job pipeline review below meets it
     - every job-time test holds each job to these bounds (``full_load``,
       ``refit_bound``, ``timeout_queue`` and every ``job_time_`` test)
   * - the plan's engine breakdown and expected figures did not add up (two
       linear steps and a sigma step, not three linear steps)
     - low
     - the microarchitecture note gives measured figures only
     - ``long_fit``, the fit testbench and the job-time tests
   * - where the start work sits in the job queue, and how the job behind it
       is timed, was not stated
     - ambiguity
     - the start work is a job of the queue that writes no ``JOB_TIME``,
       so the frame job behind it is held to two job times after the frame
       job before it
     - ``job_time_nofit`` (a restart between two frame ends of one frame)
   * - whether engine done follows the predictors, which level-word fields
       travel with the job, what counts as a job with no fit, when a result
       moves to the back stage and how the buffer half is kept
     - ambiguity
     - the microarchitecture note states each: done after the predictors
       and the offset, the front end's fields travel in the engine stage's
       level word, a start job and a frame with no served block run no
       fit, the result moves in the done cycle when the back stage is idle,
       and the half toggles as a job enters the engine stage
     - ``mrc_fit_checker`` (one job per stage, queue order into the stages,
       no fill of the half the engine reads)
   * - whether a job that goes stale in the engine or back stage is dropped
     - ambiguity
     - it is not dropped, and the restart's start work writes over what it
       left, as the microarchitecture note says
     - none directed

Early allocation review
-----------------------

A second change for the job time was planned: ``mrc_alloc`` would take a
fitted job's descriptor when the job enters the fit's engine stage, read its
budget and stream words and apply its commit while the fit runs, and wait
for the fit's result before it reads the level word. A reviewer with no part
in it worked cases through the plan with a cycle model of the fit's stages
and ``mrc_alloc`` built from the measured figures. The plan was withdrawn
and no RTL of it was written.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix
     - covered by
   * - a fitted job on a short history opens a run, and ``mrc_alloc`` is
       idle, so its own early reads overlap its short fit and it finishes
       about 20 cycles earlier too: the job behind it still finishes about
       280 cycles after it, and a job behind one with no fit about 251 to
       254, so 262 is not met
     - high
     - plan withdrawn. Meeting 262 there needs the budget steps that do not
       read the level word moved ahead of the fit's result, or more context
       bandwidth for the fit's history reads
     - ``job_time_mixed`` and ``job_time_nofit``, which pass since the
       changes of the job pipeline review
   * - a job with no fit in the back stage and a fitted job in the engine
       stage could both be offered, and ``mrc_alloc`` could take the second
       job's descriptor with the first job's result
     - high
     - plan withdrawn
     - none, no RTL
   * - the back stage would hold its job until ``mrc_alloc`` takes the
       result, losing a stage of buffering behind two jobs with no fit
     - low
     - plan withdrawn
     - none, no RTL

Job pipeline review
-------------------

Two changes were planned for the job time behind a short job: the fit
reaches the history bank in three phases of four, and ``mrc_alloc`` takes
each job's descriptor when the job leaves the fit's front end and its fit
result before the level read. Two reviewers with no part in
the change read the requirements, the interface specification, the
microarchitecture note and the plan with the stage figures measured on the
RTL before it. Each built a cycle model from those figures, which gave the
two failing tests within a few cycles of their measured 272 and 280, and
worked cases through it without the RTL. The plan was fixed before its RTL
was written, and two changes were added from the review: the share divide of
the frame target forms only the 32 quotient bits that the target can hold,
and the interface bounds a job whose frame closes while the job before it
runs from its own ready cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 8 37 25

   * - case
     - severity
     - fix
     - covered by
   * - a job with 16 entries whose frame is closed one cycle before the
       previous job finishes still needs its front end, fit and allocation
       in series, about 356 cycles from ready, so the rule of 262 from the
       previous finish cannot be met, and a chain of such jobs misses the
       run bound from its third job
     - high
     - the interface (Timeout and guard) holds a job that is ready no
       later than the previous job to 262, and every job to the later of
       its ready cycle + 480 and the previous finish + 262. The guard rule
       follows as before
     - ``job_time_late`` (jobs ready 1 to 200 cycles before the previous
       finish take 321 to 380 cycles from ready)
   * - a job with no fit and an allocation of 87 to 93 cycles (no budget
       left, or a uniform target) opens the run, and the 16-entry job behind
       it has a 178-cycle fit and a ratio target, with or without a commit:
       264 to 272 cycles
     - high
     - the share divide forms 32 quotient bits in 16 steps instead of 76 in
       38, with an overflow test that saturates the target as before
     - ``job_time_cross``, ``job_time_commit`` and ``job_time_split``: at
       most 217 cycles behind a job with no fit or a short fit at the head
       of the run (312, 301 and 348 on the RTL before the change)
   * - the plan let ``mrc_alloc`` take the result as soon as it held the
       descriptor, and the read data of budget word 0 would then overwrite
       the new model offset, so the record and word 0 would keep the old one
       without any error
     - high
     - the result is taken only in the level-read state, after the word
       reads and the commit apply, and the write-back of word 0 takes the
       offset from the result
     - every top-level test against the model (``mrc_alloc_checker`` holds
       one result per job, of the held job)
   * - if both records of a start job waited for a result, a start with an
       empty queue would never finish, and with jobs behind it each job
       would take the next one's result
     - high
     - a start job takes its one result at record 0's level read, and
       record 1 does not wait
     - ``mrc_alloc_checker`` and every test that starts streams
   * - a batch of 64 aligned streams at HGOP 16 in which every record begins
       an HGOP is bound by ``mrc_alloc`` at about 203 cycles a job (236 with
       a commit on every stream), and the specification did not say over
       which jobs the mean is taken
     - medium
     - the shorter share divide takes 22 cycles off each such job, and the
       HGOP split's divides form only the 46 bits of a budget, so such an
       allocation ends within the fit of a 16-entry history. The interface
       takes the mean over the jobs of a frame end that are ready no later
       than the job before them while every history holds 16 entries
     - ``job_time_full`` (means 179.3 and 178.9), ``job_time_split`` (jobs
       whose records begin an HGOP at most 180 behind a job that is not the
       first of its run) and
       ``job_time_hgop`` (four aligned streams at HGOP 16, mean 178.7 at the
       frame ends whose records begin an HGOP). The batch of 64 streams is
       not a test of the list
   * - the commit's cost was not given, and a job with a commit, a
       five-level split and a ratio target that runs no fit takes its whole
       allocation after the job before it
     - medium
     - the commit's shadow read and apply stay ahead of the result, so a
       fitted job's commit runs during its fit. Commit jobs finish at most
       217 cycles after the job before them
     - ``job_time_commit``
   * - the margin of the ``job_time_mixed`` shape rested on the longest
       engine run seen (178 cycles), not on a bound
     - medium
     - the shorter divide and the faster history reads restore the margin
       (``job_time_mixed`` now at most 200). The engine's bound is not
       derived, which the known issues list
     - ``job_time_mixed``, the fit testbench
   * - history reads in the block phases return data in three of four
       cycles, and the plan did not say how they are matched to their
       requests or how the debug window's reads share the alloc phase
     - medium
     - every fit read carries its kind and entry through the return pipe.
       A debug read takes any alloc-phase slot that ``mrc_alloc`` leaves
       free, and it issues nothing while it waits for a result
     - ``mrc_ctx_checker`` (one datum per fit read) and ``debug_reads``
   * - moving the frame sum clear ahead of the level read would add a slot
       to every allocation that runs alone
     - low
     - the clear stays after the level read, and the budget unit starts once
       the apply is done and budget word 1 is in
     - the job-time tests
   * - the plan did not say that a job dropped in the front end pushes no
       descriptor and loads no result, or that the record of frame f + 2
       reads the level that job f writes at many positions besides HGOP 1
     - low
     - both are stated. ``mrc_alloc`` always waits for the result before the
       level read
     - ``mrc_fit_checker`` (descriptors and results in queue order)
