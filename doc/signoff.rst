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
timing on data pins before placement, then times the paths between units
on the units' own netlists (see Whole block), and prints one summary with
each unit's cells by kind (multipliers, adders, flops, flop memories,
constant tables, macros). It fails on a missing report, section or line
and on negative slack in any unit or in the whole block. The five large
units run first, two at a time (``SYNTH_LARGE_JOBS``), because each takes
several GB (Yosys up to 4.9 GB, buffered timing up to 6.7 GB), and the others then run three at a time (``SYNTH_CORES``).
``prs_rfft`` is synthesized in parts (see below). ``make synth-prs_<unit>``
runs one unit. Hold is not checked before placement.

A control unit and ``prs_dfe`` are timed by the flow's OpenROAD step, after
``repair_design -pre_placement`` has buffered their high-fanout nets.

Lean timing
~~~~~~~~~~~

The designs named in ``SYNTH_LEAN`` (``prs_dfft``, ``prs_cfar``,
``prs_angle`` and the whole block by default) are timed instead by OpenSTA
alone on the netlist (``syn/sta_block.tcl``), because the flow's timing
step needs more memory than the machine has for them. The script reads the
slow-corner and macro libraries, the netlist and ``syn/constraints.sdc``,
repairs nothing unless the design is buffered (below), and reports slack
and TNS per clock, the worst paths ending in each unit and the worst path
into each unit from a register or macro of another.

Buffered timing
~~~~~~~~~~~~~~~

A lean design that is also named in ``SYNTH_BUFFERED`` (by default
``prs_dfft``, ``prs_cfar`` and ``prs_angle``) is timed by the same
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

The table gives each unit's figures from one run of ``make synth`` on the
current RTL and the present ``syn/constraints.sdc``, ``prs_rfft`` from its
parts (see below). It took 2 hours on the shared 8-core machine. Every
port delay of the written constraints names a flip-flop clock pin of the
unit as its reference. The clocks are ideal before placement, so the
reference arrival is zero and the minimum delays are not timed. The
figures in parentheses are those of earlier trees.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm\ :sup:`2`)
     - Worst slack core_clk (ps)
     - Worst path
   * - ``prs_ingress``
     - 16,751
     - 2,584
     - +766.0 (ing_clk +1,566.7)
     - abort input to the abort reason register
   * - ``prs_dfe``
     - 324,377 (461,483 before the polyphase filters)
     - 43,553 (60,883 before)
     - +517.6
     - data input to the interference detector
   * - ``prs_rfft``
     - 897,399 (934,278 after ``repair_design``), in parts
     - 215,286
     - +282.4 buffered
       (+80.2 on the earlier tree, whole)
     - row select of the reorder RAM (``read_row_q``) through its SECDED
       decoder into ``ram_corr_q``, 45 cells deep
   * - ``prs_cube_wr``
     - 21,870
     - 4,448
     - +176.1
     - range FFT data input to the exponent address
   * - ``prs_dfft``
     - 1,413,154 (1,435,987 after ``repair_design``)
     - 298,919
     - +189.3 buffered
       (-213.0 before the RAM read reports were registered
       ahead of ``u_ecc_hold``)
     - read data of the write-buffer macro (218 ps) through its SECDED
       decoder (about 920 ps) and the OR of the 124 read flags into the
       load enable of ``read_tag_q``
   * - ``prs_cfar``
     - 349,756 (371,078 after ``repair_design``)
     - 88,416
     - +76.7 buffered
       (+111.4 on the same path before failed detection
       FIFO entries were rebuilt from the frame queue, +177.0 before the
       frame queue, +10.2 before the input register slice), worst path in
       ``u_fifo`` +394.0
     - ``u_band`` detection valid register to the read enable of a band
       line macro
   * - ``prs_angle``
     - 1,475,639 (1,519,567 after ``repair_design``)
     - 230,746
     - +208.8 buffered
       (+13.5 before the calibration gains were registered
       ahead of the product), register to register +325.3
     - ``cfar_angle_data`` input through the input ready logic to the
       ``angle_cfar_ready`` output, 273 ps of logic between the two port
       budgets
   * - ``prs_post``
     - 69,960
     - 10,780
     - +226.5 (+55.2 before the write response was registered on entry)
     - ``angle_post_data`` input to the pending abort register
   * - ``prs_axi``
     - 47,133
     - 10,542
     - +37.1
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
flow settings of the unit runs, and ``make synth`` runs it in place of
``make synth-prs_rfft``. One range pipeline (``prs_rfft_sdf``, the
same module in all four lanes) is synthesized alone, and the rest of the
unit is synthesized flat with the four pipelines as black boxes. The two
netlists are joined into one hierarchical netlist of the whole unit
(``prs_rfft/parts/1_2_yosys.v`` under the synthesis results), which is
timed as a buffered lean design with the paths between its parts. For the
summary, ``syn/synth_join.py`` joins the two designs before mapping in the
same way. Only the mapping is split, so every path of the unit is timed, the paths between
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
``u_ecc_merge`` has +1,010.3 ps. With no net buffered (``make
synth-prs_angle SYNTH_BUFFERED= SYNTH_MEMORY=9``) the current RTL
fails by 4,744.0 ps, as the earlier tree did, on the missing buffer tree of
a vector RAM read-address bit (``vec_raddr_e1``) with 192 loads. Its
netlist has the 1,475,639 cells of the table.

On one core of the shared machine, synthesis of ``prs_angle`` took 35
minutes (3.3 GB peak) and its buffered timing 20 minutes, and synthesis of
``prs_dfft`` took 25 minutes (2.9 GB peak) and its buffered timing 17
minutes (6.7 GB peak).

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

``make synth`` runs it last, on the netlists of its own unit runs, so every
unit in the table below is of the current RTL. The glue keeps the units as
black boxes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Kept by the cut
   * - ``prs_ingress``
     - 16,751
     - 13,620
   * - ``prs_dfe``
     - 324,377
     - 50,596
   * - ``prs_rfft`` (from its parts)
     - 897,399
     - 66,475
   * - ``prs_cube_wr``
     - 21,870
     - 20,186
   * - ``prs_dfft``
     - 1,413,154
     - 239,930
   * - ``prs_cfar``
     - 349,756
     - 152,767
   * - ``prs_angle``
     - 1,475,639
     - 283,558
   * - ``prs_post``
     - 69,960
     - 18,344
   * - ``prs_axi``
     - 47,133
     - 37,061
   * - ``prs_seq``
     - 63,620
     - 43,333
   * - ``prs_safe_regs``
     - 11,258
     - 10,648

The run cut the 4,690,917 cells of the units to 936,787 with the glue, and
``repair_design`` added 71,114 buffers. No path fails. The worst path of the block is the crossing from
``prs_cube_wr`` to ``prs_axi`` (+105.5 ps), and the worst port-to-port
path runs from ``apb_psel`` to ``apb_pready`` (+151.7 ps).

.. list-table::
   :header-rows: 1

   * - Worst path from another unit, by the unit it ends in
     - Slack (ps)
   * - ``prs_cube_wr`` to ``prs_axi`` (``burst_req_q`` to the in-flight
       offer match)
     - +105.5
   * - ``prs_angle`` to ``prs_post``
     - +428.6
   * - ``prs_cfar`` to ``prs_angle`` (detection FIFO output stage to
       ``prs_angle_emit``)
     - +457.2
   * - ``prs_seq`` to ``prs_safe_regs``
     - +598.4
   * - ``prs_angle`` to ``prs_cfar``
     - +619.8
   * - ``prs_ingress`` to ``prs_seq``
     - +626.9
   * - ``prs_rfft`` to ``prs_cube_wr`` (reorder buffer output)
     - +659.0
   * - ``prs_axi`` to ``prs_dfft``
     - +926.7
   * - ``prs_safe_regs`` to ``prs_rfft`` (ECC injection to the reorder
       buffer macros)
     - +981.7
   * - ``prs_ingress`` to ``prs_dfe``
     - +1,033.7
   * - ``prs_safe_regs`` to ``prs_ingress``
     - +1,239.4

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

