Minnow-MD interface specification
=================================

The mode-decision engine (``mrc_md_top``) picks the best of up to eight
candidate predictions of a 16x16 block. For each block an encoder pipeline
sends every candidate's residual and side bits together with the block's QP.
The engine transforms, quantizes and reconstructs every 4x4 block of every
candidate as the coder would, estimates its bits from programmable rate tables,
and answers with the candidate of least cost J = D + lambda * R. Four pipelines
have a port each, and 64 streams share the engine. Firmware configures streams
and tables over APB.

This document is what the ports and registers show. A testbench and a
reference model can be written from it alone. The arithmetic follows the HEVC
4x4 residual path at 8 bits with flat scaling lists (ITU-T H.265, clauses
8.6.2 to 8.6.4), with the differences stated under Arithmetic.

Every value in a decision is a function of the block's beats, of the
configuration its stream uses for the block and of the rate-table bank that
configuration selects. Arbitration, backpressure and the traffic of other ports
and streams decide only when a decision leaves, never what it holds.

Clock and reset
---------------

There is one clock, ``clk``, specified at 384 MHz, and one asynchronous
active-low reset, ``rst_n``. The reset is released inside the engine through a
two-flop synchronizer, so the engine leaves reset on the second rising edge of
``clk`` after ``rst_n`` rises.

While the engine is in reset every ready and valid output, ``apb_pready`` and
``md_host_irq`` are low, and no port accepts a transfer. Reset disables every
stream, clears every queue, credit, claim, error bit and counter, and returns
every register and rate table to its reset value.

Cycle 0 is the first cycle after reset release, and a transfer is accepted in
cycle t when its handshake completes at the rising edge that ends cycle t. The
first cycle after release accepts transfers normally.

Ports
-----

Widths are those of the shipped build (``NUM_PORTS`` = 4, ``NUM_STREAMS`` =
64). Payloads are packed structs of ``mrc_md_pkg``, listed from the most
significant field down.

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
   * - ``apb_pwdata``, ``apb_prdata``
     - in, out
     - 32 each
     - write and read data
   * - ``apb_pstrb``
     - in
     - 4
     - byte strobes, used by rate-table writes only
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_pready``, ``apb_pslverr``
     - out
     - 1 each
     - APB4 completion and error
   * - ``pipe_md_beat_valid``, ``md_pipe_beat_ready``
     - in, out
     - 4 each
     - beat handshake, one bit per port
   * - ``pipe_md_beat``
     - in
     - 4 x 361
     - ``mrc_md_beat_t`` per port
   * - ``md_pipe_dec_valid``, ``pipe_md_dec_ready``
     - out, in
     - 4 each
     - decision handshake, one bit per port
   * - ``md_pipe_dec``
     - out
     - 4 x 195
     - ``mrc_md_dec_t`` per port
   * - ``md_host_irq``
     - out
     - 1
     - level interrupt

Every handshake is valid-ready. A transfer happens in a cycle where both are
high, and valid must stay high and the payload stable until it does. Every
output is driven from a flop, and no input reaches an output without a flop
between them.

Beats
~~~~~

.. list-table:: ``mrc_md_beat_t``
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``first``
     - 1
     - the beat starts a block
   * - ``last``
     - 1
     - the beat ends a block
   * - ``header.stream``
     - 6
     - stream, read on a first beat
   * - ``header.frame``
     - 16
     - frame index, read on a first beat
   * - ``header.block``
     - 18
     - block index, read on a first beat
   * - ``header.qp``
     - 6
     - block QP, 0 to 51
   * - ``header.level``
     - 3
     - temporal level, 0 to 4
   * - ``header.count``
     - 4
     - candidates in the block, 1 to 8
   * - ``kind``
     - 2
     - candidate kind, read on a candidate's first beat: 0 intra, 1 inter,
       2 skip, 3 unused
   * - ``side``
     - 16
     - side bits of the candidate, u12.4, read on a candidate's first beat
   * - ``residual[1]``, ``residual[0]``
     - 2 x 144
     - two 4x4 residual blocks, each 16 samples of 9 bits in two's complement,
       sample i (raster order, i = 4 * row + column) in bits 9i + 8 to 9i

