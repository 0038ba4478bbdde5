Known issues
============

Each row is a failing test, a missed or unmeasured target, a feature not yet
built or a weakness found by review, by a designer or by a probe, with its
reason. None of them is a known data corruption or hang. Tests listed in
``dv/tests/known_failures.txt`` still run in ``make test`` and are reported
as known failures. How the long runs named here are made, and what they
measured, is described in ``doc/signoff.rst``.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Issue
     - Reason
   * - ``test-top-inflight``
     - The case asks for four frames holding AXI bursts and a fifth
       requesting, but only two frames held bursts, so it fails its own
       set-up check.
     - The ports cannot build it under the specification's own rules. A frame whose write-back
       is held never writes its record, later frames are recorded in frame
       order, a third frame captures only after a half owner has released
       with no burst in flight, and ``prs_post`` issues one frame's ring
       writes at a time. ``test-top-inflight_worst`` builds the worst case
       the ports allow and passes, and ``test-axi`` covers the eight-entry
       table and its assertion (held frames).
   * - ``test-model-ddm_headroom``
     - A 12-transmitter DDM target at ``dop_shift`` = ``dop_log2`` reaches
       52.8 dB SQNR, below 60 dB.
     - Each transmitter carries 1/12 of full scale. ``dop_shift`` =
       ``dop_log2`` - 3 gives 66.6 dB, so DDM profiles need a
       ``dop_shift`` about log2(``n_tx``) below ``dop_log2``.

