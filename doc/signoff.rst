Sign-off and long runs
======================

Besides ``make ci``, a release is measured by runs that take too long or
too much memory for CI. Synthesis, layout and the gate-level check use the
OpenROAD flow scripts named by ``FLOW_HOME`` with the ASAP7 platform, one
configuration (``syn/config.mk``) and one set of constraints
(``syn/constraints.sdc``). The acceptance runs and sweeps use the
top-level, end-to-end, switching and Doppler testbenches of ``make test``
with larger sizes, more seeds or every site. Their results are in the
README, and what failed or was not run is in ``doc/known_issues.rst``.

Synthesis
---------

``make synth`` synthesizes every unit alone as top with the same port
constraints (35 % of the period for inputs and outputs), runs slow-corner
timing on data pins before placement, and prints one summary with each
unit's cells by kind (multipliers, adders, flops, flop memories, constant
tables, macros). ``make synth-prs_<unit>`` runs one unit. Hold is not
checked before placement.

A unit is timed by the flow's OpenROAD step, after ``repair_design
-pre_placement`` has buffered its high-fanout nets.

Lean timing
~~~~~~~~~~~

The designs named in ``SYNTH_LEAN`` (the whole block by default) are timed
instead by OpenSTA alone on the netlist (``syn/sta_block.tcl``), because
the flow's timing step needs more memory than the machine has for them.
The script reads the slow-corner and macro libraries, the netlist and
``syn/constraints.sdc``, repairs nothing, and reports slack and TNS per
clock, the worst paths ending in each unit and the worst path into each
unit from a register or macro of another. Its nets keep their synthesized
fanout, so its slack is not directly comparable with that of a flow run.

Buffered timing
~~~~~~~~~~~~~~~

A lean design that is also named in ``SYNTH_BUFFERED`` is timed by the same
script under OpenROAD, which reads the cell views as well, links the
netlist with its hierarchy and runs ``repair_design -pre_placement`` once
the cells are counted. That step inserts buffers and sizes drivers until
every net meets the libraries' limits, which are a transition of 320 ps and
the maximum capacitance of each pin. Only pin capacitance is modeled.
Nothing is placed and the ASAP7 libraries carry no wire-load model, so
wires have neither resistance nor capacitance, and no fanout limit is set.
The step does not run ``repair_timing``, keeps the clocks ideal and leaves
the resets untimed. Its slack therefore lacks every wire delay and every
timing repair of a placed design. The report gives the cell count after
repair, and the table below gives the count before it.

Every step runs under an address-space cap of ``SYNTH_MEMORY`` GB (16 by
default), so that a run which outgrows the machine is the one stopped.

Results by unit
~~~~~~~~~~~~~~~

The table gives each unit's figures from ``make synth-prs_<unit>`` on the
current RTL, except ``prs_rfft``, which comes from ``make
synth-prs_rfft-parts`` (see below).

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm\ :sup:`2`)
     - Worst slack core_clk (ps)
     - Worst path
   * - ``prs_ingress``
     - 16,729
     - 2,582
     - +766.0 (ing_clk +1,556.2)
     - abort input to the abort reason register
   * - ``prs_dfe``
     - 324,377 (461,483 before the polyphase filters)
     - 43,553 (60,883 before)
     - +517.6
     - data input to the interference detector
   * - ``prs_rfft``
     - 897,399 (934,278 after ``repair_design``), in parts
     - 215,286
     - +282.4 buffered, with ``make synth-prs_rfft-parts SYNTH_MEMORY=9``
       (+80.2 on the earlier tree, whole)
     - row select of the reorder RAM (``read_row_q``) through its SECDED
       decoder into ``ram_corr_q``, 45 cells deep
   * - ``prs_cube_wr``
     - 26,516
     - 5,147
     - +151.1
     - range FFT data input to the exponent address
   * - ``prs_dfft``
     - 1,413,181 (1,436,014 after ``repair_design``)
     - 298,921
     - +189.3 buffered, with ``SYNTH_LEAN=prs_dfft SYNTH_BUFFERED=prs_dfft
       SYNTH_MEMORY=9`` (-213.0 before the RAM read reports were registered
       ahead of ``u_ecc_hold``)
     - read data of the write-buffer macro (218 ps) through its SECDED
       decoder (about 920 ps) and the OR of the 124 read flags into the
       load enable of ``read_tag_q``
   * - ``prs_cfar``
     - 347,309 (368,047 after ``repair_design``)
     - 88,102
     - +111.4 buffered, with ``SYNTH_LEAN=prs_cfar SYNTH_BUFFERED=prs_cfar
       SYNTH_MEMORY=9`` (+177.0 before the detection FIFO frame queue,
       +10.2 before the input register slice)
     - ``u_band`` detection valid register to the read enable of a band
       line macro
   * - ``prs_angle``
     - 1,475,639 (1,519,567 after ``repair_design``)
     - 230,746
     - +208.8 buffered, with ``SYNTH_LEAN=prs_angle SYNTH_BUFFERED=prs_angle
       SYNTH_MEMORY=9`` (+13.5 before the calibration gains were registered
       ahead of the product), register to register +325.3
     - ``cfar_angle_data`` input through the input ready logic to the
       ``angle_cfar_ready`` output, 273 ps of logic between the two port
       budgets
   * - ``prs_post``
     - 70,158
     - 10,798
     - +106.7 (+3.2 before the abort broadcast was registered on entry)
     - ``axi_post_wrsp`` input to the write data of the record buffer macro
   * - ``prs_axi``
     - 45,432 (47,621 before the registered request stage)
     - 10,380
     - +19.6 (-45.4 before)
     - write ID pending register to the in-flight count
   * - ``prs_seq``
     - 63,620 (61,275 before the frame-start register)
     - 23,078
     - +176.7 (-53.5 before)
     - frame-start request input through the commit accept to the band
       table check register
   * - ``prs_safe_regs``
     - 11,258
     - 1,506
     - +195.2 (+28.1 before the APB checks moved to the setup phase)
     - ``apb_paddr`` to ``apb_pslverr``