A candidate is 12 beats. Beats 0 to 7 carry the 16 luma 4x4 blocks in z-order,
block 2b in ``residual[0]`` and block 2b + 1 in ``residual[1]`` of beat b.
Beats 8 and 9 carry the four Cb blocks (0 and 1, then 2 and 3) and beats 10
and 11 the four Cr blocks, in the same way. Video is 4:2:0 at 8 bits, so every
sample lies in -255 to 255 in practice, and -256 is accepted and computed like
any other value. A block is ``count`` candidates sent back to back, 12 to 96
beats, with ``first`` on its first beat and ``last`` on its last. Candidates
are numbered from 0 in arrival order. Header fields are ignored on other beats,
and ``kind`` and ``side`` on beats that do not start a candidate.

Decisions
~~~~~~~~~

.. list-table:: ``mrc_md_dec_t``
   :header-rows: 1

   * - field
     - bits
     - meaning
   * - ``stream``, ``frame``, ``block``
     - 6, 16, 18
     - echo of the block's header
   * - ``status``
     - 3
     - outcome, see Errors
   * - ``result.best``
     - 3
     - index of the winning candidate
   * - ``result.cost``
     - 48
     - J of the winner
   * - ``result.distortion``
     - 48
     - D of the winner
   * - ``result.rate``
     - 20
     - R of the winner in 1/16 bit
   * - ``result.cbf``
     - 24
     - coded-block flags of the winner, bit i for 4x4 block i of the
       candidate (0 to 15 luma in z-order, 16 to 19 Cb, 20 to 23 Cr)
   * - ``result.zeros``
     - 9
     - zero levels among the winner's 384

Every ``result`` field is 0 when ``status`` is not OK.

Flow control and timing
-----------------------

Each port has eight decision credits. A block takes one when its first beat is
accepted, and gives it back when its decision is taken on the decision port.
``md_pipe_beat_ready`` of a port is high in cycle t when the engine is out of
reset, at least one credit is free at the start of cycle t, and cycle t does
not follow a cycle that accepted an early first beat (see Framing). The
decision queue of a port holds eight decisions, so no decision ever waits for
room.

Beats are accepted one per cycle, so a port carries 32 M candidates/s at
384 MHz whatever the candidate counts. With ``pipe_md_dec_ready`` held high a
block holds its credit for at most its own beats plus 25 cycles, so four-
candidate blocks (48 beats) run at one beat per cycle, 8.0 M blocks/s per port,
and blocks of one candidate or eight run at the same beat rate.

Let c be the cycle in which a block's closing beat is accepted (its ``last``
beat, or the early first beat of the next block). When ``pipe_md_dec_ready``
of the port is high from cycle c on, the block's decision is valid no later
than cycle c + 24. Otherwise the decision is valid no later than the later of
cycle c + 24 and the cycle after the port's previous decision was taken.
Decisions of a port leave in the order their first beats were accepted, and
every accepted first beat gets exactly one decision.

Framing
-------

A port is either outside a block or inside one. Each accepted beat is handled
as follows.

.. list-table::
   :header-rows: 1

   * - beat
     - outside a block
     - inside a block
   * - ``first`` = 0, ``last`` = 0
     - dropped and counted in ``DROP_COUNT``
     - the block's next beat
   * - ``first`` = 0, ``last`` = 1
     - dropped and counted
     - the block's closing beat
   * - ``first`` = 1
     - opens a block (and closes it at once when ``last`` is also 1)
     - an early first beat: closes the open block and opens a new one, and
       ``md_pipe_beat_ready`` is low in the next cycle