Targets missed or not measured
------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Issue
     - Reason
   * - 575 MHz core clock
     - ``prs_rfft`` is timed only as a joined netlist of separate runs, so
       no logic is optimized across the ports of its pipelines.
     - Yosys ran out of the address-space cap in technology mapping of the
       whole unit at 9, 14 and 17 GB. ``make synth`` therefore synthesizes
       one pipeline (206,348 cells) and the rest of the unit apart
       (``synth-prs_rfft-parts``) and times the joined netlist of 897,399
       cells at +282.4 ps buffered.
   * - 575 and 160 MHz, whole block
     - The whole block is not synthesized as one design. Its paths between
       units are timed on the units' own netlists cut to their interface
       logic, with ideal clocks and setup only.
     - A whole-block synthesis needs more memory than the machine has.
       ``make synth`` found no failing path between units (worst +105.5 ps,
       ``prs_cube_wr`` to ``prs_axi``) on the current netlist of every unit,
       ``prs_rfft`` from its parts.
   * - Timing before placement
     - The buffered timing of ``prs_rfft``, ``prs_dfft``, ``prs_cfar`` and
       ``prs_angle`` has no wire delay and no timing repair, so its slack is
       not a placed result.
     - The flow's own timing step needs more memory than the machine has on
       these units, and no layout of them exists.
   * - Layout (``make pnr``)
     - ``make pnr`` cannot pass. On the current RTL and port delays
       ``prs_ingress``, ``prs_safe_regs``, ``prs_cube_wr``, ``prs_axi`` and
       ``prs_post`` are laid out clean, ``prs_seq`` has not finished, and
       the runs of the five large units stop before layout (rows below).
     - The large units need more router memory than a 24 GB machine has,
       and ``prs_seq`` more routing time than was given to it.
   * - Layout memory
     - Detailed routing needs about 27 MB per routing tile (4 µm square) of
       the batch it holds at once in its first iteration, a quarter of the
       die's tiles and at most 1,024, so about 0.43 GB per 1,000
       µm\ :sup:`2` of die up to 27 GB, and later iterations add about a
       third (18.2 GB peak for ``prs_axi``, 163 µm die). A denser core needs
       more (18.9 GB for ``prs_post``, 142.1 µm die at 55 %). One layout of
       that size takes most of a 24 GB machine, and the memory check of
       ``make pnr``, which uses the first-iteration rate, can pass a run
       that later runs out of memory.
     - The router keeps the design-rule data of every tile of a batch until
       the batch ends, with no setting to limit it (see
       ``doc/signoff.rst``). Die area and density, not cell count, set the
       memory.
   * - Layout of ``prs_seq``
     - Not finished after three attempts. The third, at 75 % utilization
       (core 174.5 µm square), passed global routing with no overflow and
       WC setup +12.0 ps and hold +0.7 ps on estimated wires. Its detailed
       routing ended the first iteration with 20,272 violations after 2
       hours 7 minutes on one thread at 16.6 GB, and was 20 % into the
       second iteration 20 minutes later, when it was stopped unfinished.
     - Its four 2,048-word macros fix the die at about 171 µm or more, and
       detailed routing on one thread takes hours. Two threads would need
       more memory than the machine has (see Layout memory).
   * - Layout of the larger units
     - ``prs_dfe`` (whole), ``prs_rfft``, ``prs_dfft``, ``prs_cfar`` and
       ``prs_angle`` (reduced sizes) are not laid out. ``make pnr`` stops
       ``prs_dfe`` (324,377 cells, die 108,883 µm\ :sup:`2`), ``prs_dfft``
       (759,802, 554,239 µm\ :sup:`2`), ``prs_cfar`` (565,839,
       188,579 µm\ :sup:`2`) and ``prs_angle`` (541,006,
       175,731 µm\ :sup:`2`) after synthesis, because each would route the
       full batch of 1,024 tiles, estimated at 27.0 GB, against 23.5 GB. The reduced
       ``prs_rfft`` stopped in Yosys at the address-space cap of
       ``SYNTH_MEMORY=5``. Under the default cap of 16 GB it held 11.9 GB
       after 10 minutes, ahead of technology mapping by its log, and was
       stopped unfinished to leave the memory to the ``prs_seq`` router.
     - The lane count (``NUM_LANES``) is a stream format between units and
       stays 4, so the reduced sizes stay far above the 40,000 cells of a
       layout run. One range FFT pipeline is 95,242 cells at the reduced
       size, the 20 Doppler rotators 565,700, ``prs_angle_land`` 410,051
       and the ``prs_cfar`` line RAMs about 300,000 once they fall below
       the macro limit of the RAM wrapper, against 71,015 cells in the
       largest layout made (``prs_post``). A layout unit by unit (sub-blocks as hard macros) is
       not built (row below).
   * - Layout port delays
     - The far side's insertion delay is taken from one flip-flop of the
       unit's own tree, so the skew between that leaf and the far side's
       launching or capturing flop is not modelled.
     - A whole-block layout, where the far side is real, has not been made.
   * - Gate-level checks
     - ``make gate-xreset`` has not been run on the whole block, and no
       top-level test runs on a whole-block netlist. ``make test-top-gate``
       runs the six control units as gate models of their synthesized
       (not routed) netlists inside the RTL of the large units, two-state
       with no delays, and leaves out the bound checkers of those six
       units.
     - No whole-block netlist exists. At the reduced sizes the unit figures
       add up to about 2.9 million cells. Icarus needs about 14 GB per
       million cells to compile, and the top-level model with the six
       control units as gate models (about 657,000 generic gates) took
       3.9 GB to Verilate.
   * - CI time on a 2-core machine
     - ``.ci/run`` of commit c7be249 took 67.4 minutes of wall time on
       two cores, over the 50 minutes kept as the project's bound and over
       the half hour that the requirements aim at. The same RTL and tests
       took 39.1 minutes on two cores of another machine (commit b1af6d8).
     - The suite with coverage is 107.6 CPU minutes and the mutants 14.3
       on the slower machine, 64.7 and 7.6 on the other; each target took
       about 1.7 times as long (``test-top-commit`` 152.4 CPU seconds
       against 90). Most cases run the smallest frames and the fewest
       frames that reach their points, with the rest in the long targets.
       A new case must be paid for by shortening another.
   * - Formal run time on 2 cores
     - ``make formal`` alone was timed only on the shared 6-core machine
       (71 seconds of wall time, 128 CPU seconds).
     - In the 2-core CI run it ran after the suite, and it was not run
       alone on a dedicated 2-core machine.

Features not built
------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - Issue
     - Reason
   * - Layouts unit by unit
     - The large units are not laid out as sub-blocks (hard macros) under
       a unit top. ``make pnr-sub-<block>`` lays out one sub-block with
       its abstract, but neither run made (``prs_angle_lane``,
       ``prs_dfft_rotate``) finished detailed routing, and the unit-level
       assembly has no target.
     - Each sub-block router needed about 6 GB beside the ``prs_post``
       layout and was stopped for memory. ``prs_angle_lane`` also fails
       setup by 304.2 ps at WC after global routing on its ECC flag
       outputs, which leave the RAM decoder unregistered, so a lane used
       as a macro needs a register on them or a wider output budget.
   * - Built sizes in a register
     - No register shows the size parameters of a reduced build.
     - Software of a reduced build must know them.

