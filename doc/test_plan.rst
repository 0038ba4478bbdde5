Test plan
=========

Purlin-RSP is verified in simulation with Verilator. The hardest units have
testbenches of their own, and every other test drives ``prs_top`` through its
ports with the C++ harness: a scene generator feeds the AXI4-Stream
ingress, an AXI4 memory model with random latency, backpressure and
reordering serves the master port, and an APB host programs the registers.
Expected values come from the transaction-level reference model. Assertions
live in bound checker modules and are on in every run.

The shadow RAMs start from random values and keep their contents through
reset, so the first image that the harness writes into a slot is written in
full. The APB host keeps a copy of every shadow word written since power-up,
and a later image write to the same slot writes word 0 and the words that
differ. Word 0 is written every time, so that each image write still finds
the slot taking writes. The copy is no longer used after the first
``ECC_INJECT`` write that arms an injection, because an armed injection
changes a later write without the host seeing it, and from then on every
image is written in full.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Targets
     - Testbench
     - Scope
   * - ``test-prim``
     - ``prim_*_tb``
     - SECDED codecs, RAM wrappers, asynchronous FIFO, ECC report merge
   * - ``test-ingress-resets``
     - ``ingress_tb``
     - ``prs_ingress`` under ingress and core resets at random instants,
       with synchronizers that take a change one cycle late at random, and
       short core resets between clock edges
   * - ``test-dfe``
     - ``prs_dfe_tb``
     - ``prs_ingress`` and ``prs_dfe``: framing checks, decimation,
       blanking, DC notch, I/Q correction
   * - ``test-rfft``
     - ``prs_rfft_tb``
     - ``prs_rfft`` at every size, block floating point, drain, delay-line
       errors in one to four pipelines, range window errors, ECC report
       hold
   * - ``test-rfft-reduced``
     - ``prs_rfft_tb``
     - ``prs_rfft`` built with ``MAX_RANGE_LOG2`` = 7, the reduced size
       for its layout: the cases of ``test-rfft`` with every profile at 128
       points and one input vector every other cycle. Delay-line cases of
       larger profiles are left out, and a case on an absent line moves to
       the first line of its pipeline
   * - ``test-dfft``, ``test-dfft-abort_next``
     - ``prs_dfft_tb``
     - ``prs_dfft`` and ``prs_cfar``: corner turn, Doppler FFT, write-back,
       CFAR modes, DDM fold and band search, FIFO policies
   * - ``test-dfft-reduced``
     - ``prs_dfft_tb``
     - ``prs_dfft`` built with ``MAX_DOP_LOG2`` = 5: 35 cases of 32-point
       profiles, frames back to back, aborts, ECC on the remaining
       delay-line, corner-turn, transpose, write-buffer and window RAMs
   * - ``test-cfar-fifo_frame``, ``test-cfar-fifo_frame_reduced``
     - ``cfar_fifo_frame_tb``
     - ``prs_cfar`` detection FIFO: the frame named by an uncorrectable
       read of an entry of frame *N* while frame *N* + 1 runs, while idle,
       among six queued frames and past the pointer wrap; the second at
       ``MAX_DOP_LOG2`` = 5, outside ``make test``
   * - ``test-cfar-fifo_fail``
     - ``cfar_fifo_fail_tb``
     - ``prs_cfar`` detection FIFO: a start marker, a detection and an end
       marker that fail with two of their kind, tag and half bits inverted in
       the RAM, three cases of each and a detection of a truncated frame,
       between a dropped frame and a good one with three targets each.
       Then 23 markers that fail with two status and reason bits inverted:
       end markers of frames that are good, truncated by ``max_dets``,
       aborted by a broadcast in mid-frame, or that arrive aborted or
       dropped, so that each status pushed is read as each of the other
       three, and start markers of frames that arrive good, aborted or
       dropped. A monitor takes the records as the input of ``prs_angle``
       does, and every frame must be seen once with its own tag and half,
       one detection fewer for a failing detection, every marker with the
       status and reason it was pushed with, and every end marker read
       correctly with the detection count of its frame. The report must
       name the failing frame
   * - ``test-cfar-modes_reduced``
     - ``cfar_modes_tb``
     - ``prs_cfar`` built at its reduced sizes (``MAX_RANGE_LOG2`` = 7,
       ``MAX_DOP_LOG2`` = 5): one 128 x 32 frame each of CA, GO and SO,
       five TDM OS frames (all eight Doppler training cells a side, rank 1
       and the highest rank of each field, the range arm alone, two
       transmitters) and two DDM OS frames on folded lines of 16 and 8
       cells, every detection and end marker against the reference model,
       with the output ready three cycles in four
   * - ``test-angle``
     - ``prs_angle_tb``
     - ``prs_angle`` and ``prs_post``: gather, TDM compensation,
       beamformer, CORDIC, ring writer, aborted frames whose half passes
       to later owners before their start markers arrive (62 aborted
       owners of one half at once, then a good owner, and an owner aborted
       after the next frame's start marker was taken)
   * - ``test-angle-reduced``
     - ``prs_angle_tb``
     - ``prs_angle`` built with ``MAC_LANES`` = 2 and ``MAX_BEAMS`` = 16,
       every frame of ``test-angle`` with its beam grid halved to fit,
       every beam count from 1 to 16 (as a row, a column or two rows, on
       TDM profiles of 1 to 12 transmitters and DDM profiles of 1 to 3, at
       least two full batches a frame), and the ECC cases, among them an arm
       on an absent lane that must never be taken
   * - ``test-axi``
     - ``prs_axi_tb``
     - ``prs_axi``: arbitration, IDs, in-flight table, QoS, errors, and
       write-buffer ECC. Every beat that reaches the memory model is checked
       against the strobes of its request, and every write response against
       its poison bit. Single-beat bursts carry partial strobes. Phases
       ``ecc-double``, ``ecc-double-dfft`` and ``ecc-double-ring`` inject a
       double-bit error into buffers 0, 1 and 2, and ``ecc-double-part``
       into a single-beat burst with partial strobes. The failing beat must
       leave with its request's strobes and no data bit changed other than
       bits 0 and 1 of word 0, exactly its burst's response must be
       poisoned, and no AXI error may be reported
   * - ``test-seq``
     - ``seq_tb``
     - ``prs_seq`` and ``prs_safe_regs``: commit protocol, checks, frame
       timing, close grant, error log
   * - ``test-seq-reduced``
     - ``seq_tb``
     - the profile check of ``prs_seq`` built at the reduced sizes: each
       limit accepted at its built maximum and refused one step above
   * - ``test-top-reduced``
     - ``prs_top``
     - the whole block at the reduced sizes, outside ``make test``: a
       128-point, 32-point frame, a commit to a 16-beam slot, a frame cut
       mid-chirp and the next frame, against the model
   * - ``test-top-gate``
     - ``prs_top``
     - the whole block with ``prs_seq``, ``prs_post``, ``prs_axi``,
       ``prs_safe_regs``, ``prs_ingress`` and ``prs_cube_wr`` as gate
       models of their synthesized netlists (``make gate-models``), outside
       ``make test``: the cases ``apb``, ``capture_128``, ``drain``,
       ``meet_commit_abort``, ``abort_capture`` and ``meet_regs``, with
       every check of the RTL build except the binds that reach inside a
       gate model
   * - ``test-seq-gate``, ``test-axi-gate``, ``test-dfe-gate``,
       ``test-angle-gate``
     - ``seq_tb``, ``prs_axi_tb``, ``prs_dfe_tb``, ``prs_angle_tb``
     - ``test-seq``, ``test-axi``, ``test-dfe`` and ``test-angle`` with
       ``prs_seq`` and ``prs_safe_regs``, ``prs_axi``, ``prs_ingress`` and
       ``prs_post`` as gate models, outside ``make test``
   * - ``gate-xreset``
     - ``prs_gate_xreset_tb`` (Icarus)
     - a synthesized or routed netlist from unknown state through each
       reset alone, every control output known, outside ``make test``
   * - ``test-top-*``, ``test-e2e-*``, ``test-switch-short``
     - ``prs_top``
     - the whole block, one case per target
   * - ``test-model*``
     - none
     - the reference model against NumPy, no RTL

Reset crossings
~~~~~~~~~~~~~~~

``test-ingress-resets`` builds two copies of ``prs_ingress`` on the same
inputs, each behind the reset synchronizers of the top level, with a
testbench stand-in for the synchronizer wrapper. A bit that changed in the
second half of the period before an edge is taken at its old or its new
value, so every flag and pointer bit that crosses reaches its first flop in
one of two cycles. Each reset is placed on an edge of the other clock: it
reaches one copy just before that edge and the other just after it. Every
flop that samples what the reset changed (the prefetch, open and reset flags
and read pointers of the core side, the discard flag and write pointers of
the ingress side, and the first stage of each synchronizer) then takes the
value of either copy at random, and both copies go on from the result. A
source streams frames of 48 beats, each beat carrying a serial number, and a
sequencer model grants every frame start. 400 resets follow on seed 5, three
quarters of them ingress resets in a frame that the core side has open, the
others core resets at random instants. The capture stream must present every
beat of a frame once and in order, close each cut frame with
``INGRESS_RESET`` and log the reason once, and close every other frame good.
``s_axis_tready`` must rise within 400 core cycles of each release. A
watchdog stops the run after 4 million core cycles. The bound checkers are
not built into this testbench, because their reference models do not follow
the flops that it sets.

``test-prim-fifo`` runs the FIFO alone with resets of either side or both in
mid-traffic, some shorter than a cycle of the slow clock. After a side has
closed, the first word it reads must be the first of a write session begun
after the close, and later words must follow in order. Each side must close
within three of its own cycles of the other side's reset, and the handshake
must complete within 24 cycles of each clock.

``prs_async_fifo/prove`` proves the same order rules on a two-entry FIFO
with both clocks and both resets free and a synchronizer stand-in that lets
every bit take a change one edge late.

Meetings
~~~~~~~~

The ``meet_*`` top-level cases place two requests that the Purlin-RSP
interface specification lists under Where requests meet in one cycle, and
sweep them over a few cycles either side. Where the ports do not show the
cycle of an event, the case first runs the event alone, takes its cycle from
the outputs and places the sweep from there.

.. list-table::
   :header-rows: 1

   * - Case
     - Meeting
     - Checked
   * - ``meet_regs``
     - ``IRQ_STATUS`` writes of ERROR and PROFILE around the event that
       sets the bit, ECC count writes around an ECC report, and register
       accesses in the cycle in which a count steps
     - the bit stays set when the event is in the cycle after the access
       phase, each report is kept or cleared as the error log rules say,
       and reads return the value before the step
   * - ``meet_commit_abort``
     - a ``COMMIT`` write around the abort of a frame by an error response
     - the commit arms and the next frame runs on it
   * - ``meet_axi_errors``
     - error responses to two capture bursts of one frame on consecutive
       cycles, and a failing commit-check read around a failing capture
       write of a frame
     - each burst is counted and logged, the frame is aborted once and
       the commit is rejected with ``COMMIT_STEER``
   * - ``meet_axi_frame_errors``
     - error responses to a Doppler read and a Doppler write-back of the
       same frame, the write response placed from one cycle before to one
       cycle after the read's last beat
     - each victim frame is recorded aborted with ``AXI_RESP`` and counted
       once in FRAMES_ABORTED, both bursts are counted in AXI_ERRORS and
       logged as ``AXI_RESP`` of the frame, and the good frame behind the
       last victim equals the model's, detection records included
   * - ``meet_no_half``
     - an armed slot and a frame start dropped with ``NO_HALF``
     - the slot takes effect with the dropped frame
   * - ``meet_no_half_at_frame``
     - a slot armed with ``AT_FRAME`` for frame 3 while frames 2 and 3 are
       dropped with ``NO_HALF``
     - frame 2 keeps the running slot, frame 3 is the first on the armed
       slot, and ``COMMIT_STATUS`` shows it active from frame 3
   * - ``meet_enable``
     - ``CTRL.ENABLE`` cleared around a frame-start beat
     - each frame start is numbered and recorded, or discarded whole
   * - ``meet_port_limit``
     - a port limit lowered while the Doppler read port holds more bursts
     - no burst is withdrawn and no read is issued above the new limit
   * - ``meet_ring_tail``
     - a ``RING_TAIL`` write around the reservation of a record in a full
       ring
     - the ring equals the model's with the tail taken before or after the
       reservation
   * - ``meet_abort_order``
     - an error response around the framing error of the same frame
     - the reason of the abort logged first is recorded, ``AXI_RESP`` when
       both are logged in one cycle
   * - ``meet_irq_clears``
     - ``IRQ_STATUS`` written with FRAME and RING around the publication
       that sets them, and ``RING_TAIL`` moved one record around the head's
       move with one record unread and RING_THRESH 1
     - FRAME stays set when it is set in the cycle after the access phase
       or later, RING is never cleared by the write, and ``irq_ring`` is
       low only while the new tail is ahead of the new head, from the fourth
       cycle after the tail register shows the write
   * - ``late_close_doppler``, ``late_close_gather``, ``late_close_ring``
     - an SLVERR response to the last Doppler write-back burst, the last
       gather read or the first ring write (detection records) of a frame,
       placed from before the cycle of the frame record response to after
       ``irq_frame``, as measured on a reference frame of the same scene
     - every frame is recorded aborted with ``AXI_RESP``, AXI_ERRORS and
       FRAMES_ABORTED count each frame once, ERR_LAST_MAJOR names the frame,
       and the sweep crosses the close of the reference frame once
   * - ``ring_poison``
     - frame record writes read uncorrectable from the write buffer of the
       ring port (a double-bit injection into ``AXI_WBUF`` instance 2). A
       first write answered SLVERR and held while the injection is armed,
       so the write again is poisoned, also with that write answered
       SLVERR. Then, in frames without detections, a poisoned first write,
       one also answered SLVERR, and two poisoned writes in a row
     - each frame is recorded aborted, with ``AXI_RESP`` after the SLVERR
       and ``ECC_DATA`` otherwise, from one write more than the failing
       ones. ECC_UNCORR_COUNT steps once per poisoned write, AXI_ERRORS once
       per SLVERR, FRAMES_ABORTED once per frame, and a later frame equals
       the model's
   * - ``close_stray_beat``
     - a beat without frame start after a good frame, its ``CHIRP_COUNT``
       report placed from before the frame record response to after
       ``irq_frame``
     - every frame is recorded good and equal to the model's,
       ERR_LAST_MINOR shows ``CHIRP_COUNT`` of that frame, and the sweep
       crosses the close once
   * - ``close_refused``
     - the frame watchdog firing in each cycle of a window around the close
       request of ``prs_post``, one frame per cycle, placed by pinning the
       response to the frame record write at the watchdog limit plus an
       offset (0, 1, 4 and 6 cycles in CI, -8 to 12 with ``--opt all=1``). The
       watchdog is the processing time *T* of the frame timing rule at the
       profile's ``max_dets``, with no frame captured alongside
     - every frame's last sample is accepted at one beat per ingress
       cycle, its record is written within *T* of that sample and answered
       in its pinned cycle, a frame whose ``WATCHDOG`` error is logged is
       recorded aborted with ``WATCHDOG`` and any other frame good and
       equal to the model's, detection records included, the sweep crosses
       the close once, and the frame after the sweep is exact
   * - ``ring_tail_check``
     - ``RING_TAIL`` writes on a ring of 64 records: with the head still, an
       index of RING_SIZE, RING_SIZE + 1 and 0xFFFFF, a tail one past the
       head, one behind the tail and the wrapped complements of head and
       tail, between legal writes equal to the tail, to the head and in
       between, then, while three frames run, values illegal for any head
       and heads already read
     - every illegal write gets ``PSLVERR`` and leaves RING_TAIL,
       ``irq_ring`` and the error log unchanged, every legal write is
       taken, and RING_HEAD, every ring record and ``irq_ring`` equal the
       model's, with the frame records numbered without a gap
   * - ``ecc_fifo_frame``
     - an uncorrectable read of a frame's entry in the ``prs_cfar``
       detection FIFO (``CFAR_DET``) after the unit has moved on: once
       while it works on the next frame, once while it is idle. The
       victim frame has 40 detections in its first range bins and four
       near bin 100, and its gathers are answered 2,000 cycles late, one
       at a time, so its first batch stays in ``prs_angle`` and the far
       detections wait in the FIFO. The injection is armed after the
       first gather, once 60 % of the cube has been written back, and the
       gathers are answered on time again once half of the next frame's
       cube has been written back, or three CFAR terms after the victim's
       last write-back answer
     - the meeting itself, from the ports: the injection is stored before
       the victim's last write-back answer, so before its end marker
       leaves ``prs_dfft``, and ``err_major`` rises at least 64 cycles
       after half of the next frame's cube was written back and before its
       last answer, or, with no later frame start, at least three CFAR
       terms after the victim's last answer. Then the victim is recorded
       aborted with ``ECC_DATA``, ERR_FIRST_MAJOR and ERR_LAST_MAJOR name
       ``ECC_DATA`` of the victim, ECC_LAST names ``CFAR_DET`` instance 0,
       FRAMES_ABORTED steps once, and the next frame, and the frame after
       the idle victim, equal the model's, detection records included
   * - ``ecc_fifo_marker``, ``ecc_fifo_detection``
     - an uncorrectable read of each kind of detection FIFO entry:
       the start marker and the end marker of a frame with detections and
       of a frame without, the first detection of a frame whose detections
       start at range bin 60, and the last detection of a frame with a
       group below bin 20 and one detection at bin 110. Every hit is armed
       with no frame in flight. A start-marker hit is the first FIFO write
       after the arm. For the other hits a single-bit injection first
       marks the frame's start marker, and the double-bit injection is
       armed after its corrected read, at once or once 60 % (end marker)
       or 70 % (last detection) of the cube has been written back. Each hit
       frame is sent with one good frame straight behind it, the last with
       two
     - the corrected read of a marked start marker counts once in
       ECC_CORR_COUNT, ERR_LAST_MINOR names ``ECC_CORR`` of its frame and
       ECC_LAST gives its slot. The uncorrectable read counts once in
       ECC_UNCORR_COUNT and ERR_MAJOR_COUNT, ERR_FIRST_MAJOR and
       ERR_LAST_MAJOR name ``ECC_DATA`` of the hit frame, and ECC_LAST
       names ``CFAR_DET`` instance 0 and the slot of the planned entry,
       counted one slot per entry in FIFO order from the marked start
       marker or from a fully written earlier frame. The hit frame is
       recorded aborted with ``ECC_DATA``, FRAMES_ABORTED steps once, and
       every later frame equals the model's, detection records included,
       with no record out of order or of an unexpected frame
   * - ``fifo_queue``, ``ecc_fifo_queue``
     - the detection FIFO holds entries of seven frames, so that the next
       start marker must wait. A frame with 44 detections has its gathers
       answered 20,000 cycles late, one at a time, so its end marker stays
       in the FIFO.
       The frame behind it takes the other cube half, and seven frames
       sent back to back after it are dropped with ``NO_HALF``. Their
       start and end markers follow in the FIFO, and the sixth dropped
       frame is the eighth frame with entries. The gathers are answered on
       time again 20,000 cycles after the last beat has entered, once the
       second frame's cube has been answered and three CFAR terms have
       passed. In ``ecc_fifo_queue`` the second frame is sent once every
       entry of the held frame has been written, and its start marker
       takes a double-bit injection, placed by a single-bit mark on the
       held frame's start marker
     - while the gathers are held, STATUS names the next frame number,
       fewer gathers of the held frame have been issued than it has
       detections, and RING_HEAD and FRAMES_DROPPED stay unchanged. Then
       the held frame and the one behind it equal the model's, the seven
       dropped frames are recorded with ``NO_HALF`` in order,
       FRAMES_DROPPED steps by seven, and two later frames equal the
       model's. The waiting start marker itself is not seen at the ports.
       In ``ecc_fifo_queue`` the second frame is instead recorded aborted
       with ``ECC_DATA``, ERR_FIRST_MAJOR and ERR_LAST_MAJOR name it,
       ECC_UNCORR_COUNT is 1 and ECC_LAST names the planned slot. The FIFO
       may read one entry ahead of the entry waiting to leave it, so the
       failing read can fall before the gathers are released. The case
       prints the cycle at which ``err_major`` rises and does not check it
   * - ``ecc_wbuf_capture``, ``ecc_wbuf_doppler``
     - a double-bit injection into the write buffer of the capture port
       (``AXI_WBUF`` instance 0) or the Doppler write-back port (instance
       1), written to ECC_INJECT at the address handshake of the victim's
       first range-cube tile or first range-Doppler write-back. The frame
       behind the victim is sent with it, so its capture overlaps the
       victim's Doppler work
     - the injection is taken, and every W beat leaves with the strobes
       that the write-strobe check allows. The victim is recorded aborted
       with ``ECC_DATA``, ECC_UNCORR_COUNT is at least 1 and equal to
       ERR_MAJOR_COUNT, ERR_FIRST_MAJOR and ERR_LAST_MAJOR name
       ``ECC_DATA`` of the victim, ECC_LAST names the instance as
       uncorrectable, FRAMES_ABORTED steps once, AXI_ERRORS is unchanged,
       and the frame behind equals the model's, detection records included
   * - ``ecc_wbuf_record``
     - an SLVERR response to the first write of a frame record, held by the
       memory model while ECC_INJECT arms a double-bit injection into the
       ring port's write buffer (``AXI_WBUF`` instance 2), and then
       released. The victim has detections in the model, and its
       detection records are written ahead of the frame record, so the
       injected word is the rewrite of the record as aborted
     - the ring record at the reserved index, read from memory once
       RING_HEAD moves, equals the model's aborted record (status aborted,
       reason ``AXI_RESP``, no detections), RING_HEAD lies just past it,
       every W beat leaves with the allowed strobes, ECC_UNCORR_COUNT is 1,
       ECC_LAST names instance 2 as uncorrectable, AXI_ERRORS steps once,
       ERR_MAJOR_COUNT is 2 with ERR_FIRST_MAJOR ``AXI_RESP`` and
       ERR_LAST_MAJOR ``ECC_DATA`` of the victim, no minor error is logged,
       FRAMES_ABORTED steps once, and the next frame equals the model's.
       The injection reaches bits 0 and 1 of the stored word only, so the
       case cannot show a record whose other bits were corrupted

