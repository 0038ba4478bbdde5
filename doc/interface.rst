Purlin-RSP interface specification
==================================

Purlin-RSP takes the sample stream of a cascaded front end with 16 receive and
12 transmit channels, writes a range-FFT cube into SoC memory, runs Doppler
FFTs, CFAR detection and per-detection beamforming on it, and writes detection
records into a ring in SoC memory. The host programs profiles into four slots
and commits them while frames run. This document specifies everything seen at
the ports, in memory and in the registers. It is the reference for the RTL,
the bit-exact reference model and the tests.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Ports
   * - ingress
     - ``ing_clk``, 160 MHz
     - ``ing_rst_n``
     - AXI4-Stream slave
   * - core
     - ``core_clk``, 575 MHz
     - ``core_rst_n``
     - AXI4 master, APB4 slave, interrupts, error pair

Both resets are active low, asserted asynchronously and released
synchronously inside the block. The two clocks are unrelated.

The only data crossing is an asynchronous FIFO in ``prs_ingress``. The
ingress reset clears the logic of the ingress domain only. The core side sees
it through a two-flop synchronizer, two or three ``core_clk`` cycles after the
assertion, and then closes its side of the FIFO and clears its pointer. The
core reset clears the core logic and also holds the write side of the FIFO in
reset, through a reset synchronizer of ``ing_clk``. That side is cleared at the
assertion and released on the second ``ing_clk`` edge after the release, so a
core reset of any length is seen by both sides. Each side holds its FIFO port
closed until a handshake through the synchronizers has shown that both
pointers are clear. The handshake completes within 24
cycles of each clock after the later release. ``s_axis_tready`` is low while
either reset input is asserted and until the handshake has completed, so no
beat is accepted while the logic behind the port is in reset, and no beat
written before a reset is read after the core side has seen that reset.

Reset of the ingress domain alone
   The core side closes the frame that was open when it saw the reset with
   status aborted and reason ``INGRESS_RESET``. Beats that it reads before
   then belong to that frame. Processing of earlier frames continues. After
   the handshake, beats are accepted again and discarded up to the next
   frame start. The registers and the APB port are not affected.

Reset of the core domain alone
   Every core register, slot and queue returns to its reset value. No slot is
   armed and ``CTRL.ENABLE`` is 0, so every frame start is ignored until the
   host configures the block again. The ingress side discards beats until the
   next frame start after the handshake. The AXI4 protocol requires the
   memory side to be reset together with the core domain whenever bursts are
   in flight; the block does not wait for outstanding responses.
   While ``core_rst_n`` is low, ``m_axi_awvalid``, ``m_axi_wvalid``,
   ``m_axi_arvalid``, ``m_axi_bready``, ``m_axi_rready``, ``apb_pready``,
   the four interrupts and the error pair are 0.

With ``core_rst_n`` released between two ``core_clk`` edges, the core logic
is out of reset after the second edge that follows. An APB access that
starts earlier, including one in the first cycle after the release, is held
with ``apb_pready`` low until then and completes normally. ``m_axi_bready``
and ``m_axi_rready`` are 1 after the third edge, and a register write held
in reset completes in that cycle (see APB4 slave). A beat offered in the
first ``ing_clk`` cycle after ``ing_rst_n`` is released is not accepted,
because the handshake takes a few cycles of both clocks; ``s_axis_tready``
shows when it has completed.

Ports
-----

