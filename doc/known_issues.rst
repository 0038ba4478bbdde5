Known issues
============

Each line is a failing test, a missed or unmeasured target, a feature not yet
built or a weakness found by review, by a designer or by a probe, with its
reason. Tests listed in ``dv/tests/known_failures.txt`` still run in
``make test`` and are reported as known failures.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``test-top-inflight``
     - The case asks for four frames holding AXI bursts and a fifth
       requesting. The ports cannot build it under the specification's own
       rules: a frame whose write-back is held never writes its record, the
       frames without a half behind it are recorded in frame order and so
       never write theirs, a third frame can capture only after a half owner
       has released with no burst in flight, and ``prs_post`` issues one
       frame's ring writes at a time. Only two frames held bursts, so the case
       fails its own set-up check. ``test-top-inflight_worst`` builds the
       worst case the ports allow (capture of *N* + 1, Doppler and gathers of
       *N*, the ring write of *N* - 1 and a commit check) and passes. The
       eight-entry table and its assertion are covered by ``test-axi`` (held
       frames).
   * - ``test-model-ddm_headroom``
     - A 12-transmitter DDM target at ``dop_shift`` = ``dop_log2`` reaches
       52.8 dB SQNR, below 60 dB, because each transmitter carries 1/12 of
       full scale. ``dop_shift`` = ``dop_log2`` - 3 gives 66.6 dB. DDM
       profiles need a ``dop_shift`` about log2(``n_tx``) below ``dop_log2``.

Runs outside CI
---------------