ECC_INJECT arms one instance at a time, so reads of several RAMs of one unit
cannot be made to fail in one cycle from the ports. ``test-dfft`` builds
this in ``prs_dfft`` by forcing the report flags of the RAM wrappers in a
cycle in which the Doppler window, a corner-turn bank and, where asked,
delay line 6 are all read. The data read stays good, so these cases check
the reports, counts and aborts and not the handling of a failing word.

.. list-table::
   :header-rows: 1

   * - Case
     - Meeting
     - Checked
   * - ``same_cycle_held_*``
     - window and corner-turn reads failing together in every mix of
       corrected and uncorrectable, with the window hold empty, holding a
       corrected report and holding an uncorrectable one, and five mixes
       with a failing delay-line read in the same cycle. CI runs eight of
       the 17 mixes (see CI and long versions)
     - every report against the error log rules (counts, named RAM,
       instance and address, three cycles after the forced read), every
       failing read counted once, the frame aborted with the reason of the
       named RAM when a read is uncorrectable and exact otherwise, and the
       frame behind it exact

At the top level, ``test-top-ecc_same_cycle`` arms single-bit injections
into the vector RAMs of several MAC lanes of ``prs_angle`` while a batch
gathers, one gather read at a time, so that lanes read together fail
together. The ports do not show which reads share a cycle. With lane 0
armed alone, ECC_LAST must name
``ANGLE_VEC`` instance 0, corrected. With 32 lanes armed, every lane must
take its injection and the corrected count must be 32 times the count of
one lane. In
both runs ERR_FIRST_MINOR and ERR_LAST_MINOR must show ``ECC_CORR`` with
the frame's number. With several lanes, ECC_LAST need only name one of the
lanes taken. The naming rule picks the lowest lane failing in the cycle of
the last report, but which lanes fail together depends on the word that
each lane took and on the order of the beamformer's reads, and the
specification gives neither.

