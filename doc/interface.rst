Martigny-TF interface specification
===================================

Martigny-TF finds and fits tracks for one phi sector of a six-layer barrel
tracker. It takes twelve 64-bit stub lanes, two per layer, and sends up to 24
fitted tracks per event on one 128-bit stream, at a fixed latency from the
event's slot. Configuration, tables, counters and status are on an APB4 slave.
This document gives what is seen at the ports and registers. Internal
structure, arithmetic and tie-break keys are in the architecture notes
(``architecture.rst``), and both documents bind the RTL and the model.

All numbers are decimal unless written with ``0x``. Bit ranges are
``[msb:lsb]``. Every field width and position below is also defined, once, in
``rtl/mtf_defs.vh``.

Ports
-----

There is one clock. All inputs are sampled and all outputs change on the
rising edge of ``clk``, except that ``s_axis_tready`` and ``m_axis_tvalid``
fall with a reset input (see `Resets`_). The logic outside the block may use
30 % of the clock period (3.75 ns) on every input before the edge and on every
output after it, so every port should be registered close to the block on the
other side.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 80 MHz clock for the whole block, APB included
   * - ``rst_n``
     - in
     - 1
     - Datapath reset, active low, synchronous after the reset synchronizer
   * - ``presetn``
     - in
     - 1
     - Register reset, active low; also holds the datapath in reset
   * - ``s_axis_tdata``
     - in
     - 768
     - Lane ``i`` uses bits ``[64i+63:64i]``
   * - ``s_axis_tvalid``
     - in
     - 12
     - One bit per lane
   * - ``s_axis_tlast``
     - in
     - 12
     - Set on the trailer beat of a frame, and only there
   * - ``s_axis_tready``
     - out
     - 12
     - Low in reset, high otherwise
   * - ``m_axis_tdata``
     - out
     - 128
     - Output beat
   * - ``m_axis_tuser``
     - out
     - 2
     - Beat type: 1 header, 2 track, 3 trailer
   * - ``m_axis_tlast``
     - out
     - 1
     - Set on the trailer beat
   * - ``m_axis_tvalid``
     - out
     - 1
     -
   * - ``m_axis_tready``
     - in
     - 1
     -
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4
   * - ``paddr``
     - in
     - 15
     - Byte address
   * - ``pwdata``
     - in
     - 32
     -
   * - ``pstrb``
     - in
     - 4
     - A write must have all four strobes set
   * - ``pprot``
     - in
     - 3
     - Ignored
   * - ``prdata``
     - out
     - 32
     -
   * - ``pready``
     - out
     - 1
     - Low during a table access that waits for its RAM, and in reset
   * - ``pslverr``
     - out
     - 1
     - Valid with ``pready``
   * - ``irq``
     - out
     - 1
     - Level interrupt, registered: any bit set in both ``STATUS`` and ``IRQ_EN``

Both AXI4-Stream interfaces follow the AXI4-Stream rules: a transfer happens
in a cycle with ``tvalid`` and ``tready`` both high, and ``tvalid``, once
raised, stays high with stable data until the transfer.

Input lanes
-----------

Frames
~~~~~~

Each lane carries one frame per event: a header beat, zero to 32 stub beats
and a trailer beat. Beats may have gaps between them. The two top bits of a
beat give its type.

.. list-table:: Header beat, type ``01``
   :header-rows: 1

   * - Bits
     - Field
   * - ``[63:62]``
     - ``01``
   * - ``[61:58]``
     - Lane ID, must equal the lane's index
   * - ``[57:36]``
     - Zero
   * - ``[35:24]``
     - Bunch ID
   * - ``[23:0]``
     - Event ID

.. list-table:: Stub beat, type ``10``
   :header-rows: 1

   * - Bits
     - Field
   * - ``[63:62]``
     - ``10``
   * - ``[61:32]``
     - Zero
   * - ``[31:22]``
     - Module ID, 0 to 1023
   * - ``[21:10]``
     - Strip position in half-strips, unsigned
   * - ``[9:5]``
     - Segment (position along z), unsigned
   * - ``[4:0]``
     - Bend in half-strips, two's complement

.. list-table:: Trailer beat, type ``11``
   :header-rows: 1

   * - Bits
     - Field
   * - ``[63:62]``
     - ``11``
   * - ``[61:22]``
     - Zero
   * - ``[21:16]``
     - Number of stub beats in the frame
   * - ``[15:0]``
     - CRC-16 of the frame

The CRC is CRC-16 with the CCITT polynomial ``x^16 + x^12 + x^5 + 1``
(``0x1021``), register preset to ``0xFFFF``, no bit reflection, and the result
complemented (XOR ``0xFFFF``). It covers the header and every stub beat in
order, each beat fed most significant bit first. Fed with the ASCII bytes
``123456789`` it gives ``0xD64E``. Zero fields are covered like any other bits
but are not checked.

Lane ``2l`` and lane ``2l + 1`` carry layer ``l``. Which modules a lane carries
is set by the geometry bank owners (see `Geometry table`_).

Event slots
~~~~~~~~~~~

Events are taken on a fixed 36-cycle slot timer, so that a missing or late lane
never moves the output timing.

