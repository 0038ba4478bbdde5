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
     - ``test-e2e-ring_sizes`` and ``test-e2e-ring_lastbins``; the watermark frame is asserted in the angle checker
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
     - Only the failing word is rewritten from the shadow image, within 64
       cycles. This is the one write allowed into a region in use.
     - ``test-seq`` (repair within 64 cycles); top-level injection into each table RAM is not yet covered
   * - 4
     - With the ring too full for a frame record the ring writer waited, and
       halves stayed owned, so the whole path hung until the host acted.
     - serious
     - The ring writer never waits. A frame whose record does not fit is
       closed and counted in the next record. Ring sizes below 64 records get
       PSLVERR.
     - ``test-e2e-ring_full``, ``test-angle``
   * - 5
     - The last chirp of a frame stayed in the range FFT delay lines until new
       input pushed it out, so a last frame never completed.
     - serious
     - Every unit drains a frame on its end marker without new input.
     - ``test-top-drain``, ``test-rfft``, ``test-e2e-ring_single``
   * - 6
     - An aborted frame's half was released twice, the second time while a
       later frame owned it, so a later capture overwrote a live cube.
     - serious
     - Each half records its owning frame, and a release naming another frame
       is ignored.
     - ``test-seq`` (release naming another frame), ``test-top-framing``
   * - 7
     - A half was freed when the record was published, before the last
       write-back responses of the frame had arrived.
     - minor
     - A half is released only when no burst of its frame is in flight.
     - half-release assertion in the sequencer checker, active in every top-level test
   * - 8
     - Switching from a large profile to a small one with frames back to back
       dropped every frame after the next one for lack of a half.
     - serious
     - The specification states the frame-timing rule and each profile's
       processing time. Drops carry their reason, and tests that claim no drop
       keep the rule.
     - ``test-seq`` (drops with their reason); a top-level run that breaks the rule is not yet covered
   * - 9
     - 1,024 range bins with 12-transmitter TDM zero-padded from 17 loops to
       32 needs more Doppler cycles than one frame lasts.
     - serious
     - Same rule as 8. The full-rate capture case uses 1,024 bins with
       8-transmitter TDM and 32 loops.
     - ``test-top-fullrate`` with 2 transmitters and 17 loops; the 8-transmitter, 32-loop profile runs only with options and is not in CI
   * - 10
     - A reset of one clock domain cleared only that side's FIFO pointer, so
       an old frame-start beat could be replayed.
     - serious
     - Either reset clears both pointers, and each side waits to see the
       other's reset released. TREADY stays low until then.
     - ``test-top-resets``, ``test-prim``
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
     - ``test-top-fullrate`` (peak fill), ``test-axi`` (limits), ``test-top-capture_512`` with memory stalls
   * - 13
     - The frame-latency budget left out the partial first batch and the
       refill gaps between range groups.
     - minor
     - Budget corrected.
     - ``make latency`` (824,091 cycles, detections spread over range)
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
     - synthesis timing, not yet run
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
     - ``test-axi`` (limit of six measured), ``make latency`` with capture idle; a latency run with the next frame captured is not yet covered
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
     - ``test-top-commit``, ``test-top-sizes``
   * - 22
     - In DDM a Doppler arm longer than the folded line reached round to the
       cell under test, and no target could pass a high threshold.
     - serious
     - The commit check requires the whole Doppler window to fit its line.
       DDM is rejected in this release, and the same check applies to TDM.
     - ``test-top-commit``, ``test-seq``