.. list-table::
   :header-rows: 1

   * - Run
     - Status
   * - ``make switching``
     - Passed on the release candidate's RTL with the narrowed check, in
       which a frame recorded before a racing commit settled fails only if
       it was checked against a profile it did not take. Seeds 1 to 4 ran
       251 frames each side by side (``SWITCH_SEEDS="1 2 3 4"
       SWITCH_FRAMES=251 SWITCH_PARALLEL=4``), 1,004 frames in all, over the
       seven profiles (169 at 128 points CA, 169 GO, 183 decimation 2 SO,
       157 two-transmitter OS, 38 at 1,024 points, 145 at 64 Doppler points,
       143 DDM). Every frame matched the model for the profile armed at its
       start, none was lost or dropped, and every frame after the 41
       injected aborts was exact. Of the commits timed around a frame start,
       118 were ordered before it (the latest 11 cycles after the frame was
       queued) and 229 after it (the earliest 8 cycles after). The four
       seeds took 46,681,412 core cycles in all. The harness spaces frames
       with a Doppler write-back rate of 0.508 beats per cycle, faster than
       the frame-timing rule allows, so its frames come closer together than
       the rule requires. The longest processing time seen was 0.76 of the
       harness's bound. The counts of frames, commits, rejections and
       aborts are the same as in the run on the tree before the last changes
       to ``prs_rfft``, ``prs_angle``, ``prs_dfft`` and ``prs_seq``.
   * - ``make latency``, ``make fullrate`` and ``make accuracy``
     - ``make latency`` and ``make fullrate`` passed on the release
       candidate's RTL, built without coverage, with the figures given in
       the README. The runs took 2,977,309 core cycles (``latency``) and
       4,850,283 (``fullrate``). ``make accuracy`` was run in two parts,
       ``ACCURACY_SEEDS="2 3 4"`` and ``ACCURACY_SEEDS="5 6 7"``, because
       four cores were shared with the other runs. Each part alone fails its
       own count of at least 500 targets, and the README figure is the sum
       of the six seed logs by the target's own summing script. Each seed
       took about 2.51 million core cycles and the single-transmitter run
       531,977. ``test-e2e-accuracy_sqnr`` was run on the same build.
   * - ``make synth``
     - Each unit is synthesized and timed alone at the slow corner, hold
       unchecked before placement. The flow's own timing step did not finish
       on the largest units in the time available, so ``prs_rfft``,
       ``prs_dfft`` and ``prs_angle`` are timed as lean designs
       (``SYNTH_LEAN``), by OpenROAD after ``repair_design
       -pre_placement`` where they are also named in ``SYNTH_BUFFERED``.
       That timing has no wire delay and no timing
       repair, so its slack is not a placed result. ``prs_rfft`` (901,029
       cells) meets the core clock by 80.2 ps with buffered nets
       (``make synth-prs_rfft SYNTH_LEAN=prs_rfft SYNTH_BUFFERED=prs_rfft``).
       Its worst path is logic depth in the ECC report of a delay-line RAM,
       and the 8,573.6 ps it failed by with no net buffered was the missing
       buffer tree of one reorder-buffer read-address bit with 257 loads.
       These figures are from the tree before the delay lines dropped their
       stored valid, start and size bits. On the current tree ``make
       synth-prs_rfft SYNTH_LEAN=prs_rfft SYNTH_BUFFERED=prs_rfft
       SYNTH_MEMORY=9`` stopped after 5.5 minutes in the Yosys technology
       mapping at the 9 GB address-space cap (8.9 GB peak) on a shared
       machine, so its cell count and slack are missing.
       ``prs_angle`` (1,476,969 cells) meets the core clock by 13.5 ps with
       buffered nets on the current RTL (``make synth-prs_angle
       SYNTH_LEAN=prs_angle SYNTH_BUFFERED=prs_angle``). Its worst path runs
       from the read register of the lane 0 calibration flop memory through
       its SECDED correction into the calibration product. Before the
       corrected and uncorrectable flags and their information were
       registered ahead of the merge, the unit failed by 30.4 ps (TNS
       -127.5 ps, 9 endpoints) on the path from a vector RAM macro through
       its SECDED decoder into the stage 1 counts of ``u_ecc_merge``. That
       path now has a register of its own at its end, and the worst path into
       ``u_ecc_merge`` has +1,010.3 ps. The 4,744.0 ps the earlier tree
       failed by with no net buffered was the missing buffer tree of one
       vector RAM read-address bit with 192 loads. The unbuffered timing was
       not run again.
       ``prs_dfft`` (1,411,464 cells, 298,617 µm\ :sup:`2`) fails the core
       clock by 213.0 ps with buffered nets (TNS -18,396.0 ps, 95
       endpoints, ``make synth-prs_dfft SYNTH_LEAN=prs_dfft
       SYNTH_BUFFERED=prs_dfft SYNTH_MEMORY=9`` on the current RTL of the
       unit). Every failing endpoint is a register of ``u_ecc_merge``.
       The worst path starts at the read data of the
       write-buffer macro (218 ps), crosses its SECDED decoder (about
       840 ps), the test in ``u_ecc_hold`` for a report from any of the 61
       sources that it does not hold (about 360 ps) and the merge's first
       stage (about 375 ps) into ``group_corr_info_q``, with no net above a fanout of 10, so
       buffering cannot close it. ``prs_dfft`` feeds its RAMs' reports to
       the hold and the merge without a register. Registering the flags and
       their information ahead of the hold, as ``prs_angle`` now does,
       would leave the decoder path alone in its cycle and delay the ECC
       event by one cycle. The change is in the RTL of ``prs_dfft`` and has
       not been made. The synthesis took 38 minutes of wall time (2.9 GB
       peak) and the buffered timing 27 minutes (6.7 GB resident) on one
       core of the shared machine. ``repair_design`` added 22,776 buffers.
       The whole block synthesized on an earlier tree, but its timing step
       was stopped by lack of memory (24 GB). Its synthesis on the current
       tree, to be timed by OpenSTA alone, had not finished after two hours,
       so paths between units are timed only against the 35 % port budgets.
   * - ``make pnr``
     - Built for the units that fit whole (``prs_ingress``,
       ``prs_safe_regs``, ``prs_cube_wr``, ``prs_axi``, ``prs_seq``,
       ``prs_post``). Only the runs named in README have finished, and
       ``prs_ingress``, ``prs_safe_regs`` and ``prs_cube_wr`` are clean.
       ``make pnr-prs_safe_regs`` on the current RTL is clean, with +21.7 ps
       of WC setup slack on the path from ``apb_paddr`` through the register
       decode to ``apb_pslverr``, which is left 30 % of the period by the
       two port budgets.
       ``make pnr-prs_axi`` with a minimum core input delay of 10 %
       stopped in clock-tree synthesis with RSZ-0060 after 11,372 hold
       buffers. The tree's insertion delay reached 490 ps at the WC corner
       (171 ps of it from the clock port to the first buffer), against a
       minimum input delay of 174 ps, so 3,831 endpoints failed hold: 880
       reset removal checks on the unit's ``core_rst_n`` and 2,951 input
       registers and macro inputs. With a minimum of 30 % the run passed
       clock-tree synthesis with 109 hold buffers on 97 endpoints, but it
       was stopped unfinished in global routing. ``make pnr-prs_axi`` has
       not been run again. ``make pnr-prs_cube_wr`` on the current RTL of
       the unit, with a minimum core input delay of 30 %, is clean (28,037
       cells, 5,361 µm\ :sup:`2`, every net routed, 0 DRC violations,
       setup +68.2 ps WC and +396.7 ps BC, hold +71.3 ps WC and +26.3 ps
       BC, TNS 0 at both corners). Clock-tree synthesis inserted 898 hold
       buffers on 167 endpoints. The run took 3 hours of wall time on two
       cores, 2 hours 12 minutes of it in seven iterations of detailed
       routing. An earlier run with a minimum of 10 % was stopped
       unfinished in detailed routing. These runs were made beside synthesis and simulation on the shared
       machine, where the detailed route of the 13,538-cell
       ``prs_safe_regs`` took 106 minutes. ``prs_post`` (69,990
       synthesized cells) was not laid out, because the flow needs about 18 GB
       for 60,000 cells and at most 7 GB was free on the shared machine.
       ``prs_seq`` was not laid out after its timing change.
       The minimum core input delay of 30 % assumes that the far side
       launches from a tree as slow as the unit's own. It is one figure for
       both corners, so at the BC corner, where the tree is faster, it is
       optimistic, and the paths between units are timed with the real tree
       only in a whole-block layout, which has not been made. The larger
       units (``prs_dfe``, ``prs_rfft``, ``prs_dfft``, ``prs_cfar``,
       ``prs_angle``) need reduced sizes set by parameters, which are not
       built.
   * - ``make gate-xreset`` and the gate-level top-level test
     - The whole-block netlist was not checked, because ``make
       synth-prs_top`` had not written it. On unit netlists, where inputs
       from other units are held at 0, the synthesized ``prs_ingress``
       (``make synth-prs_ingress``) and ``prs_axi`` (``make pnr-prs_axi``)
       pass, and so does the synthesized ``prs_safe_regs`` (``make
       synth-prs_safe_regs``) now that PREADY and PSLVERR are both gated by
       PSEL. Its routed netlist from ``make pnr-prs_safe_regs`` passes
       as well.
       The Icarus run of the whole block may not fit the machine: the
       46,352-cell ``prs_axi`` netlist took 450 MB to compile and 250 MB to
       run, and the 16,729-cell ``prs_ingress`` netlist 210 MB and 80 MB,
       about 8 KB and 6 KB more per cell, which is 38 GB and 27 GB for the
       4.7 million cells of the block's last synthesis. The gate-level
       top-level test is not built. Verilator took 1.3 GB and wrote 58 MB
       of C++ for the ``prs_axi`` netlist, so the whole block would need
       about 130 GB to Verilate and several GB of C++ to compile, far more
       than the 24 GB of the machine.
   * - ``make ecc-rfft-1024`` and ``make abort-sweep``
     - Longer versions of the range FFT delay-line injection (1,024 points)
       and of the abort matrix (seeds 2 to 9, every cell). ``make
       ecc-rfft-1024`` injects into ``RFFT_DLY`` instances 0 to 4 (the five
       stages of pipeline 0). It passed on the release candidate's RTL with
       one uncorrectable read and exactly one aborted victim frame per
       instance (1,974,316 core cycles, 155 checks). The other 15 instances,
       run from the same binary in three runs of five with ``--opt first``
       and ``--opt count``, passed on the tree before the last change to the
       delay-line control of ``prs_rfft`` and have no run on the release
       candidate. ``make abort-sweep`` passed all 216 cells, 27 per seed, on
       that earlier tree, as listed in the README, and has no run on the
       release candidate.

   * - ``make formal``
     - Eleven SymbiYosys tasks under ``dv/formal`` pass. ``make ci`` runs
       the target beside the mutants. On the shared 8-core machine it took 6.3 minutes
       of wall time and 3.5 minutes of processor time, two tasks at a time.
       It was not run on a dedicated 2-core machine. An earlier run under
       heavier load timed out in the FIFO and ring tasks, whose limits were
       then raised to 600 and 480 seconds.

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - 575 MHz core clock and 160 MHz ingress clock
     - Met in every unit timed by ``make synth`` with buffered nets
       (``prs_seq`` +106.2 ps since its frame start reaches the in-flight
       count through a register, ``prs_rfft`` +80.2 ps, ``prs_angle``
       +13.5 ps). ``prs_dfft`` fails by 213.0 ps in its ECC merge (see
       ``make synth`` above), and the whole block is not timed.
   * - CI time on a 2-core machine
     - Missed. The requirements aim at half an hour for CI. ``.ci/run``
       from a clean clone of the current tree, with an empty HOME and
       limited to cores 0 and 1 of the shared 8-core machine (``taskset -c
       0,1``), passed in 76.5 minutes of wall time and 151 CPU minutes:
       lint and elaboration beside the top-level model build, the suite
       with coverage (134 passed, 2 known failures, about 63 minutes),
       coverage (98.3 % of lines, 97.6 % of branches, 89 of 89 cover
       points), formal (11 of 11) and mutants (29 killed, M24 waived, 28.2
       CPU minutes). The best 2-core run, 59.2 minutes and 117 CPU minutes
       on the tree before the ``spec_*``, ``late_close_*`` and
       ``close_stray_beat`` cases, the present ``abort_reason_late`` and the
       new groups of ``test-rfft``, ``test-dfft`` and ``test-angle``, ran
       under a lighter load, and the same tests ran about a sixth faster in
       it than in the run before it. The machine's load was high during the
       last run, with two syntheses, a layout and the acceptance runs on the
       other six cores.
       ``make ci`` builds the top-level model with lint and elaboration
       beside it, starts the mutants as soon as the suite leaves a core idle
       and runs the proofs beside the mutants. Two ideas were measured and
       dropped. With coverage, the top-level model built with
       ``OPT_FAST=-O2`` ran ``test-top-commit`` (628,124 core cycles) in
       174.5 CPU seconds against 140.8 at ``-O1``, and
       ``test-top-capture_128`` in 16.5 to 18.2 CPU seconds against 13.7 to
       14.4, while a sample of 12 of its source files took 9 % longer to
       compile, so ``-O1`` stays. In a profile of ``test-top-capture_128``,
       19 % of the samples fell in the 32 beamformer lanes, mostly in the
       bound RAM assertions and the SECDED encoder and decoder of the lanes'
       RAM wrappers, which run every cycle. The cost of the coverage
       counters was not measured, and ``test-top-commit`` and the mutant
       control runs were not shortened.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - DFE filter products
     - Each decimation filter has one constant product per symmetric tap
       pair and centre tap (15 for *h*\ :sub:`p` and 4 for *h*\ :sub:`h`
       per lane and component), and loads it only on steps whose output is
       kept, at most every other step. Sharing one product between two pairs
       on alternate instants would halve their number, but each shared
       product would need a coefficient multiplexer and a full 17 x 16
       multiplier in place of constant signed-digit terms, so it is not
       expected to be smaller and was not built. That form was not run
       through ``make synth-prs_dfe``. Steps can also arrive one per cycle (a
       chirp end drains the look-ahead ring that way), so sharing one product
       among more pairs would need an elastic buffer ahead of the filters.
   * - Range FFT delay-line errors
     - A failing read that reaches only samples of a chirp cut short by an
       abort, after they have left their line, can go unreported. The frame
       of such a chirp is aborted already.
   * - Held ECC reports
     - A window, reorder-buffer or poisoned-chirp report of ``prs_rfft``, or
       a Doppler window report of ``prs_dfft``, that is held and whose RAM
       fails again is presented at once. It is counted but not named when
       another held report is presented in the same cycle, or when it is a
       corrected read and an uncorrectable read falls in that cycle, as the
       specification allows. ``test-rfft`` checks the counts and the named
       report of two held ``prs_rfft`` reports presented in one cycle, and
       ``test-dfft`` builds both cases for ``prs_dfft`` with forced report
       flags (the ``same_cycle_held_*`` cases) and found every report as
       specified. In ``prs_dfft`` the hold sits between the RAM decoders and
       the first stage of the ECC merge, and that path has not been timed.
   * - Sequencer ECC report
     - ``test-seq`` places a corrected ``STEER_REO`` read in a cycle in which
       two other units report, but no test places reads of a slot RAM and of
       ``STEER_REO`` in one cycle of the report of ``prs_seq``.
   * - Steering buffer in the model
     - The reference model's commit check has no input for an uncorrectable
       ``STEER_REO`` read, so ``test-seq`` takes the expected ``COMMIT_ECC``
       from the model's image ECC input.
   * - Twiddle table coverage
     - No test reads every index through ``prs_twiddle_rom``. The generator
       checks the folded table against the full one, and each unit test
       reads the indices of its own sizes. The range and Doppler FFTs use
       only indices below 768, so octants 6 and 7 are read only by the angle
       rotation, and whether ``test-angle`` reaches every index of them has
       not been checked.
   * - Sequencer queues
     - The error and repair queues of ``prs_seq`` are sized from their worst
       case and guarded by overflow assertions in every test, but no test
       fills either queue to its limit.
   * - Abort records in ``prs_angle``
     - ``prs_angle`` keeps one record per frame number modulo 64 for aborted
       owners whose start marker is still to come (design review, row 46).
       ``test-angle`` covers 62 aborted owners of one half at once and a
       frame aborted after the next start marker was taken. The bound of fewer than 64 waiting frames is
       reasoned from the depths of ``prs_seq``, ``prs_dfft`` and
       ``prs_cfar`` and is not reached by any top-level test. The bound
       checker asserts in every test that holds ``prs_angle`` that no record
       waiting for its start marker is replaced.
       ``test-top-abort_reason_late`` builds one aborted owner behind a later
       one: the victim frame is aborted by its own frame watchdog 11,467
       cycles after its last Doppler write-back response, while the ring
       writes of the busy frame ahead of it are held, and the next frame
       takes its half and is cut. The victim is recorded with
       ``WATCHDOG``. The ports do not show whether the victim's start marker
       reached ``prs_angle`` before or after the takeover, so the case shows
       the outcome but not which lookup gave the reason, and no cover point
       names the records. ``test-angle`` drives the half state itself and
       checks the records directly.
   * - AXI request port rate
     - Each request port of ``prs_axi`` accepts at most one burst every two
       cycles, because its ready comes from a registered lookup. A single
       port issuing one-beat bursts back to back would reach 0.5 beats per
       cycle. The rate of the block's one-beat bursts (chirp exponents, and
       ring records with a ring burst length of one) has not been measured
       against this limit, and ``test-axi`` measures throughput with 16-beat
       bursts only.
   * - Close grant and late offers
     - ``prs_seq`` sees the request ports of ``prs_axi`` one cycle late, like
       the ask of ``prs_post``. A request of a frame first offered in the
       cycle after the ask, or later, would not hold the grant. No unit
       offers a request of a frame that it has passed on (interface
       specification, Detection ring), and the close checker of the
       top-level model fails such a request. The hold on an offered request
       is shown by ``test-seq`` only, because no top-level case makes a unit
       offer a request of a frame at its ask. ``prs_seq`` answers an ask of
       a frame that holds no half without a reason, and the asks still on
       their way when an abort releases the half get that answer. By the
       RTL, ``prs_post`` has left the wait one cycle earlier and ignores it,
       so the margin is one cycle. The close checker counts only the answers
       that ``prs_post`` takes (test plan, Close checker).
   * - Half release and late offers
     - The release of an aborted frame's half and the end of the hold on a
       handed-over half wait until no request of the frame was offered in
       the cycle before and the half state has shown the abort for five
       cycles, which covers the four-cycle stop bound of ``prs_dfft`` and
       ``prs_angle`` and the registered offers (design review, row 48). The
       release is shown by ``test-seq`` and the unbounded ``prs_seq_frames`` proof.
       The close checker fails a request of a frame on a cube port after its
       half was released or its hold ended, but it does not compare a
       release with its own count of bursts in flight, and that check has
       not been shown to fail. On a copy with an early release (test plan,
       Close checker) no top-level case offered a request of the frame after
       the release, and the failing cases stopped on the sequencer
       assertions first. A fault that makes a unit offer late, as a delayed
       half state in ``prs_dfft`` would, was not built. No top-level case is
       known to make a unit offer a burst of an aborted frame inside the
       margin, and the four-cycle stop bound of the two units is taken from
       the specification, not measured at the top level.
   * - Late error responses around the close
     - ``prs_seq`` now holds the close grant also for a request of the frame
       offered and not yet accepted (see Close grant and late offers).
       ``test-top-late_axi_error`` answers the last Doppler write-back burst
       of a frame 20,000 cycles late with SLVERR and passes on the tree
       before the close grant as well, because the frame's first ring write
       came 30 cycles after that response in both runs.
       ``test-top-late_close_doppler``, ``test-top-late_close_gather`` and
       ``test-top-late_close_ring`` answer the last Doppler write-back burst,
       the last gather read or the first ring write of a frame with SLVERR,
       placed against the frame record response and ``irq_frame`` of a
       reference frame. Every frame was recorded aborted with ``AXI_RESP``.
       The frame record followed the error response by 61 cycles (Doppler
       write-back) and 129 cycles (gather) at every offset, in CI and in the
       27 offsets of each with ``--opt all=1`` (980,599 core cycles each, seed
       1), so those bursts hold the record itself and cross the close only as
       the reference frame places it. Only the ring write was answered after
       the frame record response, and there the grant waited for it. With
       ``--opt all=1`` its error response was placed in every cycle from 8
       before to 18 after the frame record response, the last 8 of them after
       the reference frame's ``irq_frame``, and all 27 frames were recorded
       aborted (980,599 core cycles, seed 1). These cases do not make a unit
       offer a burst of a frame after its frame record, so the hold on an
       offered request is shown by ``test-seq`` only.
   * - Closes without a record
     - A frame closed without a frame record (ring full) or with a record
       already written as aborted or dropped does not ask ``prs_seq`` for a
       grant, so an abort of it that meets the close is logged only. No
       record is published good in either case. Because such a frame gets
       no grant, the close checker does not check its requests after the
       close.
   * - Meetings without a test
     - ``test-top-abort_at_close`` places the frame watchdog in the cycle of
       a close grant. An AXI error of a frame cannot meet its own grant,
       because its burst stays in flight until the error is reported and
       the grant waits until no burst has been in flight for two cycles.
       ``test-top-late_close_ring`` therefore places the error response
       around the frame record response instead, and the frame is recorded
       aborted at every offset. An ingress abort cannot name a frame whose
       close is being granted, because ``prs_ingress`` aborts only its open
       frame (framing errors and ``INGRESS_RESET`` alike) and a frame asks
       for its close only after its capture is done. The only ingress report
       that can name such a frame is ``CHIRP_COUNT`` for a beat after it,
       which ``test-top-close_stray_beat`` places around the close. With
       ``--opt all=1`` the report fell between 8 cycles before and 20 cycles
       after the frame record response, in steps of about four cycles set by
       the ingress clock, and all 27 frames stayed good as specified
       (1,012,417 core cycles, seed 1). Error responses to a read and a
       write burst of the same frame in one cycle are placed for a Doppler
       read and a Doppler write-back
       only (``test-top-meet_axi_frame_errors``). Gathers and ring writes of
       one frame are not met with each other or with the Doppler bursts. The
       other meetings of the interface
       specification are swept over a few cycles by the ``meet_*`` top-level
       cases, but the ports do not show every meeting cycle. The cycle in
       which a frame-start beat is taken on the core side, and the cycle of a
       ring reservation, are not visible, so ``test-top-meet_enable`` and
       ``test-top-meet_ring_tail`` check that each outcome is whole and that
       the sweep crosses from one outcome to the other once, not the exact
       cycle. ``test-top-meet_commit_abort`` and
       ``test-top-meet_abort_order`` take the cycle of an abort from the
       error log outputs, as the specification allows, because every unit
       presents an abort and its log report in the same cycle. The cycle in which
       RING_HEAD moves is not visible either. ``test-top-meet_irq_clears``
       takes it from the rise of ``irq_ring`` after a publication without a
       tail write, four cycles before that rise, and assumes that the head
       then moves the same number of cycles after the record's write
       response in every pass. ``test-top-spec_irq_head`` reads RING_HEAD
       at each offset from a pinned write response, and in its 37 trials
       the head showed 5 cycles after the response and ``irq_frame`` rose
       at the same offset every time. The specification gives that delay
       for records written as aborted or dropped. The case measures it for
       dropped frames only, and the delay of a good record, which waits for
       the close grant of ``prs_seq``, is not given by the specification.
   * - Ring tail
     - RING_TAIL is stored as written, with no check against RING_SIZE or
       the head and no ``PSLVERR``, while an illegal RING_SIZE write gets
       ``PSLVERR``. A tail index at or above RING_SIZE, or a tail that passes
       the head, makes ``prs_post`` drop records while the ring has room or
       write over unread ones, and makes the unread count and ``irq_ring``
       wrong. Records stay inside the ring. No test writes such a tail.
   * - Specified cycles not measured
     - The cycle in which STATUS bit 1 clears after the last capture write
       response, the cycle of ARMED and of a ``COMMIT_STEER`` rejection
       after the last read beat of the steering matrix, and the delay from
       the last ring write response to RING_HEAD for a good record are not
       given by the specification. The COMMIT_STATUS fields by result, the
       return of a superseded slot to IDLE two cycles after the FRAMES_*
       step of its last frame, DET_DROPPED, the shadow wait states and the
       read-back of ECC_INJECT bits 30:0 are specified from the RTL. Which of
       them the existing tests check exactly was not reviewed.
   * - Frame-timing rule
     - The write-back term during capture uses the time a write ID is held
       with the reference memory (about 200 cycles), so the rule depends on
       the memory's latency. The Doppler term alone is slightly optimistic
       (1,086,195 cycles measured against 1,074,700 in ``make latency``); the
       bound *T* holds because beam batches overlap the Doppler work. The
       gather time *G* of a batch is given only approximately, so tests of
       the rule use an estimate.
   * - DDM gather rate
     - A DDM gather reads 2-beat bursts, so it is latency-bound. Below about
       22 beams the gather time *G* of a batch exceeds *beams* x *V*, and the
       gather sets the pace of DDM profiles.
   * - Symmetric band tables
     - A band table whose occupied bands repeat under a cyclic shift passes
       the range checks, but the band search cannot tell the shifts apart and
       reports the lowest.
   * - CFAR storage
     - The CFAR RAMs hold about 0.70 Mbit (line store, fold and unfolded
       lines), against the architecture's estimate of 0.3 Mbit.
   * - OS-CFAR on the Doppler arm
     - A 32-cell rank network (496 comparators) replaces the sorted insertion
       array of the architecture. The result is exact, the area larger.
   * - Ring writes
     - ``prs_post`` starts a frame's record write only after the previous
       frame's ring write has its response. The specification allows several
       frames to hold ring writes at once but does not require it.
   * - Reorder buffer rate
     - The range FFT reorder buffer holds two 1,024-point chirps. Three
       1,024-point chirps back to back at one vector per cycle overwrite it.
       The ports give at most about 0.56 vectors per cycle, so only the unit
       testbench could reach it.
   * - Power-up in the testbench
     - Verilator runs the asynchronous reset branch of a flop only on an edge
       of its reset. The flops behind a reset synchronizer are reset by its
       output flop, whose initial value is random, so when that value was
       already low they kept their random contents up to the first clock
       edge, although silicon clears them at power-up. The testbench
       therefore sets the output flops of the three reset synchronizers
       (``u_core_rst_sync`` and ``u_ing_rst_sync`` in ``prs_top``,
       ``u_ing_rst_sync`` in ``prs_ingress``) high before the first
       evaluation of the model, and then drives both reset inputs from high
       to low, so every reset falls before the first clock edge. These three
       flops are the only state that does not start random. They are
       reached by the simulator's internal names, so a reset synchronizer
       added to the RTL must also be added to the testbench, or the flops
       behind it are again reset only at the first clock edge.
       ``test-top-ready_powerup`` runs with every checker on from time zero
       over 64 random initial states and requires the AXI valids,
       ``apb_pready``, the interrupts and the error pair to be low while
       ``core_rst_n`` is asserted, before the first clock edge as well.
   * - Safety test coverage
     - ``make ecc-sweep`` arms a double-bit injection into every instance of
       the RAM table, one group of RAMs per run, and requires that exactly
       the victim frame is aborted with its reason and that the next frame
       is exact, or for the shadow RAM and ``STEER_REO`` that the commit is
       rejected and the running slot is untouched. All 15 groups (196
       instances) were run on the RTL before the last changes to ``prs_rfft``, ``prs_angle``, ``prs_dfft`` and ``prs_seq`` with seed 1, each group as its
       own run of the ``ecc_sweep`` case that the target calls, and every
       instance passed. The 23 ECC cases that the target runs after the
       groups also passed with every site. The groups, the cases and their
       cycle counts are listed in ``doc/safety_sweeps.rst``. In that run its ``front`` group still let a range FFT
       delay-line victim below 1,024 points go unaborted, which the
       specification does not allow, although every ``RFFT_DLY`` instance
       aborted its victim on the first try. The ECC cases now require the
       abort on the first try at every size, and the ``front`` group passed
       again under that rule (1,287,157 core cycles, 755 checks). CI runs samples: ``CFAR_BAND`` 2, 7,
       10 and 13, ``ANGLE_VEC`` 5, 18 and 27, ``ANGLE_ACC`` 6 and 21, and
       ``DFFT_DLY`` 10 at 256 Doppler points. The band-line cases place a
       target at range bin 0 in folded cells *j* and *j* + 4 and arm the
       injection between DDM frames, so the first word that the victim
       writes into instance 4 *k* + *j* is read at least by a band search.
       Instance 10 aborts its victim there as specified. With the targets
       moved to range bin 3 (``--opt band_bin=3``, instance 2) the victim
       was still aborted on word 0, so the design also reads that word when
       no detection needs it, and the case cannot show a band search that
       misses its word.

       Two conditions cannot be built from the ports, because ECC_INJECT
       arms one instance at a time and every pass of a delay line rewrites
       its words. The same range FFT delay-line word cannot fail in two
       pipelines at once, so ``test-top-safety_rfft_pair`` corrupts words a
       few addresses apart in one chirp, and ``test-rfft`` arms the same word
       of two, three and four pipelines through the unit's injection inputs.
       A window error cannot
       be placed in the exact cycle of a corner-turn error or of a poisoned
       chirp's report, so ``test-top-safety_dwin_ct`` and
       ``test-top-safety_rwin_dly`` put both errors in one frame or at a
       frame boundary, step their distance (in CI two corner-turn instances
       and ingress gaps of 0 and 1 cycles, in ``make ecc-sweep`` every
       instance and gaps of 0 to 3 cycles) and check the window repair
       through the next frame. Run with ``--opt all=1`` on the RTL before the last changes to ``prs_rfft``, ``prs_angle``, ``prs_dfft`` and ``prs_seq``,
       ``safety_dwin_ct`` passed with all 16 corner-turn instances,
       ``safety_rwin_dly`` with gaps of 0 to 3 cycles and
       ``safety_rfft_pair`` with its three instance pairs. None of them
       shows the range FFT delay-line or Doppler window weaknesses above.

       The report hold is tested in ``test-rfft`` with reports forced at its
       input. ``test-dfft`` makes a Doppler window read and a corner-turn
       read fail in one cycle, in every mix of corrected and uncorrectable,
       with the window hold empty or already holding a report, and with a
       ``DFFT_DLY`` read failing in that cycle too. It forces the report
       flags of the RAM wrappers, because only a unit testbench can arm
       several instances at once, and the data read stays good, so these
       cases show the reports, counts, abort reasons and the exact frame
       behind each victim but not the handling of a failing word. A
       ``DFFT_DLY`` report named address 0 instead of the word address of
       the delay line that the error log section requires, and the two
       cases that name a delay line failed on it. The delay lines now pass
       their read address to the report.

       ``test-dfft`` also injects a double-bit error into every
       ``CFAR_BAND`` instance in DDM frames with K = 4 on a flat map, where
       every cell is a detection (banks 0, 5, 10 and 15 in CI, all 16 in
       ``make dfft-band-sweep`` and ``make dfft-full``). Each injection is
       armed as the job is taken, so it lands in word 0 (range bin 0), and
       each report must name its bank and word 0, abort the frame with
       ``ECC_DATA`` and leave the next frame exact. All 16 passed, and ``make
       dfft-band-sweep`` passed again on the release candidate's RTL with
       2,444,389 checks. Unlike
       ``test-top-ecc_cfar_band_double`` this reaches every instance without
       a top-level build, but because the flat map reads every word it
       cannot show a band search that misses its word either.

       The table repair bound, the watermark's promptness and the
       four-cycle limit for a unit to stop offering bursts after an abort
       are not visible at the ports and are not checked there. The abort
       cases require the aborted frame's bursts to stop within 2,000
       cycles, a limit of the testbench.
   * - Cover points
     - ``make coverage`` over the CI suite hits all 89 cover points of
       ``doc/test_plan.rst``. On the tree with the range FFT delay-line
       control derived in the line and the registered ``prs_angle`` ECC
       reports, the suite was run with ``COVERAGE=1`` two targets at a time
       (129 passed, 3 known failures) and ``make coverage`` gave 7,011 of
       7,130 lines (98.3 %), 2,891 of 2,962 branches (97.6 %) and 89 of 89
       cover points, the same totals as the run before. The ``.ci/run`` of
       the release candidate (136 targets) gave 7,039 of 7,158 lines
       (98.3 %), 2,901 of 2,972 branches (97.6 %) and 89 of 89 cover points,
       with the same unit figures for ``prs_angle``, ``prs_rfft`` and
       ``prs_post``. By unit,
       ``prs_angle`` gave 98.0 % of lines and branches and ``prs_rfft``
       97.9 % and 97.8 %. ``prs_post`` gave 97.4 % and 96.4 %, below the
       98.0 % and 97.2 % of the per-unit figures in the test plan, which come
       from an older run. Its missed lines are the bodies of the ring
       pointer functions ``ring_used`` and ``ring_next``, a refused close
       answer (``answer_refused``) in the abort flag and in the frame state,
       and a ``FRM_RECORD`` cycle without ``frame_we``. It was not traced which
       of these were hit in the older run, or why. No CI case therefore
       has ``prs_post`` take a refusal from ``prs_seq``'s answer while it
       waits, although ``test-top-abort_at_close`` places the frame
       watchdog at the close and checks that the record is rewritten as
       aborted. No
       exclusion lies in a ``prs_rfft`` or ``prs_angle`` file, and the six
       constant-function exclusions still cover their functions. The 12-transmitter TDM and the K = 16 DDM points each
       rest on one CI case, and the DROP point on ``test-top-cover_modes``,
       whose detection FIFO never fills, so dropping itself is checked only
       by ``test-dfft``. The two range-size points could not be met as first written,
       because they required the frame-start request of ``prs_ingress`` and
       the answer of ``prs_seq`` in the same cycle, and the answer always
       comes in a later cycle. ``test-top-resets`` and
       ``test-top-reset_edges`` queue the frame after an ingress reset only
       at the release, so its first beat reaches the port in the second
       ingress cycle after the release and not in the first, as their
       check messages say. ``test-top-cover_modes`` queues it inside the
       reset. The exclusions in
       ``dv/coverage/exclusions.txt`` are given by line number and must
       follow the RTL when it moves.
   * - Start-up with other seeds
     - CI runs the top-level cases with seed 1 only. Other seeds stopped at
       core cycle 1 on ``a_no_accept_in_reset`` of ``prs_axi_chk`` when the
       core reset synchronizer started with its output low (seeds 3, 4, 5, 9
       and 10 of 1 to 11), which was the testbench's power-up and not a fault
       of ``prs_axi`` (see Power-up in the testbench). Built with
       ``COVERAGE=1``, ``capture_128`` with seeds 1 to 11, ``drain`` with
       seeds 3, 4, 5, 9 and 10, and ``pipeline`` and ``cover_modes`` with
       seed 3 now pass. ``make abort-sweep`` (seeds 2 to 9) has since been
       run whole on the RTL before the last changes to ``prs_rfft``, ``prs_angle``, ``prs_dfft`` and ``prs_seq`` and passed.
   * - Saturation burst of ``test-top-capture_blank``
     - The burst starts 12 input samples before the end of chirp 3 and
       runs 18 samples into chirp 4. Before the frame is sent, the case
       runs the model's front end over it and requires full-scale and
       blanked samples in both chirps. The frame record then compares
       478 full-scale and 576 blanked samples with the model's counts. The
       case has not been run with ``COVERAGE=1`` since, so it is not known
       whether it hits ``cov_saturation_across_chirps``, which
       ``test-top-cover_modes`` hits.
   * - CI samples
     - ``test-switch-short`` runs 9 frames and reaches three of the seven
       profiles, with no GO-CFAR, 1,024-point, 64-point Doppler or DDM
       frame, so switching into those is checked only by ``make
       switching``. Several top-level
       cases run a sample of their sweeps or matrix cells in CI, listed in
       the test plan under CI and long versions, and some lost a leading
       good frame, so their set-up checks were run on seed 1 only. The
       long versions of ``ecc_multi``, ``errpair_sources``,
       ``safety_dwin_ct``, ``safety_steer_reo``, ``safety_rfft_pair``,
       ``safety_band`` and the ECC table, shadow and absent-RAM cases keep
       that frame. Each was run alone with ``--opt all=1`` on seed 1 after
       the cut and passed, but ``make top-long``, ``make ecc-sweep`` and
       ``make switching`` were not run whole. Of the cases that ``make
       top-long`` runs, ``late_close_doppler``, ``late_close_gather``,
       ``late_close_ring`` and ``close_stray_beat`` were also each run alone
       with ``--opt all=1`` on seed 1 and passed. The harness does not enforce
       the frame-timing rule, so a case that queues short frames back to
       back can see legal ``NO_HALF`` drops.
   * - Cover point of a commit in the frame-start cycle
     - ``cov_commit_on_frame_start`` is hit only by ``test-top-commit``
       and ``test-seq``. The trials of ``commit`` are placed from the cycle
       the frame is queued, and the frame-start beat is accepted 3 to 6
       cycles later, varying between trials. The 2 to 24 search hits the
       point, and two of its trials wrote ``COMMIT`` five cycles after the
       acceptance. Searches between 2 and 12 and between 2 and 18 cycles
       passed every check but had no such trial and missed the point, so
       the case hits it by the chance of its trial order.
   * - Lane count of ``ecc_same_cycle``
     - The check that ``ECC_LAST`` names lane vector instance 0 assumes
       that every armed lane took a word at the same address. Without the
       good frame ahead of the injections, 16 of 32 lanes were armed in the
       second pass and ``ECC_LAST`` named instance 2 at address 0x21. It
       was not found whether lanes 0 and 1 took other words, so the case
       keeps that frame.
   * - Reset synchronizers in the harness
     - The harness sets the output flops of the three reset synchronizers
       high before power-up through the simulator's internal names, so that
       the asserted reset reaches every flop before the first clock edge. A
       renamed synchronizer breaks the build, and one added without being
       listed would bring back flops that leave power-up unreset in
       simulation.
   * - Mutant run time
     - ``make mutants`` on two cores of the shared machine (``taskset``)
       killed 29 rows and waived M24 in 33.3 CPU minutes and 21 minutes of
       wall time. The six builds took 16.3 CPU minutes (the top-level model
       and its harness 8.1), the control runs 8.0 (``test-dfft`` alone 5.1)
       and the 30 rows 9.0. M02 is the longest row (3.2 minutes), because
       ``test-top-capture_512`` fails only when it stops waiting for a
       record after 539,264 cycles.
   * - Mutant schema
     - The rows of a testbench are compiled together behind
       ``prs_mutant_sel`` instead of being edited in as text. That the
       rewritten expression keeps the width and signedness of the original
       was checked for every row by reading the rewritten lines, not by a
       tool. Four rows were also applied as text with
       ``dv/mutants/mutants.py run --plain``: M24 survived as it does in the
       schema, and M10, M14 and M29, whose statements span several lines,
       were killed with the same first failure message. No other row was
       run as text on the current tree, and every schema verdict equals that
       of the last full textual run on an earlier tree.
   * - Mutant runs stopped early
     - A row's test is stopped at its first failure message, so a row that
       fails a check and would later have reached a time-out counts as
       killed.
   * - Mutant waiver
     - M24 of ``dv/mutants/table.csv`` survives its test and is waived in
       ``dv/mutants/waivers.csv`` with its reason.
   * - Bounded formal proofs
     - Five tasks of ``make formal`` are bounded, each at the depth stated in
       its ``.sby`` file: the detection FIFO (24 cycles), the ring pointers
       (20 cycles), the half ownership of a frame and the half of a Doppler
       job (12 cycles), and the read and write ID pools of ``prs_axi``
       (9 cycles). Within 9 cycles at most eight of the 16 IDs are taken, so
       ID reuse at a full pool is checked only by the simulation checker.
       Induction did not close for these within the time limit.
   * - Formal sizes and cut points
     - The asynchronous FIFO is proved with two entries, the ring pointers with
       a four-record ring (the registers allow 64 and up) and the write ID pool
       with a 16-beat buffer. The band search, map, evaluation and FIFO of
       ``prs_cfar``, the CORDIC, dividers and ring buffer of ``prs_post``, the
       CRC, check and steering reader of ``prs_seq_commit`` and the write
       buffer RAM of ``prs_axi_wr`` are cut, so their outputs are free. Each
       proof assumes its neighbours behave as the specification says (ingress
       numbers frames in order, ``prs_post`` asks for and reports the close of
       a frame only after its job, memory answers only issued bursts, the host
       tail never passes the head, ring settings, port settings and priorities
       are fixed, and the band search offers nothing after a frame has
       drained). The memory answers and the band search are also asserted by
       bound checkers in the unit and top-level simulations, and the closes at
       the top level only, because the sequencer testbench closes frames at
       will. No checker asserts the rule for close requests.
   * - Slot loads in the formal proof
     - A slot is loaded only after a scan of 2,048 shadow words, so no load
       is reachable within a bounded run. The slot-load properties of
       ``prs_seq_commit`` hold by induction together with the slot-state
       properties, and a fault that lets an active slot return to idle
       early fails only the induction step, without a trace from reset.
   * - In-flight table
     - No proof covers ``prs_axi_inflight``. A proof that a frame with a
       burst in flight is always shown to ``prs_seq`` did not close with
       pdr, and a bounded run did not pass 5 cycles within two minutes, even
       with three requesters.
   * - Logged frame numbers of shadow writes
     - ``spec_log_frames`` checks the frame number of ``APB_BUSY_SLOT``
       exactly only where the STATUS reads three cycles before and two
       cycles after the access phase agree, because two APB accesses cannot
       share a cycle. On seed 1, in 7 of its 21 trials the frame start fell
       between the two reads and the logged number was checked against both.
       When ``APB_BUSY_SLOT`` is counted in the cycle of the dropped frame's
       ``NO_SLOT``, both ERR_FIRST_MINOR and ERR_LAST_MINOR show
       ``NO_SLOT``, so its frame number cannot be read. This happened in 3
       trials on seed 2 and none on seed 1.
   * - Report bound of ``prs_seq``
     - ``spec_seq_bound`` places at most four commit rejections and one
       dropped frame in a burst, and every report was counted 6 cycles after
       its event, the earliest the specification allows. The upper bound of
       nine cycles to presentation is therefore checked only where it is not
       approached. The queue filled by chirp timeouts and watchdogs of both
       halves is not built, because their events are not visible at the
       ports.
   * - Frame numbers of rejections after the check
     - The cycle of a rejection after the image check is not visible, and
       the specification bounds it only by the cycle in which COMMIT_STATUS
       shows it. ``spec_log_frames`` therefore checks the ``COMMIT_CRC``
       frame number exactly only in trials whose STATUS read in that cycle
       still shows the dropped frame's number (3 of 10 on seed 1), and
       otherwise checks that it is that number or the next.
