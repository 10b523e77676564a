Minnow-RC interface specification
=================================

Minnow-RC returns a quantization parameter (QP) for every 16x16 block that four
encoder pipelines code, and holds each of 64 streams to its bitrate and buffer.
A pipeline sends a request per block with the block's statistics and gets the
QP back. Its entropy coder later returns the bits the block really cost, and at
each frame end the block refits the stream's rate model and prepares the
targets of a later frame. Firmware configures streams over APB.

This document is what the ports and registers show. A testbench and a
reference model can be written from it alone. The algorithm follows the paper
"Efficient Bit Allocation and Rate Control Algorithms for Hierarchical Video
Coding" (Seo, Kang, Han and Nguyen, IEEE Transactions on Circuits and Systems
for Video Technology, 2010), Sections III to V, in the fixed-point form given
below.

Clock and reset
---------------

There is one clock, ``clk``, specified at 384 MHz, and one asynchronous
active-low reset, ``rst_n``. The reset is released inside the block through a
two-flop synchronizer, so the block leaves reset on the second rising edge of
``clk`` after ``rst_n`` rises.

While the block is in reset:

* every ready and valid output is low, ``apb_pready`` is low and
  ``mrc_host_irq`` is low;
* no port accepts a transfer.

Reset clears all control state and all registers to their reset values, and
every stream is DISABLED. RAM contents are not cleared, and nothing the block
returns depends on them: a stream's context is written when the stream starts.

We count cycles with the free-running ``TIMESTAMP`` register. It reads 0 in
the first cycle after reset release and increments every cycle. "Cycle t"
below is the cycle in which ``TIMESTAMP`` equals t, and a transfer is accepted
in cycle t when its handshake completes at the rising edge that ends cycle t.
The first cycle after release accepts transfers normally.

An APB access whose setup cycle fell in reset, or whose access phase is in
progress when the reset begins and is held through it, completes as one whose
access phase begins in cycle 0. A read returns the state after reset, and a
write takes effect at its completion.

Ports
-----

Port widths are those of the shipped build. Payloads are packed structs of
``mrc_pkg`` and are listed here from the most significant field down.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``apb_paddr``
     - in
     - 16
     - byte address, bits 1:0 ignored
   * - ``apb_pwdata``
     - in
     - 32
     - write data
   * - ``apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_prdata``
     - out
     - 32
     - read data
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1 each
     - APB4 completion and error
   * - ``pipe_mrc_req_valid``, ``mrc_pipe_req_ready``
     - in, out
     - 4
     - request handshake, one bit per port
   * - ``pipe_mrc_req``
     - in
     - 4 x 88
     - ``mrc_req_t`` per port
   * - ``mrc_pipe_rsp_valid``, ``pipe_mrc_rsp_ready``
     - out, in
     - 4
     - response handshake
   * - ``mrc_pipe_rsp``
     - out
     - 4 x 61
     - ``mrc_rsp_t`` per port
   * - ``ec_mrc_fb_valid``, ``mrc_ec_fb_ready``
     - in, out
     - 4
     - feedback handshake
   * - ``ec_mrc_fb``
     - in
     - 4 x 72
     - ``mrc_fb_t`` per port
   * - ``pipe_mrc_fe_valid``, ``mrc_pipe_fe_ready``
     - in, out
     - 1
     - frame-end handshake
   * - ``pipe_mrc_fe_mask``
     - in
     - 64
     - bit s ends the current frame of stream s
   * - ``mrc_host_irq``
     - out
     - 1
     - level interrupt

Every handshake is valid-ready: a transfer happens in a cycle where both are
high, valid must stay high and the payload stable until it does, and ready may
depend on nothing but the block's state. ``mrc_ec_fb_ready`` and
``mrc_pipe_fe_ready`` are high in every cycle outside reset.
``mrc_pipe_req_ready`` is low only while the port's request FIFO (8 entries)
is full. ``mrc_host_irq`` and every output are driven from flops. The ready
outputs are also gated by the synchronized reset, the last flop of the
synchronizer, so that they are low in reset and high in the first cycle after
release. No input reaches an output without a flop between them.

Payloads
~~~~~~~~

.. list-table:: ``mrc_req_t`` (88 bits)
   :header-rows: 1

   * - field
     - bits
     - format
   * - ``stream``
     - 6
     - stream index
   * - ``frame``
     - 16
     - frame index in coding order since the stream started, modulo 65,536
   * - ``block``
     - 18
     - block index v within the frame, 0 to N - 1
   * - ``mad``
     - 16
     - mean absolute difference of the block's residual, u12.4
   * - ``vod``
     - 24
     - variance of difference of the block's 4x4 residuals, u20.4
   * - ``p0``
     - 8
     - fraction of zero coefficients, u0.8

.. list-table:: ``mrc_rsp_t`` (61 bits)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``qp``
     - 6
     - the block's QP
   * - ``status``
     - 3
     - response status, see below
   * - ``tag``
     - 12
     - ledger tag, {reuse count (3), entry index (9)}
   * - ``stream``, ``frame``, ``block``
     - 6, 16, 18
     - echo of the request

.. list-table:: ``mrc_fb_t`` (72 bits)
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``tag``
     - 12
     - the tag of the block's response
   * - ``stream``, ``frame``, ``block``
     - 6, 16, 18
     - the block's request fields
   * - ``bits``
     - 20
     - bits the block really cost

The tag is an opaque handle. It names one ledger entry of the port that gave
the response, and it is unique among that port's outstanding entries. Its
value is not specified, and a testbench must take it from the response.

Response status
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 0
     - OK
     - served
   * - 1
     - CLAMPED
     - served, with MAD, VOD or P0 clamped to its maximum, or a block index at
       or above N taken as N - 1
   * - 2
     - INACTIVE
     - gated, the stream is not ACTIVE
   * - 3
     - PORT
     - gated, the request came on a port the stream is not bound to
   * - 4
     - FRAME
     - gated, the frame index is not the stream's current frame
   * - 5
     - NO_RECORD
     - gated, the frame's record was not prepared in time
   * - 6
     - STREAM
     - gated, the stream index is beyond the build's stream count

The first code that applies, in the order 6, 2, 3, 4, 5, is returned. A gated
request is answered with QP = ``FALLBACK_QP``, takes a ledger entry that is
stale from the start, and changes no state of any stream except the error bit
of the status it returns.

Streams
-------

A stream is DISABLED, STARTING, ACTIVE or FLUSHING. Its shadow configuration is
written over APB, and it is started by setting ``CTRL.enable``.

* An APB write accepted in cycle t takes effect from cycle t + 1.
* Setting ``enable`` on a DISABLED stream makes it STARTING. The block then
  writes every piece of the stream's context from the shadow configuration and
  the default registers, and prepares the records of frames 0 and 1.
* A stream that entered STARTING in cycle s becomes ACTIVE in cycle
  s + ``GUARD_CYCLES``. Its current frame index is then 0. (Should its start
  work not be finished by then, it becomes ACTIVE when it is, which happens
  only if ``GUARD_CYCLES`` is set below the refit bound.)
* Writing ``flush``, or clearing ``enable``, on a STARTING or ACTIVE stream
  makes it FLUSHING and advances its generation. A stream that entered
  FLUSHING in cycle s becomes DISABLED in cycle s + ``GUARD_CYCLES`` once none
  of its requests accepted before the flush is still being served and none of
  its jobs is pending. If ``enable`` is set at that point, the stream becomes
  STARTING in the same cycle.

Requests accepted in the cycle a state change takes effect see the new state.
Because every transition is timed from the stream's own APB writes, no other
stream's traffic can move it.

Coding structure
~~~~~~~~~~~~~~~~

An HGOP has G = 2^``gop_log2`` frames (G is 1, 2, 4, 8 or 16), and an intra
period has ``hgops`` HGOPs. Frame f of a stream (counted in coding order from
its start) sits at position p = f mod G of its HGOP, or as Budget
allocation defines after a structure change. Position 0 is level 0 (an
I frame at the start of an intra period, a P frame otherwise), and the other
positions follow the dyadic coding order:

.. list-table::
   :header-rows: 1

   * - G
     - levels of positions 0, 1, 2, ...
   * - 1
     - 0
   * - 2
     - 0, 1
   * - 4
     - 0, 1, 2, 2
   * - 8
     - 0, 1, 2, 3, 3, 2, 3, 3
   * - 16
     - 0, 1, 2, 3, 4, 4, 3, 4, 4, 2, 3, 4, 4, 3, 4, 4

Ordering rules
--------------

These rules decide every value the block returns, and the reference model
follows them exactly.

1. Transfers accepted in the same cycle take effect in this order: frame end,
   then requests, then feedback, then APB writes.
2. A request accepted in cycle t sees exactly the feedback of its stream
   accepted in cycles before t, and exactly the frame ends accepted in cycles
   up to and including t.
3. A stream's requests are served one at a time in acceptance order. A request
   sees the allocations of every earlier request of its stream.