The lane cases (``ecc_angle``, ``ecc_angle_acc``, ``ecc_same_cycle``,
``safety_vec``, ``safety_acc`` and the ``vec`` and ``acc`` groups of
``make ecc-sweep``) run frames of 64 targets on exact bins with
``max_dets`` = 128. Each first requires the model to keep at least 64
detections of every scene and to drop none. The specification leaves the
size of a batch free, and the first batch of a frame takes at most 32
detections, so the batch that follows it can still fill all 32 lanes. An
armed lane that no later write reaches keeps bit 31 of ECC_INJECT set, and
every case requires that bit to clear, so an unwritten lane fails the case.

Ingress reset placement
~~~~~~~~~~~~~~~~~~~~~~~

``ing_reset_phase`` asserts ``ing_rst_n`` at chosen beats of the stream and
at any phase of both clocks. The harness can stop between clock edges at any
picosecond, so each assertion falls at a random instant around the chosen
beat, on the ``ing_clk`` edge that would take it, or on or 1 ps after a
``core_clk`` edge. The release follows one core cycle to eight ingress
cycles later, again at a random phase. Meanwhile the source offers up to 700
further beats of the cut frame (200 in CI) and then the next frame, so a beat
waits at the port from the first ingress cycle after the release. The frame
before the cut frame is a good one and is still processed, except at the
last chirp-end beat and at the first reset in CI, which has none. At the
last chirp-end beat it has been recorded first, because a cut frame that
completes good holds a cube half and the next frame needs the other.

Short core resets
~~~~~~~~~~~~~~~~~

``core_reset_short`` runs frames of the smallest profile with a beat offered
in every ingress cycle and asserts ``core_rst_n`` eight times, at a random
beat and a random phase of both clocks, for one to four ``core_clk`` edges.
At every ``ing_clk`` edge it checks that ``s_axis_tready`` is low while the
reset is asserted and at the first edge after the assertion, that it is high
within 25 edges of the release, that it never falls after it has risen and
that no beat is taken before the rise. After each reset the registers are
read back at their reset values and the host configures the block again.
The frame after the last reset is compared with the model. The unit
testbench of ``test-ingress-resets`` adds 80 such resets, of 1 ps to four
core periods with both edges away from every clock edge, and watches
``s_axis_tready`` over the whole run against the raw reset inputs.

.. list-table::
   :header-rows: 1

   * - Point
     - Placement
     - Outcomes allowed
   * - first chirp
     - a beat from 32 to 255 of the frame
     - the frame is aborted
   * - middle of a chirp
     - a beat of chirp 1 to 14 other than its first and last (chirp 1 in
       CI)
     - the frame is aborted
   * - chirp-end beat
     - the last beat of chirp 0 to 14 (0 or 1 in CI)
     - the frame is aborted
   * - last chirp-end beat
     - from the ingress cycle that offers the last beat of the frame to
       three cycles after it
     - the frame is aborted, or is recorded good if its last beat was
       accepted
   * - frame-start beat
     - from the ingress cycle that offers the frame-start beat, right
       behind the previous frame where the cube halves allow it, to three
       cycles after it
     - the new frame is aborted if its frame-start beat was accepted, or it
       never opens
   * - gap between frames
     - 0 to 39 ingress cycles after the last beat of a frame
     - nothing is aborted

No beat written before a reset is read after it, so a frame whose last beat
was accepted shortly before the assertion can lose that beat in the FIFO. At
a frame-start beat or in a gap, the frame before may therefore also be
aborted when its last beat was accepted within 64 core cycles of the
assertion, and a frame-start beat behind it then never opens its frame. The
64 cycles are the case's own margin, far above the time a beat takes to
cross at full rate. The case learns the outcome from ERR_MINOR_COUNT and
ERR_LAST_MINOR, requires it to be one of those allowed, and then checks the
following:

* no beat is accepted and ``s_axis_tready`` is low in every core cycle
  while the reset is asserted, the beat offered in the first ingress cycle
  after the release is refused, beats are accepted again within 2,000 core
  cycles, an ID read started in the first core cycle after the release
  completes without ``PSLVERR``, and CTRL and IRQ_ENABLE keep their values
* a reset closes at most one frame, and its record has status aborted and
  reason ``INGRESS_RESET``. A cut frame writes no more range-cube tiles than
  its chirps accepted before the reset fill, so the beats after the release
  are discarded up to the next frame start
* every other frame, the frame after each reset among them, is recorded
  good and equals the model's, detection records included, and no record of
  any other frame appears
* at the end FRAMES_DONE, FRAMES_ABORTED, FRAMES_DROPPED (0), FRAME_COUNT,
  ERR_MINOR_COUNT (one per aborted frame) and ERR_MAJOR_COUNT (0) agree with
  the outcomes, so no frame was opened twice or aborted by another reason

The simulation has no delays. Every flop that samples a signal at a clock
edge sees the same value, and no synchronizer flop goes metastable. A reset
edge that reaches some core-side flops before a ``core_clk`` edge and
others after it is never modeled, so the case cannot show a fault that needs
that spread, such as a read side that takes the assertion of the ingress
reset both as an asynchronous clear and as data. The case checks the rule
at the ports for assertions at random and edge-aligned phases of both
clocks, and serves as the regression at the ports for such a fault.

Specified timing
~~~~~~~~~~~~~~~~

