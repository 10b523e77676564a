Minnow-MD verification
======================

Coverage
--------

``make coverage`` builds the engine's top-level testbench (``mrc_md_tb``)
once with Verilator, beside the rate-control testbench and with the same
flags and optimization, runs every line of ``dv/tests/md_list`` on that
build and merges the data with ``verilator_coverage``. The engine's figures
are checked apart from those of the rate-control engine, with its own list,
known issues (those of the simulator), exclusions and cover points, and the
report is written to ``build/coverage/md/report/report.txt``. The target is
the specification's 90% of the lines and of the branches, taken on the
engine's totals, and ``make coverage`` fails when either engine misses it. It
fails as well on an unhit cover point, on a test that fails and is not a known
issue, on a listed test that left no data, on an exclusion that no longer
matches its line and on an excluded point that is hit.

We count the points of the files of ``rtl/mrc_md.f``. The shared leaves
``mrc_fifo.sv`` and ``mrc_reset_sync.sv`` count with the engine, from the
engine's own instances. The rate-control figures come from the rate-control
data alone, so no point counts in both reports and the rate-control figures
do not change. A module belongs to the unit whose instance tree reaches it, so
the two FIFOs count with ``mrc_md_port`` and the reset synchronizer with the
top. Each port is built with its own ``PORT_INDEX``, so every point of
``mrc_md_port`` is counted once per port. Verilator gives no point to a
function of a package, so the chroma mapping ``md_chroma_qp`` of
``mrc_md_pkg`` has no line or branch figure, and its bends are measured by
the cover points below.

In this build ``random_init`` starts from zeros instead of a random state.
A random state before reset runs the clip arms of the inverse transform at the
first clock edge, which no input reaches, and they would count as hit. The
simulator's run of ``make test-md-top`` keeps the random start.

Cover points
~~~~~~~~~~~~

The covergroups are in ``dv/tb/md/md_tb_coverage.svh``. A monitor of its own
follows the ports from the edge where the engine leaves reset. It keeps each
accepted block, with its header, the kind and side bits of each candidate and
the residual of every beat, until the block's decision is taken, and then
samples the decision. The ports do not show the chroma offsets a block uses or
whether it applied a commit, so these two are read from the register file's
lookup answer in the cycle after the first beat. That read is left out of a
gate-level build.

.. list-table::
   :header-rows: 1

   * - covergroup
     - sampled
     - bins
   * - ``cg_status``
     - every decision taken
     - OK, FORMAT, DISABLED, WRONG_PORT, BAD_COUNT, BAD_QP and BAD_LEVEL
   * - ``cg_block``
     - every OK decision
     - candidate counts 1, 4 and 8, QP 0 and 51, and the winner's kind
       (intra, inter, skip)
   * - ``cg_candidate``
     - each candidate of an OK decision
     - intra, inter and skip
   * - ``cg_chroma``
     - Cb and Cr of every OK decision
     - QP plus offset below 0 (clipped to 0), 0 to 29, 30 to 43, 44 to 57
       and above 57 (clipped to 57), crossed with the plane
   * - ``cg_tie``
     - an OK decision with a later candidate tied with the winner
     - winner 0, and winner 1 to 6
   * - ``cg_commit``
     - a pending commit applied by a first beat
     - a first beat that opens a block, and an early first beat
   * - ``cg_bank_refusal``
     - a rate-table write refused with ``apb_pslverr``
     - bank 0 and 1 crossed with the luma and chroma sets
   * - ``cg_credits_zero``
     - every cycle that starts with no credit free on a port
     - each port crossed with a beat offered or none

A tie is counted when a later candidate is a copy of the winner (same kind,
side bits and residual), which gives it the same cost. Two different
candidates of equal cost are not detected, so the bins count only ties by
copy. A table write to a listed address can be refused only because its bank
is in use, so every refused write there counts as a bank refusal.

Coverage tests
~~~~~~~~~~~~~~

The tests below (``dv/tests/cases/md_tests_coverage.svh``) reach points that
the other tests leave to some ports only. Like every test they compare each
decision with the model, and the checks they add are listed with them. Both
pass in the simulator and in the coverage build.

.. list-table::
   :header-rows: 1

   * - test
     - what it reaches and checks
   * - ``md_coverage_framing``
     - on every port a one-beat block with a legal header (FORMAT), one of a
       disabled stream and one of QP 52, a block whose candidate 1 or 7 is of
       the unused kind (FORMAT), a block cut by an early first beat that is
       also a last beat (both FORMAT), and a legal block after them. Each
       status and port is checked, and each block must have exactly one
       decision.
   * - ``md_coverage_credits``
     - on each port in turn seven blocks and a one-beat block with the
       decision ready low, then 60 idle cycles, so that the ready rule is
       checked at zero credits with no beat offered. The port must spend at
       least 60 cycles with no credit free, and the eight decisions and one
       more block must come afterwards.

Exclusions
~~~~~~~~~~

``dv/coverage/md_exclusions`` gives each excluded point with its source line
and reason. An exclusion may name the function that holds its line when the
same text recurs in the file.

* The constant functions ``split_table`` of ``mrc_md_quant`` and
  ``rate_set_reset`` of ``mrc_md_regs_tables`` run only at elaboration, to
  build a local parameter. Their body and loop line are excluded (four line
  points).
* The ``default`` arm of ``cfg_update`` in ``mrc_md_regs_stream``. A shadow
  write reaches it only for words 1 to 5, because word 0 is ``STREAM_CTRL``
  and offsets 0x18 and 0x1C are unlisted, so they are never written.
* The two clip arms of the first stage of ``mrc_md_inv``. A dequantized value
  exceeds its coefficient by less than one quantizer step, at most 7296 at
  QP 51. A column sum is then within 64 * 2^15 + 247 * 7296 in magnitude, and
  the shifted value within about 30,450, for any residual, QP and rounding.

No cover bin is excluded.

Results
~~~~~~~

The figures below are from ``make coverage`` on the current tree
(``build/coverage/md/report/report.txt``). It passed. All 25 tests of the list
reached their end and passed, and all 61 cover bins were hit.

.. list-table::
   :header-rows: 1

   * - unit
     - line
     - branch
   * - ``mrc_md_port``
     - 100.0% (186/186)
     - 100.0% (312/312)
   * - ``mrc_md_lane``
     - 100.0% (87/87)
     - 100.0% (72/72)
   * - ``mrc_md_cost``
     - 100.0% (25/25)
     - 100.0% (42/42)
   * - ``mrc_md_regs``
     - 100.0% (68/68)
     - 100.0% (80/80)
   * - top
     - 100.0% (1/1)
     - 100.0% (2/2)
   * - total
     - 100.0% (367/367)
     - 100.0% (508/508)

The seven excluded points are not in these counts. The engine's part of
``make coverage`` at ``JOBS=4`` took 305 s to build (827 s of CPU) and 22 s to
run the tests (65 s of CPU), on a machine shared with other jobs.