- After reset, while ``CTRL.EN`` is 0, and after ``CTRL.RELOCK``, the timer is
  unlocked. The first header accepted while it is unlocked locks it: if that
  header arrives in cycle ``T``, slot ``k`` has the header window
  ``T + 36k - 8`` to ``T + 36k + 8`` inclusive (for ``k = 0`` the window starts
  at ``T``).
- A header in a slot's window joins that slot's event. Headers outside every
  window are late: the lane discards the frame up to and including its
  trailer, sets its ``STATUS.LANE_ERR`` bit and counts it in
  ``LATE_FRAME_CNT``. A late header never opens an event, whatever IDs it
  carries.
- The event is released at the end of its window. Its slot start ``S``, the
  first cycle of its stub window, is ``T + 36k + 9``. A window in which no
  header arrives releases no event, and nothing is sent for that slot.
- After 4 consecutive slots with no header in their windows, the timer
  unlocks at the end of the fourth empty window, and the next header relocks
  it.
- ``CTRL.RELOCK`` or a cleared ``CTRL.EN`` unlocks the timer at once, or at
  the end of the open window after its release, and an event once released
  always completes. After an unlock, a header can lock the timer only from
  cycle ``S + 37`` of the last released event on, so that slot starts stay at
  least 36 cycles apart. An earlier header is late.
- A header is taken with the values of ``CTRL.EN`` and ``CTRL.RELOCK`` in the
  cycle after it arrives, so a header in the last cycle before ``CTRL``
  changes is treated under the new value.

Lanes may be skewed against each other by up to 8 cycles in any order, as long
as the first header after locking belongs to the earliest lane or lies within
8 cycles of it. A lane that arrives later than its window is treated as late
for that event and as missing in its status.

Lane checks
~~~~~~~~~~~

At release the reference event and bunch IDs are the pair carried by the most
headers in the window. On a tie, the group that holds the lowest lane number
wins. Every lane then gets one status code for the event, the first that
applies in this order:

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Name
     - Condition
   * - 1
     - ``MISSING``
     - No header in the window
   * - 2
     - ``MISMATCH``
     - Event ID or bunch ID differs from the reference
   * - 5
     - ``OVERLONG``
     - More than 32 stub beats (4 in the small configuration) before the
       trailer
   * - 6
     - ``TRUNCATED``
     - The trailer has not been accepted by the end of cycle ``S + 34``
   * - 4
     - ``PROTOCOL``
     - Lane ID wrong, a beat of type ``00`` in the frame, ``tlast`` set on a
       non-trailer or clear on the trailer, or a trailer count that differs
       from the stubs received
   * - 3
     - ``CRC``
     - The trailer's CRC differs from the CRC of the beats received
   * - 0
     - ``OK``
     - None of the above

A lane with any code other than ``OK`` is an empty lane for the event: none of
its stubs reaches a candidate list, its Hough votes are masked before the
readout counts layers, its committed stub count is zero, its
``STATUS.LANE_ERR`` bit is set and its ``LANE_ERR_CNT`` is incremented. The
other lanes of the event are processed normally. A second header before the
trailer ends the open frame and is handled as a new header. The ended frame
reports ``TRUNCATED``, because its trailer never comes. A lane joins an event
with its first header in the window, and a further header in the same window
is late. Beats other than headers outside a frame are discarded.

Lanes never stall: ``s_axis_tready`` is high in every cycle outside reset.
While ``CTRL.EN`` is 0 every beat is accepted and discarded. A header that
arrives then opens no event and is not counted as late.

Clearing ``CTRL.EN`` ends every open frame at once. Such a frame reports
``TRUNCATED``, because its trailer is never accepted, and the event that it
joined is still sent at its fixed time with that lane empty. An event whose
frames had all ended before ``EN`` was cleared is sent unchanged.

Stubs
~~~~~

Each accepted stub is looked up in the geometry table by its module ID. A stub
whose entry is invalid (``VALID`` clear), or whose bank is not owned by the
lane that carried it, is dropped and counted in the header's ``N_STUB_DROP``
field, in ``STUB_DROP_CNT`` and in ``STATUS.STUB_DROP``. Dropped stubs take no
slot in the stub buffer. The stubs of every lane except a missing or
mismatched one are looked up and their drops counted, whatever its status
code. A lane's stubs are looked up in arrival order, at most one per cycle and
none before cycle ``S``, and only the first 32 stubs of a frame that are
looked up by cycle ``S + 35`` count. The conversion to global coordinates is
given in the architecture notes.

Output stream
-------------

Every released event produces one frame: a header beat, its tracks (one per
beat) and a trailer beat with ``tlast``. ``m_axis_tuser`` gives each beat's
type. Frames are never reordered, interleaved or repeated.

The header is presented in cycle ``S + D_OUT`` with ``D_OUT = 274``, whatever
the event holds, as long as the previous frame has ended. With ``tready`` high
the tracks follow on consecutive cycles, so the last track of an event
leaves by ``S + D_OUT + 24``. The trailer is presented in the later of the
cycle after the last track and cycle ``S + D_VTX``, with ``D_VTX = 304``,
because it carries the event's vertex (see `Vertex`_). A frame whose header
left late presents its trailer in the cycle after its last track or, with no
track, after its header, if that is later than ``S + D_VTX``. A header
presented in one of the three cycles after the previous frame's trailer may
be followed by up to two idle cycles before its first track.

