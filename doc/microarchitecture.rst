Minnow-RC microarchitecture
===========================

The block is seven units around one rule: everything a stream's QPs depend on
is a function of that stream's own accepted transfers and their cycles. The
arbiter and the job queue decide only when work happens. This note gives the
unit boundaries and the timing contracts between units. What the ports show is
in the interface specification.

.. code-block:: text

      APB ----> mrc_regs ---- configuration, stream state, taken frame ends
                 |   ^  \
    frame end ---+   |   shadow reads
                     |     \
   requests --> mrc_arb ---> mrc_blk ---> ctx frame banks (read, write)
   responses <--    ^   \       |
                    |    tags   writeback
                    |      \    v
   feedback -----------> mrc_ledger ---> frame totals ---> mrc_fit ---> mrc_alloc
                                                              |            |
                                                           mrc_ctx <-------+

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - job
   * - ``mrc_regs``
     - APB slave, global registers, shadow RAM, stream control (state,
       generation, port binding, frame index, guard timers), frame-end
       filter, error bits and interrupt
   * - ``mrc_arb``
     - request FIFOs, gating, sampling, round-robin issue, stream
       serialization, response credits and FIFOs
   * - ``mrc_blk``
     - the block QP pipeline, fixed latency, never stalls
   * - ``mrc_ledger``
     - tag pools, feedback matching, frame slots, buffers, timeouts
   * - ``mrc_ctx``
     - context banks on RAM macros and the 4-phase slot schedule
   * - ``mrc_fit``
     - job queue, frame completion wait, frame statistics and history, the
       three-step model fit and the MAD and VOD predictors
   * - ``mrc_alloc``
     - stream start, intra-period, HGOP and level budgets, frame targets,
       frame QPs and records

``mrc_regs`` keeps the APB sequence, the address decode, the shadow RAM path
and the read mux. The global registers (``mrc_regs_global``), the context
debug window (``mrc_regs_ctx_dbg``), the per-stream status with the error bits
and interrupt (``mrc_regs_status``) and the stream control
(``mrc_stream_ctl``) are modules of their own. Each of the first three gives
the read word of its own registers.

Common signals
--------------

Every unit has ``clk`` and the synchronized active-low ``rst_n``. Signal names
are ``source_destination_meaning``. The units share these outputs of
``mrc_regs``:

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``regs_gcfg``
     - global configuration (``mrc_gcfg_t``)
   * - ``regs_timestamp``
     - ``TIMESTAMP``, the cycle number of the current cycle
   * - ``regs_stream_state[s]``
     - state in effect in the current cycle
   * - ``regs_stream_gen[s]``
     - generation in effect in the current cycle
   * - ``regs_stream_gen_prev[s]``
     - generation in effect in the cycle before, a register of the stream
       control
   * - ``regs_stream_port[s]``
     - port binding, set when the stream becomes STARTING
   * - ``regs_stream_frame[s]``
     - current frame index, not yet counting the frame ends of
       ``regs_fe_mask``
   * - ``regs_fe_valid``, ``regs_fe_mask``
     - frame ends taken, in the cycle after the frame-end transfer; the frame
       index of a stream in the mask is incremented at the end of this cycle
   * - ``regs_fe_commit_mask``
     - the streams of ``regs_fe_mask`` whose frame end carries a pending
       commit

``mrc_arb`` and ``mrc_fit`` take the generation of a transfer's acceptance
cycle from ``regs_stream_gen_prev`` in the cycle after. ``mrc_ledger`` keeps a
delayed copy of the generation of its own, from which it finds flushes, and a
unit that needs another of these signals in the acceptance cycle keeps its own
delayed copy too. Error events go to ``mrc_regs`` as
``mrc_err_vec_t`` vectors (one set bit per stream and error) from
``mrc_arb``, ``mrc_blk`` and ``mrc_ledger``, and ``mrc_regs`` sets
``FE_IGNORED`` itself.

Request path
------------

A request accepted in cycle t is in ``mrc_arb``'s input register in cycle
t + 1, where its gate status is decided against the state of cycle t and the
frame index after the frame ends of cycle t. In the same cycle ``mrc_arb``
asks ``mrc_ledger`` for the stream's sample (``arb_ledger_sample_valid[p]``,
``arb_ledger_sample_stream[p]``), and the sample (``ledger_arb_sample[p]``,
``mrc_sample_t``) arrives in cycle t + 1 + ``SAMPLE_LATENCY``. It covers
exactly the feedback accepted before cycle t and the frame ends up to cycle t.
A head request is issuable once its sample is in, its port has a response
credit and a free ledger entry (``ledger_arb_free_valid[p]``,
``ledger_arb_free_tag[p]``, taken with ``arb_ledger_take[p]``), and its stream
has no request in ``mrc_blk``. Gated requests obey the same conditions.
``mrc_arb`` issues at most one request every ``ISSUE_INTERVAL`` cycles, round
robin over issuable ports (``arb_blk_issue_valid``, ``arb_blk_issue``). The
entry is taken at the grant, and the request leaves the issue register one
cycle later.

