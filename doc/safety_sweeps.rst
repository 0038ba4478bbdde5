Safety sweeps
=============

``make ecc-sweep`` runs the ``ecc_sweep`` case once for each group of RAMs
and then the ECC cases of CI with every site (``--opt all=1``). Each group
arms a double-bit injection into one instance at a time. A data RAM must
abort the frame that reads the word with ``ECC_DATA`` and a table RAM with
``ECC_TABLE``, and the frame after must match the model. An injection into
``SHADOW`` or ``STEER_REO`` must make the commit fail with ``COMMIT_ECC``
while the running slot stays active and its next frame matches the model.
The table and commit groups also inject a single-bit error into each
instance and require a corrected read and an armed commit. Every group ran
on the RTL before the last changes to ``prs_rfft``, ``prs_angle``,
``prs_dfft`` and ``prs_seq`` with seed 1, using the command of the target
with one group per process instead of the target's own loop. The ECC
sweep has not been run on the current tree.

.. list-table::
   :header-rows: 1

   * - Group
     - Instances
     - Core cycles
     - Checks
     - Result
   * - ``front``
     - ``RFFT_DLY`` 0 to 19, ``RFFT_REO``, ``CUBE_BUF``, ``AXI_WBUF`` 0
       to 2 (25)
     - 1,287,157
     - 735
     - pass
   * - ``doppler``
     - ``DFFT_CT`` 0 to 15, ``DFFT_TR`` 0 to 7, ``DFFT_WBUF`` (25)
     - 1,279,531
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
     - 768,012
     - 125
     - pass
   * - ``dfft_dly_stage3``
     - ``DFFT_DLY`` 6, 7, 14 and 15 at 64 Doppler points (4)
     - 397,084
     - 125
     - pass
   * - ``cfar``
     - ``CFAR_LINE`` 0 to 25, ``CFAR_DET``, ``POST_BUF`` (28)
     - 1,467,316
     - 845
     - pass
   * - ``fold``
     - ``CFAR_FOLD`` (1)
     - 88,422
     - 35
     - pass
   * - ``band``
     - ``CFAR_BAND`` 0 to 15 (16)
     - 1,313,363
     - 438
     - pass
   * - ``vec``
     - ``ANGLE_VEC`` 0 to 31 (32)
     - 2,679,429
     - 965
     - pass
   * - ``acc``
     - ``ANGLE_ACC`` 0 to 31 (32)
     - 2,820,095
     - 965
     - pass
   * - ``angle_buffers``
     - ``ANGLE_STR``, ``ANGLE_DSC`` (2)
     - 187,411
     - 65
     - pass
   * - ``tables``
     - ``RWIN``, ``DWIN``, ``CAL`` 0 to 7, ``IQ`` 0 to 3 (14)
     - 1,530,349
     - 792
     - pass
   * - ``shadow``
     - ``SHADOW`` 0 to 3 (4)
     - 434,826
     - 245
     - pass
   * - ``steer_reo``
     - ``STEER_REO`` (1)
     - 130,743
     - 73
     - pass

The ``front`` group runs at 128 points. In the run of the table its case
still accepted a range FFT delay-line victim below 1,024 points that was not
aborted, which the specification does not allow, although every
``RFFT_DLY`` instance aborted its victim on the first try. The ECC cases now
require the abort on the first try at every size, and the ``front`` group
passed again under that rule (1,287,157 core cycles, 755 checks).

The ECC cases that the target runs after the groups passed with every site
(``--opt all=1``) on the same RTL, seed 1. ``safety_dwin_ct`` ran with all
16 corner-turn instances, ``safety_rwin_dly`` with ingress gaps of 0 to 3
cycles and ``safety_rfft_pair`` with its three instance pairs.

.. list-table::
   :header-rows: 1

   * - Case
     - Core cycles
     - Checks
     - Result
   * - ``ecc_front``
     - 587,458
     - 525
     - pass
   * - ``ecc_front_delay``
     - 511,526
     - 295
     - pass
   * - ``ecc_front_buffers``
     - 281,291
     - 155
     - pass
   * - ``ecc_doppler``
     - 504,128
     - 492
     - pass
   * - ``ecc_doppler_ct``
     - 419,076
     - 245
     - pass
   * - ``ecc_doppler_buffers``
     - 463,144
     - 275
     - pass
   * - ``ecc_dfft_delay``
     - 1,015,432
     - 245
     - pass
   * - ``ecc_dfft_delay_mid``
     - 583,715
     - 70
     - pass
   * - ``ecc_dfft_delay_stage2``
     - 577,382
     - 95
     - pass
   * - ``ecc_cfar``
     - 874,769
     - 811
     - pass
   * - ``ecc_cfar_lines``
     - 832,010
     - 485
     - pass
   * - ``ecc_cfar_buffers``
     - 132,383
     - 65
     - pass
   * - ``ecc_cfar_band``
     - 284,085
     - 206
     - pass
   * - ``ecc_angle``
     - 569,658
     - 250
     - pass
   * - ``ecc_angle_acc``
     - 532,724
     - 257
     - pass
   * - ``ecc_table_iq``
     - 533,521
     - 310
     - pass
   * - ``ecc_table_cal``
     - 1,047,039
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
     - 1,051,432
     - 486
     - pass
   * - ``safety_rwin_dly``
     - 345,039
     - 138
     - pass
   * - ``safety_rfft_pair``
     - 194,994
     - 97
     - pass

``make abort-sweep`` runs the four abort cases with every cell of their
matrices for seeds 2 to 9. They were run on the RTL of the current tree
with the command of the target, one case and seed per process. Each cell
aborts one frame from one source while the previous frame is in a given
state, and requires the victim's record with its reason, the drain of its
bursts and an exact next frame.

.. list-table::
   :header-rows: 1

   * - Case
     - Cells per seed
     - Core cycles per seed
     - Result over seeds 2 to 9
   * - ``abort_capture``
     - 12
     - 972,834 to 985,873
     - 96 of 96 cells pass
   * - ``abort_overrun``
     - 3
     - 298,607 to 300,146
     - 24 of 24 cells pass
   * - ``abort_process``
     - 8
     - 507,580 to 510,595
     - 64 of 64 cells pass
   * - ``abort_watchdog``
     - 4
     - 448,568 to 448,624
     - 32 of 32 cells pass