``make pnr`` takes every unit through the stock OpenROAD flow on ASAP7, to
detailed route, and checks the final database with ``syn/pnr_check.tcl``:
every signal net routed, no router DRC violation, and no negative setup or
hold slack at the WC and BC corners. The control units and ``prs_dfe``,
which has no size parameter, are laid out whole, and ``prs_rfft``,
``prs_dfft``, ``prs_cfar`` and ``prs_angle`` at their reduced sizes (see
below). The check times the database with the parasitics that the flow's
final report step extracted from the detailed route (``6_final.spef``), and
fails when they are missing. It writes the worst setup and hold path of
each corner to ``pnr_paths.rpt`` beside its report. ``syn/pnr_summary.py``
prints one line per run and fails on a missing report, an unparsed line or
a violation. ``make pnr-<unit>`` and ``make pnr-<unit>-reduced`` lay out
one unit.

``prs_ingress``, ``prs_safe_regs`` and ``prs_cube_wr`` run side by side,
because their routers together stay within 24 GB, and every other run
follows alone. After synthesis each run estimates the memory of its
detailed routing from the synthesized area and the core utilization:
27 MB per routing tile of 4 µm square in the batch that the router holds at
once, a quarter of the die's tiles and at most 1,024 (see Router memory).
The rate is that of the first iteration of ``prs_axi``, so the estimate is
low for later iterations and for denser cores.
A run whose estimate exceeds the machine's memory stops there with the
figures in ``pnr_stop.rpt``, which the summary prints, instead of failing
hours later in detailed routing.

Port delays are 35 % of the period at most on every port. The minimum is
10 % on inputs and -10 ps on outputs. The far side of a port launches and
captures on the same balanced clock tree as the unit, so every port delay
is given against the clock arrival at the clock pin of one flip-flop of the
unit (``-reference_pin`` in ``syn/constraints.sdc``). Once the clock is
propagated, both bounds therefore carry the far side's insertion delay at
each corner. Before clock-tree synthesis the reference arrival is zero.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (µm\ :sup:`2`)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Result
   * - ``make pnr-prs_ingress``
     - 16,734
     - 2,621
     - +617.3 / +886.4
     - +50.1 / +17.5
     - clean: every net routed, 0 DRC violations, 41 % utilization
   * - ``make pnr-prs_safe_regs``
     - 13,770
     - 1,680
     - +73.4 / +300.9
     - +59.0 / +20.3
     - clean: every net routed, 0 DRC violations, 45 % utilization
   * - ``make pnr-prs_axi PNR_ROUTE_CORES=2``
     - 55,730
     - 11,140
     - +94.3 / +842.9
     - +45.3 / +2.2
     - clean: every net routed, 0 DRC violations, 43 % utilization with
       15 macros
   * - ``make pnr-prs_cube_wr``
     - 23,963
     - 4,675
     - +55.6 / +384.2
     - +62.7 / +20.3
     - clean: every net routed, 0 DRC violations, 42 % utilization with
       five macros
   * - ``make pnr-prs_post PNR_ROUTE_CORES=2``
     - 71,015
     - 11,104
     - +203.0 / +907.2
     - +56.2 / +17.5
     - clean: every net routed, 0 DRC violations, 57 % utilization with
       five macros
   * - ``make pnr-prs_seq``
     -
     -
     -
     -
     - not finished (see ``doc/known_issues.rst``)

Cells count everything placed but fill, tap and end cells. The rows with figures are of
the current RTL of their units and of the constraints above.

The ``prs_safe_regs`` run has its worst WC setup path from ``apb_paddr``
through the register decode to the error log (``first_major``), and its
worst WC hold path inside the error log (``uncorr_first_q`` to
``ecc_pick_q``). Its reset input has the least recovery slack, +673.0 ps at
WC. The detailed router needed seven passes (2,823 violations after the
first, 0 after the last) and took 47 minutes on one thread at a peak of
4.2 GB.

The ``prs_ingress`` run has its worst WC setup path from the
``regs_ing_enable`` input to the chirp count register (``u_frame/chirps_q``),
and its worst BC hold path in the write pointer synchronizer of the FIFO
(+17.5 ps). The core reset input has +730.0 ps of recovery slack at WC to
the frame logic. Its path through the reset AND to the clear of the two
flops of the ingress reset synchronizer (``u_ing_rst_sync``) is timed at
setup only: the crossing's maximum delay of one ``core_clk`` period bounds
its recovery check, and the crossing's hold false path leaves its removal
check unconstrained, which suits a synchronizer whose release is taken in on
``ing_clk``. OpenSTA, with its default recovery and removal checks, reports
the path so on the netlist of ``make synth-prs_ingress``. The routed report
of that one path was not kept.
The detailed router needed six passes
(2,673 violations after the first, then 247, 96, 1, 1 and 0) and took 42
minutes on one thread at a peak of 6.2 GB, beside the ``prs_post`` layout.

The ``prs_cube_wr`` run has its worst WC setup path from the range FFT data
input (``rfft_cube_data``) to the exponent address register
(``exp_addr_q``), the path that was also the worst before placement, and
its worst hold path at both corners from the buffer's ECC address to the
ECC event output register (+20.3 ps at BC). The detailed router needed five
passes (5,416 violations after the first, then 716, 420, 16 and 0) and took
2 hours 12 minutes on one thread at a peak of 7.7 GB, beside two other
layouts.

The ``prs_post`` run has its worst WC setup path from the drop count
register (``ring_drops_q``) through the frame record and the SECDED encoder
to the write data of a ring buffer macro (``u_ring/u_buf_ram``). The write
response is registered on entry to ``prs_post_ring``, so no input reaches
that encoder in the cycle it arrives. The worst hold path at both corners
runs inside the side register of the angle data (``side_q``, +17.5 ps at
BC). Global routing took 11 minutes and the detailed router five passes
(12,034 violations after the first, then 942, 498, 16 and 0) in 1 hour
11 minutes on two threads at a peak of 18.7 GB, beside the ``prs_ingress``
layout and simulation runs.

The ``prs_axi`` run routed on two threads. Global routing took 9 minutes
and detailed routing 1 hour 41 minutes at a peak of 18.2 GB, over eight
passes (10,952 violations after the first, then 1,211, 673, 16, 7, 6, 6 and
0), beside simulation runs on the shared machine. The worst WC setup path
runs inside the read side, from ``u_rd/id_free_q`` to the address queue
entry ``u_rd/u_ar.entry_q``. The worst hold path at both corners runs from
``u_wr/read_tag_q`` to the write-buffer ECC event register, with +2.2 ps at
BC.


Router memory
~~~~~~~~~~~~~