Each port of ``mrc_arb`` counts the requests it accepts, gated ones included,
in a 9-bit counter from reset. Bits 8 to 5 of a request's number are its age
group (``AGE_GROUP_LSB``, ``AGE_GROUP_W``), which the request carries through
its request FIFO. When the input register holds a request whose number is a
multiple of 32, ``arb_ledger_age_valid[p]`` is high with the new group in
``arb_ledger_age_group[p]``, one cycle after the acceptance. The group size is
the parameter ``AGE_GROUP_LSB`` of ``mrc_arb``, so a proof can shrink it.

With each take ``mrc_arb`` passes the head request's stream, its age group and
a stale bit (``arb_ledger_take_entry[p]``, ``mrc_take_t``). The stale bit is
set when the generation captured at acceptance differs from the one in effect
in the take cycle, that is when the stream was flushed after the request was
accepted. This compare cannot alias. An ungated request keeps its stream busy
from the cycle after its acceptance until its done, so the stream stays
FLUSHING, and cannot be flushed again, until the request's entry has been
taken. A gated request is made stale by its writeback anyway.

``mrc_blk`` is a fixed pipeline. In the issue cycle ``mrc_ledger`` latches the
stream's allocation total, which it presents as ``ledger_blk_alloc_total`` in
the next cycle. ``mrc_blk`` reads the frame parameter and frame sum words
``{stream, frame[0]}`` in the first ``PHASE_BLK_READ`` cycle of its first four
stages and writes the sum word back in a ``PHASE_BLK_WRITE`` cycle no later
than its last stage. Exactly ``BLK_LATENCY`` cycles after issue it presents
the response (``blk_arb_rsp_valid``, ``blk_arb_rsp``), the ledger entry
(``blk_ledger_wb_valid``, ``blk_ledger_wb``) and the end of the stream's
occupancy (``blk_arb_done_valid``, ``blk_arb_done_stream``). The ledger
registers the writeback at the end of that cycle d and adds it to the stream's
counters at the end of cycle d + 1. ``mrc_arb`` clears the stream's busy bit
with the done pulse, grants its next request in cycle d + 1 at the earliest
and issues it from its issue register one cycle after the grant, so the
stream's next request is issued in cycle d + 2 or later and sees the
writeback.

Feedback and frame-end path
---------------------------

``mrc_ledger`` captures feedback in an input register, reads the entry by tag
from its pool and updates the per-stream counters a fixed number of cycles
later. It samples for ``mrc_arb`` in the cycle that makes rule 2 of the
interface exact. On ``regs_fe_valid`` it closes the current slot of every
stream in the mask, drains the buffers and starts the slot's timeout clock
from the frame end's cycle.

Ledger entries
~~~~~~~~~~~~~~

Each port has a pool of ``LEDGER_DEPTH`` (384) entries. The payload that
``mrc_blk`` writes back (stream, frame, block and allocation, 60 bits) is kept
in the pool RAM. The state of every entry is kept in flops, so that a death or
a flush acts on all entries in one cycle and no RAM is ever scanned.

.. list-table::
   :header-rows: 1

   * - field
     - bits
     - written
   * - live
     - 1
     - set by the take, cleared by the retire or the death
   * - owed
     - 1
     - set by the take, cleared by the writeback
   * - reuse count
     - 3
     - by the take, with the offered tag
   * - age group
     - 4
     - by the take, from ``mrc_take_t``
   * - stream
     - 6
     - by the take, from ``mrc_take_t``
   * - stale
     - 1
     - by the take from ``mrc_take_t``, then set by a flush of the entry's
       stream or by a gated writeback

An entry is free when it is neither live nor owed. The free pick takes the
lowest free entry of each 32, registered, then the lowest non-empty 32,
registered into the offer. A feedback matches an entry that is live and not
owed, with the tag's reuse count and the feedback's stream, frame and block,
and its bits count only if the entry is not stale.

When ``arb_ledger_age_valid[p]`` is high, every entry of that port whose age
group equals the new group minus ``ENTRY_AGE_GROUPS`` (10) modulo 16 loses its
live bit in that cycle, whatever its state. That is a 4-bit compare per
entry. A death changes no counter of the stream, so the block stays
outstanding until its frame times out. The life is the parameter
``ENTRY_AGE_GROUPS`` of ``mrc_ledger``, so a proof can shorten it together
with the group size.