AXI4-Stream slave (``ing_clk``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``s_axis_tvalid``
     - 1
     - beat valid
   * - ``s_axis_tready``
     - 1
     - beat accepted; high whenever both domains are out of reset and the
       handshake has completed
   * - ``s_axis_tdata``
     - 256
     - eight complex samples, sample *k* in bits ``32k+31:32k``, I in the low
       16 bits and Q in the high 16 bits, both two's complement
   * - ``s_axis_tuser``
     - 4
     - bit 0 frame start, bit 1 chirp start, bit 2 chirp end, bit 3 channel
       group

One sample instant of the 16 receivers is carried by two consecutive beats.
The beat of group 0 comes first and carries receivers 0 to 7 (receiver *k* in
sample position *k*). The beat of group 1 follows and carries receivers 8 to
15 (receiver 8 + *k* in position *k*). Chirp start is set on the group-0 beat
of the first sample instant of a chirp, and chirp end on the group-1 beat of
its last instant. Frame start is set together with chirp start on the first
beat of the first chirp of a frame. At 80 MS/s per receiver the stream is
fully loaded, and the block never lowers ``s_axis_tready`` outside reset.
The port has no TLAST, TKEEP or TSTRB, so frames and chirps are delimited by
``s_axis_tuser`` alone.

AXI4 master (``core_clk``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
   * - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_wlast``,
       ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``
     - 1 each
     - out
   * - ``m_axi_awready``, ``m_axi_wready``, ``m_axi_bvalid``,
       ``m_axi_arready``, ``m_axi_rvalid``, ``m_axi_rlast``
     - 1 each
     - in
   * - ``m_axi_awid``, ``m_axi_arid``
     - 4
     - out
   * - ``m_axi_bid``, ``m_axi_rid``
     - 4
     - in
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - 40
     - out
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - 8
     - out
   * - ``m_axi_awsize``, ``m_axi_arsize``, ``m_axi_awprot``,
       ``m_axi_arprot``
     - 3
     - out
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - 2
     - out
   * - ``m_axi_awcache``, ``m_axi_arcache``, ``m_axi_awqos``,
       ``m_axi_arqos``
     - 4
     - out
   * - ``m_axi_awuser``, ``m_axi_aruser``
     - 18
     - out
   * - ``m_axi_wdata``
     - 256
     - out
   * - ``m_axi_wstrb``
     - 32
     - out
   * - ``m_axi_rdata``
     - 256
     - in
   * - ``m_axi_bresp``, ``m_axi_rresp``
     - 2
     - in

All five channels of AXI4 with 40-bit addresses, 256-bit data and 4-bit IDs.
Bursts are INCR (``AxBURST`` = 1) of 32-byte beats (``AxSIZE`` = 5) with
``AxLEN`` from 0 to 15, ``AxCACHE`` = 0011 and ``AxPROT`` = 000. No burst
crosses a 4 KB boundary. ``AxQOS`` comes from the requester's register.
``AxUSER`` (18 bits) carries the tag of the burst: bits 15:0 the frame number
and bits 17:16 the profile slot. At most 16 read and 16 write bursts are
outstanding, each with its own ID, so IDs are never reused before their
response. Read data may be returned in any order across IDs and interleaved.
``BRESP`` or ``RRESP`` of SLVERR or DECERR aborts the frame that owns the
burst, and OKAY and EXOKAY are both taken as success. The block keeps
``BREADY`` and ``RREADY`` high outside reset (see Clocks and resets).
The block has no ``AxLOCK`` or ``AxREGION`` outputs, which an interconnect
that needs them ties to 0, and no user signals other than ``AxUSER``.
``WSTRB`` is all ones except
in the single-beat bursts that write the chirp-exponent table. Each of these
carries 32 chirps, or the chirps left at the end of a frame, and enables only
the bytes of the chirps it carries, bytes 0 to *n* - 1 for *n* chirps. The
strobes travel with the burst request, and the write buffers of ``prs_axi``
hold only beat data, so a beat read uncorrectable from a write buffer still
leaves with these strobes (see ECC and error injection).

A read burst with an error response on any of its beats is reported once,
when its last beat arrives, and a write burst with its ``BRESP``. Reports go
to ``prs_seq`` and the error log one burst per cycle. A report is presented
three cycles after the cycle in which the port takes the failing ``BRESP``
or last read beat, when no other report waits. When several wait, the
lowest ID goes first within each direction, and reads and writes take
turns: when a read and a write report wait in the same cycle, the direction
that was not reported last goes first (the read after reset), and the other
follows in the next cycle. A burst keeps its ID, and stays in flight for its
frame, until it has been reported. Each reported burst counts once in
AXI_ERRORS and is logged as ``AXI_RESP`` with the frame number of its
``AxUSER``. Error responses to a read and a write burst of one frame in the
same cycle therefore abort the frame once with ``AXI_RESP``, and both are
counted and logged.

APB4 slave (``core_clk``)
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Direction
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - 1 each
     - in
   * - ``apb_paddr``
     - 16
     - in
   * - ``apb_pwdata``
     - 32
     - in
   * - ``apb_pstrb``
     - 4
     - in
   * - ``apb_pprot``
     - 3
     - in
   * - ``apb_prdata``
     - 32
     - out
   * - ``apb_pready``, ``apb_pslverr``
     - 1 each
     - out

``apb_paddr`` is a byte address. Bits 1:0 of the address are ignored. Byte strobes ``apb_pstrb`` other than 1111 on a register or shadow
write are treated as 1111. ``apb_pprot`` is ignored. A register write
completes with no wait state and takes effect at the end of its access
phase. The values of RING_SIZE and RING_TAIL writes are checked in the setup
phase, so a register write whose setup phase falls before the core logic
leaves reset takes one wait state, in which the check is made. A register
read takes one wait state (``apb_pready`` is low in the
first cycle of the access phase) because its data and ``apb_pslverr`` are
registered before they reach the port. The data is the value that the
register holds in the first cycle of the access phase, so a change in that
cycle, such as a counter step, shows only in a later read. The shadow window
inserts wait states (see Shadow window). ``apb_pslverr`` is set for the
cases listed in the
register map and for an address that maps to nothing (reads then return 0).
A write to a read-only register changes nothing, and a read of a write-only
register returns 0, both without ``apb_pslverr``. No read changes a
register, so a read of ``COMMIT`` or ``ERR_CLEAR`` has no effect.

``apb_pslverr`` is 0 in every cycle other than the completing cycle of an
access. ``apb_prdata`` is valid only in the completing cycle of a read.
In other cycles it is 0 while ``apb_paddr`` bit 15 is 0. While bit 15 is 1
it is driven from the shadow port, whether or not ``apb_psel`` is set, and
its value is not defined.

Interrupts and error pair (``core_clk``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``irq_frame``
     - ``IRQ_STATUS.FRAME`` and its enable: a frame record was published
   * - ``irq_ring``
     - unread ring records are at least ``RING_THRESH`` (not 0), and enabled
   * - ``irq_profile``
     - ``IRQ_STATUS.PROFILE`` and its enable: a commit was armed, took
       effect or was rejected
   * - ``irq_error``
     - ``IRQ_STATUS.ERROR`` and its enable: an error was logged
   * - ``err_minor``
     - an error of severity minor was logged since the last
       ``ERR_CLEAR.MINOR``
   * - ``err_major``
     - an error of severity major was logged since the last
       ``ERR_CLEAR.MAJOR``

All six are registered levels. ``err_minor`` and ``err_major`` change in
the same cycle as the error counts (see Error log). The interrupt outputs
follow IRQ_STATUS and IRQ_ENABLE one cycle later. Each IRQ_STATUS bit changes
a fixed number of cycles after a register that shows its cause, as below.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
     - Reads 1 from
   * - FRAME
     - a frame record is published
     - the cycle after RING_HEAD moves past the record, together with the
       FRAMES_DONE, FRAMES_ABORTED or FRAMES_DROPPED step of the frame
   * - RING
     - unread records at least RING_THRESH (a level)
     - three cycles after a change of RING_HEAD or RING_TAIL shows in its
       register, and one cycle after a change of RING_THRESH, because the
       unread count is computed in three register stages
   * - PROFILE
     - a commit is armed, takes effect or is rejected
     - the cycle after COMMIT_STATUS shows the event
   * - ERROR
     - an error is logged
     - the cycle after the error counts and ``err_minor`` or ``err_major``
       show it, which is four cycles after the unit presents its report

A frame closed without a record steps FRAMES_DONE, or FRAMES_ABORTED or
FRAMES_DROPPED when it was aborted or dropped, but does not set FRAME. A
commit request that is accepted shows busy in COMMIT_STATUS but does
not set PROFILE.

For a frame record written as aborted or dropped, RING_HEAD shows the new
head in the sixth cycle after the cycle in which the port takes the last
``BRESP`` of the frame's ring writes. With *H* that cycle, IRQ_STATUS.FRAME
and the FRAMES_* step read from *H* + 1, ``irq_frame`` rises at *H* + 2,
IRQ_STATUS.RING reads 1 from *H* + 3 and ``irq_ring`` rises at *H* + 4 when
the threshold is reached and the tail does not move. A record written as good
moves the head only once ``prs_seq`` has granted the close (see Detection
ring), and the same offsets from *H* apply.

Size parameters
---------------

``prs_top`` has five size parameters. Their defaults are the product sizes
of ``prs_pkg``, and the block is delivered with them. Smaller values build a
block with fewer cells for layout and gate-level simulation. Such a block
has the same ports, registers and memory formats, and it processes every
profile within its sizes exactly as the product does. ``prs_seq`` checks
the four profile limits (every parameter but ``MAC_LANES``) at commit and
rejects a profile beyond them (see Commit). No register shows the sizes, so
the software of a reduced build must know them. A value outside the legal
values stops elaboration.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Legal values
     - Units it sizes
     - Reduced value
   * - ``MAX_RANGE_LOG2``
     - 10 (``RANGE_LOG2_MAX``)
     - 7 to 10
     - ``prs_rfft``, ``prs_cfar``
     - 7
   * - ``MAX_DOP_LOG2``
     - 9 (``DOP_LOG2_MAX``)
     - 5 to 9
     - ``prs_dfft``, ``prs_cfar``
     - 5
   * - ``MAX_BEAMS``
     - 256 (``BEAM_MAX``)
     - 2, 4, 8, 16, 32, 64, 128 or 256
     - ``prs_angle``
     - 16
   * - ``MAX_DETS``
     - 1,024 (``DET_MAX``)
     - 1 to 1,024
     - ``prs_cfar`` (detection count of a frame)
     - 1,024
   * - ``MAC_LANES``
     - 32
     - 2, 4, 8, 16 or 32
     - ``prs_angle``
     - 2

The reduced values are those of the layouts at reduced size and of the
gate-level netlist, and ``make test-top-reduced`` runs the block built with
them. ``prs_dfe``, ``prs_ingress``, ``prs_cube_wr``, ``prs_post``,
``prs_axi`` and ``prs_safe_regs`` keep their product size in every build.
At the reduced values the large units are still far above the 40,000 cells
of a layout run (see the known issues).

Framing
-------

The core side of ``prs_ingress`` checks the stream against the profile of the
open frame. Let *R* be the range size, *D* the decimation factor and *Nc* the
chirps per frame. A chirp holds exactly *R* x *D* sample instants (2 *R* *D*
beats). A frame is open from its frame-start beat until the chirp-end beat of
chirp *Nc* - 1, when it closes with status good.

.. list-table::
   :header-rows: 1

   * - Check
     - Reason
   * - the group bit differs from the expected group (beats alternate 0, 1
       starting at group 0 after chirp start)
     - ``GROUP_ORDER``
   * - chirp start on a beat other than the first beat of a chirp, or a beat
       without chirp start where a chirp must begin
     - ``CHIRP_START``
   * - chirp end missing on the last beat of a chirp, or chirp end on a
       group-0 beat
     - ``CHIRP_END``
   * - chirp end on a group-1 beat before instant *R* *D* - 1
     - ``SAMPLE_COUNT``
   * - frame start while the open frame is between chirps and has fewer than
       *Nc* chirps
     - ``CHIRP_COUNT``
   * - frame start while a chirp of the open frame is in progress
     - ``FRAME_START``

A failed check aborts the open frame: its end marker carries status aborted
and the reason, the error is logged as minor, and the following beats are
discarded up to the next frame start. A frame-start beat that reveals an error
opens the next frame. Beats outside an open frame without frame start are
discarded, and when they follow a good frame the first one logs
``CHIRP_COUNT`` as minor without changing that frame.

Chirp timeout
   With ``chirp_timeout`` not 0, ``prs_seq`` counts core cycles from each chirp
   start to its chirp end, and from each chirp end to the next chirp start of
   the same frame. A count above ``chirp_timeout`` aborts the frame with
   ``CHIRP_TIMEOUT``, and the ingress discards to the next frame start.

Frames and tags
---------------

With ``CTRL.ENABLE`` set, every accepted frame-start beat is given the next
frame number (16 bits, from 0 after core reset, wrapping). Each frame number
produces exactly one frame record in the ring, or is counted in a later
record as unrecorded.

``CTRL.ENABLE`` is sampled when a frame-start beat is taken on the core side.
Clearing it stops neither the open frame nor the frames being processed,
which run to their records. A frame-start beat taken while it is 0 gets no
number, and it and the beats after it are discarded up to the next frame
start without an error. It still ends an open frame as a framing error
(``CHIRP_COUNT`` or ``FRAME_START``).

The frame takes its profile slot when ``prs_seq`` takes its start request
(see Frame start). If a slot is armed and its start condition holds (see
Commit), that slot becomes the running slot and the frame uses it. Otherwise
the frame uses the running slot. With no running slot the frame is dropped
with reason ``NO_SLOT`` and recorded with slot 0. The frame is also given a
cube half: the half that is free, half 0 first when both are. With no free
half it is dropped with reason ``NO_HALF``. A dropped frame's beats are
discarded, and it produces a frame record with status dropped and no
detections.

Every sample, transfer and memory request carries the tag (slot, frame). A
unit loads its parameters when the tag changes at its own input, so frame *N*
is processed entirely with the profile it took at its start while frame *N*
+ 1 enters on another.

Frame status values: 0 good, 1 aborted, 2 truncated (detections were
dropped), 3 dropped.

Frame start
~~~~~~~~~~~

A frame-start beat passes three steps after the port accepts it:

1. The beat crosses the FIFO. Its write pointer passes two synchronizer
   flops, so the core side can take the beat at the earliest in the cycle
   after the third core clock edge that follows the ingress clock edge at
   which the port accepted it. It is taken later while the beats ahead of it
   are still being handled, one beat every two core cycles at most, and
   while an abort or ingress reset of the open frame is being closed.
2. The core side takes the beat. ``CTRL.ENABLE`` is sampled and the frame
   number is given in this cycle, and any open frame is ended.
3. Two cycles later, or three when an open frame is ended first, the start
   request reaches ``prs_seq``. It takes the request in that cycle, or in
   the first cycle in which no frame abort is being recorded or broadcast,
   no more than one error report of ``prs_seq`` is queued and its frame
   table of 16 entries is not full. In that cycle the frame takes its slot
   and half, or is dropped.

The cycles of steps 2 and 3 are not visible at the ports. What is visible is the result:
STATUS bits 31:16 change in the cycle after ``prs_seq`` takes the start, and
so do SLOT_STATE, the running slot in STATUS and COMMIT_STATUS when an armed
slot takes effect. FRAME_COUNT follows one cycle later. A host can rely on
the following:

* A CTRL write whose access phase ends before the ingress clock edge at
  which the port accepts the frame-start beat applies to that frame start.
  So does a slot whose arming a COMMIT_STATUS read has shown before that
  edge.
* A CTRL write or an arming that comes after that edge can apply to that
  frame start or only to the next one. Either way the frame start is
  numbered and processed whole or discarded whole, and COMMIT_STATUS names
  the frame that took an armed slot.

A host that must know which profile a frame uses commits with ``AT_FRAME``
(see Commit) and changes ``CTRL.ENABLE`` only between frames.

Frame timing rule
~~~~~~~~~~~~~~~~~

Two cube halves mean frame *N* + 2 can start capture only after frame *N*
has released its half. A frame releases its half when ``prs_post`` has
closed it (with or without a record), no burst of the frame is in flight
and no request of it was offered in the cycle before. An aborted frame
releases its half once nothing of it is offered or in flight and the half
state has shown the abort long enough for every unit to stop (see Cube half
state). The processing time of a frame, from the last sample of its last
chirp to its release, is at most

   *T* = *T*\ :sub:`drain` + *T*\ :sub:`dop` + *T*\ :sub:`cfar` + *T*\ :sub:`beam`

.. list-table::
   :header-rows: 1

   * - Term
     - Cycles
   * - *T*\ :sub:`drain`, capture pipeline and last write responses
     - 4 *R* + 6,200
   * - *T*\ :sub:`dop`, Doppler FFTs
     - max(*R* x *C* x *N*\ :sub:`d` / 4 + 200 x *R* / 4,
       *C* x *N*\ :sub:`d` + *R* x *C* x *N*\ :sub:`d` / 8 / *B*\ :sub:`w`)
   * - *T*\ :sub:`cfar`
     - (*g*\ :sub:`r` + *t*\ :sub:`r` + 2) x *N*\ :sub:`d` x max(4, *C* / 4)
   * - *T*\ :sub:`beam`
     - ceil(*n*\ :sub:`det` / 32 + 1) x (max(*beams* x *V*, *G*) + 300)

*C* is the number of cube channels (16 in DDM), *V* the number of virtual
channels, *G* the gather time of a batch, *N*\ :sub:`d` the Doppler size (in
DDM too, although the CFAR window runs on lines of *W* cells), *D*' the
decimation of the frame captured next and *B*\ :sub:`w` the write-back rate
in beats per cycle.

*B*\ :sub:`w` is 0.5 with no capture running. While a frame is being
captured, the write-back shares the 16 write IDs with the capture tiles. At
the 300 ns latency and 20 % stall of the reference system, a 16-beat burst
holds its ID for about 200 cycles (173 cycles of latency after its last beat,
20 cycles for its data at 0.8 beats per cycle, and a few cycles in the
queues). The range FFT unloads each chirp at 0.5 beats per cycle, which takes
0.56 / *D*' of the time at the full input rate. During that unload the 8-beat
capture tiles hold about 12.5 IDs and leave 3.5 to the write-back. With *L* =
``dfft_capture_limit``, the write-back therefore holds on average

   *n*\ :sub:`w` = *L* - 0.56 x max(0, *L* - 3.5) / *D*'

IDs, and *B*\ :sub:`w` = *n*\ :sub:`w` x 16 / 200 while a frame is being
captured. At the reset value *L* = 6 and *D*' = 1 this is 0.37 beats per
cycle, so the Doppler FFTs of a frame captured alongside are paced by the
write-back. The write-back starts only after the first range group has been
transformed, which takes *C* x *N*\ :sub:`d` cycles.

A batch of 32 detections gathers 2 ``n_tx`` beats per detection in *b*
bursts, while the batch before it computes: *b* = ``n_tx`` bursts of 2 beats
in DDM, and *b* = ceil(``n_tx`` / 8) in TDM, plus one where the channels of a
detection cross a 4 KB boundary. With *n*\ :sub:`g` gather reads in flight at
the reference system's latency, *G* is about max(64 ``n_tx``, 32 *b* x 175 /
*n*\ :sub:`g`) cycles, which is 350 ``n_tx`` in DDM with all 16 read IDs. The
gather therefore sets the pace of DDM profiles, and of TDM profiles with one
transmitter, that have fewer than 22 beams.

The host keeps the start of frame *N* + 2 later than the release of
frame *N*, which is the end of capture of frame *N* plus *T* when frame *N* +
1 is captured during the whole of *T*. A frame whose capture ends before the
frame ahead of it has released its half waits for that release, so its *T*
counts from there. Frames that break the rule are dropped with ``NO_HALF``,
never silently.

The rule is that of the product. A block built with smaller size parameters
(see Size parameters) gives the same results, but can take longer than *T*.

Commit
------

The shadow RAM holds four slot images of 2,048 32-bit words. The host writes
an image through the shadow window, then writes ``COMMIT_CRC``, optionally
``COMMIT_FRAME``, and finally ``COMMIT`` with the slot number. The ``COMMIT``
write takes ``COMMIT_CRC`` and ``COMMIT_FRAME`` as they are in its access
phase, so later writes of them affect only later commits. Its request reaches
``prs_seq`` in the cycle after the access phase, and the rules below that
speak of the request cycle mean that cycle.

A commit is accepted only for a slot in state IDLE while no other slot is in
CHECKING, LOADING or ARMED. Otherwise it is rejected with ``COMMIT_BUSY``
when the named slot is not IDLE, else with ``COMMIT_PENDING``. With
``COMMIT_FRAME.AT_FRAME`` set, a frame number earlier than the next frame
number (modulo 2\ :sup:`16`, by the sign of the 16-bit difference) is rejected
with ``COMMIT_FRAME``. A request is checked against the slot states as they
are at the start of the request cycle. Only a frame start in the request
cycle is ordered ahead of it (see below). A request in the cycle in which the
check or load of another commit ends is therefore rejected with
``COMMIT_PENDING``, or ``COMMIT_BUSY`` when it names that slot, and a request
naming a superseded slot is rejected with ``COMMIT_BUSY`` until SLOT_STATE
has shown the slot IDLE.

An accepted commit moves the slot to CHECKING. ``prs_seq`` reads the whole
image, one word per cycle, computes its CRC and checks every parameter range
and the cube footprint. It then reads the steering matrix from SoC memory and
checks its CRC against word ``STEER_CRC``. The commit is rejected on the
first failed check, in this order: ``COMMIT_ECC`` (a double-bit error in the
image), ``COMMIT_CRC``, ``COMMIT_RANGE``, ``COMMIT_FOOT``, ``COMMIT_STEER``.
The matrix passes through a reorder buffer of 128 beats (``STEER_REO``). An
uncorrectable read of that buffer rejects the commit with ``COMMIT_ECC``
instead of ``COMMIT_STEER``, also when the matrix has an error response or a
CRC mismatch.
A passed commit moves the slot to LOADING, copies its tables into the units'
working RAMs over the configuration bus, and moves it to ARMED. The image scan
reads one word per cycle and the table load copies 992 words. The steering
matrix is read with up to eight 16-beat bursts in flight, returned beats may
arrive in any order, and the CRC takes one beat (eight words) per cycle in
address order, so the matrix check takes about one cycle per beat, or one
round trip of the memory per 128 beats where that is longer, plus the
latency. An error response to one of these reads rejects the commit with
``COMMIT_STEER``. It is counted in AXI_ERRORS and aborts no frame.
These reads carry in ``ARUSER`` the named slot and the frame number *N* +
32,768 (modulo 2\ :sup:`16`), where *N* is the next frame number (STATUS bits
31:16) in the cycle the image checks pass. No frame in flight has that
number, and an error response to one of the reads is logged as ``AXI_RESP``
with it.

An armed slot becomes ACTIVE, the running slot, at the first frame start
after arming, or with ``AT_FRAME`` at the frame start whose number is
``COMMIT_FRAME``. ``COMMIT_FRAME`` is checked against the next frame number
when the ``COMMIT`` write arrives, after the busy and pending checks, and
again when loading ends: a number that has passed by then rejects the commit
with ``COMMIT_FRAME``, and so does the number of a frame that starts in the
cycle loading ends, because that frame takes the slot that ran before. A
front end that switches its waveform at that frame therefore never runs a
frame with the wrong profile, and the host can wait for ``COMMIT_STATUS``
armed before it switches the front end. The slot that was running is then
superseded and returns to IDLE when its count of frames in flight reaches
zero. A frame is in flight from its start until ``prs_post`` closes it.

An armed slot also takes effect at a frame start that is then dropped with
``NO_HALF``, and that frame is the first to use it. A frame that has taken
an armed slot keeps it whether it is dropped at its start or aborted later.
The slot stays ACTIVE as the running slot, and ``COMMIT_STATUS`` keeps that
frame's number. The slot named by an accepted ``COMMIT`` write leaves IDLE in
the second cycle after the write's access phase, before another APB access
phase can begin, so every later shadow write to it is refused until it is
IDLE again. A commit changes no
half and an abort changes no slot, so a commit request and an abort in one
cycle are handled as if each were alone. The aborted frame stays in flight
for its slot until ``prs_post`` closes it.

A rejected commit changes no slot, neither the running one, the armed one,
nor the one named. It sets ``COMMIT_STATUS`` to rejected with the reason,
raises ``IRQ_STATUS.PROFILE`` and ``IRQ_STATUS.ERROR``, and logs the reason as
minor. Arming and taking effect also raise ``IRQ_STATUS.PROFILE``.

``COMMIT_STATUS`` describes the last accepted or rejected commit: busy while
CHECKING or LOADING, armed, active with the number of the first frame that
used it, or rejected. It always shows the latest of these events, so an
armed slot taking effect replaces the rejection of a later request. A read
that follows the ``COMMIT`` write shows the result of its request, busy
while the check and load run, unless a later event has replaced it. When a
request meets the end of another commit's check or load, ``COMMIT_STATUS``
shows the request's rejection, every rejection among them is logged and
``IRQ_STATUS.PROFILE`` is set once. A frame start in the request cycle is
ordered ahead of the request: the frame takes the slot that was armed or
running before it, and an armed slot that this frame takes no longer counts
as pending, so a request for an IDLE slot in that cycle is accepted.

.. list-table:: COMMIT_STATUS fields by result
   :header-rows: 1

   * - Result
     - Reason
     - Slot
     - Frame valid
     - Frame
   * - none (after reset)
     - 0
     - 0
     - 0
     - 0
   * - busy
     - 0
     - the slot named
     - 0
     - 0
   * - armed
     - 0
     - the slot named
     - 0
     - ``COMMIT_FRAME`` bits 15:0 with ``AT_FRAME``, else 0
   * - active
     - 0
     - the slot named
     - 1
     - the first frame that used the slot
   * - rejected
     - the reason code
     - the slot named
     - 0
     - 0

COMMIT_STATUS shows each event from the cycle after it. The result of the
request (busy, or a rejection at the request) therefore reads from the
second cycle after the access phase of the ``COMMIT`` write, together with
the slot leaving IDLE in SLOT_STATE. A rejection after the image checks
(``COMMIT_ECC``, ``COMMIT_CRC``, ``COMMIT_RANGE`` or ``COMMIT_FOOT``) reads
from the 2,061st cycle after that access phase, one cycle later for every
table repair read, of any slot, during the scan, because repairs go ahead of
the scan on the shadow RAMs. The other results depend on the memory. A
``COMMIT_STEER`` rejection, or the pass of the matrix check, follows the
matrix reads, ARMED follows the table load of 992 words, and active reads in
the same cycle as the new STATUS bits 31:16 of the frame that takes the slot
(see Frame start).

A superseded slot returns to IDLE when its count of frames in flight reaches
zero. It shows ACTIVE until then, so more than one slot can show ACTIVE, and
STATUS bits 6:5 name the running slot. SLOT_STATE shows a superseded slot
IDLE from the second cycle after the FRAMES_* step of its last frame, or,
when no frame of it is still in flight as the new slot takes effect, from
the cycle after SLOT_STATE shows the new slot ACTIVE.

CRC
~~~

The seal is CRC-32 with polynomial 0x04C11DB7, reflected input and output,
initial value 0xFFFFFFFF and final XOR 0xFFFFFFFF (the CRC of zlib). It runs
over the 2,048 image words in address order, each word as four bytes, least
significant byte first. The steering-matrix CRC is the same function over its
*beams* x *V* words in address order.

Slot image
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Words
     - Content
   * - 0 to 10
     - scalar parameters, below
   * - 11 to 63
     - reserved, write 0, not checked
   * - 64 to 575
     - range window, 1,024 coefficients, entry *n* in word 64 + *n* / 2,
       even *n* in the low half
   * - 576 to 831
     - Doppler window, 512 coefficients packed the same way
   * - 832 to 1,023
     - calibration gains, one complex gain per virtual channel *v* in word
       832 + *v*, I in the low half and Q in the high half
   * - 1,024 to 1,039
     - I/Q correction of receiver *k* in word 1,024 + *k*: *a* in the low
       half, *b* in the high half
   * - 1,040 to 1,055
     - DDM band table, the Doppler shift of transmitter *t* in bins in
       word 1,040 + *t*, bits 8:0, for *t* < ``n_tx`` (bits 31:9, words
       for *t* >= ``n_tx`` and all words in TDM are not checked)
   * - 1,056 to 2,047
     - reserved, write 0, not checked

.. list-table:: Scalar words
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Legal values
   * - 0 CAPTURE
     - 3:0
     - ``range_log2``, *R* = 2\ :sup:`range_log2`
     - 7 to 10
   * -
     - 5:4
     - ``dec``, *D* = 1, 2, 4 for 0, 1, 2
     - 0 to 2
   * -
     - 8
     - ``mimo``, 0 TDM, 1 DDM
     - 0 or 1
   * -
     - 15:12
     - ``n_tx``
     - 1 to 12
   * -
     - 25:16
     - ``loops`` *L*
     - *N*\ :sub:`d` / 2 < *L* <= *N*\ :sub:`d`
   * - 1 DFE
     - 3:0
     - ``dc_shift``, 0 bypasses the notch
     - any
   * -
     - 7:4
     - ``blank_len``
     - 0 to 7
   * -
     - 31:16
     - ``blank_thresh``, 0 disables blanking
     - any
   * - 2 TIMING
     - 23:0
     - ``chirp_timeout`` in core cycles, 0 disables
     - any
   * - 3 WATCHDOG
     - 31:0
     - ``frame_watchdog`` in core cycles, 0 disables
     - any
   * - 4 DOPPLER
     - 3:0
     - ``dop_log2``, *N*\ :sub:`d` = 2\ :sup:`dop_log2`
     - 5 to 9
   * -
     - 7:4
     - ``dop_shift``
     - any
   * -
     - 10:8
     - ``bands_log2``, *K* = 2\ :sup:`bands_log2` bands (DDM)
     - DDM: 1 to 4 with *K* > ``n_tx``; TDM: any, ignored
   * - 5 CFAR0
     - 1:0
     - ``cfar_mode``: 0 CA, 1 GO, 2 SO, 3 OS
     - any
   * -
     - 3:2
     - ``cfar_comb``: 0 max, 1 min, 2 mean, 3 range arm only
     - any
   * -
     - 6:4
     - ``rg_guard`` *g*\ :sub:`r`
     - 0 to 4
   * -
     - 9:8
     - ``rg_train_log2``, *t*\ :sub:`r` = 2\ :sup:`rg_train_log2`
     - 1 to 3
   * -
     - 14:12
     - ``dp_guard`` *g*\ :sub:`d`
     - 0 to 4
   * -
     - 18:16
     - ``dp_train_log2``, *t*\ :sub:`d` = 2\ :sup:`dp_train_log2`
     - 1 to 4
   * -
     - 23:20
     - ``os_k_range``
     - 1 to 2 *t*\ :sub:`r`, at most 15 (OS only)
   * -
     - 28:24
     - ``os_k_dop``
     - 1 to 2 *t*\ :sub:`d`, at most 31 (OS only)
   * -
     - 31
     - ``policy``, 0 STALL, 1 DROP
     - any
   * - 6 CFAR1
     - 15:0
     - ``alpha``, threshold factor, unsigned 8.8
     - any
   * -
     - 19:16
     - ``int_shift``
     - 0 to 8
   * -
     - 30:20
     - ``max_dets``
     - 1 to 1,024
   * - 7 ANGLE
     - 8:0
     - ``n_az``
     - 1 to 256
   * -
     - 24:16
     - ``n_el``
     - 1 to 256, ``n_az`` x ``n_el`` <= 256
   * -
     - 31:28
     - ``beam_shift``
     - any
   * - 8 STEER_LO
     - 31:0
     - steering matrix base, bits 31:0
     - bits 11:0 zero
   * - 9 STEER_HI
     - 7:0
     - steering matrix base, bits 39:32
     - any
   * - 10 STEER_CRC
     - 31:0
     - CRC of the steering matrix
     - any

Derived values:

.. list-table::
   :header-rows: 1

   * - Value
     - TDM
     - DDM
   * - chirps per frame *N*\ :sub:`c`
     - ``n_tx`` x *L*
     - *L*
   * - cube channels *C* (Doppler FFTs per range bin)
     - 16 x ``n_tx``
     - 16
   * - virtual channels *V* (gathered per detection)
     - 16 x ``n_tx``
     - 16 x ``n_tx``
   * - CFAR line length *N*\ :sub:`l`
     - *N*\ :sub:`d`
     - *W* = *N*\ :sub:`d` / *K*

and *beams* = ``n_az`` x ``n_el``. Further range checks: *R* x
*N*\ :sub:`c` <= 262,144; *C* x *N*\ :sub:`d` <= 8,192; the Doppler arm
must not reach round the line it runs on, 2 (*g*\ :sub:`d` +
*t*\ :sub:`d`) + 1 <= *N*\ :sub:`l`. In DDM the band table entries
*s*\ :sub:`t` of the ``n_tx`` transmitters must each be below
*N*\ :sub:`d`, be multiples of *W* and be distinct. A failed check rejects
the commit with ``COMMIT_RANGE``.

A block built with smaller size parameters (see Size parameters) also
rejects with ``COMMIT_RANGE`` a profile whose ``range_log2`` is above
``MAX_RANGE_LOG2``, whose ``dop_log2`` is above ``MAX_DOP_LOG2``, whose
*beams* are more than ``MAX_BEAMS`` or whose ``max_dets`` is above
``MAX_DETS``. At the default sizes these checks are those of the tables
above.

Footprint check: the half must hold the range cube, the exponent table and
the range-Doppler cube, *F* = *R* *N*\ :sub:`c` x 64 + ceil4K(*N*\ :sub:`c`) +
*R* *N*\ :sub:`d` *C* x 4 <= ``HALF_SIZE``.

Memory layouts
--------------

Within a cube half at base *H* (4 KB aligned):

.. list-table::
   :header-rows: 1

   * - Region
     - Offset from *H*
     - Layout
   * - range cube
     - 0
     - sample (*r*, *c*, *rx*) at ((*r* div 4) *N*\ :sub:`c` + *c*) x 256 +
       (*r* mod 4) x 64 + *rx* x 4. A tile is one 8-beat burst.
   * - chirp exponents
     - *E* = *R* *N*\ :sub:`c` x 64
     - byte *c* holds the exponent of chirp *c*, bits 7:4 zero
   * - range-Doppler cube
     - *E* + ceil4K(*N*\ :sub:`c`)
     - sample (*r*, *d*, *v*) at (*r* *N*\ :sub:`d` + *d*) *C* x 4 + *v* x 4

Samples are 32 bits, I in bits 15:0 and Q in bits 31:16. Chirp *c* of a TDM
frame is loop *c* div ``n_tx`` of transmitter *t* = *c* mod ``n_tx``, and
cube channel *v* = 16 *t* + *rx*. Chirp *c* of a DDM frame is loop *c*, every
transmitter sends on it, and cube channel *v* = *rx*. Doppler bin *d* is stored in natural
order 0 to *N*\ :sub:`d` - 1; its signed value is *d* - *N*\ :sub:`d` for *d*
>= *N*\ :sub:`d` / 2.

The steering matrix at its slot's base holds row *b* = *el* x ``n_az`` + *az*
for each beam, with *V* words per row: coefficient (*b*, *v*) at word *b* *V*
+ *v* for virtual channel *v* = 16 *t* + *rx*, I in bits 15:0 and Q in bits
31:16.

Detection ring
~~~~~~~~~~~~~~

The ring is ``RING_SIZE`` records of 32 bytes at ``RING_BASE``. ``RING_HEAD``
and ``RING_TAIL`` each hold a record index and a wrap bit that toggles at
every pass. The ring is empty when both are equal and full when the indices
are equal and the wrap bits differ. The block owns the head and the host the
tail. Unread records are head minus tail.

For each frame in frame-number order, ``prs_post`` reserves one record for the
frame record, writes the detection records after it as they come, writes the
frame record last, and publishes the new head only after every write of the
frame has its response. Space is checked when each record is reserved,
against the ``RING_TAIL`` value of the cycle before, so a tail written in the
access phase of cycle *t* counts for reservations from cycle *t* + 2, and a
reservation in cycle *t* + 1 or earlier uses the old tail. Each reservation
uses one tail value, old or new. A detection that does not fit is dropped and
counted, and the frame record carries the ring-overflow flag. When even the
frame record does not fit, the frame is closed without a record and counted.
The next frame record written carries that count and the first frame number
that got no record. ``prs_post`` never waits for ring space.

A RING_TAIL write is refused with ``PSLVERR`` and the register keeps its
value, with nothing logged (as for a refused RING_SIZE write), when the
written index is at or above RING_SIZE or when the written tail lies past the
head. With *S* the ring size, a position is *p* = wrap x *S* + index, modulo
2 *S*. Counting forward from the current tail, the written tail must not lie
beyond the head:

   (*p*\ :sub:`new` - *p*\ :sub:`tail`) mod 2 *S* <= (*p*\ :sub:`head` - *p*\ :sub:`tail`) mod 2 *S*

A write equal to the current tail or to the head is legal. The head compared
is the value that RING_HEAD holds in the setup-phase cycle of the write (the
cycle with ``apb_psel`` high and ``apb_penable`` low). The tail and
RING_SIZE are those of the same cycle, and no other access can change them
before the access phase. The head can move on before the access phase
completes, but it only moves forward and never passes the tail, so a tail
that is legal against an earlier head stays legal. A write whose setup phase
falls before the core logic leaves reset is checked in the first cycle of its
access phase, against the head of that cycle, and completes one cycle later.
Bits 30:20 of the written value are ignored.

A RING_THRESH above RING_SIZE is accepted and is never reached, so
``irq_ring`` stays low.

The cycle of a reservation is not visible at the ports. The frame record is
reserved when the frame's start marker reaches ``prs_post``, and each
detection record when the detection does. The start marker of a frame that
holds a cube half and is not aborted reaches ``prs_post`` only after the
frame's capture is done, which is after its last chirp-end beat has been
accepted at the port, so a tail written before that beat is offered counts
for every record of the frame. The start marker of a dropped or aborted frame
can reach ``prs_post`` as soon as the frames ahead of it are closed. A tail
write that races a reservation gives one of two whole outcomes: the record is
written against the new tail, or it is dropped or counted as unrecorded
against the old one.

A frame aborted after some of its detection records were written gets a
frame record with status aborted and a detection count of zero, and the head
moves to just past that frame record. Detection records already written stay
in memory beyond the head and are overwritten by later frames. An abort that
arrives after the frame record was written, but before the head is published,
makes ``prs_post`` write the frame record again with status aborted. The
second write is issued only after the first one has its response, because
AXI does not order writes with different IDs, and the head is published after
the second response. An uncorrectable error in the record buffer of
``prs_post`` aborts the frame being written with ``ECC_DATA``, and an error
response to a ring write aborts it with ``AXI_RESP``. An abort that arrives
after ``prs_post`` has closed the frame changes nothing in the ring.

A ring write whose beat was read uncorrectable, from the record buffer of
``prs_post`` or from the write buffer of ``prs_axi`` (its response is then
marked poisoned, see ECC and error injection), has reached memory with
corrupt data. A poisoned response to a burst of the frame being written
aborts the frame with ``ECC_DATA`` in ``prs_post``, as a record buffer error
does, unless the frame is already aborted, and the first reason is kept. A
frame record written this way, first or again, is never published.
``prs_post`` writes it again from new words of both buffers once that write
has its response, and publishes the head only after the response of a
record write that was read correctly from both. The record written again
has status aborted (dropped for a dropped frame), the first reason and no
detections, so the frame is closed without asking ``prs_seq``. For example,
a frame record whose first write is answered with SLVERR is written again
as aborted with ``AXI_RESP``, and when that second beat is read
uncorrectable in ``prs_axi`` the record is written a third time, still with
``AXI_RESP``. Nothing bounds the number of writes. While every new buffer
word that a record write reads fails, the record is written again and the
frame is not closed, and every failing read counts in ECC_UNCORR_COUNT.

A frame record written as good is published only when ``prs_seq`` grants
the close. Once the record write has its response, ``prs_post`` asks
``prs_seq`` to close the frame and holds the head until the answer. ``prs_seq``
grants the close when the frame's half is not aborted, no abort of the frame
is presented to its frame logic in that cycle, no burst of the frame has
been in flight for two cycles, and no request of the frame was offered to
``prs_axi`` in the cycle before. ``prs_seq`` registers the valid and frame of
every read and write request port once on entry, as it does the ask, so a
request offered in the cycle of the ask or earlier and not yet taken holds
the grant. From the grant on, aborts of the frame are logged only. When the
half is aborted, ``prs_seq`` refuses with the recorded reason, and
``prs_post`` writes the frame record again with status aborted as above.
Because a burst of the frame that is offered or in flight holds the grant,
an error response to any burst of the frame (a late Doppler write-back, for
example) reaches the record. A frame without a record and a frame whose
record is already written as aborted or dropped are closed without asking.

No unit offers a request of a frame after ``prs_post`` has asked for its
close, because each unit passes a frame on only after every burst of it has
its response:

.. list-table:: Last bursts of a frame
   :header-rows: 1

   * - Unit
     - Bursts
     - Passed on after
   * - ``prs_cube_wr``
     - capture tiles, chirp exponents
     - the capture done report waits for the end marker and for the
       response to every burst queued for the frame, and ``prs_seq`` issues
       the Doppler job of a good frame only after that report
   * - ``prs_dfft``
     - Doppler reads, write-backs
     - the end marker leaves once the reader has no request offered or
       outstanding and every write-back has been offered and answered
   * - ``prs_angle``
     - gathers, steering reads
     - the end marker is taken only when no gather is offered or
       outstanding, and leaves after every batch of the frame, whose
       steering stream ends only once every beat it requested has landed
   * - ``prs_post``
     - ring writes
     - the ask is made once the ring writer has nothing queued or
       outstanding, and no ring write is queued while the answer is awaited

.. list-table:: Frame record
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - type 0xF1
   * -
     - 9:8
     - frame status
   * -
     - 31:16
     - frame number
   * - 1
     - 1:0
     - slot
   * -
     - 12:8
     - reason (abort or drop, or ``NONE``)
   * -
     - 26:16
     - detection records that follow
   * - 2
     - 15:0
     - detections dropped for every cause (``max_dets``, detection FIFO,
       ring)
   * -
     - 16
     - ring overflow
   * -
     - 17
     - detection FIFO overflow (policy DROP)
   * -
     - 18
     - over ``max_dets``
   * - 3
     - 15:0
     - frames without a record since the last frame record
   * -
     - 31:16
     - first frame number without a record (0 when none)
   * - 4
     - 23:0
     - samples at full scale in the frame (I or Q at -32,768 or 32,767)
   * - 5
     - 23:0
     - samples attenuated by blanking in the frame
   * - 6
     - 3:0
     - largest chirp exponent of the frame
   * - 7
     - 31:0
     - 0

.. list-table:: Detection record
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 7:0
     - type 0xD1
   * -
     - 31:16
     - frame number
   * - 1
     - 9:0
     - range bin *r*
   * -
     - 24:16
     - Doppler bin *d* (natural index, in DDM the bin found by the band
       search)
   * - 2
     - 15:0
     - range offset, signed, 1/256 bin
   * -
     - 31:16
     - Doppler offset, signed, 1/256 bin
   * - 3
     - 7:0
     - azimuth index
   * -
     - 15:8
     - elevation index
   * -
     - 19:16
     - band shift (DDM, else 0)
   * - 4
     - 15:0
     - azimuth offset, signed, 1/256 beam
   * -
     - 31:16
     - elevation offset, signed, 1/256 beam
   * - 5
     - 31:0
     - cell power *M*
   * - 6
     - 31:0
     - noise estimate *Z*
   * - 7
     - 15:0
     - magnitude of the peak beam
   * -
     - 31:16
     - phase of the peak beam, 2\ :sup:`16` = one turn

Unused bits of both records are 0. Words 4 to 6 of the frame record of an
aborted or dropped frame are 0. A frame that lost detections to the ring has
status truncated. Word 0 is the least significant 32 bits of
the beat.

Signal processing
-----------------

Notation: sat16(*x*) clamps to -32,768 to 32,767. rnd(*x*, *s*) is
(*x* + 2\ :sup:`s-1`) >> *s* with an arithmetic shift for *s* > 0, and *x*
for *s* = 0. Complex operations apply to I and Q alike unless written out.
Every step is exact integer arithmetic as written. No saturation happens
where none is written, and the widths in the RTL are chosen so that none is
needed.

Digital front end
~~~~~~~~~~~~~~~~~

Each receiver channel is processed on its own, in this order. Filter state
is per channel.

Blanking
   A sample is hit when ``blank_thresh`` is not 0 and \|I\| or \|Q\| is at
   least ``blank_thresh``. For sample *n* of a chirp, *k* is the distance to
   the nearest hit of the same chirp and channel. With *k* <= ``blank_len``
   the sample is scaled by *G* = 4,096 *k*, giving rnd(*x* *G*, 15); otherwise
   it passes unchanged. Blanking never reaches across a chirp boundary.
   Samples scaled this way, hits included, are counted per frame (frame
   record word 5). A
   sample with I or Q at -32,768 or 32,767 is counted before blanking (word
   4).

DC notch
   With ``dc_shift`` *s* = 0 the sample passes. Otherwise, with the 32-bit
   signed state *m* (per channel and per I and Q, cleared at frame start), the
   output is sat16(*x* - rnd(*m*, 16)), then
   *m* <- *m* + ((*x* x 2\ :sup:`16` - *m*) >> *s*), arithmetic shift. The
   state is carried across the chirps of a frame.

I/Q correction
   With *a* and *b* of the receiver from the I/Q table (signed, 2.14),
   I' = I and Q' = sat16(rnd(*a* Q + *b* I, 14)). *a* = 16,384, *b* = 0 is the
   identity.

Decimation
   *D* = 1 passes. *D* = 2 applies the polyphase filter *h*\ :sub:`p`, *D* =
   4 applies the half-band filter *h*\ :sub:`h` and then *h*\ :sub:`p`. A
   decimating filter *h* of *N* taps makes, from input *x* of one chirp,
   *y*\ [*m*] = sat16(rnd(sum over *k* of *h*\ [*k*] *x*\ [2\ *m* + 1 -
   *k*], 15)) with *x*\ [*n*] = 0 for *n* < 0, so a chirp of 2\ *M* inputs
   gives *M* outputs. The coefficients are in :ref:`dfe-coefficients`.

Each lane filters its four receivers in turn, from one delay line per filter
in which their samples are interleaved. A filter adds the two inputs of each
symmetric tap pair ahead of the product and computes only the outputs that
are kept, at odd input instants of the chirp and, for *h*\ :sub:`p` at *D* =
4, at input instants 4 *m* + 3. Every sum is kept at 32 bits, which holds any
sum of 16-bit inputs with these taps, so the result is exactly the formula
above. A chirp start does not clear the delay line. Inputs from before the
start are masked to 0 at the pre-add instead.

Range FFT
~~~~~~~~~

The *R* samples of each chirp and channel are windowed, *x*\ :sub:`w`\ [*n*]
= sat16(rnd(*x*\ [*n*] *w*\ [*n*], 15)) with *w* the range window entry *n*
(signed 1.15), and transformed by the radix-2\ :sup:`2` FFT below. The
result has components of at most 27 bits.

Chirps leave in the order in which they entered, whatever their sizes. The
time a chirp spends in ``prs_rfft`` is not fixed, because its results leave
as soon as its own samples are in, and only the bound given under Drain
applies.

The block-floating-point exponent of a chirp is the smallest *e* >= 0 with
\|component\| < 2\ :sup:`15+e` for every component of every bin of all 16
channels of the chirp. Each bin is written to the cube as
sat16(rnd(*X*, *e*)) and the exponent goes to the exponent table.

A block built with a smaller ``MAX_RANGE_LOG2`` (see Size parameters) runs
``prs_rfft`` at a reduced size. The parameter is the log2 of the unit's
largest chirp (7 to 10, default 10), and it changes neither its ports nor its
stream formats. A reduced unit holds the last ``MAX_RANGE_LOG2`` stages of
each pipeline and gives results with components of at most 17 +
``MAX_RANGE_LOG2`` bits, the same values as the full unit. It stores words
0 to 2\ :sup:`MAX_RANGE_LOG2 - 1` - 1 of each slot's range window and
ignores writes of later words, and its ECC reports keep the table address
of the full window. Its reorder buffer holds two chirps of its largest
size, as the full unit does. Profiles with a larger range size must not
reach it. The ``RFFT_DLY`` instances of the stages it lacks (stage *s* <
10 - ``MAX_RANGE_LOG2``) are absent and take no injection, and the other
instances keep their numbers, so at 128 points instances 5 *p* + 3 and 5
*p* + 4 remain.

FFT arithmetic
~~~~~~~~~~~~~~

Both FFTs use this decimation-in-frequency radix-2\ :sup:`2` algorithm on an
array *x* of *N* = 2\ :sup:`n` complex integers. Starting with *M* = *N*, and
while *M* >= 4, each block of *M* consecutive elements is processed for
*j* = 0 to *M*/4 - 1, with *a*\ :sub:`q` = *x*\ [*j* + *q* *M*/4]:

.. code-block:: text

   b0 = a0 + a2      b2 = a0 - a2
   b1 = a1 + a3      b3 = a1 - a3
   x[j]          = b0 + b1
   x[j +   M/4]  = tw(b0 - b1,        2j, M)
   x[j +   M/2]  = tw(b2 - j*b3,       j, M)
   x[j + 3*M/4]  = tw(b2 + j*b3,      3j, M)

and then *M* becomes *M*/4. Here -*j* *b* means (b.Q, -b.I) and *j* *b*
means (-b.Q, b.I). When *n* is odd a last radix-2 stage follows on each pair,
*x*\ [2\ *i*] <- *x*\ [2\ *i*] + *x*\ [2\ *i* + 1] and *x*\ [2\ *i* + 1] <-
*x*\ [2\ *i*] - *x*\ [2\ *i* + 1] (both from the old values). The array then
holds *X*\ [*k*] at index bitrev\ :sub:`n`\ (*k*), and the output is put in
natural order.

The twiddle multiply tw(*y*, *p*, *M*) with *p* = 0 returns *y* unchanged.
Otherwise let *i* = *p* x 1,024 / *M* (an integer below 1,024 x 3/4), *c* =
round(32,768 cos(2 pi *i* / 1,024)) and *s* = round(32,768 sin(2 pi *i* /
1,024)), each clamped to 32,767, where round is to the nearest with halves
away from zero. Then

   tw.I = rnd(*y*.I *c* + *y*.Q *s*, 15),   tw.Q = rnd(*y*.Q *c* - *y*.I *s*, 15)

which multiplies by exp(-*j* 2 pi *p* / *M*). The same table serves both FFTs
because every *M* divides 1,024.

Doppler FFT
~~~~~~~~~~~

For range bin *r* and cube channel *v*, the Doppler input is the cube
sample of chirp *c* = *l* ``n_tx`` + *t* for loop *l* = 0 to *L* - 1 in TDM
(*v* = 16 *t* + *rx*), and of chirp *c* = *l* in DDM (*v* = *rx*). Each sample is aligned to the largest chirp exponent *e*\ :sub:`max` of
the frame, *y* = rnd(*x*, *e*\ :sub:`max` - *e*\ :sub:`c`), windowed with the
Doppler window, sat16(rnd(*y* *w*\ [*l*], 15)), and zero-padded from *L* to
*N*\ :sub:`d`. The FFT above gives *X*, and the range-Doppler cube holds
sat16(rnd(*X*, ``dop_shift``)). The least ``dop_shift`` that keeps a
full-scale target from saturating is the least with 2\ :sup:`15 + dop_shift`
above the sum of the window coefficients *w*\ [0] to *w*\ [*L* - 1], which is
at most ``dop_log2``.

CFAR
~~~~

The map cell of (*r*, *d*) is *M* = min(2\ :sup:`32` - 1, (sum over *v* of
I\ :sub:`v`\ :sup:`2` + Q\ :sub:`v`\ :sup:`2`) >> ``int_shift``) over the *C*
range-Doppler samples.

Each cell under test has two arms. The range arm has the leading side cells
*r* - *g*\ :sub:`r` - 1 down to *r* - *g*\ :sub:`r` - *t*\ :sub:`r` and the
trailing side *r* + *g*\ :sub:`r` + 1 up to *r* + *g*\ :sub:`r` +
*t*\ :sub:`r`, in the same Doppler bin. A side that would leave 0 to *R* - 1
is unavailable. The Doppler arm has the sides *d* -/+ (*g*\ :sub:`d` + 1) to
*d* -/+ (*g*\ :sub:`d` + *t*\ :sub:`d`), modulo *N*\ :sub:`d`, always
available. With side sums *S*\ :sub:`1` and *S*\ :sub:`2` over *t* cells, an
arm's estimate is:

.. list-table::
   :header-rows: 1

   * - Mode
     - Both sides
     - One side *S*
   * - CA
     - (*S*\ :sub:`1` + *S*\ :sub:`2`) >> (log2 *t* + 1)
     - *S* >> log2 *t*
   * - GO
     - max(*S*\ :sub:`1`, *S*\ :sub:`2`) >> log2 *t*
     - *S* >> log2 *t*
   * - SO
     - min(*S*\ :sub:`1`, *S*\ :sub:`2`) >> log2 *t*
     - *S* >> log2 *t*
   * - OS
     - the *k*-th smallest of the 2 *t* cells
     - the ((*k* + 1) >> 1)-th smallest of the *t* cells

with *k* = ``os_k_range`` or ``os_k_dop``. The noise estimate *Z* combines the
range estimate *Z*\ :sub:`r` and the Doppler estimate *Z*\ :sub:`d`: max, min,
(*Z*\ :sub:`r` + *Z*\ :sub:`d`) >> 1, or *Z*\ :sub:`r` alone.

A cell is a detection when *M* x 256 > ``alpha`` x *Z* and *M* is at least
every neighbour of its 3 x 3 neighbourhood (Doppler neighbours modulo
*N*\ :sub:`d`, range neighbours only inside the frame). Detections are
reported in order of increasing *r*, then increasing *d*. Each carries *M*,
*Z*, and the four neighbour cells *M*\ (*r* - 1, *d*), *M*\ (*r* + 1, *d*),
*M*\ (*r*, *d* - 1), *M*\ (*r*, *d* + 1), with 0 for a range neighbour
outside the frame.

DDM band fold and band search
   In DDM the front end multiplies the signal of transmitter *t* on chirp
   *l* by exp(*j* 2 pi *s*\ :sub:`t` *l* / *N*\ :sub:`d`), with
   *s*\ :sub:`t` from the band table, so a target of true Doppler bin *d*
   appears in every receiver at the bins (*d* + *s*\ :sub:`t`) mod
   *N*\ :sub:`d`, one in each of ``n_tx`` of the *K* bands of *W* bins.
   Transmitter *t* occupies band offset *b*\ :sub:`t` = *s*\ :sub:`t` /
   *W*. The map line of range bin *r* is folded into *W* cells,
   *F*\ (*r*, *u*) = min(2\ :sup:`32` - 1, sum over *k* = 0 to *K* - 1 of
   *M*\ (*r*, *u* + *k* *W*)), and everything above (arms, threshold, 3 x 3
   peak test and neighbour cells) runs on *F* with *N*\ :sub:`l` = *W* in
   place of *M* and *N*\ :sub:`d`. For a detection at (*r*, *u*) the band
   search evaluates, for every shift *q* = 0 to *K* - 1, the power left in
   the bands that no transmitter occupies under that shift,
   *E*\ (*q*) = sum of *M*\ (*r*, *u* + *k* *W*) over the bands *k* that
   equal no (*q* + *b*\ :sub:`t`) mod *K*, as an exact sum. The band shift
   is the *q* with the least *E*\ (*q*), the lowest such *q* on a tie. The
   detection reports the Doppler bin *d* = *u* + *q* *W* and the band shift
   *q*. *M* here is the unfolded map cell of the formula above. The cell
   power, noise estimate and neighbour cells that a DDM detection carries
   (and its detection record reports) are those of *F*. DDM detections are
   reported in order of increasing *r*, then increasing *u*.

Only the first ``max_dets`` detections of a frame that enter the detection
FIFO are kept. Later ones are dropped, counted and flagged (word 2 bit 18),
and the frame status becomes truncated. With policy DROP, a detection that
finds the 64-entry detection FIFO full is dropped, counted and flagged (bit
17), and the status becomes truncated. With policy STALL the FIFO holds back
the Doppler FFT and nothing is lost.

Beamforming
~~~~~~~~~~~

For each detection the *V* samples *x*\ :sub:`v` of virtual channel *v* =
16 *t* + *rx* are read from the range-Doppler cube: in TDM the sample (*r*,
*d*, *v*), in DDM the sample (*r*, (*d* + *s*\ :sub:`t`) mod *N*\ :sub:`d`,
*rx*) with *s*\ :sub:`t` from the band table.

TDM phase compensation
   In TDM each sample of transmitter *t* is rotated back by the phase that
   the detection's signed Doppler bin *d*\ :sub:`s` (*d* - *N*\ :sub:`d`
   for *d* >= *N*\ :sub:`d` / 2) accrues over *t* chirp slots, 2 pi
   *d*\ :sub:`s` *t* / (*N*\ :sub:`d` ``n_tx``). The phase index is *i* =
   rnd(*d*\ :sub:`s` *t* *Q*\ [``n_tx``], ``dop_log2`` + 6) mod 1,024
   with *Q*\ [*n*] = min(65,535, round(65,536 / *n*)), and the sample
   becomes *y*.I = sat16(rnd(*x*.I *c* + *x*.Q *s*, 15)), *y*.Q =
   sat16(rnd(*x*.Q *c* - *x*.I *s*, 15)), with *c* and *s* the twiddle
   values of *i* as defined under FFT arithmetic, here for every *i* from 0
   to 1,023. The sample passes unchanged (*y* = *x*) when *i* = 0, for
   transmitter 0 and in DDM.

Each *y*\ :sub:`v` is then calibrated with the gain *g*\ :sub:`v` (signed
2.14): *x'* = sat16(rnd(*y* *g*, 14)) as a complex product, I part *y*.I
*g*.I - *y*.Q *g*.Q and Q part *y*.I *g*.Q + *y*.Q *g*.I, each rounded and
saturated.

Each beam *b* forms *y*\ :sub:`b` = sum over the *V* virtual channels of
*a*\ :sub:`b,v` *x'*\ :sub:`v` (complex products, exact sum), then
*y'*\ :sub:`b` = sat16(rnd(*y*\ :sub:`b`, 15 + ``beam_shift``)) per component
and *P*\ :sub:`b` = *y'*.I\ :sup:`2` + *y'*.Q\ :sup:`2`. The peak beam is the
lowest *b* with the largest *P*\ :sub:`b`. Its azimuth index is *b* mod
``n_az`` and its elevation index *b* div ``n_az``. The neighbour powers are
those of the beams at azimuth -/+ 1 and elevation -/+ 1 of the same grid,
0 where the grid ends.

Post-processing
~~~~~~~~~~~~~~~

Magnitude and phase of *y'* of the peak beam come from a vectoring CORDIC on
20-bit signed values. Start with *X* = 4 *y'*.I, *Y* = 4 *y'*.Q, *Z* = 0; if
*X* < 0, set *X* = -*X*, *Y* = -*Y*, *Z* = 32,768. For *i* = 0 to 15: if *Y*
>= 0 then *X* <- *X* + (*Y* >> *i*), *Y* <- *Y* - (*X* >> *i*), *Z* <- *Z* +
*A*\ :sub:`i`, else *X* <- *X* - (*Y* >> *i*), *Y* <- *Y* + (*X* >> *i*), *Z*
<- *Z* - *A*\ :sub:`i`, all from the old values with arithmetic shifts, and
*Z* modulo 2\ :sup:`16`. *A*\ :sub:`i` = round(65,536 atan(2\ :sup:`-i`) / (2
pi)). The magnitude is *X* >> 3 and the phase is *Z*.

Each sub-bin offset comes from a parabola through three powers *P*\ :sub:`-`,
*P*\ :sub:`0`, *P*\ :sub:`+` (range: *M*\ (*r* -/+ 1, *d*); Doppler:
*M*\ (*r*, *d* -/+ 1); azimuth and elevation: the beam neighbours). With
*n* = *P*\ :sub:`+` - *P*\ :sub:`-` and *q* = 2 (2 *P*\ :sub:`0` -
*P*\ :sub:`-` - *P*\ :sub:`+`), the offset is 0 when *q* <= 0 and otherwise
sign(*n*) x min(128, floor(\|*n*\| x 256 / *q*)), in units of 1/256 bin.
Positive means towards the higher index.

Processing order
~~~~~~~~~~~~~~~~

Frames are processed and recorded in frame-number order. A frame is aborted
by a framing error, a chirp timeout, a capture overrun, an uncorrectable ECC
error in its data, an AXI error response on one of its bursts, a
steering-matrix CRC mismatch, or the frame watchdog. An aborted frame stops
issuing, its outstanding bursts complete and their data is discarded, its
frame record has status aborted, the reason and no detections, and the next
frame is processed normally.

Abort broadcast
   ``prs_seq`` takes the first abort of a frame and marks the frame's cube
   half aborted with the reason. In the next cycle it broadcasts the frame
   number and reason once on ``prs_abort_t``. Abort requests, ingress
   events, ECC reports and frame closes from other units are registered
   once on entry. The half state therefore shows such an abort two cycles
   after the unit presents it, and an abort and a close of one frame keep
   the order in which they were presented. ``prs_ingress``,
   ``prs_cube_wr``, ``prs_cfar`` and ``prs_post`` act on the broadcast for
   the frame they hold. ``prs_dfft`` and ``prs_angle`` follow the half state
   instead, because they must also see aborts of frames they have not
   started yet. An abort of a frame whose close ``prs_seq`` has granted, or
   of a frame that holds no cube half, is logged and changes no frame.

   When several aborts of one frame reach ``prs_seq`` in the same cycle, the
   half records the reason of the first in this order: ``WATCHDOG``,
   ``CHIRP_TIMEOUT``, ``AXI_RESP``, ``STEER_CRC``, the reason of
   ``prs_ingress`` (framing or ``INGRESS_RESET``), ``CAPTURE_OVR``, and the
   uncorrectable ECC reports in the unit order of the error log. A capture
   done with status aborted gives way to them. An abort presented in the
   cycle in which ``prs_seq`` would grant the close of the frame (see
   Detection ring) refuses the close, so the frame is recorded aborted with
   that reason. Every abort is logged.
   ``prs_post`` registers the broadcast on entry and acts on it one cycle
   after ``prs_seq`` sends it. It takes a broadcast abort ahead of an
   uncorrectable record-buffer read or a poisoned ring write response, and
   those ahead of a ring write error, when they name its frame in the cycle
   in which it acts on them. A response with both an error and the poison
   mark therefore aborts with ``ECC_DATA``.

   Every unit presents an abort request and its error report in the same
   cycle. This holds for the framing and ingress-reset aborts of
   ``prs_ingress``, ``CAPTURE_OVR`` of ``prs_cube_wr``, ``STEER_CRC`` of
   ``prs_angle``, ``AXI_RESP`` of ``prs_axi`` and the uncorrectable ECC
   reports of every unit. The frame logic takes such an abort one cycle
   after it is presented, and the error counts show it two cycles after
   that. Two of these aborts of one frame whose reports first show in the
   counts in the same cycle therefore met in one cycle, and otherwise the one
   shown first was recorded. ``prs_seq`` records its own ``CHIRP_TIMEOUT``
   and ``WATCHDOG`` aborts in the cycle they fire and presents their reports
   through its queue (see Error log), so the counts show them at least six
   cycles later.

Capture overrun
   A data beat or exponent beat that finds the beat buffer or the burst
   queue of ``prs_cube_wr`` full overflows, and the frame's remaining data is
   discarded. In the cycle after the first overflow of a frame,
   ``prs_cube_wr`` presents the ``CAPTURE_OVR`` report (minor) and an abort
   request with that reason to ``prs_seq``, like the other abort sources. The half
   state shows the abort two cycles later and the broadcast follows, so the
   ingress discards the rest of the frame. Queued bursts of the frame are
   skipped, but a burst already offered at the write request port stays
   offered until the port takes it. Once no burst of the frame is offered,
   ``prs_cube_wr`` reports the capture done with status aborted, possibly
   before the frame's end marker and its last write responses. The half is
   released after that report under the release rule of an aborted frame
   (see Cube half state). A frame start before the release takes the half
   over, and its cube writes wait under the same rule. When the frame ahead
   still owns the other half, as it does while the write port stalls, the
   next frame therefore captures into the overrun frame's half instead of
   being dropped with ``NO_HALF``.

Cube half state
   ``prs_seq`` drives the state of both halves on ``seq_all_half``, one
   ``prs_half_t`` per half, straight from its half table.

   .. list-table::
      :header-rows: 1

      * - Field
        - Meaning
      * - ``owned``
        - the half is allocated to a frame
      * - ``frame``
        - number of the owning frame
      * - ``aborted``
        - the owning frame has been aborted
      * - ``reason``
        - reason of that abort

   A frame start sets ``owned`` and ``frame`` and clears ``aborted``. A
   recorded abort sets ``aborted`` and ``reason``, and they stay set while
   the same frame owns the half. A release clears ``owned``. A frame start
   that takes the half of an aborted frame replaces ``frame``. Frame starts
   wait while an abort is being broadcast, so a broadcast abort is shown for
   at least two cycles before its half is taken over. A capture done with
   status aborted marks a half that no abort has marked yet, without a
   broadcast.

   The half of an aborted frame is released in the cycle after one in which
   all of these hold:

   * The capture of the frame has ended (capture done reported), or
     ``prs_post`` has closed the frame.
   * No burst of the frame is in flight in ``prs_axi``.
   * No request of the frame was offered to ``prs_axi`` in the cycle before.
   * ``seq_all_half`` has shown the abort in each of the five cycles before.

   When a frame start has taken the half over, the same conditions end the
   hold on the new owner's cube writes (``seq_cube_hold``) instead. With
   nothing else to wait for, the half is therefore released, or the hold
   ends, in the sixth cycle after ``seq_all_half`` first shows the abort, and
   never earlier. A request of the frame offered last in cycle *t* delays it
   to cycle *t* + 3 at the earliest. The margin covers the four cycles in
   which ``prs_dfft`` and ``prs_angle`` may still offer a burst of a lost
   frame (see below) and the cycle in which ``prs_seq`` registers the
   offers, so no burst of an aborted frame reaches ``prs_axi`` after its half
   is released or written by another frame.

   A frame is lost when its half is not owned, is owned by another frame, or
   is marked aborted. A lost frame never becomes good again. ``prs_dfft`` and
   ``prs_angle`` register ``seq_all_half`` once before they use it.

   ``prs_dfft`` watches the job offered to it as well as the job it has
   taken. ``prs_seq`` fixes the status of a job when it offers it and holds
   the job unchanged until it is taken, however many aborts pass meanwhile.
   A job offered with status good that is lost while it is offered, or
   before it starts, issues no burst, and its end marker follows its start
   marker with status aborted. A job that is lost after it has started stops
   issuing and drains. ``prs_angle`` looks up the half of a start marker
   with status good while it is offered and when it is taken. A lost frame
   is taken as aborted and its detections are discarded without a gather.
   While ``prs_angle`` works on a frame, its input side, beamformer and
   output side abort the frame when its half is marked aborted. Neither unit
   offers a read or write burst of a frame later than four cycles after
   ``seq_all_half`` shows the frame lost.

   The end marker carries the reason from the half state. ``prs_angle``
   records the frame and reason of every owner of either half that it sees
   marked aborted while the owner's start marker has not yet been taken.
   The record is kept in entry *f* mod 64 for frame *f* and is cleared when
   that start marker is taken. A frame whose half has already been released
   or taken over when ``prs_angle`` first looks it up takes the reason of
   its record. This happens to a frame aborted after its end marker has left
   ``prs_cfar``, also when later owners of the half are aborted before its
   start marker arrives, and the record is made because a broadcast abort is
   shown for at least two cycles before its half changes. Fewer than 64
   numbered frames can lie between the input of ``prs_angle`` and the
   newest frame start (the frame table of ``prs_seq``, one job in
   ``prs_dfft``, and the markers in the two-beat input register and the
   detection FIFO of ``prs_cfar``), so a record is never replaced before its
   start marker arrives. A frame aborted after its start marker was taken is
   not recorded and follows the half state.

Frame watchdog
   With ``frame_watchdog`` not 0, a frame whose close has not been granted
   that many core cycles after its capture ended is aborted with
   ``WATCHDOG`` (major).

Gather ordering
   ``prs_dfft`` publishes a watermark (frame, range bin) that moves to a new
   frame only after every write of the previous frame has its response.
   ``prs_angle`` reads (*f*, *r*) only when the watermark frame is later than
   *f* (modulo 2\ :sup:`16`) or equals *f* with a bin of at least *r*.
   Write responses may return in any order. The watermark of a frame names
   bin *r* once every write burst of bins 0 to *r* has its response, whatever
   the state of later bins, and it does so at most 40 core cycles after the
   last of those responses reaches ``prs_dfft``. It never names a bin with a
   burst still unanswered. ``prs_dfft`` keeps at most 32 write bursts between
   its oldest unanswered burst and its newest one.

Overlap of capture and processing
   When the next frame starts while an aborted frame still has write bursts
   in flight in its half, the new frame takes that half at once, and its
   first cube write waits until no burst of the aborted frame is in flight.

Bursts in flight
   ``prs_axi`` counts the bursts in flight of each frame in a table of eight
   frames, which ``prs_seq`` reads to release cube halves. A burst is counted
   for its frame from the cycle after its request is accepted. An entry is
   taken when a requester offers a burst of a frame that holds none, at most
   one new frame per cycle. It is freed when the frame's count returns to 0
   while no request of the frame is offered.

   Each request port registers the table lookup of the frame it is offered,
   and its ready is driven from that register. A request is therefore
   accepted one cycle after it is first offered at the earliest, and a
   requester must hold its request unchanged until it is accepted. A port
   accepts at most one burst every two cycles, which is one beat per cycle
   for bursts of two beats or more.

   The frame-timing rule and the release rule bound the frames that hold
   bursts at once: the two frames that own the cube halves (capture, Doppler
   reads and write-back, gathers, steering-matrix reads and ring writes), an
   aborted frame whose half was handed over while its bursts drain, the
   commit check of ``prs_seq``, and frames recorded without a half, whose
   ring writes are at most the ring port's outstanding limit. With that limit
   at its reset value of 4 the table holds every case, so the first request
   of a new frame is accepted at most 2 cycles after it is offered. A checker
   asserts that a new frame always finds a free entry. With the ring limit
   raised above 4, a ring burst of a further frame waits for an entry, which
   frees as soon as the ring writes of an earlier recorded frame have their
   responses; it never waits on a frame that is still being processed.

Internal streams
----------------

The units pass frames in band. Every stream carries start and end markers
(``KIND_SOF`` and ``KIND_EOF`` of ``prs_pkg``) around the data of one frame,
and every transfer carries the frame's tag. The end marker carries the frame
status and reason. A unit loads its parameters from the profile of the tag at
the start marker.

.. list-table::
   :header-rows: 1

   * - Stream
     - Type
     - Flow control
     - Data order
   * - ``prs_ingress`` to ``prs_dfe``, ``prs_dfe`` to ``prs_rfft``
     - ``prs_cap_t``
     - valid only
     - per sample instant, vectors of channel index 0 to 3, lane *p* of
       index *k* carrying receiver 4 *k* + *p*; ``chirp_first`` on the first
       and ``chirp_last`` on the last vector of a chirp; the start marker
       carries the cube half
   * - ``prs_rfft`` to ``prs_cube_wr``
     - ``prs_rng_t``
     - valid only
     - per chirp, bins in natural order, four vectors per bin; the chirp
       exponent on every data vector
   * - ``prs_seq`` to ``prs_dfft``
     - ``prs_job_t``
     - valid and ready
     - one job per frame number, in frame order
   * - ``prs_dfft`` to ``prs_cfar``
     - ``prs_rd_t``
     - valid and ready
     - range bins in order, then Doppler bins, then four channels per beat;
       ``cell_last`` on the last beat of a cell
   * - ``prs_cfar`` to ``prs_angle``
     - ``prs_det_t``
     - valid and ready
     - detections in order of range bin, then Doppler bin (the folded
       index *u* in DDM); the end marker carries the detection and drop
       counts and the capture statistics
   * - ``prs_angle`` to ``prs_post``
     - ``prs_beam_t``
     - valid and ready
     - detections in the same order

A frame that is dropped or aborted before its processing starts still passes
a start and an end marker through the processing path, so ``prs_post`` closes
every frame number in order.

Drain
~~~~~

No unit waits for the next frame's data to finish a frame. After the end
marker of a frame reaches its input, ``prs_rfft`` delivers its last output
within 4,200 + 4 *R* cycles, and ``prs_cube_wr`` reports the capture done
once the last write responses have arrived, or after an overrun once no burst
of the frame is offered. The bound also holds when the
first chirp of the next frame has started and its input pauses, because the
results of a complete chirp never wait for samples of a later chirp. ``prs_dfft`` finishes a job,
``prs_cfar`` its last range lines and ``prs_angle`` its last batch without
further input, within the terms of the frame-timing rule.

Size of the CFAR unit
~~~~~~~~~~~~~~~~~~~~~

The large units take module parameters that set their size, so that they can
be laid out at reduced sizes from the same RTL. Every default is the
product's size, and the ports and stream formats stay those of the product
at any size. An illegal value stops elaboration. At a reduced size a profile
must stay within the parameters.

.. list-table::
   :header-rows: 1

   * - Unit
     - Parameter (default)
     - Legal values
     - Sets
   * - ``prs_cfar``
     - ``MAX_RANGE_LOG2`` (10), ``MAX_DOP_LOG2`` (9), ``MAX_DETS`` (1,024)
     - 7 to 10, 5 to 9, 1 to 1,024
     - the range and Doppler counters, the depth of the CFAR line, band
       fold and band line RAMs (2\ :sup:`MAX_DOP_LOG2` cells per line), the
       Doppler training cells a side that the order statistic takes (16, or
       8 for ``MAX_DOP_LOG2`` = 5, the most that the range check of the
       Doppler arm allows there), and the detection count of a frame

Registers
---------

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ID
     - RO
     - 0x50525331
     - block identifier
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - interface version
   * - 0x008
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE: frame starts are numbered and processed
   * - 0x00C
     - STATUS
     - RO
     - 0
     - bit 0 enabled (``CTRL.ENABLE``), 1 capture busy (a frame holds a
       cube half and its capture is not done), 2 processing busy (a frame
       has started and ``prs_post`` has not closed it), 4 a slot is running,
       6:5 running slot, 31:16 next frame number
   * - 0x010, 0x014
     - CUBE0_LO, CUBE0_HI
     - RW
     - 0
     - base of half 0, bits 31:12 and 7:0 (bits 39:32)
   * - 0x018, 0x01C
     - CUBE1_LO, CUBE1_HI
     - RW
     - 0
     - base of half 1
   * - 0x020
     - HALF_SIZE
     - RW
     - 0
     - bytes per half, bits 31:12
   * - 0x024, 0x028
     - RING_LO, RING_HI
     - RW
     - 0
     - ring base, bits 31:5 and 7:0 (bits 39:32)
   * - 0x02C
     - RING_SIZE
     - RW
     - 64
     - records, a power of two from 64 to 2\ :sup:`20`
   * - 0x030
     - RING_HEAD
     - RO
     - 0
     - bits 19:0 index, bit 31 wrap
   * - 0x034
     - RING_TAIL
     - RW
     - 0
     - bits 19:0 index, bit 31 wrap
   * - 0x038
     - RING_THRESH
     - RW
     - 0
     - bits 20:0 unread records that raise ``irq_ring``, 0 disables
   * - 0x040
     - COMMIT_CRC
     - RW
     - 0
     - seal of the next commit
   * - 0x044
     - COMMIT_FRAME
     - RW
     - 0
     - bits 15:0 frame number, bit 16 AT_FRAME
   * - 0x048
     - COMMIT
     - WO
     -
     - bits 1:0 slot; a write requests a commit
   * - 0x04C
     - COMMIT_STATUS
     - RO
     - 0
     - bits 2:0 result (0 none, 1 busy, 2 armed, 3 active, 4 rejected), 8:4
       reason, 11:10 slot, 12 frame valid, 31:16 first frame
   * - 0x050
     - SLOT_STATE
     - RO
     - 0
     - bits 4\ *s* + 2:4\ *s* state of slot *s* (0 IDLE, 1 CHECKING, 2 LOADING,
       3 ARMED, 4 ACTIVE, also while superseded)
   * - 0x054
     - FRAME_COUNT
     - RO
     - 0
     - frames numbered since reset (wrapping)
   * - 0x060
     - IRQ_STATUS
     - RW1C
     - 0
     - bit 0 FRAME, 1 RING (level, not cleared by writing), 2 PROFILE,
       3 ERROR; writing 1 clears a bit, writing 0 leaves it
   * - 0x064
     - IRQ_ENABLE
     - RW
     - 0
     - bits 3:0 enable ``irq_frame``, ``irq_ring``, ``irq_profile`` and
       ``irq_error``, in the bit order of IRQ_STATUS
   * - 0x070
     - ERR_MINOR_COUNT
     - RO
     - 0
     - minor errors logged (saturating)
   * - 0x074
     - ERR_MAJOR_COUNT
     - RO
     - 0
     - major errors logged (saturating)
   * - 0x078
     - ERR_LAST_MINOR
     - RO
     - 0
     - bits 4:0 reason, 31:16 frame number of the last minor error (see
       Error log)
   * - 0x07C
     - ERR_LAST_MAJOR
     - RO
     - 0
     - the same for major errors
   * - 0x080
     - ERR_CLEAR
     - WO
     -
     - bit 0 clears ``err_minor``, ERR_MINOR_COUNT and ERR_FIRST_MINOR,
       bit 1 the same for major errors
   * - 0x090 to 0x09C
     - AXI_RD_CFG0 to 3
     - RW
     - see text
     - read port *n*: bits 1:0 priority, 8:4 outstanding limit, 15:12 QoS
   * - 0x0A0 to 0x0A8
     - AXI_WR_CFG0 to 2
     - RW
     - see text
     - write port *n*, same fields
   * - 0x0AC
     - AXI_CAPTURE
     - RW
     - 0x0608
     - bits 4:0 write IDs kept for capture, 12:8 ``dfft_capture_limit``
   * - 0x0B0
     - ECC_INJECT
     - RW
     - 0
     - bits 4:0 RAM, bit 8 two bits, bits 21:16 instance, bit 31 armed
       (cleared when the write has happened)
   * - 0x0B4
     - ECC_CORR_COUNT
     - RWC
     - 0
     - corrected errors (saturating)
   * - 0x0B8
     - ECC_UNCORR_COUNT
     - RWC
     - 0
     - uncorrectable errors (saturating)
   * - 0x0BC
     - ECC_LAST
     - RO
     - 0
     - bits 4:0 RAM, bit 8 uncorrectable, 14:9 instance, 31:16 address of
       the last event
   * - 0x0C0
     - FRAMES_DONE
     - RO
     - 0
     - frames closed with status good or truncated, and processed frames
       closed without a record (wrapping)
   * - 0x0C4
     - FRAMES_ABORTED
     - RO
     - 0
     - frames closed with status aborted (wrapping)
   * - 0x0C8
     - FRAMES_DROPPED
     - RO
     - 0
     - frames closed with status dropped (wrapping)
   * - 0x0CC
     - DET_DROPPED
     - RO
     - 0
     - detections dropped by frames closed good or truncated (saturating)
   * - 0x0D0
     - AXI_ERRORS
     - RO
     - 0
     - bursts with a SLVERR or DECERR response (saturating)
   * - 0x0D8
     - ERR_FIRST_MINOR
     - RO
     - 0
     - bits 4:0 reason, 31:16 frame number of the first minor error since
       reset or the last ERR_CLEAR.MINOR
   * - 0x0DC
     - ERR_FIRST_MAJOR
     - RO
     - 0
     - the same for major errors
   * - 0x8000 to 0xFFFF
     - SHADOW
     - RW
     - unknown
     - word *w* of slot *s* at 0x8000 + 8,192 *s* + 4 *w*

Bits that the table does not name read 0, and writes to them are ignored,
except in RING_SIZE, whose whole written value must be legal (see below). A
write of any value to an RWC register clears it. Every clearing write
(IRQ_STATUS, ERR_CLEAR, ECC_CORR_COUNT and ECC_UNCORR_COUNT) acts at the end of
its access phase. It removes what the register shows in that cycle, which is
the value that a read with its access phase in that cycle returns. An event
that first shows in the register in a later cycle is kept, also when it was
raised before the write, so a clear never loses an event.

CTRL and STATUS bit 0 show a CTRL write from the cycle after its access
phase. STATUS bits 1 and 2 are set in the cycle after ``prs_seq`` takes a
frame start, together with the new bits 31:16: bit 2 for every numbered
frame, dropped ones included, and bit 1 for a frame that takes a cube half.
Bit 2 reads 0 from the cycle after the FRAMES_* step of the last frame in
flight. Bit 1 stays set while a frame that holds a cube half has not
reported its capture done to ``prs_seq``, which happens after the last write
response of its range cube and exponent table or after a capture overrun
(see Capture overrun), and while a frame that took over an aborted frame's
half waits for that frame's capture done.

DET_DROPPED adds the dropped-detection count of frame record word 2 of each
frame closed good or truncated, and reads the new value from the same cycle
as the frame's FRAMES_* step. Drops by ``max_dets``, by the detection FIFO
and by a full ring count alike, and so does every detection of a frame
closed without a record. Aborted and dropped frames add nothing.

Read ports: 0 Doppler reads, 1 gathers, 2 steering matrix, 3 commit check.
Write ports: 0 capture, 1 Doppler write-back, 2 ring. Reset values: read
ports priority 1 and limit 16, write port 0 priority 3 and limit 16, write
port 1 priority 1 and limit 16, write port 2 priority 2 and limit 4, QoS 0.
The arbiter grants the highest priority among requesters below their limit,
round robin within a priority. A port holds a burst from its grant until the
burst's ``BRESP`` or last read beat has been taken, or, with an error
response, until the burst has been reported. A port limit of 0, or of 16 to
31, allows 16 bursts. While a frame is being captured, write port 1 holds at
most ``dfft_capture_limit`` IDs, and write ports 1 and 2 are granted only
while the free write IDs plus those held by port 0 exceed the reserve, so at
least the reserve stays for port 0. A ``dfft_capture_limit`` of 0 holds back
the write-back for the whole capture.

AXI_RD_CFG*, AXI_WR_CFG* and AXI_CAPTURE are not locked and can be written
while frames run. The arbiter uses new values of them from the second cycle after
the access phase that writes them, and the start or end of a capture one
cycle after STATUS bit 1 shows it. A limit lowered below the bursts that a
port holds withdraws none of them. A burst granted before the change is
issued, also when it waits for ``ARREADY`` or ``AWREADY`` in the address
queue of two bursts per channel, and the port gets no further grant until it
holds fewer bursts than the new limit.

Register writes to CUBE*, HALF_SIZE, RING_LO, RING_HI and RING_SIZE get
``PSLVERR`` and no change while ``CTRL.ENABLE`` is set or a frame is still
captured or processed (STATUS bit 0, 1 or 2 set in the cycle of the access
phase). Each unit takes the base of a cube half when it starts its own work
on a frame (``prs_cube_wr`` and ``prs_angle`` at the start marker,
``prs_dfft`` when it takes the job), and ``prs_post`` writes a frame's records
to the ring it started in, so the lock keeps every frame on the settings it
started with. Software clears ``CTRL.ENABLE`` and waits until STATUS bits 1
and 2 read 0 before it writes these registers.

A RING_SIZE write that is not a power of two from 64 to 2\ :sup:`20` gets
``PSLVERR`` and no change. Every accepted write of RING_SIZE, RING_LO or
RING_HI restarts the ring, also when it leaves the base and size as they were.
The tail is reset to 0 at once, and ``prs_post`` takes the base and size and
sets its head to 0 two cycles after the write's access phase. RING_HEAD, the unread
count and ``irq_ring`` use a head of 0 from the cycle after the access phase,
so they never combine the old head with the new tail.

Shadow window
~~~~~~~~~~~~~

A write to a shadow word of a slot that is not IDLE gets ``PSLVERR``, no
change, and logs ``APB_BUSY_SLOT`` as minor. The slot state is taken in the
first cycle of the access phase. Shadow reads are allowed at any time.

Each slot image is one RAM with one port. A refused shadow write completes
after one wait state. Any other shadow access is served in the first cycle
in which neither the commit check nor a table repair uses that slot's RAM,
and then completes after one wait state for a write and two for a read. The
commit check holds the RAM of the slot it checks for the whole image scan
(2,048 cycles) and again for the table load (992 cycles), and a table repair
holds it for one cycle per word read. An access to the slot being checked or loaded
therefore waits for the rest of that scan or load, which every table repair
read meanwhile lengthens by one cycle, before the wait states above.
Accesses to the other slots do not wait for the check.

The shadow RAMs are not cleared by reset. A read of a word that has not been
written since power-up returns an unknown value, and its SECDED check can
report a corrected or an uncorrectable read, which is counted and logged as
for any shadow read (see ECC and error injection). The CRC runs over every
word, so the host writes the whole image, reserved words included, before
it seals a slot.

Errors
------

The frame column gives the frame number that ERR_FIRST_* and ERR_LAST_*
show for the error.

.. list-table::
   :header-rows: 1

   * - Code
     - Reason
     - Severity
     - Action
     - Frame
   * - 1
     - ``GROUP_ORDER``
     - minor
     - abort the frame
     - the frame aborted
   * - 2
     - ``CHIRP_START``
     - minor
     - abort the frame
     - the frame aborted
   * - 3
     - ``CHIRP_END``
     - minor
     - abort the frame
     - the frame aborted
   * - 4
     - ``SAMPLE_COUNT``
     - minor
     - abort the frame
     - the frame aborted
   * - 5
     - ``CHIRP_COUNT``
     - minor
     - abort the frame, or log only for beats after a good frame (see
       Framing)
     - the frame aborted, or the good frame
   * - 6
     - ``FRAME_START``
     - minor
     - abort the frame
     - the frame aborted
   * - 7
     - ``CHIRP_TIMEOUT``
     - minor
     - abort the frame
     - the open frame
   * - 8
     - ``CAPTURE_OVR``
     - minor
     - abort the frame
     - the frame aborted
   * - 9
     - ``NO_HALF``
     - minor
     - drop the frame
     - the frame dropped
   * - 10
     - ``NO_SLOT``
     - minor
     - drop the frame
     - the frame dropped
   * - 11
     - ``ECC_DATA``
     - major
     - abort the frame
     - the frame of the read, 0 for the shadow RAMs and for a read that
       belongs to no frame
   * - 12
     - ``ECC_TABLE``
     - major
     - abort the frame, rewrite the word from the shadow image within 160
       cycles
     - the frame of the read
   * - 13
     - ``AXI_RESP``
     - major
     - abort the frame
     - the frame of the burst (see Commit for the reads of a commit check)
   * - 14
     - ``STEER_CRC``
     - major
     - abort the frame
     - the frame aborted
   * - 15
     - ``WATCHDOG``
     - major
     - abort the frame
     - the frame aborted
   * - 16
     - ``INGRESS_RESET``
     - minor
     - abort the open frame
     - the frame aborted
   * - 17
     - ``COMMIT_CRC``
     - minor
     - reject the commit
     - the next frame number (STATUS bits 31:16) in the cycle after the
       rejection
   * - 18
     - ``COMMIT_RANGE``
     - minor
     - reject the commit
     - as for 17
   * - 19
     - ``COMMIT_FOOT``
     - minor
     - reject the commit
     - as for 17
   * - 20
     - ``COMMIT_BUSY``
     - minor
     - reject the commit
     - as for 17
   * - 21
     - ``COMMIT_PENDING``
     - minor
     - reject the commit
     - as for 17
   * - 22
     - ``COMMIT_STEER``
     - minor
     - reject the commit
     - as for 17
   * - 23
     - ``COMMIT_FRAME``
     - minor
     - reject the commit
     - as for 17
   * - 24
     - ``COMMIT_ECC``
     - minor
     - reject the commit
     - as for 17
   * - 25
     - ``DET_FIFO``
     - minor
     - count, flag the frame record, logged once per frame at the first
       drop
     - the frame
   * - 26
     - ``DET_MAX``
     - minor
     - count, flag the frame record, logged once per frame at the first
       drop
     - the frame
   * - 27
     - ``RING_FULL``
     - minor
     - count, flag the frame record, logged once per frame at the first
       dropped detection record
     - the frame
   * - 28
     - ``RING_NORECORD``
     - minor
     - close the frame without a record, count it in the next record
     - the frame
   * - 29
     - ``APB_BUSY_SLOT``
     - minor
     - ``PSLVERR``, no change
     - the next frame number in the cycle of the access phase
   * - 30
     - ``ECC_CORR``
     - minor
     - count
     - as for 11

Every logged error also sets ``IRQ_STATUS.ERROR``.

Error log
~~~~~~~~~

Each unit presents at most one error report per cycle and may present one in
every cycle. Its ECC report of a cycle carries the number of corrected and
the number of uncorrectable reads over all of its RAMs, and names the first
failing read (RAM, instance, address and frame), an uncorrectable read ahead
of a corrected one and otherwise the lowest instance. The log registers
every report once and then counts all of them in the same cycle, so no error
is lost when several units, or several RAMs of one unit, report together.
Among reads of one kind ``prs_dfft`` names ``DWIN`` first, then
``DFFT_CT``, ``DFFT_DLY``, ``DFFT_TR`` and ``DFFT_WBUF``, each by instance.
``prs_dfft`` registers the result of every read (both flags, the address
and the frame) as the data leaves the RAM, and its Doppler window hold and
its merge work on these registered results. A report of ``prs_dfft``, with
the abort that an uncorrectable read requests, is presented three cycles
after the data of the failing read leaves the RAM, one cycle for this
register and two for the merge. Where the rules below speak of reads of
``prs_dfft`` failing in one cycle, they mean reads whose registered results
show in that cycle.

``prs_seq`` has six sources of its own (commit rejections at the request and
after the check, dropped frames, chirp timeouts and the watchdogs of both
halves). They enter an eight-entry queue in that order and leave it one per
cycle as the unit's report. A frame start waits while more than one report is
queued. Between two frame starts the frames add at most four reports (the
drop of the new frame, the chirp timeout of the open frame and one watchdog
per half), and commits add at most two at once, because ``COMMIT`` writes
are at least two cycles apart and each causes at most one rejection. The
queue therefore never holds more than seven reports. A report enters the
queue one cycle after its event and leaves it in the next cycle when the
queue is empty, so it is presented at least three and at most nine cycles
after its event.

Every corrected ECC read is logged as ``ECC_CORR``, and every uncorrectable
one as ``ECC_DATA`` (data and shadow RAMs) or ``ECC_TABLE`` (table RAMs).
Minor errors drive ``err_minor`` and major errors ``err_major``.

ERR_MINOR_COUNT and ERR_MAJOR_COUNT add every error of a cycle and saturate
at 2\ :sup:`32` - 1. ECC_CORR_COUNT and ECC_UNCORR_COUNT count the ECC reads
in the same way, and AXI_ERRORS counts bursts with SLVERR or DECERR
responses.
ERR_FIRST_MINOR holds the first minor error since reset or the last
ERR_CLEAR.MINOR, and ERR_LAST_MINOR the latest one. The major registers work
alike. Among errors of one severity in the same cycle the first is taken in
this order: the unit errors of ``prs_ingress``, ``prs_seq``,
``prs_cube_wr``, ``prs_cfar``, ``prs_angle``, ``prs_post`` and ``prs_axi``,
then ``APB_BUSY_SLOT``, then uncorrectable and last corrected ECC reports,
each in the unit order ``prs_dfe``, ``prs_rfft``, ``prs_cube_wr``,
``prs_dfft``, ``prs_cfar``, ``prs_angle``, ``prs_post``, ``prs_axi``,
``prs_seq``. The same order picks ERR_LAST_* within a cycle and the event
that ECC_LAST shows, uncorrectable reports first.

``err_minor`` rises with the first minor error and stays high until an
ERR_CLEAR write with bit 0 set, which also sets ERR_MINOR_COUNT and
ERR_FIRST_MINOR to 0. ``err_major`` and bit 1 work alike. Counts, the
ERR_*, ECC_LAST and AXI_ERRORS registers and the outputs change three cycles
after a unit presents its report, because the sum over all reports of a
cycle is an adder tree over two registered stages. ERR_CLEAR and the writes
to ECC_CORR_COUNT and ECC_UNCORR_COUNT follow the clearing rule under
Registers. In terms of presentation, a clear removes the reports presented
three or more cycles before its access phase. A report presented in one of
the two cycles before the access phase, or later, is kept: it is counted
after the clear, becomes the first error and keeps or raises the output.
ERR_LAST_*, ECC_LAST and AXI_ERRORS are not cleared.

ECC and error injection
~~~~~~~~~~~~~~~~~~~~~~~~

Every RAM word carries a SECDED code, stored as the data word in the low
bits with the check bits above it. A read with one bit in error returns
corrected data and counts as a corrected read. A read with two bits in
error is uncorrectable:

* In a data RAM it aborts the frame named by the report with ``ECC_DATA``.
* In a table RAM it aborts that frame with ``ECC_TABLE``, and ``prs_seq``
  rewrites the word from the same slot's shadow image within 160 core cycles
  of the report, ahead of any table load, so the next frame reads the image
  value. A word that is uncorrectable in the shadow image too is not
  rewritten.
* In a shadow RAM (``SHADOW`` and ``STEER_REO``) it is counted and logged
  with frame number 0 and aborts no frame. A commit check that reads it
  rejects the commit with ``COMMIT_ECC``.

When one unit reports uncorrectable reads of a table RAM and of a data RAM in
the same cycle, all of them take the reason of the RAM the report names.

A word of the range-FFT delay lines (``RFFT_DLY``) belongs to the chirp whose
samples it holds, and its frame is the one aborted. The frame is not known
where the word is read, because a line can be read long after its chirp
entered, while the next frame is already entering. An uncorrectable word
therefore marks the samples computed from it as poisoned, and the mark
travels with them through the later stages and the reorder buffer. When a
chirp that holds a poisoned sample is read out of the reorder buffer,
``prs_rfft`` reports one uncorrectable ``RFFT_DLY`` read with that chirp's
frame, which aborts the frame with ``ECC_DATA``. The report is presented in
the cycle in which the chirp's first vector leaves ``prs_rfft``, or later if
it is held (see below). A delay-line word holds sample data and the poison
mark only. Whether an entry is a sample, whether it starts a chirp and the
size of its chirp follow from the order of the entries in the line. The
chirps therefore keep their shape, and the frames behind the corrupted one
stay exact, when the same word fails in any number of pipelines at once.

All failing delay-line reads that reach one chirp are reported together and
count as one read in ECC_UNCORR_COUNT. The report names the instance and
address of the first failing read not named by an earlier report, the lowest
instance among reads in one cycle. The delay lines store samples only, and
every line holds the samples of every chirp, whatever its size, so a failing
word belongs to a chirp. The exception is a word of a chirp cut short by an
abort that is still in its line when the next chirp starts. Such words are
dropped. A failing one feeds no sample and is reported as it leaves its line,
without a frame, as one read of each instance that fails, and it aborts no
frame. Samples of a chirp cut short that have already left a line are
discarded later, so a failing read that reaches only them can go
unreported.

A delay line reads each word up to two words before the word leaves the
line. A corrected read is reported in the cycle of the read, and it can meet
the report of an earlier failing word of the same line. Both are counted.

A word of the detection FIFO (``CFAR_DET``) belongs to the frame of its
entry. The FIFO reads an entry from its RAM once at most one earlier entry
waits to leave it, so the read can fall while ``prs_cfar`` works on a later
frame or has no frame open. The report of such a read names the slot and
frame of the entry read, with the tag marked valid, and an uncorrectable
read aborts that frame with ``ECC_DATA``. The frame is never taken from the
failing word, because its tag bits may be corrupt. ``prs_cfar`` keeps the
tag of each frame with entries in the FIFO in a queue of eight, so a start
marker can wait while the FIFO holds entries of seven or more frames. The
report is presented three cycles after the data
of the failing read leaves the RAM.

The kind, tag and half of a failing word never reach ``prs_angle``, and
neither do the status and reason of a failing marker. The queue also keeps
the half of each frame, the positions of its start and end markers and the
status and reason pushed with each marker, so these fields of every entry
are known without its word. A failing start or end marker leaves with its
kind, tag, half, status and reason taken from the queue. Its counts, drop
flags, maximum exponent and statistics are passed as read, and they reach no
frame record. The report aborts the frame with ``ECC_DATA`` unless it was
aborted or dropped before, in which case its first reason stays, and the
record of an aborted or dropped frame keeps none of these fields. A failing
detection is dropped. Its cycle at the head of the FIFO passes with
``cfar_angle_valid`` low, and the end marker of its frame still counts it in
its detection count. Every other entry, of that frame and of later ones,
leaves as it would without the failure, so no frame start or end is lost or
added and no record names another frame.

A word of the write buffers of ``prs_axi`` (``AXI_WBUF``) holds the data of
one write beat, and its frame is that of the burst. An uncorrectable read
aborts that frame with ``ECC_DATA``. The beat is still sent, because a burst
cannot be taken back once its address may have been issued, with the
strobes of its burst and the data as read. The burst is marked poisoned,
and its response to the requesting unit carries the mark. A poisoned burst
is not an AXI error, so it is neither counted in AXI_ERRORS nor logged as
``AXI_RESP``. Of the requesting units only ``prs_post`` acts on the mark
(see Detection ring).

A table RAM reports the table address of the word: bits 10:9 the slot and
bits 8:0 the index of the word in its table of the slot image (range window
index *n* / 2, Doppler window *n* / 2, calibration gain of channel *v*, I/Q
correction of receiver *k*). Other RAMs report their own word address. The
DDM band table is held in registers by the units that use it and has no RAM.

A report names only the first failing read of its cycle, so two reads that
name different frames, or a table read beside a data read, could hide one
another. Such reports are held instead. In ``prs_rfft`` the range window, the
reorder buffer and the poisoned-chirp report each have a one-entry hold, and
in ``prs_dfft`` the Doppler window has one and is merged ahead of the data
RAMs. One of these reports is presented in a cycle in which no other read of
the unit fails, held or new alike, in the order range window, reorder buffer,
poisoned chirp. The others wait in their holds with their frame and address,
and each is counted when it is presented. A held report whose RAM fails again
is presented at once, ahead of the other reads of its kind in that cycle, and
the new report takes its place in the hold. Every failing read is therefore
counted once in ECC_CORR_COUNT or ECC_UNCORR_COUNT. Every read of these RAMs
is named by a report of its own, except a held report presented at once
beside another held one, or a held corrected report presented at once beside
an uncorrectable read. In such a cycle ``prs_rfft`` names an uncorrectable
read ahead of a corrected one, and among reads of one kind the first in the
order range window, reorder buffer, poisoned chirp, delay-line instances 0
to 19.

Because a report names only the first failing read of its cycle, a repair
rewrites every word that the unit can read in that cycle. That is one word of
a window, the calibration row of the named word (channels 8 *j* to 8 *j* + 7),
or all 16 I/Q words of the slot. Repairs wait in an eight-entry queue and are
written one word per cycle in queue order. A report that matches a repair
still waiting in the queue is merged with it, because a failing word is read
again until its repair lands. The queue is sized for eight repairs at once,
and a repair then reaches the configuration bus within 5 + 9 x 16 cycles of
its report, which gives the bound of 160 cycles. A checker asserts that the
queue never overflows.

Each RAM instance is named by its RAM identifier and instance number. Writing
ECC_INJECT with bit 31 set arms an injection into that instance: its first
write from the second cycle after the access phase stores the word with code
bit 0 inverted, or bits 0 and 1 with bit 8 set (data bits 0 and 1 of the
stored word), and bit 31 reads 0 from the
second cycle after that write. An instance that is not written keeps the
injection armed. Bits 30:0 of ECC_INJECT keep the written RAM, two-bit and
instance fields after the injection is stored, and only bit 31 clears. A new
ECC_INJECT write replaces it, and one with bit 31 clear cancels it. An
injection stored in or before the cycle of the access
phase belongs to the replaced arm. Every write with bit 31 set is therefore
stored exactly once unless a later write replaces or cancels it, whatever
the cycle of the previous injection. An identifier or instance that is not
in the table below never takes an injection. The error shows when the word
is read.

The arm seen by the RAMs is low in the cycle after every ECC_INJECT write.
An instance takes one injection each time it sees the arm after a cycle
without it, so the gap lets an instance that has just stored the replaced
injection take the new one.

.. list-table:: RAMs
   :header-rows: 1

   * - Id
     - Name
     - Unit
     - Instances
     - Content
     - Class
   * - 0
     - ``SHADOW``
     - ``prs_seq``
     - 4, instance *s* holds slot *s*
     - slot images, 2,048 words each
     - shadow
   * - 1
     - ``RWIN``
     - ``prs_rfft``
     - 1
     - range window, 512 words per slot
     - table
   * - 2
     - ``DWIN``
     - ``prs_dfft``
     - 1
     - Doppler window, 256 words per slot
     - table
   * - 3
     - ``CAL``
     - ``prs_angle``
     - 8, instance *k* holds channels 8 *j* + *k*
     - calibration gains
     - table
   * - 4
     - ``IQ``
     - ``prs_dfe``
     - 4, instance *p* holds receivers 4 *k* + *p*
     - I/Q correction
     - table
   * - 6
     - ``RFFT_DLY``
     - ``prs_rfft``
     - 20, instance 5 *p* + *s* for pipeline *p* and stage *s* = 0 to 4
       (delay 512 to 32 samples per channel)
     - FFT delay lines
     - data
   * - 7
     - ``RFFT_REO``
     - ``prs_rfft``
     - 1
     - output reorder buffer
     - data
   * - 8
     - ``CUBE_BUF``
     - ``prs_cube_wr``
     - 1
     - elastic buffer
     - data
   * - 9
     - ``DFFT_CT``
     - ``prs_dfft``
     - 16, instance 8 *h* + *b* for side *h* and bank *b*
     - corner-turn buffer
     - data
   * - 10
     - ``DFFT_DLY``
     - ``prs_dfft``
     - 16, instance 8 *p* + 2 *s* + *l* for pipeline *p*, stage *s* = 0 to
       3 and line *l*; stage *s* is used when *N*\ :sub:`d` >=
       2\ :sup:`9 - s`
     - FFT delay lines
     - data
   * - 11
     - ``DFFT_TR``
     - ``prs_dfft``
     - 8, instance 4 *h* + *b* for side *h* and bank *b*
     - transpose buffer
     - data
   * - 12
     - ``CFAR_LINE``
     - ``prs_cfar``
     - 26, instance *b* holds range bins *r* with *r* mod 26 = *b*
     - CFAR lines (folded in DDM), word *u* for Doppler cell *u*
     - data
   * - 13
     - ``CFAR_DET``
     - ``prs_cfar``
     - 1
     - detection FIFO
     - data
   * - 14
     - ``ANGLE_VEC``
     - ``prs_angle``
     - 32, instance *m* for MAC lane *m* (``MAC_LANES`` instances in a
       reduced build, the others never take an injection)
     - gathered channel vectors
     - data
   * - 15
     - ``ANGLE_ACC``
     - ``prs_angle``
     - 32, instance *m* for MAC lane *m* (``MAC_LANES`` instances in a
       reduced build, the others never take an injection)
     - beam accumulators
     - data
   * - 16
     - ``POST_BUF``
     - ``prs_post``
     - 1
     - record buffer
     - data
   * - 17
     - ``AXI_WBUF``
     - ``prs_axi``
     - 3, instance *n* for write port *n*
     - write data buffers
     - data
   * - 20
     - ``DFFT_WBUF``
     - ``prs_dfft``
     - 1
     - write-back buffer
     - data
   * - 21
     - ``ANGLE_STR``
     - ``prs_angle``
     - 1
     - steering-matrix buffer
     - data
   * - 22
     - ``ANGLE_DSC``
     - ``prs_angle``
     - 1
     - detection descriptors of a batch
     - data
   * - 23
     - ``CFAR_FOLD``
     - ``prs_cfar``
     - 1
     - DDM partial sums of the band fold, word *u* for folded cell *u*
     - data
   * - 24
     - ``CFAR_BAND``
     - ``prs_cfar``
     - 16, instance 16 *k* / *K* + (*u* mod (16 / *K*)) holds cell *u* of
       band *k*
     - DDM unfolded lines of 16 range bins, word 32 (*r* mod 16) +
       floor(*u* *K* / 16) for range bin *r*
     - data
   * - 25
     - ``STEER_REO``
     - ``prs_seq``
     - 1
     - steering-matrix reorder buffer of the commit check, 128 beats, word
       *b* mod 128 for beat *b* of the matrix
     - shadow

Identifiers 5, 18 and 19 are reserved and name no RAM. ``CFAR_FOLD`` and
``CFAR_BAND`` are written in DDM frames only, so an injection into them
stays armed through TDM frames. ``STEER_REO`` is written only by the matrix
check of a commit, so an injection into it stays armed until a commit passes
the image checks.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - two commit writes
     - the second is rejected with ``COMMIT_PENDING`` or ``COMMIT_BUSY``
   * - commit request and frame start in one cycle
     - the frame start is handled first, and a slot that it takes no longer
       counts as pending
   * - commit request and the end of another commit's check or load in one
       cycle
     - the request sees the slot states before the end and is rejected with
       ``COMMIT_PENDING`` or ``COMMIT_BUSY``, ``COMMIT_STATUS`` shows that
       rejection, and every rejection among them is logged
   * - commit request and an abort in one cycle, also an abort of the frame
       that took or would take the slot
     - each is handled as if alone, and a frame keeps the slot it took at its
       start (see Commit)
   * - ``COMMIT`` write, then a write of ``COMMIT_CRC`` or ``COMMIT_FRAME``
     - the commit keeps the values of its own write
   * - ``COMMIT`` write, then a shadow write to the slot it names
     - the shadow write is refused while the slot is not IDLE
   * - APB write to a slot that is not IDLE
     - ``PSLVERR``, no change, ``APB_BUSY_SLOT`` logged
   * - APB read of a slot being checked or loaded, or shadow access to a
       slot whose RAM a table repair reads
     - wait states until the slot's RAM is free (see Shadow window)
   * - ``RING_TAIL`` write at or above RING_SIZE, or past the head
     - ``PSLVERR``, no change, nothing logged (see Detection ring)
   * - ``RING_TAIL`` write and a head move between its setup and access
       phases
     - the write is checked against RING_HEAD of the setup-phase cycle, and
       a tail legal then is stored
   * - armed slot and a frame start dropped with ``NO_HALF``
     - the slot takes effect with that frame
   * - ``CTRL.ENABLE`` written around a frame-start beat
     - the beat is numbered or discarded whole, as given under Frame start
   * - ``CTRL.ENABLE`` cleared while frames are open or processed
     - they run to their records, later frame starts are discarded
   * - ring full
     - records dropped and counted, never a wait
   * - ``RING_TAIL`` write and a reservation or head move
     - reservations see the new tail from the second cycle after the access
       phase, and each uses one tail value
   * - CUBE*, HALF_SIZE, RING_LO, RING_HI or RING_SIZE write while
       ``CTRL.ENABLE`` is set or a frame is still captured or processed
     - ``PSLVERR``, no change
   * - two requesters on the AXI port
     - priority, then round robin, and the order of their bursts is free
   * - port limit lowered below the bursts the port holds
     - no burst is withdrawn, bursts granted before the change are issued,
       and the port waits until it holds fewer than the limit
   * - error responses of a read and a write burst in one cycle, of one frame
       or of two
     - reported in turn, one per cycle, the direction not reported last
       first, each counted and logged once, and a frame aborted once
   * - two errors of one frame, such as error responses to two bursts
     - the reason of the first abort that reaches ``prs_seq`` is recorded,
       and every error is logged and counted, later aborts change nothing
   * - aborts of one frame in one cycle
     - one reason is recorded in the order given under Abort broadcast
   * - abort of a frame and the close request of ``prs_post`` for it in one
       cycle
     - the abort wins, the close is refused and the frame is recorded aborted
       with the abort's reason
   * - close request of a frame with a burst offered or in flight
     - the close waits until no request of the frame is offered and no burst
       of it has been in flight for two cycles, so an error response to the
       burst aborts the frame
   * - abort of a frame while a unit still offers or issues a burst of it
     - the half is released, or a new owner's cube writes are let through,
       only after the burst has its response and the release conditions
       under Cube half state hold
   * - abort of a frame after ``prs_seq`` has granted its close
     - logged only, the ring and the half state do not change
   * - ECC repair and a table load to other slots
     - the repair goes first, the load waits
   * - two uncorrectable table reads in one cycle, or one while a repair
       waits
     - every word is rewritten, in the order of the repair queue
   * - several errors in one cycle
     - all are counted, the first and last are chosen in the order given
       under Error log
   * - a clearing write (IRQ_STATUS, ERR_CLEAR, ECC_CORR_COUNT,
       ECC_UNCORR_COUNT) and an event of the same bit or count close to its
       access phase
     - what the register shows in the access phase is cleared, an event that
       first shows in a later cycle is kept (see Registers)
   * - register read in a cycle in which the register changes (a count steps
       or saturates, a status moves)
     - the read returns the value of the first cycle of its access phase,
       before the change
   * - write to a read-only register, read of a write-only register
     - no change and read data 0, no ``PSLVERR``
   * - access to an unmapped address
     - ``PSLVERR``, no change, read data 0
   * - APB access while the core domain is in reset or leaving it
     - held with ``apb_pready`` low, then completed against the reset state
   * - APB access while the ingress domain alone is in reset
     - completes normally
   * - ECC_INJECT write while an injection is armed, also in or right after
       the cycle in which it is stored
     - the new write replaces it and is stored exactly once (see ECC and
       error injection)

.. _dfe-coefficients:

DFE coefficients
~~~~~~~~~~~~~~~~

.. include:: dfe_coefficients.rst