4. Only a stream's own transfers and APB writes, and the cycles in which they
   were accepted, decide its QPs, status codes, error bits and context.
   Arbitration and queueing decide only when a response leaves.
5. Responses on a port leave in the order its requests were accepted. Every
   accepted request, gated or not, gets exactly one response.
6. A pipeline sends the frame end of frame f only after it has received every
   response of frame f, and sends no request of frame f + 1 before that frame
   end. A request that breaks this is gated with status FRAME.

Frame end
~~~~~~~~~

A frame-end transfer carries a 64-bit mask. For each stream s in the mask, the
frame end is taken if, in its cycle t, the stream is ACTIVE, and either it has
taken no frame end since it became ACTIVE or its last one, taken in cycle
t\ :sub:`0` with a spacing of g\ :sub:`0` (see below), has t >= t\ :sub:`0` +
g\ :sub:`0`, and its previous job finished before cycle t. A taken frame end
of frame f:

* makes f + 1 the stream's current frame;
* closes frame f in the ledger (the frame goes on collecting feedback);
* drains ``bits_per_frame`` from the stream's buffer;
* queues job f, which records frame f's statistics and prepares the record of
  frame f + 2. The job belongs to the generation in effect in cycle t, so a
  flush that takes effect later drops it like any queued job.

A frame end that is not taken is ignored and sets the stream's
``FE_IGNORED`` error bit. Jobs run in the order their frame ends were taken,
and the jobs of one frame-end transfer in ascending stream order. Every job
finishes within 30,000 cycles of its frame end at the specified load, so with
``GUARD_CYCLES`` at its reset value of 30,000 the record of frame f + 2 is
always ready when frame f + 2 begins. A request whose frame has no record is
gated with status NO_RECORD, which can only happen when ``GUARD_CYCLES`` is
set below the time the jobs really take.

The guard also keeps each stream to at most two open frames in the ledger and
one pending job, so no other stream's jobs can change when a stream's job
runs.

Each wait of ``GUARD_CYCLES`` (a start, a flush, and the spacing g\ :sub:`0`
that a taken frame end begins) takes the value in force in the cycle it
begins: the cycle the stream enters STARTING or FLUSHING, or the cycle the
frame end is taken. A later write to ``GUARD_CYCLES`` changes only the waits
that begin after it takes effect. A value of 0 acts as 1. With
``GUARD_CYCLES`` below 30,000 (the refit bound), the cycles in which STARTING
and FLUSHING end, and whether a frame end is taken, can depend on other
streams' jobs and are not specified.

Feedback
~~~~~~~~

Each response's ledger entry waits for exactly one feedback carrying its tag,
on the port that gave the response. An entry is taken when its request is
issued and is live from then until it retires or dies. It is matchable from
the cycle after the block produces its response, which is the earliest cycle
in which that response can be valid on the port. An entry is stale when its
request was gated, when its stream has been flushed since the request was
accepted, or when its frame has timed out. A feedback transfer is matched as
follows:

* if the tag names a live, matchable entry of this port with the same reuse
  count, and the feedback's stream, frame and block equal the entry's, the
  entry retires, and its bits count unless the entry is stale;
* anything else is unknown feedback. It is dropped, sets the ``UNKNOWN_FB``
  error bit of the stream the feedback names (if that stream exists), and
  leaves every entry as it was.

When bits count for frame f of stream s, they are added to frame f's committed
bits and to the stream's buffer fullness, and the block's allocation is
removed from the stream's in-flight allocations. Feedback of frame f can
arrive after frame f's end, and it still counts for frame f.

A frame whose blocks have not all been fed back ``FB_TIMEOUT`` cycles after
its frame end times out in that cycle: feedback accepted in cycle
t\ :sub:`end` + ``FB_TIMEOUT`` or later no longer counts, the remaining
entries are stale, their allocations leave the in-flight total, the frame's
bits are taken as its committed bits plus the allocations of the blocks still
outstanding, and the stream's ``FB_TIMEOUT`` error bit is set. For what
requests see (rule 2), the timeout acts like a feedback accepted in its cycle.
The timeout cycle is the frame end's cycle plus the ``FB_TIMEOUT`` in force in
that cycle, and a value of 0 times the frame out in its frame end's own cycle.

Entry age
~~~~~~~~~

Entries age by the requests of their port, because the entropy coder's lag
is bounded in blocks. Each port numbers the requests it accepts from 0 after
reset, gated ones included, and request n belongs to age group
floor(n / 32). The entry of request n dies in the cycle its port accepts the
first request of group floor(n / 32) + 10, unless it has retired before,
whatever its status. Its life (``ENTRY_AGE``) is therefore 289 to 320
requests of its port, above the 256 blocks of the specified feedback lag.
Feedback accepted in the cycle of the death or later is unknown feedback,
charged to the stream it names. Dying changes no counter of the stream: the
block stays outstanding in its frame, and the frame completes through its
timeout.

A port therefore holds at most 320 live entries besides those of the few
requests in ``mrc_blk``, so no request ever waits for a free entry, at any
load and even when a stream loses every feedback. A lost feedback holds its
entry until its port has accepted up to 320 more requests, so on an idle port
it holds it until the port is used again, which costs no other stream
anything.

Feedback later than its entry's life is outside the protocol. It is unknown
feedback, with one exception that no finite tag can rule out: the tag's reuse
count advances each time an entry index is taken, so such feedback can match
the index's owner eight (or a multiple of eight) takes later if that owner
also has the same stream, frame and block. It is then taken as that block's
feedback.

Flush
~~~~~

From the cycle a flush takes effect, every entry of the stream is stale, on
every port: those already taken, and those of its requests accepted before
the flush that are issued later. Staleness is a flag of the entry, never a
comparison of generations, so feedback of a flushed generation can never be
counted for a later one, however often the stream is flushed. A flush also
ends the timers of the stream's frames: a frame whose timeout cycle is the
cycle the flush takes effect or later never times out and sets no error.

A flush drops the stream's queued jobs. A job of an older generation is
dropped when it reaches the head of the job queue, or at once if it is
already waiting for its frame, and it changes no state. A flushed stream
whose feedback was lost therefore does not hold up the job queue.

A start clears the stream's frame slots, committed bits, outstanding counts
and in-flight allocations, and sets its buffer to ``BUF_INIT``, so nothing of
an older generation reaches a request of the new one. From the flush until
the restart's start work is done, the stream's context (the debug window) and
its ``JOB_FRAME`` and ``JOB_TIME`` registers are not specified. After the
start work, ``JOB_FRAME`` and ``JOB_TIME`` show the last job that finished in
the older generation until a job of the new one finishes.

Timeout and guard
~~~~~~~~~~~~~~~~~

Jobs run in frame-end order, so a frame that waits for its timeout delays the
jobs queued behind it. A job is ready in the cycle from which it can run,
which is the later of its frame end and the cycle its frame is closed by its
last feedback or its timeout. It finishes when its ``JOB_TIME`` is written.
Its job time runs from the later of its ready cycle and the previous job's
finish to its own finish. The start work of a stream is a job of the queue,
ready when the start is taken, but it writes no ``JOB_TIME``. A frame job
that runs behind one is therefore seen to finish within two job times of the
frame job before the start work.

* A job that is ready no later than the previous job has a job time of at
  most 262 cycles. While every level's history holds 16 entries, such jobs
  of one frame end take 200 cycles or less on average, whatever records
  they prepare. Every job of a frame end whose frames are closed by then is
  such a job, except the first.
* Every job finishes within 480 cycles of its ready cycle or within 262
  cycles of the previous job's finish, whichever is later. This bounds the
  first job of a run (a job that is ready after the previous job has
  finished) and a job whose frame is closed while the previous job runs,
  which still has all of its own work ahead of it.

Every job of a frame end is ready within ``FB_TIMEOUT`` of it, so the k-th of
them finishes within ``FB_TIMEOUT`` + 480 + (k - 1) * 262 cycles of the frame
end. Every job still finishes before its stream's next frame end when
``FB_TIMEOUT`` + 480 + 63 * 262 (``FB_TIMEOUT`` + 16,986) is at most
``GUARD_CYCLES``. The reset values, 13,000 and 30,000, meet it, and 13,000
lies above the specified feedback lag of 12,288 cycles. A setting that breaks
the rule can let one stream's lost feedback delay another stream's job past
its next frame end, which is then ignored, and can hold a flushed stream in
FLUSHING past s + ``GUARD_CYCLES`` until its dropped jobs reach the head of
the queue.

Buffer
~~~~~~

Each stream has a leaky bucket. It starts at ``BUF_INIT`` when the stream
starts. Counting feedback adds its bits. A taken frame end subtracts
``BITS_PER_FRAME`` first; a result below zero is clamped to zero and sets
``BUF_UNDERFLOW``. After feedback is added, a fullness above ``BUF_SIZE`` sets
``BUF_OVERFLOW`` (the fullness is not clamped to ``BUF_SIZE``). In one cycle
the frame end is applied before the feedback. ``FULLNESS`` and the
``LEDGER_*`` registers are not specified while the stream is STARTING.

