Known issues
============

Each line is a failing test, a missed or unmeasured target, a feature not yet
built or a weakness found by review or by a designer, with its reason. Tests
listed in ``dv/tests/known_failures.txt`` still run in ``make test`` and are
reported as known failures.

Failing tests
-------------

.. list-table::
   :header-rows: 1

   * - Test
     - Reason
   * - ``test-top-ecc_double``
     - ``prs_post`` has no abort input. An uncorrectable error in its record
       buffer is counted and raises ``err_major``, but the frame's records
       are still written with status good instead of aborted.

Targets not measured
--------------------

.. list-table::
   :header-rows: 1

   * - Target
     - Status
   * - Frame latency of at most 2.5 ms (512 bins, 12-transmitter TDM, 512
       detections, 128 beams)
     - ``make latency`` measured 824,091 cycles with detections spread over
       range. The worst placement of the budget, with most detections in the
       last range bins, has not been run. The case runs outside CI because
       it takes several minutes.
   * - 575 MHz core clock
     - No synthesis or timing run yet. Designers flagged stages that may
       exceed one 32-bit add: the range FFT delay-line read through SECDED
       into a 27-bit add, twiddle adds up to 44 bits, the CFAR arm estimate
       (37-bit add and shift), the 32-input count of the OS selection
       network, 40-bit address adds in the Doppler writer, 33 to 35-bit adds
       in ``prs_post``, and unbuffered high-fanout nets in ``prs_axi``.
   * - Full-rate capture with 8 transmitters and 32 loops
     - ``test-top-fullrate`` runs 2 transmitters and 17 loops to stay within
       the test time; the full profile runs with
       ``--opt n_tx=8 --opt loops=32`` and has not been run.
   * - Accuracy of detection (99 % of targets)
     - ``test-e2e-accuracy_detect`` matched all 28 targets of its run; the
       sample is small.

Features not built in this release
----------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - DDM (band fold and band search in ``prs_cfar``, DDM gather in
       ``prs_angle``)
     - The first release covers TDM. A DDM commit is rejected with
       ``COMMIT_RANGE``.
   * - TDM phase compensation for more than one transmitter in
       ``prs_angle``
     - Planned with DDM. Profiles with more than one transmitter are
       processed without it, so their beams are not phase-corrected.
   * - Profile switching under traffic over 1,000 frames with commits at
       random cycles
     - Not built yet. Commits on the frame-start cycle, ``AT_FRAME`` and
       back-to-back size changes are covered by ``test-top-commit`` and
       ``test-top-sizes``.
   * - Coverage, formal, synthesis and layout targets
     - Not yet part of the project.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Item
     - Detail
   * - ECC events
     - A unit reports one ECC event per cycle, uncorrectable first, so a
       second event in the same cycle is lost. Injection reaches the first
       instance of a RAM identifier only. Injection into the table RAMs at
       the top level, the I/Q table and the rFFT and cube writer RAMs is not
       tested.
   * - Doppler watermark
     - Write responses carry no burst identity, so ``prs_dfft`` advances its
       watermark only when all its write bursts are answered, and holds new
       writes at a range-bin boundary after 256 bursts. The watermark can lag
       by about 4,096 beats.
   * - OS-CFAR on the Doppler arm
     - A 32-cell rank network (496 comparators) replaces the sorted insertion
       array of the architecture. The result is exact, the area larger.
   * - AXI in-flight table
     - A burst of a fifth frame waits while four frames have bursts in
       flight, and could wait indefinitely if those four stay busy.
   * - Steering-matrix check at commit
     - One 16-beat burst is in flight at a time, so a 256-beam, 192-channel
       matrix takes about 125,000 cycles to check.
   * - Error logging
     - Each error source holds one pending event; an assertion checks that a
       second one never arrives before the first is logged.
   * - Mutant waivers
     - M05 and M24 of ``dv/mutants/table.csv`` survive their tests and are
       waived in ``dv/mutants/waivers.csv`` with their reasons.
