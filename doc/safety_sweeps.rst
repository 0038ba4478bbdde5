Safety sweeps
=============

The sweeps below run the long versions of the safety cases. Every run on
this page that names no other commit used the RTL of commit 9c94015, which holds the detection FIFO
frame queue of ``prs_cfar``, with seed 1 unless a seed is named, and the
command of each target with one group, case or seed per process. The
commits after it add the size parameters of the large units and of
``prs_top``. At the product sizes Verilator generates the same code from
both trees for ``prs_rfft``, ``prs_dfft``, ``prs_cfar``, ``prs_angle`` and
``prs_top``, apart from the names of two classes, so the results carry over.

Later commits rebuild the kind, tag and half of a failed detection FIFO
marker in ``prs_cfar`` and drop a failed detection. On that RTL (commit
0a4d4d0) ``make ecc-sweep ECC_SWEEP_GROUPS=cfar ECC_FULL_CASES="ecc_cfar
ecc_cfar_buffers"`` passed again with no failed check: the ``cfar`` group (845 checks),
``ecc_cfar`` with every site (811) and ``ecc_cfar_buffers`` (65).
The other groups were not rerun on it.

The ECC cases that CI runs shortened were run with every site on commit
6abd19f with ``make ecc-sweep ECC_SWEEP_GROUPS= ECC_FULL_CASES=...``, and
none failed a check. They were not run again after the write response of
``prs_post_ring`` was registered and the core reset held the ingress write
side in reset.

.. list-table::
   :header-rows: 1

   * - Case
     - Core cycles
     - Checks passed
   * - ``ecc_front``
     - 569,420
     - 518
   * - ``ecc_doppler``
     - 503,106
     - 492
   * - ``ecc_dfft_delay``
     - 1,018,304
     - 245
   * - ``ecc_dfft_delay_mid``
     - 583,913
     - 70
   * - ``ecc_dfft_delay_stage2``
     - 577,513
     - 95
   * - ``ecc_dfft_delay_long``
     - 755,844
     - 35
   * - ``ecc_cfar``
     - 856,865
     - 794
   * - ``ecc_cfar_band``
     - 254,961
     - 189
   * - ``ecc_angle``
     - 506,373
     - 220
   * - ``ecc_angle_acc``
     - 473,823
     - 227
   * - ``safety_dwin_ct``
     - 1,049,899
     - 486

ECC injection
-------------

``make ecc-sweep`` runs the ``ecc_sweep`` case once for each group of RAMs
and then the ECC cases of CI with every site (``--opt all=1``). Each group
arms a double-bit injection into one instance at a time. A data RAM must
abort the frame that reads the word with ``ECC_DATA`` and a table RAM with
``ECC_TABLE``, and the frame after must match the model. An injection into
``SHADOW`` or ``STEER_REO`` must make the commit fail with ``COMMIT_ECC``
while the running slot stays active and its next frame matches the model.
The table and commit groups also inject a single-bit error into each
instance and require a corrected read and an armed commit.

.. list-table::
   :header-rows: 1

   * - Group
     - Instances
     - Core cycles
     - Checks passed
     - Result

   * - ``front``
     - ``RFFT_DLY`` 0 to 19, ``RFFT_REO``, ``CUBE_BUF``, ``AXI_WBUF`` 0
       to 2 (25)
     - 1,287,285
     - 755
     - pass

   * - ``doppler``
     - ``DFFT_CT`` 0 to 15, ``DFFT_TR`` 0 to 7, ``DFFT_WBUF`` (25)
     - 1,280,445
     - 755
     - pass

   * - ``dfft_dly_stage0``
     - ``DFFT_DLY`` 0, 1, 8 and 9 at 512 Doppler points (4)
     - 2,995,207
     - 125
     - pass

   * - ``dfft_dly_stage1``
     - ``DFFT_DLY`` 2, 3, 10 and 11 at 256 Doppler points (4)
     - 1,512,674
     - 125
     - pass

   * - ``dfft_dly_stage2``
     - ``DFFT_DLY`` 4, 5, 12 and 13 at 128 Doppler points (4)
     - 766,640
     - 125
     - pass

   * - ``dfft_dly_stage3``
     - ``DFFT_DLY`` 6, 7, 14 and 15 at 64 Doppler points (4)
     - 397,215
     - 125
     - pass

   * - ``cfar``
     - ``CFAR_LINE`` 0 to 25, ``CFAR_DET``, ``POST_BUF`` (28)
     - 1,465,938
     - 845
     - pass

   * - ``fold``
     - ``CFAR_FOLD`` (1)
     - 87,181
     - 35
     - pass

   * - ``band``
     - ``CFAR_BAND`` 0 to 15 (16)
     - 1,263,762
     - 421
     - pass

   * - ``vec``
     - ``ANGLE_VEC`` 0 to 31 (32)
     - 2,991,583
     - 957
     - fail, 8 checks

   * - ``acc``
     - ``ANGLE_ACC`` 0 to 31 (32)
     - 2,817,925
     - 969
     - pass

   * - ``angle_buffers``
     - ``ANGLE_STR``, ``ANGLE_DSC`` (2)
     - 183,815
     - 65
     - pass

   * - ``tables``
     - ``RWIN``, ``DWIN``, ``CAL`` 0 to 7, ``IQ`` 0 to 3 (14)
     - 1,530,416
     - 792
     - pass

   * - ``shadow``
     - ``SHADOW`` 0 to 3 (4)
     - 434,826
     - 245
     - pass

   * - ``steer_reo``
     - ``STEER_REO`` (1)
     - 86,870
     - 54
     - pass