An entry that dies before its writeback would otherwise be free while the
writeback is still in ``mrc_blk``, and the late write would overwrite the
entry's next owner. The owed bit keeps such an entry out of the free set until
its writeback has landed. With the shipped sizes this cannot happen, because a
port accepts at most 14 requests between a take and its writeback, far fewer
than an entry's life of 289, but it can at the reduced sizes of a proof.

The ledger sees a flush as a change of ``regs_stream_gen`` in the cycle the
flush takes effect. One APB write flushes one stream, so the flush is encoded
as a valid bit and a stream index and sent to every pool one cycle later, where
a 6-bit compare per entry sets the stale flag. An entry taken in the flush
cycle or later gets its stale bit from ``mrc_take_t`` instead.

Feedback accepted in cycle a reads the entry flags in its match stage, cycle
a + 2, so each event is applied where the same-cycle rules of the interface
put it:

.. list-table::
   :header-rows: 1

   * - event in cycle t
     - applied
     - effect
   * - request that begins an age group accepted
     - end of t + 1
     - feedback accepted in t finds its entry dead, feedback of t - 1 matches
   * - flush takes effect
     - end of t + 1 (pools), t + 3 (frame timers)
     - feedback accepted in t finds its entry stale. A timeout of cycle t,
       which fires in t + 3, is cancelled, and one of t - 1 is not
   * - gated writeback
     - end of t
     - the entry is matchable only by feedback accepted after t

A frame's timeout is not kept in the entries. It sets the slot's expired bit,
and feedback counts only while its frame is in a slot that has not expired,
which has the effect of a stale flag on every entry of the frame. Up to 64
streams can time out in one cycle, and a flag per entry would need a select
over every stream's slots at each entry.

The age group, stream and stale flag take 11 flops per entry, 16,896 for the
four pools. The pool RAM holds no generation or gate bit, so it is 60 bits
wide. In ``mrc_arb`` the request numbers and the input register's group take
56 flops, and every request FIFO entry 4 bits more. ``make synth
UNIT=mrc_ledger`` gives 349,003 cells and 57,333.0 um2 for the ledger with
aging, against 280,721 cells and 47,344.2 um2 for the ledger without aging. In
both, the worst setup path is the allocation total from the issue input
(+45.9 ps and +98.4 ps), and no path through the entry flags or the free
pick is among the five worst. Both figures were taken while that path still
held an adder for a writeback in the cycle before the issue, which a stream
can never have and which has since been removed. They have not been measured
again.

``mrc_fit`` queues one job per stream in ``regs_fe_mask``, in ascending stream
order, behind earlier masks, and one start job per ``regs_fit_start_valid``.
For a frame job it polls ``mrc_ledger`` (``fit_ledger_query_*``,
``ledger_fit_slot``) until the frame is closed, then reads the frame's sums
and writes the history entry and level state of the frame's level.
``fit_regs_job_busy[s]`` is high from the job's queueing until ``mrc_alloc``
finishes it or the job is dropped. A job reaches ``mrc_alloc`` in two parts,
its descriptor and its result, each taken in a cycle with valid and ready
high:

.. list-table::
   :header-rows: 1

   * - signals
     - contents
   * - ``fit_alloc_job_valid``, ``fit_alloc_job``, ``alloc_fit_job_ready``
     - the descriptor (``mrc_job_t``: kind, stream, frame, generation,
       commit and the frame's bits, 0 for a start job), from the descriptor
       FIFO
   * - ``fit_alloc_result_valid``, ``fit_alloc_result``,
       ``alloc_fit_result_ready``
     - the fit result (``mrc_job_result_t``: stream, frame, ``xoff_valid``
       and ``xoff``), from the result register
   * - ``alloc_fit_job_done_valid``, ``alloc_fit_job_done_stream``
     - from ``mrc_alloc``, the job is finished

We run each job through three stages of ``mrc_fit``, each holding at most
one job:

* The front end polls the ledger, reads the frame's record, its sum word and
  the level word, then the older history entries of the level (up to 15),
  forms the averages, writes the new history entry and fills the entries
  into one half of the engine's two-half entry buffer. It takes the next job
  from the queue in the cycle after its job leaves it.
* The engine stage holds the job that ``mrc_fit_engine`` runs. At engine
  done the job moves with its result (model, ``fits``, predictions and
  offset) into the back stage if that is empty, and the next job that the
  front end has finished enters the engine stage one cycle later. If the back
  stage is still occupied, the result is kept in the engine stage and the
  engine waits.
* The back stage writes the level word in the next ``PHASE_FIT`` cycle and
  then loads the job's result into the result register.

A job that runs no fit (a start job, or a frame job whose sum word is
unusable) goes from the front end straight into the back stage, but only
when the engine stage and the back stage are both empty, so jobs reach
``mrc_alloc`` in queue order. It writes no level word, and the back stage
loads its result at once, with ``xoff_valid`` low. A start job writes the
five level words of its stream from the front end.

The descriptor is pushed into a four-entry FIFO (``mrc_fifo``) in the cycle
its job leaves the front end, and ``mrc_alloc`` pops it. A job dropped in the
front end pushes nothing and loads no result. A descriptor in the FIFO
belongs to a job whose result ``mrc_alloc`` has not yet taken, and such a job
is in the engine stage, the back stage or the result register. The FIFO
therefore holds at most three descriptors and a push never finds it full,
which the fit checker asserts. The result register holds a result until
``mrc_alloc`` takes it, and the back stage keeps the next result until the
register is free.

The buffer halves alternate per fitted job. The front end fills the half
that the engine stage's job does not use, so the engine never reads a half
while it is filled, and nothing after engine done reads the buffer. The
engine clears its result flags once it is idle, which is why a held result
is kept in registers of the engine stage and not in the engine.

The front end reaches the history bank in ``PHASE_FIT`` and in both block
phases, and every other bank in ``PHASE_FIT`` only. A request is loaded in
the cycle before its phase. The record, sum and level reads and the start's
level writes go out in ``PHASE_FIT``, where the back stage's level write has
priority. A history access displaced by that write goes out in the next
phase that allows it.

The older entries are read oldest first and back to back, in three phases
of four. Each read is tagged with its kind (record, sum, level or history)
and, for a history read, its entry index when it goes out. The tag travels
with the read through the two-cycle return pipe, so words that arrive in
consecutive cycles are matched to their reads. The averages start when the
sum word arrives. Once every older read has gone out and the averages are
done, the new entry is written in the next allowed phase, at the level's
next history slot, which is the oldest entry's slot when the ring is full.

The terms pipe and the buffer fill take one entry per cycle. The new entry
therefore enters the terms pipe, at index n - 1, in the first cycle after
the averages are done in which no read data arrives. The front end passes
the job on once all n entries are in the buffer.

With full histories the engine run is the longest step of a job, and the
engine starts again one cycle after it finishes, so jobs follow each other
at about the pace of the engine or of ``mrc_alloc``, whichever is slower.
For a fitted job right behind a job that ran no fit, or only a short fit,
only part of its work is in series. Its older history reads go out in three
cycles of four, and ``mrc_alloc`` can take its descriptor as soon as the job
leaves the front end, so the budget reads, the apply step, the charge and
the HGOP split overlap the engine run. Only the level read and the steps
after it wait for the result. The job-time tests of ``make test-top`` place
such jobs and check them against the job time of the interface
specification (section Timeout and guard).

Both divides by the entry count n (1 to 16) in the engine, ``floor(SS / n)``
and the x of the linear step, use ``mrc_div_count``. It forms
``floor(x / n)`` as ``(x * m_n) >> 35`` with ``m_n = ceil(2^35 / n)`` from a
constant table. This is exact for every x below 2^30 and every n from 1 to
31, because ``x * (m_n * n - 2^35)`` stays below 2^35. The operands and
``m_n`` are registered in the first cycle, six 15 x 12 partial products in
the second, and their sum is shifted in the third, so the quotient is ready
three cycles after the start. A count of 0 gives all ones, which the engine
never uses. The dividend of x is the magnitude of ``SS - P + floor(n / 2)``
(plus n - 1 when that is negative), capped at 2^28, so it stays in the
exact range, and the tie rule of x tests divisibility by multiplying the
quotient by n.

A job is queued in the cycle after its frame end or start was taken and
carries the stream's generation of the cycle it was taken in, which the fit
reads from ``regs_stream_gen_prev``. A flush taken in the same cycle as a frame
end therefore makes that frame end's job stale.

A job whose generation is no longer the stream's is dropped when it reaches
the head of the queue, or at once if it is already polling for its frame, so a
flushed stream's job never waits for its frame. A dropped job behind the head
still holds ``fit_regs_job_busy[s]``, and with it the stream's FLUSHING state,
until it reaches the head. When ``GUARD_CYCLES`` meets the guard rule of the
interface (section Timeout and guard), that happens before the guard ends.
A job that goes stale after it has left the front end is not dropped. It
runs through the engine and back stages and ``mrc_alloc`` like any other, and
the restart's start work later writes over what it left in the context.

``mrc_alloc`` prepares records. A start job reads the stream's shadow word
from ``mrc_regs`` (``alloc_regs_shadow_*``), writes the stream word, records 0
and 1, sets up the stream in ``mrc_ledger`` (``alloc_ledger_cfg_*``) and
reports ``alloc_regs_start_done_*``. A frame job of frame f writes record
f + 2 and reports ``alloc_regs_job_done_*``. ``mrc_alloc`` holds one job and
takes the next descriptor only when it is idle. A frame job then runs these
steps:

1. It reads word 2, the stream word and words 0, 3 and 1, reads the shadow
   word if the job carries a commit, and applies the stored groups (section
   Commit).
2. Once the apply step is done and word 1's data is in, the budget and QP
   units start. The budget unit runs the charge, the clamp, the refill and
   the HGOP split and then waits at its level select for the sensitivity.
   The QP unit waits for the level word. The stream word is written here if
   a group was applied.
3. At the level read the job takes its result, and the level word read goes
   out in the next alloc-phase slot after the take.
4. It clears the frame sum word, waits for the target and the QP, writes the
   record and the budget words, updates the ledger if the rate group was
   applied and reports the job done.

The result is taken only at the level read, and once per job. The back
stage loads the result only after its level write, so the level words are
final when the level read goes out. While a job waits for its result,
``mrc_alloc`` issues no request, so a debug read gets each alloc-phase slot
until the result is in. A start job reads the shadow word
and writes the stream word, and then runs for each of records 0 and 1 its
level read, with the budget and QP start in the same slot, the sum clear,
the wait and the record write. It takes its one result at record 0's level
read, and record 1 goes on without one.

The model offset ``xoff`` is part of the budget state, so ``mrc_alloc``
keeps it in budget word 0 and stays the only writer of that word. It is
computed in ``mrc_fit``, which holds the newest entry's terms. The fit engine
keeps Z of the newest entry from its first regressor pass (the level's old
sigma) and from its last one (the fitted sigma). Once the level's model is
final, it takes the Z of the sigma that the level keeps and runs a fixed
pipeline of seven cycles beside the predictors:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - X = S - xi2, 8 * 4096 - ``log2_xi1``, and the choice of Z
   * - 1
     - leading ones of X and Z, and the tests X > 0 and Z > 0
   * - 2
     - the 8 bits below each leading one
   * - 3
     - ``LOG2(X)``
   * - 4
     - ``LOG2(Z)``, and ``LOG2(X)`` + 8 * 4096 - ``log2_xi1``
   * - 5
     - the difference
   * - 6
     - the clamp to 4 * 4096 either side

The two lookups use the LOG2 table of the fit, which is idle once
``log2_xi1`` is formed. The job's result then carries ``xoff_valid`` and
``xoff`` to ``mrc_alloc``. When it takes the result, ``mrc_alloc`` puts a
valid offset into its register of word 0 (``budget_lo_q.xoff``), whose read
data is in by then. The budget unit took its copy of word 0 when it started,
before the result, so the write-back of word 0 is the budget unit's word with
its ``xoff`` field from that register. ``mrc_alloc_qp`` adds the offset from
the register to the level's ``log2_xi1`` and clamps it in the two cycles
after the level word arrives, while the square roots of the sensitivity run.
The sum feeds the frame QP and the record, and the sensitivity keeps the
level's own value.

The level of frame f is the ``level`` field of its own record, which
``mrc_fit`` reads from the frame parameter bank before ``mrc_alloc`` replaces
it with record f + 2. Positions count from the last structure change, so the
frame index alone does not give the level.

Commit
------

``mrc_regs`` holds one pending commit per stream. The first frame end it
takes for the stream after the commit write sets the stream's bit of
``regs_fe_commit_mask``, and ``mrc_fit`` copies the bit into the ``commit``
field of that job. A flush drops the pending commit.

``mrc_alloc`` handles the commit in the budget word 2 of the stream:

* A frame job reads word 2 with the other budget words. A job with the commit
  bit then reads the shadow word, checks it as a start does and stores it in
  word 2 with both groups not yet applied.
* Before the budget steps of each record, a stored group is applied if the
  record begins an HGOP (weights and limits) or an intra period (rate and
  structure). Both tests use the position counters as read, which follow the
  structure in force before the commit. Weights and limits go first.
* The rate group clears ``hgops_begun``, ``seeded`` and the six ``qvalid``
  bits and restarts the position counters, rewrites the stream word and sends
  ``alloc_ledger_update_*`` (the new ``BITS_PER_FRAME`` and ``BUF_SIZE``).
  The ledger takes both over at the stream's next frame end, which is that
  of frame r - 1. That frame end still drains the old rate, and only feedback
  accepted after it is checked against the new size.
* The job after the one that applied the last group clears word 2 and pulses
  ``alloc_regs_commit_done_*`` in the cycle of its ``alloc_regs_job_done_*``,
  so ``CTRL.commit`` clears in the cycle ``JOB_FRAME`` shows that job.

A start writes word 2 with no commit.

Loop limits
-----------

The four fields of ``LOOP_CTRL`` reach ``mrc_alloc`` in ``mrc_gcfg_t``, and
``fit_spread`` and ``xi2_share`` reach ``mrc_fit`` on ports of their own. They
are used as they stand while a job runs.

The fit engine adds the near-singular rule and the xi2 bound to its linear
step:

* The near-singular threshold ``(SZ * SZ) >> k`` is taken from the square of
  SZ that DET already needs, in the same stage as DET and NUM.
* XMAX needs ``floor(SS / n)``. SS is the same for every sigma, so the
  engine's divider forms it once per job, starting in the multiply state of
  the first step. The xi2 divide of a later step waits for it, and so does a
  first step that holds xi2.
* A step that holds xi2, or whose x falls outside 0 to XMAX, takes three
  more states (n * xi2, X = SS - n * xi2 and the test X > 0) and then the
  ratio pair X / SZ and SZ / X from the shared ratio unit.
* A first step that holds xi2 skips the sigma pass. Sigma is clamped to
  1024 to 16384 as it is loaded for the last pass, in every case.
* The products n * SZZ and n * SZS are taken in two halves of the sums in the
  multiply state and joined in the sum state, which the step has anyway,
  because the entry count fans out to every column of a whole product.

Budget word 3 holds ``Tmid`` of the five levels and ``qprev`` and
``qvalid`` of the six step slots (197 bits). ``mrc_alloc`` reads it between
words 0 and 1, so its data is in before a rate group clears ``qvalid``, and
writes it after word 1. The HGOP split writes ``Tmid`` with each level's
share. N_l is a power of two, so the divide is a shift of the share's
magnitude.

``mrc_alloc_budget`` registers the level's budget R in the clamp state of
the sensitivity share, ahead of its multiply, so the level select does not
precede the partial products. It forms ``e = (M * b) >> 4`` while it waits for the
sensitivity and the bounds M - e and M + e one cycle later, and clamps the
target in one more state before the spend. A record with no budget left
(Tr = 0) spends one extra cycle to wait for the bounds.

The ratio divide of the sensitivity share divides a 76-bit dividend by a
32-bit divisor. The target saturates at ``TARGET_MAX`` (2^31 - 1), so the
divider forms only 32 quotient bits, in 16 radix-4 steps, and starts with
the dividend's bits above them as its partial remainder. This holds only
while those bits are below the divisor. In the divider's start cycle the
budget unit registers whether they reach the divisor, which means a
quotient of 2^32 or more, and the target is then ``TARGET_MAX``. The divider
runs on such a dividend as well, and its quotient is ignored. The test is
kept in a register to stay off the divider's start path. Any other quotient
is exact, and one above ``TARGET_MAX`` is clamped to it.

``mrc_div_iter`` takes the quotient width as the parameter ``QUOTIENT_W``,
which must be even and at most ``DIVIDEND_W`` and defaults to ``DIVIDEND_W``,
the full quotient from a zero partial remainder. With a shorter quotient the
caller must keep the dividend's bits above it below the divisor. The ratio
divide sets it, and so does the HGOP split, whose divides form the 46 bits
of a budget in 23 steps. The split's quotients need no saturation test,
because H is at most ``|P|`` and a share ``X * W[l]`` over the tail
``W[l] + ... + W[L]`` is at most X. A record that begins an HGOP of five
levels runs five such divides in series. In ``job_time_hgop`` such jobs
behind a 16-entry fit take 178.7 cycles on average, as the other jobs do, so
the fit sets the pace of the queue.

``mrc_alloc_qp`` applies the step limit and then the stream's limits in one
more stage. The QP rules before it already clamp to the stream's limits,
which gives the same QP. A clamp to the limits, then to the step, then to
the limits again equals the clamp to the step and then to the limits,
whatever the two intervals. Only a QP from the model inversion writes its
slot's ``qprev``, as ``qp_model`` tells ``mrc_alloc``.

The job times, from the reports of the fit testbench (``make test-bench-fit``)
and of the checkers and tests in ``make test-top``, at the seeds of their
test lists:

.. list-table::
   :header-rows: 1

   * - figure
     - cycles
     - test
   * - longest fit engine run, start to done
     - 178
     - ``fit`` of ``make test-bench-fit``, seeds 1 and 2
   * - fit engine run, mean and longest
     - 121 and 156
     - ``long_fit``, seed 57
   * - ``mrc_alloc`` frame job from its descriptor to its done, less its
       wait for the result, mean and longest
     - 125 and 152
     - ``full_load``, seed 12
   * - last job of the frame end finished after it
     - 18,754
     - ``refit_bound``, seed 13

Word 3 costs every ``mrc_alloc`` job one read and one write slot (8
cycles), and the target bound and the step limit one cycle each.

Context memory
--------------

``ctx_phase`` counts 0 to 3 from reset. Each client drives its request in
one of its own phases, and the read data comes ``CTX_READ_LATENCY`` (2)
cycles later. A request outside the client's phases is ignored.

.. list-table::
   :header-rows: 1

   * - phase
     - clients
   * - ``PHASE_BLK_READ`` (0)
     - ``mrc_blk`` reads a frame parameter and frame sum word, ``mrc_fit``
       reaches the history bank
   * - ``PHASE_BLK_WRITE`` (1)
     - ``mrc_blk`` writes a frame sum word, ``mrc_fit`` reaches the history
       bank
   * - ``PHASE_ALLOC`` (2)
     - ``mrc_alloc``, or a read of the debug window when ``mrc_alloc`` drives
       no request
   * - ``PHASE_FIT`` (3)
     - ``mrc_fit``, any bank

``mrc_blk`` uses only the frame parameter and frame sum banks in its phases,
and ``mrc_fit`` only the history bank there, so no two clients share a bank
in one cycle. ``mrc_alloc``, ``mrc_fit`` and the debug window share one
request path. The bank and client of each of its reads are registered with
the request, and they select the read data and the client that takes it.

.. list-table::
   :header-rows: 1

   * - bank
     - words x bits
     - address
     - writer
     - readers
     - macros
   * - frame parameters
     - 128 x 256
     - {stream, frame[0]}
     - alloc
     - blk, fit
     - 2 x fakeram7_64x256
   * - frame sums
     - 128 x 256
     - {stream, frame[0]}
     - blk, alloc
     - blk, fit
     - 2 x fakeram7_64x256
   * - level state
     - 512 x 256
     - {stream, level}
     - fit
     - fit, alloc
     - 2 x fakeram7_256x256
   * - history
     - 5,120 x 78
     - 80 * stream + 16 * level + entry
     - fit
     - fit
     - 6 x fakeram7_2048x39
   * - stream state
     - 64 x 256
     - stream
     - alloc
     - alloc
     - 1 x fakeram7_64x256
   * - budgets
     - 256 x 256
     - {stream, word[1:0]}
     - alloc
     - alloc
     - 1 x fakeram7_256x256

The budget words of a stream are the period and level counts with the model
offset (word 0), the level budgets (word 1), a carried commit (word 2) and
the even shares with the step-limit state (word 3).

The ledger pools are ``mrc_ram_1r1w`` instances of 384 x 60, three
fakeregfile_128x64 each, and the shadow configuration is one
fakeram7_64x256 in ``mrc_regs``.

The frame sum word of a frame is used only if its ``frame`` field matches.
When ``mrc_alloc`` writes a record it also writes that frame's sum word, valid
with the record's frame index and all sums zero, so a word left from power-up,
from before a restart or from 65,536 frames earlier is never taken for the new
frame. The job of frame f reads the word in ``mrc_fit`` before ``mrc_alloc``
overwrites it for record f + 2, and frame f + 2 is the next frame that
``mrc_blk`` writes to it.

Block pipeline stages
---------------------

``mrc_blk`` is a pipeline of ``BLK_LATENCY`` stages with no stall. Stage n is
the cycle n cycles after the issue cycle (stage 0). Every stage does at most
one add or one multiply, and a leading-one scan that feeds a shift has a
stage of its own. A multiply wider than 18 x 18 is split into partial
products that are summed in the next stage. The two products by a divider
quotient are built differently, because the quotient leaves the divider
register with a wide fan-out. The stage before it forms 3R from the record,
each radix-4 digit of the quotient then selects 0, R, 2R or 3R, and the seven
rows are only reduced to a sum and a carry word. The carry chain is left to
the next stage.

``mrc_blk`` holds the stage valids and the slot numbers of the requests in
flight. The stages are split into four modules, and each keeps the in-flight
table it writes and reads it out for the later stages:

.. list-table::
   :header-rows: 1

   * - module
     - stages
     - tables
   * - ``mrc_blk_stats``
     - 0 to 5, with the stage 6 registers
     - request (8 entries), record (4)
   * - ``mrc_blk_ratio``
     - 6 to 10, with the shared divider
     - SumC + C, QP keys
   * - ``mrc_blk_target``
     - 11 to 17, with 3R in stages 10 and 12
     - targets
   * - ``mrc_blk_writeback``
     - 18 to 22
     - none

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 0
     - Clamp MAD, VOD and P0 to the maxima of this cycle's ``regs_gcfg`` and
       run the first two radix-4 digits of both square roots. Write the
       request, the gate, ``FALLBACK_QP``, ``BLOCK_CAP`` and the clamped
       statistics into the in-flight table. The record read may go out here.
   * - 1
     - In-flight allocations I = ``ledger_blk_alloc_total`` -
       ``fb_alloc_total``. Root digits 3 and 4.
   * - 2
     - Predicted fullness PF = F + I, 34 bits signed. Root digits 5 and 6,
       the last of the MAD root (sm).
   * - 3
     - Root digits 7 and 8 of VOD.
   * - 4
     - sv + sm. ``INV1P0`` lookup of the clamped P0.
   * - 5
     - Record check and kill decision, clamp of v, Rem = N - v,
       N - v - 1, R = T - A - D. Multiplies (sv + sm) x INV, sigma x sv and
       cprev x N. PF against the watermarks. New MAD, VOD, P0 and count sums.
   * - 6
     - C. Multiplies C x v and the two halves of SumC x (N - v - 1).
       cprev x (N - 1) + C. NM. SumC + C. Frame and buffer bounds. Share
       case and zero-divisor test. Leading ones of k and Rem.
   * - 7
     - Share numerator and denominator (55 bits). Normalized k and Rem into
       the divider. QP limits folded into the bounds. Leading one of NM.
   * - 8
     - Leading ones of the numerator and denominator. ``LOG2(NM)``. Clamped
       values of ``qp_min`` and ``qp_max``.
   * - 9
     - Normalized share operands into the divider, s. Key 6 x ``LOG2(NM)`` +
       12 x ``log2_xi1`` + 67,584.
   * - 10
     - Key bounds for the lowest and highest reachable QP. 3R for the cap
       target.
   * - 11 to 13
     - Cap ratio qk leaves the divider in stage 11. R x qk in carry-save
       form, its sum, then the shift by sk and the cap.
   * - 12 to 15
     - 3R for the share target in stage 12. Share ratio q leaves the
       divider in stage 13. R x q in carry-save form, its sum, then the
       shift by s. In stage 15, B is the smaller of the share and cap
       targets and X = (B << 4) - xi2.
   * - 14
     - (B << 4) - xi2 for the cap target.
   * - 16
     - Leading one of X. A + B.
   * - 17
     - ``LOG2(X)``.
   * - 18
     - QP and the new QP sum. The sum word is registered for writing.
   * - 19 to 21
     - The sum word goes out in the first ``PHASE_BLK_WRITE`` cycle from
       stage 19 on. Response, writeback and done are registered in stage 21.
   * - 22
     - ``blk_arb_rsp_valid``, ``blk_ledger_wb_valid`` and
       ``blk_arb_done_valid``.

Timing contracts
~~~~~~~~~~~~~~~~

* The record read (``blk_ctx_rd_valid``) is driven in the one
  ``PHASE_BLK_READ`` cycle among stages 0 to 3. It may be the issue cycle
  itself, in which case the request is combinational from
  ``arb_blk_issue_valid``. The words are captured when they arrive and used in
  stage 5, so the block relies on nothing being held by ``mrc_ctx``.
* ``ledger_blk_alloc_total`` is sampled in stage 1.
* ``regs_gcfg`` is sampled in stage 0 for every field the block uses.
* ``blk_regs_err`` pulses in stage 6. ``STAT_CLAMPED`` is charged only to a
  served request, ``NO_RECORD`` to a request that passed the gate but found no
  record.
* A gated or unrecorded request writes nothing to the context. A served one
  writes its sum word in stage 19, 20, 21 or 22.
* Response, writeback and done are valid together in stage 22.

Design notes
~~~~~~~~~~~~

The final QP would need a subtract, a rounding shift and three clamps after
the last table lookup, and the sum write must be ready by stage 19. We fold
the clamps instead. The raw clamp to 0..63, the frame clamp, the buffer clamp
and the limits compose into a single ``min(max(x, L), H)`` with L <= H, and
L and H are known from the record by stage 8. Because t >> 12 < L exactly
when t < 4096 x L, the last stage compares 12 x ``LOG2(X)`` with two
precomputed keys in parallel with the subtract that forms t. The QP for
NM = 0 and for B at or below xi2 is the folded clamp of ``qp_min`` or
``qp_max``, also precomputed.

The cap ratio k / Rem enters the shared divider in stage 7 and the share ratio
in stage 9. Issues are at least ``ISSUE_INTERVAL`` cycles apart, so the two
uses never meet. The same argument sizes the in-flight tables. The request
table has eight entries and the tables written from stage 5 on have four,
indexed by the low bits of the request's slot number.

The mantissa divider forces bit 15 of both operands high, which lets
synthesis drop the comparisons that normalization rules out. A zero
numerator still passes through the divider, and its result is ignored.
