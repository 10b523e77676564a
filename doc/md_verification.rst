Minnow-MD verification
======================

We verify ``mrc_md_top`` at its ports against the bit-exact C reference model
(``dv/model/mrc_md_model.c``), which the testbench calls through DPI-C. The
model, the testbench and the tests were written from the Minnow-MD interface
specification alone, by engineers who did not read the RTL. Where the text
left a choice open, the model's reading is listed below, and the RTL follows
the same reading.

Testbench
---------

The testbench (``dv/tb/md``) is module-based SystemVerilog with tasks. One
process runs every clock edge, reports the handshakes of the cycle that ended
to the model in the specification's order (APB accesses by the first cycle of
their access phase, then accepted beats), checks the outputs and then drives
the next cycle. Tests queue work for it through the task interface in
``md_tb_api.svh``.

* Beats. Each port has a queue of blocks and sends them back to back, with
  optional random idle cycles. A block describes its header, its candidates'
  kinds and side bits, a residual pattern per candidate (random, flat, edges,
  +255, -256, mixed, zero, sparse or explicit samples) and the framing faults
  to inject (an early first beat, ``last`` on another beat, the unused kind,
  beats outside a block).
* Decisions. Every decision is compared field by field, in port order, with
  the model's next decision of that port. Every accepted first beat must get
  exactly one decision, and none may arrive unasked.
* Flow control. ``md_pipe_beat_ready`` is checked every cycle against the
  specification's rule from the testbench's own credit count. The latency from
  the closing beat to decision valid is measured on every decision whose
  decision port was ready throughout, and the beat rate per port is counted.
* APB. Every access is checked for exactly one wait state, and its PSLVERR and
  read data are compared with the model. ``md_host_irq`` is compared with the
  model every cycle.
* Reset. Every ready and valid output and ``apb_pready`` must be low while the
  engine is in reset. A reset in mid-traffic resets the model and drops the
  decisions of blocks in flight.
* Recording. A test can record the decisions of a run and compare them with
  another run's, stream by stream.

Tests
-----

Every test is in ``dv/tests/md_list`` with a fixed seed and runs in
``make test-md-top``.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``smoke``
     - a few blocks on one port with the reset configuration
   * - ``full_load``
     - four ports at one beat per cycle, four candidates per block, 64
       streams, decision ports ready; latency at most 24 and the beat rate
   * - ``one_and_eight``
     - back-to-back blocks of one candidate and of eight, beat rate
   * - ``qp_sweep``
     - every QP 0 to 51 with chroma offsets -12, 0 and 12
   * - ``skip_vs_coded``
     - one prediction sent as inter and as skip at QPs where each wins, and
       both outcomes seen
   * - ``identical_candidates``
     - ties go to the lower candidate index
   * - ``backpressure``
     - random decision backpressure until every port runs out of credits
   * - ``random_init``
     - traffic after a start from a random state
   * - ``reset_mid_block``, ``reset_apb_straddle``
     - reset in mid-block under traffic, with an APB access and a first beat
       in the first cycle after it, and an access whose setup cycle fell in
       reset
   * - ``md_regs_header``
     - every register of ``sw/include/mrc_md_regs.h`` at its reset value and
       unlisted addresses refused
   * - ``md_errors``
     - every header status and its precedence, every FORMAT case, error bits,
       W1C meetings, ``md_host_irq`` and drop counts
   * - ``md_early_last``
     - an early first beat that is also last, both blocks FORMAT, on one
       stream and on two, with a clear of ``ERR_STATUS_LO`` completing in
       c + 1 or c + 2 and the register read in c + 6
   * - ``md_apb_rules``
     - unlisted and read-only addresses, refused port and chroma writes, byte
       strobes on tables
   * - ``md_meetings``
     - enable, disable, commit and shadow writes one cycle either side of a
       first beat
   * - ``md_commit_frames``
     - commits under traffic landing at the next frame, and wrong-port,
       bad-header and FORMAT blocks of a stream with a commit pending
   * - ``md_bank_drain``
     - table writes swept across the end of a bank's hold after a switch
   * - ``md_stuck_bank``
     - an idle stream holding both banks until it is disabled
   * - ``md_isolation``
     - stream 5 reconfigured, moved to the other bank, fed bad headers,
       wrong-port blocks and framing faults, and every other stream's
       decisions equal to a run without these events
   * - ``md_random_mix``
     - four ports and 64 streams with random counts, kinds, residuals, QPs,
       backpressure and beat gaps, and at low rates header and framing
       faults, bursts of one-beat blocks, shadow writes and commits, enable
       changes timed against first beats, table writes to the free bank and
       bank moves, unlisted and read-only writes, W1C and drop-count clears
       and resets, then a drop count driven to saturation
   * - ``md_random_config``
     - random per-stream configurations and tables at full rate, latency and
       beat rate as in ``full_load``
   * - ``md_coverage_framing``, ``md_coverage_credits``
     - one-beat blocks, unused kinds and early last beats on every port, and
       every port held at zero credits and recovering

The lane has a testbench of its own (``dv/unit/md_lane``, ``make
test-bench-md_lane``), which compares every output of ``mrc_md_lane`` with
the model's 4x4 functions: every QP and four roundings, full-scale,
alternating and impulse blocks, skips, random gaps, resets in flight and
tables rewritten under traffic.

Readings of the specification
-----------------------------

* A block whose header fails uses no configuration, so it claims no bank.
  A FORMAT block claims its bank.
* Enabling clears the frame index only on a change from disabled to enabled,
  so a write of ``enable`` and ``commit`` to a running stream keeps its frame.
* A STREAM_CTRL write that disables an enabled stream and changes its port in
  one write is refused, as step 1 of the write order reads.
* A table write with no strobe set to a bank in use is still refused.
* Bits 31:16 of the Tcbf word read 0.

Coverage
--------

``make coverage`` builds the engine's top-level testbench (``mrc_md_tb``)
once with Verilator in its part ``coverage-md``, which runs beside the
rate-control part with the same flags and optimization. It runs every line of
``dv/tests/md_list`` on that build and merges the data with
``verilator_coverage``. The engine's figures
are checked apart from those of the rate-control engine, with its own list,
known issues (those of the simulator), exclusions and cover points, and the
report is written to ``build/coverage-md/report/report.txt``. The target is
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
(``build/coverage-md/report/report.txt``). It passed. All 26 tests of the list
reached their end and passed, and all 61 cover bins were hit. The four points
missed are in the quantizer's clip-table function, a constant function that
runs only at elaboration.

.. list-table::
   :header-rows: 1

   * - unit
     - line
     - branch
   * - ``mrc_md_port``
     - 100.0% (186/186)
     - 100.0% (312/312)
   * - ``mrc_md_lane``
     - 97.8% (87/89)
     - 97.4% (74/76)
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
     - 99.5% (367/369)
     - 99.6% (510/512)

The seven excluded points are not in these counts.

Not yet checked
---------------

* No reduced build (fewer streams or ports) is simulated, so a stream index
  of ``NUM_STREAMS`` or more and a port field of ``NUM_PORTS`` or more are
  checked only by proofs of mutant rows (``dv/mutants/README.rst``).
* Same-cycle meetings are placed by construction in ``md_meetings`` and
  ``md_bank_drain``, and hit at random elsewhere.
* A tie is counted by the cover points only between identical candidates.
* In ``md_early_last`` the case with the clear in c + 1 gives the same read
  whether the one-beat block sets its bit in c + 1 or in c + 2, so only the
  c + 2 case tells the two apart.
