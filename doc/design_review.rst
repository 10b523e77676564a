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
     - not fixed yet, the reuse count is in the tag for the later aging of
       entries
     - still open, listed in README known issues
   * - a held stream blocks its port and changes other streams' QPs
     - high
     - no head is ever blocked by a hold, as above
     - ``errors_isolation``, ``isolation`` (a known issue for a timeout of
       the flushed stream, every other stream matches)
   * - a request issued after a flush took the new generation
     - high
     - the generation is captured at acceptance
     - ``gating`` (old-generation feedback after a restart)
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
     - ``timeout``, ``timeout_edges``
   * - first version: a flushed stream with a lost feedback, the flush ends
       the frame's timer, the frame never closes, and its job holds up the
       queue
     - high
     - a flush drops the stream's queued jobs without waiting for their
       frames
     - ``flush_generations``
   * - second version: one stream's lost feedback delays the jobs of all 64
       streams ending a frame together by ``FB_TIMEOUT``, past another
       stream's next frame end
     - high
     - ``FB_TIMEOUT`` plus 64 job times must be at most ``GUARD_CYCLES``,
       and the reset value of ``FB_TIMEOUT`` is lowered to 13,000 to meet it
     - ``lost_feedback``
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
     - ``flush_generations``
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
     - ``timeout_edges``
   * - wording in both versions: the age given as a range and as constants,
       an unreachable "dies before its response" case
     - low
     - reworded, the age named once as ``ENTRY_AGE``
     - none needed