The fullness, ``BUF_INIT``, ``BUF_HIGH`` and ``BUF_LOW`` are signed 32-bit
values, and ``BUF_SIZE`` and ``BITS_PER_FRAME`` are unsigned, so a negative
fullness is never above ``BUF_SIZE``. The drain is formed exactly and then
clamped to zero. ``BUF_OVERFLOW`` compares the exact sum of the fullness and
the feedback's bits with ``BUF_SIZE``, and the fullness then saturates at
2^31 - 1. A negative ``BUF_INIT`` is kept as it is, so the first taken frame
end clamps the fullness to zero and sets ``BUF_UNDERFLOW``. The in-flight
allocations I are unsigned and below 2^32, and the predicted fullness of the
block QP (``PF = F + I``) is a 34-bit signed value, so it never overflows.

Block QP
--------

This section defines the QP of a served request bit for bit. All values are
integers; ``>>`` is an arithmetic shift to the right (floor), ``msb(x)`` is
the index of the highest set bit of x > 0, and ``clamp(x, lo, hi)`` is
``min(max(x, lo), hi)``.

Inputs
~~~~~~

From the request: ``mad``, ``vod``, ``p0``, ``v`` (block).

From the record of the request's frame (prepared by the job of frame f - 2, or
by the start work for frames 0 and 1): T (``target``, signed), N
(``blocks``), ``frame_qp``, ``qp_min``, ``qp_max``, the level's model
parameters ``sigma`` (u4.12), ``xi2`` (s19.4, bits per block) and
``log2_xi1`` (s7.12), ``cprev`` and ``cprev_valid`` (the level's previous
average complexity), ``buf_high``, ``buf_low`` and ``buf_step``.

From the frame's running sums over the stream's earlier served blocks of the
same frame: A (allocations) and SumC (complexity). Both are 0 for the first
served block of a frame.

From the ledger, sampled as rule 2 says: D, the committed bits minus the
allocations of the frame's blocks whose bits counted; F, the buffer fullness;
and I, the stream's in-flight allocations (the allocations of its served
blocks whose bits have not counted, excluding timed-out frames), with rule 3
applied.

From the registers: ``MAD_MAX``, ``VOD_MAX``, ``P0_MAX``, ``BLOCK_CAP`` (k).
These and ``FALLBACK_QP`` are read when the request is served, so firmware
writes them only while no request is outstanding.

Steps
~~~~~

1. Clamp. ``mad = min(mad, MAD_MAX)``, likewise ``vod`` and ``p0``; a
   block index at or above N is taken as N - 1. Any of these sets status
   CLAMPED and the ``STAT_CLAMPED`` error bit.
2. Square roots. ``sm = isqrt(mad << 8)``, ``sv = isqrt(vod << 8)``, where
   ``isqrt`` is the floor of the square root. Both are u10.6. The fit rounds
   the same roots instead (Model fit, Rounding).
3. Complexity and model numerator.
   ``C = ((sv + sm) * INV1P0[p0]) >> 15`` (u12.6) and
   ``NM = ((sigma * sv) >> 12) + sm`` (u15.6).
4. Remaining bits. ``R = T - A - D`` and ``Rem = N - v``.
5. Share operands.

   * v = 0 and ``cprev_valid``: ``num = C``, ``den = C + cprev * (N - 1)``;
   * v = 0 otherwise: ``num = 1``, ``den = N``;
   * v > 0: ``num = C * v``, ``den = C * v + SumC * (N - v - 1)``;
   * if then ``den = 0``: ``num = 1``, ``den = Rem``.

6. Ratio. For 0 < num <= den, ``ratio(num, den)`` is a mantissa and a shift:
   ``mn = norm16(num)``, ``md = norm16(den)``,
   ``q = floor(mn * 4096 / md)`` (13 bits, 2048 <= q < 8192) and
   ``s = 12 + msb(den) - msb(num)``, so the ratio is ``q / 2^s``. Here ``norm16(x)`` shifts x so that its
   highest set bit lands on bit 15, dropping the bits shifted out:
   ``x << (15 - msb(x))`` if ``msb(x) <= 15``, else ``x >> (msb(x) - 15)``.
7. Block target. If R <= 0, B = 0. Otherwise
   ``Bs = (R * q) >> s`` for the share, and, if k < Rem,
   ``Bc = (R * qk) >> sk`` with ``(qk, sk) = ratio(k, Rem)``, else
   ``Bc = R``. ``B = min(Bs, Bc, 2^20 - 1)``. A zero numerator (C = 0
   with a nonzero divisor, or k = 0) makes its ratio zero, so Bs or Bc is 0.
8. Model inversion.

   * If NM = 0, ``raw = qp_min``.
   * Else if ``(B << 4) <= xi2``, ``raw = qp_max``.
   * Else, with ``X = (B << 4) - xi2``:
     ``lq = LOG2(NM) - 6*4096 - 2 * (LOG2(X) - 4*4096 - log2_xi1)`` (log2 Q
     in s.12), ``q12 = 6 * lq + 4 * 4096`` and
     ``raw = clamp((q12 + 2048) >> 12, 0, 63)``.

9. Clamps, in this order.

   * Frame: ``qp = clamp(raw, frame_qp - 2, frame_qp + 2)``.
   * Buffer: with predicted fullness ``PF = F + I``, if ``PF > buf_high`` then
     ``qp = max(qp, frame_qp + buf_step)``, else if ``PF < buf_low`` then
     ``qp = min(qp, frame_qp - buf_step)``.
   * Limits: ``qp = clamp(qp, qp_min, qp_max)``.

10. Update. B is the block's allocation. It is added to A and to I, C to
    SumC, and ``mad``, ``vod``, ``p0`` and ``qp`` (clamped values) to the
    frame's sums, whose count grows by one.

Tables
~~~~~~

The tables are constants. The generator script in ``rtl/`` writes them, and a
reference model computes them from these formulas.

* ``INV1P0[p] = floor((2^23 + (256 + p) / 2) / (256 + p))`` with integer
  division, for p = 0 to 255 (u1.15, 32768 down to 16416).
* ``LOG2(x)`` for x > 0: with ``e = msb(x)`` and m the 8 bits below the
  highest set bit (``(x << (8 - e)) & 255`` if e < 8, else
  ``(x >> (e - 8)) & 255``), ``LOG2(x) = 4096 * e + LOG2_TAB[m]`` where
  ``LOG2_TAB[m] = round(4096 * log2(1 + m / 256))`` (0 to 4084).
* ``EXP2_TAB[m] = round(32768 * 2^(m / 256))`` for m = 0 to 255 (u2.15),
  used by the fit to turn a mean QP into a quantization step.

Rounding is to nearest with ties away from zero wherever a formula says
``round``; no table entry is a tie.

Frame records
-------------

The job of frame f prepares the record of frame f + 2, and the start work
prepares frames 0 and 1. Let l be the level of the record's frame.

* ``target`` T and ``frame_qp`` come from the budget allocation below.
* The model parameters are the level's current ones: the defaults
  ``DEF_SIGMA``, ``DEF_XI2`` and ``DEF_LOG2_XI1`` of the level, written when
  the stream starts, until the level's first completed fit (see Model fit).
  The record's ``log2_xi1`` is the level's value plus the stream's offset
  ``xoff``, clamped (``lx`` of Budget allocation), and ``sigma`` and ``xi2``
  are the level's own.
* ``cprev`` is the average complexity ``floor(SumC / count)`` of the last
  frame of level l whose job has run and which had at least one served block,
  and ``cprev_valid`` says whether there is one. The job of frame f updates
  its own level's value before it prepares record f + 2.
* N, the QP limits and the buffer marks come from the configuration in force
  for the record's frame (see Commit).

Each job also writes a history entry for its frame's level when the frame had
at least one served block: bits per block ``floor(16 * bits / count)``
(u20.4), mean QP ``floor(16 * SumQP / count)`` (u6.4), and the mean MAD and
VOD ``floor(Sum / count)``. Here ``bits`` is the frame's exact total or, after
a timeout, the estimate. The history is kept as a ring of 16 per level and is
read through the context debug window.

Model fit
---------

The job of frame f refits the rate model of the frame's level l after it has
written the frame's history entry. The model is the one that step 8 of Block
QP inverts, ``S = xi1 * sqrt((sigma * sqrt(VOD) + sqrt(MAD)) / Q) + xi2`` with
S in bits per block, and the fit takes the three steps of Section V of the
paper (equations 48, 49 and 52). All values are integers, and ``>>``,
``msb``, ``norm16``, ``ratio``, ``LOG2`` and ``EXP2_TAB`` are those of Block
QP. Sums are exact, so their order does not matter, and nothing is rounded
except where a formula shows it. A job whose frame had no served block writes
no history entry and leaves the level word as it was.