Yosys cannot map ``prs_rfft`` whole on this machine. ``make synth-prs_rfft
SYNTH_LEAN=prs_rfft SYNTH_BUFFERED=prs_rfft`` stopped in the technology
mapping at the address-space cap three times on the current RTL: at 9 GB
(8.9 GB peak), at ``SYNTH_MEMORY=14`` (14.0 GB peak after 12 minutes) and
at ``SYNTH_MEMORY=17`` (17.2 GB peak after 6 minutes). ``make
synth-prs_rfft-parts`` therefore synthesizes the unit in two runs with the
flow settings of the unit runs. One range pipeline (``prs_rfft_sdf``, the
same module in all four lanes) is synthesized alone, and the rest of the
unit is synthesized flat with the four pipelines as black boxes. The two
netlists are joined into one hierarchical netlist of the whole unit
(``prs_rfft/parts/1_2_yosys.v`` under the synthesis results), which is
timed as a buffered lean design with the paths between its parts. Only the
mapping is split, so every path of the unit is timed, the paths between
the pipelines and the rest included. No logic is optimized across the
ports of a pipeline, which a run of the whole unit could do.

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Worst slack core_clk (ps)
   * - one pipeline (4 in the unit)
     - 206,348, of which 8 twiddle rotators 14,729 to 18,356 each
     - +473.5 (twiddle rotator of slot 4, ``cos_q`` to ``low_q``)
   * - rest of the unit
     - 72,007
     - +282.4

The worst path from the rest of the unit into a pipeline has +701.5 ps
(``stage_d_valid_q`` to the slot 1 ``pop_index_q``), and every path from a
pipeline into the rest of the unit has at least the +282.4 ps of the unit.
With ``SYNTH_MEMORY=9``, the pipeline took 8 minutes to synthesize (367 CPU
seconds, 4.9 GB peak), the rest 3 minutes (105 CPU seconds, 0.9 GB peak)
and the buffered timing about 18 minutes (4.3 GB). The whole unit of the earlier tree (before the delay
lines dropped their stored valid, start and size bits and read ahead into
registers) had 901,029 cells and +80.2 ps.

Before the corrected and uncorrectable flags of ``prs_angle`` and their
information were registered ahead of the merge, the unit failed by 30.4 ps
(TNS -127.5 ps, 9 endpoints) on the path from a vector RAM macro through
its SECDED decoder into the stage 1 counts of ``u_ecc_merge``. That path now
has a register of its own at its end, and the worst path into
``u_ecc_merge`` has +1,010.3 ps. The 4,744.0 ps the earlier tree failed by
with no net buffered was the missing buffer tree of one vector RAM
read-address bit with 192 loads. The unbuffered timing was not run again.

On one core of the shared machine, synthesis of ``prs_angle`` took 35
minutes (3.3 GB peak) and its buffered timing 20 minutes, and synthesis of
``prs_dfft`` took 25 minutes (2.9 GB peak) and its buffered timing 19
minutes.

Whole block
~~~~~~~~~~~

The paths between units are timed by ``make synth-prs_top-stitched``. It
synthesizes the glue of ``prs_top`` with the units as black boxes, takes
each unit's own netlist from ``make synth-prs_<unit>``, that of
``prs_rfft`` from ``make synth-prs_rfft-parts`` (or the file named by
``STITCH_NETLIST_<unit>``), prefixes its module names with the unit
name and cuts it in OpenSTA to its interface logic: every cone from an
input port to the first register or macro and from the last register or
macro to an output port, with two more cell levels of fan-in behind those
cones and every load on a kept net. Every path between two units lies in
that logic. The stitched block is buffered by ``repair_design
-pre_placement`` as the unit runs are (``STITCH_BUFFERED=1``) and timed at
the slow corner with ``syn/constraints.sdc``. Clocks are ideal, resets are
untimed, and only setup is checked. ``STITCH_UNITS`` leaves units out,
and ``STITCH_CUT=0`` times the whole netlists.

The block has not been timed with ``prs_rfft``. The run prepared for it
takes the netlists in the table below. Those made before a size-parameter
commit of their unit (``MAX_DOP_LOG2``, ``MAC_LANES`` and ``MAX_BEAMS``,
the built-size parameters of ``prs_seq``) stand for the current RTL,
because those commits left the Verilator model of the product unchanged.