.. list-table:: Header beat, ``tuser = 1``
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Description
   * - ``[23:0]``
     - ``EVENT_ID``
     - Reference event ID
   * - ``[35:24]``
     - ``BUNCH_ID``
     - Reference bunch ID
   * - ``[71:36]``
     - ``LANE_STATUS``
     - Lane ``i`` status code in bits ``[38+3i:36+3i]``
   * - ``[76:72]``
     - ``N_TRACKS``
     - Tracks selected for the event, 0 to 24
   * - ``[81:77]``
     - ``N_CAND``
     - Hough candidates kept, 0 to 24
   * - ``[82]``
     - ``CAND_OVF``
     - More than 24 cells passed the readout
   * - ``[83]``
     - ``LIST_FULL``
     - A stub was refused by a full candidate list
   * - ``[84]``
     - ``FIT_DROP``
     - A fit job was dropped
   * - ``[85]``
     - ``TRACK_OVF``
     - More than 24 tracks passed selection
   * - ``[86]``
     - ``SAT``
     - A track counted in ``N_TRACKS`` has its saturation flag set
   * - ``[90:87]``
     - ``TAG``
     - Event sequence number, modulo 16, counted from reset
   * - ``[98:91]``
     - ``DROPPED``
     - Events dropped whole between the previous frame's event and this one,
       in release order, saturating at 255.
       In the first header after a datapath reset it counts only the events
       dropped after the reset.
   * - ``[107:99]``
     - ``N_STUBS``
     - Stubs stored for the event, all lanes, empty lanes counted as zero
   * - ``[115:108]``
     - ``N_STUB_DROP``
     - Stubs dropped by the geometry lookup, saturating at 255
   * - ``[123:116]``
     - ``N_OVERLAP``
     - Stored stubs marked as overlap stubs, empty lanes counted as zero,
       saturating at 255
   * - ``[127:124]``
     - Zero
     -

.. list-table:: Track beat, ``tuser = 2``
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Description
   * - ``[16:0]``
     - ``QPT``
     - q/pT, two's complement, LSB = 1/2048 of a Hough column
   * - ``[34:17]``
     - ``PHI0``
     - phi0 relative to the sector centre, two's complement, phi LSB
   * - ``[48:35]``
     - ``COT``
     - cot(theta), two's complement, LSB = 2^-12
   * - ``[62:49]``
     - ``Z0``
     - z0, two's complement, LSB = 1/16 mm
   * - ``[70:63]``
     - ``CHI2_RPHI``
     - r-phi chi-square, unsigned, LSB = 1/8, saturating at 255
   * - ``[78:71]``
     - ``CHI2_RZ``
     - r-z chi-square, unsigned, LSB = 1/8, saturating at 255
   * - ``[84:79]``
     - ``LAYER_MASK``
     - Bit ``l`` set if the fit used a stub on layer ``l``
   * - ``[120:85]``
     - ``STUB_REF``
     - Layer ``l`` in bits ``[90+6l:85+6l]``: ``{lane - 2l, slot[4:0]}``, zero
       where the layer is not used
   * - ``[126:121]``
     - ``FIT_ID``
     - ``{candidate rank[4:0], combination}``
   * - ``[127]``
     - ``SAT``
     - A value saturated in the fit or in this beat's parameter fields. A
       chi-square field held at 255 does not set it.

A stub's slot is its position among the stored stubs of its lane in the event,
counting from 0 in arrival order.

.. list-table:: Trailer beat, ``tuser = 3``, ``tlast = 1``
   :header-rows: 1
   :widths: 14 20 66

   * - Bits
     - Field
     - Description
   * - ``[4:0]``
     - ``N_SENT``
     - Track beats sent in this frame
   * - ``[9:5]``
     - ``N_CUT``
     - Selected tracks not sent because the frame was truncated
   * - ``[10]``
     - ``TRUNC``
     - The frame was truncated
   * - ``[11]``
     - ``ABORT``
     - The frame was cut by a reset (see `Resets`_)
   * - ``[35:12]``
     - ``EVENT_ID``
     - As in the header, zero in an abort trailer
   * - ``[39:36]``
     - ``TAG``
     - As in the header, zero in an abort trailer
   * - ``[40]``
     - ``VTX_VALID``
     - The vertex window sum reached ``VTX_MIN_SUM``
   * - ``[56:41]``
     - ``VTX_Z0``
     - Vertex z0, two's complement, z LSB, zero when ``VTX_VALID`` is clear
   * - ``[69:57]``
     - ``VTX_SUM``
     - Weight sum of the vertex window, unsigned
   * - ``[93:70]``
     - ``VTX_MASK``
     - Bit ``i`` set when the ``i``-th track of the frame in sent order lies
       within ``VTX_WIN`` of ``VTX_Z0``, zero when ``VTX_VALID`` is clear
   * - ``[127:94]``
     - Zero
     -

The vertex fields are those of the event's selected tracks whether or not the
frame is truncated, so a truncated trailer carries the same vertex fields as
the trailer of the untruncated frame, and the mask bits of the cut tracks are
set by the same rule. An abort trailer has every vertex field zero.

Vertex
~~~~~~

Every event gets a primary-vertex estimate from a histogram of the z0 of its
selected tracks, that is the ``N_TRACKS`` tracks of its header, whether or not
they are sent. Let ``s = VTX_BIN_SHIFT``. A selected track is entered when:

- its ``SAT`` bit is clear,
- its layer count (the number of bits set in ``LAYER_MASK``) is at least
  ``VTX_MIN_LAYERS``,
- its bin ``b = (Z0 >>> s) + 64`` lies in 0 to 127.

An entered track adds its weight ``VTX_WEIGHT[min(31, |QPT| >>> 10)]`` to bin
``b``, so the weight is indexed by ``|QPT|`` in half-column steps and entry 31
covers everything beyond 15.5 columns. Bin ``b`` holds the sum ``H[b]`` of the
weights of its tracks, and bins outside 0 to 127 count as zero. Window ``k``,
for ``k`` from 0 to 127, has the sum ``W[k] = H[k - 1] + H[k] + H[k + 1]``.
The vertex window is the ``k`` with the largest ``W[k]``. Among windows of
equal sum the one with the larger ``H[k]`` wins, and among those the lowest
``k``. Then:

- ``VTX_SUM = W[k]``, which never saturates (24 tracks of weight 255 make
  6,120),
- ``VTX_VALID`` is set when ``VTX_SUM >= VTX_MIN_SUM``,
- ``VTX_Z0 = (k - 64) * 2^s + 2^(s - 1)``, the centre of bin ``k``, when
  ``VTX_VALID`` is set, and 0 otherwise,
- bit ``i`` of ``VTX_MASK``, for ``i < N_TRACKS``, is set when ``VTX_VALID``
  is set and ``|Z0 - VTX_Z0| <= VTX_WIN`` for the ``i``-th track in sent
  order. The test uses every selected track, entered or not. Bits at
  ``N_TRACKS`` and above are zero.

An event with no entered track has ``VTX_SUM = 0`` and ``VTX_VALID`` clear.
An event dropped whole sends no trailer, and its vertex is lost with it.
``VTX_CNT`` counts the trailers transferred with ``VTX_VALID`` set.

Back-pressure
~~~~~~~~~~~~~

The output never stalls the input. When ``tready`` is low the beat on the port
is held. When an event becomes due (cycle ``S + D_OUT``) while the previous
frame is still open, the previous frame presents no further track from that
cycle on. A track already on the port is held and sent, and the trailer
follows it with the counts of sent and cut tracks. ``TRUNC`` is set exactly
when ``N_CUT`` is not zero. The due frame's header follows that trailer, and
its tracks follow until the next event becomes due.

The output holds the record of an event from cycle ``S + 46``, when its stub
counts are final, until the cycle before its trailer is presented, and it
holds at most 16.
An event that reaches its ``S + 46`` while 16 are held is dropped whole: it
sends no beat, and it is counted in the ``DROPPED`` field of the next frame's
header, in ``EVT_DROP_CNT`` and in ``STATUS.EVT_DROP``. A dropped event still
becomes due at its ``S + D_OUT`` and ends an open frame there like any other.

A testbench therefore checks a truncated frame against the model's expected
frame as follows: the header matches, the ``N_SENT`` tracks sent are the first
``N_SENT`` tracks expected, and ``N_SENT + N_CUT`` equals ``N_TRACKS``.

Registers
---------

