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
   * - ``test-top-ecc_cfar_band_double``
     - A double-bit injection into ``CFAR_BAND`` instance 10 is taken (the
       arm bit clears) while the victim frame is in the CFAR unit, but no
       uncorrectable read follows within the case's 6 victim frames, nor
       within 16 when the case was run with more tries. Instances 0 and 7
       abort their victim with ``ECC_DATA`` and the next frame is exact, and
       the single-bit case reaches all 16 instances. The case passed when it
       was written; on a tree between that one and the final one, instances
       7 and 10 both missed, so whether a detection reads the injected word
       depends on timing that the case does not control. Whether instance 10
       is no longer read by any detection of these scenes or its read is not
       reported has not been analysed.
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
     - 1,002 frames over seven profiles (TDM and DDM, 128 and 1,024 points)
       with no frame lost and no mismatch. One check failed in seed 2: frame
       39, aborted by an injected ECC error, was recorded before a commit
       racing its start had settled, and the harness flagged every such
       frame. The frame had been checked against the profile it ran with, so
       the check was narrowed to fail only when a frame was checked against
       a profile it did not take. The 1,002-frame run has not been repeated
       with the narrowed check, only ``test-switch-short``. The run was made
       on the tree before the last timing changes to ``prs_post``,
       ``prs_axi``, ``prs_seq`` and ``prs_safe_regs`` and the early overrun
       report of ``prs_cube_wr``. Its frame spacing uses a Doppler
       write-back rate of 0.508 beats per cycle, faster than the corrected
       frame-timing rule allows, so its frames come closer together than the
       rule requires.
   * - ``make synth``
     - Each unit is synthesized and timed alone. ``prs_axi`` fails by
       45.4 ps (TNS -291.0 ps, 14 endpoints) on two input paths: the write
       request to the in-flight count output, and the read request straight
       to ``axi_req_rd_ready``. Registering the request inputs would hide
       accepted bursts from the in-flight count that releases a half, so it
       needs a redesign. ``prs_angle`` synthesizes (1,451,916 cells) but its
       timing run did not finish; a partial run showed a lane RAM read into
       the ECC merge at -14.5 ps. The ``prs_rfft`` and ``prs_dfft`` runs were
       stopped after their clock and cell sections, so their path lists were
       not written and ``syn/synth_summary.py`` refuses them. The figures of
       ``prs_rfft``, ``prs_dfft`` and ``prs_angle`` were measured with the
       full 1,024-entry twiddle tables, before they were folded to one
       octant. The figures of ``prs_ingress``, ``prs_dfe`` and ``prs_cube_wr`` were
       measured before their last small changes (the ingress ready gate and
       the early overrun report). The whole block synthesizes, but its
       timing run was stopped by lack of memory (24 GB), so paths between
       units are timed only against the 35 % port budgets. Only the slow
       corner is reported, and hold is not checked before placement.
   * - ``make ecc-rfft-1024`` and ``make abort-sweep``
     - Longer versions of the range FFT delay-line injection (1,024 points)
       and of the abort matrix (seeds 2 to 9, every cell). Both passed when
       they were added, on trees before the last merges.

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - 575 MHz core clock and 160 MHz ingress clock
     - Met in every unit timed by ``make synth`` except ``prs_axi``
       (-45.4 ps). ``prs_angle`` is not timed and the whole block is not
       timed (see ``make synth`` above). This is the second attempt at this
       target, so the misses are listed here with their best figures.
   * - CI time on a 2-core machine
     - ``.ci/run`` took 18.5 minutes on a shared 8-core machine with 97
       minutes of processor time, so about 50 to 55 minutes are expected on
       2 cores. This was not run on 2 cores.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - Capture overrun with the port stalled
     - ``prs_cube_wr`` reports an overrun frame to ``prs_seq`` once none of
       its bursts is offered at the write port. If the port stays stalled
       past the next frame start, the report waits for the burst already
       offered, and the next frame is dropped with ``NO_HALF``. An abort
       request from ``prs_cube_wr`` to ``prs_seq`` at the first overflow, as
       the other abort sources have, would close this.
   * - Range FFT delay-line errors
     - A failing delay-line word takes its valid, start and size bits from
       the same line of the neighbouring pipeline, so the same word failing
       in two neighbouring pipelines at once can still put the chirps out of
       shape. A failing read that reaches only samples of a chirp cut short
       by an abort can go unreported. Each unit reports one frame tag per
       cycle, so a window or reorder-buffer error in the cycle of a poisoned
       chirp's report hides one of the two.
   * - Twiddle table coverage
     - No test reads every index through ``prs_twiddle_rom``. The generator
       checks the folded table against the full one, and each unit test
       reads the indices of its own sizes. The range and Doppler FFTs use
       only indices below 768, so octants 6 and 7 are read only by the angle
       rotation, and whether ``test-angle`` reaches every index of them has
       not been checked.
   * - Doppler window repair
     - The Doppler window RAM is merged after the 16 corner-turn RAMs. A
       window word that fails in the cycle of a corner-turn error is
       reported as the corner-turn error, so it is repaired only when it
       fails again.
   * - Sequencer queues
     - The error and repair queues of ``prs_seq`` are sized from their worst
       case and guarded by overflow assertions in every test, but no test
       fills either queue to its limit.
   * - Steering reorder buffer
     - The 128-beat buffer of the commit-time steering check has no RAM
       identifier, so a corrected error is not counted and an uncorrectable
       one fails the commit with ``COMMIT_STEER``.
   * - Abort reason in ``prs_angle``
     - A frame aborted after its end marker has left ``prs_cfar``, whose half
       is released or taken over before ``prs_angle`` sees its start marker,
       is closed as aborted with reason 0. The reason is in the error log.
   * - Late AXI error on a Doppler write
     - An error response that arrives after ``prs_post`` has closed the frame
       is logged, and the published record stays good.
   * - Frame-timing rule
     - The write-back term during capture uses the time a write ID is held
       with the reference memory (about 200 cycles), so the rule depends on
       the memory's latency. The Doppler term alone is slightly optimistic
       (1,081,600 cycles measured against 1,074,700 in ``make latency``); the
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
   * - Reserved RAM identifier 5
     - ``prs_pkg`` still defines identifier 5 (``RAM_BAND``), which the
       specification lists as reserved. The register header no longer names
       it.
   * - Power-up in the testbench
     - The harness samples the ports before the first clock edge. From some
       random initial states the AXI valids, an interrupt and the error pair
       read 1 there, and the FIFO checker's Gray-code step fires at the first
       ingress edge. ``test-top-ready_powerup`` switches the checkers off for
       the first four core cycles for that reason.
   * - Safety test coverage
     - No test injects a double-bit error into ``ANGLE_VEC`` or
       ``ANGLE_ACC`` instances 1 to 30, ``DFFT_DLY`` 0 to 3, 8 and 10, or
       ``CFAR_BAND`` instances other than 0, 7, 10 and 13. The table repair
       bound, the watermark's promptness and the four-cycle limit for a unit
       to stop offering bursts after an abort are not visible at the ports
       and are not checked there. The abort cases require the aborted
       frame's bursts to stop within 2,000 cycles, a limit of the testbench.
   * - Mutant waiver
     - M24 of ``dv/mutants/table.csv`` survives its test and is waived in
       ``dv/mutants/waivers.csv`` with its reason.
