Layout
======

The rate-control engine synthesizes to 565,364 cells (``make synth``), far
past the 40,000 cells that one layout may hold, so ``make pnr`` lays it out
as units. Each unit is synthesized from ``rtl/mrc.f``, placed and routed by
the stock OpenROAD-flow-scripts flow on ASAP7 at 384 MHz (2,604 ps) with
``syn/config.mk`` and ``syn/constraints.sdc``, and its routed netlist is
proved equal to its RTL at the same parameters. ``syn/check_layout.py`` then
reads the reports of every unit and prints the table below. ``make pnr-UNIT``
runs one unit, after the units that it holds as blocks, and
``tools/README.rst`` says which tool runs each step.

A unit passes when every net is routed, the router leaves no violation, no
setup or hold slack is negative at the slow (WC) or fast (BC) corner, and the
equivalence proof passes. ``check_layout.py`` fails a unit whose report,
figure or proof status is missing, or that holds a line it cannot parse.

The mode-decision engine (``mrc_md_top``) is laid out by the same targets
and settings, with its units synthesized from ``rtl/mrc_md.f``. Its units
and results are given under Mode-decision engine below, and ``make pnr-md``
runs them alone, followed by the check.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module and size
     - what it holds
   * - ``mrc_blk``
     - ``mrc_blk``, full
     - the block path with every stage
   * - ``mrc_ctx``
     - ``mrc_ctx``, full
     - the context memory on 14 macros (``fakeram7_64x256``,
       ``fakeram7_256x256``, ``fakeram7_2048x39``)
   * - ``mrc_ledger``
     - ``mrc_ledger``, 1 port, 4 streams, 256 pool entries
     - the ledger with its pool on two ``fakeregfile_128x64`` macros
   * - ``mrc_regs``
     - ``mrc_regs``, full
     - the registers and the shadow RAM (one ``fakeram7_64x256``)
   * - ``mrc_arb``
     - ``mrc_arb``, 16 streams
     - the arbiter with all four ports
   * - ``mrc_alloc``
     - ``mrc_alloc``, full
     - bit allocation with its dividers
   * - ``mrc_fit_queue``
     - ``mrc_fit_queue``, full
     - the fit job queue and its macro
   * - ``mrc_fit_average``, ``mrc_fit_terms``
     - full
     - the front end of the fit
   * - ``mrc_fit_buffer``
     - ``mrc_fit_buffer``, full
     - the fit engine's entry buffer on two macros
   * - ``mrc_fit_zpass``, ``mrc_fit_sigma_pass``, ``mrc_fit_ratio``,
       ``mrc_fit_log``
     - full
     - the passes and the ratio and logarithm of the fit engine
   * - ``mrc_fit_predict``
     - ``mrc_fit_predict``, VOD width (24 bits)
     - the VOD predictor of the fit engine
   * - ``mrc_fit_predict_mad``
     - ``mrc_fit_predict``, MAD width (16 bits)
     - the MAD predictor of the fit engine
   * - ``mrc_fit_divide``
     - ``mrc_div_count`` at the fit engine's widths (30 by 5 bits)
     - the divider of the fit engine's offset
   * - ``mrc_fit_engine``
     - ``mrc_fit_engine``, full
     - the engine's own sequencing and all its parts, with the two
       predictors as blocks from the layouts above
   * - ``mrc_fit``
     - ``mrc_fit``, full (64 streams)
     - the fit's own sequencing, the queue, averages and terms, with the
       engine as a block from the layout above

Two units are reduced because they are past 40,000 cells at full size, a
limit we read on the cells of synthesis. ``mrc_arb`` is laid out at 16
streams. ``mrc_ledger`` at one port and four streams still gave 42,366
cells with its full pool of 384 entries on the RTL before the loop limits,
so its pool is cut to 256 entries,
which keeps the logic of each entry and two of the three macros and gives
33,208 cells. ``mrc_regs`` synthesizes to 40,445 cells at full size, just
past the limit, and is laid out whole.

The engine and its two predictors come to 55,969 cells after synthesis (the
sum of ``mrc_fit_engine``, ``mrc_fit_predict`` and ``mrc_fit_predict_mad`` in
the table below), and ``mrc_fit`` holds the engine. Both are laid out whole at
full size as a hierarchy of blocks instead:

* The two ``mrc_fit_predict`` units are laid out first. Their flow also
  writes an abstract LEF and a timing model for each corner.
* ``mrc_fit_engine`` is synthesized with both predictor instances kept as
  black boxes, one module for each width, and the abstract views stand for
  them in its layout. What is left is 32,411 cells.
* ``mrc_fit`` is synthesized with the engine as a black box (17,607
  cells) and takes the engine's own abstract views in the same way.

The parts of both are also laid out as units of their own, so that a
failure points at its module.