.. list-table::
   :header-rows: 1

   * - Unit
     - Netlist
     - Cells
     - Kept by the cut
   * - ``prs_ingress``, ``prs_dfe``, ``prs_cube_wr``, ``prs_axi``
     - ``make synth-prs_<unit>`` of the current RTL
     - 16,729, 324,377, 26,516, 45,432
     - 13,579, 50,596, 24,347, 35,587
   * - ``prs_cfar``
     - ``make synth-prs_cfar`` of the current RTL, with the detection FIFO
       frame queue
     - 347,309
     - 151,005
   * - ``prs_post``, ``prs_safe_regs``
     - ``make synth-prs_<unit>`` of the current RTL
     - 70,158, 11,258
     - 20,510, 10,648
   * - ``prs_seq``
     - ``make synth-prs_seq`` before its built-size parameters
     - 63,620
     - 43,333
   * - ``prs_dfft``
     - ``make synth-prs_dfft`` before ``MAX_DOP_LOG2``
     - 1,413,181
     - not cut
   * - ``prs_angle``
     - ``make synth-prs_angle`` before ``MAC_LANES`` and ``MAX_BEAMS``
     - 1,475,639
     - not cut
   * - ``prs_rfft``
     - ``make synth-prs_rfft-parts`` of the current RTL
     - 897,399
     - not cut

Netlists of other builds of the same RTL were named by
``STITCH_NETLIST_<unit>``, and the glue was synthesized from the current
``prs_top``. The cuts of
``prs_dfft``, ``prs_angle`` and ``prs_rfft`` and the timing itself need
more memory than was left beside the ``prs_post`` layout in detailed
routing (18.2 GB), so they were not run.

The last stitched run, which had no ``prs_rfft`` and predates the
detection FIFO frame queue of ``prs_cfar``, cut 3,792,072 cells to 870,836,
and ``repair_design`` added 52,642 buffers (12 minutes, 5.3 GB peak). Its
``prs_safe_regs`` netlist predates the APB check change, and its +28.1 ps
port-to-port path (``apb_paddr`` to ``apb_pslverr``) is the worst of that
block. No path between units failed in it.

.. list-table::
   :header-rows: 1

   * - Worst path from another unit, by the unit it ends in
     - Slack (ps)
   * - ``prs_cube_wr`` to ``prs_axi`` (``burst_req_q`` to the in-flight
       offer match)
     - +151.5
   * - ``prs_angle`` to ``prs_post``
     - +416.6
   * - ``prs_cfar`` to ``prs_angle``
     - +455.5
   * - ``prs_seq`` to ``prs_safe_regs``
     - +589.0
   * - ``prs_ingress`` to ``prs_seq``
     - +627.0
   * - ``prs_angle`` to ``prs_cfar``
     - +683.3
   * - ``prs_seq`` to ``prs_cube_wr``
     - +725.6
   * - ``prs_axi`` to ``prs_dfft``
     - +926.7
   * - ``prs_ingress`` to ``prs_dfe``
     - +1,033.7
   * - ``prs_safe_regs`` to ``prs_ingress``
     - +1,243.7

The cut with two levels of side fan-in gave the same crossing slacks as the
whole fan-in and as no cut on ``prs_ingress``, ``prs_cube_wr`` and
``prs_safe_regs``. It was not compared on the large units.

Storage
~~~~~~~

``make storage`` reads the RTL of the whole block in Yosys without mapping
it and writes ``doc/storage.rst``, which gives for every unit its macro
tiles, flop memories, register arrays of 256 bits or more and register
bits. It took about a minute on the current tree.

Layout
------

``make pnr`` takes each unit that fits the machine whole (``prs_ingress``,
``prs_safe_regs``, ``prs_cube_wr``, ``prs_axi``, ``prs_seq``, ``prs_post``)
through the stock OpenROAD flow on ASAP7, to detailed route, and checks the
final database with ``syn/pnr_check.tcl``: every signal net routed, no
router DRC violation, and no negative setup or hold slack at the WC and BC
corners. The check times the database with the parasitics that the flow's
final report step extracted from the detailed route (``6_final.spef``), and
fails when they are missing. It writes the worst setup and hold path of
each corner to ``pnr_paths.rpt`` beside its report. ``syn/pnr_summary.py``
prints one line per unit and fails on a missing report, an unparsed line or
a violation. ``make pnr-<unit>`` lays out one unit. The larger units are
laid out at reduced sizes (see below).

Port delays are 35 % of the period at most on every port. The minimum is
30 % on core inputs, 10 % on ingress inputs and -10 ps on outputs. The
minimum core input delay of 30 % assumes that the far side launches from a
tree as slow as the unit's own.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (µm\ :sup:`2`)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Result
   * - ``make pnr-prs_ingress``
     - 20,146
     - 2,862
     - +564.5 / +864.9
     - +43.4 / +11.4
     - clean: every net routed, 0 DRC violations
   * - ``make pnr-prs_safe_regs``
     - 13,538
     - 1,663
     - +21.7 / +264.2
     - +61.8 / +22.4
     - clean: all 14,422 signal nets routed, 0 DRC violations, die
       62.8 µm square at 45.6 % utilization
   * - ``make pnr-prs_cube_wr``
     - 28,037
     - 5,361
     - +68.2 / +396.7
     - +71.3 / +26.3
     - clean: every net routed, 0 DRC violations, TNS 0 at both corners,
       die 13,324 µm\ :sup:`2` at 42.1 % utilization with five macros
   * - ``make pnr-prs_axi``
     - 53,466
     - 10,933
     - +92.5 / +595.0
     - +58.7 / +20.9
     - clean: every net routed, 0 DRC violations, die 163 µm square at
       40 % utilization with 15 macros

Cells count everything placed but fill, tap and end cells.

The ``prs_ingress`` run was made with a minimum input delay of 10 ps, on a
tree whose ``prs_ingress`` differs from the current one only in source
formatting.