A block whose header passes the checks below has its beats numbered from 0. It
is well formed when every candidate's first beat has a kind other than 3, its
closing beat is a ``last`` beat, and that beat is number 12 * ``count`` - 1.
Beats after number 12 * ``count`` - 1 are taken and ignored. A block that is
not well formed gets status FORMAT, and the early first beat that closed it, if
any, starts its own block normally.

Header checks and status
~~~~~~~~~~~~~~~~~~~~~~~~

A block's header is checked when its first beat is accepted, in this order of
precedence. The first check that fails gives the status, and FORMAT is given
only to a block whose header passed.

.. list-table::
   :header-rows: 1

   * - code
     - status
     - condition
   * - 2
     - DISABLED
     - the stream is disabled (a stream index of ``NUM_STREAMS`` or more, in a
       reduced build, counts as disabled)
   * - 3
     - WRONG_PORT
     - the stream is bound to another port
   * - 4
     - BAD_COUNT
     - ``count`` is 0 or above 8
   * - 5
     - BAD_QP
     - ``qp`` is above 51
   * - 6
     - BAD_LEVEL
     - ``level`` is above 4
   * - 1
     - FORMAT
     - the block is not well formed
   * - 0
     - OK
     - none of the above

A block with any status other than OK is answered after its closing beat, with
no winner, and sets its stream's error bit (not for a stream index of
``NUM_STREAMS`` or more). Only a block whose header passes the checks (status
OK or FORMAT) updates its stream's frame tracking or applies a commit. FORMAT
is found after the first beat, so a block that turns out malformed has already
done so.

Configuration
-------------

Each stream has two immediate control fields in ``STREAM_CTRL``:

* ``enable``. A first beat accepted in cycle t sees the enable written by
  every APB write that completed in cycle t or earlier. Blocks already
  accepted finish with the configuration they started with.
* ``port``, the port the stream is bound to. It can be changed only while the
  stream is disabled.

The rest of a stream's configuration has a shadow copy, which APB writes, and
an active copy, which blocks use:

.. list-table::
   :header-rows: 1

   * - field
     - range
     - reset
   * - lambda factor F of each temporal level 0 to 4
     - u4.8, 0 to 4095
     - 146 (0.5703)
   * - Cb and Cr QP offsets
     - -12 to 12
     - 0
   * - intra rounding, inter rounding
     - 0 to 511, in 1/512
     - 171, 85
   * - rate-table bank
     - 0 or 1
     - 0

Commit
~~~~~~

Writing 1 to ``STREAM_CTRL.commit`` requests a commit, which copies the whole
shadow configuration to the active one. While the stream is disabled the copy
is made at once, at the end of the write. While it is enabled the request is
pending until the stream's next frame begins, and ``STREAM_CTRL.commit`` reads
1 meanwhile.

Each stream keeps the frame index of its last block whose header passed. A
block whose header passes and whose frame index differs from that one, or which
is the stream's first such block since it was enabled, begins a new frame. When
it begins a new frame and a commit is pending, the block uses the shadow
configuration, which becomes the active one, and the request is no longer
pending. Otherwise the block uses the active configuration. A block never uses
a mix of the two. A block whose header fails changes neither the frame index
nor the commit.

Disabling a stream with a commit pending makes the copy at once. Enabling a
stream (writing ``enable`` 1 while it is 0) clears its frame index.

Same-cycle meetings
~~~~~~~~~~~~~~~~~~~

An APB write takes effect at the end of its completion cycle (the cycle in
which ``apb_psel``, ``apb_penable`` and ``apb_pready`` are high). A first beat
accepted in cycle t is checked, and applies its commit, against the state left
by everything that completed in cycle t or earlier, and its own commit and
frame update complete at the end of cycle t + 1.