``syn/block_views.py`` copies the views under the names the boxes have in the
netlist. The equivalence proof of a unit compares its blocks at their pins, so
each predictor and the engine are proved in their own layouts, and the unit
that holds them proves the rest. Timing across a block boundary is signed off
against the block's timing model.

What is not laid out:

* The reset synchronizer and wiring of ``mrc_top``.
* Paths between units. They are timed against the port delays of the SDC
  (30% of the period on each side), not against the unit at the other end.
* The GDS of a unit that holds blocks has no geometry inside the blocks. The
  blocks' GDS stays in their own flow folders and is not merged.

Settings
--------

Every unit takes the same ``config.mk`` and SDC. A setting for some units is
keyed on the unit's top module in ``config.mk``, with its reason beside it.

* Floorplan. Core utilization is 40% (38% for ``mrc_fit``, see below) with
  an aspect ratio of 1, placement density 0.60 and a macro halo of 2 um.
* Corners. Timing is signed off at the slow (WC) and fast (BC) corners of the
  platform. The fakeram and fakeregfile macros have one Liberty file each,
  which both corners read.
* Port delays. Every input and output has a maximum delay of 30% of the
  period and a minimum of 5% (inputs) or 2% (outputs), because the pipelines,
  entropy coders and host sit on the same clock outside the block.
* Reset. Before placement ``rst_n`` is a false path, because its net is not
  yet buffered. A hook (``syn/time_reset.tcl``) takes the exception back
  before clock tree synthesis, so recovery and removal are signed off with
  the data paths. It is the only timing exception.
* Register-file macros. ``fakeregfile_128x64`` has all of its 200-odd signal
  pins on one 33.6 um edge. Left to the macro placer, such macros were set
  side by side with 2.4 um between the pin edge of one and the back of the
  next, and the router left 455 violations in the ledger and 410 in the fit
  queue, over two placement seeds each. In every unit that holds them they
  are now placed by ``syn/macro_place.tcl`` instead, stacked edge to edge in
  a column against the right side of the core with the pins facing the
  cells, and in a mirrored second column on the left when one column is not
  enough. No pin edge faces another macro, and the rows are cut 6 um back
  from every macro edge (``MACRO_ROWS_HALO_X``) so that the pins fan out
  before they reach the cells. The ledger and the fit queue now route
  without a violation. The ledger with its full pool of 384 entries on three
  macros routed clean in the same way (``make pnr-mrc_ledger
  PNR_PARAMS_mrc_ledger='NUM_PORTS=1 NUM_STREAMS=4'``, setup +350.0 and
  +736.0 ps, hold +49.5 and +26.9 ps at WC and BC, proved equal).
* Pin edge of the macro in ``mrc_fit``. The supply rails of
  ``fakeregfile_128x64`` start 48 nm inside its pin edge on M4. With the core
  that the current RTL gives ``mrc_fit``, an M5 track ran 2 nm inside that
  edge, and the router took 127 of the macro's pins up to M5 on it. Each such
  via comes within 23 nm of a rail on M4, below the 24 nm spacing, and the
  router left 311 violations along the pin edge (127 metal spacing, 76 shorts,
  101 end-of-line and corner spacing on M4, 7 cut spacing on V4 and V5). For
  ``mrc_fit`` only, ``MACRO_PIN_TRACK_OFFSET`` (0.016 um) makes
  ``macro_place.tcl`` move the column toward the cells by less than one M5
  pitch, so that the nearest M5 track runs 16 nm outside the pin edge. A via
  on that track stays clear of the rails, and the unit routes without a
  violation. The script finds that track from the core edge of each run, so
  the setting holds when the core size changes.
