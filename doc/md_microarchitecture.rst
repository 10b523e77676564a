Minnow-MD microarchitecture
===========================

The mode-decision engine is four independent port slices and one register
file. A slice is a beat port (``mrc_md_port``), two lanes (``mrc_md_lane``)
and a cost unit (``mrc_md_cost``). The slices share only the register file
(``mrc_md_regs``), which answers their header lookups and holds the rate
tables that every lane reads. Nothing in a slice waits for another slice, so
one port's traffic cannot change another port's timing or results.

.. code-block:: text

                                 APB
                                  |
             +--------------------v---------------------+
             | mrc_md_regs: streams, shadow and active  |---> md_host_irq
             | configuration, rate tables, bank claims  |
             +---+--------------+--------------+--------+
          lookup |  claim, error|  drop        | tables (all lanes)
             +---v--------------+--------------+---+    |
  beats ---->| mrc_md_port: framing, header check, |    |
             | credits, lane feed, decision queue  |<---+--------------+
  <----------+-+----------------+--------------+---+    |              |
  decisions    | lane 0         | lane 1       | slot   |              |
          +----v--------+  +----v--------+     |        |              |
          | mrc_md_lane |  | mrc_md_lane |<----+--------+              |
          | fwd, quant, |  |             |     |                       |
          | rate, inv   |  |             |     |                       |
          +----+--------+  +----+--------+     |                       |
               |                |         +----v---------+   result    |
               +----------------+-------->| mrc_md_cost  |-------------+
                                          +--------------+

Every part runs at a fixed latency and never stalls. The only flow control is
at the ports: a port takes a decision credit at each first beat and stops
accepting beats when it has none left. The decision queue has room for every
credit, so nothing behind the port ever has to wait.

Timing contracts
----------------

A unit samples its input at the edge that ends cycle t and presents its result
in cycle t plus its latency. The latencies are constants of ``mrc_md_pkg``.

.. list-table::
   :header-rows: 1

   * - path
     - cycles
     - constant
   * - beat accepted to its lookup and framing (stage 1)
     - 1
     -
   * - stage 1 to lane input and cost slot
     - 1
     -
   * - forward transform
     - 2
     - ``MD_FWD_LATENCY``
   * - quantization and dequantization
     - 3
     - ``MD_QUANT_LATENCY``
   * - rate estimate
     - 3
     - ``MD_RATE_LATENCY``
   * - inverse transform and distortion
     - 5
     - ``MD_INV_LATENCY``
   * - lane, input to result
     - 10
     - ``MD_LANE_LATENCY``
   * - lane result of a block's closing slot to the cost unit's result
     - 8
     - ``MD_COST_LATENCY``
   * - cost result to decision valid
     - 1
     -

A block closed in cycle c therefore has its decision valid in cycle c + 21
when the decision port is ready, and c + 22 for the one-beat block that an
early first beat opens and closes. The specification allows c + 24.

Port
----

The port registers each accepted beat and handles it in the next cycle
(stage 1). For a first beat, stage 1 sends the stream and frame to the
register file, which answers in the same cycle with the stream's enable, its
binding and the configuration the block will use, and applies the stream's
commit and frame update at that cycle's edge when the block passes. The port
checks count, QP and level itself and forms the status in the order of the
specification.

Beats of a passing block are numbered by candidate and by beat within the
candidate. A beat below 12 * ``count`` goes to the two lanes with the lane QP
(the block QP for beats 0 to 7, QPc of Cb for beats 8 and 9, QPc of Cr for
beats 10 and 11), the rounding of the candidate's kind and the block's bank.
The chroma QPs are mapped from the block registers, so the mapping follows a
flop. Beside the lanes the port sends the cost unit a slot that names the
candidate and beat, carries the block's QP, chroma QPs and lambda factor on
the block's first beat, and marks the beat that closes the block.

An early first beat is looked up in its own stage 1, like every first beat,
while the port sends a close-only slot for the block it ends. The new block's
first slot follows in the next cycle, and ready is low in that cycle so that
no beat arrives behind it. Every block, passing or not, produces exactly one
close slot, and the cost unit returns exactly one result per close slot.

The port keeps an eight-entry FIFO of closed blocks (header echo and status).
Each cost result is paired with its head, a failed block's result fields are
zeroed, and the decision enters a seven-entry queue behind the output
register. The credit counter starts at eight, falls at each first beat and
rises at each decision taken. Ready is a flop, low when no credit is free and
in the cycle after an early first beat.

Bank claims are counted per bank. A claim is added in the lookup cycle of a
passing block and its release runs down a 15-stage delay line from the cycle
after the block's closing beat, so the port's claim output is high from cycle
f + 2 to c + 16 for a block with first beat f and closing beat c. Cycle f + 1
is covered by the stream's configuration, so the register file's in-use view
is that of the specification.

Lane
----

.. list-table::
   :header-rows: 1

   * - unit
     - stages
   * - ``mrc_md_fwd``
     - row transform with the first shift, column transform with the second
   * - ``mrc_md_quant``
     - QP / 6 and QP mod 6 from a constant table and the low 15 coefficient
       bits times S[q mod 6]; sign correction, offset, shift, skip and sign,
       with the clip limits of the QP; dequantization as one 12 x 7 product
       with a shift, clipped by comparing the level with those limits
   * - ``mrc_md_rate``
     - zigzag order, nonzero and zero-before-last flags, magnitude index,
       escape term and last position; table reads and sums in four groups;
       block total (0 for skip)
   * - ``mrc_md_inv``
     - column transform with clip, row transform, difference and square,
       two stages of the 16-term sum
   * - ``mrc_md_lane``
     - the four units in a row, with the QP, rounding, skip, chroma, bank and
       residual delayed to meet each unit and the rate delayed two cycles to
       meet the distortion

Three clips of the specification can never act on 9-bit residuals (the
forward coefficients lie in -32768 to 32704, a level's magnitude is at most
1,639, and the second inverse stage lies in -1,976 to 1,976), so the lane
truncates there instead, and each place says so. The rate unit reads the
rate tables from the register file without a register of its own.

Cost unit
---------

The cost unit delays each slot by ``MD_LANE_LATENCY`` so that it meets the
lane results of the same beat. It sums per candidate the luma distortion, the
Cb and Cr distortions, the rate of the 24 blocks (none for skip), the
coded-block flags at block number 2b + j and the zero counts. Lambda is formed
from the block's first slot while the first candidate is still in the lanes.
At a candidate's last beat the chroma weights are applied as three 13 x 15
partial products per plane, lambda times R as two halves, and D and J follow
in four more stages. The running best is replaced only by a strictly lower J,
and the first complete candidate of a block always takes it. A close resets
the block, and a block with no complete candidate returns zeros.

Register file
-------------

``mrc_md_regs`` holds the APB slave, the error and enable bits, the drop
counters, the interrupt flop and the bank in-use logic. The address is decoded
in every setup cycle into flops that are not reset, and an access phase seen
while the slave is idle is taken as if its setup had been seen. An access
whose setup cycle fell in reset, or that is held through a reset, therefore
completes as one whose access phase begins in the first cycle after reset.
Read data and the refusal are registered in the first access cycle, and
``apb_pready`` rises in the second. ``mrc_md_regs_stream`` holds each stream's
enable, port, pending commit, last frame and both configurations in flops.
Each port's frame is compared with every stream's last frame in parallel with
the stream select, so the compare stays off the lookup answer's path, and each
stream listens only to the lookup of its bound port. ``mrc_md_regs_tables``
holds the two banks of luma and chroma tables in flops with their reset
values.