Detailed routing sets the memory of a layout, and its peak follows the die
area rather than the cell count. The router cuts the die into tiles of 7 by
7 routing cells (4.0 µm square on ASAP7) and routes every second tile in
each direction as one batch, so a quarter of the die at a time. Each tile
keeps its design-rule data, taken over the tile and a margin around it,
until the whole batch is done (the persistent DRC worker of each tile in
the OpenROAD of the flow). The memory therefore climbs through a batch
and is reused, not returned, by the next one. The OpenROAD source splits a
batch of more than 1,024 tiles (its ``BATCHSIZE``), so a die of more than
4,096 tiles needs the memory of 1,024 tiles, about 27 GB at the rate of
``prs_axi``. OpenROAD has no setting for the batch or the margin.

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
   * - ``make pnr-prs_seq PNR_CORES=3``, core utilization 75 %
     - about 176.5 µm square
     - about 1,950
     - 1
     - 1.0 GB in pin access, 6.7 GB at 10 % of the first iteration, 10.8 GB
       at 20 %, 12.3 GB at 40 %, 13.6 GB at 60 %, 16.1 GB at 80 % and
       16.6 GB at its end
   * - ``make pnr-prs_post PNR_ROUTE_CORES=2``, core utilization 55 %
     - 142.1 µm square
     - 1,296
     - 2
     - 2.1 GB before the first iteration, 13.7 GB at 20 % of it, 14.8 GB
       at 50 %, 17.8 GB at its end, 18.9 GB peak in the later iterations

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
(``PNR_UTILIZATION_<unit>`` in ``syn/config.mk``). ``prs_seq`` was run at
65 %, whose die is 189.5 µm square instead of 241 µm, and is now set to
75 % with a placement density of 0.72, a core of 174.5 µm square just
above its macros. The macro halos (2 µm) do not enter the die size, which
the utilization sets.

The ``prs_seq`` run at 65 % passed global routing with no overflow at
21.6 % usage (M2 41 %, M3 43 %) and a WC setup slack of +7.1 ps on
estimated wires, against 11.4 % and +2.6 ps at 40 %, with no hold
violation in either. Its first batch grew by about 20 MB per tile on one
thread. The run reached 90 % of the first detailed-routing iteration
(9,945 violations, 1 hour of routing) and was then stopped with the shell
that had started it, so it has no result. At one thread the remaining
iterations need about two more hours.

The third run (``make pnr-prs_seq PNR_CORES=3``, with the 75 % and 0.72 now
in ``syn/config.mk`` given on the command line to the earlier
``make pnr`` rule, which had no memory check) placed the cells in a core of
30,441 µm\ :sup:`2` (174.5 µm square). Global routing ended with no
overflow at 23.8 % usage (M2 42 %, M3 44 %), WC setup +12.0 ps and hold
+0.7 ps on estimated wires, against +0.7 ps and +1.2 ps for the same
flow at 65 %, which was run beside it as far as global routing. The
detailed router took about half an hour for pin access and 2 hours 7 minutes for
its first iteration on one thread (20,272 violations, 16.6 GB peak), and
was at 20 % of the second iteration after 20 more minutes, when it was
stopped unfinished. It has no result.

``prs_post`` peaked at about 14.6 MB per tile on two threads, against about
10.6 MB for ``prs_axi``, so a denser core saves less router memory than its
die area suggests.

Two layouts fit in the machine's memory beside each other only while their
dies together stay well below that of ``prs_axi`` (26,600 µm\ :sup:`2`),
which holds for ``prs_ingress``, ``prs_safe_regs`` and ``prs_cube_wr`` but
for none of the larger units. With swap files of 32 GB on the machine, the
``prs_post``, ``prs_cube_wr`` and ``prs_ingress`` routers ran side by side
and each finished, with up to 10.4 GB swapped out at a time. The
``prs_cube_wr`` router was stopped for about ten minutes of it, while the
``prs_post`` router grew.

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
``VERILOG_TOP_PARAMS`` set by hand, before these targets existed, for the
slack column of the table below. None comes near the 40,000 cells of a
layout run. ``make pnr-prs_dfe`` and ``make pnr-<unit>-reduced`` of the
other four were then run on the current tree with ``SYNTH_MEMORY=5
PNR_CORES=1``, one at a time beside other runs, for the layout columns.
Each stopped at the memory check after synthesis, ``prs_rfft`` in
synthesis, so no reduced layout and no reduced whole-block netlist were
made.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells after synthesis
     - Area (µm\ :sup:`2`)
     - Die at 40 % (µm\ :sup:`2`)
     - Router estimate
     - Synthesis time, peak memory
   * - ``make pnr-prs_dfe``
     - 324,377
     - 43,553
     - 108,883
     - 27.0 GB (full batch)
     - 7 minutes, 0.8 GB
   * - ``make pnr-prs_rfft-reduced``
     - none: Yosys aborted at the 5 GB cap after 1 minute 46 seconds
       (4.7 GB peak). Run again under the default cap of 16 GB, it held
       11.9 GB after 10 minutes, ahead of technology mapping by its log,
       and was stopped unfinished for the memory of the ``prs_seq`` router
     -
     -
     -
     -
   * - ``make pnr-prs_dfft-reduced``
     - 759,802
     - 221,696
     - 554,239
     - 27.0 GB (full batch)
     - 17 minutes, 1.7 GB
   * - ``make pnr-prs_cfar-reduced``
     - 565,839
     - 75,432
     - 188,579
     - 27.0 GB (full batch)
     - 11 minutes, 1.7 GB
   * - ``make pnr-prs_angle-reduced``
     - 541,006
     - 70,292
     - 175,731
     - 27.0 GB (full batch)
     - 9 minutes, 2.5 GB

The earlier figures by unit follow.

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

Sub-block layouts
~~~~~~~~~~~~~~~~~

A large unit is to be laid out unit by unit, with each of its repeated
sub-blocks laid out once and placed as a hard macro. ``make
pnr-sub-<block>`` lays out one such block alone with the steps of ``make
pnr-<unit>``: synthesis with the block as top from the file list of its
unit, the rules of ``syn/config.mk``, detailed routing on
``PNR_ROUTE_CORES`` threads, the final report, ``syn/pnr_check.tcl`` and
``syn/pnr_summary.py``. It then runs the flow's ``generate_abstract`` step,
which writes the block's LEF (``<block>.lef``) and one Liberty timing model
per corner (``<block>_WC.lib``, ``<block>_BC.lib``) into the block's
results, and fails if one is missing. The blocks, their units and their
core utilization are set in ``syn/sub.mk``, and the runs go to
``$(BUILD)/pnr-sub``. ``make pnr-sub`` runs every block and prints one
summary.

``prs_angle_lane`` has the unit's clock and reset ports and takes
``syn/constraints.sdc`` unchanged. ``prs_dfft_rotate`` and ``prs_dfe_fir``
are clocked by ``clk`` and reset by ``rst_n``, so they take
``syn/sub_constraints.sdc``. It defines ``core_clk`` on ``clk`` with the
same period, uncertainty, core port delays, driving cell and load, and has
no ingress clock. Every port of a block gets the budget of a unit port (35 %
of the period at most). Inside its unit a block port can see a wider
budget, for example an output that the unit registers at once, so the slack
of a block at its ports is that of this budget only.

Each block is synthesized with its default parameters. The core
utilization is taken against the synthesized area, macros included, and
keeps the die at or below about 10,000 µm\ :sup:`2`, because the memory
of detailed routing follows the die area and the block is routed beside
the ``prs_post`` layout.

.. list-table::
   :header-rows: 1

   * - Block
     - Unit
     - Copies (full / reduced size)
     - Synthesized cells
     - Area (µm\ :sup:`2`)
     - Utilization
     - Die
   * - ``prs_angle_lane``
     - ``prs_angle``
     - 32 / 2
     - 31,272, with seven register-file macros
     - 5,267
     - 58 %
     - 97.6 µm square
   * - ``prs_dfft_rotate``
     - ``prs_dfft``
     - 36 / 20
     - 27,821
     - 3,002
     - 55 %
     - 75.9 µm square
   * - ``prs_dfe_fir``
     - ``prs_dfe``
     - 4 polyphase, 4 half-band
     - 44,954
     - 6,009
     - 63 %
     - about 99.7 µm square (not floorplanned)