The ``prs_safe_regs`` run is of the current RTL, with PREADY and PSLVERR
gated by PSEL, and the port delays above. Its worst setup path at both
corners runs from ``apb_paddr`` through the register decode to
``apb_pslverr``, which the two port budgets leave 30 % of the period. Its
worst hold path at both corners is a register-to-register path inside the
error log (``uncorr_first_q`` to ``ecc_pick_q``). The detailed router needed
five iterations (2,619 violations after the first, 0 after the fifth) and
took 106 minutes beside synthesis and simulation on the shared machine.

The ``prs_cube_wr`` run is of the current RTL of the unit with a minimum
core input delay of 30 %. Its worst WC setup path runs from ``burst_req_q``
to the ``cube_axi_wr`` output, which is left 65 % of the period by its port
budget. Clock-tree synthesis inserted 898 hold buffers on 167 endpoints.
The detailed router needed seven iterations (6,348 violations after the
first, 0 after the seventh). The whole run took 3 hours of wall time on two
cores of the shared machine, 2 hours 12 minutes of it in detailed routing.
An earlier run with a minimum core input delay of 10 % was stopped
unfinished in detailed routing.

The ``prs_axi`` run is of the current RTL with a minimum core input delay
of 30 %. Global routing took 17 minutes, 11.6 of them in pin access, and
ended with no overflow at 18.5 % usage (M2 31 %, M3 29 %), so the earlier
run that was stopped in global routing was not stopped by congestion. The
detailed router peaked at 17.9 GB and needed five iterations (10,872
violations after the first, 0 after the fifth, 1 hour 13 minutes). Two
earlier tries of the same run were ended by lack of memory in detailed
routing, at 13.4 and 14.6 GB, while other runs held the rest of the
machine. Before the input delay was raised, a run with a minimum of 10 %
stopped in clock-tree synthesis with RSZ-0060, because the tree's insertion
delay (490 ps WC) exceeded the 174 ps minimum input delay.

``prs_post`` (69,990 synthesized cells) was not laid out, because the flow
needs about 18 GB for 60,000 cells and at most 7 GB was free on the shared
machine.

Router memory
~~~~~~~~~~~~~

Detailed routing sets the memory of a layout, and its peak follows the die
area rather than the cell count. The router cuts the die into tiles of 7 by
7 routing cells (4.0 µm square on ASAP7) and routes every second tile in
each direction as one batch, so a quarter of the die at a time. Each tile
keeps its design-rule data, taken over the tile and a margin around it,
until the whole batch is done (the persistent DRC worker of each tile in
the OpenROAD of the flow). The memory therefore climbs through a batch
and is reused, not returned, by the next one. OpenROAD has no setting for
the batch or the margin.

.. list-table::
   :header-rows: 1

   * - Run
     - Die
     - Tiles
     - Threads
     - Detailed-routing memory
   * - ``make pnr-prs_axi``
     - 163 µm square
     - 1,681
     - 2
     - 1.8 GB before the first iteration, 10.9 GB at 20 % of it, 16.4 GB
       at its end, 17.5 GB in the second
   * - ``make pnr-prs_seq``, core utilization 40 %
     - 241 µm square
     - 3,721
     - 2
     - 2.5 GB before the first iteration, 13.0 GB after about 4 minutes of
       it, short of its 10 % mark, when the run was stopped
   * - the same database, the flow's ``do-5_2_route`` alone
     - 241 µm square
     - 3,721
     - 1
     - 2.5 GB before the first iteration, 9.5 GB after about 8 minutes of
       it, short of its 10 % mark, when the run was stopped
   * - ``make pnr-prs_seq``, core utilization 65 %
     - 189.5 µm square
     - 2,304
     - 1
     - 2.1 GB before the first iteration, 2.8 GB at 10 % of it, 9.6 GB at
       20 %, 13.7 GB at 30 % and 40 %, 15.3 GB at 50 % to 70 %, 17.7 GB at
       80 % and 90 %

``prs_axi`` grew by about 27 MB per tile in its first batch, which is about
0.43 GB per 1,000 µm\ :sup:`2` of die for the first batch alone, and
the later batches added about a third. By that measure, ``prs_seq`` at
40 % would have needed about 27 GB in its first batch, more than the
machine has, so the run was stopped before the kernel ended it or a
neighbour. Its nine macros (four ``fakeram7_2048x39`` of 166.6 µm height
and five ``fakeregfile_128x64``) take 14,952 of its 23,143
µm\ :sup:`2`, and at 40 % its standard cells filled only 19 % of the
core left to them.

The flow's own ``gcd`` example (449 nets) was laid out with ``make -f
$FLOW_HOME/Makefile DESIGN_CONFIG=$FLOW_HOME/designs/asap7/gcd/config.mk
route`` and the settings below, to separate the causes.

.. list-table::
   :header-rows: 1

   * - Settings
     - Tiles
     - Growth in the first iteration
     - Peak of the step
   * - ``CORE_UTILIZATION=65 NUM_CORES=1``
     - 9
     - 42 MB
     - 860 MB
   * - ``CORE_UTILIZATION=8 NUM_CORES=1``
     - 36
     - 187 MB
     - 863 MB
   * - ``CORE_UTILIZATION=8 NUM_CORES=1 MAX_ROUTING_LAYER=M6``
     - 36
     - 186 MB
     - 851 MB
   * - ``CORE_UTILIZATION=8 NUM_CORES=1 MAX_ROUTING_LAYER=M5``
     - 36
     - 187 MB
     - 839 MB
   * - ``CORE_UTILIZATION=8 NUM_CORES=2``
     - 36
     - 399 MB
     - 1,170 MB
   * - ``CORE_UTILIZATION=3 NUM_CORES=1``
     - 81
     - 383 MB
     - 1,077 MB
   * - ``CORE_UTILIZATION=3 NUM_CORES=2``
     - 81
     - 539 MB
     - 1,445 MB