.. list-table::
   :header-rows: 1

   * - meeting
     - outcome
   * - first beat accepted in cycle t, write to ``STREAM_CTRL`` (enable,
       disable, port or commit) completing in cycle t
     - the block sees the write
   * - first beat accepted in cycle t, write completing in cycle t + 1
     - the block does not see the write. A commit request written in cycle
       t + 1 while the block applies an earlier request stays pending for the
       next frame. A shadow write in cycle t + 1 is not in the copy the block
       makes. Disabling in cycle t + 1 applies no further copy when the block
       has applied the pending one.
   * - rate-table write, first beat of a block that moves its stream to the
       other bank
     - see Rate-table banks
   * - disable, first beat
     - as enable above
   * - reset
     - ends every block, pending commit and claim, see Clock and reset

Only the bound port can update a stream's state, so two ports never meet on
one stream's state.

Rate-table banks
~~~~~~~~~~~~~~~~

There are two banks of rate tables, each with a luma set and a chroma set.
A bank is in use in cycle w when any of these holds at the start of cycle w:

* an enabled stream's active configuration selects it;
* a stream's shadow configuration selects it and a commit is pending;
* a block whose header passed and that selected it (through the configuration
  it uses) had its first beat accepted before cycle w and its closing beat
  accepted in cycle w - 16 or later, or is still open.

A write to a rate-table word whose access phase begins in cycle w (and
completes in cycle w + 1) while its bank is in use in cycle w completes with
``apb_pslverr`` high and changes nothing. A table write that is not refused is
seen by every block whose first beat is accepted in its completion cycle or
later, because the bank was in use by configuration before any such block
could select it. Firmware writes
the free bank and moves streams to it by commit. A stream that stops sending
blocks is disabled, which applies its pending commit and frees its bank.

Errors and interrupt
~~~~~~~~~~~~~~~~~~~~

A stream's error bit is set at the end of cycle c + 1 for a block closed in
cycle c with a status other than OK. An early first beat that is also a
``last`` beat closes two blocks in one cycle. The second, the one-beat block it
opens, is handled a cycle later and sets its error bit at the end of cycle
c + 2. A write that clears the bit in the same
cycle leaves it set. ``md_host_irq`` is high in cycle t + 1 when any error bit
and its enable are both set at the start of cycle t. A dropped beat accepted in
cycle t is counted at the end of cycle t + 1. ``DROP_COUNT`` saturates at
65,535, and a write of any value clears it, the drop of that cycle counting
after the clear.

Arithmetic
----------

All arithmetic is on integers. ``>>`` is an arithmetic shift (floor division
by a power of two), and clip16 clips to -32768 to 32767.

Transform
~~~~~~~~~

Every 4x4 block, luma and chroma, uses the DCT-based core transform C with
rows (64, 64, 64, 64), (83, 36, -36, -83), (64, -64, -64, 64) and
(36, -83, 83, -36). HEVC uses a DST for intra 4x4 luma, but the engine does
not.

For a residual block X[r][c] (row r, column c):

* first stage, along rows: T[r][k] = (sum over c of C[k][c] * X[r][c] + 1) >> 1;
* second stage, along columns: Y[k][l] = clip16((sum over r of C[k][r] *
  T[r][l] + 128) >> 8).

Y[k][l] has raster index 4k + l.

Quantization
~~~~~~~~~~~~

The QP q of a block is the block's QP for luma and QPc of the plane for Cb and
Cr. The rounding value is the intra rounding for an intra candidate and the
inter rounding for an inter one. With S = (26214, 23302, 20560, 18396, 16384,
14564):

* level = sign(Y) * ((abs(Y) * S[q mod 6] + (rounding << (10 + q / 6))) >>
  (19 + q / 6)), clipped to -32768 to 32767 (the clip is never reached at 8
  bits);
* with D = (40, 45, 51, 57, 64, 72), the dequantized value is
  clip16((level * 16 * D[q mod 6] * 2^(q / 6) + 16) >> 5).

Every level of a skip candidate is 0.

Reconstruction and distortion
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For the dequantized block W[k][l]:

* first stage, along columns: U[r][l] = clip16((sum over k of C[k][r] *
  W[k][l] + 64) >> 7);
* second stage, along rows: Z[r][c] = clip16((sum over l of C[l][c] * U[r][l]
  + 2048) >> 12).

The distortion of the 4x4 block is the sum over its 16 samples of (X[r][c] -
Z[r][c])^2, at most 2^35. A skip candidate's levels are 0, so its Z is 0 and
its distortion is the sum of its squared residual.

Chroma QP
~~~~~~~~~

For a plane with offset o, qPi = QP + o clipped to 0 to 57, and QPc = qPi below
30, the table (29, 30, 31, 32, 33, 33, 34, 34, 35, 35, 36, 36, 37, 37) for qPi
30 to 43, and qPi - 6 above 43. QPc therefore lies in 0 to 51.

Rate
~~~~

The levels of a 4x4 block are read in zigzag order, position k taking raster
index (0, 1, 4, 8, 5, 2, 3, 6, 9, 12, 13, 10, 7, 11, 14, 15)[k]. Luma blocks
use the luma set of the bank, Cb and Cr blocks the chroma set. All entries are
u4.4 bits (1/16 bit). A block with no nonzero level costs Tcbf0. Otherwise,
with ``last`` the highest position of a nonzero level, it costs:

* Tcbf1 + Tlast[last];
* plus Tsig[k] + Tmag[min(abs(level), 16) - 1] for every nonzero level at
  position k;
* plus Tzero[k] for every zero level at a position k below ``last``;
* plus 32 * floor(log2(abs(level) - 15)) for every level of magnitude 16 or
  more.

A block costs at most 15,838. A candidate's R is its side bits plus the sum
over its 24 blocks, except that a skip candidate's R is its side bits alone.
The coded-block flag of a 4x4 block is 1 when it has a nonzero level. The zero
count of a candidate is the number of zero levels among its 384, and 384 for a
skip candidate.

Cost
~~~~

Powers of two in thirds use the mantissas M = (16384, 20643, 26008), which
are 2^(m/3) in u1.14 for m = 0, 1, 2. For an integer x, e = floor(x / 3) and
m = x - 3e.

* lambda, u18.8: with x = QP - 12 (e from -4 to 13) and F the stream's lambda
  factor for the block's level, lambda = (F * M[m] * 2^(e + 4) + 2^17) >> 18.
* Chroma weight: with x = QP - QPc of the plane (-12 to 16, so e from -4 to 5)
  and S the sum of the plane's four block distortions, the weighted plane
  distortion is (S * M[m] * 2^(e + 4) + 2^17) >> 18.
* D = the sum of the 16 luma block distortions plus the two weighted chroma
  plane distortions, below 2^45.
* J = D + ((lambda * R + 2^11) >> 12), below 2^46.

The candidate of lowest J wins, and a tie goes to the lower candidate index.
The decision carries the winner's index, J, D, R, coded-block flags and zero
count.

Registers
---------

Every access takes one wait state: ``apb_pready`` is low in the first cycle of
the access phase and high in the second, the completion cycle. A read returns
the value at the start of the first cycle of the access phase, and whether a
write is refused is decided on the state at that same point. A write that is
not refused takes effect at the end of its completion cycle. An access phase
that begins in cycle 0, or that is in progress when the reset begins and is
held through it, completes as one whose access phase begins in cycle 0, even
when its setup cycle fell in reset. Reads of unused bits return 0.
An access to an address not listed completes with ``apb_pslverr`` high, has no
effect and reads 0. A write to a read-only register is ignored without error.
``apb_pstrb`` is used by rate-table writes, where it selects the bytes written,
and every other register is written whole.