Weaknesses of the design
------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Issue
     - Reason
   * - DFE filter products
     - Each decimation filter keeps one constant product per symmetric tap
       pair and centre tap (15 for *h*\ :sub:`p` and 4 for *h*\ :sub:`h`
       per lane and component), loaded at most every other step. Sharing
       one product between two pairs was not built or synthesized.
     - Each shared product needs a coefficient multiplexer and a full
       17 x 16 multiplier in place of constant terms, so it is not expected
       to be smaller. Sharing among more pairs needs an elastic buffer,
       because steps can come one per cycle.
   * - Range FFT delay-line errors
     - A failing read that reaches only samples of a chirp cut short by an
       abort, after they have left their line, can go unreported.
     - The frame of such a chirp is aborted already.
   * - Held ECC reports
     - A held report of ``prs_rfft`` (window, reorder buffer, poisoned
       chirp) or of the ``prs_dfft`` Doppler window whose RAM fails again
       is counted but not named when another held report, or an
       uncorrectable read over a corrected one, is presented in that cycle.
     - The specification allows it. ``test-rfft`` and ``test-dfft``
       (``same_cycle_held_*``) found every report as specified. In
       ``prs_dfft`` the hold lies on the path that fails the core clock.
   * - AXI request port rate
     - Each request port of ``prs_axi`` accepts at most one burst every two
       cycles, so one-beat bursts back to back reach 0.5 beats per cycle.
     - Its ready comes from a registered lookup. The rate of chirp
       exponents and one-beat ring records has not been measured against
       it, and ``test-axi`` uses 16-beat bursts only.
   * - Close grant and late offers
     - A request of a frame first offered in the cycle after ``prs_post``
       asks for the close, or later, would not hold the grant.
     - ``prs_seq`` sees the request ports one cycle late. No unit offers a
       request of a frame it has passed on, and the close checker fails
       such a request.
   * - Close answers after an abort
     - An ask still on its way when an abort releases the half gets an
       answer without a reason, with a margin of one cycle.
     - By the RTL ``prs_post`` has left the wait one cycle earlier and
       ignores it. The close checker counts only the answers that
       ``prs_post`` takes (test plan, Close checker).
   * - Half release and late offers
     - The release of an aborted half waits for no offered request and five
       cycles of the abort shown, a margin taken from the four-cycle stop
       bound of ``prs_dfft`` and ``prs_angle``.
     - The stop bound is the specification's and is not measured at the
       top level, and no top-level case makes a unit offer inside the
       margin (design review, row 48). The release is shown by ``test-seq``
       and the ``prs_seq_frames`` proof.
   * - Closes without a record
     - An abort that meets the close of a frame with no record (ring full)
       or a record already aborted or dropped is logged only, and the close
       checker does not check the frame's requests after its close.
     - Such a frame asks ``prs_seq`` for no grant. No record is published
       good in either case.
   * - Abort records in ``prs_angle``
     - One record is kept per frame number modulo 64 for aborted owners
       whose start marker is still to come (design review, row 46). The
       bound of fewer than 64 waiting frames is reasoned, not reached.
     - It follows from the depths of ``prs_seq``, ``prs_dfft`` and
       ``prs_cfar``. ``test-angle`` covers 62 aborted owners, and the bound
       checker asserts that no waiting record is replaced.
   * - Frame-timing rule
     - The write-back term during capture uses the write ID hold time of
       the reference memory (about 200 cycles), so the rule depends on the
       memory's latency.
     - A write ID is held for as long as the memory takes to answer, and
       the rule takes the figure measured with the reference memory.
   * - Frame-timing rule
     - The Doppler term alone is slightly optimistic (1,086,195 cycles
       measured against 1,074,700 in ``make latency``).
     - The bound *T* holds because beam batches overlap the Doppler work.
   * - Frame-timing rule
     - The gather time *G* of a batch is given only approximately.
     - Tests of the rule use an estimate.
   * - DDM gather rate
     - Below about 22 beams the gather time *G* of a batch exceeds *beams*
       x *V*, so the gather sets the pace of DDM profiles.
     - A DDM gather reads 2-beat bursts and is latency-bound.
   * - Symmetric band tables
     - A band table whose occupied bands repeat under a cyclic shift passes
       the range checks, and the band search reports the lowest shift.
     - The band search cannot tell the shifts apart.
   * - CFAR storage
     - The CFAR RAMs hold about 0.70 Mbit (line store, fold and unfolded
       lines) against the architecture's estimate of 0.3 Mbit.
       ``prs_cfar`` holds at most 884,203 bits in macros, flop memories and
       register arrays (``make storage``).
     - The estimate names the line buffers and integrators, while the unit
       also holds the DDM fold and the unfolded lines that the band search
       reads. No reduction has been made.
   * - Flop storage area
     - Nine kinds of flop memory, among them the angle calibration RAMs
       (96 words of 39 bits) and the FFT delay lines of 31 words or more,
       and nineteen kinds of register array in ``prs_cfar``, ``prs_dfe``
       and ``prs_angle`` would take less area in the fakeram7 tiling that
       ``prs_ram_1p`` would choose than their flops alone.
     - The flop memories have separate read and write ports, which a
       one-port macro serves only where the two never meet. The register
       arrays are not inferred as memories (the CFAR ones and the angle
       abort records have a reset), so the RTL would have to change.
   * - OS-CFAR on the Doppler arm
     - A 32-cell rank network (496 comparators) replaces the sorted
       insertion array of the architecture, so the area is larger.
     - The rank network gives the exact result, and the smaller insertion
       array was not built.
   * - Ring writes
     - ``prs_post`` starts a frame's record write only after the previous
       frame's ring write has its response.
     - The specification allows several frames to hold ring writes but
       does not require it.
   * - Reorder buffer rate
     - Three 1,024-point chirps back to back at one vector per cycle
       overwrite the range FFT reorder buffer, which holds two.
     - The ports give at most about 0.56 vectors per cycle, so only the unit
       testbench could reach it.
   * - Failed detection FIFO entry
     - A failed marker of the ``prs_cfar`` detection FIFO leaves with its
       kind, tag, half, status and reason rebuilt from the frame queue, but
       its counts, drop flags, maximum exponent and statistics are passed
       as read.
     - Its frame is recorded aborted or dropped, so those fields reach no
       record. ``test-cfar-fifo_fail`` corrupts a detection count at the
       unit output only. No top-level case corrupts the counts or drop
       flags, because ECC_INJECT inverts data bits 0 and 1, which lie in the
       statistics.
   * - Frame record written again
     - A frame record whose write is read uncorrectable, from the record
       buffer of ``prs_post`` or a write buffer of ``prs_axi``, is written
       again until one write is read correctly, with no bound on the
       repeats. The frame stays open meanwhile.
     - The specification states it. A single failing word is met again only
       after its buffer wraps, so only a RAM that fails on most words
       repeats the write more than once or twice.
   * - Detection FIFO frame queue
     - A start marker waits while the detection FIFO holds entries of seven
       or more frames.
     - The specification states it. ``test-top-fifo_queue`` and
       ``test-top-ecc_fifo_queue`` build the condition and
       ``prs_cfar_policy/prove`` proves the wait, but the wait itself is
       not visible at the ports and no cover point counts it.
   * - OS rank at the largest training size
     - ``os_k_range`` holds at most 15 and ``os_k_dop`` at most 31, so the
       largest of 16 range or 32 Doppler training cells cannot be chosen
       as the OS estimate.
     - The fields are 4 and 5 bits wide in CFAR0.
   * - Reduced range FFT rate
     - At ``MAX_RANGE_LOG2`` = 7 ``prs_rfft`` keeps up only at the port
       rate (at most about 0.56 vectors per cycle), where the product at
       128 points keeps up at one vector per cycle.
     - Its reorder buffer holds two chirps of its largest size.