These helpers are used beyond Block QP:

* ``ratio(num, den)`` is step 6 of Block QP applied to any num, den > 0, so
  s may be negative. Its value is ``q * 2^-s``.
* ``scale(x, k)`` is ``x << k`` for k >= 0 and ``x >> -k`` otherwise. Where a
  scaled value is bounded by ``min``, the bound applies to the exact value, so
  a left shift never wraps.
* ``rsqrt(x) = (isqrt(x << 2) + 1) >> 1`` is the square root of x rounded to
  nearest.
* ``rratio(num, den)`` is ``ratio(num, den)`` with its quotient rounded to
  nearest, ``q = min(floor((mn * 8192 + md) / (2 * md)), 8191)``, and the same
  s. The cap only takes a quotient of 8192 back to 8191.
* ``rscale(x, k)`` is ``scale(x, k)`` for k >= 0 and
  ``(x + 2^(-k - 1)) >> -k`` otherwise, a right shift rounded to nearest.

Ties round up in ``rratio`` and ``rscale`` (the root of an integer is never a
tie). The mean x of the linear step rounds its ties to even instead, because they are common there (one value of SS - P in n when n
is even), and rounding them up would raise xi2 on average.

Entries
~~~~~~~

The fit reads the n = min(``hist_count`` + 1, 16) newest entries of the
level's ring, counting the entry just written, and numbers them i = 0 to
n - 1 from the oldest. From each entry's ``bits_avg`` (S, u20.4), ``qp_avg``
(qp), ``mad_avg`` and ``vod_avg`` it forms these terms:

* ``sv = rsqrt(vod_avg << 8)`` (u11.6) and ``sm = rsqrt(mad_avg << 8)``
  (u10.6), the roots of Block QP rounded. A ``vod_avg`` of 16,776,961 or
  more gives sv = 65536, one above the u10.6 range of Block QP, and sm is at
  most 4096;
* ``t = 64 - qp``, ``e = floor(t / 96)`` (-10 to 0), ``r = t - 96 * e``,
  ``m = floor(8 * r / 3)`` and ``E = EXP2_TAB[m]``, so that ``E * 2^(e - 15)``
  is 1/Q = 2^((4 - QP) / 6);
* ``A = (sv * E) >> (5 - e)`` and ``B = (sm * E) >> (5 - e)``, which are
  sqrt(VOD)/Q and sqrt(MAD)/Q in u.16.

For a sigma g (u4.12) the entry's regressor is

* ``W = ((g * A) >> 12) + B``, the model numerator over Q in u.16, and
* ``Z = rsqrt(W << 8)``, its square root in u.12.

Linear step
~~~~~~~~~~~

A linear step fits xi1 and xi2 to the Z of a given sigma (equations 48 and
49). It uses the sums over the n entries ``SZ = sum(Z)``, ``SS = sum(S)``,
``SZZ = sum(Z * Z)`` and ``SZS = sum(Z * S)``, the held value h (the
``xi2`` stored for the level before this job, in both linear steps of a fit),
and the fields ``fit_spread`` (k) and ``xi2_share`` (m) of ``LOOP_CTRL``.

1. ``DET = n * SZZ - SZ * SZ`` and ``NUM = n * SZS - SZ * SS``.
2. The step is singular if ``DET <= (n * SZZ) >> 10``. Identical Q values
   and statistics give DET = 0, and so does a set of entries whose Z are all
   0.
3. The bound on xi2 is ``XMAX = min((floor(SS / n) * m) >> 4, 2^23 - 1)``,
   so xi2 always fits s19.4.
4. The step is near-singular if ``DET <= (SZ * SZ) >> k``. Because
   ``DET / SZ^2`` is the variance of Z over the square of its mean, this is
   a relative spread of Z of at most 2^(-k/2). Such a step takes
   ``xi2 = clamp(h, 0, XMAX)`` and fits xi1 alone (step 7).
5. Otherwise the step is non-physical if ``NUM <= 0``, which is xi1 at or
   below zero. If not, ``(qx, sx) = rratio(NUM, DET)``,
   ``P = min(rscale(qx * SZ, -sx), 2^44)``, x = (SS - P) / n rounded to
   nearest with ties to even, and ``xi2 = clamp(x, 0, XMAX)``. That is
   ``x = floor((SS - P + floor(n / 2)) / n)``, less 1 where n is even, n
   divides ``SS - P + n / 2`` and that x is odd.
6. If step 5 left x within [0, XMAX], the step ends with xi1 =
   ``qx * 2^(8 - sx)`` bits per block per unit of sqrt(NM/Q), and its
   reciprocal is ``(rq, rs) = rratio(DET, NUM)``. Otherwise it goes on to
   step 7 with the bounded xi2.
7. xi1 alone. With ``X = SS - n * xi2``, the step is non-physical if
   X <= 0. Otherwise ``(qx, sx) = rratio(X, SZ)``, so that the model passes
   through the mean of the entries, and the reciprocal of xi1 is
   ``(rq, rs) = rratio(SZ, X)``. xi1 is ``qx * 2^(8 - sx)`` as in step 6,
   because X / SZ and NUM / DET carry the same scale.

The results of a step that is neither singular nor non-physical are xi2
(s19.4), ``(qx, sx)`` and ``(rq, rs)``. SZ > 0 in step 7, because SZ = 0
gives DET = 0.

We hold xi2 when Z hardly varies over the history because the split between
xi1 and xi2 is then decided by the noise of the frames' bits and by the drift
of the content, not by the model. A fit that moved both along that valley
gave models with xi1 near a tenth and xi2 near half of the bits, which
predicted the level's next frame poorly once its QP moved. The bounds keep
xi2 a minor part of the bits, as the model's intercept for the bits that do
not depend on Q (headers and side information), and never negative. The
cap of 2^23 - 1 binds only for a large ``xi2_share`` with a mean above
2^27 / m bits per block.

The reset ``fit_spread`` of 8 makes a step near-singular at a relative
spread of Z of at most 2^-4 (6.25%). Z goes as Q^(-1/2), so that is about
2 QP between two clusters of entries, and a history with an ordinary spread
of QP takes the paper's three steps. A k of 4 held xi2 and sigma in most
steady histories, which reduced the fit to a fit of xi1 alone.

Steps
~~~~~

Let g0 be the level's stored ``sigma``.

1. If n < 2, the fit is singular.
2. Run a linear step with the Z of g0.
3. Sigma step (equation 52). If step 2 was near-singular, the sigma step is
   skipped and g1 starts as g0. Otherwise, with ``(rq, rs)`` and xi2 of step 2,
   form for each entry ``d = S - xi2``,
   ``U = sgn(d) * min(rscale(|d| * rq, -rs), 2^20 - 1)`` (u.12 with sign,
   (S - xi2)/xi1) and ``T = (U * U + 128) >> 8`` (u.16). Then
   ``SN = sum((T - B) * A)`` and ``SD = sum(A * A)``.

   * If SD = 0, g1 starts as g0.
   * Else if SN <= 0, the fit is non-physical.
   * Else, with ``(qs, ss) = rratio(SN, SD)``,
     ``g1 = min(rscale(qs, 12 - ss), 65535)``. If g1 = 0, the fit is
     non-physical.

   Step 3 ends, in every case, with ``g1 = clamp(g1, 1024, 16384)``, which
   is sigma from 0.25 to 4.0.
4. Run a linear step with the Z of g1.

If any step is singular or non-physical, the level keeps ``sigma``, ``xi2``
and ``log2_xi1`` as they were and ``fits`` does not change. Otherwise the
results of step 4 are stored:

* ``sigma = g1``;
* ``xi2``;
* ``log2_xi1 = clamp(LOG2(qx) - 4096 * sx + 8 * 4096, -2^19, 2^19 - 1)``
  (s7.12);
* ``fits = min(fits + 1, 31)``.

Sigma weighs sqrt(VOD) against sqrt(MAD), so it only moves the model where
the two differ from frame to frame, and a noisy history lets sigma and xi1
trade along a valley of equal fit. The range 0.25 to 4.0 stops that walk
before one of the two statistics drops out of the model. A near-singular
history cannot tell sigma either, so the sigma step is skipped, but the clamp
still applies, so a default outside the range (``DEF_SIGMA`` is u4.12) is
brought into it by the first fit that gets past step 2, and step 4
then runs with the clamped sigma.

Rounding
~~~~~~~~

The fit rounds the square roots, the ratios, the mean x and the right shifts
of P, U, T and g1 to nearest because their floors bias sigma one way. With
floors, a noise-free history fitted from the parameters that generated it
lost a few units of sigma's last place in every fit. The floors of Z, of U,
of the mantissas of xi1, its reciprocal and sigma, and of g1 each lowered
sigma, the floor of x raised it by less than they lowered it together, and
the floors of sv and sm lowered it a little more. A fit takes back only a
small part of an error in sigma, so successive fits added the bias up. W, A
and B keep their floors, because their errors are small against those of Z
and U.