The default ``prs_dfft_rotate`` carries an 8-bit tag, as the first rotator
of each stage does. The second rotator carries a 1-bit tag, so it would
either need its own layout or use this one with the unused tag bits tied.
The default ``prs_dfe_fir`` is the polyphase filter, and the half-band
filter (``HALFBAND`` = 1) would need its own layout. ``prs_dfe_fir`` has more
than the 40,000 cells of a layout run.

Before placement, ``syn/sta_block.tcl`` run by hand on each block netlist
at the slow corner gave +23.3 ps for ``prs_angle_lane``, +623.4 ps for
``prs_dfft_rotate`` and +778.9 ps for ``prs_dfe_fir``.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (µm\ :sup:`2`)
     - Die
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Result
     - Detailed-routing iterations
     - Peak memory
   * - ``make pnr-sub-prs_angle_lane``
     - 31,272
     - 5,267
     - 97.6 µm square
     - −304.2 / not reported
     - +299.4 / −4.4
     - stopped in detailed routing, setup failing
     - none finished (556 violations at 30 % of the first)
     - 5.4 GB at 30 % of the first iteration
   * - ``make pnr-sub-prs_dfft_rotate``
     - 27,821
     - 3,002
     - 75.9 µm square
     - +168.9 / not reported
     - +359.9 / +26.6
     - stopped in detailed routing, out of memory beside ``prs_post``
     - none finished (410 violations at 50 % of the first)
     - 4.9 GB

Neither run reached the final report, so no block has passed
``syn/pnr_check.tcl`` and no abstract was written. Cells and area are those
of synthesis, and the slacks are those of the flow's report after global
routing, on estimated wires, which gives setup at WC only.
``prs_dfe_fir`` was not run. The abstract step alone was tried on the
global-route database of ``prs_dfft_rotate`` (the flow's
``do-generate_abstract`` with ``ABSTRACT_SOURCE=5_1_grt``, not a make
target). It wrote the LEF, a block with obstructions on M1 to M6, and both
Liberty models.

The worst setup path of ``prs_angle_lane`` runs from the read data of a
vector RAM macro through the SECDED decoder of ``u_vec_ram`` to the
``lane_engine_vec_corr`` output, and the same path ends at
``lane_engine_vec_uncorr``. It failed by 322.7 ps after clock-tree synthesis
and by 304.2 ps after global routing (TNS −609.7 ps on these two
endpoints). The clock reaches the macro 311 ps after the clock port, the
read takes 218 ps and the decoder about 880 ps, while the output budget
leaves 1,090 ps. The path from the macro clock pin alone is longer than
that, so no layout setting closes it. ``prs_angle`` registers these flags
(``src_corr_q``, ``src_uncorr_q``) ahead of its ECC merge, so in the unit
the path has nearly the whole period. A lane laid out as a macro needs a
register on these two outputs inside the block, or a wider output budget
for them with its reason, and neither is made. Global routing ended with
no overflow at 18.6 % usage. The run was stopped after 4 minutes of the first detailed-routing
iteration, when the ``prs_post`` router held 13.7 GB and 3.3 GB of the
machine were left. It was not run again.

``prs_dfft_rotate`` met setup at WC and hold at both corners after
clock-tree synthesis (+241.7 ps setup, +21.5 ps hold at BC) and after
global routing, which ended with no overflow at 14.5 % usage. Its router
was stopped at 50 % of the first iteration, 12 minutes into the step, when
the ``prs_post`` router had grown to about 18 GB and less than 1 GB of the
machine was left, so that the ``prs_post`` run could finish. It was not run
again.

On one thread both routers grew by about 0.5 to 0.6 GB per
1,000 µm\ :sup:`2` of die by 30 % of the first iteration (0.73 to 5.4 GB for
``prs_angle_lane``, 0.96 to 4.4 GB for ``prs_dfft_rotate``), more than the figure of ``prs_axi`` above. A die of
10,000 µm\ :sup:`2` therefore needs about 6 GB, which the machine does not
have beside the ``prs_post`` router.