Weaknesses of the verification
-------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Issue
     - Reason
   * - Sequencer ECC report
     - No test places reads of a slot RAM and of ``STEER_REO`` in one cycle
       of the report of ``prs_seq``.
     - ``test-seq`` places a corrected ``STEER_REO`` read beside two other
       units' reports only.
   * - Steering buffer in the model
     - ``test-seq`` takes the expected ``COMMIT_ECC`` for an uncorrectable
       ``STEER_REO`` read from the model's image ECC input.
     - The model's commit check has no input for that read.
   * - Twiddle table coverage
     - No test reads every index of ``prs_twiddle_rom``, and whether
       ``test-angle`` reaches every index of octants 6 and 7 is not checked.
     - The FFTs use only indices below 768. The generator checks the folded
       table against the full one.
   * - Sequencer queues
     - No test fills the error or repair queue of ``prs_seq`` to its limit.
     - They are sized from their worst case and guarded by overflow
       assertions in every test.
   * - Abort records in ``prs_angle``
     - ``test-top-abort_reason_late`` shows the ``WATCHDOG`` outcome of an
       aborted owner behind a later one (aborted 11,467 cycles after its
       last Doppler write-back response) but not which lookup gave it, and
       no cover point names the records.
     - The ports do not show whether the start marker reached ``prs_angle``
       before or after the takeover. ``test-angle`` checks the records
       directly.
   * - Hold on an offered request
     - The close grant's hold on a request offered and not yet accepted is
       shown by ``test-seq`` only.
     - No top-level case makes a unit offer a request of a frame at its
       ask or after its frame record.
   * - Half release check
     - The close checker's release check has been shown to fail only by
       ``test-top-close_refused``, through a ring write offered in the cycle
       before the release. The hold-end term was not faulted.
     - On a copy that releases a half with an offer pending, twelve other
       close and abort cases passed, because the units stop offering within
       four cycles and the release waits five (test plan, deliberate test
       bugs).
   * - Meetings of an AXI error with a close
     - No case makes an AXI error meet its own close grant.
     - The burst stays in flight until the error is reported, and the
       grant waits for two cycles with no burst in flight.
       ``test-top-late_close_ring`` places the error around the frame
       record response instead.
   * - Meetings of an ingress abort with a close
     - Only ``CHIRP_COUNT`` can name a frame whose close is granted, and
       ``test-top-close_stray_beat`` places it around the close.
     - ``prs_ingress`` aborts only its open frame (framing errors and
       ``INGRESS_RESET`` alike), and a frame asks for its close only after
       its capture.
   * - Meetings of error responses
     - Error responses to a read and a write burst of one frame in one cycle
       are placed for a Doppler read and write-back only. Gathers and ring
       writes of one frame are not met with each other or with the Doppler
       bursts.
     - ``test-top-meet_axi_frame_errors`` covers the Doppler pair only.
   * - Meeting cycles
     - The ``meet_*`` cases sweep a few cycles and cannot show every
       meeting cycle. ``meet_enable`` and ``meet_ring_tail`` check that each
       outcome is whole and that the sweep crosses once, not the exact
       cycle.
     - The cycle in which a frame-start beat is taken on the core side, and
       that of a ring reservation, are not visible at the ports.
   * - Abort cycle of meeting cases
     - ``meet_commit_abort`` and ``meet_abort_order`` take the cycle of an
       abort from the error log outputs.
     - The specification allows it, because every unit presents an abort
       and its log report in one cycle.
   * - RING_HEAD cycle
     - ``meet_irq_clears`` assumes that the head moves the same number of
       cycles after the record's write response in every pass.
     - The cycle in which RING_HEAD moves is not visible. It is taken from
       the rise of ``irq_ring``.
   * - RING_HEAD delay of a good record
     - ``spec_irq_head`` measures the delay from write response to RING_HEAD
       (6 cycles in 37 trials) for dropped frames only.
     - The delay of a good record waits for the close grant and is not
       given by the specification.
   * - Specified cycles not measured
     - The cycle of STATUS bit 1 after the last capture write response, and
       of ARMED and of a ``COMMIT_STEER`` rejection after the last read beat
       of the steering matrix, are not measured.
     - The specification does not give them.
   * - Fields specified from the RTL
     - The COMMIT_STATUS fields by result, the return of a superseded slot
       to IDLE two cycles after the FRAMES_* step of its last frame,
       DET_DROPPED, the shadow wait states and the read-back of
       ECC_INJECT bits 30:0 are specified from the RTL. Which of them the
       tests check exactly was not reviewed.
     - The specification took them from the RTL, and the tests were not
       reviewed against them.
   * - Logged frame numbers of shadow writes
     - ``spec_log_frames`` checks the frame number of ``APB_BUSY_SLOT``
       exactly only where the STATUS reads three cycles before and two
       after the access phase agree. In 7 of 21 trials on seed 1 the frame
       start fell between them and the number was checked against both.
       When it is counted in the cycle of a ``NO_SLOT`` drop (3 trials on
       seed 2), its frame number cannot be read.
     - Two APB accesses cannot share a cycle, and both ERR_FIRST_MINOR and
       ERR_LAST_MINOR then show ``NO_SLOT``.
   * - Frame numbers of rejections after the check
     - ``spec_log_frames`` checks the ``COMMIT_CRC`` frame number exactly
       only where STATUS still shows the dropped frame (3 of 10 trials on
       seed 1), and otherwise accepts that number or the next.
     - The cycle of a rejection after the image check is not visible, and
       the specification bounds it only by COMMIT_STATUS.
   * - Report bound of ``prs_seq``
     - The nine-cycle upper bound to presentation is checked only where it
       is not approached, and a queue filled by chirp timeouts and
       watchdogs of both halves is not built.
     - ``spec_seq_bound`` builds at most four rejections and one dropped
       frame in a burst, and those events are not visible at the ports.
   * - Bounds not visible at the ports
     - The table repair bound, the watermark's promptness and the
       four-cycle stop after an abort are not checked at the ports. The
       abort cases require bursts to stop within 2,000 cycles.
     - They are not visible there, and 2,000 cycles is a limit of the
       testbench.
   * - ECC sweep of ``CFAR_BAND``
     - The band-line cases of ``ecc-sweep`` and ``dfft-band-sweep`` cannot
       show a band search that misses its word.
     - The design reads word 0 even when no detection needs it (seen with
       ``--opt band_bin=3``), and the flat map of ``test-dfft`` reads every
       word.
   * - Same-word and same-cycle ECC errors
     - The same delay-line word cannot fail in two range FFT pipelines at
       once at the top level, and a window error cannot be placed in the
       exact cycle of a corner-turn error or a poisoned chirp's report.
     - ECC_INJECT arms one instance at a time and every pass of a delay line
       rewrites its words. ``test-rfft`` arms several pipelines directly,
       and the ``safety_*`` cases step the distance between the errors.
   * - Forced ECC reports in ``test-dfft``
     - The same-cycle cases show reports, counts, abort reasons and the
       victim frames, but not the handling of a failing word.
     - They force the report flags of the RAM wrappers, because only a unit
       testbench can arm several instances at once, so the data read stays
       good.
   * - CI samples of the ECC cases
     - CI injects into a sample of the instances (``CFAR_BAND`` 13,
       ``ANGLE_VEC`` 27, ``ANGLE_ACC`` 21, ``DFFT_DLY`` 10 at 256 Doppler
       points).
     - Every instance is left to ``make ecc-sweep``, for CI time.
   * - Frame after a Doppler delay-line victim in CI
     - In the CI versions of the ``ecc_dfft_delay`` cases the frame after
       the victim is the 32-point frame of slot 1, which uses none of the
       delay lines of stages 0 to 3, so CI does not show the victim's line
       working in the next frame.
     - The long versions (``make ecc-sweep``) follow each victim with a
       frame of its own size, for CI time.
   * - CI samples of switching
     - ``test-switch-short`` runs 9 frames and reaches three of the seven
       profiles, so switching into GO-CFAR, 1,024-point, 64-point Doppler
       or DDM frames is checked only by ``make switching``.
     - CI time.
   * - CI samples of top-level cases
     - Several cases run a sample of their sweeps or matrix cells in CI, and
       those that lost a leading good frame had their set-up checks run on
       seed 1 only.
     - CI time. The long versions keep that frame (test plan, CI and long
       versions).
   * - Frame-timing rule in the harness
     - A case that queues short frames back to back can see legal
       ``NO_HALF`` drops.
     - The harness does not enforce the frame-timing rule.
   * - Start-up seeds
     - CI runs the top-level cases with seed 1 only.
     - Other seeds once stopped on the testbench's power-up. Since that
       fix, ``capture_128`` with seeds 1 to 11, ``drain`` with seeds 3, 4,
       5, 9 and 10, ``pipeline`` and ``cover_modes`` with seed 3 and
       ``make abort-sweep`` with seeds 2 to 9 pass.
   * - Power-up in the testbench
     - The output flops of the three reset synchronizers
       (``u_core_rst_sync`` and ``u_ing_rst_sync`` in ``prs_top``,
       ``u_ing_rst_sync`` in ``prs_ingress``) are set high before the first
       evaluation through the simulator's internal names, and are the only
       state that does not start random. A renamed synchronizer breaks the
       build, and an added one must be added to the testbench.
     - Verilator runs an asynchronous reset branch only on a reset edge, so
       flops behind a synchronizer whose random start is low would keep
       their contents to the first clock edge. ``test-top-ready_powerup``
       checks the outputs in reset over 16 random initial states, and over 64
       in ``make top-long``.
   * - Saturation burst of ``test-top-capture_blank``
     - It is not known whether the case by itself hits
       ``cov_saturation_across_chirps``, which ``test-top-cover_modes``
       hits. Its burst runs from 12 samples before the end of chirp 3 to 18
       into chirp 4.
     - Coverage is merged over the suite, and the case has not been run
       alone with ``COVERAGE=1`` since its burst was placed.
   * - Commit in the frame-start cycle
     - ``cov_commit_on_frame_start`` is hit only by ``test-top-commit`` and
       ``test-seq``, and ``commit`` hits it by the chance of its trial
       order.
     - The frame-start beat is accepted 3 to 6 cycles after the frame is
       queued, varying between trials. Searches of 2 to 12 and 2 to 18
       cycles missed the point, and the search of 2 to 16 that CI runs
       hits it on seed 1.
   * - Lane count of ``ecc_same_cycle``
     - With several lanes armed, the case accepts an ``ECC_LAST`` that
       names any lane taken. With one lane armed it requires instance 0,
       and both runs require the logged frame.
     - The specification gives neither the word a lane fills first after
       arming nor the beamformer's read order, so the naming rule (lowest
       failing instance of the last report's cycle) picks no lane from the
       ports.
   * - Refused close answer
     - ``test-top-close_refused`` reaches the refused answer of
       ``prs_post`` once per run, but the ports do not show which frame
       took it.
     - The case sweeps a frame watchdog across the close request. Its own
       bounds come from the frame-timing rule (record within 33,520 cycles
       of the last sample, written after about 18,650), and the input
       bound has about 15 cycles of slack.
   * - Cover points resting on one case
     - The 12-transmitter TDM and K = 16 DDM points each rest on one CI
       case, and the DROP point on ``test-top-cover_modes``, whose
       detection FIFO never fills.
     - Dropping itself is checked only by ``test-dfft``.
   * - Frame-timing bound behind a held ring write
     - With one frame dropped behind F0 and F1 instead of four,
       ``inflight_timing`` failed its bound check on seed 1: the last
       steering read of N came 34,222 cycles after its last sample, against
       the rule's 31,820. The dropped frame's ring write was then held for
       50,000 cycles from about the record of F1, and N's last steering read
       came about when that write was due. With four dropped frames, as the
       case runs, the held write starts later and N takes 23,413 cycles.
     - A ring response 50,000 cycles late lies outside the reference system
       that the rule assumes. The specification does not say whether a held
       ring write of an earlier frame may delay the steering reads of a
       later one, and no case checks it.
   * - Range-size cover points
     - The two range-size points could not be met as first written.
     - They required the frame-start request of ``prs_ingress`` and the
       answer of ``prs_seq`` in one cycle, and the answer always comes
       later.
   * - First beat after an ingress reset
     - ``test-top-resets`` and ``test-top-reset_edges`` present the first
       beat after an ingress reset in the second ingress cycle after the
       release, not the first.
     - They queue the frame only at the release. ``test-top-cover_modes``
       queues it inside the reset.
   * - Coverage exclusions
     - The exclusions in ``dv/coverage/exclusions.txt`` are given by line
       number.
     - They must follow the RTL when it moves.
   * - Mutant schema
     - That each rewritten expression keeps the width and signedness of the
       original was checked by reading, not by a tool. Only M10, M14, M24
       and M29 were also run as plain text on the current tree.
     - The rows of a testbench are compiled together behind
       ``prs_mutant_sel``. The four rows gave the schema's verdicts, and
       every other verdict equals that of the last full textual run on an
       earlier tree.
   * - Mutant runs stopped early
     - A row that fails a check and would later have reached a time-out
       counts as killed.
     - A row's test is stopped at its first failure message.
   * - Mutant waiver
     - M24 of ``dv/mutants/table.csv`` survives its test.
     - It is waived in ``dv/mutants/waivers.csv`` with its reason.
   * - Bounded formal proofs
     - Four tasks are bounded (ring pointers 20 cycles, half ownership and
       Doppler job 12, ``prs_axi`` ID pools 9). ID reuse at a full pool is
       checked only by the simulation checker.
     - Induction did not close within the time limit, and within 9 cycles
       at most eight of the 16 IDs are taken.
   * - Formal sizes
     - The asynchronous FIFO is proved with two entries, the ring pointers
       with a four-record ring (the registers allow 64 and up), the write
       ID pool with a 16-beat buffer and the detection FIFO frame queue
       with 8 entries and 4 frames (64 and 8 in the product).
     - The proofs are run at small sizes to keep them tractable.
   * - Formal cut points
     - The band search, map, evaluation and FIFO of ``prs_cfar``, the
       CORDIC, dividers and ring buffer of ``prs_post``, the CRC, check and
       steering reader of ``prs_seq_commit`` and the write buffer RAM of
       ``prs_axi_wr`` are cut, so their outputs are free.
     - Each proof assumes its neighbours behave as the specification says
       (frames numbered in order, closes asked only after the job, memory
       answering only issued bursts, the host tail never passing the head,
       fixed settings and priorities, no band offer after a drain).
   * - Formal assumptions in simulation
     - No checker asserts the rule for close requests, and the closes are
       asserted at the top level only.
     - The memory answers and the band search are asserted by bound
       checkers, but the sequencer testbench closes frames at will.
   * - Slot loads in the formal proof
     - A fault that lets an active slot return to idle early fails only the
       induction step, without a trace from reset.
     - A slot is loaded only after a scan of 2,048 shadow words, so no load
       is reachable in a bounded run. The slot-load properties hold by
       induction with the slot-state properties.
   * - In-flight table
     - No proof covers ``prs_axi_inflight``.
     - A proof that a frame with a burst in flight is always shown to
       ``prs_seq`` did not close with pdr, and a bounded run did not pass 5
       cycles within two minutes, even with three requesters.
   * - ECC report cycle of ``prs_dfft``
     - The three cycles from a failing read to its report are checked by
       ``test-dfft`` only.
     - No port event fixes the cycle of a ``prs_dfft`` RAM read, so a
       top-level case cannot tell 3 cycles from 2 or 4.
   * - Ring tail in the model
     - The model refuses an illegal RING_TAIL write by the specification's
       rule (``Ring::write_tail_register``, with its own self-test cases),
       but no harness case calls it. ``test-top-ring_tail_check`` decides
       legality with its own copy of the rule.
     - The model's head moves when a frame is closed in the model, while a
       running frame moves the design's head earlier, so the case compares
       against the design's head.
   * - Lane coverage of the angle ECC cases
     - Every lane case runs 64 targets (``max_dets`` 128), so any first
       batch leaves a full second one, and ``ecc_same_cycle`` requires all
       32 lanes. The lanes still fill only because detections arrive in
       time, and the ``angle_buffers`` group keeps 48 targets.
     - A batch closes when the engine is idle and the gather has run dry,
       and the ports do not show batch boundaries. An unwritten lane keeps
       its injection armed, which fails the case.
   * - Failed FIFO entries at the top level
     - ECC_INJECT inverts data bits 0 and 1 of the stored word, so no
       top-level case can corrupt the kind or tag bits of a detection FIFO
       entry. ``test-cfar-fifo_fail`` does so by changing the RAM model's
       memory.
     - That unit test assumes the FIFO word is tiled over four 64 x 64
       macros, builds only at the product size and decodes the output as
       ``prs_angle`` does without running ``prs_angle``.
   * - Ingress reset crossing
     - ``test-ingress-resets`` lets a fixed list of flops (ten of
       ``core_clk`` and five of ``ing_clk``) take a changing input at its
       old or new value. A flop not on the list always sees one of them,
       and the bound checkers are not built into that testbench.
       ``test-top-ing_reset_phase`` and ``ing-reset-sweep`` place the
       reset at many phases of both clocks, but a zero-delay simulation
       cannot show the window between two flops that sample one edge.
     - The list holds the flops that sample the handshake flags and the
       read port. ``prs_async_fifo/prove`` lets every synchronizer take a
       change one edge late.
   * - Write-buffer corruption at the top level
     - ECC_INJECT inverts data bits 0 and 1 of a stored word, so the
       top-level cases corrupt only the type byte of a frame record, never
       its status or reason bits.
     - ``test-top-ecc_wbuf_record`` and ``test-top-ring_poison`` show that
       the record is written again and the published one is exact. The
       rule does not depend on which bits failed.
   * - Reduced-size unit tests
     - ``test-cfar-fifo_frame_reduced`` is built with ``MAX_DOP_LOG2`` = 5
       only and runs CA-CFAR. ``test-cfar-modes_reduced`` checks every
       CFAR mode at both reduced sizes against the model, and
       ``test-angle-reduced`` covers 2 lanes and beam counts 1 to 16. Of the
       angle checkers' size bounds only the batch bound was shown to fire
       on a planted fault.
     - The reduced builds serve the layout runs, which were not made.
   * - ``test-top-reduced`` outside CI
     - The reduced block is simulated only by this target.
     - A second top-level model build would add about 3.5 CPU minutes to
       CI and would leave no coverage data.