The growth follows the number of tiles with the same netlist, does not
change with the top routing layer, and rises with a second thread. Pin
access is not the peak either (1.0 GB for ``prs_axi``, 1.3 GB for
``prs_seq``). Two settings follow. Detailed routing runs on one thread
(``PNR_ROUTE_CORES``, 1 by default), while the other steps keep
``PNR_CORES`` (2). A unit whose area is mostly macros gets a denser core
(``PNR_UTILIZATION_<unit>`` in ``syn/config.mk``, 65 % for ``prs_seq``,
whose die becomes 189.5 µm square instead of 241 µm). The macro halos
(2 µm) do not enter the die size, which the utilization sets.

The ``prs_seq`` run at 65 % passed global routing with no overflow at
21.6 % usage (M2 41 %, M3 43 %) and a WC setup slack of +7.1 ps on
estimated wires, against 11.4 % and +2.6 ps at 40 %, with no hold
violation in either. Its first batch grew by about 20 MB per tile on one
thread. The run reached 90 % of the first detailed-routing iteration
(9,945 violations, 1 hour of routing) and was then stopped with the shell
that had started it, so it has no result. At one thread the remaining
iterations need about two more hours.

Two layouts fit beside each other only while their dies together stay
well below that of ``prs_axi`` (26,600 µm\ :sup:`2`), which holds for
``prs_ingress``, ``prs_safe_regs`` and ``prs_cube_wr`` but for none of the
larger units.

Reduced sizes
~~~~~~~~~~~~~

``prs_rfft``, ``prs_dfft``, ``prs_cfar``, ``prs_angle`` and the whole block
are synthesized and laid out at reduced sizes from the same RTL, the same
``syn/config.mk`` and the same ``syn/constraints.sdc``. The sizes are
top-level parameters whose defaults are the product's, and
``syn/reduced.mk`` holds the reduced value of each.

.. list-table::
   :header-rows: 1

   * - Design
     - Reduced parameters
   * - ``prs_rfft``
     - ``MAX_RANGE_LOG2`` = 7
   * - ``prs_dfft``
     - ``MAX_DOP_LOG2`` = 5
   * - ``prs_cfar``
     - ``MAX_RANGE_LOG2`` = 7, ``MAX_DOP_LOG2`` = 5
   * - ``prs_angle``
     - ``MAC_LANES`` = 2, ``MAX_BEAMS`` = 16
   * - ``prs_top``
     - all of the above

``make synth-<design>-reduced`` and ``make pnr-<design>-reduced`` run the
full-size rules with the values passed to slang as top-level overrides
(``VERILOG_TOP_PARAMS``), in work folders of their own
(``$(BUILD)/synth-reduced`` and ``$(BUILD)/pnr-reduced``), so a reduced run
never replaces a full-size one. slang ignores an override that names no
parameter of the top, so each target first looks every name up in the
header of the top module and stops if one is missing. ``make
gate-xreset-reduced`` runs the X-reset check on a reduced netlist.
``prs_dfe`` has no reduced size.

The overrides were checked on ``prs_axi``, whose write-buffer depth is a
top-level parameter, with ``make synth-prs_axi-reduced REDUCED_UNITS=prs_axi
REDUCED_PARAMS_prs_axi="WBUF_DEPTH 64"``. Its three write buffers mapped to
fifteen ``fakeregfile_64x64`` macros instead of the ``fakeregfile_128x64``
of the full size, and the netlist passed ``make gate-xreset-reduced
GATE_TOP=prs_axi``.

The reduced units were synthesized with the unit rules and
``VERILOG_TOP_PARAMS`` set by hand, before these targets existed. None
comes near the 40,000 cells of a layout run, so no reduced layout and no
reduced whole-block netlist were made.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at the reduced size
     - Slow-corner slack before placement
     - Largest parts
   * - ``prs_rfft``
     - about 436,000 (one pipeline 95,242 synthesized alone, the rest of
       the unit 55,020 with the pipelines as black boxes); the whole unit
       ran out of the 9 GB cap in technology mapping
     - not timed
     - three twiddle rotators per pipeline (49,526 of a pipeline)
   * - ``prs_dfft``
     - 759,824
     - +150.9 ps
     - 20 rotators (565,700), reader 64,961
   * - ``prs_cfar``
     - 565,363 (``MAX_DOP_LOG2`` = 5 only)
     - +115.6 ps after ``repair_design``
     - line and band RAMs as flops below the wrapper's 4,096-bit macro
       limit (about 300,000), order-statistic networks
   * - ``prs_angle``
     - 541,006
     - +210.2 ps
     - ``prs_angle_land`` 410,051 (64 multipliers, calibration banks as
       flops), two lanes 67,887

Gate-level checks
-----------------