The ``spec_*`` cases check the frame numbers, cycles and table outcomes that
the Purlin-RSP interface specification gives under Interrupts and error pair,
Commit, Error log and ECC and error injection. Where an event is not visible
at the ports, the case pins it to a port event (a write response placed by
the memory model, or a ``COMMIT`` access phase) and reads one register per
trial at a chosen access phase.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checked
   * - ``spec_log_frames``
     - ``COMMIT`` naming an ARMED or another slot, and a shadow write to the
       ARMED slot, swept over 21 access phases around a frame start;
       rejections after the image check with a frame started during the
       check or pushed 4 to 22 cycles before COMMIT_STATUS shows the
       rejection (10 trials), an error response to the first steering-matrix burst and
       a double-bit shadow word
     - a rejection at the request logs the STATUS next frame of the cycle
       after its request cycle, ``APB_BUSY_SLOT`` the one of its access
       phase (bracketed by reads three cycles before and two after), both
       sides of the frame start are reached, ``COMMIT_CRC`` and
       ``COMMIT_STEER`` log the frame number after the rejection (the
       dropped frame's number wherever STATUS still shows it in the cycle
       COMMIT_STATUS shows the rejection), the
       matrix reads carry *N* + 32,768 and the slot in ``ARUSER``, and
       ``AXI_RESP`` is logged with that number and ``ECC_DATA`` of the
       shadow read with frame 0
   * - ``spec_seq_bound``
     - two or four ``COMMIT`` requests rejected two cycles apart, with and
       without a dropped frame in the burst, and ERR_MINOR_COUNT read at
       one of 15 access phases per trial
     - each rejection is counted from 6 to 12 cycles after its request
       cycle (presented 3 to 9 cycles after it), ``err_minor`` rises in
       that window of the first one, and every rejection is counted
   * - ``spec_irq_head``
     - one dropped frame per trial with its record's write response pinned,
       RING_HEAD, IRQ_STATUS or FRAMES_DROPPED read at one of 12 access
       phases
     - with H the first cycle in which RING_HEAD shows the new head,
       IRQ_STATUS.FRAME and the FRAMES_DROPPED step read from H + 1,
       IRQ_STATUS.RING from H + 3, ``irq_frame`` rises at H + 2 and
       ``irq_ring`` at H + 4, at the same offset in every trial
   * - ``spec_commit_capture``
     - ``COMMIT_CRC`` or ``COMMIT_FRAME`` rewritten in the first and second
       access phases after ``COMMIT`` (bad seal then good, passed
       ``AT_FRAME`` number then none, ``AT_FRAME`` two frames ahead then
       none and a bad seal)
     - the outcome is the model's for the values of the ``COMMIT`` access
       phase, and the slot armed for a frame takes effect at that frame,
       which is exact
   * - ``spec_table_iq_slots``, ``spec_table_cal_slots``
     - single-bit and double-bit injections into the I/Q correction and
       calibration tables, each taken by the table load of slot 1, 2 or 3
     - a single-bit error is counted and logged as ``ECC_CORR`` and the
       frame is exact, a double-bit error aborts exactly the first frame on
       the slot with ``ECC_TABLE`` and its number, the next frame on the
       slot is exact, and ECC_LAST names the instance and a table address
       in that slot

Range FFT delay-line errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test-rfft`` arms a double-bit injection into one delay-line instance, or
into the same line of two, three or all four pipelines at once, which the
unit's injection inputs allow and ECC_INJECT does not. The stage 1 word of an
input vector is written six cycles after the vector, so the arming point
picks the kind of word in stage 1. In later stages the cases name only the
stage and size. Every case runs two frames and compares them with the model:
the vector count, chirp starts and ends and markers must be unchanged,
exactly one chirp may differ, and one uncorrectable report must name that
chirp's frame. The report must name the lowest armed instance and the
address that the instance's RAM port wrote the injected word to. A word of a
chirp cut short carries no frame and counts one read per pipeline. Ahead of
these cases, short aborted frames and whole chirps pass through stage 1
behind the last differences of a 1,024-point frame, so that cut and complete
chirps share the lines, and the output must equal the model's.

.. list-table::
   :header-rows: 1

   * - Word
     - Pipelines
     - Stage and size
   * - first half waiting for its pair
     - 4
     - 1, 1,024 points
   * - last word of a chirp (a difference)
     - 4
     - 1, 1,024 points
   * - pass-through entry
     - 3 and 4
     - 1 at 512 points, 2 at 128 points
   * - chirp start word
     - 3 and 4
     - 1 at 128 and 256 points, 2 at 256 points after a gap
   * - last word of the last chirp of a frame
     - 4
     - 1, 128 points
   * - mid-chirp
     - 4
     - 3 at 512 points, 4 at 128 points
   * - last chirp read while the next frame enters
     - 1, 2 and 3
     - 1, 3 and 5, 128 points
   * - word of a chirp cut short
     - 1 and 4
     - 4, 128 points

The hold cases force reports at the input of the report hold. One raises
reports of the range window, the reorder buffer and the poisoned chirps at
random beside delay-line reports, one raises a report again while it is
held, and one makes two held reports fail again in one cycle, once a
corrected window report with an uncorrectable reorder report and once two
uncorrectable ones. Every read must be counted, and the report of each cycle
must name the read that the Purlin-RSP interface specification gives under
ECC and error injection.

Close checker
~~~~~~~~~~~~~

The checker ``prs_close_chk`` is bound into ``prs_top`` and so runs in every
top-level and end-to-end case. It counts the bursts of every frame from the
request ports of ``prs_axi``, from acceptance to the last read beat or the
write response delivered to the requester. A grant is an answer of
``prs_seq`` without a reason that ``prs_post`` takes while it waits for the
answer of that frame. The checker fails when the close of a frame is
granted while a burst of the frame is accepted and unanswered, or a request
of it is offered in the cycle of the grant decision or of the answer, and
when any request of a frame is offered after its close was granted. A new
frame start with the same frame number clears the close. The commit-check
reads of ``prs_seq`` carry no frame of their own and are left out.

The checker also fails when a request of a frame is offered on a cube port
(Doppler reads and write-back, capture writes and gathers) in or after the
cycle in which ``prs_seq`` decides to release the frame's half or to end
the hold on a half that another frame took over. The release is decided
from the offers of the cycle before, so an offer in the cycle of the
decision would also reach ``prs_axi`` after the half changed. Ring writes
and steering-matrix reads do not touch the cube and are left out, because
the record of an aborted frame is written after its half is released. A
frame start with the same number clears the release.

Each release of a half and each end of a hold is also compared with the
checker's own count of the frame's bursts. The checker fails when a burst
of the frame is in flight, or a request of it was offered on any port in
the cycle before. For this count a burst is in flight from its acceptance
at the request port until its write response or last read beat is taken at
the AXI master port, and the checker follows each ID from its address
handshake to its response, with the frame taken from ``AxUSER``. The count
of the grant check runs to the response that the requester receives, which
comes later. A first version that compared releases with that count failed
``test-top-close_refused`` with one burst in flight at the release of an
aborted frame's half, which is read as that lag, although no trace of it
was taken.

The check of cube requests after a release has not been shown to fail. It
was run on a copy of the RTL whose release ignores the in-flight table, the
offered requests and the abort margin (a deliberate test fault, not part of
the repository). ``test-top-abort_doppler``, ``test-top-abort_beam``,
``test-top-abort_pair``, ``test-top-safety_overrun_stall`` and
``test-top-abort_capture`` passed on that copy, because no request of the
aborted frame was offered at or after the early release. The other three
cases failed on the sequencer assertions, not on the close checker.

.. list-table:: Early release fault, top-level cases that failed
   :header-rows: 1

   * - Target
     - Result
   * - ``test-top-abort_overrun``
     - ``a_release_drained`` and ``a_release_idle`` fail at 65,021,187 ps
   * - ``test-top-meet_no_half``
     - ``a_release_drained``, ``a_release_idle`` and ``a_release_stopped``
       fail at 83,881,963 ps
   * - ``test-top-abort_at_close``
     - ``a_release_stopped`` fails at 115,086,015 ps

``prs_seq`` also answers without a reason an ask of a frame that holds no
half. By the RTL, the asks still on their way when an abort releases the
frame's half get that answer one cycle after ``prs_post`` has left the wait
to rewrite the record, so ``prs_post`` ignores it. A first version of the
checker, which took every answer without a reason as a grant, failed
``test-top-abort_at_close`` seven cycles after the record answer of the
case, with a request of the frame offered. That failure is read as such an
answer, but no trace of it was taken.

