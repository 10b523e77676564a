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
     - job queue, frame completion wait, frame statistics and history, and
       later the model fit
   * - ``mrc_alloc``
     - stream start and frame records, and later the budgets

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
   * - ``regs_stream_port[s]``
     - port binding, set when the stream becomes STARTING
   * - ``regs_stream_frame[s]``
     - current frame index, not yet counting the frame ends of
       ``regs_fe_mask``
   * - ``regs_fe_valid``, ``regs_fe_mask``
     - frame ends taken, in the cycle after the frame-end transfer; the frame
       index of a stream in the mask is incremented at the end of this cycle

A unit that needs the value of one of these in the acceptance cycle of a
transfer keeps its own delayed copy. Error events go to ``mrc_regs`` as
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
robin over issuable ports (``arb_blk_issue_valid``, ``arb_blk_issue``).

``mrc_blk`` is a fixed pipeline. In the issue cycle ``mrc_ledger`` latches the
stream's allocation total, which it presents as ``ledger_blk_alloc_total`` in
the next cycle. ``mrc_blk`` reads the frame parameter and frame sum words
``{stream, frame[0]}`` in the first ``PHASE_BLK_READ`` cycle of its first four
stages and writes the sum word back in a ``PHASE_BLK_WRITE`` cycle no later
than its last stage. Exactly ``BLK_LATENCY`` cycles after issue it presents
the response (``blk_arb_rsp_valid``, ``blk_arb_rsp``), the ledger entry
(``blk_ledger_wb_valid``, ``blk_ledger_wb``) and the end of the stream's
occupancy (``blk_arb_done_valid``, ``blk_arb_done_stream``). The ledger
applies the writeback at the end of that cycle, so a request of the same
stream issued in the next cycle sees it.

Feedback and frame-end path
---------------------------

``mrc_ledger`` captures feedback in an input register, reads the entry by tag
from its pool and updates the per-stream counters a fixed number of cycles
later. It samples for ``mrc_arb`` in the cycle that makes rule 2 of the
interface exact. On ``regs_fe_valid`` it closes the current slot of every
stream in the mask, drains the buffers and starts the slot's timeout clock
from the frame end's cycle.

``mrc_fit`` queues one job per stream in ``regs_fe_mask``, in ascending stream
order, behind earlier masks, and one start job per ``regs_fit_start_valid``.
For a frame job it polls ``mrc_ledger`` (``fit_ledger_query_*``,
``ledger_fit_slot``) until the frame is closed, then reads the frame's sums,
writes the history entry and level state of the frame's level and passes the
job to ``mrc_alloc`` (``fit_alloc_job_valid``, ``fit_alloc_job``,
``alloc_fit_job_ready``). A job whose generation is no longer the stream's is
dropped. ``fit_regs_job_busy[s]`` is high from the job's queueing until
``mrc_alloc`` finishes it (``alloc_fit_job_done_valid``,
``alloc_fit_job_done_stream``).

``mrc_alloc`` prepares records. A start job reads the stream's shadow word
from ``mrc_regs`` (``alloc_regs_shadow_*``), writes the stream word, records 0
and 1, sets up the stream in ``mrc_ledger`` (``alloc_ledger_cfg_*``) and
reports ``alloc_regs_start_done_*``. A frame job of frame f writes record
f + 2 and reports ``alloc_regs_job_done_*``.

Context memory
--------------

``ctx_phase`` counts 0 to 3 from reset. Each client drives its request in its
own phase, and the read data comes ``CTX_READ_LATENCY`` cycles later. No two
clients ever share a bank in one cycle.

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
     - blk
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
     - alloc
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
     - alloc, fit
     - 1 x fakeram7_64x256
   * - budgets
     - 128 x 256
     - {stream, half}
     - alloc
     - alloc
     - 2 x fakeram7_64x256

The ledger pools are ``mrc_ram_1r1w`` instances of 384 x 64, three
fakeregfile_128x64 each, and the shadow configuration is one
fakeram7_64x256 in ``mrc_regs``.

The frame sum word of a frame is used only if its ``frame`` field matches.
When ``mrc_alloc`` writes a record it also writes that frame's sum word, valid
with the record's frame index and all sums zero, so a word left from power-up,
from before a restart or from 65,536 frames earlier is never taken for the new
frame. The job of frame f reads the word in ``mrc_fit`` before ``mrc_alloc``
overwrites it for record f + 2, and frame f + 2 is the next frame that
``mrc_blk`` writes to it.