A unit would be assembled from these views by synthesizing it with the
block as a black box (the flow's ``SYNTH_BLACKBOXES``), adding the block's
LEF and Liberty files to ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``,
placing the copies as macros and routing the rest of the unit around them.
The abstract marks every layer that the block routes on as blocked, and a
block routes up to M7, so the unit could not route across a block unless
the block's top routing layer were lowered. The unit-level assembly is not
built: there is no make target for it, and no unit has been laid out this
way.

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
   * - ``prs_ingress``, synthesized (``make gate-xreset
       GATE_TOP=prs_ingress``)
     - passed, 3,368 output samples of 4 outputs in the six phases (both
       resets together, the core reset alone and the ingress reset alone,
       each asserted and released), none unknown. ``s_axis_tready`` was low
       at the end of each reset and high at the end of each release. 210 MB
       and 4 CPU seconds
   * - ``prs_ingress``, routed (``6_final.v`` of ``make
       pnr-prs_ingress``, with ``GATE_NETLIST`` naming it)
     - passed, 3,368 output samples of 4 outputs in the six phases, none
       unknown
   * - ``prs_axi``, synthesized (``make gate-xreset GATE_TOP=prs_axi``)
     - passed, 4,873 output samples of 11 outputs, none unknown. 660 MB and
       28 CPU seconds
   * - ``prs_axi``, routed (``6_final.v`` of ``make pnr-prs_axi
       PNR_ROUTE_CORES=2``, with ``GATE_NETLIST`` naming it)
     - passed, 4,873 output samples of 11 outputs, none unknown
   * - ``prs_safe_regs``, synthesized (``make gate-xreset
       GATE_TOP=prs_safe_regs``)
     - passed, 4,430 output samples of 10 outputs, none unknown. The unit
       has the core reset only, so the ingress phases do not apply.
   * - ``prs_safe_regs``, routed (``6_final.v`` of ``make
       pnr-prs_safe_regs``, with ``GATE_NETLIST`` naming it)
     - passed, 4,430 output samples of 10 outputs, none unknown
   * - ``prs_seq``, synthesized (``make gate-xreset GATE_TOP=prs_seq``)
     - passed, 1,772 output samples of 4 outputs, none unknown. 840 MB and
       30 CPU seconds in Icarus
   * - ``prs_post``, synthesized (``make gate-xreset GATE_TOP=prs_post``)
     - passed, 2,215 output samples of 5 outputs, none unknown. 750 MB and
       20 CPU seconds
   * - ``prs_post``, routed (``6_final.v`` of ``make pnr-prs_post
       PNR_ROUTE_CORES=2``, with ``GATE_NETLIST`` naming it)
     - passed, 2,215 output samples of 5 outputs, none unknown
   * - ``prs_cube_wr``, synthesized (``make gate-xreset
       GATE_TOP=prs_cube_wr``)
     - passed, 1,772 output samples of 4 outputs, none unknown. 260 MB and
       6 CPU seconds
   * - ``prs_cube_wr``, routed (``6_final.v`` of ``make
       pnr-prs_cube_wr``, with ``GATE_NETLIST`` naming it)
     - passed, 1,772 output samples of 4 outputs, none unknown
   * - ``prs_top``, the whole block
     - not run, no netlist

The flow writes the routed netlists hierarchically, and it can give a cell
instance the name of a port of its module (two instances of the divider in
an earlier ``prs_post`` layout), which Verilog forbids and which Icarus and
Yosys refuse. ``syn/netlist_names.py`` writes a copy with such instances
renamed, and the routed checks run on the copy. The current routed
netlists needed no renaming.

``prs_seq``, ``prs_post`` and ``prs_cube_wr`` have the core reset only, so
the ingress phases do not apply to them either. ``post_angle_ready`` of
``prs_post`` is high in reset. That is a port between two units of the same
reset, not a port of the block, and its valid from ``prs_angle`` was not
examined in reset.

These are unit results. The requirement is for the whole block, which has
no netlist. The top-level test on gate models below runs six units as
netlists inside the RTL of the others.

Icarus peaked at 660 MB for the 47,133-cell ``prs_axi`` netlist and at
210 MB for the 16,749-cell ``prs_ingress`` netlist (the larger of
compilation and run), or 13 to 14 KB per cell. That is over 60 GB for the 4.7 million
cells of the block's last synthesis. Verilator took 1.3 GB and wrote 58 MB
of C++ for the ``prs_axi`` netlist before the write strobes moved to the
request, so the whole block would need about 130 GB to Verilate and several
GB of C++ to compile.

Gate models in Verilator
~~~~~~~~~~~~~~~~~~~~~~~~

The ASAP7 cell models do not build in Verilator, so ``make
gate-model-prs_<unit>`` turns a unit's netlist into a model that does. Yosys
reads the slow-corner NLDM Liberty files of the platform, so that every
standard cell becomes a module of its Liberty function, then reads the
netlist, flattens it and writes it as generic gates
(``dv/gate/gate_model.tcl``). The memory macros stay instances and are
simulated by the models in ``dv/models``. The script stops if any other cell
is left, because a cell without a function would leave its outputs
floating, and the Yosys ``check`` pass must find no undriven or multiply
driven net. The netlist is that of ``make synth-prs_<unit>``, or the file named by
``GATE_NETLIST_prs_<unit>``. ``make gate-model GATE_TOP=prs_<unit>
GATE_NETLIST=<file>`` converts one unit from any netlist.

A generated wrapper (``dv/gate/gate_wrapper.py``) takes the unit's name and
its RTL module header, with the parameters and the packed-struct ports, and
connects each port by name to the flat vector of the netlist. A unit is
synthesized alone as top, so its netlist holds the default parameter
values, which are the product sizes that ``prs_top`` passes. Elaboration
stops with ``$fatal`` when an instance sets another value (the four size
parameters of ``prs_seq`` or ``WBUF_DEPTH`` of ``prs_axi``) or when a port
width differs from the netlist's. A gate model therefore never runs at the
reduced sizes.

.. list-table:: Gate models of the control units (``make gate-models``)
   :header-rows: 1

   * - Unit
     - ASAP7 cells
     - Generic gates
     - Flops
     - Macros
     - Yosys CPU seconds and peak memory
   * - ``prs_seq``
     - 63,620
     - 202,712
     - 5,861
     - 4 ``fakeram7_2048x39``, 5 ``fakeregfile_128x64``
     - 29, 1.5 GB
   * - ``prs_post``
     - 69,960
     - 166,603
     - 10,787
     - 5 ``fakeregfile_64x64``
     - 30, 1.3 GB
   * - ``prs_axi``
     - 47,133
     - 150,908
     - 5,708
     - 15 ``fakeregfile_128x64``
     - 24, 1.2 GB
   * - ``prs_safe_regs``
     - 11,258
     - 37,491
     - 1,519
     - none
     - 5, 0.2 GB
   * - ``prs_ingress``
     - 16,751
     - 46,376
     - 3,049
     - none
     - 8, 0.4 GB
   * - ``prs_cube_wr``
     - 21,870
     - 53,137
     - 3,307
     - 5 ``fakeregfile_128x64``
     - 9, 0.3 GB

The cell counts are those of ``make synth-prs_<unit>`` on the current RTL,
the same as in the synthesis table. The CPU seconds and memory are those
of ``make gate-model-prs_<unit>`` run for one unit at a time.

Top level on gate models
~~~~~~~~~~~~~~~~~~~~~~~~

``make test-top-gate`` builds ``prs_top`` with the six units of the table
as gate models and ``prs_dfe``, ``prs_rfft``, ``prs_dfft``, ``prs_cfar`` and
``prs_angle`` as RTL, all at product size, and runs top-level cases with the
harness, reference model, seeds and checks of ``make test``. It prints
which units are gate models. ``TOP_GATE_UNITS`` can name fewer units, to
find which model a failure follows, and ``TOP_GATE_CASES`` other cases. The
target is outside ``make test`` and CI, because it needs ``FLOW_HOME`` and a
synthesis of each unit.

The table gives the six default cases of ``make test-top-gate``, 13 cases
run with ``make test-top-gate TOP_GATE_CASES="..."`` in two groups, and
``ecc_wbuf_record``, ``ring_poison`` and ``ing_reset_phase`` in a third.
Every case was also run on the RTL model with ``make test-top-<case>``.
Each gate case printed the same lines as its RTL case, checks and core
cycles included, except the peak fill of the elastic buffer that
``prs_cube_wr_chk`` prints at the end of an RTL run and that is left out
here. The netlists therefore follow their RTL cycle for cycle at every point
that the harness sees. The gate CPU seconds are those of the case binary,
and the RTL CPU seconds include about 0.7 seconds of the up-to-date check of
``make``.

.. list-table:: ``make test-top-gate`` with its six default cases and with
   ``TOP_GATE_CASES``, seed 1
   :header-rows: 1

   * - Case
     - Scope
     - Result on gate models
     - Core cycles, gate and RTL
     - CPU seconds, gate and RTL
   * - ``apb``
     - register accesses over APB
     - passed, 206 checks
     - 612, the same
     - under 1 and under 1
   * - ``capture_128``
     - two 128-point frames from the ingress to the ring
     - passed, 34 checks
     - 61,958, the same
     - 16 and 9
   * - ``drain``
     - one frame, then no input
     - passed, 21 checks
     - 44,423, the same
     - 12 and 6
   * - ``meet_commit_abort``
     - a ``COMMIT`` write around the abort of a frame by an error response
     - passed, 60 checks
     - 48,663, the same
     - 14 and 7
   * - ``abort_capture``
     - a capture abort by one of framing, timeout, ECC and AXI error
       (chosen by the seed), then a clean frame
     - passed, 88 checks
     - 134,261, the same
     - 38 and 19
   * - ``meet_regs``
     - register writes around the events that set the bits
     - passed, 205 checks
     - 38,222, the same
     - 9 and 6
   * - ``framing``
     - framing errors at the ingress, each frame flagged and the next exact
     - passed, 132 checks
     - 218,699, the same
     - 59 and 30
   * - ``resets``
     - each reset alone in mid-traffic
     - passed, 78 checks
     - 151,524, the same
     - 38 and 21
   * - ``reset_edges``
     - accesses in the first cycle after each reset
     - passed, 95 checks
     - 158,366, the same
     - 40 and 21
   * - ``ready_powerup``
     - 64 power-ups from random state, ``s_axis_tready`` and the control outputs in and after reset
     - passed, 5 checks
     - not counted by the case, the same checks
     - 20 and 12
   * - ``chirp_timeout``
     - a chirp timeout abort
     - passed, 44 checks
     - 73,565, the same
     - 20 and 10
   * - ``spec_commit_capture``
     - commit registers rewritten just after ``COMMIT``
     - passed, 41 checks
     - 47,775, the same
     - 12 and 7
   * - ``regs_locks``
     - settings written while a frame runs, then a ring restart
     - passed, 56 checks
     - 78,967, the same
     - 21 and 11
   * - ``errpair``
     - the error pair and its sources
     - passed, 132 checks
     - 239,402, the same
     - 65 and 33
   * - ``ecc_shadow``
     - ECC errors in the shadow RAM of ``prs_seq``
     - passed, 63 checks
     - 104,366, the same
     - 29 and 15
   * - ``ecc_data_post``
     - a double-bit error in the record buffer of ``prs_post``
     - passed, 30 checks
     - 61,975, the same
     - 16 and 9
   * - ``ecc_data_cube``
     - a double-bit error in the buffer of ``prs_cube_wr``
     - passed, 30 checks
     - 60,789, the same
     - 17 and 8
   * - ``overrun``
     - a capture overrun abort, then an exact frame
     - passed, 22 checks
     - 60,455, the same
     - 15 and 8
   * - ``commit``
     - commits at random cycles under traffic
     - passed, 363 checks
     - 594,759, the same
     - 163 and 75
   * - ``ecc_wbuf_record``
     - a frame record write answered SLVERR and held while a double-bit
       injection into the ring port's write buffer is armed
     - passed, 46 checks
     - 78,766, the same
     - 21 and 11
   * - ``ring_poison``
     - frame record writes read uncorrectable from the ring port's write
       buffer, once or twice, with an error, poison or both
     - passed, 99 checks
     - 300,106, the same
     - 78 and 40
   * - ``ing_reset_phase``
     - the ingress reset at two points of the stream, at any phase of both
       clocks
     - passed, 55 checks
     - 45,082, the same
     - 15 and 6

``make test-top-gate TOP_SEED=2`` passed its six cases as well, again with
the lines of the RTL runs of that seed (``abort_capture`` took 150,689 core
cycles and ``meet_commit_abort`` 48,595, the other four as with seed 1).

The table predates two RTL changes: the write response registered at the
entry of ``prs_post_ring`` and the core reset holding the write side of the
ingress FIFO in reset. After them, ``prs_ingress`` and ``prs_post`` were
synthesized again and run as the only gate models with ``make test-top-gate
TOP_GATE_UNITS="prs_ingress prs_post"``. The cases ``apb``,
``capture_128``, ``resets``, ``ing_reset_phase``, ``ring_poison``,
``ecc_wbuf_record``, ``ecc_data_post``, ``core_reset_short`` and
``ready_powerup`` passed with seed 1, and each printed the same lines as its
RTL case, core cycles included (``core_reset_short`` 138 checks and 196,147
core cycles).

The harness presets the reset synchronizers of ``prs_top`` and
``prs_ingress`` to their reset-released value, because a synchronizer
output that starts low passes no edge to the asynchronous resets behind it
before the first clock edge. A gate model of ``prs_ingress`` has no such
register to preset, so the preset is left out when ``PRS_GATE_INGRESS`` is
defined. Its flops then take the reset at the first ``ing_clk`` edge, while
the ingress reset is still asserted.

The model took 248 CPU seconds and 3.9 GB to Verilate (against 38 seconds
and 0.4 GB for the RTL model of ``make build-top``) and 384 CPU seconds to
compile with ``JOBS=2``, at most 1.2 GB per compiler. The whole build,
harness included, took about 720 CPU seconds.

Checks left out
~~~~~~~~~~~~~~~

A bound checker that reaches inside a unit cannot bind to its netlist. The
build leaves out each bind whose target is a submodule of a gate model, or
the gate model itself with any signal that is not a port, or ``prs_top``
with a signal inside a gate model, and prints each one
(``$(BUILD)/top_gate/binds.txt``). The checkers bound by module name to
primitives (``prs_ram_chk``, ``prs_async_fifo_chk``,
``prs_async_fifo_prop``, ``prs_ecc_hold_chk``) run on the instances in the
RTL units only, so the asynchronous FIFO of ``prs_ingress`` and the RAM
wrappers of the six units are not checked by them.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Reason
   * - ``prs_seq_chk``
     - ``prs_seq``
     - ``u_frames``, ``u_commit`` and the overflow flags
   * - ``prs_seq_frames_prop``, ``prs_seq_close_prop``
     - ``prs_seq_frames``
     - submodule of ``prs_seq``
   * - ``prs_seq_commit_prop``, ``prs_seq_cov``
     - ``prs_seq_commit``
     - submodule of ``prs_seq``
   * - ``prs_post_chk``, ``prs_post_prop``
     - ``prs_post``
     - pipeline valids, in-flight count and frame state
   * - ``prs_axi_chk``, ``prs_axi_cov``
     - ``prs_axi``
     - port settings and the read, write and in-flight submodules
   * - ``prs_axi_ids_prop``
     - ``prs_axi_rd``, ``prs_axi_wr``
     - submodules of ``prs_axi``
   * - ``prs_axi_arb_prop``
     - ``prs_axi_arb``
     - submodule of ``prs_axi``
   * - ``prs_safe_regs_chk``
     - ``prs_safe_regs``
     - ``u_log`` counts and clears, ring head, busy slot
   * - ``prs_safe_regs_cov``
     - ``prs_safe_regs_log``
     - submodule of ``prs_safe_regs``
   * - ``prs_ingress_chk``
     - ``prs_ingress``
     - FIFO handshakes and the synchronized ingress reset
   * - ``prs_cube_wr_chk``, ``prs_cube_wr_cov``
     - ``prs_cube_wr``
     - buffer and burst pointers, skid credits
   * - ``prs_close_chk``
     - ``prs_top``
     - the close answer of ``prs_post`` and the frame starts and half
       releases inside ``prs_seq``

``prs_top_cov`` and the checkers of the RTL units stay bound. The build has
no coverage, so the cover points are compiled but not counted.

Unit testbenches on gate models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbenches that hold one of the six units run on its gate model
with the same seeds and arguments as their RTL targets, outside ``make
test`` and CI, and with the binds into the gate model left out as above.

.. list-table::
   :header-rows: 1

   * - Target
     - Gate models
     - Result, the same as on RTL
     - Build CPU seconds and peak memory
     - Checkers left out
   * - ``test-seq-gate``
     - ``prs_seq``, ``prs_safe_regs``
     - passed, 679 checks, 374,617 cycles
     - 162, 1.3 GB
     - ``prs_seq_chk``, ``prs_safe_regs_chk``, ``prs_seq_frames_prop``,
       ``prs_seq_commit_prop``
   * - ``test-axi-gate``
     - ``prs_axi``
     - passed, 19 of 19 phases, 3,616,003 checks, 188,103 cycles
     - 87, 0.8 GB
     - ``prs_axi_chk``, ``prs_axi_ids_prop`` (two binds),
       ``prs_axi_arb_prop``
   * - ``test-axi-gate GATE_NETLIST_prs_axi=<routed netlist>``
     - ``prs_axi``, routed (150,913 generic gates)
     - passed, 19 of 19 phases, 3,616,003 checks, 188,103 cycles
     - 110, 0.8 GB
     - ``prs_axi_chk``, ``prs_axi_ids_prop`` (two binds),
       ``prs_axi_arb_prop``
   * - ``test-dfe-gate``
     - ``prs_ingress``
     - passed, 542,366 checks, 197,712 core cycles, before the core reset
       held the write side of the FIFO in reset
     - 39, 0.4 GB
     - ``prs_ingress_chk``
   * - ``test-dfe-gate GATE_NETLIST_prs_ingress=<routed netlist>``
     - ``prs_ingress``, routed
     - passed, 542,377 checks, 197,719 core cycles
     - not recorded
     - ``prs_ingress_chk``
   * - ``test-angle-gate``
     - ``prs_post``
     - passed, 255,890 checks, 74 batches, before the write response was
       registered on entry to ``prs_post_ring``
     - 325, 1.4 GB
     - ``prs_post_chk``, ``prs_post_prop``
   * - ``test-angle-gate GATE_NETLIST_prs_post=<routed netlist>``
     - ``prs_post``, routed (166,603 generic gates, its buffers removed by
       the conversion)
     - passed, 255,109 checks, 74 batches
     - 226, 1.2 GB
     - ``prs_post_chk``, ``prs_post_prop``

Each gate run printed exactly the lines of its RTL run (``make test-axi``,
``make test-dfe`` and ``make test-angle``). ``test-seq-gate`` was not run
again, because ``prs_seq`` and ``prs_safe_regs`` did not change and their
netlists have the same cell counts as before. ``prs_cube_wr`` has
no testbench of its own, and ``test-seq-reduced`` and the other reduced
builds cannot take a gate model, because their sizes differ from the
netlist's. A wrapper built with ``-GWBUF_DEPTH=64`` on ``prs_axi`` stopped
at elaboration with the size message.

The gate models are of the netlists before placement (``1_2_yosys.v``), so
buffering, resizing and clock trees of the layout are not in them, except
in the runs of ``test-axi-gate``, ``test-dfe-gate`` and ``test-angle-gate``
on the routed ``prs_axi``, ``prs_ingress`` and ``prs_post`` netlists named
with ``GATE_NETLIST_prs_<unit>``. Verilator simulates two states with random initial values, so the
runs above check function from random initial values, not X
propagation, which the Icarus check covers for the reset sequence. No
delays are annotated, so neither check is a timing check.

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
   * - ``prs_cfar_fifo/prove``
     - detection FIFO order and count, and no ECC report while no fault is
       injected (4 entries)
     - unbounded (k-induction, depth 1)
   * - ``prs_cfar_fifo_frame/prove``
     - every RAM read of the detection FIFO names the queue segment of its
       own entry, and ``ecc_tag`` two cycles later, in the cycle of its ECC
       report, names the frame of that entry. The frame queue holds exactly the segment of the last
       read and every segment with an unread entry, so it never exceeds
       its four slots and is never empty while an entry is stored (8
       entries, queue of 4, frames of one entry and ECC faults allowed)
     - unbounded (k-induction, depth 1)
   * - ``prs_cfar_fifo_frame/cover``
     - frames of one entry back to back, a full queue in reused slots with
       the FIFO below full, a read past the pointer wrap, reports of a
       frame before the open one and of a frame with no entry left to read
     - all reached within 26 cycles (limit 30)
   * - ``prs_cfar_fifo_place/prove``
     - every detection FIFO output gets from the frame queue the start,
       end, tag and half that its entry was pushed with, and no output is
       marked failed while no fault is injected (4 entries, a queue of 2
       frames)
     - unbounded (k-induction, depth 1)
   * - ``prs_cfar_policy/prove``
     - STALL and DROP lose or duplicate nothing they do not count, a start
       marker waits while the frame queue is full, and the first push after
       reset is a start marker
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

The frame-queue proof assumes what ``prs_cfar`` does at the FIFO inputs:
no push at the full mark, a start marker as the first push after reset, and
no start marker while ``frames_full`` is asserted. All three are asserted
in ``prs_cfar_policy/prove``, where the FIFO is cut, and in simulation by
the ``prs_cfar`` checker. A segment is opened by the push of its first
entry, so a frame without entries cannot reach the FIFO. A frame without
detections holds its start and end markers, and the proof also allows frames
of one entry. The induction is closed by invariants on the FIFO state (the
pointers, the queue position of every unread first entry and the segment of
the watched entry). They are proved with the properties but are not
repeated in simulation, where ``prs_cfar_fifo_frame_chk`` checks every read
against a model of all entries instead.

The FIFO proof assumes only that there is no push at the full mark and no
start marker while ``frames_full`` is asserted. The place proof assumes
both and also the frames that ``prs_cfar`` pushes: a start marker only when
no frame is open and never with an end marker, and no other push outside an
open frame. Neither proof injects an ECC fault. Both harnesses keep a copy
of every entry held in the FIFO, and their invariants require that every
stored RAM word decodes without a correction to the data pushed into it,
that the word in the RAM read register and each entry of the output stage
match their own entries, and, in the place proof, that the queue holds the
start of every unread frame in order and that every stored entry lies in a
queue slot with its own tag, half and end position. The RAM words are read
through a hierarchical reference into ``prs_ram_1r1w``.

The three harnesses are bound into ``prs_cfar_fifo`` and read its
registers by name, so their scripts stop on a port connection that
truncates and on an undriven net (``check -assert``). Without these checks
the frame-queue proof failed its induction step, not through a fault of
the design, when the queue slots gained the half and end position. The
bind then cut each slot to its low bits and left the name of the removed
read tag register as an undriven net, which the solver was free to set.

.. list-table:: Frame-queue properties on deliberate test bugs
   :header-rows: 1

   * - Test bug in a copy of the RTL
     - Properties that fail
   * - queue advanced with one segment held (``>= 2`` made ``>= 1``)
     - ``a_queue_count``, ``a_queue_held``, ``a_read_segment``,
       ``a_report_frame``
   * - ``frames_full`` never asserted
     - ``a_queue_bound``, ``a_queue_count``, ``a_queue_held``,
       ``a_read_segment``, ``a_report_frame``
   * - read frame always taken from the head slot
     - ``a_report_frame``
   * - next segment matched one entry late
     - ``a_queue_count``, ``a_read_segment``, ``a_report_frame``
   * - segment start stored one entry late
     - ``a_queue_count``, ``a_read_segment``, ``a_report_frame``
   * - queue advanced without a RAM read
     - ``a_queue_count``
   * - queue count never decremented
     - ``a_queue_bound``, ``a_queue_count``, ``a_queue_held``,
       ``a_read_segment``, ``a_report_frame``
   * - ECC report frame taken one cycle early
     - ``a_report_frame``
   * - new segment written into the head slot
     - ``a_queue_count``, ``a_read_segment``, ``a_report_frame``
   * - RAM read with nothing stored
     - ``a_read_after_push``, ``a_queue_count``, ``a_queue_held``,
       ``a_read_segment``, ``a_report_frame``
   * - ``prs_cfar`` takes a start marker while the frame queue is full
     - ``a_start_waits_queue``
   * - ``prs_cfar`` pushes a start marker that it does not take
     - ``a_push_in_frame``

Each bug was applied to a copy and never to the product RTL. With each FIFO
bug ``prs_cfar_fifo_frame/prove`` ends UNKNOWN, because its induction step
fails, and so fails the target. The table lists the properties that a
bounded copy of the task (20 cycles) fails with a trace from reset.
The ``prs_cfar`` bugs were run in ``prs_cfar_policy/prove``.
Four of the FIFO bugs were also run in ``test-cfar-fifo_frame``, which
stops at the first failing assertion, each time one of
``prs_cfar_fifo_frame_chk``: ``a_read_segment`` in cycle 12 (queue advanced
with one segment held), ``a_report_frame`` in cycle 6,941 (read frame from
the head slot), ``a_queue_count`` in cycle 6,940 (count never decremented)
and ``a_queue_bound`` in cycle 14,396 (``frames_full`` never asserted).
These bugs were applied to the FIFO before its queue held the half and end
position of each frame.

The bugs below were applied to copies of the present FIFO and RAM wrapper.
With each of them at least one of ``prs_cfar_fifo/prove``,
``prs_cfar_fifo_place/prove`` and ``prs_cfar_fifo_frame/prove`` ends UNKNOWN,
and the table lists the properties that bounded copies of the three tasks
(20 cycles, every failing assertion reported) fail with a trace from reset.

.. list-table:: Detection FIFO properties on deliberate test bugs
   :header-rows: 1

   * - Test bug in a copy of the RTL
     - Properties that fail
   * - end of frame read from a slot that is not closed
     - ``a_place``
   * - half taken from the head slot
     - ``a_place``
   * - first read after reset not marked as a frame start
     - ``a_place``
   * - end position written into the tail slot
     - ``a_place``
   * - read place written into the output stage head
     - ``a_place``
   * - read data written into the output stage head
     - ``a_order``
   * - RAM read with the output stage full
     - ``a_order``, ``a_place``
   * - ECC report frame taken one cycle early
     - ``a_report_frame``
   * - read frame always taken from the head slot
     - ``a_place``, ``a_read_segment``, ``a_report_frame``
   * - queue advanced with one segment held
     - ``a_place``, ``a_queue_count``, ``a_queue_held``,
       ``a_read_segment``, ``a_report_frame``
   * - RAM written with inverted data
     - ``a_order``
   * - half of a new frame not stored
     - ``a_place``
   * - count not raised by a push
     - ``a_count``, ``a_held_bound``, ``a_order``, ``a_queue_count``
   * - output valid with the stage empty
     - ``a_count``, ``a_held_bound``, ``a_no_read_empty``, ``a_order``,
       ``a_place``, ``a_queue_count``
   * - ``prs_ram_1r1w`` injects a fault on every other write without
       ``inj_arm``
     - ``a_count``, ``a_no_ecc_event``, ``a_no_failed``, ``a_order``,
       ``a_place``

A FIFO stage overrun (RAM read with the stage full) fails only invariants
in the frame-queue task, and the RAM fault passes it, because its
properties allow ECC faults.

``make BUILD=build-formal formal`` passed 14 of 14 tasks in 71 seconds of
wall time and 128 seconds of processor time (user and system, measured with
``/usr/bin/time``) on the shared machine, at a load average of about 9 on
its six cores. The table gives the figures that SymbiYosys reported for
each task in that run, in whole seconds. The bounded FIFO and place tasks
that the two new proofs replace took 93 to 236 and about 146 seconds. The
target was not run on a dedicated 2-core machine. The ring task keeps its
limit of 480 seconds, which was raised after a run under heavier load timed
out.

.. list-table:: Formal task run times
   :header-rows: 1

   * - Task
     - Wall (s)
     - Processor (s)
   * - ``prs_async_fifo/prove``
     - 39
     - 39
   * - ``prs_seq_frames/bmc``
     - 9
     - 10
   * - ``prs_cfar_fifo/prove``
     - 0
     - 0
   * - ``prs_cfar_fifo_place/prove``
     - 0
     - 0
   * - ``prs_post_ring/bmc``
     - 19
     - 19
   * - ``prs_cfar_policy/prove``
     - 1
     - 1
   * - ``prs_seq_frames/prove``
     - 18
     - 18
   * - ``prs_seq_commit/prove``
     - 2
     - 2
   * - ``prs_axi_rd/bmc``
     - 3
     - 3
   * - ``prs_axi_wr/bmc``
     - 4
     - 4
   * - ``prs_axi_arb/read``
     - 1
     - 1
   * - ``prs_axi_arb/write``
     - 0
     - 0
   * - ``prs_cfar_fifo_frame/prove``
     - 3
     - 3
   * - ``prs_cfar_fifo_frame/cover``
     - 17
     - 17

Run alone under ``/usr/bin/time``, the four detection FIFO tasks took 0.9,
1.1, 2.8 and 18.5 processor seconds (``prs_cfar_fifo/prove``,
``prs_cfar_fifo_place/prove``, ``prs_cfar_fifo_frame/prove`` and its cover
task).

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

The rows on lines of ``prs_angle`` and ``prs_post`` name
``test-angle-reduced``, those of ``prs_dfft`` and ``prs_cfar`` name
``test-dfft-reduced``, and those of ``prs_rfft`` name ``test-rfft-reduced``.
The reduced builds hold every mutated line, kill these rows, and build and
run in less time than the full-size ones. M06 (``prs_post_ring``) names
``test-top-ecc``, because ``test-angle-reduced`` passes with it.

The copies are compiled for a short build rather than the fastest run. The
generated files are larger than in the test builds, the Verilator library
of the top-level copy is not optimized and the unit copies share one build
of it, the top-level harness is compiled at -O1 instead of -O2, and the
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

``make mutants MUTANT_PARALLEL=2`` (two testbenches at a time) on the
shared machine killed 29 rows and waived M24 in 10.8 CPU minutes. The six builds took 7.3 CPU minutes (the top-level model
and its harness 4.4), the control runs 1.2 and the 30 rows 2.3. M02 is the
longest row (51 CPU seconds), because ``test-top-capture_512`` fails only
when it stops waiting for a record after 308,896 cycles.

CI run time
-----------

``make ci`` builds the top-level model with lint and elaboration beside it,
starts the mutants as soon as the suite leaves a core idle and runs the
proofs after the coverage report while the mutants run. The latest
measurement, ``.ci/run`` of commit c7be249 from a clean clone with an empty
HOME on cores 0 and 1 (``taskset -c 0,1``) of a machine with no other
project run beside it, passed in 67.4 minutes of wall time with 107.6 CPU
minutes in the suite (155 passed, 2 known failures), coverage of 98.4 % of
lines and 97.8 % of branches with 89 of 89 cover points, formal 14 of 14
and mutants 29 killed with M24 waived (14.3 CPU minutes). The run before it, of commit
b1af6d8 on two cores of another machine beside a layout and long runs, took
39.1 minutes with 64.7 CPU minutes in the suite and 7.6 in the mutants. The
RTL and tests of the two commits are the same; each target took about 1.7
times the CPU time on the later machine.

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

``make switching`` passed on the current RTL. Its 1,004 frames matched the
model for the profile armed at the start of each, none was lost or
dropped, and every frame after the 41 injected aborts (14 framing, 27 ECC)
was exact. A frame recorded before a racing commit settled fails only if it
was checked against a profile it did not take. The four seeds took
52,935,546 core cycles in all. The harness spaces frames with a Doppler
write-back rate of 0.508 beats per cycle, faster than the frame-timing rule
allows, so its frames come closer together than the rule requires. The
longest processing time seen was 0.77 of the harness's bound.

``make latency`` and ``make fullrate`` passed on the release candidate's
RTL, taking 2,977,309 core cycles (``latency``) and 4,850,283
(``fullrate``).

``make accuracy`` passed on the current RTL with ``ACCURACY_PARALLEL=2``.
It matched 549 of 549 targets over the six seeds and 37 of 37 in the
single-transmitter run. Each seed took about 2.51 million core cycles and
the single-transmitter run 531,798.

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
followed the error response by 62 cycles (Doppler write-back) and 129
cycles (gather) at every offset, in CI and in the 28 offsets of each with
``--opt all=1`` (1,015,287 core cycles each, seed 1), so those bursts hold the
record itself and cross the close only as the reference frame places it.
Only the ring write was answered after the frame record response, and there
the grant waited for it. With ``--opt all=1`` its error response was placed
in every cycle from 8 before to 19 after the frame record response, and all
28 frames were recorded aborted (1,015,287 core cycles, seed 1).

``test-top-abort_at_close`` places the frame watchdog in the cycle of a
close grant. ``test-top-close_stray_beat`` places a ``CHIRP_COUNT`` report
around the close. With ``--opt all=1`` the report fell between 8 cycles
before and 20 cycles after the frame record response, in steps of about
four cycles set by the ingress clock, and all 28 frames stayed good as
specified (1,048,444 core cycles, seed 1). ``test-top-spec_irq_head`` reads
RING_HEAD at each offset from a pinned write response. In its 37 trials the
head showed 6 cycles after the response and ``irq_frame`` rose at the same
offset every time.

Long versions of CI cases
-------------------------

Several cases run a sample of their sweep or matrix in CI. The test plan
lists them under CI and long versions.

* ``make top-long`` runs the top-level cases of ``TOP_LONG_CASES`` whole
  with ``--opt all=1``, among them ``capture_1024``, whose frame CI runs
  inside ``sizes``. On commit bcb6203 its 27 cases were run on seed 1,
  and every case passed. Some CI cases lost a leading good frame, which the long
  versions of ``ecc_multi``, ``errpair_sources``, ``safety_dwin_ct``,
  ``safety_steer_reo``, ``safety_rfft_pair``, ``safety_band`` and the ECC
  table, shadow and absent-RAM cases keep.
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