.. list-table:: Global registers
   :header-rows: 1

   * - address
     - name
     - access
     - fields
   * - 0x0000
     - ``MD_ID``
     - RO
     - 0x4D44_0100
   * - 0x0004
     - ``BANK_STATUS``
     - RO
     - bit b: bank b is in use
   * - 0x0010, 0x0014
     - ``ERR_STATUS_LO``, ``ERR_STATUS_HI``
     - W1C
     - bit s: stream s (LO) or s + 32 (HI) had a block with a status other than
       OK
   * - 0x0018, 0x001C
     - ``ERR_ENABLE_LO``, ``ERR_ENABLE_HI``
     - RW, reset 0
     - interrupt enable of each error bit
   * - 0x0020 + 4p
     - ``DROP_COUNT[p]``
     - RO, clear by write
     - bits 15:0, beats dropped on port p

.. list-table:: Stream registers, at 0x1000 + 0x40 * s
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x00
     - ``STREAM_CTRL``
     - RW
     - bit 0 ``enable`` (reset 0), bits 5:4 ``port`` (reset 0), bit 8
       ``commit`` (write 1 to request, reads 1 while pending)
   * - 0x04
     - ``LAMBDA01``
     - RW shadow
     - bits 11:0 F of level 0, bits 27:16 F of level 1
   * - 0x08
     - ``LAMBDA23``
     - RW shadow
     - bits 11:0 F of level 2, bits 27:16 F of level 3
   * - 0x0C
     - ``LAMBDA4``
     - RW shadow
     - bits 11:0 F of level 4
   * - 0x10
     - ``CHROMA``
     - RW shadow
     - bits 4:0 Cb offset, bits 12:8 Cr offset (two's complement), bit 16
       bank
   * - 0x14
     - ``ROUNDING``
     - RW shadow
     - bits 8:0 intra rounding, bits 24:16 inter rounding
   * - 0x24 to 0x34
     - ``ACTIVE_*``
     - RO
     - the active copies of the five shadow words, in the same order and
       layout

A write to ``STREAM_CTRL`` is handled in this order:

#. If the stream is enabled and the written ``port`` differs from its port,
   or the written ``port`` is ``NUM_PORTS`` or more, the write completes with
   ``apb_pslverr`` and changes nothing.
#. Otherwise ``enable`` and ``port`` take the written values. A write that
   disables the stream applies its pending commit.
#. If ``commit`` is written 1, the commit is applied at once when the written
   ``enable`` is 0, and is requested (pending) when it is 1.

A write to ``CHROMA`` with an offset outside -12 to 12 completes with
``apb_pslverr`` and changes nothing. Stream registers of a stream index of
``NUM_STREAMS`` or more, and ``DROP_COUNT`` of a port of ``NUM_PORTS`` or more,
are unlisted addresses.

.. list-table:: Rate tables, at 0x2000 + 0x100 * bank + 0x80 * set (set 0 luma, 1 chroma)
   :header-rows: 1

   * - offset
     - entries
     - reset value of entry i
   * - 0x00
     - Tcbf0 in bits 7:0, Tcbf1 in bits 15:8
     - 8, 24
   * - 0x10 to 0x1C
     - Tlast[i], entry i in byte i mod 4 of word i / 4
     - 16 + 6i
   * - 0x20 to 0x2C
     - Tsig[i], likewise
     - 20 + 2i
   * - 0x30 to 0x3C
     - Tzero[i], likewise
     - 8 + i
   * - 0x40 to 0x4C
     - Tmag[i], likewise
     - 16 + 14i

Every table entry reads back what was written, and bits 31:16 of the Tcbf
word read 0. A table write while its bank is
in use completes with ``apb_pslverr`` and changes nothing.

Reduced builds
--------------

``NUM_PORTS`` (1 to 4) and ``NUM_STREAMS`` (1 to 64) are parameters of
``mrc_md_top``, so that formal harnesses can be built at two ports and four
streams. Payload widths stay those of the shipped build. Bits of
``ERR_STATUS`` and ``ERR_ENABLE`` for streams at or above ``NUM_STREAMS``
read 0.