The APB4 slave has no wait states except on the table windows. Transfers may
follow each other back to back, with ``psel`` held high from the last access
phase of one into the setup phase of the next. Every register is 32 bits wide
and word aligned. An access is refused with ``pslverr`` and has no effect when
its address is unmapped or not word aligned, when it writes a read-only
register, when a write has a ``pstrb`` other than ``1111``, or when it writes a
value outside a field's legal range. Reserved bits read as zero and ignore
writes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Address
     - Name
     - Access
     - Reset
     - Description
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x4D544631``
     - Block identifier, ``0x4D544657`` in the wide build
   * - ``0x004``
     - ``CTRL``
     - RW
     - 0
     - ``[0] EN``: accept events. ``[1] RELOCK``: write 1 to unlock the slot
       timer. ``[2] CNT_CLR``: write 1 to clear every counter. Bits 1 and 2
       read as 0.
   * - ``0x008``
     - ``STATUS``
     - W1C
     - 0
     - Sticky error bits, see below
   * - ``0x00C``
     - ``IRQ_EN``
     - RW
     - 0
     - Interrupt enable, same layout as ``STATUS``
   * - ``0x010``
     - ``HT_THRESH``
     - RW
     - 5
     - ``[2:0]`` layers a Hough cell needs, legal 1 to 6
   * - ``0x014``
     - ``MIN_LAYERS``
     - RW
     - 4
     - ``[2:0]`` layers an r-z combination needs, legal 2 to 6
   * - ``0x018``
     - ``CHI2_CUT``
     - RW
     - 511
     - ``[8:0]`` largest ``CHI2_RPHI + CHI2_RZ`` a track may have
   * - ``0x01C``
     - ``Z0_WIN``
     - RW
     - 4800
     - ``[15:0]`` largest seed ``|z0|``, z LSB
   * - ``0x020``
     - ``COT_WIN``
     - RW
     - 8192
     - ``[15:0]`` largest seed ``|cot(theta)|``, LSB 2^-12
   * - ``0x024``
     - ``COLLECT_MARGIN``
     - RW
     - 0
     - ``[15:0]`` widening of each candidate phi window, 1/16 phi LSB
   * - ``0x028``
     - ``HT_KR``
     - RW
     - 0
     - ``[17:0]`` Hough increment per unit radius
   * - ``0x02C``
     - ``KF_KR``
     - RW
     - 0
     - ``[17:0]`` Kalman r-phi slope per unit radius
   * - ``0x040``
     - ``BANK_OWNER0``
     - RW
     - ``0xFFFFFFFF``
     - Owner lane of geometry banks 0 to 7, bank ``b`` in bits ``[4b+3:4b]``.
       Values 12 to 15 leave the bank unowned.
   * - ``0x044``
     - ``BANK_OWNER1``
     - RW
     - ``0xFFFFFFFF``
     - Banks 8 to 15, bank ``b`` in bits ``[4(b-8)+3:4(b-8)]``
   * - ``0x048``
     - ``SLOT_STATUS``
     - RO
     - 0
     - ``[0] LOCKED``, ``[7:4] TAG``: tag of the last event whose lane status
       is final. Both follow the lane logic with a delay of at most 4 cycles.
       ``TAG`` keeps its value through ``rst_n`` until the next event's lane
       status is final.
   * - ``0x050``
     - ``EVENT_CNT``
     - RO
     - 0
     - Events released
   * - ``0x054``
     - ``TRACK_CNT``
     - RO
     - 0
     - Track beats sent
   * - ``0x058``
     - ``STUB_DROP_CNT``
     - RO
     - 0
     - Stubs dropped by the geometry lookup
   * - ``0x05C``
     - ``LIST_FULL_CNT``
     - RO
     - 0
     - Stub matches refused by full candidate lists
   * - ``0x060``
     - ``FIT_DROP_CNT``
     - RO
     - 0
     - Fit jobs dropped
   * - ``0x064``
     - ``EVT_DROP_CNT``
     - RO
     - 0
     - Events dropped whole at the output
   * - ``0x068``
     - ``TRUNC_CNT``
     - RO
     - 0
     - Frames truncated
   * - ``0x06C``
     - ``CAND_OVF_CNT``
     - RO
     - 0
     - Events with a candidate overflow
   * - ``0x070``
     - ``LATE_FRAME_CNT``
     - RO
     - 0
     - Late frames discarded, all lanes
   * - ``0x074``
     - ``VTX_CNT``
     - RO
     - 0
     - Trailers transferred with ``VTX_VALID`` set
   * - ``0x080 + 4i``
     - ``LANE_ERR_CNT[i]``
     - RO
     - 0
     - Events in which lane ``i`` (0 to 11) had a status other than ``OK``
   * - ``0x100 + 32l``
     - ``R_NOM[l]``
     - RW
     - 0
     - ``[15:0]`` nominal radius of layer ``l`` (0 to 5), r LSB
   * - ``0x104 + 32l``
     - ``BEND_WIN[l]``
     - RW
     - 64
     - ``[9:0]`` half-width of the bend window, 1/64 column
   * - ``0x108 + 32l``
     - ``Z_WIN[l]``
     - RW
     - 160
     - ``[15:0]`` r-z residual window, z LSB
   * - ``0x10C + 32l``
     - ``VAR_PHI[l]``
     - RW
     - 0
     - ``[15:0]`` r-phi measurement variance, Kalman units
   * - ``0x110 + 32l``
     - ``VAR_Z[l]``
     - RW
     - 0
     - ``[15:0]`` r-z measurement variance, Kalman units
   * - ``0x200 + 4p``
     - ``INV_DR[p]``
     - RW
     - 0
     - ``[17:0]`` ``2^29 / (R_NOM[b] - R_NOM[a])`` for layer pair ``p``
   * - ``0x300``
     - ``VTX_BIN_SHIFT``
     - RW
     - 6
     - ``[3:0]`` log2 of the vertex bin width in z LSBs, legal 4 to 8
   * - ``0x304``
     - ``VTX_MIN_LAYERS``
     - RW
     - 4
     - ``[2:0]`` layers a track needs to enter the vertex histogram, legal 2
       to 6
   * - ``0x308``
     - ``VTX_WIN``
     - RW
     - 96
     - ``[15:0]`` largest ``|Z0 - VTX_Z0|`` of a track in ``VTX_MASK``, z LSB
   * - ``0x30C``
     - ``VTX_MIN_SUM``
     - RW
     - 1
     - ``[12:0]`` least window sum of a valid vertex, legal 1 to 6,120
   * - ``0x340 + 4j``
     - ``VTX_WEIGHT[4j + 3 : 4j]``
     - RW
     - see below
     - Vertex weights, entry ``i = 4j + n`` (``j`` 0 to 7) in bits
       ``[8n+7:8n]``, unsigned
   * - ``0x1000 + 8(32l + c) + 4v``
     - ``MS[l][c][v]``
     - RW
     - not reset
     - ``[15:0]`` scattering variance for layer ``l``, Hough column ``c`` and
       view ``v`` (0 r-phi, 1 r-z), Kalman units
   * - ``0x4000 + 16e + 4w``
     - ``GEO[e][w]``
     - RW
     - not reset
     - Geometry entry ``e`` (0 to 1023), word ``w`` (0 to 2). Word 3 is
       unmapped.