In the ``vec`` group of that run the injection armed into ``ANGLE_VEC``
instance 29 was never taken by a write, and the other 31 instances passed.
The victim's 48 detections came as batches of 20 and 28, so no lane above
27 was written after the arm. A batch closes as soon as the engine is idle
and the gather has run dry, so the split depends on timing and the
specification allows it. The case now gives the lane-vector victims 64
targets, so that the second batch fills all 32 lanes after the arm, and the
group passed on commit 688d92a (965 checks, 2,689,663 core cycles).

The ``acc`` group and the ``ecc_angle``, ``ecc_angle_acc`` and
``ecc_same_cycle`` cases had 48 targets, so a first batch of more than 16
detections left the high lanes of the second batch unwritten. Every case
but ``ecc_same_cycle`` requires each armed lane to take its injection and
fails otherwise. ``ecc_same_cycle`` accepted 8 or more of its 32 armed
lanes, and with 48 targets only 16 were taken in each of its two frames
with 32 lanes armed. Since commit 099d6d7 every lane case runs 64 targets
with ``max_dets`` = 128, and ``ecc_same_cycle`` requires all 32 lanes to
take their injection, which they did. The ``acc`` row above and the rows of
``ecc_angle`` and ``ecc_angle_acc`` below were measured on that commit,
whose RTL is that of commit 204556f. ``make ecc-sweep
ECC_SWEEP_GROUPS=acc`` spent about 420 CPU seconds on the group, in a build
without coverage. The ``vec`` group, whose victims now also have
``max_dets`` = 128, passed again on that commit with 969 checks in
2,689,663 core cycles (``make ecc-sweep ECC_SWEEP_GROUPS=vec``, about 370
CPU seconds). The CI versions of ``ecc_angle``,
``ecc_angle_acc``, ``ecc_same_cycle`` and ``safety_acc`` passed on seeds 1,
2 and 3 (``TOP_SEED``), every armed lane taken.

``make ecc-rfft-1024`` injects into each ``RFFT_DLY`` instance at 1,024
points, where every delay line holds samples. The 20 instances ran as four
parts of five (``TOP_OPTS="--opt first=0"``, 5, 10 and 15), each part
1,974,316 core cycles with 155 checks passed and none failed.

The ECC cases of CI ran with every site. ``safety_dwin_ct`` ran with all 16
corner-turn instances, ``safety_rwin_dly`` with ingress gaps of 0 to 3
cycles and ``safety_rfft_pair`` with its three instance pairs.