``make gate-xreset`` runs a synthesized or routed netlist in Icarus 13 with
the ASAP7 cell models of the flow's platform and the macro models of
``dv/models``, every flop starting unknown. Both resets are asserted
together and released, then the core reset alone and the ingress reset
alone. From two core cycles after each assertion to 200 core cycles after
each release, every valid, ready, request, interrupt and error output must
be known at every falling edge of either clock. The clocks and resets are
driven, the data inputs of the block's ports (``s_axis_tdata``,
``s_axis_tuser``, the AXI response fields, and the APB address, data,
strobes and protection) are held at X, and every other input at 0.
``GATE_NETLIST`` and ``GATE_TOP`` name the netlist and its top, the whole
block from ``make synth-prs_top`` by default. For a unit taken alone, the
inputs from its neighbours are held at 0, so only its own flops start
unknown. No delays are annotated, so the check is functional only.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Result
   * - ``prs_ingress``, synthesized (``make synth-prs_ingress``)
     - passed, ``s_axis_tready`` low in each reset and high after it
   * - ``prs_axi``, synthesized (``make pnr-prs_axi``)
     - passed
   * - ``prs_safe_regs``, synthesized (``make synth-prs_safe_regs``)
     - passed, 4,430 output samples of 10 outputs, none unknown. The unit
       has the core reset only, so the ingress phases do not apply.
   * - ``prs_safe_regs``, routed (``6_final.v`` of ``make
       pnr-prs_safe_regs``, with ``GATE_NETLIST`` naming it)
     - passed, 4,430 output samples of 10 outputs, none unknown
   * - ``prs_top``, the whole block
     - not run, no netlist

These are unit results. The requirement is for the whole block, and the
gate-level top-level test is not built.

The ``prs_axi`` netlist of 46,352 cells took 450 MB to compile in Icarus and
250 MB to run, and the 16,729-cell ``prs_ingress`` netlist 210 MB and
80 MB, about 8 KB and 6 KB more per cell. That is 38 GB and 27 GB for the
4.7 million cells of the block's last synthesis. Verilator took 1.3 GB and
wrote 58 MB of C++ for the ``prs_axi`` netlist, so the whole block would
need about 130 GB to Verilate and several GB of C++ to compile.

Formal proofs
-------------

``make formal`` runs SymbiYosys on small configurations, two tasks at a
time. Each property is also a concurrent assertion in a bound checker that
every simulation runs. A proof that is not PASS, including a time-out,
fails the target.

.. list-table::
   :header-rows: 1

   * - Task
     - Properties
     - Mode and depth
   * - ``prs_async_fifo/prove``
     - nothing lost or duplicated, order, one Gray step per pointer change,
       no read when empty or write when full, independent resets (2 entries,
       two free clocks)
     - unbounded (PDR)
   * - ``prs_cfar_fifo/bmc``
     - detection FIFO order and count (4 entries)
     - bounded, 24 cycles
   * - ``prs_cfar_policy/prove``
     - STALL and DROP lose or duplicate nothing they do not count
     - unbounded (PDR)
   * - ``prs_post_ring/bmc``
     - ring head never passes the tail, every record written or counted
       (4-record ring)
     - bounded, 20 cycles
   * - ``prs_seq_frames/prove``
     - a half released only with no burst of its frame in flight, an
       aborted half released or its hold ended only with no request of the
       frame offered and the abort shown for six cycles, hand-over and hold
     - unbounded (PDR)
   * - ``prs_seq_frames/bmc``
     - one owner per half, a Doppler job owns a captured half
     - bounded, 12 cycles
   * - ``prs_seq_commit/prove``
     - no slot load while a frame reads the slot
     - k-induction, depth 4
   * - ``prs_axi_rd/bmc``, ``prs_axi_wr/bmc``
     - no ID reused while outstanding, held IDs within 16 and each port's
       limit, every burst answered once
     - bounded, 9 cycles
   * - ``prs_axi_arb/read``, ``prs_axi_arb/write``
     - round robin grants each requester within *ports* - 1 grants at the
       top priority
     - unbounded (PDR)

On the shared 8-core machine the target took 6.3 minutes of wall time and
3.5 minutes of processor time. It was not run on a dedicated 2-core
machine. An earlier run under heavier load timed out in the FIFO and ring
tasks, whose limits were then raised to 600 and 480 seconds.

Mutants
-------

The mutant table (``dv/mutants/table.csv``) lists deliberate test bugs, each a
one-line RTL fault given as old text, new text and the test that must catch
it. ``make mutants`` never changes the product RTL. For every testbench named
in the table it makes one copy of the repository under ``build/mutants`` and,
in the copy only, rewrites the expression of each of that testbench's rows
(the if condition, or the right-hand side of the assignment up to its
semicolon) as a choice between the new and the old text, made by
``prs_mutant_sel``. Every mutated module reads this number at time zero from
``build/mutant_select`` in the copy, and 0 selects the unchanged design. Each
copy is built once with coverage off and must first pass the tests of its rows
with 0 selected.

The copies are compiled for a short build rather than the fastest run. The
generated files are larger than in the test builds, the Verilator library
is not optimized, the top-level harness and the models of the sequencer,
AXI and range FFT testbenches are compiled at -O1 instead of -O2, and the
top-level binary holds only the case files of the cases that its rows name.
These settings change the C++ compilation only, not the model or the checks,
and the make variables that carry them are listed in
``dv/mutants/mutants.py``.

Each row is then run alone against its test with its own number selected,
so exactly one fault is active in a run. A row is killed only when its test
fails by a check, an assertion or the testbench's cycle watchdog, and its
run is stopped at the first such message. A build error, a time-out (the
test target's own or the script's limit of 1,800 s) and an exit without a
failure message are no kill, and a row whose text is no longer found on its
line is reported as gone. The target prints one line per row and a summary,
and fails unless every row is killed or waived, with at most two waivers in
``dv/mutants/waivers.csv``. ``dv/mutants/mutants.py run --plain`` applies
rows as plain text to copies of their own, with a full build each, and is
used to check a verdict of the schema.