The reset value of ``VTX_WEIGHT[i]`` is the nearest integer to
``192 / (2i + 1)``, at most 100, which is about the pT in GeV/c of the toy
detector's track at the middle of half-column ``i``. From entry 0 to 31 the
values are 100, 64, 38, 27, 21, 17, 15, 13, 11, 10, 9, 8, 8, 7, 7, 6, 6, 5,
5, 5, 5, 4, 4, 4, 4, 4, 4, 3, 3, 3, 3 and 3. A weight of zero leaves its
range of ``|QPT|`` out of the histogram.

The layer pair index ``p`` runs over ``(a, b)`` with ``a < b`` in the order
``(0,1), (0,2), ..., (0,5), (1,2), ..., (4,5)``, so ``p`` goes from 0 to 14.

``STATUS`` bits, each set by the hardware when its condition occurs and cleared
by writing 1:

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Name
     - Set when
   * - ``[11:0]``
     - ``LANE_ERR``
     - Lane ``i`` had a status other than ``OK`` or sent a late frame
   * - ``[16]``
     - ``STUB_DROP``
     - A stub was dropped by the geometry lookup
   * - ``[17]``
     - ``CAND_OVF``
     - An event had a candidate overflow
   * - ``[18]``
     - ``LIST_FULL``
     - A candidate list refused a stub
   * - ``[19]``
     - ``FIT_DROP``
     - A fit job was dropped
   * - ``[20]``
     - ``TRACK_OVF``
     - More than 24 tracks passed selection in an event
   * - ``[21]``
     - ``OUT_TRUNC``
     - A frame was truncated
   * - ``[22]``
     - ``EVT_DROP``
     - An event was dropped whole at the output
   * - ``[23]``
     - ``KF_SAT``
     - A fit saturated
   * - ``[24]``
     - ``OUT_ABORT``
     - An abort trailer was sent after a reset

Counters are 32 bits and wrap.

Geometry table
~~~~~~~~~~~~~~

The table holds 1,024 entries in 16 banks of 64. Entry ``e`` is in bank
``e / 64``. A bank serves only the lane named by its owner field, so a sector
map fits when the module count of each lane, rounded up to a multiple of 64,
adds up to at most 1,024 over the twelve lanes.

.. list-table:: Geometry entry
   :header-rows: 1
   :widths: 12 14 74

   * - Word, bits
     - Field
     - Description
   * - 0 ``[19:0]``
     - ``PHI_REF``
     - phi of half-strip 0, two's complement, phi LSB
   * - 0 ``[31:20]``
     - ``DZ``
     - Segment pitch, unsigned, z LSB
   * - 1 ``[17:0]``
     - ``DPHI``
     - phi per half-strip, unsigned, 2^-11 phi LSB
   * - 1 ``[27:18]``
     - ``BSCALE``
     - q/pT per half-strip of bend, two's complement, 1/64 column
   * - 1 ``[29:28]``
     - ``OVERLAP``
     - Bit 0: module lies in the overlap with the lower neighbour sector, bit
       1: with the upper one
   * - 1 ``[31]``
     - ``VALID``
     - Entry in use
   * - 2 ``[15:0]``
     - ``R``
     - Radius, unsigned, r LSB
   * - 2 ``[31:16]``
     - ``Z_REF``
     - z of segment 0, two's complement, z LSB

Writes to words 0 and 1 go to staging registers, which no reset clears. A write
to word 2 commits ``{word 2, staged word 1, staged word 0}`` to the entry, so
software writes the three words in order. A read of any word reads the entry
from the table. The commit and the read each wait for a cycle in which the
entry's bank has no lookup; ``pready`` stays low until then. Such a cycle comes
at least once every 36 cycles while the lane that owns the bank sends no stub
after its trailer deadline, so a table access then never waits longer than 36
cycles. A lane that breaks its deadline can stretch the wait to 72 cycles.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - Quantity
     - LSB
   * - phi (stub, ``PHI0``)
     - 1/4096 of a Hough bin, where a bin is 1/60 of the sector width
   * - r
     - 1/32 mm
   * - z, ``Z0``
     - 1/16 mm
   * - ``QPT``
     - 1/2048 of a Hough column, where a column is 1/32 of the q/pT range
   * - ``COT``
     - 2^-12

The toy detector (``model/toysim.py``) sets the physical values: nine sectors,
so a sector is 40 degrees wide, and a q/pT range of plus and minus 1/3 c/GeV.

Concurrent requests
~~~~~~~~~~~~~~~~~~~

- A register read returns the value held in the setup phase of the transfer.
  A counter increment or a ``STATUS`` bit set at the clock edge that ends the
  setup phase, or later, shows in the next read only. A count or ``STATUS``
  bit that a datapath reset with ``L0 = E`` would no longer stop is in its
  register from edge ``E + 1`` on, and one that it would stop is not. A
  geometry-table read returns the entry as it is when the table port serves
  it.
- A register write takes effect at the clock edge that completes the
  transfer, so the next transfer, even back to back, reads the new value.
- A ``STATUS`` bit that is set by the hardware in the same cycle as a W1C write
  to it stays set.
- ``CTRL.CNT_CLR`` clears every counter. An increment in the same cycle is
  lost.
- A geometry commit and a stub lookup never use a bank in the same cycle.
  Stubs looked up before the commit see the old entry and later ones the new
  entry. A scattering-table write takes effect at the clock edge that
  completes it, and fit jobs that read the table before that edge take the
  old value.
