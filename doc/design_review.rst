Design review
=============

The architecture was reviewed before design work by working concrete cases
through it: operations that meet on the same state, full queues, errors and
resets in mid-operation, and the budgets. Each fault below was shown with a
failing case. The fix is in the specification and the RTL, and the last
column names the test or run that covers it. A row whose test column says
"not yet covered" is also listed in :doc:`known_issues`.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - The gather watermark had no frame number. A 1,024-bin frame with
       detections near bin 1,000 followed by a 128-bin frame left the first
       frame's gathers waiting for a bin the watermark never reached, and the
       STALL policy then blocked the Doppler unit for good. With equal sizes a
       gather could read the previous frame's cube.
     - serious
     - The watermark is a (frame, bin) pair that moves to a new frame only
       after every write of the previous frame has its response.
     - ``test-e2e-ring_sizes``, ``test-e2e-ring_lastbins``, ``test-dfft``
       (one bin's responses held back) and ``test-top-watermark``. The
       assertion ``gather_behind_mark`` of the angle checker and
       ``a_mark_answered`` and ``a_mark_frame`` of the Doppler checker run
       in every test that builds these units.
   * - 2
     - A commit of a slot that was not idle was accepted, so a running slot
       could be reloaded under a frame that read it, and a rejected retry of
       the pending slot demoted it.
     - serious
     - Commits are accepted only for an idle slot with no commit pending. A
       rejection changes no slot. Each slot counts its frames in flight and
       returns to idle only at zero.
     - ``test-top-commit``, ``test-seq``
   * - 3
     - A double-bit error in a working table reloaded the whole slot, which
       was too slow for the next frame and wrote tables that were being read.
     - serious
     - Only the failing word, or the row of words the unit reads with it, is
       rewritten from the shadow image, within 160 cycles. This is the one
       write allowed into a region in use.
     - ``test-seq`` (repair within 160 cycles, 35 words reported in 3 cycles), ``test-top-ecc_table_iq``, ``test-top-ecc_table_windows``, ``test-top-ecc_table_cal``
   * - 4
     - With the ring too full for a frame record the ring writer waited, and
       halves stayed owned, so the whole path hung until the host acted.
     - serious
     - The ring writer never waits. A frame whose record does not fit is
       closed and counted in the next record. Ring sizes below 64 records get
       PSLVERR.
     - ``test-e2e-ring_full``, ``test-angle`` (ring of 64 records with the
       host tail held back)
   * - 5
     - The last chirp of a frame stayed in the range FFT delay lines until new
       input pushed it out, so a last frame never completed.
     - serious
     - Every unit drains a frame on its end marker without new input.
     - ``test-top-drain``, ``test-rfft`` (drain with the next chirp open), ``test-top-gap_midchirp``, ``test-e2e-ring_single``
   * - 6
     - An aborted frame's half was released twice, the second time while a
       later frame owned it, so a later capture overwrote a live cube.
     - serious
     - Each half records its owning frame, and a release naming another frame
       is ignored.
     - ``test-seq`` (release naming another frame), ``test-top-framing``, ``test-top-abort_capture``, ``test-top-abort_overrun``
   * - 7
     - A half was freed when the record was published, before the last
       write-back responses of the frame had arrived.
     - minor
     - A half is released only when no burst of its frame is in flight.
     - assertion ``a_release_drained`` of the sequencer checker, in
       ``test-seq`` and every top-level test
   * - 8
     - Switching from a large profile to a small one with frames back to back
       dropped every frame after the next one for lack of a half.
     - serious
     - The specification states the frame-timing rule and each profile's
       processing time. Drops carry their reason, and tests that claim no drop
       keep the rule.
     - ``test-seq`` (drops with their reason), ``test-top-meet_no_half``
       (a frame start with no free half recorded as dropped with
       ``NO_HALF``), ``test-switch-short``, ``make switching`` (1,004 frames
       with no drop) and ``test-top-timing_rule``
   * - 9
     - 1,024 range bins with 12-transmitter TDM zero-padded from 17 loops to
       32 needs more Doppler cycles than one frame lasts.
     - serious
     - Same rule as 8. The full-rate capture case uses 1,024 bins with
       8-transmitter TDM and 32 loops.
     - ``test-top-fullrate`` with 1 transmitter and 17 loops in CI, ``make
       fullrate`` with 8 transmitters and 32 loops (``s_axis_tready`` never
       fell and no sample was lost)
   * - 10
     - A reset of one clock domain cleared only that side's FIFO pointer, so
       an old frame-start beat could be replayed.
     - serious
     - Either reset clears both pointers, and each side waits to see the
       other's reset released. TREADY stays low until then.
     - ``test-top-resets``, ``test-prim-fifo``
   * - 11
     - A frame missing its last chirp is seen only when the next frame start
       arrives, and discarding to the next frame start swallowed that beat.
     - minor
     - The frame-start beat that reveals the error opens the next frame.
     - ``test-top-framing``
   * - 12
     - The AXI capacity figures exceeded the port, and capture bursts could
       wait behind Doppler write data.
     - minor
     - The Doppler unit holds a limited number of write IDs during capture
       and the capture buffer holds at least 128 beats. Each write port of
       the AXI master buffers 128 beats, so complete capture bursts reach the
       arbiter and keep their priority when the memory stalls.
     - ``test-top-fullrate`` (prints the elastic buffer's peak fill, and
       an overflow would abort the frame and fail the case), ``test-axi``
       (limits), ``test-top-capture_512`` with memory stalls
   * - 13
     - The frame-latency budget left out the partial first batch and the
       refill gaps between range groups.
     - minor
     - Budget corrected.
     - ``make latency`` (worst placement with the next frame captured,
       1,278,246 cycles)
   * - 14
     - An in-place corner turn needed up to eight accesses per cycle on
       one-port RAMs.
     - minor
     - Ping-pong corner-turn buffer of 2 x 32,768 samples.
     - ``test-dfft``
   * - 15
     - Beam accumulators and channel integration need 39 to 40 bits in a loop
       that closes every cycle.
     - minor
     - Split accumulators with a registered carry.
     - ``make synth-prs_cfar`` times the channel integration with the rest
       of the unit (worst slack +10.2 ps). ``make synth-prs_angle
       SYNTH_LEAN=prs_angle SYNTH_BUFFERED=prs_angle`` meets the core clock
       by 13.5 ps with the ECC reports registered ahead of the merge, so the
       beam accumulators meet 575 MHz in that timing before placement. No placed
       timing of either unit exists (see the known issues).
   * - 16
     - OS-CFAR over a full 2D window cannot select every four cycles.
     - minor
     - Cross-shaped window with an estimate per arm.
     - ``test-dfft`` (all four modes)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 17
     - With the ring too full even for a frame record, the frame was closed
       without a record but its half was never released, because the release
       waited for a published record. After two such frames both halves were
       held for good.
     - serious
     - A half is released when the ring writer closes the frame, with or
       without a record, once no burst of the frame is in flight.
     - ``test-e2e-ring_full``
   * - 18
     - During capture the Doppler write-back was limited to four write IDs,
       which stretched the frame-latency case past 2.5 ms, and the published
       processing time left the limit out.
     - serious
     - The default limit during capture is six IDs, and the frame-timing rule
       includes the write-back rate during capture.
     - ``test-axi`` (limit of six measured), ``make latency`` with the next
       frame captured
   * - 19
     - An early frame start aborted the open frame while its bursts were in
       flight, and the new frame found no free half, so two frames were lost.
     - serious
     - The new frame takes the aborted frame's half at once, and its first
       cube write waits until the aborted frame's bursts have drained.
     - ``test-top-framing``, ``test-top-resets``
   * - 20
     - A commit whose steering matrix in memory did not match its CRC was
       accepted and then aborted every frame with a detection.
     - serious
     - The commit check reads the steering matrix and compares its CRC before
       arming. The streaming check stays.
     - ``test-top-commit``, ``test-seq``
   * - 21
     - The front end could not know which profile a frame would take, so a
       waveform switch lost a frame or processed it with the wrong profile.
     - serious
     - A commit can name the frame number at which it takes effect, and a
       number already passed is rejected.
     - ``test-top-commit``, ``test-top-sizes``, ``test-top-commit_frame_passed`` (a frame that starts first rejects the commit)
   * - 22
     - In DDM a Doppler arm longer than the folded line reached round to the
       cell under test, and no target could pass a high threshold.
     - serious
     - The commit check requires the whole Doppler window to fit its line,
       the folded line of *N*\ :sub:`d` / *K* cells in DDM.
     - ``test-top-commit``, ``test-seq`` (DDM checks), ``test-dfft`` (DDM arm on the folded line), ``test-e2e-mimo_ddm_arm_limit``

Faults found during implementation
----------------------------------

These faults were found by tests or by reading the RTL while the units were
built. Each was fixed and has its test.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 23
     - A job waited in the Doppler unit while its frame was aborted and then
       the next frame was aborted too. Only the last abort was kept, so the
       job ran as good and its write-back could land in a half already
       reused.
     - serious
     - ``prs_seq`` exports the owner and abort state of each cube half, and
       the Doppler and angle units look up the half of the frame they start
       and watch it while they work.
     - ``test-dfft`` (jobs that wait), ``test-angle``, ``test-seq``
   * - 24
     - The last read beats of an aborted Doppler job reached the corner turn
       of the next job, which then stalled.
     - serious
     - The reader is idle only with its sample pipeline empty.
     - ``test-dfft-abort_next``, and the assertion ``a_ct_in_job`` of the
       Doppler checker
   * - 25
     - A stopped Doppler job's buffered write bursts were requested after
       its end marker, into a half that could already be released.
     - serious
     - The data of a burst follows its request, an offered request stays up
       until taken, and a stopped job's remaining bursts stay out until the
       next job starts.
     - ``test-top-watchdog``, ``test-top-ecc_doppler``,
       ``test-top-ecc_table_cal``, and the assertions ``a_rd_half`` and
       ``a_wr_half`` of the Doppler checker
   * - 26
     - The ingress counted ``n_tx`` x *L* chirps in DDM, so every DDM frame
       was aborted at capture.
     - serious
     - The ingress takes the chirp count of the decoded profile.
     - ``test-e2e-mimo_ddm4_k8``, ``test-e2e-mimo_ddm12_k16``
   * - 27
     - A frame aborted in the middle of a range line left CFAR candidates
       behind, which the next frame reported in its range line 0.
     - serious
     - The threshold stages are cleared at frame start.
     - ``test-dfft`` (a frame after a frame aborted in mid-line)
   * - 28
     - Several RAMs of one unit reporting in one cycle were counted as one
       ECC event, and injection reached only the first instance of a RAM.
     - serious
     - Each unit merges its reports into counts, and every RAM instance has
       its own identifier for injection.
     - ``test-prim-merge``, ``test-seq`` (error log), ``test-top-ecc_multi``, ``test-top-ecc_same_cycle``, ``test-top-safety_band``, ``test-top-safety_vec`` and ``test-top-safety_acc`` (an instance other than the first in CI, several instances of one RAM, each armed on its own, in ``make top-long``)
   * - 29
     - Table repair named the wrong word for slots 1 to 3 of the Doppler
       window and the I/Q table and for every calibration gain, so a
       double-bit error was never repaired or a good word was rewritten.
     - serious
     - Table RAM reports carry the slot and table address.
     - ``test-dfft`` (Doppler window of slot 3), ``test-top-ecc_table_iq``,
       ``test-top-ecc_table_windows`` and ``test-top-ecc_table_cal`` (slot
       0), ``test-top-spec_table_iq_slots`` and
       ``test-top-spec_table_cal_slots`` (slots 1 and 2 in CI and 1 to 3 in
       ``make top-long``, the slot and index in ECC_LAST and the frame after
       the victim exact)
   * - 30
     - With four in-flight table entries a burst of a fifth frame could wait
       without bound.
     - minor
     - Eight entries, with an assertion that a new frame finds one.
     - ``test-axi`` (four held frames and a fifth), and the assertion
       ``a_entry_free`` of the AXI checker
   * - 31
     - An AXI, ECC or steering abort of a frame already closed by the ring
       writer, with bursts still in flight, marked its half aborted.
     - serious
     - Such an abort is logged and otherwise ignored.
     - ``test-seq`` (abort sources in every frame state)
   * - 32
     - An uncorrectable read in a range FFT delay line was reported without
       the frame of the chirp it corrupted, so no frame was aborted and the
       corrupt frame was published as good.
     - serious
     - Each sample carries a poison bit through the stages and the reorder
       buffer, and the unit reports the error with the frame of the chirp
       when that chirp leaves.
     - ``test-rfft`` (injection across frame boundaries),
       ``test-top-ecc_data_rfft``, ``test-top-ecc_front``,
       ``test-top-ecc_front_delay``, ``make ecc-rfft-1024`` (every victim
       aborted on its first try)
   * - 33
     - The range FFT delay lines moved within a chirp only on new input. A
       frame stopping in mid-chirp held the previous frame, and at decimation
       4 the last chirps of a frame left at the next frame's sample rate, so
       frames at the frame-timing rule finished late.
     - serious
     - The delay lines are queues with their own push and pop. A finished
       entry leaves on any cycle and a first half waits only for its pair.
     - ``test-rfft`` (drain with the next chirp open), ``test-top-gap_midchirp``, ``test-top-timing_rule``
   * - 34
     - An ``AT_FRAME`` commit whose frame started in the cycle its loading
       ended was armed for a frame already started, and the slot stayed
       armed for good, blocking every later commit.
     - serious
     - That frame counts as passed and the commit is rejected with
       ``COMMIT_FRAME``.
     - ``test-seq`` (frame start two cycles either side of the end of loading)
   * - 35
     - The sequencer kept one waiting error per source and one waiting table
       repair, so events close together could be lost.
     - minor
     - Queues of eight entries sized from the worst case, with overflow
       assertions. A frame start waits while more than one report is queued.
     - ``test-seq`` (35 words in 3 cycles, rejection and drop in one cycle)
   * - 36
     - The frame-timing rule took the Doppler write-back during capture at
       0.508 beats per cycle, but the write IDs it shares with the capture
       tiles give about 0.37, so ``make latency`` exceeded the rule's bound.
     - minor
     - The write-back term follows the IDs left by capture at the frame's
       decimation.
     - ``make latency``, ``test-top-timing_rule``
   * - 37
     - ``s_axis_tready`` could be high while a reset was asserted, before the
       first clock edge, when a flop behind a reset synchronizer powered up
       low and saw no reset edge.
     - minor
     - ``s_axis_tready`` is gated by the ingress reset.
     - ``test-top-ready_powerup``, ``make switching`` (ready in reset)
   * - 38
     - A frame aborted by a capture overrun was reported to ``prs_seq`` only
       with its end of capture, after the next frame had started, so the
       next frame found no free half and was dropped.
     - serious
     - ``prs_cube_wr`` requests the abort at the first overflow, like every
       other abort source, so the half is marked before the next frame start
       even while the write port holds one of the frame's bursts. It reports
       the capture done as soon as none of the frame's bursts is offered.
     - ``test-seq`` (overrun with the write port stalled), ``test-top-abort_overrun``, ``test-top-overrun``
   * - 39
     - The same delay-line word failing in two neighbouring range FFT
       pipelines at once took its valid, start and size bits from a word that
       had also failed, so the chirps could leave out of shape and the frames
       behind the corrupted one could be wrong.
     - serious
     - The delay lines no longer store these bits. Each stage derives them
       from a short queue of the chirp segments in its line, so a word may
       fail in any number of pipelines.
     - ``test-rfft`` (double-bit errors in two, three and four pipelines),
       and the assertion ``pair_in_chirp`` of the delay-line checker
   * - 40
     - ``prs_rfft`` reports one frame per cycle. A range window or
       reorder-buffer error in the cycle of a poisoned chirp's report hid
       one of the two, so one frame was not aborted, or a window word was not
       repaired.
     - serious
     - The window, reorder-buffer and poisoned-chirp reports each have a
       one-entry hold and are presented in a cycle of their own. A checker
       asserts that every report taken is passed on or waits.
     - ``test-rfft`` (reports meeting in one cycle, report raised again while
       held), and the assertion ``no_report_lost`` of the ECC hold checker
   * - 41
     - The Doppler window RAM was merged after the 16 corner-turn RAMs, so a
       window word failing in the cycle of a corner-turn error was reported
       as the corner-turn error and repaired only when it failed again.
     - minor
     - The window is merged first and held while another read of the unit
       fails, as in ``prs_rfft``.
     - ``test-dfft`` (``same_cycle_held_*``: window and corner-turn reads
       failing in one cycle in every mix of corrected and uncorrectable,
       with the hold empty or holding a report, forced at the RAM wrappers),
       and ``test-top-safety_dwin_ct`` for both errors in one frame
   * - 42
     - A frame aborted after its end marker left ``prs_cfar``, whose half was
       released or taken over before ``prs_angle`` saw its start marker, was
       closed with reason 0.
     - minor
     - ``prs_angle`` keeps the frame and reason of the last aborted owner of
       each half and uses it for such a frame.
     - ``test-angle`` (half released before the start marker)
   * - 43
     - The frame watchdog, or any abort, that reached ``prs_seq`` in the few
       cycles before ``prs_post`` closed the frame marked the half aborted,
       but ``prs_post`` had stopped looking and published the record as
       good. An abort in the cycle of the close was logged only.
     - serious
     - A good record is published only after ``prs_seq`` grants the close.
       The grant and the abort requests are decided in one cycle of the
       frame logic, and a refused close rewrites the record as aborted.
     - ``test-top-abort_at_close`` (watchdog 3 cycles after the record
       answer; offsets 2 to 5 with ``--opt first_offset=102 --opt
       offsets=4``)
   * - 44
     - An error response to a write of a frame that arrived after the close
       was logged, and the record stayed good.
     - serious
     - The close is granted only when no request of the frame is offered
       and no burst of it has been in flight for two cycles, so an error
       response reaches the record. Every unit passes a frame on only after
       its last burst of the frame has its response.
     - ``test-top-late_axi_error`` shows the outcome. It also passes without
       the grant, because the frame's detections wait for its Doppler
       write-back responses, so the fault has not been shown at the ports.
       The close checker of every top-level case fails a grant with a burst
       of the frame offered or in flight and a request offered after the
       grant, and ``test-seq`` holds the grant with each port offering.
       ``test-top-late_close_ring`` answers a detection-record write with
       SLVERR after the frame record response, so the burst holds only the
       grant, and the frame is recorded aborted.
   * - 45
     - A RING_SIZE, RING_LO or RING_HI write that left the base and size
       unchanged reset the tail but not the head of ``prs_post``, so the
       unread count and ``irq_ring`` counted old records again.
     - serious
     - Every accepted write of these registers restarts the ring in
       ``prs_post``, whatever the value.
     - ``test-top-ring_same_settings``
   * - 46
     - A frame aborted after its end marker left ``prs_cfar``, whose half was
       then taken and aborted again for a later owner before ``prs_angle``
       saw its start marker, was closed with reason 0.
     - minor
     - ``prs_angle`` records the frame and reason of every aborted owner
       whose start marker is still to come, one record per frame number
       modulo 64, and clears it when that start marker is taken.
     - ``test-angle`` (62 aborted owners of one half waiting at once, and an
       owner aborted after the next start marker was taken), and
       ``test-top-abort_reason_late`` (victim aborted by its own frame
       watchdog behind a busy frame whose ring writes are held, its half
       then taken by a frame cut in chirp 8). The ports do not show which
       lookup of ``prs_angle`` gave the reason.
   * - 47
     - A Doppler delay-line (``DFFT_DLY``) error report named address 0
       instead of the word address of the failing read.
     - minor
     - Each delay line passes its RAM's read address to the report.
     - ``test-dfft`` (the same-cycle cases that name a delay line)
   * - 48
     - An aborted frame's half could be released, or handed to its new
       owner, two cycles after the abort showed, inside the four cycles in
       which ``prs_dfft`` and ``prs_angle`` may still offer a burst of the
       lost frame, and the release looked only at bursts that ``prs_axi``
       had accepted.
     - serious
     - The release and the end of the hold also wait until no request of
       the frame is offered and the abort has shown for five cycles.
     - ``test-seq`` (release against the margin and the held offers), the
       ``prs_seq_frames`` proof, and the close checker of every top-level
       case (no cube request of a frame after its half is released)
   * - 49
     - A host write of RING_TAIL with an index at or above RING_SIZE, or a
       tail past the head, was stored as written. The free space and the
       unread count then came from that tail, so records were dropped while
       the ring had room, or unread records were overwritten.
     - serious
     - Such a write gets ``PSLVERR`` and the tail keeps its value. The check
       is made in the setup phase against the head of that cycle and
       registered, so the compare of the written data stays out of the
       address to ``PSLVERR`` path.
     - ``test-top-ring_tail_check``
   * - 50
     - An uncorrectable read of the detection FIFO (``CFAR_DET``) was
       reported with the frame that ``prs_cfar`` was processing, not the
       frame of the entry read. A detection of frame N read while frame N+1
       was processed aborted N+1, and a read while ``prs_cfar`` was idle
       aborted no frame, so frame N could be recorded good with a failed
       detection.
     - serious
     - A queue of eight frame segments beside the FIFO, each a frame tag and
       the position of its first entry, names the frame of every read. The
       tag bits of the failing word are never used. A start marker waits
       while the queue is full.
     - ``test-cfar-fifo_frame`` (reads during a later frame, while idle,
       among queued frames and past the pointer wrap, and a full queue), and
       the frame checker of ``prs_cfar`` in every simulation with it
   * - 51
     - An uncorrectable word of the detection FIFO was passed to
       ``prs_angle`` as read, and its kind, tag and half bits can be
       corrupt. A failing start marker read as a detection lost the frame
       in ``prs_angle``, whose detections and end marker then arrived
       outside a frame. A failing detection read as a start marker added a
       frame, read as an end marker ended its frame early, and a failing end
       marker read as a detection left its frame open into the next one. A
       failing tag named another frame and slot.
     - serious
     - The frame queue also keeps the half of each frame and the position
       of its end marker, so the kind, tag and half of every read come from
       the queue. A failing marker leaves with those fields rebuilt, and a
       failing detection is dropped.
     - ``test-cfar-fifo_fail`` (two bits inverted among the kind, tag and
       half of each entry kind, ten cases), ``prs_cfar_fifo_place/prove``,
       and the entry checker of ``prs_cfar`` in every simulation with it
   * - 52
     - A beat read uncorrectable from a write buffer of ``prs_axi`` left the
       port as read, because each buffer word held the data and the strobes
       of a beat. An injection into ``AXI_WBUF`` left bytes 0 and 1 of a
       range-cube tile unwritten. On the ring port, a frame record written
       again as aborted after an SLVERR went out without its type and status
       bytes, and the frame was published with status good. A real double
       error can equally flip the status bits of the record.
     - serious
     - The strobes travel with the burst request and the buffers hold data
       only. A burst with an uncorrectable beat returns a poisoned response.
       ``prs_post`` aborts its frame with ``ECC_DATA`` on a poisoned ring
       write and writes a frame record again from new buffer words until a
       write of it is read correctly from both its buffers, so no corrupt
       record is published.
     - ``test-axi`` (injections into the three buffers and into single-beat
       bursts with partial strobes, strobes checked on every beat and the
       poison bit on every response), ``test-top-ecc_front_buffers`` (a
       double-bit error in a ring write), ``test-top-ecc_wbuf_capture``,
       ``test-top-ecc_wbuf_doppler`` and ``test-top-ecc_wbuf_record`` (the
       reported cases, with the strobe rule checked on every beat of every
       top-level case), ``test-top-ring_poison`` (record writes that fail
       once or twice, with an error, poison or both), and
       the assertions ``a_w_strb_run`` and ``a_w_strb_full`` of the
       ``prs_axi`` checker and ``close_clean`` of the ``prs_post`` checker in
       every simulation with these units
   * - 53
     - The FIFO cleared the reset-status flops of both sides with either
       reset, so an ingress reset reached flops of ``core_clk`` at any
       instant, and ``prs_ingress`` sampled the fall of the read port in
       several flops at one edge. With the fall before the edge at the open
       flag and after it at the reset flag, the reset was lost and the open
       frame was later aborted with ``FRAME_START`` or ``CHIRP_COUNT``, and
       a beat already taken could be presented again. A core reset reached
       the write side in the same way.
     - serious
     - Each reset clears only its own side, and the other side sees it
       through a synchronizer. The write side leads a request and
       acknowledge after either reset, and each side closes its port and
       clears its pointer before the handshake lets it open. The read side
       holds the far write pointer one cycle longer than the write side's
       open flag, so it closes before it can compare a pointer cleared by a
       write reset. ``s_axis_tready`` is gated by the ingress reset input,
       and the core reset closes it through the write side (row 55).
     - ``prs_async_fifo/prove`` (synchronizers that take a change one edge
       late), ``test-ingress-resets``, ``test-prim-fifo``,
       ``test-top-resets``, ``test-top-reset_edges``
   * - 54
     - A failing start or end marker of the detection FIFO left with its
       status and reason as read. With the status bits of a good frame's end
       marker read as dropped, ``prs_angle`` did not override the status and
       ``prs_post`` recorded the frame dropped with reason ``NONE``, so
       FRAMES_ABORTED did not step. A status read as good on a frame aborted
       for another reason lost that first reason to ``ECC_DATA``.
     - serious
     - Each frame segment of the queue also keeps the status and reason
       pushed with its start and end markers, and a failing marker leaves
       with them. Counts and statistics stay as read, because the frame is
       recorded aborted or dropped and its record keeps none of them.
     - ``test-cfar-fifo_fail`` (status and reason bits of end markers of
       five kinds of frame and of start markers of three, 23 cases),
       ``prs_cfar_fifo_place/prove``, and the assertion ``a_out_outcome``
       of the ``prs_cfar`` checker in every simulation with it
   * - 55
     - ``s_axis_tready`` was closed by the core reset input directly, while
       the write side of the ingress FIFO learned of a core reset only
       through its peer synchronizer. A core reset of one to four core
       cycles was over before the write side closed, so the port opened at
       the core release, took a beat and closed again for about nine ingress
       cycles, and that beat was cleared with the write pointer.
     - serious
     - The core reset enters the ingress domain through the reset
       synchronizer of the write side, so that side is cleared at the
       assertion and runs the handshake after the release as after its own
       reset. The direct term of the core reset on ``s_axis_tready`` and its
       timing exception are removed.
     - ``test-top-core_reset_short`` (eight core resets of one to four core
       cycles at random phases), ``test-ingress-resets`` (80 short core
       resets between clock edges and a watch on ``s_axis_tready`` over the
       whole run)
