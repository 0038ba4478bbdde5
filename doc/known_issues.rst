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
   * - ``make latency``
     - 1,282,635 cycles (2.231 ms), within the 2.5 ms limit, both frames
       exact. The run exits non-zero because the frame's processing time of
       1,282,640 cycles exceeds the specification's bound *T* of 1,249,316
       cycles. The Doppler write-back term for a frame captured alongside is
       optimistic.
   * - ``make switching``
     - 1,000 TDM frames over six profiles with 685 commits, 1,384
       rejections and 31 aborts, but 2 mismatches. One seed showed an
       ``AT_FRAME`` commit rejected with ``COMMIT_FRAME`` whose slot stayed
       in CHECKING, and one seed showed ``s_axis_tready`` low for 10 cycles
       that was not localised. The DDM profile was left out of that run,
       because DDM frames were aborted at capture until the ingress chirp
       count was fixed, and the run has not been repeated since.
   * - ``make synth``
     - The flow is set up, but no full-design run has completed on this
       machine (synthesis needs well over 1.5 hours on one core), so the
       design-wide slack, total negative slack, cell counts, area and macros
       are not measured. Unit-level runs outside any make target showed two
       Doppler paths still failing at the slow corner: the reader's window
       multiply (-211 ps) and the read address adder driving the AXI request
       port (-624 ps). The range FFT paths found there (ECC selection, window
       multiply, delay-line write) were pipelined and not re-timed as a whole.
   * - ``make fullrate``
     - Met on the requirements' profile (see README).
   * - ``make accuracy``
     - The accuracy figure (549 of 549) was measured on the tree before the
       last change to the Doppler writer, which affects only stopped jobs,
       and has not been repeated since. Seed 5 fails on ``s_axis_tready``
       (see below).

Targets not met or not measured
-------------------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - 575 MHz core clock and 160 MHz ingress clock
     - Not measured, see ``make synth`` above. Designers flagged the error
       log's one-stage sum of up to 25 weighted reports and the in-flight
       table's lookup of 7 requesters against 8 entries. Reads from the RAM
       wrappers return data after the row select and SECDED decode, about
       0.85 to 1.35 ns after the clock, so every consumer must register them
       at once.
   * - ``s_axis_tready`` never falls
     - ``make accuracy`` (seed 5, 4 frames of each of four profiles with the
       busy memory model) and one seed of ``make switching`` saw
       ``s_axis_tready`` low for 10 cycles. No sample was lost and the
       frames matched the model, but the requirement is that it never falls.
       The cause has not been localised. ``make accuracy`` fails on that seed
       although its accuracy figure is met.
   * - CI time on a 2-core machine
     - ``.ci/run`` took 17 minutes on 8 cores with 94 minutes of processor
       time, so about 50 minutes are expected on 2 cores. This was not run
       on 2 cores.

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