- The geometry-table port serves no request while the datapath is in reset,
  so a geometry access that meets ``rst_n`` waits with ``pready`` low until
  the datapath is out of reset and then completes as usual. Scattering-table
  accesses never wait.
- A transfer under way when ``presetn`` falls is held with ``pready`` low and
  completes once the registers are out of reset. A read then returns the value
  after reset, and a write takes effect on the reset registers.
- The datapath sees a configuration write in the next cycle. Events in flight
  may see a mixture of old and new values, so software changes the
  configuration only while ``CTRL.EN`` is 0 and no event is in flight (for
  example, 400 cycles after clearing ``EN``).

Resets
------

``rst_n`` resets the datapath: every event in flight, the lanes, the slot
timer and the output framing. Registers, counters, status and both tables keep
their values, so a run can restart without reloading the tables.

``presetn`` resets ``irq``, the registers, the counters and ``STATUS``, which
take their reset values at ``L0`` of ``presetn``. It also holds the datapath
in reset, so it has every effect of ``rst_n`` as well. Table contents are
never reset.

A reset input that falls closes both streams at once. Let ``L0`` be the first
rising edge of ``clk`` at which ``rst_n`` or ``presetn`` is sampled low while
both were sampled high at the edge before. ``s_axis_tready`` and
``m_axis_tvalid`` are low from the fall of the input on, without waiting for
an edge, so no transfer happens on either stream at ``L0`` or later while the
block is in reset. A beat that was on ``m_axis`` and not taken before ``L0``
is withdrawn and never sent.

Both resets pass through a two-flop synchronizer. Let ``E0`` be the first
rising edge of ``clk`` at which the reset input is sampled high. The
synchronized reset rises just after the next edge, ``E1``, and the logic
behind the ports leaves reset at the edge after that, ``E2``. So
``s_axis_tready`` is high, and ``pready`` can be high, from just after ``E1``
on, and the first transfer that can complete does so at ``E2``, the first edge
at which the logic is out of reset. Before that ``s_axis_tready`` and
``pready`` are low.

``L0`` and ``E0`` are defined only if a reset input falls and rises at the
times of the data inputs, no earlier than 0.2 ns and no later than 3.75 ns
after a rising edge of ``clk``. While ``clk`` is stopped it may fall at any
time.

After a datapath reset every lane discards beats until its next header, the
slot timer is unlocked, and the event tag restarts at 0. A vertex being
filled or waiting for its trailer is discarded with its event. No event released
before the reset produces any more output.

Abort trailer
~~~~~~~~~~~~~

If the output had sent a header and its frame had not ended when the reset
came, the first beat after the reset is an abort trailer, so that the
receiver's packet is closed before the next header. It is presented from just
after ``E2``, so with ``tready`` high it is transferred at the edge after
``E2``. It has ``tlast`` and ``ABORT`` set and every other bit zero, that is
``N_SENT``, ``N_CUT``, ``TRUNC``, ``EVENT_ID`` and ``TAG`` are 0. It sets
``STATUS.OUT_ABORT``. It does not count as a truncated frame in ``TRUNC_CNT``
or ``STATUS.OUT_TRUNC``. The header of the cut frame was sent with the
event's full fields, and ``TRACK_CNT`` counts the track beats of the frame
that were transferred before ``L0``.

The open-frame state is cleared only by a trailer transfer or by both resets
being low in the same cycle, so power-up never sends an abort trailer.

Counts of events cut by a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_n`` never changes a counter or a ``STATUS`` bit. The counts made before
the reset stay, and an event cut by the reset counts nothing more. For an
event with slot start ``S`` whose header was not sent before the reset, what
has been counted depends on ``L0`` as follows. The full count is the one the
event would have made without the reset, as given by its header fields and
lane status codes.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Counts
     - Full count when
     - Nothing when
     - Otherwise
   * - ``EVENT_CNT``
     - ``L0 >= S + 1``
     - ``L0 <= S``
     -
   * - ``LANE_ERR_CNT``, ``STATUS.LANE_ERR``
     - ``L0 >= S + 37``
     - ``L0 <= S + 36``
     -
   * - ``STUB_DROP_CNT``, ``STATUS.STUB_DROP``
     - ``L0 >= S + 46``
     - ``L0 <= S``
     - Part
   * - ``EVT_DROP_CNT``, ``STATUS.EVT_DROP``, for an event dropped whole
     - ``L0 >= S + D_OUT - 1``
     - ``L0 <= S + D_OUT - 2``
     -
   * - ``CAND_OVF_CNT``, ``LIST_FULL_CNT``, ``FIT_DROP_CNT`` and the
       ``STATUS`` bits ``CAND_OVF``, ``LIST_FULL``, ``FIT_DROP``,
       ``TRACK_OVF``, ``KF_SAT``
     - ``L0 >= S + D_OUT``
     - ``L0 <= S``
     - Part

A part is anything from nothing to the full count, because these counts are
made as the event's stubs are looked up and its candidates and fits are
processed. An event is dropped whole when it reaches ``S + 46`` with 16
records held (see `Back-pressure`_). It is counted only when it becomes due,
like the ``DROPPED`` field that reports it, so a reset before then loses the
event and its count together. ``TRACK_CNT``, ``TRUNC_CNT`` and ``VTX_CNT``
count the beats and trailers transferred before ``L0``, and
``LATE_FRAME_CNT`` and the late frame's ``STATUS.LANE_ERR`` bit the headers
transferred before ``L0 - 1``.