Rounding leaves errors of either sign, and a fit can still move sigma by a
few units of its last place. Successive fits carry such an error only until
the rounding of g1 holds sigma still, so on the histories below the model
stays near the truth instead of drifting.

With g1 rounded, a g1 of 0 and so a non-physical sigma step needs SN/SD below
2^-13, where the floor needed SN/SD below 2^-12. A fit with SN/SD between the
two is now stored, with sigma clamped to 0.25, where the floor kept the
level's model.

Two floors that meet the fit's results are kept:

* Block QP step 2 and step 4 of Preparing record take the floors of the
  square roots of MAD and VOD, while the fit was given their rounded roots.
  Each root can lie one unit of 1/64 below the rounded one, so NM can lie
  below the numerator that the fitted model asks for, and the raw QP with
  it. At sigma 1.0 and ``mad`` = ``vod`` = 2, which is 1/8 (sm = sv = 22
  against 23), NM is 44 where the fit's basis gives 46, which lowers the raw
  QP by 6 * log2(46/44) = 0.39. With sm and sv of 450 or more (MAD and VOD
  of about 49) the gap is at most 0.02 QP. The same floors raise J in step 4
  of Preparing record by at most half the log2 of that ratio.
* LOG2 reads the 8 bits below the leading one of the rounded mantissa qx and
  drops the rest, so the stored ``log2_xi1`` lies less than 23 units of its
  s7.12 code (0.39% of xi1) below the log2 of the rounded xi1. This moves
  the raw QP of step 8 of Block QP by less than 0.07. The fit never reads
  ``log2_xi1`` back, so this does not build up over successive fits.

The fit is held to limits on one named set of histories, those of the
``steady`` test of the fit testbench (Unit testbenches, Steady fits), which
runs with seeds 1, 2 and 3 and draws 20 histories of 16 entries for each:

* The generating sigma, xi1 and xi2 of a history are drawn uniformly from
  0.85 to 1.15, 100 to 160 and 3 to 9 bits per block.
* Each entry draws a mean QP from 20 to 45, a mean MAD from 2 to 12 and a
  mean VOD of MAD^2 times 1.0 to 1.6, uniformly, and stores the floor of
  each in 1/16 (``qp_avg``, ``mad_avg``, ``vod_avg``).
* S is the model's bits for the stored codes without noise, with
  Q = 2^((``qp_avg`` / 16 - 4) / 6) and not the 1/Q of EXP2_TAB, and
  ``bits_avg`` is the floor of 16 * S. These histories have a mean S of
  about 50 to 160 bits per block.
* ``fit_spread`` is 8 and ``xi2_share`` is 4.
* A history is drawn again unless a real-valued fit of its stored entries,
  with the same Q and the rules of steps 1 to 4, lowers a sigma 0.05 above
  the truth by more than it lowers a sigma 0.05 below the truth.

Each history is fitted 200 times in succession, the first fit from the
generating parameters in their codes and each later one from the model that
the previous fit stored. Every fit must be stored, and after every fit sigma
must lie within 0.04, xi1 within 1.5% and xi2 within 0.25 bits per block of
the generating parameters. The signed mean of the deviation of sigma over the
20 histories after the last fit must lie within 0.004 of zero. The limits of
a single history allow for the walk along the sigma/xi1 valley that errors of
one sign can start before g1 settles. The mean limit is the test for drift,
which moves every history the same way.

Outside this set the fixed point of successive fits can lie further from the
truth, and the limits are not claimed there. The design review (Fit rounding
review) gives two histories of 16 entries at sigma 1.0, xi1 128 and xi2 6,
with S taken from the 1/Q of EXP2_TAB. The reference model, run on
them by hand, gives the review's figures, and neither history is in a test:

* At about 21 bits per block (QP 48 to 50, MAD 1/8 to 1, VOD 1/2 to 8), the
  1/16-bit step of S moves the fixed point itself. The history passes the
  real-valued check above, but the first fit already leaves xi1 3.9% high
  and xi2 0.625 bits per block low. Sigma leaves the 0.04 band at fit 8 and
  settles at 0.877 by fit 50, with xi1 8.6% high. The model's real-valued
  fit, iterated on the same stored history from the truth, ends near 0.85 as
  well.
* At about 258 bits per block (QP 10 to 12), the error of xi2 grows with S.
  The first fit leaves xi2 0.3125 bits per block low, past the limit, while
  sigma and xi1 stay within one unit of their codes. With S taken from the exact Q instead,
  xi2 ends 0.125 high.

MAD and VOD predictors
~~~~~~~~~~~~~~~~~~~~~~

The predictor ``x_next = a1 * x_last + a2`` is fitted separately for
``mad_avg`` and ``vod_avg`` over consecutive pairs of the same n entries,
with x_i the statistic of entry i.

* If n < 3, the prediction is x_(n-1).
* Otherwise, with p = n - 1 pairs (x_i, x_(i+1)) for i = 0 to p - 1, form
  ``SX = sum(x_i)``, ``SY = sum(x_(i+1))``, ``SXX = sum(x_i * x_i)``,
  ``SXY = sum(x_i * x_(i+1))``, ``DP = p * SXX - SX * SX`` and
  ``NP = p * SXY - SX * SY``.
* If ``DP <= (p * SXX) >> 10``, the prediction is x_(n-1).
* Otherwise, with ``G = p * x_(n-1) - SX``, the correction K is 0 if NP or G
  is 0, and else
  ``K = sgn(NP) * sgn(G) * min(scale(qa * |G|, -sa), 2^44)`` with
  ``(qa, sa) = ratio(|NP|, DP)``. The prediction is
  ``floor((SY + K) / p)``, which is a1 * x_(n-1) + a2.

``mad_pred`` and ``vod_pred`` are the predictions clamped to
[0, 2^16 - 1] and [0, 2^24 - 1].

Level word
~~~~~~~~~~

A job with a history entry writes the level word of its frame's level once,
after the fit, with:

* the model and ``fits`` as above;
* ``hist_count`` and ``hist_next`` advanced past the new entry;
* ``cavg`` and ``cavg_valid`` as ``cprev`` is defined under Frame records;
* ``mad_pred`` and ``vod_pred``;
* ``qp_last``, the new entry's ``qp_avg``.

The record of frame f + 2 takes the parameters of its own level as they are
after job f, with ``log2_xi1`` offset as step 8 of Preparing record r gives.
A start writes every level word with the level's defaults and every other
field zero.

Value ranges
~~~~~~~~~~~~

Every field value keeps the terms within these magnitudes, so signed 64-bit
arithmetic holds them all.

.. list-table::
   :header-rows: 1

   * - value
     - below
     - value
     - below
   * - sv
     - 2^17
     - sm
     - 2^13
   * - A
     - 2^27
     - SZZ
     - 2^44
   * - B
     - 2^23
     - DET, SZS
     - 2^48
   * - W
     - 2^31
     - NUM
     - 2^52
   * - Z
     - 2^20
     - T
     - 2^32
   * - SZ
     - 2^24
     - SN (magnitude)
     - 2^63
   * - SS
     - 2^28
     - SD
     - 2^58
   * - U (magnitude)
     - 2^20
     - SXX, SXY of VOD
     - 2^52

The largest terms come from the largest ``vod_avg`` and ``mad_avg`` at a mean
QP of 0, where sv = 65536 and sm = 4096 give A = 106,336,256 and
B = 6,646,016. With g = 65535, W is then at most 1,708,000,151 and Z at most
661,247.

Budget allocation
-----------------

Each stream carries a budget state that is written by its start work and its
jobs only. The start work sets the state up and prepares records 0 and 1, and
the job of frame f first charges frame f and then prepares record f + 2.
Records are therefore prepared in frame order, and the steps below run once
per record in that order. The allocation follows Section IV of the paper
(equations 12, 13, 36 and 39). All values are integers. ``>>``, ``isqrt``,
``clamp``, ``LOG2`` and ``EXP2_TAB`` are those of Block QP, and
``sdiv(a, b) = sgn(a) * floor(|a| / b)`` for b > 0 is the quotient truncated
toward zero.

Positions
~~~~~~~~~

Positions are counted from the anchor frame a, which is frame 0 at the start
and the first frame of a new structure after a commit (see Commit). Frame r
sits at position ``p = (r - a) mod G`` of its HGOP, and its HGOP has index
``h = floor((r - a) / G) mod hgops`` in its intra period. The frame's level l
is that of position p in the table under Coding structure. Record r begins an
HGOP when p = 0, and an intra period when also h = 0. The record's step slot
s is I if it begins an intra period and l otherwise. With
``L = gop_log2``, an HGOP holds ``N_l`` frames of level l: one of level 0,
``2^(l - 1)`` of each level l from 1 to L, and none above L.

State
~~~~~