The checker was run on two copies of the RTL with deliberate test bugs,
which are applied to the copy only and are not part of the repository. The
first copy has two: ``prs_post`` asking for the close before the response
to its frame record write (the outstanding count left out of the ring
writer's idle), and the grant of ``prs_seq`` ignoring the in-flight table
and the offered requests. A copy with the grant fault alone was not run at
the top level, because every unit already holds its frame until its last
burst is answered, so no burst would be left at the grant. The second copy
releases a half while a request of its frame is offered, because the
offered requests are left out of the release condition of ``prs_seq`` (the
hold on a handed-over half keeps its condition).

.. list-table:: Close checker on the deliberate test bugs
   :header-rows: 1

   * - Bug
     - Target
     - Result
   * - early ask and grant without holds
     - ``test-top-capture_128``
     - fails at core cycle 43,818, close of frame 0 granted with 2 of its
       bursts in flight
   * - early ask and grant without holds
     - ``test-top-late_axi_error``
     - fails at core cycle 80,913, close of frame 1 granted with 2 of its
       bursts in flight
   * - release with a request offered
     - ``test-top-close_refused``
     - ``a_release_no_burst_offered`` fails at core cycle 163,868: half 0
       of frame 2, the frame at offset 4, released with a burst of it
       offered in the cycle before (write port 2), and no other assertion
       fails first
   * - release with a request offered
     - ``test-top-close_refused`` with ``--opt all=1``
     - the same assertion fails at core cycle 556,048 for frame 14, the
       frame at offset 6. This run used a fixed watchdog of 18,000 cycles,
       so the present case reaches that frame at a later cycle
   * - release with a request offered
     - ``test-top-abort_at_close``, ``test-top-late_close_doppler``,
       ``test-top-late_close_gather``, ``test-top-late_close_ring``,
       ``test-top-close_stray_beat``, ``test-top-abort_overrun``,
       ``test-top-meet_no_half``, ``test-top-abort_beam``,
       ``test-top-abort_doppler``, ``test-top-abort_pair``,
       ``test-top-safety_overrun_stall`` and ``test-top-abort_capture``
     - pass, because no request of an aborted frame was offered in the
       cycle before its release

The units stop offering cube bursts of a lost frame within four cycles, and
the release waits until the half state has shown the abort for five
cycles, so with this bug a release of an aborted frame's half can still
meet an offered ring write, such as the rewrite of its frame record as
aborted. ``test-top-close_refused`` with ``--opt all=1`` meets it at offset
6 and at no earlier offset from -8 on, where the run stops. In CI it meets
it at offset 4, in frame 2, so the offset alone does not decide where the
bug shows. The cube-port check does not cover ring writes, so the
comparison with the offers is the only check that fails there.

``test-seq`` asks for the close of a captured frame while a request of the
frame is offered on each request port in turn and while a burst of it is in
flight, and expects no answer. It then offers requests of another frame on
every port and expects the grant two to six cycles after the last hold
ended. On a copy of the RTL whose grant ignores the offered requests (a
deliberate test fault, not part of the repository), every hold check of the
case fails.

A second ``test-seq`` case aborts a captured frame with nothing of it
offered or in flight and expects the half released in the sixth cycle after
the half state first shows the abort. It then holds a Doppler read and a
Doppler write of an aborted frame offered for 23 cycles, expects the half
kept, and expects the release in the third cycle after the last offer. Two
further frames take over an aborted half while a capture write of the old
frame is offered and while nothing is offered, and the hold on the new
owner's writes must end in the third cycle after the last offer and in the
sixth cycle after the abort is first shown. The expected cycles are those
of the release rule under Cube half state in the Purlin-RSP interface
specification. On a copy of the RTL with the release rule that waited for
accepted bursts only (a deliberate test fault, not part of the repository),
the seven checks of the case on release and hold cycles fail and the other
648 checks of ``test-seq`` pass. On the same copy, ``prs_seq_frames/prove``
fails ``a_hold_release_stopped`` at step 7, and ``test-seq`` with the
simulation properties stops on ``a_release_stopped`` in the first release
of the case.

Write strobes
~~~~~~~~~~~~~

The memory model of the harness checks the ``WSTRB`` of every W beat in
every top-level, end-to-end and switching case, as it pairs the beat with
its address. A beat of a burst of two or more beats, and a single-beat burst
outside both cube halves, must enable every byte. A single-beat burst in a
cube half must enable every byte unless it lies in the chirp-exponent table
of a profile committed to the slot of its ``AxUSER``, at a 32-byte step from
the table's start. Such a beat must enable bytes 0 to *k* - 1 and no
others, with *k* from 1 to *n*, where *n* is the smaller of 32 and the
chirps from its first chirp to *N*\ :sub:`c`. A *k* below *n* is allowed
because the table of an aborted frame can end early. The halves, the
half size and the capture word of each slot are taken from the APB writes
that the block accepted, and every capture word committed to a slot since
the start of the run is allowed, so a slot written again keeps its older
profiles. A beat against the rule is printed with its address, ``AxUSER``,
strobes and the allowed values, and fails the case at its end.

Checks at the reduced sizes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkers of ``prs_angle`` take their bounds from the parameters of the
unit they are bound into, so a reduced build is checked against its own
sizes. The batch count must not exceed ``MAC_LANES`` (``batch_bound`` and
``count_bound``), a gather burst must name a lane below both ``MAC_LANES``
and the batch count, a batch must not request more than 24 beats a lane,
and a batch in work must belong to a profile of 1 to ``MAX_BEAMS`` beams.

These bounds were run on a copy of the RTL whose batch closes at
``MAC_LANES`` + 1 detections instead of ``MAC_LANES``, and the OS check of
``test-cfar-modes_reduced`` on a copy whose Doppler order statistic takes
the cells of its lower side one bin nearer the cell under test. Both are
deliberate test bugs, applied to the copy only and not part of the
repository.

.. list-table:: Reduced-size checks on the deliberate test bugs
   :header-rows: 1

   * - Bug
     - Target
     - Result
   * - batch of ``MAC_LANES`` + 1
     - ``test-angle-reduced``
     - ``batch_bound`` and ``count_bound`` fail in frame 1, the first frame
       with more than two detections, before any model check fails
   * - batch of ``MAC_LANES`` + 1
     - ``test-angle-reduced`` with the earlier checkers, which bound a
       batch by 32
     - no assertion fails, and 1,710 model checks fail, the first at cycle
       2,841 (beam cell order in frame 1)
   * - Doppler order statistic one bin near
     - ``test-cfar-modes_reduced``
     - 1,180 of 4,671 checks fail, in the six OS frames with a Doppler arm
       (TDM and DDM). The CA, GO and SO frames and the OS frame on the
       range arm alone pass
   * - Doppler order statistic one bin near
     - ``test-cfar-fifo_frame_reduced``
     - passes, with its 31 checks on CA frames only

CI and long versions
--------------------

The top-level cases are sized for the time that CI allows. They use the
small profile (128 range points, one transmitter, 17 loops, 32 Doppler
points) and as few frames as their point needs, unless the point is a size.
A case that sweeps instances, offsets or delays runs a sample of the sweep
in CI, and ``--opt all=1`` runs the whole sweep. The make targets below run the long
versions, and ``make test-top-<case> TOP_OPTS="--opt all=1"`` runs the long
version of one top-level case. Every check of a case runs in both versions, on fewer instances,
offsets or frames in CI, except where the table says otherwise.

Among the end-to-end cases, the MIMO cases of one profile run one frame, the 4-, 8- and 12-transmitter TDM frames have 17 loops,
the DDM frames of ``mimo_ddm12_k16``, ``mimo_ddm4_k8`` and ``mimo_ddm_arm_limit`` have 80, 40 and 33 loops,
``ring_basic`` runs two frames and ``ring_full`` fills the ring with four
frames of 36 targets and resumes with two. ``ring_basic``, ``ring_empty``,
``ring_single`` and ``steer_crc``, whose frames run alone or after an idle
gap of 5,000 core cycles, have 17 loops. The other single-transmitter cases
keep 32, and so does ``ring_lastbins``, because at 17 loops its scene gives
three detections in the last four range bins instead of five. The long
versions run outside CI.

Short loop counts are kept out of cases that queue frames back to back. At
17 loops of 32 Doppler points a 128-bin frame is captured faster than it is
processed, so frames sent without a gap break the frame timing rule and may
be dropped with ``NO_HALF``. The main lobe of a 17-point Hann window is
also about 7.5 Doppler bins wide, so it reaches past the one-cell guard into
the training cells and a target raises its own CA-CFAR threshold.

The unit testbenches have no long version except ``dfft-full``,
``dfft-same-cycle`` and ``dfft-band-sweep``. Each
random traffic phase of ``test-axi`` runs 10,000 to 20,000 cycles, and the
drain checks of ``test-rfft`` hold the input of the next chirp for 2,000
cycles more than the drain bound.

.. list-table::
   :header-rows: 1

   * - Case
     - CI runs
     - Long target runs
   * - ``test-e2e-accuracy_mimo``
     - the 4-transmitter TDM and the K = 8 DDM profiles, one frame each,
       at least 8 targets 3 dB or more above threshold, 99 % matched
     - ``accuracy``: all four profiles, including 12-transmitter TDM and
       K = 16 DDM, 4 frames each over six seeds, at least 500 targets,
       99 % matched
   * - ``test-e2e-accuracy_detect``
     - 5 frames, at least 8 targets 3 dB or more above threshold, 99 %
       matched
     - ``accuracy``: 16 frames, at least 25 targets, 99 % matched
   * - ``test-dfft``
     - the busy frame of the waiting-job groups at 32 Doppler points (17
       loops) and the greatest-of frame, both with one transmitter, the
       ``max_dets`` frame at 128 range bins and 32 Doppler points (20
       loops), the DDM STALL frame at 128 Doppler points and the DDM DROP
       frame at 64 (50 loops), the DDM OS frame at 128 Doppler points (100
       loops), the fold and absent band-line instance injections in a
       two-transmitter K = 4 frame of 64 Doppler points, the K = 2 tie at 64
       Doppler points, the 192-channel full-scale frame on the reference
       memory, and double-bit injections into band-line banks 0, 5, 10 and
       15. Of the same-cycle groups it runs the five mixes with a failing
       delay-line read and three without one, which together meet every
       pair of hold, window and corner-turn kinds. The TDM STALL frame has a
       consumer ready in 0.4 % of cycles, and the slow consumers take
       detections in 90 % of cycles once every stream of their group has
       ended
     - ``dfft-full`` and ``dfft-band-sweep``: double-bit injections into
       all 16 band-line banks. ``dfft-full`` and ``dfft-same-cycle``: all
       17 same-cycle mixes. ``dfft-full`` also runs the busy and
       greatest-of frames with three transmitters, ``max_dets`` at 256
       range bins and 128 Doppler points (100 loops), STALL and DROP at 256
       Doppler points, OS at 256 Doppler points, the fold and absent
       instance injections in a four-transmitter K = 8 frame of 128 Doppler
       points, the K = 2 tie at 512 Doppler points, a separate 192-channel
       frame on the reference memory, the flat DDM map without an
       injection, the TDM STALL consumer at 0.2 % and the slow consumers
       slow to the end of the drain
   * - ``test-switch-short``
     - 9 frames on seed 2, rotating through the profiles, with an ECC abort
       in frame 7 and a good frame behind it. The run meets three of the
       seven profiles and has no GO, 1,024-point, 64-point Doppler or DDM
       frame
     - ``switching``: 1,004 frames over four seeds
   * - ``commit``
     - an ``AT_FRAME`` commit one frame ahead, and a search for the
       frame-start switch point between 2 and 16 cycles after the frame is
       queued. The first accepted second commit is followed by its own
       frame. Each later one stays armed into the next trial, whose frame
       shows it taking effect through ``STATUS`` and the frame record, and
       the last one is followed by a frame
     - ``make top-long``: the ``AT_FRAME`` commit two frames ahead and the
       search between 2 and 160 cycles, with every accepted second commit
       followed by its own frame. Only the long version reads
       ``COMMIT_STATUS`` after every accepted second commit, and CI reads
       it after the first and the last
   * - ``meet_axi_frame_errors``
     - three victim frames, the write response one cycle before, in and
       one cycle after the cycle of the read's last beat
     - ``make top-long``: five victim frames, from two cycles before to
       two cycles after
   * - ``late_close_doppler``, ``late_close_gather``, ``late_close_ring``
     - a reference frame and three frames, the error response 2 cycles
       before, 1 cycle after and *W* + 4 cycles after the reference frame
       record response, where *W* is the time from that response to
       ``irq_frame`` (10 cycles on seed 1)
     - ``make top-long``: every offset from -8 to *W* + 8
   * - ``close_stray_beat``
     - a reference frame and four frames, the report 4 cycles before,
       1 cycle after, *W* / 2 and *W* + 4 cycles after the reference frame
       record response. The stray beat enters on the ingress clock, so its
       report lands within three core cycles of the placed cycle and steps
       about every fourth core cycle
     - ``make top-long``: every offset from -8 to *W* + 8
   * - ``framing``
     - one framing error of each reason (six errors), each between two good
       frames. A faulty frame ends one chirp after the chirp that reveals
       its error, except where the error is an early frame start
     - ``make top-long``: all eight errors, every faulty frame sent whole
   * - ``errpair``
     - clear offsets -3 and +10, then the offset at which ``err_major``
       rose in the -3 trial and the offset after it, which must keep and
       remove the late error. A search for the change follows where these
       two do not bracket it
     - ``make top-long``: a good frame before the error pair, then every
       offset from -3 to +10. The check that the outcome changes exactly
       once is made over the offsets tried, so only the long version makes
       it over the whole range
   * - ``commit_frame_passed``
     - delays 0 and 4,800 cycles and a search, in steps of 200, for the
       end of loading between them, which stops once the end of loading
       lies between two delays at most 1,200 cycles apart
     - ``make top-long``: every delay from 0 to 4,800 in steps of 200
   * - ``ecc_multi``
     - the first site is taken by the table load of slot 0 at bring-up,
       so no frame runs ahead of the injections. Each later slot is
       loaded while the frame of the slot before runs
     - ``make top-long``: a good frame on slot 0 first, then every site
       in a slot of its own
   * - ``errpair_sources``
     - the slot with ``max_dets`` 1 is the first loaded, with no good
       frame ahead of it
     - ``make top-long``: a good frame on slot 0 first
   * - ``safety_steer_reo``
     - the commit that takes the single-bit injection is the first, with
       no slot loaded before it
     - ``make top-long``: a good frame on slot 0 first
   * - ``timing_rule``
     - decimation 1 with three frames, decimation 4 with the frame after
       idle input
     - ``make top-long``: decimations 1, 2 and 4 with four frames each. In
       CI the bound for frames back to back is checked at decimation 1 only
   * - ``capture_1024``
     - not run alone. ``sizes`` captures a 1,024-point frame between two
       128-point frames and makes the same frame checks and the
       ``FRAMES_DONE`` check
     - ``make top-long``: one 1,024-point frame straight after bring-up
   * - ``safety_band``
     - double-bit into band-line instance 13, with no good frame ahead of
       the victim
     - ``make top-long``: instances 2, 7, 10 and 13 behind a good frame.
       ``make ecc-sweep`` takes all 16
   * - ``safety_vec``
     - double-bit into lane vector 27
     - ``make top-long``: lanes 5, 18 and 27. ``make ecc-sweep`` takes all
       32
   * - ``ecc_front``, ``ecc_doppler``, ``ecc_cfar``
     - single-bit into a sample of the instances (first and last of each
       RAM), double-bit into the first instance. The single-bit frames of
       ``ecc_doppler`` run one at a time, because the first takes every
       site
     - ``make ecc-sweep``: single-bit into every instance, double-bit into
       the first ten (eight for the corner turn), with the single-bit
       frames back to back
   * - ``ecc_front_delay``, ``ecc_front_buffers``, ``ecc_doppler_ct``,
       ``ecc_doppler_buffers``, ``ecc_cfar_lines``, ``ecc_cfar_buffers``
     - double-bit into one or two instances of the group
     - ``make ecc-sweep``: every instance of the group
   * - ``ecc_dfft_delay_stage2``
     - double-bit into instance 12 at 128 points. The frame after the
       victim is the 32-point frame of slot 1, committed once the victim's
       frame start is taken
     - ``make ecc-sweep``: instances 5, 12 and 13, each victim followed by
       a 128-point frame
   * - ``ecc_dfft_delay``
     - with 64 Doppler points single-bit into the first and last line of
       stage 3 and double-bit into the first. The single-bit frames run one
       at a time, because the first takes both sites, and the frame after
       the victim is the 32-point frame of slot 1
     - ``make ecc-sweep``: all four stage-3 lines for both kinds, with the
       single-bit frames back to back and every victim followed by a
       64-point frame, then single-bit into all 16 lines in a 512-point
       frame
   * - ``ecc_dfft_delay_mid``, ``ecc_dfft_delay_long``
     - double-bit into stage 2 (instance 4) at 128 points and into stage 0
       (instance 9) at 512 points. As in ``ecc_dfft_delay_stage2`` the
       frame after the victim is the 32-point frame of slot 1. A good
       512-point frame runs straight ahead of the stage 0 victim, so that
       CI closes a frame of that size (``cov_doppler512``). The 32-point
       frame uses no delay line of stages 0 to 3, so in CI no frame reads
       a victim's line again after the abort, and only the long versions
       show that line working in the next frame
     - ``make ecc-sweep``: stage 2, then stage 1 (instance 11), and stage
       0, each victim followed by a frame of its own size
   * - ``ecc_cfar_band``
     - single-bit into the first and last instance of each parity, one
       frame at a time
     - ``make ecc-sweep``: all 16 instances, with the frames back to back
   * - ``ecc_angle``
     - single-bit into every lane vector, then into the steering and
       descriptor buffers one frame at a time, double-bit into the
       steering buffer
     - ``make ecc-sweep``: the buffer frames back to back, double-bit also
       into lanes 0 and 31 and the descriptor buffer
   * - ``ecc_angle_acc``
     - single-bit into accumulator lanes 0, 15 and 31, one frame at a
       time, double-bit into lane 0
     - ``make ecc-sweep``: single-bit into every lane with the frames back
       to back, double-bit also into lane 31
   * - ``ecc_table_iq``, ``ecc_table_cal``
     - the last instance, one frame after a single-bit load. The first
       load of slot 0 takes the first injection
     - ``make ecc-sweep``: every instance, two frames after a single-bit
       load, behind a good frame on slot 0
   * - ``spec_table_iq_slots``, ``spec_table_cal_slots``
     - two injections each, one per slot. I/Q double-bit into slot 1 and
       single-bit into slot 2, calibration single-bit into slot 1 and
       double-bit into slot 2
     - ``make top-long``: both kinds into each of slots 1 to 3, six
       injections per table
   * - ``ecc_table_windows``
     - single-bit into the range window, double-bit into the Doppler
       window, one frame after the single-bit load. The first load of
       slot 0 takes the first injection
     - ``make ecc-sweep``: both kinds into both RAMs, two frames after a
       single-bit load, behind a good frame on slot 0
   * - ``ecc_shadow``
     - slots 2 and 3, single-bit and double-bit each, with no slot loaded
       before the first commit
     - ``make ecc-sweep``: all four slots, behind a good frame on slot 0
   * - ``ecc_absent``
     - three of the 14 absent identifiers and instances (identifier 5,
       range FFT delay line 20, I/Q table 4), with no slot loaded before
       the first load
     - ``make ecc-sweep``: all 14, behind a good frame on slot 0
   * - ``safety_dwin_ct``
     - corner-turn instance 0, with no slot loaded before the pair
     - ``make ecc-sweep``: all 16 instances, behind a good frame on slot 0
   * - ``safety_rwin_dly``
     - gaps of 0 and 1 ingress cycles between the two frames
     - ``make ecc-sweep``: gaps of 0 to 3 cycles
   * - ``safety_rfft_pair``
     - the pair of instances 9 and 14, with no good frame ahead of the
       victim
     - ``make ecc-sweep``: also the pairs 19 and 4, 7 and 12, behind a good
       frame
   * - ``abort_capture``
     - one of the four cells, chosen by the seed
     - ``make abort-sweep``: every cell on seeds 2 to 9
   * - ``abort_process``
     - every third step, chosen by the seed, and the failing commit check
     - ``make abort-sweep``: every step on seeds 2 to 9
   * - ``abort_watchdog``
     - one of the four cells, chosen by the seed
     - ``make abort-sweep``: every cell on seeds 2 to 9
   * - ``ing_reset_phase``
     - two resets. The first falls at a point in the first two chirps of
       the first frame, chosen by the seed, with no frame ahead of it. The
       second falls on the frame-start beat behind the next frame, which is
       still processed. The frame after it is checked up to its capture
       (range cube, exponents, every tile written once) and not its record
     - ``make ing-reset-sweep``: 36 resets on each of seeds 1 to 4, six at
       each point, behind a good frame, with every frame checked up to its
       record
   * - ``inflight``
     - the set-up up to its check that four frames hold bursts, which
       fails (a known issue), so the case ends there
     - ``make test-top-inflight TOP_OPTS="--opt all=1"``: the commit
       check of slot 2 while the bursts are held, the release of the ring
       responses, every record in order and a frame on the slot committed
       under load
   * - ``inflight_worst``, ``inflight_timing``
     - no slot loaded at bring-up, so the commit check of slot 1 alone is
       the first activity and F0 the first frame
     - ``make top-long``: slot 0 loaded at bring-up and a frame on it first
   * - ``fifo_queue``
     - no frame ahead of the held frame, six dropped frames, so that the
       last of them is the eighth frame with entries, and one frame after
       the queue
     - ``make top-long``: a leading frame, seven dropped frames and two
       frames after the queue, as in ``ecc_fifo_queue``
   * - ``ring_poison``
     - no reference frames. Every poisoned first write is made in a frame
       without detections that checks that its record is its only ring
       write
     - ``make top-long``: a reference frame with targets first, and a
       reference frame without detections ahead of the poisoned first
       writes
   * - ``safety_acc``
     - double-bit into accumulator lane 21
     - ``make top-long``: lanes 6 and 21. ``make ecc-sweep`` takes all 32
   * - ``safety_overrun_stall``
     - no good frame ahead of the frame in Doppler during the overrun
     - ``make top-long``: a good frame first
   * - ``safety_abort_reason``
     - the frame that takes the aborted frame's half, and no frame after it
     - ``make top-long``: a second frame after the abort
   * - ``ready_powerup``
     - 16 power-ups from random state
     - ``make top-long``: 64 power-ups, the first 16 of them those of CI

CPU time
~~~~~~~~

``dv/run_tests.py`` prints with each result the CPU time of the target (the
user and system time of its ``make`` and of every process below it) and the
sum over the run. A target's time includes the builds it starts: the first
top-level target to run builds the top-level model and harness, the first
end-to-end target the end-to-end harness, and every unit target its own
testbench. The reference model is compiled once into an archive that the
harnesses and unit testbenches link, by the first target that needs it.
Verilator's run-time library is compiled the same way for the unit
testbenches, once for those built with ``--timing`` and once for the
others. The table gives the times of ``.ci/run`` of commit b1af6d8 from a
clean clone on two cores (``taskset -c 0,1``) of the shared machine, with
coverage, 157 targets and 3,881 CPU seconds in all. The CPU time of one target
varies by up to a factor of two with the load of the machine, so two runs
are best compared on the core cycles that every top-level case prints.

.. list-table::
   :header-rows: 1

   * - Target
     - CPU seconds
   * - ``test-top-ecc_dfft_delay_long``
     - 346
   * - ``test-dfft``
     - 139
   * - ``test-top-commit``
     - 90
   * - ``test-e2e-mimo_tdm12_fast``
     - 81
   * - ``test-angle``
     - 75
   * - ``test-cfar-fifo_fail``
     - 69
   * - ``test-dfft-reduced``
     - 68
   * - ``test-top-ecc_fifo_marker``
     - 64
   * - ``test-top-ecc_fifo_queue``
     - 63
   * - ``test-top-safety_dfft_dly``
     - 61
   * - ``test-switch-short``
     - 56
   * - ``test-top-fifo_queue``
     - 53
   * - ``test-top-sizes``
     - 52
   * - ``test-e2e-accuracy_mimo``
     - 52
   * - ``test-e2e-mimo_tdm8_padded``
     - 45
   * - ``test-top-fullrate``
     - 43
   * - ``test-top-ecc_same_cycle``
     - 42
   * - ``test-top-close_refused``
     - 40
   * - ``test-e2e-ring_full``
     - 40
   * - ``test-rfft``
     - 39
   * - ``test-top-ecc_fifo_detection``
     - 39
   * - ``test-top-ring_poison``
     - 37
   * - ``test-top-ecc_angle``
     - 36
   * - ``test-top-ecc_fifo_frame``
     - 35
   * - ``test-top-commit_frame_passed``
     - 34
   * - ``test-top-abort_process``
     - 33
   * - ``test-top-inflight_timing``
     - 33
   * - ``test-top-inflight_worst``
     - 33
   * - ``test-top-ecc_multi``
     - 33
   * - ``test-top-safety_rwin_dly``
     - 31
   * - ``test-top-core_reset_short``
     - 31
   * - ``test-top-timing_rule``
     - 31
   * - ``test-e2e-mimo_ddm_to_tdm``
     - 31
   * - ``test-e2e-accuracy_detect``
     - 30
   * - ``test-top-close_stray_beat``
     - 30
   * - ``test-top-ecc_cfar_band_double``
     - 30
   * - ``test-top-framing``
     - 28
   * - ``test-top-errpair``
     - 27
   * - ``test-top-ring_tail_check``
     - 27
   * - ``test-top-safety_abort_reason``
     - 27
   * - ``test-e2e-axi_error``
     - 27
   * - ``test-e2e-ring_overlap``
     - 27
   * - ``test-top-errpair_sources``
     - 26
   * - ``test-e2e-mimo_ddm12_k16``
     - 26
   * - ``test-top-late_close_ring``
     - 26
   * - ``test-top-abort_watchdog``
     - 26
   * - ``test-top-late_close_doppler``
     - 26
   * - ``test-e2e-mimo_ddm_arm_limit``
     - 25
   * - ``test-top-reset_edges``
     - 25
   * - ``test-e2e-mimo_tdm4_padded``
     - 25
   * - ``test-top-late_close_gather``
     - 25
   * - ``test-cfar-modes_reduced``
     - 24
   * - ``test-top-ecc_angle_acc``
     - 24
   * - ``test-top-capture_512``
     - 24
   * - ``test-top-resets``
     - 24
   * - ``test-top-ecc_cfar``
     - 24
   * - ``test-top-abort_overrun``
     - 24
   * - ``test-top-watchdog``
     - 24
   * - ``test-top-ecc_front_buffers``
     - 24
   * - ``test-top-abort_doppler``
     - 24
   * - ``test-prim``
     - 23
   * - ``test-e2e-ring_sizes``
     - 23
   * - the other 95 targets
     - 1,177
   * - all 157 targets
     - 3,881


Coverage
--------

``make test COVERAGE=1`` builds every simulation with Verilator line, branch
and user coverage (``--coverage-line --coverage-user``) and runs the suite
once. ``make coverage`` then merges the data with ``verilator_coverage`` and
prints the figures by unit. ``make ci`` runs both, so the suite is not run a
second time for coverage. A coverage build is kept apart from a plain one by
a mode file in the build folder, and switching the setting rebuilds every
simulation.

Only the RTL under ``rtl/`` is counted. The memory macro models, the checkers
and the testbenches are compiled with line coverage off, and the report
ignores any other file. A line is covered when a block that contains it has
run. Every arm of an ``if``, including the implicit ``else`` of an ``if``
without one, each ``case`` item and each side of a conditional operator is a
branch. Counts are summed over instances and testbenches, so a line is
covered when any test runs it in any instance.

Each simulation writes its own data file, named after its make target and
process, so tests that run side by side never share one. ``make coverage``
fails when:

* lines or branches are below 90 % after exclusions;
* a cover point below has not been hit by any test;
* a test that simulates RTL left no data file (the ``test-model`` targets
  simulate none);
* an exclusion matches no coverage point or gives no reason.

Exclusions are kept in ``dv/coverage/exclusions.txt``, one line each with its
reason. A branch is excluded only when it cannot be reached, and its reason
says why. The only exclusions so far are constant functions, which set a
localparam or a generate bound and so run at elaboration only.

``make coverage`` also writes ``merged.dat``, ``missed.txt`` (every line and
branch not hit) and ``cover_points.txt`` (each point, its count and the
targets that hit it) into ``build/coverage``.

Results
~~~~~~~

The figures below are from ``make coverage`` in a run of ``.ci/run`` over
the whole suite built with ``COVERAGE=1`` (112 targets, every one leaving
data). By unit, in percent of lines and branches: ``prs_angle`` 97.9 and
98.0, ``prs_axi`` 100 and 100, ``prs_cfar`` 98.7 and 97.4, ``prs_cube_wr``
99.0 and 99.2, ``prs_dfe`` 92.9 and 90.1, ``prs_dfft`` 98.4 and 97.6,
``prs_ingress`` 100 and 100, ``prs_post`` 98.0 and 97.2, primitives 97.3
and 96.9, ``prs_rfft`` 97.8 and 97.6, ``prs_safe_regs`` 99.0 and 98.6,
``prs_seq`` 99.5 and 98.4. In all, 6,917 of 7,033 lines (98.4 %) and 2,840
of 2,908 branches (97.7 %), and 89 of the 89 cover points. The run was made
before the last cuts to the ``commit``, abort-matrix, ``framing`` and
``safety_abort_reason`` cases and ``test-switch-short``, and before the new
placement of the ``test-top-capture_blank`` burst, which were not run with
coverage. The ``commit_frame_passed``, ``ecc_multi``, ``ecc_table_iq``,
``ecc_table_cal``, ``ecc_table_windows``, ``ecc_shadow``, ``ecc_absent``,
``errpair_sources``, ``safety_dwin_ct``, ``safety_steer_reo``,
``safety_rfft_pair`` and ``safety_band`` cases and ``test-switch-short`` were
shortened later. Each was run alone with
``COVERAGE=1`` and hit the same cover points as before the cut, and the line
and branch figures were not measured again.

The CI versions of ``errpair``, ``fifo_queue``, ``framing``,
``inflight_timing``, ``inflight_worst``, the three ``late_close_*`` cases,
``ready_powerup``, ``ring_poison``, ``safety_abort_reason``, ``safety_acc``,
``safety_band``, ``safety_dwin_ct``, ``safety_overrun_stall``, ``safety_vec``,
the two ``spec_table_*`` cases, ``timing_rule`` and ``watchdog`` were
shortened after that. Before and after the cut, these and 35 other top-level
cases, 56 in all, were run with ``COVERAGE=1``. They hit
the same cover points both times, and lost four branches, with five lines
under two of them, that only random start states of the 48 ``ready_powerup``
starts no longer run had reached: the failing-read kind of an end marker in
``prs_cfar``, the smallest-of arm in ``prs_cfar_eval``, the truncation by
ring drops in ``prs_post`` and the late arm of ``prs_seq_commit``. Run alone
with ``COVERAGE=1``, ``test-cfar-fifo_fail``, ``test-cfar-modes_reduced``,
``test-e2e-ring_full`` and ``test-top-commit_frame_passed`` hit them, one
each.

Cover points
------------

The cover points are SVA ``cover property`` statements in bound modules
(``dv/checkers/prs_*_cov.sv``). Every module is bound in the top-level model.
The points of ``prs_seq``, ``prs_safe_regs``, ``prs_cfar``, ``prs_axi`` and
``prs_dfe`` are also compiled into the unit testbench that contains that
unit in a coverage build. The test column was filled from an earlier run
of part of the suite, so a point hit only in the full run shows the test
meant to hit it. ``build/coverage/cover_points.txt`` of a coverage run gives
every point with the targets that hit it.

Modes
~~~~~

A frame closed by ``prs_post`` with status good or truncated, on a profile with the named setting.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
     - Tests
   * - ``cov_dec1``
     - decimation 1
     - ``test-e2e-accuracy_detect``, ``test-e2e-accuracy_mimo``, ``test-e2e-accuracy_sqnr``, ``test-e2e-axi_error`` and 17 more
   * - ``cov_dec2``
     - decimation 2
     - none
   * - ``cov_dec4``
     - decimation 4
     - none
   * - ``cov_range128``
     - 128-point range FFT
     - ``test-e2e-accuracy_detect``, ``test-e2e-accuracy_mimo``, ``test-e2e-accuracy_sqnr``, ``test-e2e-axi_error`` and 15 more
   * - ``cov_range1024``
     - 1,024-point range FFT
     - none
   * - ``cov_doppler32``
     - 32-point Doppler FFT
     - ``test-e2e-accuracy_detect``, ``test-e2e-accuracy_mimo``, ``test-e2e-accuracy_sqnr``, ``test-e2e-axi_error`` and 13 more
   * - ``cov_doppler512``
     - 512-point Doppler FFT
     - none
   * - ``cov_tdm_tx1``
     - TDM with one transmitter
     - ``test-e2e-accuracy_detect``, ``test-e2e-accuracy_sqnr``, ``test-e2e-axi_error``, ``test-e2e-ring_basic`` and 9 more
   * - ``cov_tdm_tx12``
     - TDM with 12 transmitters
     - ``test-e2e-mimo_tdm12_fast``
   * - ``cov_tdm_padded``
     - TDM with fewer loops than Doppler bins
     - ``test-e2e-accuracy_mimo``, ``test-e2e-mimo_ddm_to_tdm``, ``test-e2e-mimo_tdm12_fast``, ``test-e2e-mimo_tdm4_padded`` and 3 more
   * - ``cov_ddm_k2``
     - DDM with *K* = 2
     - ``test-top-cover_modes``
   * - ``cov_ddm_k16``
     - DDM with *K* = 16
     - ``test-e2e-mimo_ddm12_k16``
   * - ``cov_cfar_ca``
     - CFAR CA
     - ``test-e2e-accuracy_detect``, ``test-e2e-accuracy_mimo``, ``test-e2e-accuracy_sqnr``, ``test-e2e-axi_error`` and 17 more
   * - ``cov_cfar_go``
     - CFAR GO
     - none
   * - ``cov_cfar_so``
     - CFAR SO
     - none
   * - ``cov_cfar_os``
     - CFAR OS
     - none
   * - ``cov_policy_stall``
     - detection-FIFO policy STALL
     - ``test-e2e-accuracy_detect``, ``test-e2e-accuracy_mimo``, ``test-e2e-accuracy_sqnr``, ``test-e2e-axi_error`` and 17 more
   * - ``cov_policy_drop``
     - detection-FIFO policy DROP
     - ``test-top-cover_modes``
   * - ``cov_beams1``
     - one beam
     - ``test-top-cover_modes``
   * - ``cov_beams256``
     - 256 beams
     - none

Aborts
~~~~~~

The first abort of a frame as the cube-half state shows it. The frame is in capture until ``prs_cube_wr`` reports its capture done with status good, and in processing after that. Framing errors, chirp timeouts, capture overruns and ingress resets can only abort a frame in capture, and steering-matrix CRC mismatches and the watchdog only a frame in processing.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
     - Tests
   * - ``cov_abort_capture_group_order``
     - ``GROUP_ORDER`` in capture
     - none
   * - ``cov_abort_capture_chirp_start``
     - ``CHIRP_START`` in capture
     - none
   * - ``cov_abort_capture_chirp_end``
     - ``CHIRP_END`` in capture
     - none
   * - ``cov_abort_capture_sample_count``
     - ``SAMPLE_COUNT`` in capture
     - none
   * - ``cov_abort_capture_chirp_count``
     - ``CHIRP_COUNT`` in capture
     - none
   * - ``cov_abort_capture_frame_start``
     - ``FRAME_START`` in capture
     - none
   * - ``cov_abort_capture_chirp_timeout``
     - ``CHIRP_TIMEOUT`` in capture
     - none
   * - ``cov_abort_capture_overrun``
     - ``CAPTURE_OVR`` in capture
     - none
   * - ``cov_abort_capture_ecc_data``
     - ``ECC_DATA`` in capture
     - none
   * - ``cov_abort_capture_ecc_table``
     - ``ECC_TABLE`` in capture
     - none
   * - ``cov_abort_capture_axi_resp``
     - ``AXI_RESP`` in capture
     - none
   * - ``cov_abort_capture_ingress_reset``
     - ``INGRESS_RESET`` in capture
     - none
   * - ``cov_abort_process_ecc_data``
     - ``ECC_DATA`` in processing
     - none
   * - ``cov_abort_process_ecc_table``
     - ``ECC_TABLE`` in processing
     - none
   * - ``cov_abort_process_axi_resp``
     - ``AXI_RESP`` in processing
     - ``test-e2e-axi_error``
   * - ``cov_abort_process_steer_crc``
     - ``STEER_CRC`` in processing
     - ``test-e2e-steer_crc``
   * - ``cov_abort_process_watchdog``
     - ``WATCHDOG`` in processing
     - none

Error codes
~~~~~~~~~~~

An event with the reason reaches the error log in ``prs_safe_regs``.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
     - Tests
   * - ``cov_err_group_order``
     - ``GROUP_ORDER``
     - none
   * - ``cov_err_chirp_start``
     - ``CHIRP_START``
     - none
   * - ``cov_err_chirp_end``
     - ``CHIRP_END``
     - none
   * - ``cov_err_sample_count``
     - ``SAMPLE_COUNT``
     - none
   * - ``cov_err_chirp_count``
     - ``CHIRP_COUNT``
     - none
   * - ``cov_err_frame_start``
     - ``FRAME_START``
     - none
   * - ``cov_err_chirp_timeout``
     - ``CHIRP_TIMEOUT``
     - ``test-seq``
   * - ``cov_err_capture_ovr``
     - ``CAPTURE_OVR``
     - none
   * - ``cov_err_no_half``
     - ``NO_HALF``
     - ``test-seq``
   * - ``cov_err_no_slot``
     - ``NO_SLOT``
     - ``test-seq``
   * - ``cov_err_ecc_data``
     - ``ECC_DATA``
     - ``test-seq``
   * - ``cov_err_ecc_table``
     - ``ECC_TABLE``
     - ``test-seq``
   * - ``cov_err_axi_resp``
     - ``AXI_RESP``
     - ``test-e2e-axi_error``
   * - ``cov_err_steer_crc``
     - ``STEER_CRC``
     - ``test-e2e-steer_crc``, ``test-seq``
   * - ``cov_err_watchdog``
     - ``WATCHDOG``
     - ``test-seq``
   * - ``cov_err_ingress_reset``
     - ``INGRESS_RESET``
     - none
   * - ``cov_err_commit_crc``
     - ``COMMIT_CRC``
     - ``test-seq``
   * - ``cov_err_commit_range``
     - ``COMMIT_RANGE``
     - ``test-e2e-mimo_ddm_arm_limit``, ``test-seq``
   * - ``cov_err_commit_foot``
     - ``COMMIT_FOOT``
     - ``test-seq``
   * - ``cov_err_commit_busy``
     - ``COMMIT_BUSY``
     - ``test-seq``
   * - ``cov_err_commit_pending``
     - ``COMMIT_PENDING``
     - ``test-seq``
   * - ``cov_err_commit_steer``
     - ``COMMIT_STEER``
     - ``test-seq``
   * - ``cov_err_commit_frame``
     - ``COMMIT_FRAME``
     - ``test-seq``
   * - ``cov_err_commit_ecc``
     - ``COMMIT_ECC``
     - ``test-seq``
   * - ``cov_err_det_fifo``
     - ``DET_FIFO``
     - ``test-seq``
   * - ``cov_err_det_max``
     - ``DET_MAX``
     - ``test-seq``
   * - ``cov_err_ring_full``
     - ``RING_FULL``
     - ``test-e2e-ring_full``, ``test-seq``
   * - ``cov_err_ring_norecord``
     - ``RING_NORECORD``
     - ``test-e2e-ring_full``
   * - ``cov_err_apb_busy_slot``
     - ``APB_BUSY_SLOT``
     - ``test-seq``
   * - ``cov_err_ecc_corr``
     - ``ECC_CORR``
     - ``test-seq``

Commits
~~~~~~~

Outcomes in ``prs_seq_commit``. A rejection at the request is decided when the ``COMMIT`` write arrives, one by the check and load when it ends.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
     - Tests
   * - ``cov_commit_on_frame_start``
     - a ``COMMIT`` request in the cycle a frame start takes its slot
     - ``test-seq``
   * - ``cov_reject_busy``
     - ``COMMIT_BUSY`` at the request
     - ``test-seq``
   * - ``cov_reject_pending``
     - ``COMMIT_PENDING`` at the request
     - ``test-seq``
   * - ``cov_reject_frame_request``
     - ``COMMIT_FRAME`` at the request
     - ``test-seq``
   * - ``cov_reject_ecc``
     - ``COMMIT_ECC`` by the check
     - ``test-seq``
   * - ``cov_reject_crc``
     - ``COMMIT_CRC`` by the check
     - ``test-seq``
   * - ``cov_reject_range``
     - ``COMMIT_RANGE`` by the check
     - ``test-e2e-mimo_ddm_arm_limit``, ``test-seq``
   * - ``cov_reject_foot``
     - ``COMMIT_FOOT`` by the check
     - ``test-seq``
   * - ``cov_reject_steer``
     - ``COMMIT_STEER`` by the check
     - ``test-seq``
   * - ``cov_reject_frame_load``
     - ``COMMIT_FRAME`` when loading ends
     - ``test-seq``

Corner cases
~~~~~~~~~~~~

The detection-ring overflow is ``cov_err_ring_full`` above.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
     - Tests
   * - ``cov_abort_midchirp_in_doppler``
     - a new abort of the frame in capture, with a chirp open at the ingress in the last four cycles, while ``prs_dfft`` works on the frame before it
     - none
   * - ``cov_range_1024_then_128``
     - a frame start on a 128-point profile right after one on a 1,024-point profile
     - ``test-top-sizes``
   * - ``cov_range_128_then_1024``
     - a frame start on a 1,024-point profile right after one on a 128-point profile
     - ``test-top-sizes``
   * - ``cov_saturation_across_chirps``
     - a saturated sample in the last vector of a chirp and in the first vector of the next (in the ``prs_dfe`` scale stage)
     - ``test-top-cover_modes``

Full queues
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
     - Tests
   * - ``cov_elastic_buffer_full``
     - the ``prs_cube_wr`` beat buffer has no room (more than 126 of its 128 beats taken)
     - none
   * - ``cov_det_fifo_full_stall``
     - the 64-entry detection FIFO is full under STALL
     - ``test-dfft``
   * - ``cov_det_fifo_full_drop``
     - a detection finds the FIFO full under DROP and is dropped
     - ``test-dfft``
   * - ``cov_inflight_table_full``
     - all eight entries of the in-flight table are taken
     - ``test-axi``
   * - ``cov_read_ids_all_used``
     - all 16 read IDs are in use
     - ``test-axi``, ``test-e2e-accuracy_detect``, ``test-e2e-accuracy_mimo``, ``test-e2e-accuracy_sqnr`` and 18 more
   * - ``cov_write_ids_all_used``
     - all 16 write IDs are in use
     - ``test-axi``, ``test-e2e-accuracy_detect``, ``test-e2e-axi_error``, ``test-e2e-mimo_ddm12_k16`` and 12 more

Resets
~~~~~~

Each flag is set when one reset falls alone while the other domain stays out of reset.

.. list-table::
   :header-rows: 1

   * - Point
     - Hit when
     - Tests
   * - ``cov_core_reset_apb_first_cycle``
     - ``core_rst_n`` asserted alone while a frame is captured or processed, and an APB access in the first ``core_clk`` cycle after its release
     - none
   * - ``cov_ing_reset_beat_first_cycle``
     - ``ing_rst_n`` asserted alone while beats are offered, and a beat offered in the first ``ing_clk`` cycle after its release
     - ``test-top-cover_modes``