``presetn`` clears every counter and ``STATUS``, so after it the counts
start again from the events after the reset.

Small configuration
-------------------

Defining ``MTF_SMALL`` builds the block at the size of the formal proofs.
The lane ports are two lanes wide. Every other port, every format and every
register keeps its position and width, and the slot schedule and the output
latency are those of the full size. What changes is listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Quantity
     - Full size
     - ``MTF_SMALL``
   * - Lanes
     - 12
     - 2
   * - Layers
     - 6
     - 2
   * - Lanes per layer
     - 2 (lanes ``2l`` and ``2l + 1``)
     - 1 (lane ``l``)
   * - Stubs per lane per event
     - 32
     - 4
   * - Hough array, columns x bins
     - 32 x 64
     - 4 x 8
   * - Candidates and tracks per event
     - 24
     - 4
   * - Fits per event (two per candidate)
     - 48
     - 8
   * - Kalman engines
     - 8
     - 2
   * - Geometry banks (entries)
     - 16 (1,024)
     - 4 (256)
   * - ``HT_THRESH`` reset and legal range
     - 5, 1 to 6
     - 2, 1 to 2
   * - ``MIN_LAYERS`` reset and legal range
     - 4, 2 to 6
     - 2, 2 to 2
   * - ``VTX_MIN_LAYERS`` reset and legal range
     - 4, 2 to 6
     - 2, 2 to 2

Each lane is one layer, so the lane select bit of ``STUB_REF`` is always 0
and a fit always uses both layers, which are also the seed pair. Only lane
fields, layer fields and pair entries that exist are mapped (``LANE_ERR_CNT``
0 and 1, layer registers 0 and 1, ``INV_DR`` 0). The scattering table keeps
its address layout, a stride of 32 columns per layer, of which columns 0 to 3
are mapped. ``BANK_OWNER0`` holds the owners of banks 0 to 3 in bits
``[15:0]``. The other nibbles and ``BANK_OWNER1`` accept writes and read as
zero. Header lane status fields and the lane bits of ``STATUS`` exist for
lanes 0 and 1, and the ``LAYER_MASK`` and ``STUB_REF`` fields for layers 0
and 1. The higher bits of these fields are zero.
Geometry entries 256 to 1023 are unmapped. A stub with a module ID of 256
or more is dropped and counted like one on an unowned bank.

The toy detector keeps the full-size Hough cell at this size (the same
``HT_KR`` and ``KF_KR``), so the small array covers the centre of the
full-size array, 4 bins in phi0 and 2 columns in q/pT on each side of zero.

The block sustains a full event in every slot at this size: four candidates
with two combinations each, that is 8 fits, in consecutive slots, are all
started before ``S_F + T_FIT_DEADLINE`` at every phase of the start calendar
(``make unit/kf_small``, 1,000 such events and no drop).

Wide build
----------

Defining ``MTF_WIDE`` builds the block with a Hough array of 64 q/pT columns
by 64 phi0 bins. The column width is that of the default build, so the array
covers twice the ``|q/pT|``, plus and minus 2/3 c/GeV in the toy detector,
which reaches a pT of 1.5 GeV/c. Lanes, stubs, candidates, fits, engines,
the slot schedule, ``D_OUT`` and ``D_VTX`` are those of the default build.
``MTF_WIDE`` together with ``MTF_SMALL`` builds the small configuration with
8 columns. What changes is listed below, and everything else is as above.

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Item
     - Default build
     - ``MTF_WIDE``
   * - Hough array, columns x bins
     - 32 x 64 (small 4 x 8)
     - 64 x 64 (small 8 x 8)
   * - Stub beat bend field
     - ``[4:0]``, 5 bits
     - ``[38:32]``, 7 bits, and ``[4:0]`` zero
   * - Track beat ``QPT`` LSB
     - 1/2048 column
     - 1/1024 column
   * - Vertex weight index
     - ``min(31, |QPT| >>> 10)``
     - ``min(31, |QPT| >>> 9)``
   * - ``MS[l][c][v]`` address
     - ``0x1000 + 8(32l + c) + 4v``
     - ``0x1000 + 8(64l + c) + 4v``, ``c`` 0 to 63
   * - ``MS`` r-phi entry (``v = 0``)
     - ``[15:0]``
     - ``[17:0]``
   * - ``KF_KR`` legal range
     - 0 to 262,143
     - 0 to 196,607
   * - ``ID``
     - ``0x4D544631``
     - ``0x4D544657``
   * - ``MS`` r-z entry (``v = 1``)
     - ``[15:0]``
     - ``[15:0]``, so bits 17 and 16 are reserved

The wide bend is two's complement in half-strips, like the default one, and
reaches plus and minus 63 half-strips. The zero bits of the stub beat are
covered by the CRC and not checked. The ``QPT`` field keeps its 17 bits and
position, so it covers plus and minus 64 columns. The vertex weights keep the
physical meaning of their index. A write of ``KF_KR`` above 196,607 is
refused with ``pslverr``, because a larger value can wrap the r-phi seed of
the fit, and the same limit holds in the small wide configuration. In the small wide configuration the
scattering table keeps the stride of 64 columns per layer, of which columns
0 to 7 are mapped.