``make mutants`` on two cores of the shared machine (``taskset``) killed 29
rows and waived M24 in 33.3 CPU minutes and 21 minutes of wall time. The six
builds took 16.3 CPU minutes (the top-level model and its harness 8.1), the
control runs 8.0 (``test-dfft`` alone 5.1) and the 30 rows 9.0. M02 is the
longest row (3.2 minutes), because ``test-top-capture_512`` fails only when
it stops waiting for a record after 539,264 cycles.

CI run time
-----------

``make ci`` builds the top-level model with lint and elaboration beside it,
starts the mutants as soon as the suite leaves a core idle and runs the
proofs after the coverage report while the mutants run. ``.ci/run`` from a
clean clone of the release candidate, with an empty HOME and limited to
cores 0 and 1 of the shared 8-core machine (``taskset -c 0,1``), passed in
76.5 minutes of wall time and 151 CPU minutes: lint and elaboration beside
the top-level model build, the suite with coverage (134 passed, 2 known
failures, about 63 minutes), coverage (98.3 % of lines, 97.6 % of branches,
89 of 89 cover points), formal (11 of 11) and mutants (29 killed, M24
waived, 28.2 CPU minutes). The machine's load was high during that run,
with two syntheses, a layout and the acceptance runs on the other six
cores.

The best 2-core run, 59.2 minutes and 117 CPU minutes, was on the tree
before the ``spec_*``, ``late_close_*`` and ``close_stray_beat`` cases, the
present ``abort_reason_late`` and the new groups of ``test-rfft``,
``test-dfft`` and ``test-angle``. It ran under a lighter load, and the same
tests ran about a sixth faster in it than in the run before it.

Two ideas were measured and dropped. With coverage, the top-level model
built with ``OPT_FAST=-O2`` ran ``test-top-commit`` (628,124 core cycles)
in 174.5 CPU seconds against 140.8 at ``-O1``, and
``test-top-capture_128`` in 16.5 to 18.2 CPU seconds against 13.7 to 14.4,
while a sample of 12 of its source files took 9 % longer to compile, so
``-O1`` stays. In a profile of ``test-top-capture_128``, 19 % of the
samples fell in the 32 beamformer lanes, mostly in the bound RAM assertions
and the SECDED encoder and decoder of the lanes' RAM wrappers, which run
every cycle. The cost of the coverage counters was not measured, and
``test-top-commit`` and the mutant control runs were not shortened.

Coverage
--------

``make coverage`` merges the data of the suite built with ``COVERAGE=1``.
The ``.ci/run`` of the release candidate (136 targets) gave 7,039 of 7,158
lines (98.3 %), 2,901 of 2,972 branches (97.6 %) and 89 of 89 cover points.
By unit, ``prs_angle`` gave 98.0 % of lines and branches, ``prs_rfft``
97.9 % and 97.8 %, and ``prs_post`` 97.4 % and 96.4 %. On the tree with the
range FFT delay-line control derived in the line and the registered
``prs_angle`` ECC reports, the suite was run with ``COVERAGE=1`` two targets
at a time (129 passed, 3 known failures) and gave 7,011 of 7,130 lines
(98.3 %), 2,891 of 2,962 branches (97.6 %) and 89 of 89 cover points, the
same totals as the run before. No exclusion lies in a ``prs_rfft`` or
``prs_angle`` file, and the six constant-function exclusions still cover
their functions.

Acceptance runs
---------------

These targets run the use cases of the requirements on the top-level model
built without coverage, and each closes with its figure.

.. list-table::
   :header-rows: 1

   * - Target
     - Run
   * - ``make switching``
     - ``SWITCH_FRAMES`` frames (251) on each of ``SWITCH_SEEDS`` (1 to 4),
       ``SWITCH_PARALLEL`` seeds (4) side by side, over seven profiles with
       random commits and injected framing and ECC aborts. The counts of
       the seeds are summed.
   * - ``make latency``
     - one frame of the latency profile of the requirements, then the next
       frame captured, with the reference memory
   * - ``make fullrate``
     - the ``fullrate_overlap`` case: a 1,024-point capture at full rate
       while the previous frame is processed
   * - ``make accuracy``
     - the four TDM and DDM profiles ``ACCURACY_FRAMES`` times (4) on each
       of ``ACCURACY_SEEDS`` (2 to 7), at most ``ACCURACY_PARALLEL`` (7)
       runs at once, and the single-transmitter run of
       ``accuracy_detect``. ``dv/tests/e2e/accuracy_sum.py`` sums the
       targets of the seed logs.

``make switching`` passed on the release candidate's RTL with the narrowed
check, in which a frame recorded before a racing commit settled fails only
if it was checked against a profile it did not take. Its 1,004 frames were
169 at 128 points CA, 169 GO, 183 decimation 2 SO, 157 two-transmitter OS,
38 at 1,024 points, 145 at 64 Doppler points and 143 DDM. Every frame
matched the model for the profile armed at its start, none was lost or
dropped, and every frame after the 41 injected aborts was exact. Of the
commits timed around a frame start, 118 were ordered before it (the latest
11 cycles after the frame was queued) and 229 after it (the earliest 8
cycles after). The four seeds took 46,681,412 core cycles in all. The
harness spaces frames with a Doppler write-back rate of 0.508 beats per
cycle, faster than the frame-timing rule allows, so its frames come closer
together than the rule requires. The longest processing time seen was 0.76
of the harness's bound. The counts of frames, commits, rejections and
aborts are the same as in the run on the tree before the last changes to
``prs_rfft``, ``prs_angle``, ``prs_dfft`` and ``prs_seq``.