.. list-table::
   :header-rows: 1

   * - name
     - format
     - meaning
   * - P
     - s46
     - budget left in the intra period, less the targets of prepared records
   * - ``Rem[l]``, l = 0 to 4
     - s46
     - budget left for level l in the current HGOP
   * - ``left[l]``
     - u4
     - frames of level l in the current HGOP whose records are not prepared
   * - ``Javg[l]``
     - s7.8
     - running average of the level's log2 sensitivity
   * - ``seeded[l]``
     - 1 bit
     - ``Javg[l]`` holds a value
   * - ``Tpend[0]``, ``Tpend[1]``
     - u31
     - target of the last prepared record with frame bit 0 equal to 0 and 1
   * - ``hgops_begun``
     - 0 to 3
     - HGOPs begun since the start or the last structure change, saturating
   * - ``xoff``
     - s3.12
     - offset of log2 xi1 that the newest history entry asks for, shared by
       all levels
   * - ``Tmid[l]``
     - u31
     - even share of level l's budget in the current HGOP, the centre of the
       target bound
   * - ``qprev[s]``, s = 0 to 4 and I
     - u6
     - ``frame_qp`` of the last record of slot s whose QP the model gave
   * - ``qvalid[s]``
     - 1 bit
     - ``qprev[s]`` holds a value

The start sets every field to 0 and the anchor to frame 0. The magnitudes stay
below 2^45, so the fields never wrap. A commit leaves ``xoff`` as it is, and
its rate and structure group clears all six ``qvalid[s]``.

Model offset
~~~~~~~~~~~~

A level's fit sees only the frames of its own level, which can lie up to G
frames apart, so its parameters trail a rate model that drifts from frame to
frame. The offset carries the error of the newest frame to the records of
every level.

The job of frame f updates ``xoff`` after the fit and before the charge, and
only when it wrote a history entry. With the level word of the frame's level
as the fit left it (``sigma``, ``xi2`` and ``log2_xi1``) and the new entry's
``bits_avg`` (S) and its terms A and B from Entries:

* ``W = ((sigma * A) >> 12) + B`` and ``Z = rsqrt(W << 8)``, the entry's
  regressor for the stored sigma as in Model fit;
* ``X = S - xi2``;
* if Z > 0 and X > 0,
  ``xoff = clamp(LOG2(X) - LOG2(Z) + 8 * 4096 - log2_xi1, -4 * 4096, 4 * 4096)``,
  which is log2 of the xi1 that makes the level's model meet the new entry,
  less the level's own;
* otherwise ``xoff`` keeps its value.

Charge
~~~~~~

The job of frame f takes S, the frame's bits as its history entry counts them
(the exact total or, after a timeout, the estimate), as a signed 32-bit
value. With ``D = Tpend[f mod 2] - S``:

* ``P = P + D``;
* if record f + 2 is at position p >= 2, frame f lies in the same HGOP and
  ``Rem[k] = Rem[k] + D``, where k is the level of position p - 2.

In every other case frame f belongs to an HGOP whose level budgets are
already replaced, and only P takes the difference.

Preparing record r
~~~~~~~~~~~~~~~~~~

1. Commit. A pending group that falls due at r is applied as Commit
   describes. From here on the configuration, positions and level are those
   in force for r.
2. Intra period (equation 12). If r begins an intra period, with
   ``A = BITS_PER_FRAME * G * hgops``, ``P = clamp(P, -A, A) + A``. The
   clamp limits how much of one period's surplus or deficit reaches the next.
3. HGOP (equations 13 and 36). If r begins an HGOP:

   * ``hgops_begun = min(hgops_begun + 1, 3)`` and
     ``H = sdiv(P, hgops - h)``;
   * the weights are ``w[0]`` = the I weight if h = 0 and the P weight
     otherwise, and ``w[l]`` = B\ :sub:`l` for l = 1 to 4, each taken as
     ``max(w, 1)`` (u4.4 codes);
   * ``W[l] = w[l] * N_l`` for l = 0 to L;
   * with X = H, for l = 0 to L in turn:
     ``F = sdiv(W[l] * X, W[l] + ... + W[L])``, ``Rem[l] = F``,
     ``left[l] = N_l``, ``Tmid[l] = clamp(sdiv(F, N_l), 0, 2^31 - 1)`` and
     ``X = X - F``. Each level thus gets its share of what the lower levels'
     whole budgets leave, and level L gets the rest exactly;
   * ``Rem[l] = 0``, ``left[l] = 0`` and ``Tmid[l] = 0`` for l above L.

4. Sensitivity. From the level word of level l, as it is after the fit of
   the same job:

   * ``sm = isqrt(mad_pred << 8)``, ``sv = isqrt(vod_pred << 8)``, floored
     as in Block QP (Model fit, Rounding), and the predicted numerator
     ``NP = ((sigma * sv) >> 12) + sm`` (u15.6);
   * ``lq = ((qp_last - 64) * 10923) >> 8``, the log2 of the quantization
     step of the level's last frame in s.12, from its mean QP;
   * ``J = clamp((((lq - LOG2(max(NP, 1)) + 6 * 4096) >> 1) - log2_xi1) >> 4,
     -2^15, 2^15 - 1)``, the log2 of sqrt(Q_prev) / (xi1 * sqrt(NP)) in
     s7.8.

   This is the paper's PSNR-per-bit slope up to a factor that is constant
   within a level, so it cancels in the share below.

5. Target (equation 39). With ``R = Rem[l]`` and ``n = max(left[l], 1)``:

   * if R <= 0, ``Tr = 0``;
   * else if ``hgops_begun <= 2`` or ``seeded[l] = 0``, the target is
     uniform, ``Tr = floor(R / n)``;
   * otherwise ``d = clamp(J - Javg[l], -2048, 2047)``,
     ``w = EXP2_TAB[d & 255] << ((d >> 8) + 8)``, which is
     2^23 * J / J_avg, and ``Tr = floor(R * w / (w + (n - 1) * 2^23))``.

   Then, with ``M = Tmid[l]`` and the field ``target_spread`` (b) of
   ``LOOP_CTRL``, ``e = (M * b) >> 4`` and
   ``T = min(clamp(Tr, M - e, M + e), 2^31 - 1)``.

   The bound holds every target of a level within one HGOP between
   M - e and M + e, so the largest is at most (16 + b) / (16 - b) times the
   smallest (3 at b = 8). The frames of one level in one HGOP lie close
   together and are coded alike, so their sensitivities differ little, and
   a larger spread of the shares comes from the error of the level's model
   rather than from the content. Without the bound the last frames of a
   level also took whatever the earlier ones left, down to nothing when
   they overspent. A target that the bound raises above R drives
   ``Rem[l]`` below zero, and the difference reaches the next HGOP through
   P as any other overspend does.

6. Average. If ``seeded[l] = 0``, ``Javg[l] = J`` and ``seeded[l] = 1``.
   Otherwise ``Javg[l] = Javg[l] + ((J - Javg[l]) >> s)`` with s = 0 for
   level 0 and l - 1 above, so the average spans about one HGOP of the
   level's frames.
7. Provisional charge. The next frame is assumed to spend its target:
   ``P = P - T``, ``Rem[l] = Rem[l] - T``, ``left[l] = max(left[l] - 1, 0)``
   and ``Tpend[r mod 2] = T``.