.. list-table::
   :header-rows: 1

   * - Case
     - Core cycles
     - Checks passed
     - Result

   * - ``ecc_front``
     - 582,949
     - 535
     - pass

   * - ``ecc_front_delay``
     - 513,029
     - 305
     - pass

   * - ``ecc_front_buffers``
     - 281,294
     - 155
     - pass

   * - ``ecc_doppler``
     - 503,304
     - 492
     - pass

   * - ``ecc_doppler_ct``
     - 419,079
     - 245
     - pass

   * - ``ecc_doppler_buffers``
     - 462,751
     - 275
     - pass

   * - ``ecc_dfft_delay``
     - 1,018,304
     - 245
     - pass

   * - ``ecc_dfft_delay_mid``
     - 583,913
     - 70
     - pass

   * - ``ecc_dfft_delay_stage2``
     - 577,382
     - 95
     - pass

   * - ``ecc_cfar``
     - 875,299
     - 811
     - pass

   * - ``ecc_cfar_lines``
     - 830,900
     - 485
     - pass

   * - ``ecc_cfar_buffers``
     - 132,380
     - 65
     - pass

   * - ``ecc_cfar_band``
     - 254,885
     - 189
     - pass

   * - ``ecc_angle``
     - 516,022
     - 220
     - pass

   * - ``ecc_angle_acc``
     - 475,155
     - 227
     - pass

   * - ``ecc_table_iq``
     - 533,521
     - 310
     - pass

   * - ``ecc_table_cal``
     - 1,047,106
     - 598
     - pass

   * - ``ecc_table_windows``
     - 290,222
     - 166
     - pass

   * - ``ecc_shadow``
     - 252,494
     - 142
     - pass

   * - ``ecc_absent``
     - 658,413
     - 329
     - pass

   * - ``safety_dwin_ct``
     - 1,050,372
     - 486
     - pass

   * - ``safety_rwin_dly``
     - 345,031
     - 138
     - pass

   * - ``safety_rfft_pair``
     - 194,994
     - 97
     - pass

Abort matrix
------------

``make abort-sweep`` runs the four abort cases with every cell of their
matrices for seeds 2 to 9. The table is of commit bcb6203. Each cell aborts one frame from one source while
the previous frame is in a given state, and requires the victim's record
with its reason, the drain of its bursts and an exact next frame.

.. list-table::
   :header-rows: 1

   * - Case
     - Cells per seed
     - Core cycles per seed
     - Result over seeds 2 to 9

   * - ``abort_capture``
     - 12
     - 972,834 to 986,143
     - 96 of 96 cells pass

   * - ``abort_overrun``
     - 3
     - 298,607 to 300,146
     - 24 of 24 cells pass

   * - ``abort_process``
     - 8
     - 465,341 to 468,280
     - 64 of 64 cells pass

   * - ``abort_watchdog``
     - 4
     - 448,589 to 450,099
     - 32 of 32 cells pass

Long cases
----------

``make top-long`` runs the cases whose CI runs take a sample of a sweep or
leave out a leading frame, each whole (``--opt all=1``), and
``capture_1024``. The table is of commit bcb6203, seed 1.

.. list-table::
   :header-rows: 1

   * - Case
     - Core cycles
     - Checks passed
     - Result

   * - ``commit``
     - 871,065
     - 496
     - pass

   * - ``framing``
     - 281,163
     - 168
     - pass

   * - ``errpair``
     - 364,606
     - 196
     - pass

   * - ``commit_frame_passed``
     - 996,923
     - 470
     - pass

   * - ``timing_rule``
     - 608,847
     - 227
     - pass

   * - ``safety_band``
     - 372,551
     - 126
     - pass

   * - ``safety_vec``
     - 258,722
     - 99
     - pass

   * - ``capture_1024``
     - 276,818
     - 20
     - pass

   * - ``meet_axi_frame_errors``
     - 122,713
     - 56
     - pass

   * - ``ecc_multi``
     - 245,328
     - 164
     - pass

   * - ``errpair_sources``
     - 197,747
     - 116
     - pass

   * - ``safety_steer_reo``
     - 130,743
     - 73
     - pass

   * - ``spec_table_iq_slots``
     - 294,639
     - 180
     - pass

   * - ``spec_table_cal_slots``
     - 294,639
     - 180
     - pass

   * - ``late_close_doppler``
     - 1,015,287
     - 135
     - pass

   * - ``late_close_gather``
     - 1,015,287
     - 135
     - pass

   * - ``late_close_ring``
     - 1,015,287
     - 136
     - pass

   * - ``close_stray_beat``
     - 1,048,444
     - 472
     - pass

   * - ``close_refused``
     - 1,137,794
     - 314
     - pass

   * - ``fifo_queue``
     - 432,788
     - 116
     - pass

   * - ``inflight_worst``
     - 249,354
     - 126
     - pass

   * - ``inflight_timing``
     - 249,073
     - 126
     - pass

   * - ``ready_powerup``
     - 0
     - 5
     - pass

   * - ``safety_overrun_stall``
     - 144,396
     - 81
     - pass

   * - ``safety_abort_reason``
     - 213,812
     - 68
     - pass

   * - ``ring_poison``
     - 300,106
     - 99
     - pass

   * - ``safety_acc``
     - 187,658
     - 69
     - pass

``make dfft-full`` ran the Doppler FFT unit testbench with every case at
its full size: 36,115,847 checks, no failure.
