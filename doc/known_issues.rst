Known issues
============

Each line is a failing test, a missed target, a feature not yet built or a
weakness found by review, with its reason. Tests listed in
``dv/tests/known_failures.txt`` still run in ``make test`` and are reported
as known failures.

Features not built in this release
----------------------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - DDM (band fold and band search in prs_cfar, DDM gather in prs_angle)
     - The first release covers TDM. A DDM commit is rejected with
       ``COMMIT_RANGE``.
   * - TDM phase compensation for more than one transmitter in prs_angle
     - Planned with DDM. Profiles with more than one transmitter are
       processed without it, so their beams are not phase-corrected.
   * - Coverage, formal and layout targets
     - Not yet part of CI.