* Utilization of ``mrc_fit``. At 40% and at 43% the queue macro sat where
  M4 wires end within the spacing of its supply rails at the pin edge, and
  the router left violations there (end-of-line and metal spacing on M4, 3 of
  them at 43% on the RTL before the HGOP split's shorter divides). At 38%
  the macro sits off that
  alignment and the unit routes without a violation.
* Blocks. A block routes no higher than the layer of its supply pins, so
  that the unit that holds it can reach those pins with straps on the layer
  above. The predictors take the platform's supply grid for blocks, with pins
  on M5, and route up to M5. The engine routes up to M6, and its grid
  (``syn/pdn_blocks.tcl``) is the platform's grid with M6 straps over the
  predictors and M6 pins of its own. ``mrc_fit`` takes the same script, which
  adds M7 straps over the engine.
* Hold in ``mrc_fit``. Its clock tree is about 350 ps deep, because it is
  balanced with the tree inside the engine, while its inputs arrive 130 ps
  after the clock edge at the port. Some 2,300 input paths then missed hold,
  the flow's hold repair stopped at its limit on buffers, and the routed unit
  missed hold by 194 ps (WC) and 58.5 ps (BC) on the RTL before the loop
  limits. A hook after clock tree
  synthesis (``syn/hold_repair.tcl``) repairs hold again with a higher limit.
  The unit then carries about 17,100 hold buffers in the last run (5,666
  from the flow's repair and 8,471 from the hook after clock tree synthesis,
  and 2,965 from the repair after global routing), which a layout of the
  whole design, where
  these inputs come from registers on the same tree, would not need.
* Sign-off figures. A hook (``syn/signoff_report.tcl``) writes the worst
  setup and hold slack at each corner and the number of nets of two or more
  pins that have no wire.

Results
-------

Each row is the unit's ``make pnr-UNIT`` printed by ``make pnr-check``,
which passed for every unit. The rows of ``mrc_alloc``, ``mrc_fit_divide``,
both predictors, ``mrc_fit_engine`` and ``mrc_fit`` are from runs on the RTL
of this tree. The other thirteen units were laid out on the RTL before the
HGOP split's shorter divides, which changed none of their files.
Slack is the worst of the routed layout in ps. Cells are counted after
synthesis, for ``mrc_fit_engine`` and ``mrc_fit`` without their blocks.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - cells
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - result
   * - ``mrc_blk``
     - full
     - 30,628
     - 319.1
     - 927.7
     - 39.7
     - 29.4
     - pass
   * - ``mrc_ctx``
     - full, 14 macros
     - 5,896
     - 912.8
     - 985.0
     - 51.0
     - 38.8
     - pass
   * - ``mrc_ledger``
     - 1 port, 4 streams, 256 entries, 2 macros
     - 33,208
     - 410.3
     - 851.9
     - 44.6
     - 30.5
     - pass
   * - ``mrc_regs``
     - full, 1 macro
     - 40,445
     - 805.0
     - 946.7
     - 45.0
     - 13.3
     - pass
   * - ``mrc_arb``
     - 16 streams
     - 35,301
     - 366.3
     - 714.5
     - 21.4
     - 24.5
     - pass
   * - ``mrc_alloc``
     - full
     - 22,760
     - 421.7
     - 972.5
     - 26.0
     - 32.5
     - pass
   * - ``mrc_fit_queue``
     - full, 1 macro
     - 5,614
     - 713.5
     - 885.9
     - 20.4
     - 35.2
     - pass
   * - ``mrc_fit_average``
     - full
     - 1,712
     - 929.1
     - 1384.0
     - 59.4
     - 37.0
     - pass
   * - ``mrc_fit_terms``
     - full
     - 5,888
     - 595.5
     - 1625.2
     - 75.7
     - 32.7
     - pass
   * - ``mrc_fit_buffer``
     - full, 2 macros
     - 388
     - 1553.5
     - 1692.0
     - 31.1
     - 35.7
     - pass
   * - ``mrc_fit_zpass``
     - full
     - 7,278
     - 341.7
     - 1118.7
     - 69.6
     - 31.2
     - pass
   * - ``mrc_fit_sigma_pass``
     - full
     - 8,356
     - 467.7
     - 1181.5
     - 62.2
     - 27.2
     - pass
   * - ``mrc_fit_predict``
     - VOD width
     - 13,775
     - 379.5
     - 1513.7
     - 68.2
     - 31.7
     - pass
   * - ``mrc_fit_predict_mad``
     - MAD width
     - 9,783
     - 419.0
     - 1521.3
     - 65.0
     - 29.4
     - pass
   * - ``mrc_fit_ratio``
     - full
     - 2,214
     - 503.1
     - 1455.7
     - 66.5
     - 35.2
     - pass
   * - ``mrc_fit_log``
     - full
     - 1,629
     - 602.7
     - 1222.0
     - 60.8
     - 37.1
     - pass
   * - ``mrc_fit_divide``
     - 30 by 5 bits
     - 2,764
     - 639.4
     - 1404.6
     - 69.3
     - 35.6
     - pass
   * - ``mrc_fit_engine``
     - full, 2 blocks, 2 macros
     - 32,411
     - 140.1
     - 1054.5
     - 25.5
     - 28.8
     - pass
   * - ``mrc_fit``
     - full, 1 block, 1 macro
     - 17,607
     - 209.5
     - 1069.1
     - 38.8
     - 32.0
     - pass

Every unit passes. For ``mrc_alloc``, ``mrc_regs``, the predictors,
``mrc_fit_engine`` and ``mrc_fit``, the equivalence reference holds an x (a
constant x, or a read that can pass the end of an array), so their proofs
let such an x take any value.

The ``mrc_fit_ratio`` row is at the unit's default ``ROUND`` of 0, the form
that the predictors use. The engine's own ratio unit rounds (``ROUND`` = 1),
and that form is laid out inside ``mrc_fit_engine``.

Mode-decision engine
--------------------

The engine holds four ports, each with its own two lanes and cost unit, and
one register file. We lay out one unit of each kind. The four ports differ
only in ``PORT_INDEX``, which no logic reads (it is checked at elaboration),
so one layout stands for every instance of its kind.

.. list-table::
   :header-rows: 1

   * - unit
     - module and size
     - what it holds
   * - ``mrc_md_lane``
     - ``mrc_md_lane``, full
     - the forward transform, quantizer, rate estimate, inverse transform
       and squared error of one lane
   * - ``mrc_md_port``
     - ``mrc_md_port``, full (4 ports, 64 streams)
     - the beat port with its two ``mrc_fifo`` queues
   * - ``mrc_md_cost``
     - ``mrc_md_cost``, full
     - the cost of every candidate and the best of each closed block
   * - ``mrc_md_regs``
     - ``mrc_md_regs``, 4 ports, 16 streams
     - the APB registers, the stream configurations with the port lookups,
       both rate-table banks, the error bits, drop counters and interrupt

The register file is reduced. At the shipped 4 ports and 64 streams it
synthesizes to 98,698 cells (``make synth UNIT=mrc_md_regs``). Its
per-stream part ``mrc_md_regs_stream`` alone gives 85,297 cells (``make
synth UNIT=mrc_md_regs_stream``), so laying the file out as its parts would
still leave one part past 40,000 cells. It is laid out whole at 16 streams
instead, which keeps the rate tables, the APB decode and all four lookup
ports at full size and cuts only the number of streams. At 24 streams it
gives 43,543 cells (``make synth UNIT=mrc_md_regs
SYNTH_PARAMS=NUM_STREAMS=24``).

The lane synthesizes to 39,446 cells (``make synth UNIT=mrc_md_lane``), just
inside the limit, and is laid out at full size.

The engine's units take ``config.mk`` with no setting of their own. Each
routed without a violation and met timing at both corners on its first run.

The table was measured in the same way, each row by its unit's ``make
pnr-UNIT`` on the RTL of this tree (the lane and the port) or by the whole
``make -j4 pnr-md NUM_CORES=2`` (the cost unit and the register file, whose
RTL has not changed since), and printed by ``make pnr-check``. Slack is the
worst of the routed layout in ps, and cells are counted after synthesis. Each
die is square, and the table gives its side.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - cells
     - die (um)
     - setup WC
     - setup BC
     - hold WC
     - hold BC
     - DRC
     - equivalence
   * - ``mrc_md_lane``
     - full
     - 39,446
     - 120.6
     - 537.6
     - 1222.6
     - 56.5
     - 34.5
     - 0
     - pass
   * - ``mrc_md_port``
     - full
     - 9,968
     - 64.6
     - 813.8
     - 950.3
     - 13.3
     - 26.1
     - 0
     - pass
   * - ``mrc_md_cost``
     - full
     - 10,303
     - 64.1
     - 400.2
     - 1529.8
     - 50.7
     - 24.4
     - 0
     - pass
   * - ``mrc_md_regs``
     - 4 ports, 16 streams
     - 30,305
     - 112.4
     - 206.7
     - 632.3
     - 82.1
     - 36.5
     - 0
     - pass

Every unit routes every net and passes. For ``mrc_md_port``, ``mrc_md_cost``
and ``mrc_md_regs`` the equivalence reference holds a constant x, so their
proofs let it take any value, as for the units above.

What is not laid out of the engine:

* The reset synchronizer and wiring of ``mrc_md_top``.
* Three of the four ports, seven of the eight lanes and three of the four
  cost units, which are copies of the units laid out.
* Paths between units, such as the rate tables that the register file drives
  into all eight lanes. They are timed against the port delays of the SDC.

Known limits
------------

* A block is timed in its own layout against the port delays of the SDC, and
  the unit that holds it times the paths to and from its pins against its
  timing model. Neither sees the other's wires, so paths that cross a block
  boundary are signed off with the model's figures only.
* ``mrc_fit_engine`` and ``mrc_fit`` hold more than 40,000 cells after
  routing (tap cells and buffers of the layout included), though each
  synthesizes to far fewer (50,980 and 45,480 cells after routing in
  ``make pnr-check``). About 17,100 of the cells of ``mrc_fit`` are the hold
  buffers described under Settings.
* ``mrc_regs`` synthesizes to 40,445 cells, past the 40,000 of one layout,
  and is laid out whole (55,372 cells after routing).
* ``mrc_md_lane`` holds more than 40,000 cells after routing (46,056
  in ``make pnr-check``), though it synthesizes to 39,446.
* ``mrc_md_regs`` is laid out at 16 of its 64 streams, so the storage and
  lookup of the other 48 streams are signed off by no layout.
* The ledger is laid out with 256 of its 384 pool entries, so its third
  macro and a third of its entries are signed off only by the run named
  under Settings, not by ``make pnr``.
