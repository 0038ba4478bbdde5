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
   * - ``test-top-ecc_front``, ``test-top-ecc_front_delay``,
       ``test-top-ecc_data_rfft``
     - An uncorrectable read in a range FFT delay line (``RFFT_DLY``) is
       counted and logged as major, but ``prs_rfft`` reports it without the
       tag of the chirp it corrupts, so no frame is aborted and the frame is
       published as good. A poison bit carried with the samples through the
       FFT stages and the reorder buffer would name the frame.
   * - ``test-top-gap_midchirp``
     - A frame that stops 60 beats into a chirp (chirp timeout off) keeps the
       frame before it in the capture path. The cube writer stops at 352 of
       544 tiles until input resumes, instead of draining within 4,200 + 4
       *R* cycles. A pause at a chirp boundary drains correctly.
   * - ``test-top-timing_rule``
     - With decimation 4 and frames spaced exactly at the frame-timing rule,
       the frames processed while the next one is captured finish 45,311 and
       45,334 cycles after capture against a bound of 33,520. Decimation 1
       and 2 keep the bound.
   * - ``test-top-inflight``
     - The case asks for four frames holding bursts and a fifth requesting.
       From the ports only two frames could be made to hold bursts (ring
       responses and the write-back held), so the case fails its own set-up
       check. The eight-entry table and its assertion are covered by
       ``test-axi`` (held frames).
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
   * - Two bad table words at once
     - When one unit reports two uncorrectable table words in the same
       cycle, only the first is named and repaired. The second is repaired
       when it fails again, which can abort one more frame.
       ``prs_seq_repair`` also drops a different word that arrives while one
       repair waits.
   * - Sequencer error queue
     - ``prs_seq_errq`` keeps one waiting event per sequencer source. It
       relies on those sources firing far apart, which the ``err_overflow``
       assertion checks, and is not lossless by construction.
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
   * - ``prs_post`` pending abort
     - No test reaches the pending-abort path of ``prs_post``, because
       ``prs_angle`` marks the end marker itself in every case tried.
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
   * - Gather time in the frame-timing rule
     - The specification gives the gather time *G* of a batch only
       approximately, so tests of the rule use an estimate.
   * - Reserved RAM identifiers
     - ``prs_pkg`` and the register header still define identifiers 18 and
       19, which the specification lists as reserved.
   * - Mutant waiver
     - M24 of ``dv/mutants/table.csv`` survives its test and is waived in
       ``dv/mutants/waivers.csv`` with its reason.