``make latency`` and ``make fullrate`` passed on the release candidate's
RTL, taking 2,977,309 core cycles (``latency``) and 4,850,283
(``fullrate``). ``make accuracy`` was run in two parts,
``ACCURACY_SEEDS="2 3 4"`` and ``ACCURACY_SEEDS="5 6 7"``, because four
cores were shared with the other runs. Each part alone fails its own count
of at least 500 targets, and the README figure is the sum of the six seed
logs by the target's own summing script. Each seed took about 2.51 million
core cycles and the single-transmitter run 531,977.
``test-e2e-accuracy_sqnr`` was run on the same build.

Safety sweeps
-------------

``make ecc-sweep`` runs the ``ecc_sweep`` case once for each group of RAMs
(``ECC_SWEEP_GROUPS``) and then the ECC cases that CI samples with every
site (``--opt all=1``). ``make abort-sweep`` runs the four abort cases with
every cell of their matrices for ``ABORT_SEEDS`` (2 to 9). The ECC sweep
runs on ``TOP_SEED`` (1). Their groups,
cases, cycle counts and results are in ``doc/safety_sweeps.rst``.

``make ecc-rfft-1024`` injects a double-bit error into the range FFT delay
lines at 1,024 points, where every line holds samples, and requires one
uncorrectable read and exactly one aborted victim frame per instance. It
arms ``RFFT_DLY`` instances 0 to 4 (the five stages of pipeline 0). It
passed on the release candidate's RTL (1,974,316 core cycles, 155 checks).
The other 15 instances, run from the same binary in three runs of five with
``--opt first`` and ``--opt count``, passed on the tree before the last
change to the delay-line control of ``prs_rfft``.

Cases around the frame close
----------------------------

``test-top-late_axi_error`` answers the last Doppler write-back burst of a
frame 20,000 cycles late with SLVERR. It also passes on the tree before the
close grant held offered requests, because the frame's first ring write
came 30 cycles after that response in both runs.

``test-top-late_close_doppler``, ``test-top-late_close_gather`` and
``test-top-late_close_ring`` answer the last Doppler write-back burst, the
last gather read or the first ring write of a frame with SLVERR, placed
against the frame record response and ``irq_frame`` of a reference frame.
Every frame was recorded aborted with ``AXI_RESP``. The frame record
followed the error response by 61 cycles (Doppler write-back) and 129
cycles (gather) at every offset, in CI and in the 27 offsets of each with
``--opt all=1`` (980,599 core cycles each, seed 1), so those bursts hold the
record itself and cross the close only as the reference frame places it.
Only the ring write was answered after the frame record response, and there
the grant waited for it. With ``--opt all=1`` its error response was placed
in every cycle from 8 before to 18 after the frame record response, the
last 8 of them after the reference frame's ``irq_frame``, and all 27 frames
were recorded aborted (980,599 core cycles, seed 1).

``test-top-abort_at_close`` places the frame watchdog in the cycle of a
close grant. ``test-top-close_stray_beat`` places a ``CHIRP_COUNT`` report
around the close. With ``--opt all=1`` the report fell between 8 cycles
before and 20 cycles after the frame record response, in steps of about
four cycles set by the ingress clock, and all 27 frames stayed good as
specified (1,012,417 core cycles, seed 1). ``test-top-spec_irq_head`` reads
RING_HEAD at each offset from a pinned write response. In its 37 trials the
head showed 5 cycles after the response and ``irq_frame`` rose at the same
offset every time.

Long versions of CI cases
-------------------------

Several cases run a sample of their sweep or matrix in CI. The test plan
lists them under CI and long versions.

* ``make top-long`` runs the top-level cases of ``TOP_LONG_CASES`` whole
  with ``--opt all=1``, among them ``capture_1024``, whose frame CI runs
  inside ``sizes``. It has not been run whole. Its cases
  ``late_close_doppler``, ``late_close_gather``, ``late_close_ring`` and
  ``close_stray_beat`` were each run alone with ``--opt all=1`` on seed 1
  and passed. Some CI cases lost a leading good frame, which the long
  versions of ``ecc_multi``, ``errpair_sources``, ``safety_dwin_ct``,
  ``safety_steer_reo``, ``safety_rfft_pair``, ``safety_band`` and the ECC
  table, shadow and absent-RAM cases keep. Each of these was run alone with
  ``--opt all=1`` on seed 1 after the cut and passed.
* ``make dfft-full`` runs the whole case list of ``test-dfft`` at its
  original sizes. It has no recorded run on the release candidate.
* ``make dfft-band-sweep`` injects a double-bit error into every
  ``CFAR_BAND`` instance (banks 0, 5, 10 and 15 in CI) in DDM frames with
  K = 4 on a flat map, where every cell is a detection. Each injection is
  armed as the job is taken, so it lands in word 0 (range bin 0), and each
  report must name its bank and word 0, abort the frame with ``ECC_DATA``
  and leave the next frame exact. It passed on the release candidate's RTL
  with 2,444,389 checks.
* ``make dfft-same-cycle`` runs the same-cycle report groups of
  ``test-dfft`` alone. These make a Doppler window read and a corner-turn
  read fail in one cycle, in every mix of corrected and uncorrectable,
  with the window hold empty or holding a report, and with a ``DFFT_DLY``
  read failing in that cycle too. A ``DFFT_DLY`` report once named address
  0 instead of the word address of the delay line, and the two cases that
  name a delay line failed on it. The delay lines now pass their read
  address to the report.