8. Frame QP. With the per-block target ``TB = floor(16 * T / N)`` (s.4),
   the level's ``xi2`` and ``hist_count``, and the offset slope
   ``lx = clamp(log2_xi1 + xoff, -2^19, 2^19 - 1)`` from the level's
   ``log2_xi1``:

   * if ``TB <= xi2``, ``frame_qp = qp_max``, the step limit is skipped
     and the step state is left as it was;
   * else if ``hist_count = 0``, the initial-QP rule below gives q, so only
     a record prepared before any frame of its level has completed takes it
     (the paper's rule for the first frame of a level, widened by the
     two-frame lead);
   * else if NP = 0, ``q = qp_min``;
   * else, with ``X = TB - xi2``,
     ``lq = LOG2(NP) - 6*4096 - 2 * (LOG2(X) - 4*4096 - lx)``,
     ``q12 = 6 * lq + 4 * 4096`` and ``q = clamp((q12 + 2048) >> 12, 0, 63)``,
     which is step 8 of Block QP with the frame's prediction.

   The step limit then applies with the field ``qp_step`` (z) of
   ``LOOP_CTRL`` and the record's slot s: if ``qvalid[s]``,
   ``q = clamp(q, qprev[s] - z, qprev[s] + z)``, whichever rule gave q. Last
   come the stream's limits, ``frame_qp = clamp(q, qp_min, qp_max)``.

   The initial-QP rule (equation 43) is
   ``qp0 = INITQP_QP[n]``, where n is the number of thresholds i (0 to 4) of
   the stream's resolution class with
   ``BITS_PER_FRAME >= INITQP_THRESH[class][i] * N`` (thresholds are bits per
   pixel in u4.8, and a block has 256 pixels), so n = 0 gives
   ``INITQP_QP[0]``. Then ``q = qp0`` for level 0 and ``qp0 + l + 1``
   above it. Resolution class 3 uses the thresholds of class 2.

   A record whose q came from the model (the last two rules, NP = 0
   included) then sets ``qprev[s] = frame_qp`` and ``qvalid[s] = 1``. A
   record forced to ``qp_max`` and a record of the initial-QP rule leave
   ``qprev[s]`` and ``qvalid[s]`` as they were. In practice the initial-QP
   rule runs only while ``qvalid[s]`` is 0, because only a model record
   writes a slot, and a level has model records only once its history holds
   an entry.

   The step limit keeps a poor model from swinging a level's QP between
   neighbouring frames of the level. Such a swing misses the target of both
   frames, and the history it leaves (two far-apart QPs with the noise of
   one frame each) drives the next fit further off. The frame-level rate
   control that the paper builds on, the scheme of "Adaptive basic unit
   layer rate control for JVT" as carried in the JM reference software,
   limits the change of QP between consecutive frames (``RCMaxQPChange``),
   and that change is 4 by default. We count the step between successive
   frames of one slot, because the levels' QPs differ by design, and those
   frames lie 1 to 16 frames apart. The reset value of ``qp_step`` is 16,
   so that the QP of a level whose frames lie 16 apart can follow the
   content's drift within one or two of its frames. In a closed loop
   against the plant of the accuracy requirement, run on the reference
   model outside the testbench, a step of 8 missed the error ratio of the
   requirement in about half of the intra periods at G = 16, and a step of
   16 in few of them. At G = 4 and 8 the two steps did alike.

   I frames have a slot of their own. An I frame's target is several times
   a P frame's by weight, so the model asks for a QP far below that of the
   last P frame, and a limit against the P frame would cost the I frame its
   target in every intra period. Each I frame is therefore limited against
   the previous I frame, and each P frame against the previous P frame.

   A record forced to ``qp_max`` and a record of the initial-QP rule do not
   take a QP from the model, so neither becomes the reference of the limit.
   A forced ``qp_max`` thus gives way at once when the target recovers,
   instead of stepping down from 51 over several of the level's frames, and
   the first model QP of a level is limited against no QP that the model
   did not choose. A target at or below xi2 gives ``qp_max`` whatever the
   step, because the model then cannot reach the target at any QP.

   The first model record of a slot after a start or after a structure
   change is not limited, because the slot has no previous QP under that
   structure. A commit keeps ``qprev`` until its rate and structure group
   applies at the next intra period, which clears every ``qvalid``. The QP
   limits apply after the step limit, so new limits take effect at once.

The record then takes T, ``frame_qp``, the level's ``sigma`` and ``xi2``,
``lx`` as its ``log2_xi1``, and ``cprev`` as Frame records lists. Step 4
uses the level's own ``log2_xi1``, without the offset.

Registers
---------

All registers are 32 bits wide at word-aligned byte addresses. Writes honour
``apb_pstrb``. Reads of write-only bits return 0. An access to an address not
listed here completes with ``apb_pslverr`` high and has no effect. A write to
a read-only register is ignored without error. ``apb_pready`` may be held low
for wait states (an access to the shadow configuration takes up to five
cycles from setup to completion). A read returns a value that the register
held in some cycle from the setup cycle to the completion. ``apb_pprot`` is
ignored.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x4D524301
     - identification
   * - 0x0008
     - ``TIMESTAMP``
     - RO
     - 0
     - free-running cycle count
   * - 0x0010
     - ``IRQ_SUMMARY_LO``
     - RO
     - 0
     - bit s: stream s (0 to 31) has an enabled error bit set
   * - 0x0014
     - ``IRQ_SUMMARY_HI``
     - RO
     - 0
     - bit s: stream 32 + s
   * - 0x0018
     - ``GUARD_CYCLES``
     - RW
     - 30000
     - [14:0] frame-end spacing, and the time a start or flush takes
   * - 0x001C
     - ``FB_TIMEOUT``
     - RW
     - 13000
     - [14:0] feedback timeout after a frame end
   * - 0x0020
     - ``MAD_MAX``
     - RW
     - 0xFFFF
     - [15:0]
   * - 0x0024
     - ``VOD_MAX``
     - RW
     - 0xFFFFFF
     - [23:0]
   * - 0x0028
     - ``P0_MAX``
     - RW
     - 0xFF
     - [7:0]
   * - 0x002C
     - ``BLOCK_CAP``
     - RW
     - 4
     - [7:0] k, block target at most k times the even share, k >= 1
   * - 0x0030
     - ``FALLBACK_QP``
     - RW
     - 32
     - [5:0] QP of gated responses
   * - 0x0034
     - ``LOOP_CTRL``
     - RW
     - 0x00084810
     - [5:0] qp_step, [11:8] fit_spread, [15:12] xi2_share, [19:16]
       target_spread
   * - 0x0040 + 4 * (5c + i)
     - ``INITQP_THRESH[c][i]``
     - RW
     - see below
     - [11:0] threshold i of resolution class c, bits per pixel, u4.8
   * - 0x0080 + 4n
     - ``INITQP_QP[n]``
     - RW
     - 40, 35, 30, 25, 20, 15
     - [5:0] initial QP for n thresholds met
   * - 0x00A0 + 16l
     - ``DEF_SIGMA[l]``
     - RW
     - 0x1000
     - [15:0] default sigma of level l, u4.12
   * - 0x00A4 + 16l
     - ``DEF_XI2[l]``
     - RW
     - 0
     - [23:0] default xi2, s19.4
   * - 0x00A8 + 16l
     - ``DEF_LOG2_XI1[l]``
     - RW
     - 0x07000
     - [19:0] default log2 xi1, s7.12
   * - 0x0100
     - ``CTX_DBG_ADDR``
     - RW
     - 0
     - [30:28] bank, [12:0] word; a write starts a read
   * - 0x0104
     - ``CTX_DBG_STATUS``
     - RO
     - 0
     - [0] read in progress
   * - 0x0120 + 4j
     - ``CTX_DBG_DATA[j]``
     - RO
     - 0
     - word bits 32j + 31 to 32j, j = 0 to 7

``LOOP_CTRL`` holds the loop's stability limits:

.. list-table::
   :header-rows: 1

   * - field
     - reset
     - meaning
     - used by
   * - ``qp_step``
     - 16
     - largest change of ``frame_qp`` between successive model records of
       one slot
     - Preparing record r, step 8
   * - ``fit_spread``
     - 8
     - k, a linear step is near-singular at a relative spread of Z of at
       most 2^(-k/2) (6.25% at reset)
     - Linear step, step 4
   * - ``xi2_share``
     - 4
     - m, xi2 at most m/16 of the history's mean bits per block
     - Linear step, step 3
   * - ``target_spread``
     - 8
     - b, frame targets within b/16 of the level's even share of the HGOP
     - Preparing record r, step 5

Every value of a field is legal and acts as the formulas give. Some ends of
the ranges turn a rule off or pin it:

* ``qp_step`` 0 holds each slot at its first model QP, and 51 or more never
  binds;
* ``fit_spread`` 10 to 15 never fires, because the singular test of step 2
  then always fires first, so those values turn the near-singular rule off;
* ``xi2_share`` 0 forces xi2 = 0;
* ``target_spread`` 0 gives every frame of a level exactly ``Tmid[l]``.

Every stream's jobs and start work read ``LOOP_CTRL``, the ``DEF_*`` and
the ``INITQP_*`` registers while they run, so firmware writes these only
while no stream is STARTING or ACTIVE. A write at any other time has no
defined effect on the QPs. The fields are global,
so one value serves every stream and its structure, and a stream's loop
cannot be retuned without stopping all of them. This is a known limitation.

The threshold defaults are the paper's (Section V, equation 45): class 0 (QCIF
and smaller) 77, 102, 128, 154, 179; class 1 (up to CIF) 77, 179, 256, 358,
435; class 2 (larger) 154, 256, 307, 614, 768.

Per-stream registers
~~~~~~~~~~~~~~~~~~~~

Stream s has 32 words at ``0x2000 + 0x80 * s``. Offsets 0x00 to 0x20 are the
shadow configuration, held in a RAM and not reset.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x00
     - ``CFG0``
     - RW
     - [1:0] port, [3:2] resolution class, [6:4] gop_log2 (0 to 4),
       [13:8] qp_min, [21:16] qp_max, [27:24] buf_step
   * - 0x04
     - ``CFG1``
     - RW
     - [17:0] blocks per frame N (1 to 138,240), [29:24] hgops per intra
       period (1 to 63)
   * - 0x08
     - ``BITS_PER_FRAME``
     - RW
     - [31:0] target bits per frame, unsigned, drained from the buffer at each
       frame end
   * - 0x0C
     - ``BUF_SIZE``
     - RW
     - [31:0] buffer size, unsigned
   * - 0x10
     - ``BUF_INIT``
     - RW
     - [31:0] fullness at start, signed
   * - 0x14
     - ``BUF_HIGH``
     - RW
     - [31:0] high watermark, signed
   * - 0x18
     - ``BUF_LOW``
     - RW
     - [31:0] low watermark, signed
   * - 0x1C
     - ``WEIGHTS_A``
     - RW
     - level weights u4.4: [7:0] I, [15:8] P, [23:16] B1, [31:24] B2
   * - 0x20
     - ``WEIGHTS_B``
     - RW
     - [7:0] B3, [15:8] B4
   * - 0x40
     - ``CTRL``
     - RW
     - [0] enable; [1] flush, write 1 to flush, reads 0; [2] commit, write 1
       to commit, reads 1 while a commit is pending
   * - 0x44
     - ``STATUS``
     - RO
     - [1:0] state (0 DISABLED, 1 STARTING, 2 ACTIVE, 3 FLUSHING), [6:4]
       generation, [31:16] current frame index while ACTIVE, not specified
       in other states
   * - 0x48
     - ``JOB_FRAME``
     - RO
     - [15:0] frame of the last finished job, [31] a job has finished
   * - 0x4C
     - ``JOB_TIME``
     - RO
     - ``TIMESTAMP`` when the last job finished
   * - 0x50
     - ``FULLNESS``
     - RO
     - buffer fullness, signed
   * - 0x54
     - ``ERROR``
     - W1C
     - error bits, see below
   * - 0x58
     - ``ERROR_ENABLE``
     - RW
     - interrupt enable per error bit, reset 0
   * - 0x60
     - ``LEDGER_ALLOC``
     - RO
     - allocations of the current frame
   * - 0x64
     - ``LEDGER_COMMITTED``
     - RO
     - committed bits of the current frame
   * - 0x68
     - ``LEDGER_OUTSTANDING``
     - RO
     - [17:0] blocks of the current frame without counted feedback
   * - 0x6C
     - ``LEDGER_INFLIGHT``
     - RO
     - in-flight allocations I, unsigned

Shadow writes to a STARTING stream, or while a commit is pending, complete
with ``apb_pslverr`` and have no effect. The shadow fields are checked when
the stream starts: N = 0, G > 16,
``hgops`` = 0 or ``qp_min > qp_max`` or ``qp_max > 51`` are taken as N = 1,
G = 16, ``hgops`` = 1 and ``qp_max = min(qp_max, 51)``, ``qp_min =
min(qp_min, qp_max)``.

Outside STARTING, ``FULLNESS`` and the ``LEDGER_*`` registers show the
stream's exact state once every request of the stream has been answered and
the stream has had no transfer for 16 cycles. Before that they may trail the
stream's transfers.

``mrc_host_irq`` is high while any stream has an error bit set whose enable
bit is set. ``IRQ_SUMMARY`` shows the same per stream.

Error bits
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bit
     - name
     - set by
   * - 0
     - ``STAT_CLAMPED``
     - a served request with a statistic above its maximum or a block index
       at or above N
   * - 1
     - ``NOT_ACTIVE``
     - a request answered with status INACTIVE
   * - 2
     - ``WRONG_PORT``
     - a request answered with status PORT
   * - 3
     - ``BAD_FRAME``
     - a request answered with status FRAME
   * - 4
     - ``UNKNOWN_FB``
     - unknown feedback naming the stream
   * - 5
     - ``FE_IGNORED``
     - a frame end that is not taken
   * - 6
     - ``BUF_OVERFLOW``
     - fullness above ``BUF_SIZE`` after feedback
   * - 7
     - ``BUF_UNDERFLOW``
     - fullness below zero at a frame end
   * - 8
     - ``FB_TIMEOUT``
     - a frame timed out
   * - 9
     - ``NO_RECORD``
     - a request answered with status NO_RECORD

Each error is charged to the stream it names and to no other. An error set
by a request is visible over APB once the request's response has left, and
one set by feedback, a frame end or a timeout within 8 cycles of that
transfer or of the timeout cycle.

Commit
~~~~~~

Writing 1 to ``CTRL.commit`` in cycle t, while the stream is STARTING or
ACTIVE and no commit is pending, makes a commit pending from cycle t + 1.
In any other case the bit is ignored. While a commit is pending,
``CTRL.commit`` reads 1 and shadow writes complete with ``apb_pslverr`` and no
effect, so the committed values are the shadow configuration as it stood in
cycle t, checked as at a start. A flush drops a pending commit.

The commit is carried by the first frame end of the stream taken in a cycle
after t, say that of frame f. Its fields are applied in two groups, each at
step 1 of the first record r >= f + 2 that the group waits for:

* weights and limits (both weight registers, ``qp_min``, ``qp_max``,
  ``BUF_HIGH``, ``BUF_LOW`` and ``buf_step``) at the first record that begins
  an HGOP, so that HGOP's level budgets use the new weights;
* rate and structure (``BITS_PER_FRAME``, G, ``hgops``, N, resolution class
  and ``BUF_SIZE``) at the first record that begins an intra period. That
  record becomes the anchor of the positions, ``hgops_begun`` restarts from 0
  and every ``seeded[l]`` and all six ``qvalid[s]`` are cleared, so the next
  two HGOPs have uniform targets and the first model record of each slot has
  no step limit. The buffer drains the new ``BITS_PER_FRAME`` from the frame
  end of frame r on and checks overflow against the new ``BUF_SIZE`` for feedback
  accepted after the frame end of frame r - 1.

Whether a record begins an HGOP or an intra period is decided with the
structure in force before the group is applied. When both groups fall on one
record, weights and limits are applied first. ``BUF_INIT`` and the port are
not applied, so the fullness carries on and the port binding changes only
when a stream starts.

Let r\ :sub:`last` be the later of the two records. ``CTRL.commit`` reads 1
until the job of frame r\ :sub:`last` - 1 has finished and reads 0 from the
cycle in which ``JOB_FRAME`` shows that job. For example, with G = 4 and
``hgops`` = 2, a commit written during frame 5 or 6 is carried by frame end 5
or 6, both groups apply at record 8 (prepared by job 6), and ``CTRL.commit``
clears with job 7. Written during frame 7, it is carried by frame end 7, the
weights and limits apply at record 12, the rate and structure at record 16,
and ``CTRL.commit`` clears with job 15.

Where transfers meet
--------------------

.. list-table::
   :header-rows: 1

   * - meeting
     - outcome
   * - frame end and request of one stream in one cycle
     - the request belongs to the new frame (rule 1)
   * - frame end and a flush or ``enable`` clear of one stream in one cycle
     - the frame end is decided on the state before the write, like any frame
       end of that cycle, because the write takes effect in the next cycle. If
       it is taken, all its effects stand except its job, which is dropped, and
       the stream leaves FLUSHING as Streams gives
   * - request and feedback of one stream in one cycle
     - the request does not see the feedback
   * - request and flush or enable write in one cycle
     - the request sees the old state
   * - two feedbacks naming one entry in one cycle
     - impossible, an entry lives in one port's pool
   * - feedback and the frame's timeout in one cycle
     - the feedback does not count
   * - feedback and the request that ends its entry's life in one cycle
     - unknown feedback, the entry is dead (rule 1)
   * - feedback and a flush of its stream taking effect in one cycle
     - the entry is stale, the feedback retires it and counts nothing
   * - a frame's timeout and a flush of its stream taking effect in one cycle
     - the flush wins, the frame does not time out and sets no error
   * - frame end and feedback of one stream in one cycle
     - drain first, then the feedback's bits
   * - requests on several ports in one cycle
     - the ports are served round robin (see Load and latency), each port's
       responses keep their order
   * - frame end of many streams in one cycle
     - jobs in ascending stream order
   * - APB read of ``ERROR`` and an error event in one cycle
     - the read may or may not show the new bit; a W1C write never clears a
       bit set in the same cycle
   * - shadow write and the stream's start reading its shadow
     - shadow writes to a STARTING stream complete with ``apb_pslverr`` and
       no effect, so the start sees exactly the writes accepted before it

Load and latency
----------------

The specified load is one request per 48 cycles on each port, one per 12 in
aggregate, with responses taken without backpressure. An entropy coder
returns each feedback at most 256 blocks behind its port's requests and at
most 12,288 cycles (256 blocks at the full rate) after the response, because
it codes at its pipeline's rate whatever the port's request rate. At that load every
response is valid within 40 cycles of its request's acceptance. Requests
closer together, and above all two of one stream less than 24 cycles apart,
are served correctly but may wait longer.

Ports are served round robin, one request at most every 4 cycles. A request
served in cycle s is answered in cycle s + 24 while its port's responses are
taken without backpressure, so the order of service shows at the ports. A
port's oldest request not yet served is eligible from the later of cycle
a + 4, with a its acceptance, and cycle s + 24, with s the cycle in which the
last earlier request of its stream on any port was served (a gated request
counts under the stream it names). From the cycle it becomes eligible until
it is served, every other port is served at most once. Which of several
eligible ports goes first is free.
