Martigny-TF verification
========================

The reference is a transaction-level model in Python (``model/``), written
from the interface specification and the architecture notes. It takes a
stimulus file and gives the output beats that the chip must send. The
SystemVerilog testbench replays the same stimulus file into the lanes and the
APB port and compares every output beat with the model's file.

File formats
------------

Stimulus files are text, one record per line, written by ``model/toysim.py``
or by a test's own generator. Blank lines and lines starting with ``#`` are
ignored.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Line
     - Meaning
   * - ``C <addr> <data>``
     - APB write of ``data`` to byte address ``addr`` (both hex), applied in
       file order before the first event
   * - ``E <slot>``
     - Starts the frames of one event, sent in slot ``slot`` (decimal,
       increasing). Slot ``k`` begins ``36 k`` cycles after the testbench's
       first slot.
   * - ``L <lane> <skew> <token> ...``
     - The frame of lane ``lane`` for the current event, starting ``skew``
       cycles after the slot begins. A token is a beat of 16 hex digits, or
       ``-`` for one idle cycle. ``tlast`` is set on a beat of type ``11``;
       a ``!`` after a beat inverts it. A lane without an ``L`` line sends
       nothing for the event.
   * - ``T <slot> <key>=<value> ...``
     - Truth of one generated particle, ignored by the chip. The toy detector
       writes ``id`` (particle number in the event, from 0), ``q``, ``pt``
       (GeV/c), ``qpt`` (c/GeV), ``phi0`` (rad from the sector centre),
       ``cot``, ``z0`` (mm) and ``eta``.
   * - ``U <slot> <id> <lane>:<index> ...``
     - The stubs of particle ``id``: each is the stub beat number ``index``
       (from 0, counting only stub beats) in the ``L`` line of lane ``lane``
       of the same event. Noise stubs are not listed.

A lane sends one token per cycle, so every beat's cycle follows from its
slot, its skew and its place in the line. If a frame would start before the
lane's previous frame has ended, it starts in the cycle after that frame's
last token. The testbench presents every beat in its cycle, because the
lanes never stall, and the model takes the same cycles as arrival cycles.

Expected and received beats use the same format, one beat per line:
``H``, ``K`` or ``R`` (header, track, trailer) and 32 hex digits.

Testbench
---------

The top-level testbench (``dv/tb/tb_top.sv``) drives ``mtf_top`` from one
stimulus file and checks every output beat against the model's expected
file. Verilator builds it from ``dv/tb/tb_top.f``, which reads the RTL list
``rtl/mtf_top.f`` and the bound checkers (``dv/checkers/checkers.f``) first.
Each run is one case, chosen with ``+case=<name>``.
The stimulus is given with ``+stim=X.hex``, and the other files follow from
its name unless a plusarg names them:

.. list-table::
   :header-rows: 1
   :widths: 22 28 50

   * - Plusarg
     - Default
     - Contents
   * - ``+exp``
     - ``X.exp``
     - Expected beats from ``model/mtf_model.py``
   * - ``+out``
     - ``X_tracks.out``
     - Received beats, written by the bench
   * - ``+stim2``, ``+exp2``
     - ``X_post.hex``, ``X_post.exp``
     - Events after a reset in mid-traffic, run through the model on their own
   * - ``+counts``
     - ``X.cnt``
     - The model's ``LIST_FULL_CNT``, ``FIT_DROP_CNT`` and ``KF_SAT`` for the
       stimulus, one ``<name> <value>`` line each, written by
       ``model/case_stim.py counts``
   * - ``+counts2``
     - ``X_post.cnt``
     - The same counts for the events after a reset in mid-traffic, or for
       the second run of ``vtx_weights_runs``
   * - ``+event_counts``
     - ``X_events.cnt``
     - The same counts for each event of ``X.hex``, one
       ``EVENT <i> LIST_FULL_CNT <n> FIT_DROP_CNT <n> KF_SAT <0|1>`` line per
       released event, written by ``dv/tests/event_counts.py`` from the
       model. Every case in which ``rst_n`` alone cuts the first stimulus
       needs it
   * - ``+stall_seed``
     - none
     - Seed of the random ``tready`` pattern. A case with random stalls
       fails without it or when the seed draws no stall, and make passes the
       case's own ``STALL_SEED.<case>`` from ``dv/cases.mk``
   * - ``+apb_gap``
     - 1
     - Idle cycles between APB transfers. At 0, the default of
       ``apb_back_to_back``, every transfer's setup phase follows the
       previous access phase with ``psel`` held high
   * - ``+cut_event``, ``+cut_offset``
     - the case's own
     - Event of the first stimulus and edge after its ``S`` at which a
       reset rule case (``reset_dp_counts`` and the eighteen after it in
       ``dv/cases.mk``) samples its reset input low, for probing the edges
       of the count rules by hand. The case's purpose checks may then fail
   * - ``+trace``
     - off
     - Prints every lane header and trailer accepted and every output beat
       with its cycles
   * - ``+watchdog``
     - from the stimulus size
     - Cycle limit of the run

The bench is made of plain SystemVerilog modules and classes:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - File
     - Role
   * - ``mtf_lane_bfm.sv``
     - One per lane. It presents each beat from its scheduled cycle and holds
       it until it is accepted, so a beat never counts as sent while
       ``tready`` is low. It logs the cycle of every header and trailer sent.
   * - ``mtf_apb_bfm.sv``
     - APB4 master. Write and read tasks check ``pslverr`` against the
       expected answer and the wait states (none on registers, at most 36 on
       the tables).
   * - ``mtf_out_bfm.sv``
     - Output sink. ``tready`` is high, random with short stalls from the
       case's seed, or held low by the case. It records every beat with the cycle it
       appeared and the cycle it was accepted, writes the received beats file
       and asserts the AXI4-Stream rules, including no gap between the
       tracks of a frame.
   * - ``mtf_scoreboard.sv``
     - Compares frames with the expected file and keeps the expected counter
       ranges and ``STATUS`` bits.
   * - ``tb_pkg.sv``
     - Register map, output field positions, file parsing, and a slot timer
       that follows the lane transfers.
   * - ``mtf_kf_shift_mon.sv``
     - Bound into every ``mtf_kf_update``. It counts the updates whose r-phi
       ``x1`` gain is shifted left, for ``kf_sat_gain_shift``.

The bus models drive their pins with blocking assignments, and the reset
sequences run in a task of their own. Both work around Verilator 5.052,
which applies the non-blocking updates of a task called from several places
in source order and fails to elaborate the bench when one ``fork`` holds
more than one APB call.

A case runs as follows. Both resets are held low for 8 cycles while every
flop starts from a random value (``+verilator+rand+reset+2`` from the
Makefile). The ``C`` lines are written through APB, and every write is
checked for ``pslverr`` against the register map. The first slot begins 4
cycles after the last write, and slot ``k`` begins ``36 k`` cycles after it.
Once the last event's frame is due, the bench reads back every register and
every table word written, the counters, ``STATUS``, ``IRQ_EN`` with ``irq``,
and ``SLOT_STATUS``. It then prints three ``SUMMARY`` lines (frames, tracks,
truncations, drops, aborts, worst latency, and the cycles of low ``tready``
with the random stalls and their seed) and ``PASS <case>`` or
``FAIL <case>`` exactly once. A run that reaches the watchdog limit fails.

Checks
~~~~~~

- Frames arrive in order, each once, and every beat equals the model's beat.
  A truncated frame must have the expected header, its ``N_SENT`` tracks
  must be the first ones expected, and ``N_SENT + N_CUT`` must equal
  ``N_TRACKS``. No track may be presented once the next event is due, the
  trailer may not appear before then, and ``TRUNC`` must be set exactly when
  ``N_CUT`` is not zero.
- A dropped event must be counted in the next header's ``DROPPED``. When it
  reached ``S + 46``, 16 records must have been held, that is 16 earlier
  frames whose trailer had not yet been presented. An event that was sent
  must have found fewer than 16.
- The bench's own slot timer takes the accepted headers, locks on the first
  one, opens the windows of plus and minus 8 cycles, unlocks after 4 empty
  slots, on ``CTRL.RELOCK`` or when ``CTRL.EN`` is cleared, relocks no
  earlier than ``S + 37`` of the last event, and counts late frames, among
  them a lane's further header in a window it has joined. Its reference IDs and
  its number of released events must agree with the model. Each header must
  be presented in cycle ``S + D_OUT``, or in the cycle after the previous
  trailer if that frame ended later.
- The latency of a track is its transfer cycle minus the cycle of the
  event's last input trailer, leaving out trailers after ``S + 34``. It must
  not exceed 320 cycles when ``tready`` has been high since the frame was
  due. The worst value is printed.
- ``m_axis_tvalid`` and ``s_axis_tready`` must be low at ``L0``, the first
  edge that samples a reset input low, and at every edge after it until the
  block leaves reset, and ``s_axis_tready`` must be high whenever both reset
  inputs have been high for four cycles. ``pready`` must be low while
  ``presetn`` holds the register file in reset.
- After a reset that cut an open frame, the first beat must be the abort
  trailer: ``tlast`` and ``ABORT`` set, every other bit zero, on the port at
  the edge after ``E2``, with ``m_axis_tvalid`` low at ``E2``. No abort
  trailer may appear otherwise, power-up included. Since its ``TRUNC`` is
  clear, the bench does not count it as a truncated frame in ``TRUNC_CNT``
  or ``STATUS.OUT_TRUNC``.
- Counters must lie in the range given by the expected headers and the
  received beats. The range is exact when no reset cut the run. For an event
  that ``rst_n`` cut before its frame was sent, the bench applies the table
  of the interface specification (Resets, Counts of events cut by a reset)
  to ``L0`` and the event's slot start in the bench timer. Every count is
  then exact where the table gives the full count or nothing, and lies
  between nothing and the event's full count where it gives a part.
  ``LIST_FULL_CNT`` and ``FIT_DROP_CNT`` count stub matches and fit jobs,
  and ``KF_SAT`` follows fits that were not selected, so the headers cannot
  give them. Their full count for each event comes from the model's counts
  of each event (``+event_counts``), which must agree with the headers'
  flags and add up to the stimulus counts file (see `Test plan`_).
  ``LATE_FRAME_CNT`` must equal the bench timer's count.
- The first header after a reset must have ``DROPPED`` 0 unless the output
  dropped an event after the reset. The events dropped before an ``rst_n``
  reset are found from the records held when each reached ``S + 46``.
- Every ``STATUS`` bit that an event or a late frame caused must be set, and
  no bit may be set without a cause. ``KF_SAT`` may also be set by a fit
  that was not selected, so it is taken from the counts file, which covers
  every fit. ``irq`` must equal the OR of ``STATUS`` and
  ``IRQ_EN`` two cycles after a register write.
- Every property of every event-marker contract holds at each unit, the
  input assumptions included: ``mtf_event_front_chk.sv`` states those of
  ``mtf_link_rx``, ``mtf_stub_fmt``, ``mtf_stub_buf`` and ``mtf_ht`` as
  concurrent assertions, and ``mtf_event_back_chk.sv`` binds the back-half
  contracts themselves with ``UNIT_PROOF = 1``. The slot-grid checks of
  ``mtf_link_rx`` apply only while the lanes keep the grid of the first
  header.
- ``mtf_link_rx_vote_chk`` (in ``mtf_link_rx_chk.sv``) checks every close
  of ``mtf_link_rx`` against the vote rule, in every window and whatever
  the headers. It keeps the slot timer of ``link_rx_relock`` on the lane
  ports, takes the first header of each lane in a window and, at the window
  end, counts the headers that carry each event and bunch ID pair. The
  largest group gives the reference IDs, and on a tie the group that holds
  the lowest lane. The close must come ``L_IN + T_CLOSE - 1`` cycles after
  the window end and carry these IDs. A lane without a header must have the
  code ``MISSING``, a lane whose IDs differ must have ``MISMATCH``, and no
  other lane may have either code. The cover points ``c_lane0_outvoted``
  (``lane_id_mismatch``) and ``c_tie_to_lane0`` (``lane_id_tie``) show that
  the cases reach a lost vote of lane 0 and a tie. The checker has been
  run in the following cases, which pass with it:

  - ``make top/<case>`` for ``lane_id_mismatch``, ``lane_id_tie``,
    ``skew8``, ``skew9``, ``crc_error``, ``missing_lane_phase``,
    ``late_lane_50``, ``lane_errors``, ``lane_second_header``,
    ``lane_reserved_bits``, ``slot_unlock``, ``relock_traffic``,
    ``en_traffic``, ``overlong_frame``, ``back_to_back`` and
    ``single_muon``,
  - ``make top/<case>`` for ``reset_mid_frame``, ``reset_dp``,
    ``reset_both``, ``reset_apb``, ``reset_dp_close``, ``reset_overlap``,
    ``reset_dp_edges``, ``reset_both_edges``, ``reset_apb_mid_frame`` and
    ``reset_dp_then_apb``,
  - ``make top_small/<case>`` for ``small_full_load`` and
    ``small_fit_load``.

- Each case checks that its stimulus does what the case is about (for
  example, a CRC error in ``crc_error`` or 4-, 5- and 6-layer fits in
  ``mixed_layers_stall``), so that a change of generator cannot leave a case
  that tests nothing.

Resets in mid-traffic
~~~~~~~~~~~~~~~~~~~~~

The reset cases run a first stimulus and assert the reset while a frame of
its second half is open. In ``reset_mid_frame`` ``tready`` is held low from
that frame's header on, so that the frame is cut by the reset. The reset
input is low for 6 cycles. Then a second stimulus runs with the same
configuration, and its expected output is the model's for those events
alone, preceded by the abort trailer when a frame was open.

- ``rst_n`` alone: the registers, counters and tables must keep their
  values, so the configuration is not written again. The first lane beat of
  the second stimulus is presented in the first cycle with ``rst_n`` high
  and must be accepted exactly 3 cycles later, when ``s_axis_tready`` rises.
  A geometry-table read issued while ``rst_n`` is low must complete only
  after the datapath is out of reset and return the table's value.
- ``presetn`` alone: an APB read of ``ID`` starts its setup phase in the
  first cycle with ``presetn`` high and must complete 3 cycles later. Every
  register must then read its reset value, so ``SLOT_STATUS`` reads 0 though
  events were closed before the reset. Only the registers are written
  again, so the second stimulus also checks that the geometry and scattering
  tables kept their contents.
- Both inputs together (``reset_both``): the run after the reset is that of
  ``presetn`` alone. The frame state of the output port is reset as well, so
  no abort trailer may follow.

Five more cases hold ``tready`` low from 3 cycles before the reset, so that
the reset surely cuts a frame with tracks, and check the first cycle after
each reset at every port:

- ``reset_dp_edges`` (``rst_n`` alone) reads and writes ``CHI2_CUT`` inside
  the reset, back to back, and both must complete without a wait state,
  because the register file is not in reset. The next transfer, a geometry
  read, has its setup phase in the first cycle with ``rst_n`` high and may
  complete no earlier than ``E2``. ``tready`` is high again inside the
  reset, so ``m_axis_tvalid`` must stay low while the output could take a
  beat.
- ``reset_apb_mid_frame`` (``presetn`` alone) must send the abort trailer,
  because ``presetn`` resets the datapath too. ``tready`` stays low until 4
  cycles after ``E2``, so the trailer waits on the port and the stream rules
  apply to it.
- ``reset_both_edges`` lowers both inputs while the frame is held. No abort
  trailer may follow.
- ``reset_overlap`` lowers ``rst_n``, then ``presetn`` 2 cycles later, and
  raises ``rst_n`` 2 cycles later again, while ``presetn`` stays low for 6
  cycles. Both inputs are low at two edges, so no abort trailer may follow,
  and the lanes and ``pready`` open only at the ``E2`` of ``presetn``.
- ``reset_dp_then_apb`` sends an ``rst_n`` pulse and, 4 cycles after its
  ``E2``, a ``presetn`` pulse, with ``tready`` low throughout. The open-frame
  state is cleared only by a trailer transfer or by both inputs low together,
  so the abort trailer owed after ``rst_n`` must still be the first beat after
  ``presetn``.

In every case but ``reset_dp_edges`` an APB read of ``ID`` has its setup
phase in the first cycle with ``presetn`` high and must complete at ``E2``.
In all five a trailer beat outside any frame is presented on lane 11 from the
third cycle of the reset, and it must be taken at ``E2`` exactly and
discarded. The cases with ``tready`` low check that exactly one abort trailer
was sent after the reset, or none when both inputs were low together.

Every reset case checks that both streams close at ``L0`` and that an abort
trailer owed is on the port at the edge after ``E2``. Nineteen more cases
place the reset at a chosen edge against the slot start ``S`` of one event
of the first stimulus, so that the rules of the interface specification
(Resets) are met exactly at their edges. Seventeen of them lower ``rst_n``
alone.
``tready`` is high from ``E0`` on, so an abort trailer owed must be taken at
``E2 + 1``. At the end the bench prints ``EVENT_CNT``, ``STUB_DROP_CNT``,
``EVT_DROP_CNT``, ``CAND_OVF_CNT``, ``LIST_FULL_CNT``, ``FIT_DROP_CNT`` and
every ``LANE_ERR_CNT`` with the expected range.

For ``STUB_DROP_CNT`` and the counts of the ``S + D_OUT`` row the table of
the specification gives a part, anything from nothing to the full count,
from ``S + 1`` to one edge before the full-count bound. The cases one edge
before a bound sit on the last edge of that part, where a case can only
fail by counting more than the full count or by counting another event, so
each stimulus below keeps the flag or the drop out of the events after the
cut one. At ``S`` and before, and from the full-count bound on, the bench
expects exactly nothing or exactly the full count, for every count of the
table.

- ``reset_dp_counts`` has a lane error in every event from event 5 to
  event 18, of every kind but a late frame, and one stub per event on a bank
  that its lane does not own. The reset is sampled low at ``S + 37`` of
  event 12, which is ``S + 1`` of event 13. So event 12's lane errors and
  event 13 must be counted, event 11's dropped stub in full, and event 12's
  dropped stub may be. None of these events has been sent.
- ``reset_dp_counts_before`` runs the same stimulus with the reset one edge
  earlier, so that neither event 12's lane errors nor event 13 may be
  counted.
- ``reset_dp_counts_stubs`` runs it with the reset at ``S + 46`` of event 12,
  where its dropped stub must be counted.
- ``reset_dp_dropped`` holds ``tready`` low from the header of frame 1 on.
  Sixteen records are then held when event 17 reaches ``S + 46``, so it and
  every later event are dropped whole. The reset is sampled low at
  ``S + D_OUT - 1`` of event 19, so exactly events 17, 18 and 19 count in
  ``EVT_DROP_CNT``, and the first header after the reset must have
  ``DROPPED`` 0.
- ``reset_dp_dropped_before`` runs the same stimulus with the reset one edge
  earlier, so that event 19 may not be counted.
- ``reset_dp_close`` holds an output beat for 3 cycles and lowers ``rst_n``
  so that it is sampled low at ``S`` of an event, while every lane presents
  a beat of its frame. Neither stream may take a beat at ``L0``, and the
  event may not count in ``EVENT_CNT``.
- ``reset_dp_overflow`` has one event, event 12, with a candidate overflow
  and a full candidate list (40 muons spread over phi0 and a bundle of six
  close muons). No other event before or after the reset has either flag or
  a dropped fit. The reset is sampled low at ``S + D_OUT`` of event 12,
  before its header is sent, so ``CAND_OVF_CNT`` must be 1, ``LIST_FULL_CNT``
  the model's count of refused matches (6) and both ``STATUS`` bits set.
- ``reset_dp_overflow_before`` runs the same stimulus with the reset one
  edge earlier, where both counts may be anything from 0 to the full count.
- ``reset_dp_overflow_start`` runs it with the reset sampled low at ``S`` of
  event 12, so ``CAND_OVF_CNT`` and ``LIST_FULL_CNT`` must be 0 and neither
  ``STATUS`` bit may be set. The events between the last frame sent and
  event 12 are cut inside their part, and none of them has a flag.
- ``reset_dp_track_ovf`` cuts event 12 in the same way, the only event with
  more than 24 tracks passing selection (27 in the stimulus as generated).
  It holds 14 pairs of muons, each pair with one q/pT, phi0 and
  cot(theta) and z0 150 mm apart, so most candidates keep two tracks that
  share no stub. The other events are those of ``dv/tests/reset_stim.sh``.
  At ``S + D_OUT`` of event 12 ``STATUS.TRACK_OVF`` must be set.
- ``reset_dp_track_ovf_before`` runs the same stimulus with the reset one
  edge earlier, where ``TRACK_OVF`` may be set or clear, and
  ``reset_dp_track_ovf_start`` runs it with the reset at ``S``, where it
  must be clear.
- ``reset_dp_kf_sat`` cuts event 12, the only event with a saturated fit.
  It holds a muon whose phi0 lies 0.02 to 0.1 bin past the edge of the
  Hough range, as in ``kf_sat_phi_edge``, and nine muons of the toy
  detector. The first muon's fitted ``PHI0`` saturates and ownership
  removes its track, so the header's ``SAT`` is clear and only the
  model's counts of each event (``X_events.cnt``) show the saturation. At
  ``S + D_OUT`` of event 12 ``STATUS.KF_SAT`` must be set.
- ``reset_dp_kf_sat_before`` and ``reset_dp_kf_sat_start`` run the same
  stimulus one edge earlier, where ``KF_SAT`` may be set or clear, and at
  ``S``, where it must be clear.
- ``reset_dp_late_drop`` sends lane 5 eight cycles behind the other lanes
  with 32 stubs, and in events 0 to 12 its last stub is on a bank that lane
  5 does not own. That stub arrives in cycle ``S + 31``, so it cannot be
  looked up earlier. Events 13 to 19 drop no stub. The reset is sampled low
  at ``S + 46`` of event 12, so ``STUB_DROP_CNT`` must be exactly 13.
- ``reset_dp_late_drop_before`` runs it with the reset one edge earlier,
  where ``STUB_DROP_CNT`` may be 12 or 13.
- ``reset_apb_dropped`` and ``reset_both_dropped`` run the stimulus and the
  ``tready`` pattern of ``reset_dp_dropped``, with ``presetn`` alone or both
  inputs falling at the same edge in place of ``rst_n``. After the reset the
  bench writes the configuration registers again and sends the second
  stimulus. Before it does, every register must read its reset value, so
  ``SLOT_STATUS`` must have lost the tag of the last event closed before the
  reset, which the bench requires to be other than 0. The first header after the reset
  must have ``DROPPED`` 0, the counters must hold the counts of the second
  stimulus only, and an abort trailer must follow ``presetn`` alone but not
  both inputs together.

In the six ``TRACK_OVF`` and ``KF_SAT`` cases the script and the bench
both check that the cut event sets its own flag and none of the others
(candidate overflow, full list, dropped fit, track overflow, saturated
fit), and that no other event before or after the reset sets any of them.

Fit drops are not part of these cases. No legal stimulus that we know of
drops a fit job, because a full event of 48 fits starts every fit before its
deadline at every phase of the calendar (``fit_full_load``,
``fit_load_phases``). The ``S + D_OUT`` rule of ``FIT_DROP_CNT`` and
``STATUS.FIT_DROP`` is therefore untested at the top level.

The interface specification defines ``DROPPED`` after a ``presetn`` reset
only through the rule that ``presetn`` has every effect of ``rst_n``. The
field's own description names a datapath reset.

Register unit bench
~~~~~~~~~~~~~~~~~~~

``dv/unit/regs/tb_regs.sv`` drives ``mtf_regs`` alone with the APB bus model,
back to back, and pulses its statistics inputs so that requests meet in one
cycle. The expected values are the interface notes' outcomes:

- a W1C write to ``STATUS.CAND_OVF`` in the cycle the bit is set leaves it
  set, and the same write alone clears it,
- a read of ``EVENT_CNT`` whose setup phase ends at an increment returns the
  old count, and the next read the new one,
- ``CTRL.CNT_CLR`` in the cycle of an increment leaves ``EVENT_CNT`` at 0.

The bench counts each meeting at the clock edge and fails unless it happened
exactly once. ``mtf_regs_stat_chk`` asserts the first and the last rule in
every bench that contains ``mtf_regs``.

The same bench checks the vertex registers, ``VTX_CNT`` and the scattering
window against the register table of the interface specification:

- the reset values, with the weight table computed from its formula, and the
  weights on ``cfg_vtx_weight``,
- every value of the ``VTX_BIN_SHIFT`` and ``VTX_MIN_LAYERS`` fields and the
  edges of ``VTX_MIN_SUM``, where a refused write leaves the register as it
  was,
- ``VTX_CNT`` under the rules of ``TRACK_CNT`` and after ``presetn``,
- every ``MS`` entry at its address for the build, read back and compared
  with ``cfg_ms``, with the reserved bits of each view set in some writes,
- ``KF_KR`` at and above its limit of 196,607 in the wide build.

It is built four times: ``unit/regs``, and ``unit/regs_small``,
``unit/regs_wide`` and ``unit/regs_wide_small``, whose file lists define
``MTF_SMALL``, ``MTF_WIDE`` or both. ``mtf_regs_chk`` asserts the legal ranges
of the vertex registers and of the wide ``KF_KR``, and that no r-z entry
reaches ``cfg_ms`` with more than 16 bits. ``mtf_regs_stat_chk`` asserts
that a ``stat_vtx`` pulse reaches ``VTX_CNT`` two edges later.

Vertex histogram unit bench
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/unit/z0_hist/tb_z0_hist.sv`` drives ``mtf_z0_hist`` alone as track_sel
would: a marker every 36 cycles or later, then the event's tracks two per
cycle, with tags from 0 after each reset. ``dv/unit/z0_hist/gen_vectors.py``
writes the stimulus and the expected record of every event, which it
computes from the rules of the interface specification (Vertex) in its own
few lines of Python, not from the model or the RTL. The bench runs it at the
start into ``build/unit/<bench>/`` and compares every field of every record
and its cycle. It runs as ``unit/z0_hist`` and, with ``MTF_SMALL`` and 4
tracks per event, as ``unit/z0_hist_small``.

The directed events are an empty event, a lone track at every bin shift,
two adjacent bins with unequal and equal weights, two equal windows apart,
tracks in bins 0 and 127 and one bin outside at every shift where that
exists, saturated tracks, too few layers, all weights and a range of weights
zero, the weight index at its edges, every track in one bin at weight 255
(a sum of 6,120 at full size), pairs in one, neighbouring and close bins,
tracks at ``VTX_WIN`` and one past it, ``VTX_MIN_SUM`` just met and just
missed, and datapath resets one cycle after a marker, in the fill, in the
last cycle before the record and one cycle too late to stop it. 1,500 random
events follow, with a new random configuration every 25 events. All but a
few follow each other every 36 cycles.

``mtf_z0_hist_chk`` is bound into every bench that holds the unit. It checks
the track handshake, one record per marker at its cycle and tag, the bins
and window sums empty at every event's first add, every window sum equal to
its three bins when the tree reads them, and the tree's result against its
own search of the 128 windows. Its cover points are a win decided by the
centre bin, one decided by the lowest window, tracks entered in bins 0 and
127, tracks rejected one bin below and above, a pair in one bin, a record
with and without a vertex, and a reset during a fill. Both benches hit every
one of them.

Running
~~~~~~~

``make test CASE=<case>`` generates the case's stimulus and expected files in
``build/tb/cases/<case>/`` with ``dv/tests/cases/<case>.sh``, builds the
bench in ``build/top/`` and runs it. ``make test`` runs every case in
``TOP_CASES`` (``dv/cases.mk``). For the fit accuracy of a larger sample::

   python3 model/toysim.py --events 2000 --seed 11 --muons 1 --noise 300 --out build/mu.hex
   make test CASE=fit_accuracy STIM=build/mu.hex

This runs the model on ``build/mu.hex``, the bench writes
``build/mu_tracks.out``, and ``model/compare.py build/mu.hex
build/mu_tracks.out --double --print-misses`` scores the received tracks.

The accuracy and efficiency figures of the README come from two such runs,
the 2,000 events above and 10,000 single muons without noise
(``--events 10000 --seed 11 --noise 0``). Both ran the bench binary that
``make test`` builds, with the arguments of its ``fit_accuracy`` rule, and
then ``model/compare.py``. The 10,000-muon run needs ``RUN_TIMEOUT=2400`` on
a loaded machine. Both runs were repeated after the Kalman update was split
into its stage modules, and the 2,000-event run also after the unreached
handoff path of the track selection was removed. They gave the same figures
and 0 differences against the model.

Small configuration
~~~~~~~~~~~~~~~~~~~

The same bench is also built with ``MTF_SMALL`` into ``build/top_small/``.
Its cases are listed in ``SMALL_CASES`` (``dv/cases.mk``) and run as
``make top_small/<case>``, part of ``make test``. The case script exports
``MTF_SMALL=1``, so ``model/toysim.py`` writes a stimulus for 2 lanes and
``model/mtf_model.py`` the expected beats at that size. The toy detector then
keeps its two inner layers, one lane each, and draws muons of pT above 30
GeV/c within 3 bins of the sector centre, inside the small Hough array. Every
check of the full-size bench applies unchanged.

The Kalman unit bench also runs at this size as ``unit/kf_small``, with
vectors written by ``dv/unit/kf/gen_vectors.py`` under ``MTF_SMALL=1``. Its
``full_load`` segment sends 1,000 events of 8 fits, one every 36 cycles and
one cycle later every 11 events, so that the events meet every phase of the
96-cycle start calendar, and checks that no fit is dropped and that every
result comes at its calendar cycle.

In the wide build the same bench runs as ``unit/kf_wide`` (``-DMTF_WIDE``)
and ``unit/kf_wide_small`` (both defines), with vectors written under
``MTF_WIDE=1``, so the expected results come from the wide model. The
single fits take the edges of the wide array (plus and minus 31.99 columns)
instead of 15.99, and the generator stops if a toy fit with all layers at an
edge column has ``SAT`` set. The ``coarse`` segment writes r-phi entries of
``0x3FFFF``, so that ``VAR + MS`` passes the clamp of ``Vr``, and the
``kr_high`` segment writes ``2^18 - 1``, which the engine clamps to 196,607.
Both benches passed with 0 differences (``make unit/kf_wide``, 50,733
results, and ``make unit/kf_wide_small``, 8,772 results).

``unit/stub_fmt`` checks ``mtf_stub_fmt`` alone against the model's stub
format (``model/mtf_front.py``), in all four builds (``unit/stub_fmt``,
``_small``, ``_wide`` and ``_wide_small``). ``dv/unit/stub_fmt/gen_vectors.py``
draws every geometry entry, the bank owners (some banks unowned), the bend
windows and ``HT_KR``, including the extreme ``BSCALE`` values and bend
windows of 0 and 1,023. The bench writes the table through the table port,
reads back its first and last entry, and then sends random raw stubs on
every lane, some to foreign banks and invalid entries. Every formatted stub
and drop pulse is compared at its cycle, the column fields only where
``win_valid`` is set. In the wide builds each beat carries random bits in
``[4:0]``, which must not change the result. At full size the default run
compares 18,400 stubs and 15,353 drops and the wide run 18,446 stubs (1,197
windows touching column 0 or 63) and 15,176 drops, with 0 differences.

At the top level the full small load is run by ``small_fit_load``. Its stubs
are placed by ``model/case_stim.py`` on the toy detector's modules, in two
groups per event. In each group two candidates of one Hough bin, two columns
apart, share the two stubs of one layer, and each takes one stub of the
other layer whose bend reaches its own column only. Every event then has 4
candidates with two seed pairs each, and the generator keeps an event only
if the model gives it 8 fit jobs. ``case_stim.py fits`` writes the model's
fit jobs per event beside the stimulus (``stim.fits``), and the bench
requires 8 in every event. The job checks of the formal twins stay on
through the whole run.

Only 4 tracks leave per event at this size, so the 4 fits of an event that
are not sent are checked only through the selection, the header flags and
``FIT_DROP_CNT``. The same 208 events also pass in Icarus on the RTL from
unknown flop values, with 1,248 output beats equal to the model's in 184 s
(``make gate-rtl/tb_gate_case GATE_CASE=small_fit_load GATE_EVENTS=208``).
On the netlist only the first three events have been run (see
`Gate level`_).

Wide build
~~~~~~~~~~

``MTF_WIDE=1`` in the environment selects the wide build in ``model/``, as
the define does in ``rtl/mtf_defs.vh``, and with ``MTF_SMALL=1`` the small
wide configuration of 8 columns. The model then reads the bend from bits
``[38:32]``, centres the bend window on column 32, votes and reads out 64
columns with the wider scan order, writes ``QPT`` at 1/1024 column, maps the
scattering table at 64 columns per layer with 18-bit r-phi entries, clamps
the r-phi variance at ``2^18 - 1`` and ``K`` at 196,607, refuses a larger
``KF_KR`` write and reads ``ID`` as ``0x4D544657``. The vertex model takes
its weight index from ``TRK_QPT_FRAC``, so it gives ``|QPT| >>> 9`` in this
build. Without the variable every output is unchanged. We checked this by
generating the stimulus and expected files of nine default cases and two
toy samples with their ``compare.py --double`` figures before and after the
change, and they are identical.

The toy detector keeps the column width and doubles the q/pT range to plus
and minus 2/3 c/GeV, draws muons from 1.5 GeV/c, writes the 7-bit bend and
keeps the module count of every layer. Noise stubs take bends up to 30
half-strips, a quarter past the 24 of an edge-column track, as the default
build's noise reaches 15 against 12. Its modules are wider, up to 1,450
half-strips on the outer layer, so that a 1.5 GeV/c track at either edge of
the owned phi range still crosses the outer layers. The map needs 1,024
geometry entries under the bank rule, as before. ``model/kf_tables.py``
writes the scattering table at 64 columns and counts the entries it would
clip. None is clipped, 60 of the 384 r-phi entries exceed 65,535 and the
largest is 190,971.

``model/tests/test_wide.py`` runs the wide model in a separate process and
checks values worked out by hand from the specification: the sizes and
formats against ``rtl/mtf_defs.vh`` at both sizes, a stub beat and its bend
window at the edges, the phi0 bins of a stub with one bin per column, the
keep and rank rule across columns 31 and 32 and at columns 0 and 63, the cap
with 30 kept cells in each half, the ``QPT`` of a fit that stays at the seed
of columns 0 and 63, the ``MS`` addresses, widths and variance clamp, the
``KF_KR`` range, the toy geometry and table, and toy muons of both charges in
the edge columns with ``SAT`` clear.

The bench is built with ``-DMTF_WIDE`` into ``build/top_wide/`` and with
both defines into ``build/top_wide_small/``. The cases are listed in
``WIDE_CASES`` and ``WIDE_SMALL_CASES`` (``dv/cases.mk``), run as ``make
top_wide/<case>`` and ``make top_wide_small/<case>``, and are part of
``make test``. Each script ``dv/tests/cases/wide_<case>.sh`` exports
``MTF_WIDE=1`` and writes the stimulus, the expected beats and the exact
counts. Every output beat is compared with the model.

The unit benches of the wide Hough array and Kalman unit (``unit/ht_wide``,
``unit/kf_wide`` and ``unit/kf_wide_small``) check those units alone, and
``dv/unit/ht/gen_vectors.py --wide`` run on this model writes the committed
``ht_wide_vectors.txt`` unchanged.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Case
     - Bench checks of
     - Stimulus
   * - ``single_muon``
     - ``single_muon``
     - 20 events of one toy muon from 1.5 to 100 GeV/c
   * - ``qpt_edges``
     - ``qpt_edges``
     - Five runs of 8 events of two muons and 50 noise stubs, at q/pT 0,
       plus and minus 0.01 c/GeV (columns 31 and 32) and plus and minus
       0.665 c/GeV (1.504 GeV/c, columns 0 and 63)
   * - ``phi_edge``
     - ``phi_edge``
     - 30 events of three muons within a bin of the owned range's edges
   * - ``outer_edge``
     - ``phi_edge``
     - 40 events of two 1.504 GeV/c muons of one charge, both charges,
       within a bin of the owned range's edges. The script requires a stub
       of every muon on the outermost layer.
   * - ``cand_cap``
     - ``readout_cap_over``
     - 40 events of 64 toy muons over phi0, each kept only if the model
       keeps more than 24 cells in each half of the array
   * - ``full_rate``
     - ``full_rate``
     - 1,000 events of 384 stubs in consecutive slots
   * - ``fit_full_load``
     - ``fit_full_load``
     - 1,000 events of 48 six-layer fit jobs from ``model/wide_stim.py
       full-load``. They alternate between 24 candidates spread over every
       group of eight columns and 24 candidates in the edge columns, from
       muons of both charges at 1.504 to 1.511 GeV/c. The sort sends the 24
       tracks of highest pT, so only the second kind sends tracks from the
       edge columns. Those events also overflow the candidate cap with
       five-layer cells beside the edge tracks, which rank below the
       six-layer ones.
   * - ``small_full_load`` (small wide)
     - ``small_full_load``
     - 200 events with both lanes full
   * - ``small_bend_win_<w>`` (small wide)
     - ``small_bend_win_<w>``
     - The stimulus of the small case of that name, with ``w`` of 256 (the
       centre of the small wide array, as a control), 257, 300, 512 and
       1,023. Every event must send a track.

The bench's ``qpt_edges`` check counts ``QPT`` in columns of the build's
LSB. The script of the wide case also checks on the model's beats that there
is a track within a column of zero on each side, tracks in columns 31 and
32, a track in each edge column, and no ``SAT`` in any track or header. The
bench takes the wide ``MS`` stride, ``ID`` and ``KF_KR`` range from
``rtl/mtf_defs.vh``.

The wide targets are make targets outside CI: ``make accuracy-wide`` (the
model alone, as ``make accuracy``), ``make fit-accuracy-wide`` (the bench on
10,000 muons from 1.5 to 100 GeV/c, scored by ``compare.py --double``),
``make efficiency-wide`` (the bench on 2,000 events of one muon and 300 noise
stubs) and ``make throughput-wide`` (the worst latencies of the wide
``full_rate``, ``fit_full_load`` and ``cand_cap``). The wide build keeps
the schedule of the default build, so its worst latency by the
specification is also 314 cycles after the last input trailer (``S + 298``
against a trailer at ``S - 16``). The figures are in the README.

Wide Hough unit
~~~~~~~~~~~~~~~

The Hough unit bench also runs in the wide build as ``unit/ht_wide``
(``tb_ht`` built with ``MTF_WIDE``). Its vectors,
``dv/unit/ht/ht_wide_vectors.txt``, are written by
``dv/unit/ht/gen_vectors.py --wide`` from the model under ``MTF_WIDE=1``,
and the script stops if the model does not give 64 columns. They hold the
events of the default vectors, whose cells all lie inside the wide array,
and these added ones:

- ties across the centre pair (columns 31 and 32) and across the stage
  boundaries (30 and 29, 33 and 34), where the outer pair of one wave stage
  meets the inner pair of the next,
- cells in the edge columns 0, 1, 62 and 63 and at bins 0 and 63, and
  stubs with large increments that vote into the edge columns,
- 64 kept cells in one stage (columns 21 and 42) and kept cells in all four
  columns of one stage (8, 9, 54 and 55),
- the cap with 12, 13, 25 and 30 kept cells in each half.

The bench checks 105 events and 999 candidate records against the model,
with the bound checker on.

Gate level
~~~~~~~~~~

``make gate`` runs the benches of ``dv/gate/`` in Icarus Verilog on a netlist
of ``GATE_TOP`` at the small size (``mtf_top`` by default). The cell models
are read without their timing checks, so every cell is zero-delay and every
flop starts unknown. The SRAM macros run on the project's own models
(``dv/gate/mtf_sram_*.v``), which give unknown data for an unknown enable or
address.

The buffers of synthesis are removed before the compile, because with them,
even as assignments, Icarus took the small top past 7 GB. ``dv/gate/run.sh``
reads the netlist into Yosys with the SG13G2 Liberty cells as black boxes,
maps every buffer and delay cell (``sg13g2_buf_*``, ``sg13g2_dlygate4sd*``)
to a plain connection with ``dv/gate/unbuffer_map.v``, joins the nets with
``opt_clean -purge`` and writes the netlist again. The netlist keeps its
function by construction, as long as every mapped cell is a buffer, so the
script first checks in the Liberty file that each cell of the map has one
input ``A`` and one output ``X`` with the function ``A``. It fails when a
buffer or delay cell is left after the map, for example a size that the map
does not name.

.. list-table::
   :header-rows: 1

   * - Bench
     - Design
     - Check
   * - ``tb_gate``
     - ``mtf_top``
     - Both resets held for 40 cycles with idle inputs, then every control
       output (``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``,
       ``pready``, ``pslverr``, ``irq``) known in each of 200 cycles from the
       fourth cycle after release.
   * - ``tb_gate_case``
     - ``mtf_top``
     - The first ``GATE_EVENTS`` events (3) of ``GATE_CASE``
       (``small_full_load``) from reset, the configuration written through
       APB, and every output beat equal to the model's for the cut stimulus,
       with no beat in the 200 cycles after the last.
   * - ``tb_gate_stub_fmt``
     - ``mtf_stub_fmt``
     - Control outputs known after reset, and three words of every geometry
       bank written and read back.

A flat synthesis of the small top does not finish, so its netlist is joined
from parts by ``dv/gate/netlist.sh``. Every unit under ``mtf_top`` is
synthesized alone by the flow with ``syn/config.mk`` at the small size,
``mtf_kf`` from one netlist of ``mtf_kf_engine`` and its own glue, and the
top glue with the units as black boxes. The part netlists are then appended
to the glue, as the flow's own netlist link does.

``make gate-rtl`` runs the same benches on the RTL, where the RAM wrappers are
flop models. Icarus also starts every register of the RTL at X, but it takes
the else branch of an ``if`` on an unknown condition, so the RTL run is more
optimistic than the netlist run. It is fast enough for the whole case
(``make gate-rtl GATE_EVENTS=200``).

Three kinds of unknown value have been found on the small top, and all were
removed in the RTL:

- A shift by an unknown amount is unknown even when the shifted value is
  zero, so ``mtf_track_sel`` decodes the claim and release of a track set per
  set instead of shifting by the set number.
- Synthesis can build logic that does not depend on a register from XOR terms
  that cancel only when the register is known. The lane CRC of
  ``mtf_link_lane`` is reseeded by every header, but the netlist of lane 0
  still read the unknown old value, so the CRC register is now reset.
- The same folding happens around RAM read data. In ``mtf_kf_engine`` the
  start select of the covariance seed and the layer operand were merged into
  the product ``df_in * in_a`` of the r-phi view, which then read the P and
  layer RAM read registers before their first read. The first fits of each
  engine came out with unknown QPT, PHI0 and r-phi chi-square fields, and the
  selection result built from them had unknown N_TRACKS, TRACK_OVF and SAT.
  The read register of the ``mtf_ram_1r1w`` flop model is now cleared by
  reset. This removes simulation pessimism only, because a start selects the
  seed, so any known content of the register gives the same result.

With all three changes, ``make gate`` passed on the joined small-top
netlist. The figures below are with ``mtf_z0_hist`` synthesized as a part
of its own, and were measured by ``make gate GATE_CORES=1`` with the
default ``GATE_MEMORY``, except the last row. The run came before the
vertex-field copy of ``mtf_track_sel`` became one register per entry
(``5e7887b``) and before ``syn/config.mk`` gave the small ``mtf_z0_hist``
the library's default wire-load model (``701ed86``). ``make gate`` has not
been run since.

.. list-table::
   :header-rows: 1

   * - Step
     - Result
     - Time
   * - Synthesis of the 12 parts and the top glue, one at a time
     - 1,188,991 cells with the synthesis buffers, 9 of them in the top glue
     - 23 min
   * - Buffer removal and compile, for each bench
     - 817,400 cell instances in the module text, 435,153 after removal
     - 142 s
   * - ``tb_gate``
     - PASS, every control output known in each of the 200 cycles
     - 53 s
   * - ``tb_gate_case`` on ``small_full_load``
     - PASS, 17 output beats equal to the model's
     - 376 s
   * - ``tb_gate_case`` on ``small_fit_load``
       (``make gate/tb_gate_case GATE_CASE=small_fit_load``)
     - PASS, 18 output beats equal to the model's
     - 387 s

Every trailer of both cut stimuli has ``VTX_VALID`` set and a non-zero
``VTX_MASK``, so the comparison covers the output of the ``mtf_z0_hist``
netlist as well. The benches of ``make gate-rtl`` pass on the same RTL in
31 s together.

Sampled every 15 s, buffer removal reached 6.1 GB resident in Yosys and the
Icarus compile 5.4 GB, so ``GATE_MEMORY`` stays at 7,000,000 kB. The largest
part synthesis (``mtf_kf_engine``) took 1.2 GB.

Test plan
---------

Every case runs on the full RTL of ``rtl/mtf_top.f`` with the bound
checkers, from random flop values. Among the checkers,
``mtf_ram_1r1w_chk`` asserts on every instance of ``mtf_ram_1r1w`` that no
read and write of one address fall in the same cycle, and the ``kf`` unit
bench compiles it as well. ``mtf_track_sel_chk`` asserts as
``a_no_handoff_write`` that every fit reaching ``mtf_track_sel`` finds its
own event being compared, the rule for the fits of consecutive events given
under track selection in ``doc/architecture.rst``. ``next_event_fits``
tests it at the smallest separation, 1 cycle, in 21 handovers. The APB bus
model leaves one idle cycle between transfers, except in
``apb_back_to_back``. The status column is from the
last run of ``.ci/run`` on a clean clone.

The cases from ``qpt_tie`` to ``fit_full_load_stall``, ``kf_sat_unselected``,
``kf_saturation`` and ``fit_load_phases`` take their stubs from
``model/case_stim.py``. It gives every stub a geometry entry of its own, so
that its phi, r and z are exact, and it stops unless the model shows what
the case is about. ``kf_sat_gain_shift`` builds its stubs with the same
builder in its own script.

Every case comes with the model's counts file (``model/case_stim.py
counts``), so ``LIST_FULL_CNT``, ``FIT_DROP_CNT`` and ``STATUS.KF_SAT`` are
checked against the model. The control cases (``en_traffic``,
``relock_traffic``, ``en_stub_window``) count the stimulus that their model
run sees. The reset cases need a second file for the events after the reset
(``X_post.cnt``):

- A reset of ``presetn`` (``reset_apb``, ``reset_apb_edges``,
  ``reset_apb_write``, ``reset_apb_mid_frame``, ``reset_both``,
  ``reset_both_edges``, ``reset_overlap``, ``reset_dp_then_apb``,
  ``reset_apb_dropped``, ``reset_both_dropped``) clears the counters and
  ``STATUS``, so only the events after it are counted, and the check is
  exact.
- A reset of ``rst_n`` alone (``reset_dp``, ``reset_mid_frame``,
  ``reset_dp_edges``, the seventeen ``rst_n`` reset rule cases,
  ``vtx_reset_fill`` and ``vtx_reset_wait``) keeps them. The counts of an
  event cut in flight follow the table of the interface specification
  (Resets), and an event sent before the reset counts in full. The full
  ``LIST_FULL_CNT``, ``FIT_DROP_CNT`` and ``KF_SAT`` of each event of the
  first stimulus come from a third file (``X_events.cnt``), which
  ``dv/tests/event_counts.py`` writes from the model's results for each
  event. The bench checks that it adds up to ``X.cnt`` and agrees with the
  ``LIST_FULL``, ``FIT_DROP`` and ``SAT`` flags of the expected headers.
  ``KF_SAT`` must then be set when an event that counts in full saturated a
  fit, and may be set when an event cut inside its part did.

``vtx_weights_runs`` has a second file for its second run, which follows the
first with no reset, so the counters and ``STATUS`` carry the first run's
counts. The bench checks them against the first file once the first run has
drained, and at the end against the sum of both files, with ``KF_SAT`` set
when either file sets it.

In the cases built on ``model/toysim.py`` the model's counts are 0, apart
from ``LIST_FULL_CNT`` in ``record_fifo_stall`` (1), ``list_full``,
``kf_sat_phi_edge`` and the three ``reset_dp_overflow`` cases, and
``KF_SAT`` in ``kf_sat_phi_edge``, ``kf_sat_cot_edge``, ``kf_sat_qpt``,
``kf_sat_z0`` and the three ``reset_dp_kf_sat`` cases. In the other
``rst_n`` cases among them every event's counts in ``X_events.cnt`` are
therefore 0, and like the rest these cases mostly check that no count and
no ``KF_SAT`` appears without a cause.

``list_full``, ``kf_sat_phi_edge`` and ``kf_sat_cot_edge`` reach the two
counts on the toy detector's own modules and configuration, with muons that
``model/toysim.py`` carries through its layers and 100 noise stubs per
event. Their case scripts build the events with the toy detector's
functions and stop unless the model shows the count in every event:

- ``list_full`` sends a bundle of six muons per event from one vertex, with
  q/pT within 5 %, phi0 within 0.2 bin and eta within 0.02 of each other.
  The bundle's candidate meets more than four stubs on some layers, and
  the model refuses 2 to 14 matches per event.
- ``kf_sat_phi_edge`` sends a muon whose phi0 lies 0.02 to 0.1 bin past the
  edge of the Hough range (32 bins from the sector centre), on alternate
  sides, and a muon in the owned range. The first is found in the edge bin
  with six layers, and its fitted ``PHI0`` saturates at the limit of its
  18-bit field. Ownership removes that track, so only ``STATUS.KF_SAT``
  shows it.
- ``kf_sat_cot_edge`` sends a steep track with ``|cot(theta)|`` from 1.995
  to 2.02 and ``|z0|`` from 314 to 321 mm, z0 of the opposite sign, with the
  sign alternating from event to event. Its stubs on layers 0 to 2 lie on the
  helix, on the outer module of layer 0 and the inner modules of layers 1 and
  2, and its stubs on layers 3 to 5 lie at the helix's phi on the last segment
  of the barrel, which the helix has left. The seed takes ``R_NOM``, so it
  sees the two seed stubs 4 mm further apart than they are and passes
  ``COT_WIN`` (8192, that is 2.0) and ``Z0_WIN``. The fit takes the true radii
  and sends the track with ``COT`` held at the limit of its 14-bit field and
  ``SAT`` set. The event also holds a muon and 100 noise stubs.

With the toy detector's configuration a sent track cannot saturate any
other field:

- The stubs of one Hough cell lie within one bin of phi0 at ``r = 0`` plus
  the column's spread ``k r``, and the collection margin adds 1/8 bin on each
  side. A line through such stubs from 230 to 1,080 mm leaves the column's
  q/pT by about 3 columns at most, while the ``QPT`` field reaches 16 columns
  past the edge of the array.
- A fitted ``Z0`` stays within about 20 mm of a seed that ``Z0_WIN`` holds to
  300 mm, and the field reaches 512 mm.

Other legal register settings reach ``QPT`` and ``Z0`` in a sent track, and
one more case reaches the left shift of the r-phi gain. ``PHI0`` cannot
saturate in a sent track under any setting.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - Target
     - Case
     - How it is reached
   * - ``QPT``
     - ``kf_sat_qpt``
     - ``KF_KR`` at its reset value 0, so the engines take ``K = 4096``
       while ``HT_KR`` stays at 72,095. The fitted slope is that of the
       stubs, so ``QPT`` is the true q/pT times 72,095 / 4,096 and leaves
       its field (32 columns) above 1.82 columns. ``kf_sat_gain_shift``
       also sends a saturated ``QPT``, with ``KF_KR`` equal to ``HT_KR``,
       once ``x1`` has saturated
   * - ``PHI0``
     - none
     - Not reachable, see below
   * - ``COT``
     - ``kf_sat_cot_edge``
     - Toy detector's configuration, steep track at the end of the barrel
   * - ``Z0``
     - ``kf_sat_z0``
     - ``Z0_WIN`` at 0xFFFF, so a seed may lie past the field's 512 mm. A
       seed ``z0`` must still fit its 16-bit job field, that is 2,048 mm
   * - r-phi ``x1`` gain shifted left
     - ``kf_sat_gain_shift``
     - Radii, phi windows and variances chosen for it, below

A saturated ``PHI0`` is -131,072 or 131,071 phi LSB, that is 32 bins from
the sector centre. Ownership keeps a track only if
``-122,880 <= PHI0 < 122,880`` (30 bins), and no register moves that range,
so a track whose ``PHI0`` saturates is removed by ownership whatever the
configuration. ``kf_sat_phi_edge`` saturates it in a fit that is not sent.

``kf_sat_qpt`` and ``kf_sat_z0`` use the toy detector's modules with one
register changed, and 20 events of two muons and 100 noise stubs each.
Their scripts stop unless the model sends the saturated track with ``SAT``
and header ``SAT`` in every event:

- ``kf_sat_qpt`` sends a muon of pT 3 to 10 GeV, whose ``QPT`` saturates,
  and a muon of pT 40 to 100 GeV of the other charge, whose ``QPT`` stays
  inside the field, with the charges alternating from event to event. The
  seed's slope follows ``K`` and the stubs' slope follows ``HT_KR``, so the
  first muon's r-phi chi-square saturates at 255. The track passes the toy
  detector's ``CHI2_CUT`` of 320 because its r-z chi-square is small.
- ``kf_sat_z0`` sends a muon with ``|z0|`` from 530 to 640 mm and
  ``cot(theta)`` of the other sign from 0.5 to 1.5, which crosses every
  layer inside the barrel, and a muon from the toy detector's distribution.
  The first muon's ``Z0`` saturates, at the upper limit in 10 events and
  the lower in 10.

A left shift of the r-phi ``x1`` gain ``round(g1 y, L - k1 - kr)`` needs a
gain ``v1 res / S`` of at least 2^32, because ``|g1| >= 2^15`` and
``y > 2^16``. With ``P`` positive semidefinite, ``|v1| <= sqrt(P11 (S - V))``,
so the gain is at most ``sqrt(P11) |res| / (2 sqrt(V))``, that is
``2^10.5 |res|`` with ``P11 <= 2^31`` and ``V >= 256``. The shift therefore
needs a residual of at least 2^21.5 in units of ``x2`` (45 bins). Collected stubs lie at most 19 bins apart in phi, 17 from the
windows of two layers with nominal increments 0 and 0xFFFF and one more on
each side from ``COLLECT_MARGIN`` at 0xFFFF, so the residual must come from
a prediction far outside the stubs. A hill climb on the model over the
windows, radii, variances and ``KF_KR`` (40 starts of 4,000 steps, a script
run once and not kept in the repository) reached a shift of 1 at best. The
fit of ``kf_sat_gain_shift`` came from a looser
search and was then moved into the windows. Its shift of -1 comes in the
update after the one that saturates ``x1`` and ``x2``. The case sends it in
two events, a mirror pair with exact stubs in the manner of
``model/case_stim.py``:

- ``HT_KR`` and ``KF_KR`` are 65,536, so a stub's increment is its radius,
  and ``R_NOM`` is 0 or 0xFFFF, so that the phi windows of the layers lie up
  to 16 bins apart. ``COLLECT_MARGIN`` is 0xFFFF, ``BEND_WIN`` 0 (one
  column), ``HT_THRESH`` 1 and ``CHI2_CUT`` 511.
- Layer 0 has ``VAR_PHI`` 0xFFFF and the others 0 or 1, with ``MS`` 0 in
  the candidate's column. Layers 1 to 3 lie within 70 r LSB of each other
  and about 1,000 r LSB outside layer 0.
- Layer 2 lies 16 bins from layer 1 in phi, and its update saturates
  ``x1`` and ``x2``. Layer 3 then meets a residual of 2^23 with ``S`` near
  2^10.6, and its ``x1`` gain of about 2^32.5 is shifted left by one bit,
  positive in the first event and negative in the mirrored one.
- A stub on lane 1, outside the window of layer 0, makes the candidate
  alone. The fit is sent with ``QPT`` saturated, ``PHI0`` inside the owned
  range and ``SAT`` set.

The case script also requires that the model's started fits shift the r-phi
``x1`` gain left exactly once with each sign. The bench checks the same in
the engines with a bound monitor (``dv/tb/mtf_kf_shift_mon.sv``) on the
stage-11 registers that ``mtf_kf_clamp_chk`` reads for view 0. Their shift
amount ``sh1`` is ``1 - n`` for the ``round(g y, n)`` of the architecture
notes. We took this from the run, where both updates with ``n = -1`` in
the model show ``sh1 = 2`` and the model's ``g y`` (3,011,327,205 and its
negative), so the monitor counts a left shift when ``sh1`` is 2 or more.

The model schedules the fit jobs cycle by cycle (``model/mtf_calendar.py``).
The jobs of candidate rank ``k`` arrive at ``S_F + T_JEV + 1 + k``, take the
calendar's starts oldest first, wait in the 16-entry FIFO and are dropped
by the overflow and deadline rules of the architecture notes. The jobs
of an event that are still waiting after the choice in
``S_F + T_FIT_DEADLINE - 1`` leave the FIFO before that cycle's arriving
jobs are written, as in the ``kf`` unit bench, and a candidate without a
job keeps its arrival cycle. The specification leaves both points open,
and the model takes these readings. Only the
started jobs are fitted, and their count, the header's ``FIT_DROP`` and
``FIT_DROP_CNT`` follow from this schedule. The model does not know the
calendar phase of the first slot, because the stimulus gives cycles from
the testbench's first slot and the calendar counts from reset. It therefore
schedules every run at all 12 phases (96 at the small size) and stops with
an error when the started fits or the drops of any event differ between
them. They agree in the model runs of every case script in
``dv/tests/cases/``.

No top-level case reaches ``FIT_DROP_CNT``. An event holds at most 24
candidates of two jobs each, and a full event leaves exactly 16 jobs in the
FIFO at every phase. In ``fit_full_load`` and ``fit_load_phases`` the model's
worst fill is 16 at each of the 12 phases of ``S_F``, and in
``small_fit_load`` it is 8 (``model/case_stim.py fill --stim <file>``). The
drop itself is tested in the ``kf`` unit bench and, in the model, by
``model/test_calendar``. That test checks overflow and deadline drops at
both sizes and compares the schedule with the one of the unit bench's
vector generator on 20 runs of 20 overlapping events each.

.. list-table::
   :header-rows: 1
   :widths: 20 56 24

   * - Case
     - What it checks
     - Status
   * - ``empty_event``
     - Hand-written stimulus of three events without stubs: missing lanes, a
       lane 3 cycles late, an empty slot, idle tokens. Header, trailer, tags
       and timing
     - Passes
   * - ``single_muon``
     - One muon per event, no noise
     - Passes
   * - ``multi_muon``
     - 10 muons and 300 noise stubs per event
     - Passes
   * - ``full_rate``
     - 1,000 events of 384 stubs in consecutive slots, no drop, latency
     - Passes
   * - ``fit_accuracy``
     - 100 single-muon events, then ``model/compare.py`` on the received
       tracks; any sample with ``STIM=``
     - Passes
   * - ``back_to_back``
     - Events in consecutive slots with different candidates
     - Passes
   * - ``mixed_layers_stall``
     - 4-, 5- and 6-layer fits at full load with random short ``tready``
       stalls
     - Passes
   * - ``lane_id_mismatch``
     - Wrong event ID on lane 0 and on lane 6, wrong bunch ID on lane 9
     - Passes
   * - ``lane_id_tie``
     - Two groups of six headers in two events: the group of lane 0 wins,
       once with a wrong bunch ID
     - Passes in ``make top/lane_id_tie``
   * - ``skew8``
     - Two lanes skewed by 8 cycles, no late frame
     - Passes
   * - ``skew9``
     - A lane skewed by 9 cycles: late frames, lane ``MISSING``
     - Passes
   * - ``crc_error``
     - CRC errors on two lanes; the model gives the same tracks as with
       those lanes removed
     - Passes
   * - ``cand_cap``
     - 1,000 events with 24 candidates each, no fit dropped
     - Passes
   * - ``geo_banks``
     - All 16 geometry banks owned, a stub on a foreign bank per event
       dropped and counted
     - Passes
   * - ``record_fifo_stall``
     - ``tready`` low for 2 cycles, one slot and 8 slots: every event once,
       in order, none dropped
     - Passes
   * - ``random_init``
     - Two events right after power-up and configuration
     - Passes
   * - ``overlap_stubs``
     - Muons through the phi overlap of one layer. In every event a
       candidate's list holds two stubs of one muon from two modules of a
       layer, counted with the model by the case script
     - Passes
   * - ``equal_qpt_pair``
     - A muon pair of opposite charge with equal ``|q/pT|`` and mirrored
       phi0. The fitted ``|QPT|`` of the two tracks differ, so the ``|QPT|``
       tie-break of the track order is not reached
     - Passes
   * - ``phi_edge``
     - Muons within one bin of the owned phi0 range
     - Passes
   * - ``qpt_edges``
     - Tracks near q/pT zero and at the edge of the array
     - Passes
   * - ``missing_lane_phase``
     - A lane missing in one event; later headers keep ``S + D_OUT``
     - Passes
   * - ``late_lane_50``
     - A lane 50 cycles late in one event: only that lane flagged, no extra
       event
     - Passes
   * - ``reset_mid_frame``
     - ``rst_n`` while a frame is stalled: abort trailer before the next
       header
     - Passes
   * - ``reset_dp``
     - ``rst_n`` alone in mid-traffic, lane beat in the first cycle after it,
       geometry read that waits through the reset
     - Passes
   * - ``reset_apb``
     - ``presetn`` alone in mid-traffic, APB transfer in the first cycle
       after it, tables kept
     - Passes
   * - ``apb_regs``
     - Reset values, refused accesses, legal ranges, readback,
       ``CTRL.RELOCK`` in a gap of three empty slots, counters, ``STATUS``
       write-one-to-clear, ``irq``, ``CTRL.CNT_CLR``. Reserved bits are set
       in a write to every read-write register, to an ``MS`` entry of each
       view and to four geometry entries, one of which commits the staged
       all-ones word 1 of the entry before it. The stimulus sets reserved
       bit 30 in word 1 of every geometry entry, so the read-back at the end
       and the events check that the bit is neither stored nor used
     - Passes
   * - ``apb_back_to_back``
     - ``apb_regs`` with APB transfers back to back, and while events flow,
       reads and rewrites of the registers, both tables and the counters in
       random order, back to back, with table accesses that wait
     - Passes
   * - ``long_stall``
     - ``tready`` low for 20 slots: whole events dropped and counted
     - Passes
   * - ``drop_run_255``, ``drop_run_256``
     - ``tready`` low from the start of traffic in consecutive slots until
       255 and 256 events are dropped in a row: ``DROPPED`` 255 in the next
       header, whose tag and IDs are those of the next stored event. The
       simulation twins of ``header_in_order`` and ``header_ids`` leave the
       tag gap open at 255, and ``header_ids`` then skips to the first
       released event with the header's tag and IDs
     - Pass in ``make top/drop_run_255 top/drop_run_256``
   * - ``qpt_tie``
     - Exact ties of fitted ``|QPT|``: two combinations of one candidate, two
       candidates of one sign, and opposite signs with either sign holding
       the lower fit ID. Each tie is ordered by fit ID
     - Passes
   * - ``readout_cap_at``
     - Exactly 24 cells kept by the readout: 24 candidates, no ``CAND_OVF``
     - Passes
   * - ``readout_cap_over``
     - 25, 26 and 31 cells kept: 24 candidates, ``CAND_OVF`` in the header,
       ``CAND_OVF_CNT`` and ``STATUS``
     - Passes
   * - ``list_cap_at``
     - Exactly 4 stubs on a layer of a candidate, also with the fourth in the
       last replay cycle that matches: no ``LIST_FULL``, ``LIST_FULL_CNT`` 0
     - Passes
   * - ``list_cap_over``
     - 5 and 8 stubs on a layer, also with the fourth and fifth in one replay
       cycle: ``LIST_FULL`` and the exact ``LIST_FULL_CNT`` from the model
     - Passes
   * - ``track_cap_at``
     - 24 and 23 tracks passing selection: no ``TRACK_OVF``
     - Passes
   * - ``track_cap_over``
     - 25, 26 and 30 tracks passing selection: 24 sent, ``TRACK_OVF`` and
       ``STATUS``. The 24th and 25th track of one event tie in ``|QPT|``, so
       the cut takes the lower fit ID
     - Passes
   * - ``fit_full_load``
     - 1,000 events in consecutive slots with 24 candidates of two six-layer
       combinations each, so 48 fits start in every 36-cycle window, with no
       fit dropped and ``FIT_DROP_CNT`` 0
     - Passes
   * - ``fit_full_load_stall``
     - 100 events of the ``fit_full_load`` load with random short ``tready``
       stalls and stalls of 12 and 36 cycles: frames truncated, no event or
       fit dropped, ``FIT_DROP_CNT`` 0
     - Passes in ``make top/fit_full_load_stall``
   * - ``en_traffic``
     - ``CTRL.EN`` cleared while earlier events are in flight and set again
       six slots later: those events complete, the three events sent while it
       is clear are discarded and not counted late
     - Passes
   * - ``relock_traffic``
     - ``CTRL.RELOCK`` in traffic of consecutive slots, between two windows and
       inside a window after its headers: the next event is late on every
       lane, the one after relocks the timer
     - Passes
   * - ``kf_sat_unselected``
     - A fit whose ``COT`` saturates and whose phi0 lies outside the owned
       range, next to a selected track: ``STATUS.KF_SAT`` set, header ``SAT``
       clear
     - Passes
   * - ``small_full_load``
     - Small configuration (``make top_small/small_full_load``): 200 events
       of 3 muons with every lane filled to 4 stubs, in consecutive slots, no
       event dropped, beats and latency against the model at the small size
     - Passes
   * - ``small_fit_load``
     - Small configuration (``make top_small/small_fit_load``): 208 events of
       4 candidates with 2 fit jobs each, 120 in consecutive slots and then 11
       groups of 8 sent 1 to 11 cycles into their slots after 5 empty slots.
       Every header has 4 candidates and ``TRACK_OVF``, every fit ID is
       among the 4 sent tracks in 20 events or more, and no fit may be
       dropped (``FIT_DROP_CNT`` 0, counts exact)
     - Passes in ``make top_small/small_fit_load``
   * - ``small_bend_win_<w>``
     - Small configuration (``make top_small/small_bend_win_<w>``), with
       ``w`` of 128, 129, 300, 512 and 1,023: ``BEND_WIN`` of both layers
       set to ``w``, so from 129 on the window is wider than the centre of
       the array (128) and must be clamped to column 0. 15 events of one
       clean muon with q/pT stepped from the middle of the lowest column to
       the middle of the highest. Every event must send a track, and every
       beat must match the model
     - Passes in ``make top_small/small_bend_win_<w>``
   * - ``lane_errors``
     - Every lane error once: CRC, event and bunch ID, missing, late, no
       trailer, overlong, ``tlast`` on the trailer inverted, stub count, lane
       ID, an invalid beat inside a frame, ``tlast`` on a stub and on a header
     - Passes
   * - ``reset_both``
     - ``rst_n`` and ``presetn`` together in mid-traffic, APB transfer in the
       first cycle after them, tables kept, no abort trailer
     - Passes
   * - ``overlong_frame``
     - Two lanes send 33 stubs: both lanes are ``OVERLONG`` and the tracks are
       the model's for the same stimulus with those two frames removed
     - Passes
   * - ``kf_saturation``
     - Five events of one fit each, sent as a track, in which the r-z state
       saturates: ``x1`` high and low, ``x2`` high and low, and an update
       whose chi-square gain is shifted left by 8 or more bits. The r-phi
       stubs lie on a line at q/pT zero, and the radii and z are free, because
       the stubs' radii need not match ``R_NOM`` and ``Z_WIN``, ``Z0_WIN`` and
       ``COT_WIN`` are at their maximum. Track ``SAT``, header ``SAT`` and
       ``STATUS.KF_SAT`` are checked
     - Passes in ``make top/kf_saturation``
   * - ``en_stub_window``
     - Every lane full, in consecutive slots. ``CTRL.EN`` is cleared 20 cycles
       after the headers of slot 11, when every frame has sent 19 of its 32
       stubs, and set again after the frames of slot 16. Slot 11 must be sent
       with every lane ``TRUNCATED`` and counted in ``LANE_ERR_CNT``, and slots
       12 to 16 discarded and not counted late. The model runs on slot 11 with
       its frames cut after the 19 stubs and without slots 12 to 16
     - Passes in ``make top/en_stub_window``
   * - ``reset_apb_edges``
     - ``presetn`` alone in mid-traffic, with a read of ``CHI2_CUT`` whose
       setup phase is in the first cycle of ``presetn`` low, and a lane header
       in the first cycle after ``presetn``. The read must complete at the
       first edge at which the registers are out of reset (``E2`` of the
       interface specification) and return the reset value. The header must
       be accepted at that edge and discarded, since ``CTRL.EN`` is 0 after
       the reset
     - Passes in ``make top/reset_apb_edges``
   * - ``reset_apb_write``
     - As ``reset_apb_edges``, with a write of 300 to ``CHI2_CUT`` in place of
       the read. The write must complete at the same edge and take effect on
       the reset registers, so ``CHI2_CUT`` reads 300 and every other
       register its reset value
     - Passes in ``make top/reset_apb_write``
   * - ``fit_load_phases``
     - 12 groups of 8 events of 48 six-layer fits in consecutive slots. Five
       empty slots between groups unlock the slot timer, and group ``g`` sends
       its frames ``g`` cycles into the slot, so the events meet every phase
       of the 96-cycle start calendar. No fit may be dropped (``FIT_DROP_CNT``
       0)
     - Passes in ``make top/fit_load_phases``
   * - ``next_event_fits``
     - 12 groups of 8 events in consecutive slots, sent at every phase as in
       ``fit_load_phases``. Every other event starts 48 six-layer fits and the
       event after it one fit, two fits of one candidate or none. The bench
       watches the fits that reach ``mtf_track_sel`` and requires the first
       fit of the light event in the cycle after the last fit of the full one
       in at least 21 handovers, the count that the start calendar gives.
       It saw 21 such handovers and 15 with a gap of 5 cycles
     - Passes in ``make top/next_event_fits``
   * - ``list_full``
     - 20 events of a bundle of six close muons and 100 noise stubs on the
       toy detector: ``LIST_FULL`` in every header and the exact
       ``LIST_FULL_CNT`` from the model (195)
     - Passes in ``make top/list_full``
   * - ``kf_sat_phi_edge``
     - 20 events of a muon just past the edge of the Hough range, whose fit
       saturates ``PHI0`` and is not sent, and a muon in the owned range, on
       the toy detector: ``STATUS.KF_SAT`` set, header ``SAT`` clear
     - Passes in ``make top/kf_sat_phi_edge``
   * - ``kf_sat_cot_edge``
     - 20 events of a steep track at cot(theta) 2 whose fitted ``COT``
       saturates and is sent, a muon and 100 noise stubs, on the toy detector
       with its own configuration: track ``SAT``, header ``SAT`` in every
       event and ``STATUS.KF_SAT``
     - Passes in ``make top/kf_sat_cot_edge``
   * - ``kf_sat_qpt``
     - 20 events of a muon of pT 3 to 10 GeV whose fitted ``QPT`` saturates
       and is sent, a muon of pT 40 to 100 GeV that is not saturated and 100
       noise stubs, on the toy detector with ``KF_KR`` at its reset value 0:
       track ``SAT``, header ``SAT`` in every event and ``STATUS.KF_SAT``
     - Passes in ``make top/kf_sat_qpt``
   * - ``kf_sat_z0``
     - 20 events of a muon with ``|z0|`` of 530 to 640 mm whose fitted ``Z0``
       saturates and is sent, a muon and 100 noise stubs, on the toy detector
       with ``Z0_WIN`` at 0xFFFF: track ``SAT``, header ``SAT`` in every event
       and ``STATUS.KF_SAT``
     - Passes in ``make top/kf_sat_z0``
   * - ``kf_sat_gain_shift``
     - Two mirrored events of one sent fit whose r-phi ``x1`` gain is shifted
       left by one bit, positive and negative, after ``x1`` and ``x2``
       saturate: track ``SAT`` with ``QPT`` saturated, header ``SAT``,
       ``STATUS.KF_SAT`` and one left shift of each sign in the engines
     - Passes in ``make top/kf_sat_gain_shift``
   * - ``reset_dp_edges``
     - ``rst_n`` alone while a frame is held: register read and write without
       wait states inside the reset, a geometry read from the first cycle
       after it, a lane beat held through it and taken at ``E2``, ``tready``
       high inside the reset, one abort trailer
     - Passes in ``make top/reset_dp_edges``
   * - ``reset_apb_mid_frame``
     - ``presetn`` alone while a frame is held: one abort trailer, waiting on
       the port until ``tready`` rises, ``ID`` read and lane beat at ``E2``
     - Passes in ``make top/reset_apb_mid_frame``
   * - ``reset_both_edges``
     - Both inputs together while a frame is held: no abort trailer, ``ID``
       read and lane beat at ``E2``
     - Passes in ``make top/reset_both_edges``
   * - ``reset_overlap``
     - ``presetn`` low inside an ``rst_n`` pulse and high after it while a
       frame is held: no abort trailer, ports open at the ``E2`` of
       ``presetn``
     - Passes in ``make top/reset_overlap``
   * - ``reset_dp_then_apb``
     - An ``rst_n`` pulse and then a ``presetn`` pulse with ``tready`` low
       throughout: the abort trailer owed after ``rst_n`` is the first beat
       after ``presetn``
     - Passes in ``make top/reset_dp_then_apb``
   * - ``reset_dp_counts``
     - ``rst_n`` alone at ``S + 37`` of an event, after lane errors of every
       kind but a late frame and a dropped stub in every event around it:
       ``EVENT_CNT``, ``LANE_ERR_CNT`` and ``STUB_DROP_CNT`` of the events
       cut in flight as the interface specification gives them
     - Passes in ``make top/reset_dp_counts``
   * - ``reset_dp_counts_before``
     - As ``reset_dp_counts``, one edge earlier: the cut event's lane errors
       and the next event not counted
     - Passes in ``make top/reset_dp_counts_before``
   * - ``reset_dp_counts_stubs``
     - As ``reset_dp_counts``, at ``S + 46``: every dropped stub of the cut
       event counted
     - Passes in ``make top/reset_dp_counts_stubs``
   * - ``reset_dp_dropped``
     - ``rst_n`` alone while ``tready`` has been low long enough for events
       to be dropped whole: the three dropped events that became due counted
       in ``EVT_DROP_CNT``, ``DROPPED`` 0 in the first header after the
       reset, abort trailer at ``E2 + 1``
     - Passes in ``make top/reset_dp_dropped``
   * - ``reset_dp_dropped_before``
     - As ``reset_dp_dropped``, one edge earlier: only two dropped events
       counted
     - Passes in ``make top/reset_dp_dropped_before``
   * - ``reset_dp_close``
     - ``rst_n`` alone at an event's ``S``, with a beat on every lane and an
       output beat held: both streams closed from ``L0``, abort trailer with
       every field but ``ABORT`` zero taken at ``E2 + 1``
     - Passes in ``make top/reset_dp_close``
   * - ``reset_dp_overflow``
     - ``rst_n`` alone at ``S + D_OUT`` of the only event with a candidate
       overflow and a full list, before its header is sent: ``CAND_OVF_CNT``
       1, ``LIST_FULL_CNT`` the model's 6 and both ``STATUS`` bits set
     - Passes in ``make top/reset_dp_overflow``
   * - ``reset_dp_overflow_before``
     - As ``reset_dp_overflow``, one edge earlier: both counts from 0 to the
       full count
     - Passes in ``make top/reset_dp_overflow_before``
   * - ``reset_dp_overflow_start``
     - As ``reset_dp_overflow``, at ``S``: ``CAND_OVF_CNT`` and
       ``LIST_FULL_CNT`` 0, neither ``STATUS`` bit set
     - Passes in ``make top/reset_dp_overflow_start``, not yet run by
       ``.ci/run``
   * - ``reset_dp_track_ovf``
     - ``rst_n`` alone at ``S + D_OUT`` of the only event with more than 24
       tracks passing selection (27), before its header is sent:
       ``STATUS.TRACK_OVF`` set, no other flag
     - Passes in ``make top/reset_dp_track_ovf``, not yet run by ``.ci/run``
   * - ``reset_dp_track_ovf_before``
     - As ``reset_dp_track_ovf``, one edge earlier: ``TRACK_OVF`` set or
       clear
     - Passes in ``make top/reset_dp_track_ovf_before``, not yet run by
       ``.ci/run``
   * - ``reset_dp_track_ovf_start``
     - As ``reset_dp_track_ovf``, at ``S``: ``TRACK_OVF`` clear
     - Passes in ``make top/reset_dp_track_ovf_start``, not yet run by
       ``.ci/run``
   * - ``reset_dp_kf_sat``
     - ``rst_n`` alone at ``S + D_OUT`` of the only event with a saturated
       fit, whose ``PHI0`` saturates in a track that ownership removes:
       ``STATUS.KF_SAT`` set from the model's counts of each event, no other
       flag
     - Passes in ``make top/reset_dp_kf_sat``, not yet run by ``.ci/run``
   * - ``reset_dp_kf_sat_before``
     - As ``reset_dp_kf_sat``, one edge earlier: ``KF_SAT`` set or clear
     - Passes in ``make top/reset_dp_kf_sat_before``, not yet run by
       ``.ci/run``
   * - ``reset_dp_kf_sat_start``
     - As ``reset_dp_kf_sat``, at ``S``: ``KF_SAT`` clear
     - Passes in ``make top/reset_dp_kf_sat_start``, not yet run by
       ``.ci/run``
   * - ``reset_dp_late_drop``
     - ``rst_n`` alone at ``S + 46`` of an event whose dropped stub is the
       last of a lane 8 cycles late: ``STUB_DROP_CNT`` exactly 13
     - Passes in ``make top/reset_dp_late_drop``
   * - ``reset_dp_late_drop_before``
     - As ``reset_dp_late_drop``, one edge earlier: ``STUB_DROP_CNT`` 12 or
       13
     - Passes in ``make top/reset_dp_late_drop_before``
   * - ``reset_apb_dropped``
     - ``presetn`` alone while events are dropped whole: reset values, with
       ``SLOT_STATUS`` 0, after the reset, ``DROPPED`` 0 in the first header
       after it, counters of the second stimulus only, abort trailer at
       ``E2 + 1``
     - Passes in ``make top/reset_apb_dropped``
   * - ``reset_both_dropped``
     - As ``reset_apb_dropped`` with both inputs falling at the same edge:
       ``DROPPED`` 0 in the first header after the reset, no abort trailer
     - Passes in ``make top/reset_both_dropped``
   * - ``lane_second_header``
     - A frame's header sent again before its trailer, 1, 3, 5, 8 and 9
       cycles after the first: the first frame ``TRUNCATED``, the second a
       late frame in ``LATE_FRAME_CNT``, whether or not it lies in the window
       that the lane has joined
     - Passes in ``make top/lane_second_header``
   * - ``lane_reserved_bits``
     - Random bits in every zero field of every lane beat, with the CRCs taken
       over them, and APB transfers with ``pprot`` other than 0: the same
       output as the clean stimulus in the model
     - Passes in ``make top/lane_reserved_bits``
   * - ``slot_unlock``
     - Headers 20 cycles into the slot after four empty slots relock the
       timer. On the new grid, headers 18 cycles after the centre of their
       window, the third empty one, are late on every lane and release
       nothing, and the next event after the fourth empty window relocks the
       timer again
     - Passes in ``make top/slot_unlock``
   * - ``relock_edge``, ``relock_edge_skew``
     - A write of ``CTRL.EN`` and ``CTRL.RELOCK`` completes at the edge that
       transfers the headers of the next event, off the grid and after
       ``S + 37`` of the last one. Those headers relock the timer and the
       event is sent at its ``S + D_OUT``, with ``LATE_FRAME_CNT`` 0. In
       ``relock_edge_skew`` four lanes send two cycles earlier and are late
     - Pass in ``make top/relock_edge top/relock_edge_skew``

Vertex
~~~~~~

The model computes each event's vertex in ``model/mtf_vertex.py`` from the
selected tracks of the event, that is the ``N_TRACKS`` tracks of its header,
and places it in the trailer. It follows the section "Vertex" of the
interface specification step by step: the entry rule, the bin, the weight
index ``min(31, |QPT| >>> 10)``, the 128 bins and window sums, the tie rule
(larger centre bin, then lowest window), the ``VTX_MIN_SUM`` test, the bin
centre and the mask over every selected track in sent order.
``model/mtf_config.py`` holds the vertex registers with their reset values
and legal ranges, and the weight table. ``model/tests/test_vertex.py`` checks
the function on cases worked by hand from the specification (a lone track,
adjacent bins, equal windows, the range ends at every shift, a saturated
track, the layer count, zero weights, the window edge and ``VTX_MIN_SUM`` at
its limits) and the registers' reset values and ranges.

The testbench adds these checks:

- The tracks of a frame must follow each other with ``tready`` high, while
  the trailer may wait after the last track.
- Every trailer must be presented in the later of ``S + D_VTX`` and the
  cycle after the frame's last track, or after its header when it has no
  track. A truncated trailer may also wait until the next event is due,
  because the cut may fall in the idle cycles after a late header.
- A truncated trailer must carry the vertex fields of the model's trailer of
  the whole frame, mask bits of the cut tracks included. The bench counts
  those bits, so ``vtx_trunc`` can require them.
- An abort trailer must have every bit but ``tlast`` and ``ABORT`` zero, as
  before, so its vertex fields are zero.
- ``VTX_CNT`` must equal the number of transferred trailers whose expected
  ``VTX_VALID`` is set, with the other counters at the end of every case
  and in the first transfer after ``rst_n`` in the vertex reset cases.
- The register map of the bench (``dv/tb/tb_pkg.sv``) holds the vertex
  registers, written independently of the model, so the reset values, the
  read-back at the end of every case and the refused writes of ``apb_regs``
  cover them.

The vertex cases are listed below. The crafted ones take exact stubs from
``model/case_stim.py``, which places each track's fitted ``Z0`` where the
case needs it and stops unless the model's vertex shows what the case is
about. The others use the vertex mode of the toy detector.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - What it checks
   * - ``vtx_lone_bin``
     - One track per event at the first and last ``Z0`` of a bin and
       elsewhere, and an empty event. The vertex is the track's own bin (V1)
   * - ``vtx_two_bins``
     - Two tracks in adjacent bins, the heavier below, above, equal weights,
       and the two at the far edges of their bins, so one lies outside
       ``VTX_WIN``
   * - ``vtx_range_ends_4``, ``vtx_range_ends_6``
     - ``VTX_BIN_SHIFT`` 4 and 6, lone tracks at ``Z0`` of
       ``-64 * 2^s`` and ``64 * 2^s - 1``, one LSB outside, and outside
       beside a track in the middle
   * - ``vtx_equal_windows``
     - Two clusters of one or two tracks with equal sums and centre bins,
       three or more bins apart: the lower window wins
   * - ``vtx_sat``
     - ``VTX_BIN_SHIFT`` 7 and ``Z0_WIN`` at 0xFFFF: a heavy track with
       ``Z0`` saturated at 8191 or -8192 in an end bin beside a lighter good
       track (V4)
   * - ``vtx_zero_weights``
     - Every weight written as 0: no vertex, ``VTX_SUM`` 0
   * - ``vtx_one_bin_24``
     - Every weight 255 and ``VTX_MIN_SUM`` 6,120: 24 tracks in one bin sum
       to 6,120, and a sum of 6,119 gives no vertex (V5)
   * - ``vtx_shift_4`` to ``vtx_shift_8``
     - Vertex-mode events at each ``VTX_BIN_SHIFT``
   * - ``vtx_trunc``
     - Events of 20 to 24 tracks with ``tready`` low for 16 cycles inside
       six frames, which are truncated with cut tracks in the mask
   * - ``vtx_stalled``
     - ``tready`` low for five slots behind one frame, so frames wait for
       their trailers over several slots with no drop (V2)
   * - ``vtx_after_drop``
     - ``tready`` low for 20 slots, so events are dropped whole and the
       frames after them carry their own vertex (V2)
   * - ``vtx_full_rate``
     - 200 vertex-mode events in consecutive slots, about 22 tracks each,
       every trailer at its cycle (V3)
   * - ``vtx_regs``
     - Writes outside each legal range of ``VTX_BIN_SHIFT``,
       ``VTX_MIN_LAYERS`` and ``VTX_MIN_SUM``, a write to ``VTX_CNT``, and
       unaligned and partial writes of the weights, all refused, then the
       range ends and reserved bits, then events with other vertex settings
       and weights (V5)
   * - ``vtx_reset_fill``
     - ``rst_n`` at ``S + 277`` of event 10, while its histogram is filled:
       abort trailer, and the vertex registers and ``VTX_CNT`` read as
       ``rst_n`` rises
   * - ``vtx_reset_wait``
     - The same stimulus with ``rst_n`` at ``S + 300``, while the trailer
       waits for ``S + D_VTX``
   * - ``vtx_reset_apb``
     - ``presetn`` in a frame with ``VTX_BIN_SHIFT`` written as 5: the first
       transfer after it reads the reset value 6
   * - ``vtx_weights_runs``
     - 16 events with the reset weights, then a reversed weight table
       written between the runs and 10 more events

``make vertex`` (outside CI) runs 1,000 vertex-mode events at full rate
through the bench, checked exactly against the model, and prints the vertex
figures of ``model/compare.py --vertex`` from the received trailers. The
toy detector draws one hard-scatter vertex per event at a z0 from a normal
distribution of 50 mm cut at 200 mm, with 8 tracks from a spectrum falling
as ``pT^-3`` above 3 GeV/c, and 8 pileup tracks, each from its own z0, falling
as ``pT^-4``, and 150 noise stubs. The true z0 goes to a side file
(``<stimulus>.vtx``, one ``<event> <z0 in mm>`` line per event).

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure (``make vertex``, no target)
     - Result
   * - Received frames against the model
     - 1,000 events, 0 differences, every trailer at its cycle
   * - Events with ``VTX_Z0`` within ``VTX_WIN`` (6 mm) of the true z0
     - 994 of 1,000 (99.4 %)
   * - RMS of ``VTX_Z0`` minus the true z0, valid vertices
     - 2.98 mm over 1,000 (mean 0.04 mm)

Coverage
--------

Every bench is built with Verilator's line, branch and user coverage, so
each unit bench and top-level case of ``make test`` leaves a coverage data
file in ``build/cov/``. ``make coverage`` merges them with
``verilator_coverage`` and ``dv/coverage.py`` reads the merged file and
lists the lines and branches never hit. It runs a check again first when
its data file is missing or older than its bench or stimulus
(``COV_RERUN=0`` turns that off, as in ``.ci/run``).

The cases of the two wide benches (``top_wide/<case>`` and
``top_wide_small/<case>``) are merged with the others, so the lines that
only ``MTF_WIDE`` compiles are counted from the top-level runs as well as
from the wide unit benches. The small cases of the default build
(``top_small/<case>``) are not merged.

We count the points that Verilator places in the design files
(``rtl/*.v`` and ``rtl/*.vh``):

- A line is a source line of a statement block or branch arm. It is hit when
  a point that contains it has counted once.
- A branch is one arm of an ``if`` or of a conditional operator. Case items
  are blocks, so they count as lines.
- Clones of a parameterized module add up to one point.

The check fails below 90 % of lines or of branches, when a file with
procedural code has no points, when a data file is missing or cannot be
parsed, and when a cover point of ``dv/checkers/`` was never hit.

Results
~~~~~~~

The figures below are from ``make coverage`` over every unit bench of
``make test`` and every top-level case of the default and wide benches, all
passing. The small cases of the default build are not in them. The table
was taken before the vertex-field copy of ``mtf_track_sel`` became one
register per entry (``5e7887b``). The ``make coverage`` of the last
``.ci/run``, on ``a67a725``, counted 2,967 of 2,969 lines and 772 of 780
branches, the figures of the README, and its rows per file have not been
copied here.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Lines
     - Lines %
     - Branches
     - Branches %
   * - ``mtf_crc16_64``
     - 6 of 6
     - 100.0
     - 0 of 0
     - -
   * - ``mtf_ht``
     - no procedural code
     -
     -
     -
   * - ``mtf_ht_array``
     - 104 of 104
     - 100.0
     - 10 of 10
     - 100.0
   * - ``mtf_ht_rank``
     - 186 of 186
     - 100.0
     - 40 of 40
     - 100.0
   * - ``mtf_ht_readout``
     - 117 of 117
     - 100.0
     - 22 of 22
     - 100.0
   * - ``mtf_ht_suppress``
     - no procedural code
     -
     -
     -
   * - ``mtf_ht_window``
     - 70 of 70
     - 100.0
     - 12 of 12
     - 100.0
   * - ``mtf_kf``
     - 159 of 159
     - 100.0
     - 67 of 68
     - 98.5
   * - ``mtf_kf_engine``
     - 84 of 84
     - 100.0
     - 26 of 26
     - 100.0
   * - ``mtf_kf_prep``
     - 41 of 41
     - 100.0
     - 14 of 14
     - 100.0
   * - ``mtf_kf_recip``
     - 30 of 30
     - 100.0
     - 6 of 6
     - 100.0
   * - ``mtf_kf_recip_table``
     - 261 of 261
     - 100.0
     - 0 of 0
     - -
   * - ``mtf_kf_update``
     - 19 of 19
     - 100.0
     - 2 of 2
     - 100.0
   * - ``mtf_kf_update_func``
     - 59 of 59
     - 100.0
     - 14 of 16
     - 87.5
   * - ``mtf_kf_view``
     - no procedural code
     -
     -
     -
   * - ``mtf_kf_view_gain``
     - 57 of 57
     - 100.0
     - 0 of 0
     - -
   * - ``mtf_kf_view_numerator``
     - 38 of 38
     - 100.0
     - 4 of 4
     - 100.0
   * - ``mtf_kf_view_product``
     - 34 of 34
     - 100.0
     - 0 of 0
     - -
   * - ``mtf_kf_view_residual``
     - 61 of 61
     - 100.0
     - 2 of 2
     - 100.0
   * - ``mtf_kf_view_state``
     - 33 of 33
     - 100.0
     - 20 of 20
     - 100.0
   * - ``mtf_link_lane``
     - 138 of 138
     - 100.0
     - 43 of 46
     - 93.5
   * - ``mtf_link_rx``
     - 127 of 127
     - 100.0
     - 40 of 40
     - 100.0
   * - ``mtf_out``
     - 206 of 206
     - 100.0
     - 92 of 92
     - 100.0
   * - ``mtf_ram_1p``
     - 6 of 6
     - 100.0
     - 4 of 4
     - 100.0
   * - ``mtf_ram_1r1w``
     - 8 of 8
     - 100.0
     - 4 of 4
     - 100.0
   * - ``mtf_regs``
     - 158 of 158
     - 100.0
     - 42 of 42
     - 100.0
   * - ``mtf_regs_stat``
     - 56 of 56
     - 100.0
     - 12 of 12
     - 100.0
   * - ``mtf_reset_sync``
     - 5 of 5
     - 100.0
     - 2 of 2
     - 100.0
   * - ``mtf_rz_filter``
     - 102 of 102
     - 100.0
     - 12 of 12
     - 100.0
   * - ``mtf_rz_seed``
     - 71 of 71
     - 100.0
     - 10 of 10
     - 100.0
   * - ``mtf_stub_buf``
     - 175 of 175
     - 100.0
     - 57 of 58
     - 98.3
   * - ``mtf_stub_collect``
     - 82 of 84
     - 97.6
     - 22 of 22
     - 100.0
   * - ``mtf_stub_collect_cand``
     - 39 of 39
     - 100.0
     - 16 of 16
     - 100.0
   * - ``mtf_stub_fmt``
     - 138 of 138
     - 100.0
     - 31 of 32
     - 96.9
   * - ``mtf_top``
     - no procedural code
     -
     -
     -
   * - ``mtf_track_sel``
     - 132 of 132
     - 100.0
     - 66 of 66
     - 100.0
   * - ``mtf_track_sel_cmp``
     - 72 of 72
     - 100.0
     - 34 of 34
     - 100.0
   * - ``mtf_track_sel_popcount``
     - no procedural code
     -
     -
     -
   * - ``mtf_track_sel_rank``
     - 23 of 23
     - 100.0
     - 8 of 8
     - 100.0
   * - ``mtf_z0_hist``
     - 70 of 70
     - 100.0
     - 34 of 34
     - 100.0
   * - ``mtf_z0_hist_peak``
     - 3 of 3
     - 100.0
     - 4 of 4
     - 100.0
   * - Total
     - 2,970 of 2,972
     - 99.9
     - 772 of 780
     - 99.0

Every design file with procedural code reaches 90 % of lines and branches,
except the branches of the shared functions of the Kalman update
(``mtf_kf_update_func.vh``, 87.5 %), whose two missed branches follow.
The points below are not reached by any test. Where a reason is given, it
comes from reading the RTL, and the others have not been analysed:

- ``mtf_kf_update_func.vh`` (2 branches, in ``shift_clamp``): both arms of the
  clamp taken when a left shift overflows, on the line of mutant M11.
  ``mutants/sby/M11`` proves that no call of ``shift_clamp`` takes them while
  ``D`` of the input state is at most 1.5 times its seed, and three more
  proofs keep ``D`` in that range while ``S >= V - 3``, which is not proven
  (see `Mutants`_). ``a_shift_fits`` of ``mtf_kf_clamp_chk`` fails any
  simulation that takes them. The saturation segment of ``unit/kf`` drives the
  largest gain shifts that a hill climb on the model found within the job
  formats: r-phi gains of ``x1`` of up to 2^34 shifted left by up to 2 bits,
  of both signs, and chi-square gains of up to 2^47 shifted left by up to 16
  bits. ``kf_saturation`` reaches chi-square gains of 2^41 shifted left by 9
  bits at the top level, and ``kf_sat_gain_shift`` r-phi gains of ``x1`` of
  about 2^32.5 shifted left by 1 bit, of both signs (from the model, see the
  saturation notes under `Test plan`_). No coverage run has been made with
  it.
- ``mtf_link_lane`` (3 branches): a 34th stub in one frame, which stops the
  stub count at ``N_STUB + 1``, and a stub or trailer beyond the limit that
  comes after the trailer deadline. The generator's overlong frame has 33
  stubs.
- ``mtf_stub_collect`` (2 lines): the list-full statistic saturating.
- ``mtf_stub_buf`` (1 branch), ``mtf_kf`` (1 branch) and ``mtf_stub_fmt``
  (1 branch, a skipped geometry read): not analysed.

Without the wide top-level cases the merge misses three more lines and
three more branches, which only they reach: lines 415 to 417 and the
branches on lines 410 and 444 of ``mtf_stub_buf.v``, and the branch on line
135 of ``mtf_ht_window.v``. ``top_wide_small/small_full_load`` takes all but
one of them, and ``top_wide/full_rate`` the remaining arm on line 444.

Exclusions
~~~~~~~~~~

Exclusions are ``coverage_off`` rules in ``dv/coverage.vlt``, each with its
reason beside it. The bench, the checkers and the unit benches are left out
of the figures. The SRAM macro branch of the RAM wrappers
(``MTF_IHP_MACRO``) is not compiled in simulation, so it has no points and
is not counted. Three default items of the design are excluded because no
input can reach them:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Lines
     - Reason
   * - ``mtf_out.v`` 592 to 593
     - The output state register holds only its three states once out of
       reset
   * - ``mtf_regs.v`` 564 to 565
     - A write to a layer offset without a field ends with ``pslverr``, so
       ``write_done`` never comes with another field value
   * - ``mtf_kf_recip_table.vh`` 267
     - The seed table lists all 256 indices

The rules name line numbers, so ``dv/coverage.py`` fails when a range no
longer starts on a ``default`` item after an RTL edit.

Cover points
~~~~~~~~~~~~

The corner cases of the test plan are cover properties in two bound
checkers, ``mtf_cover_chk`` on ``mtf_top`` and ``mtf_link_cover_chk`` on
every ``mtf_link_lane``. The counts are those of the merged data, summed
over the twelve lanes for the lane points. ``c_saturation`` is the cover
point of ``mtf_kf_cov_chk``, hit by ``kf_saturation`` and ``unit/kf``, and
the twelve from ``c_trailer_waits_vertex`` on are those of the output and
vertex checkers (``mtf_out_chk``, ``mtf_z0_hist_chk``). ``c_lane0_outvoted`` and ``c_tie_to_lane0`` are in ``mtf_link_rx_vote_chk``,
and their counts are summed over the 26 full-size cases listed for it in
`Checks`_, not taken from the merged data. Every point must be hit.

The q/pT points count columns in the ``QPT`` LSB of the build, 1/2048
column by default and 1/1024 column in the wide build, so that
``c_qpt_array_edge`` means columns 0 and 63 of the wide array. Its count
comes mostly from the edge events of ``top_wide/fit_full_load`` (12,000).

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Cover point
     - Event
     - Count
   * - ``c_phi_edge_crossed``
     - A fitted track with phi0 outside the owned range, so ownership drops it
     - 152
   * - ``c_phi_edge_kept``
     - A track sent with phi0 within one bin of the owned range's edge
     - 1,762
   * - ``c_qpt_near_zero``
     - A track sent with ``|QPT|`` below one column
     - 2,967
   * - ``c_qpt_array_edge``
     - A track sent with ``|QPT|`` in the outer column of the array
     - 13,624
   * - ``c_overlap_stub``
     - An event stored with a stub from the overlap of two modules
     - 5,350
   * - ``c_cand_cap_full``
     - A candidate set of exactly ``N_CAND`` candidates
     - 3,435
   * - ``c_cand_overflow``
     - A candidate set that overflowed the cap
     - 1,649
   * - ``c_lane_missing``
     - An event closed with a lane ``MISSING``
     - 37
   * - ``c_lane_mismatch``
     - An event closed with a lane ``MISMATCH``
     - 11
   * - ``c_lane_crc``
     - An event closed with a lane ``CRC``
     - 14
   * - ``c_lane_protocol``
     - An event closed with a lane ``PROTOCOL``
     - 9
   * - ``c_lane_overlong``
     - An event closed with a lane ``OVERLONG``
     - 6
   * - ``c_lane_truncated``
     - An event closed with a lane ``TRUNCATED``
     - 11
   * - ``c_lane_late``
     - A late lane frame counted
     - 34
   * - ``c_stub_dropped``
     - A stub dropped on a foreign geometry bank
     - 170
   * - ``c_list_full``
     - A stub list of a layer full, with matches refused
     - 28
   * - ``c_track_cap``
     - More selected tracks than ``N_TRACK``
     - 2,298
   * - ``c_truncated_frame``
     - A frame truncated under back-pressure
     - 55
   * - ``c_record_overflow``
     - An event dropped with 16 records held
     - 30
   * - ``c_relock``
     - ``CTRL.RELOCK`` while the slot timer is locked
     - 4
   * - ``c_reset_datapath``
     - ``rst_n`` alone falls with events in flight
     - 17
   * - ``c_reset_registers``
     - ``presetn`` alone falls with events in flight
     - 6
   * - ``c_reset_both``
     - Both resets fall together with events in flight
     - 3
   * - ``c_reset_open_frame``
     - ``rst_n`` falls while a frame is open at the receiver
     - 18
   * - ``c_abort_trailer``
     - An abort trailer sent
     - 20
   * - ``c_saturation``
     - A Kalman state saturated (``mtf_kf_cov_chk``)
     - 83
   * - ``c_lane_id_bad``
     - A header with another lane's ID
     - 1
   * - ``c_header_tlast``
     - A header with ``tlast``
     - 1
   * - ``c_stub_tlast``
     - A stub with ``tlast``
     - 1
   * - ``c_trailer_no_tlast``
     - A trailer without ``tlast``
     - 2
   * - ``c_count_mismatch``
     - A trailer whose stub count differs
     - 4
   * - ``c_invalid_beat``
     - A beat of type 00 inside a frame
     - 1
   * - ``c_crc_bad``
     - A trailer whose CRC differs
     - 14
   * - ``c_stub_over_limit``
     - A stub beyond ``N_STUB``
     - 6
   * - ``c_header_late``
     - A header outside its window, or a second one
     - 67
   * - ``c_frame_overdue``
     - A frame still open after its trailer deadline
     - 1
   * - ``c_close_ok``
     - Lane status ``OK`` at close
     - 93,573
   * - ``c_close_missing``
     - Lane status ``MISSING`` at close
     - 66
   * - ``c_close_mismatch``
     - Lane status ``MISMATCH`` at close
     - 22
   * - ``c_close_crc``
     - Lane status ``CRC`` at close
     - 14
   * - ``c_close_protocol``
     - Lane status ``PROTOCOL`` at close
     - 9
   * - ``c_close_overlong``
     - Lane status ``OVERLONG`` at close
     - 6
   * - ``c_close_truncated``
     - Lane status ``TRUNCATED`` at close
     - 22
   * - ``c_trailer_waits_vertex``
     - A frame whose tracks are all sent waits for its vertex time
     - 122,923
   * - ``c_vertex_behind_held_frame``
     - A vertex stored for a record behind the one being sent
     - 101
   * - ``c_tie_by_count``
     - A vertex peak decided by the count between equal window sums
     - 6,577
   * - ``c_tie_by_bin``
     - A vertex peak decided by the bin between equal sums and counts
     - 850
   * - ``c_enter_bin_first``
     - An eligible track entered in the first z0 bin
     - 95
   * - ``c_enter_bin_last``
     - An eligible track entered in the last z0 bin
     - 73
   * - ``c_reject_below``
     - An eligible track below the z0 range
     - 61
   * - ``c_reject_above``
     - An eligible track above the z0 range
     - 57
   * - ``c_pair_one_bin``
     - Two eligible tracks entered in one bin in one cycle
     - 2,807
   * - ``c_vertex_found``
     - A vertex found
     - 9,243
   * - ``c_vertex_below_min``
     - No vertex, with a peak sum that is not zero
     - 888
   * - ``c_reset_in_fill``
     - ``rst_n`` falls while the histogram fills
     - 23
   * - ``c_lane0_outvoted``
     - A close whose vote lane 0 lost with a header
     - 1 (``lane_id_mismatch``)
   * - ``c_tie_to_lane0``
     - A close whose vote the group of lane 0 won on a tie
     - 2 (``lane_id_tie``)

Formal
------

The formal proofs run SymbiYosys in the small configuration (``MTF_SMALL``:
2 lanes of one layer each, a 4 x 8 array, 4 stubs per lane, 4 candidates and
2 engines), except the ``link_rx_vote_`` proofs, which need the 12
lanes of the default build and share one wrapper,
``formal/link_rx_vote_prop.sv``. Each other proof has a
wrapper, ``formal/<proof>_prop.sv``, that
instantiates a unit or the whole ``mtf_top``, holds its inputs to the
schedule of the specification and states the properties as clocked
one-expression assertions, with helper registers for the history. The design
starts from arbitrary flop and RAM values and is reset at the start.
``make formal`` runs every ``formal/<proof>.sby`` into
``build/formal/<proof>/`` (one directory per task) and prints
``PASS formal/<proof>`` only when SymbiYosys ends every task with
``DONE (PASS)``. A failed assertion, an undecided induction, an error and the
time-out of ``FORMAL_TIMEOUT`` seconds (1200 by default) all fail the proof.

A ``prove`` run is a k-induction and holds for every reachable state. A
``bmc`` run holds for the stated number of cycles after reset and says
nothing beyond them. Before the solver runs, the scripts of ``kf_retire``,
``ht_readout_once``, ``ht_readout_once_wide``, ``contract_mtf_ht`` and
``contract_mtf_ht_wide`` flatten the design, split every net
into bits and delete what the assertions and assumptions do not read. The
cone is then exact to the bit, which took the Kalman proof from 137,000 to
6,500 cells.

.. list-table::
   :header-rows: 1
   :widths: 14 40 18 14 14

   * - Proof
     - Properties
     - Engine, mode, depth
     - Result
     - Run time
   * - ``stub_buf_banks``
     - ``mtf_stub_buf``. A start takes a free bank, and fill, wait, replay
       and free never overlap on a bank; a lane RAM is never written in the
       bank it reads. The good mask, the record and the replay leave exactly
       once per event at ``S_F + T_CLOSE``, ``T_RECORD`` and ``T_REPLAY``
       with the event's tag. A replayed stub equals the stored stub of its
       lane and slot, valid bits follow the committed counts, and the record
       counts the stubs of the good lanes.
     - smtbmc yices, prove, k-induction depth 4
     - PASS
     - 16 s
   * - ``kf_retire``
     - ``mtf_kf`` with ``mtf_kf_update`` cut. Task ``schedule``: the marker
       leaves ``KEV_DELAY`` cycles after it came, with its tag, every start
       gives exactly one result on its lane 96 cycles later and no result
       comes without a start, and no engine starts a fit in a busy ring
       slot. Task ``starts``: every start carries the tag of an event whose
       marker came at most ``KEV_DELAY`` cycles before. A job of any event
       is started at most once and on one lane, and a job that is never
       started has its event's marker carry ``FIT_DROP``. A later job of the
       same event starts after an earlier one or in the same cycle on the
       higher lane. Task ``retire``: the result of a start carries the tag
       and fit ID of the job started.
     - smtbmc bitwuzla, prove, k-induction depth 3 (all three tasks)
     - PASS (all three tasks)
     - 3.0 to 3.8 min
   * - ``ht_readout_once``
     - ``mtf_ht`` with the cell masks from the array to the readout cut.
       One candidate set per event at ``S_F + T_CAND_READY``, with the
       event's tag, in order. The count is at most ``N_CAND`` and overflow
       comes only with a full set. No cell (column, bin) appears twice in a
       set.
     - smtbmc yices, prove, k-induction depth 36
     - PASS
     - 3.4 to 4.4 min
   * - ``event_once``
     - ``mtf_top`` from the lane and APB ports to the output port, with the
       ten units of the event path replaced by their contracts (see
       `Composition of event_once`_ and `Vertex path in the proofs`_), with a
       reset of ``rst_n`` alone or of both inputs allowed in any cycle after
       power-up. The 14 properties of the old wrapper: headers in tag order (unless
       ``DROPPED`` is saturated), at most ``N_TRACK`` tracks, frames of a
       header, its tracks and a trailer with ``tlast`` that carries the
       header's tag and counts the tracks sent, and with ``tready`` high
       since reset headers only in due cycles of the slot grid, no gaps,
       and the lane 0 header of every slot giving one frame whose header
       leaves in cycle ``S + D_OUT`` with the slot's tag and the lane's
       IDs, its tracks and its trailer. Two more for a frame cut by a
       reset: the abort trailer ahead of any other beat, and no abort
       trailer later. Also every input assumption of every contract.
     - smtbmc yices, prove, k-induction depth 3
     - Pass. Every guarantee it assumes of ``mtf_link_rx`` and ``mtf_out`` is
       decided by their own contracts
     - 1.7 min, 3.3 min with the vertex path (0.9 min of CPU, load near 27).
       1.0 min alone at a load near 12 with the timer guarantee of
       ``mtf_link_rx`` assumed as well
   * - ``event_once_relock``
     - ``event_once`` with ``CTRL.EN``, ``CTRL.RELOCK`` and every lane beat
       free from power-up on, so the slot timer may unlock, miss windows,
       drop late headers and relock between resets (see `Composition with
       a free slot timer`_). The 12 properties of ``event_once`` that do not
       name the slot grid and every input assumption of every contract.
       Two more on the events that the slot timer releases: with ``tready``
       high since reset a header leaves only in cycle ``S + D_OUT`` of a
       released event (``header_on_release``), and every released event has
       its header then, with the count of events released before it as tag
       (``release_header_on_time``).
     - smtbmc bitwuzla, prove, k-induction depth 1
     - PASS
     - 1.1 min alone at a load near 12 (1.2 min of CPU)
   * - ``link_rx_relock``
     - ``mtf_link_rx`` with the cut of ``contract_mtf_link_rx``, any lane
       input and any ``CTRL.EN`` and ``CTRL.RELOCK``, reset free after the
       first cycle. Every released event gives one raw start,
       ``SLOT_START + L_IN - L_FMT`` cycles after its window centre, with
       the count of events released before it as tag, and no raw start
       comes otherwise (``raw_start_on_timer``, ``raw_tag_on_timer``). The
       wrapper follows the slot timer rules itself (see
       `Slot timer with unlock`_).
     - smtbmc yices, prove, k-induction depth 2 with invariants, one task
       per property (``start``, ``tag``)
     - PASS (both tasks)
     - 3 s
   * - ``link_rx_vote_early``
     - ``mtf_link_rx`` at full size (12 lanes, without ``MTF_SMALL``) with
       the cut of ``contract_mtf_link_rx``. Lanes 0 to 5 may send headers
       with any IDs, lanes 6 to 11 send no header, and every other beat is
       free. ``CTRL.EN`` is set, ``CTRL.RELOCK`` clear and reset only in
       the first cycle. Every close comes ``L_IN + T_CLOSE - 1`` cycles
       after a window release of the wrapper's slot timer and no close
       comes otherwise (``close_on_timer``). It carries the IDs of the vote
       (``close_ids_vote``), and ``MISMATCH`` goes to exactly those of
       lanes 0 to 5 whose IDs differ from the vote (``lane_mismatch``).
       Steps 0 to 46, before the first close can come.
     - smtbmc yices (``--nopresat``), bmc, depth 47
     - PASS
     - 0.9 min at a load near 15 (0.9 min of process time)
   * - ``link_rx_vote_close_47``, ``_48``, ``_49``
     - ``close_on_timer`` and ``close_ids_vote`` of ``link_rx_vote_early``
       in step 47, 48 or 49 only
     - smtbmc bitwuzla (``--nopresat``), bmc, depth 48, 49 and 50 with
       ``skip`` 47, 48 and 49
     - PASS
     - 2.4, 2.6 and 2.4 min at a load near 15 (2.4, 2.6 and 2.4 min of
       process time)
   * - ``link_rx_vote_mismatch_low_47``, ``_48``, ``_49``
     - ``lane_mismatch`` of ``link_rx_vote_early`` (lanes 0 to 5) in step
       47, 48 or 49 only
     - As ``link_rx_vote_close_47``
     - PASS
     - 3.3, 3.4 and 3.8 min at a load near 15 (3.3, 3.4 and 3.8 min of
       process time)
   * - ``link_rx_vote_missing``
     - As ``link_rx_vote_early``, in steps 0 to 49. ``MISSING`` goes to
       exactly the lanes without a header (``lane_missing``, lanes 0 to
       11).
     - smtbmc yices (``--nopresat``), bmc, depth 50
     - PASS
     - 1.4 min at a load near 21, 1.1 min at a load near 15
   * - ``link_rx_vote_mismatch_high``
     - ``lane_mismatch`` on lanes 6 to 11, in steps 0 to 49
     - smtbmc yices (``--nopresat``), bmc, depth 50
     - PASS
     - 1.3 min at a load near 21, 0.9 min at a load near 15
   * - ``link_rx_vote_cover``
     - As ``link_rx_vote_early``, with all 26 assertions of the wrapper
       kept. It reaches a close where lane 0 is outvoted, a tie that the
       group of lane 0 wins and a tie without lane 0.
     - smtbmc yices (``--nopresat``), cover, depth 50
     - PASS
     - 0.6 min at a load near 15
   * - ``out_frames``
     - ``mtf_out`` alone, fed by the record schedule that ``stub_buf_banks``
       proves and by the marker schedule of the cut units between it and the
       lanes. Headers come in tag order, each tag the previous one plus one
       plus the header's ``DROPPED``. A frame is a header, its tracks and a
       trailer with ``tlast``, the trailer carries the header's tag and
       counts the tracks sent, and frames never interleave. With ``tready``
       high since reset, every header is on the port in cycle ``S + D_OUT``
       and not before, its tracks follow without a gap, and its trailer
       follows in the later of the next cycle and ``S + D_VTX`` with its
       event's vertex.
     - abc bmc3, bmc, depth 272 with ``tready`` high (``ready``) and depth
       240 with any ``tready`` (``stall``)
     - PASS
     - 5.6 min, 9.9 min with the vertex path (7.0 min of CPU, load near
       27). Later 2.5 and 3.1 min (5.2 min of CPU in the second) at a load
       near 16

The run times are the wall times of ``make formal/<proof>`` (``-j 2``) on
the shared 8-core build machine, one proof after the other, while other jobs
held the load at 18 to 23. A task then gets less than a whole core (the
``stall`` task of ``out_frames`` used 2.5 minutes of CPU in 4.7 minutes).
``kf_retire`` and ``ht_readout_once`` were run twice, and the table gives
both times. Later runs of ``kf_retire`` took 4 to 5.4 minutes. The four
unit proofs took 12.3 minutes one after the other with the shorter times.
Their CPU times are 0.2 minutes for ``stub_buf_banks``,
7.1 to 8.9 for ``kf_retire`` (three tasks), 3.6 to 4.5 for
``ht_readout_once`` and 8.2 for ``out_frames`` (two tasks). They were not
run together under ``make -j``.
``out_frames`` is the proof of the output framing on ``mtf_out`` alone that
passed before the whole small top could elaborate.

No faster form of ``out_frames`` at the same depths was found. Its time
goes into the unrolled model (about 5,600 variables a frame) rather than
the SAT search, and other solvers inside bmc3, btormc, smtbmc and pdr were
slower on its ``ready`` task.

Small wide configuration
~~~~~~~~~~~~~~~~~~~~~~~~

Three proofs also run with ``MTF_WIDE`` added to ``MTF_SMALL``, which gives
an 8 x 8 array in two wave stages of two column pairs each. The readout then
reads four columns a cycle and the ranked store takes 16 inputs a cycle,
which is the structure of the full-size wide build. Each
``formal/<proof>_wide.sby`` is the default script with the extra define,
and ``ht_readout_once_wide`` also changes the engines and splits the proof
in two tasks.

.. list-table::
   :header-rows: 1
   :widths: 26 34 14 26

   * - Proof
     - Engine, mode, depth
     - Result
     - Run time (process time)
   * - ``ht_readout_once_wide``
     - smtbmc, base case yices, induction bitwuzla, both ``--syn``, prove,
       k-induction depth 36, tasks ``control`` and ``data``
     - PASS (both tasks)
     - 2.6 min (3.6 min), against 4.1 min (7.1 min) for the earlier
       single task run just before it
   * - ``contract_mtf_ht_wide``
     - smtbmc yices, prove, k-induction depth 36
     - PASS
     - 8.8 min (2.5 min)
   * - ``stub_buf_banks_wide``
     - smtbmc yices, prove, k-induction depth 4
     - PASS
     - 0.9 min (0.2 min)

The ``control`` task of ``ht_readout_once_wide`` proves ``set_once``,
``set_tag`` and every ``inv_`` invariant without the data properties. They
close at the first induction step. The ``data`` task proves ``set_count``
and ``cell_once`` with everything ``control`` proves as assumptions. Its
induction still needs all 36 steps, because the data path has no
invariant. Both tasks keep the cut, the depth and the wrapper. With
``--syn`` the model goes through ABC before it is written for the solver,
which cut the base case by about 40 % and the induction by about 30 %.

The single task took 9.7 and 18.3 min at a load of 15 to 24, within 2
minutes of the 20-minute limit of ``FORMAL_TIMEOUT``. With yices its
induction did not finish in 20 minutes. The times of the two forms in the
table were taken back to back at a load of 16 to 18.

Event-marker contracts
~~~~~~~~~~~~~~~~~~~~~~

Every unit on the event path, from ``mtf_link_rx`` to ``mtf_out``, has a
contract on its event markers, ``formal/contract_<unit>.sv``. A contract reads only the
unit's clock, reset and marker ports. It keeps the ages, tags and fields of
the last input markers in its own registers and states every property as
one clocked expression on them. With ``UNIT_PROOF = 1`` the properties of
the inputs are assumptions and those of the outputs are assertions, and
``formal/contract_<unit>.sby`` proves the unit alone against it in the small
configuration. With ``UNIT_PROOF = 0`` the roles swap, so the top-level proof
can replace the unit by its contract. The unit harness is a small module in
the ``.sby`` file. It resets the unit in the first cycle and leaves the reset
free afterwards, so every guarantee also holds after a reset in mid-event.

Every marker output of these units is a flop (``raw_start_reg``,
``close_valid_reg`` and the lane ``raw_valid_reg`` of ``mtf_link_rx``, the
start and tag pipe of ``mtf_stub_fmt``, the good, record and replay
registers of ``mtf_stub_buf``, the candidate output registers of
``mtf_ht_readout``, ``cev_valid_reg``,
``cl_valid_reg``, the marker and job registers of ``mtf_rz_filter``,
``kev_valid_reg``, the ``m_sel_*`` registers and the output register of
``mtf_out``), so a guarantee at cycle ``t`` depends only on inputs before
``t`` and the composition is sound for these safety properties. The one
combinational paths are ``tvalid`` of ``mtf_out``, which is gated by the
unit's own reset input, and ``tready`` of ``mtf_link_rx``, which is the
unit's reset input itself.

Every contract after ``mtf_link_rx`` assumes input markers at least
``EVENT_PERIOD`` cycles apart, with tags counted up from 0 after reset. The offsets below count from the
input marker of the unit. Age 1 is the cycle after it.

.. list-table::
   :header-rows: 1
   :widths: 14 30 34 22

   * - Unit
     - Further input assumptions
     - Output guarantees
     - Engine, mode, depth
   * - ``mtf_link_rx``
     - None on the markers. The slot-grid guarantees hold while the lanes
       keep the grid of the first header (``CTRL.EN`` set and no relock,
       headers only inside windows, at most one per lane and window, one
       from lane 0 in every window), which the contract follows itself.
     - Raw starts at least ``EVENT_PERIOD`` apart, tags from 0 and held
       between starts, raw stubs only at ages 0 to ``T_STUB_CLOSE``, the
       close at age ``L_FMT + T_CLOSE - 1`` with the start's tag. On the
       grid the raw start of slot ``k`` comes ``SLOT_START + L_IN - L_FMT``
       cycles after its centre with tag ``k``, and the close carries the
       lane 0 header IDs of the slot. For any lane input and ``CTRL``, raw
       starts follow the slot timer of the specification, unlock and relock
       included: one start that long after the centre of every window the
       timer releases, with the count of events released before it as tag,
       and none otherwise.
     - Task ``stream``: abc pdr after ``scorr`` and ``dc2``, prove. Task
       ``grid`` and the close IDs alone in ``contract_mtf_link_rx_ids``:
       smtbmc yices, prove, k-induction depth 2. The timer guarantee in
       ``contract_mtf_link_rx_timer``: smtbmc yices, prove, k-induction
       depth 2 with the invariants of ``link_rx_relock``, tasks ``start``
       and ``tag``
   * - ``mtf_stub_fmt``
     - Raw starts and stubs as ``mtf_link_rx`` guarantees them.
     - The start and its tag at age ``L_FMT`` (``S_F``), starts at least
       ``EVENT_PERIOD`` apart, tags from 0 and held between starts,
       formatted stubs only at ages 0 to ``T_STUB_CLOSE``.
     - abc pdr, prove
   * - ``mtf_stub_buf``
     - Formatted stubs only at ages 0 to ``T_STUB_CLOSE``. The close
       exactly at age ``T_CLOSE - 1`` with the start's tag.
     - The good mask exactly at age ``T_CLOSE``, the record at
       ``T_RECORD`` with the IDs of the close, the replay start at
       ``T_REPLAY``, each with the start's tag and in tag order. Replayed
       stubs only in the ``N_STUB`` replay cycles, with their slot.
     - smtbmc yices, prove, k-induction depth 4
   * - ``mtf_ht``
     - Formatted stubs as for ``mtf_stub_buf``. The good mask exactly at
       age ``T_CLOSE`` with the start's tag.
     - The candidate set exactly at age ``T_CAND_READY`` with the start's
       tag and in tag order, at most ``N_CAND`` candidates and overflow
       only with a full set.
     - smtbmc yices, prove, k-induction depth 36
   * - ``mtf_stub_collect``
     - Candidate count at most ``N_CAND``, overflow only with a full set.
       ``rp_start`` exactly at age 1 of the candidate set, with its tag.
     - ``cev_valid`` exactly at age 35 (``S_F + 107``), with the set's tag,
       count and overflow and ``FIT_DROP`` clear. ``cl_valid`` exactly at
       ages 36 to ``35 + count``, with the tag and rank ``age - 36``.
     - abc pdr, prove
   * - ``mtf_rz_filter``
     - Count at most ``N_CAND``. ``cl_valid`` exactly at ages 1 to the count
       of the marker, with its tag and rank ``age - 1``.
     - ``jev_valid`` exactly at age 11 (``S_F + 118``) with the marker's tag
       and flags. Jobs only at ages 12 to ``11 + count``, with the tag and
       fit ID ``{age - 12, combination}``.
     - abc pdr, prove
   * - ``mtf_kf``
     - Count at most ``N_CAND``. Jobs only at ages 1 to the count, with the
       marker's tag.
     - ``kev_valid`` exactly at age 37 (``S_F + 155``) with the tag and the
       flags, ``FIT_DROP`` aside. ``kev_nfit`` at most the number of jobs
       of the event.
     - smtbmc yices, prove, k-induction depth 4 (tasks ``marker`` and
       ``fits``)
   * - ``mtf_track_sel``
     - ``kev_nfit`` at most ``N_FIT``. The fitted tracks are free.
     - ``sel_valid`` exactly at age 107 (``S_F + 262``) with the marker's
       tag and flags, and a track count of at most ``N_TRACK`` and at most
       ``kev_nfit``.
     - smtbmc yices, prove, k-induction depth 4
   * - ``mtf_out``
     - The selection result of every record exactly at age 224
       (``S_F + 262``) with its tag and at most ``N_TRACK`` tracks. The
       frame reset comes only with the datapath reset. The reset is free
       after the first cycle, and records are assumed apart and in tag order
       only since the last reset.
     - Task ``frame``: tracks and trailers only inside a frame, ``tlast`` on
       trailers only, the trailer counting the tracks sent, an abort
       trailer only as the first beat after a reset, and ``tvalid`` low in
       every reset cycle. Task ``order``: headers in tag order (the previous
       tag plus one plus ``DROPPED``, 0 first after reset, unless
       ``DROPPED`` is saturated at 255), at most ``N_TRACK`` tracks, no
       header inside a frame, the trailer with the frame's tag, and after a
       reset that left a frame open the abort trailer (counts, event ID and
       tag zero) ahead of any other beat. Tasks ``marks`` and ``span``: the
       invariants of the ghost marks that count the events owed (their
       steps, then their span). Task ``due``, under any
       ``tready``: every header, and the events it counts as dropped, have
       reached age 228 (a count of the due records less the headers sent
       and their ``DROPPED``). Task ``timing``, while ``tready`` has been
       high since the last reset: a header only at age 228 of some record
       (``S_F + 266``, that is ``S + D_OUT``), and at that age the record's
       header with its tag and event and bunch IDs, the abort trailer of a
       frame left open in the second cycle after reset, no gap in any other
       frame, no track past the header's count, and the trailer counting
       every track of the header.
     - ``frame``: abc pdr after ``scorr`` and ``dc2``, prove. ``order``,
       ``marks``, ``span``, ``due`` and ``timing``: smtbmc bitwuzla, prove,
       k-induction depth 1 with invariants. All six tasks take any
       ``tready`` and a reset in any cycle

The cuts remove what no marker depends on. ``mtf_link_rx`` has the stub
words and the head of each deskew FIFO cut, ``mtf_stub_fmt`` the geometry
RAMs and the stub words, ``mtf_stub_buf`` the RAM read data and the record
counts, and ``mtf_ht`` the cell masks from the array to the readout.
``mtf_stub_collect`` has its
candidate records, matches, lists and stream cut, ``mtf_rz_filter`` its seed
choice (``chosen``) and the ``mtf_rz_seed`` blocks, ``mtf_kf`` the pending
job words, ``mtf_kf_update`` and ``mtf_kf_recip``, and ``mtf_track_sel`` the
duplicate and order comparisons of ``mtf_track_sel_cmp``. Everything else
outside the cone of the properties is deleted. A cut net is free in every
cycle, so the proofs cover every value the datapath can produce. The list
stubs, job words, fitted tracks, track order and the header fields other
than tag, IDs, count and ``DROPPED`` are therefore not checked here.

The ``grid`` task and the close-ID proof of ``mtf_link_rx`` bind the
``inv_`` invariants of ``formal/contract_mtf_link_rx_inv.sv`` next to the
contract. They tie the unit to the slot grid that the contract follows:

- The slot timer runs one cycle behind the grid phase, and its window
  parity is the inverse of the grid slot parity.
- Release, vote, pop, close and raw start each come at one grid phase, and
  the release count, the pop tag and the raw tag follow the slot.
- The header flags and ``joined_reg`` of the open window hold the headers
  that the contract has seen, less the one in the input register, and the
  flags of the next window are clear.
- The match registers follow ``joined_reg`` and the lane ID registers, and
  the votes make lane 0 the winner.
- The lane 0 ID register, the reference IDs and a header in the input
  register equal the contract's lane 0 IDs of their slot.

A register of the invariant module marks the first timer period after the
lock, which releases no event before its own window. The invariants are
asserted together with the properties and hold only while the lanes keep to
the grid. Both proofs finish in a few seconds. Without the invariants
``abc pdr`` did not decide the close IDs in 25 minutes and took 5.4 minutes
for the ``grid`` task. The cut leaves out the stub words, the
deskew FIFOs and the frame checks of the lanes, none of which reach the
markers or the IDs. The ``stream`` task holds for any lane input, grid or
not, so these invariants do not apply to it.

The ``mtf_kf`` and ``mtf_track_sel`` proofs carry ``inv_`` invariants in
their harness, in the style of `Induction invariants`_. For ``mtf_kf`` they
give the open event at the head of the event queue with its delay, tag and
flags, and the pending jobs as its own, with started plus waiting jobs at
most the jobs that arrived. For ``mtf_track_sel`` they give every marker of
the last 106 cycles as an entry of the event queue with its timer, the
collected entries as done or in the rank stage, the uncollected ones with a
timer of at least ``FORCE_AT``, and the track counts. The ``mtf_kf``
contract does not cover the fitted tracks, which ``kf_retire`` proves.

The ``mtf_z0_hist`` contract gives one record per marker, 28 cycles after
it, with the marker's tag, mask bits clear from the event's ``N_TRACKS`` on,
and a zero ``VTX_Z0`` and mask when ``VTX_VALID`` is clear. Its proof is a
k-induction of depth 4 on the small configuration. The harness's ``inv_``
invariants tie the unit's marker delay line to the age of the contract's
latest marker, and the unit's tag and track count registers to the marker's
until the record. The peak tree's outputs are cut, so the histogram and the
tree are outside the proof, which the bound checker covers in simulation.
Two deliberate test bugs in a copy of the RTL made the proof fail: the
record one cycle early (``vtx_on_time``) and every mask bit set
(``vtx_mask``).

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Proof
     - Result
     - Run time of ``make formal/<proof>``
   * - ``contract_mtf_link_rx``
     - PASS (both tasks)
     - 3.0 min (``stream`` 3.0 min, ``grid`` 12 s). With the timer
       guarantee in the contract: 1.2 min at a load near 12 (``stream`` 1.2
       min, ``grid`` 2 s)
   * - ``contract_mtf_link_rx_ids``
     - PASS
     - 6 s, 2 s with the timer guarantee in the contract
   * - ``contract_mtf_link_rx_timer``
     - PASS (both tasks)
     - 2 s
   * - ``contract_mtf_stub_fmt``
     - PASS
     - 0.2 to 1.3 min (``sby`` run directly)
   * - ``contract_mtf_stub_buf``
     - PASS
     - 2.6 min (``sby`` run directly)
   * - ``contract_mtf_ht``
     - PASS
     - 4.6 min (``sby`` run directly)
   * - ``contract_mtf_stub_collect``
     - PASS
     - 1.0 min
   * - ``contract_mtf_rz_filter``
     - PASS
     - 0.5 min
   * - ``contract_mtf_kf``
     - PASS (both tasks)
     - 0.3 min
   * - ``contract_mtf_track_sel``
     - PASS
     - 0.4 min, 0.3 min with the vertex marker
   * - ``contract_mtf_z0_hist``
     - PASS
     - 3 s
   * - ``contract_mtf_out``
     - PASS (all six tasks, reset free)
     - 1.0 and 1.3 min (2.1 min of CPU in the second run) at a load of 16
       to 18, against 2.3 and 2.9 min (4.5 min of CPU) for the earlier four
       tasks, each run just before it. Earlier four-task runs: 6.1 min, and
       10.3 min with the vertex path at a load near 27

All six tasks of ``mtf_out`` are decided for every reachable state. Every
task except ``frame`` is a k-induction of depth 1, made inductive by the
invariants of ``formal/contract_mtf_out_inv.sv`` (see `Induction
invariants`_), which tie the due queue, the record FIFO, the track set
tokens, the prefetch and the frame state of the unit to the record history
of the contract. Each invariant is asserted in exactly one task, and a task
takes as assumptions only invariants that an earlier task proves without
them:

- ``order`` proves the order guarantees and the unit invariants, with no
  invariant assumed.
- ``marks`` proves the steps of the ghost marks (``inv_mark_pending``,
  ``inv_mark_head``, ``inv_mark_chain``) on the ``order`` invariants.
- ``span`` proves ``inv_mark_span`` on both.
- ``due`` proves the count of events owed and ``header_after_due`` on all
  three.
- ``timing`` proves the guarantees with ``tready`` high and the invariants
  that hold only then on the ``order`` invariants. Its build adds
  assertions and no state, so the ``order`` proof holds for it.

The split changes no property and no depth. Before it, ``order`` also proved
the marks and ``timing`` the ``order`` invariants, and the ghost marks took
most of the time. With the mark steps assumed in the same cycle, each span
follows from the chain of marks, so ``span`` closes in under half a
minute. In one task with the ``order`` invariants the count of events owed
did not finish: a form that sums over the record FIFO was stopped after 15
minutes, and the ghost marks after 5.

Every task resets in the first cycle and leaves ``rst_n`` free after it,
with ``frame_rst_n`` low only together with ``rst_n``, so the guarantees
hold after a reset in mid-traffic. A reset empties the contract's record
history and its count of events owed, and the records after it may come at
any phase, as they do when the slot timer relocks on the first header after
the reset. After a reset the contract promises the following:

- ``tvalid`` is low in every reset cycle.
- If ``rst_n`` fell alone while the receiver had a frame open, the abort
  trailer is the first beat. With ``tready`` high since the reset it is on
  the port in the second cycle after it. No abort trailer is sent
  otherwise.
- An event whose record came before the reset sends no header after it.
  A frame that the reset cut is closed by the abort trailer only. This
  rests on ``header_after_due``, which excepts a header with ``DROPPED``
  saturated at 255.
- Events whose records come after the reset leave in tag order from tag 0,
  no header before age 228 of its record. With ``tready`` high since the
  reset each header is on the port exactly at that age, and its tracks and
  trailer follow without a gap.

A reset clears every control register of ``mtf_out``. The flops it leaves
alone (record fields, due stamps, token tags, prefetch data, output data)
are read only through pointers that it clears, so the state after a reset
is a power-up state apart from the receiver's open frame. The invariants
therefore only had to cover the two states of the frame sequence that a
cut frame adds: ``ST_RESUME`` with the frame still open, and ``ST_ABORT``
with the abort trailer in the output register. The open-frame flag of the
contract is tied to that of the unit in reset cycles as well, because
neither is cleared by ``rst_n`` alone. The ``timing`` task no longer holds
``tready`` high. Its properties and its ``inv_`` invariants are guarded by
``tready`` having been high since the last reset. The bounded
``out_frames`` proof stays as it was, with one reset.

The count of events owed in the contract was 9 bits wide. Under a long stall
with drops spread over several records, more than 511 events can be due and
not yet covered by a header (16 records in the FIFO, each counting up to 255
dropped events). The count then saturates, later headers draw it down below
the events really due, and ``header_after_due`` does not hold on such a
trace of some 20,000 cycles. This was found by reasoning and not by a run.
The count is now
``$clog2(RECORD_DEPTH) + 9 = 13`` bits wide, enough for that worst case, and
``header_after_due`` moved from the ``timing`` task (``tready`` high) to the
``due`` task (any ``tready``).

A deliberate test bug in a copy of the RTL showed that each proof can fail:
the collector marker one cycle late (``cev_on_time`` fails at step 37), the
combination bit of the rz_filter fit ID inverted (``job_fields`` fails at
step 14), the ``mtf_kf`` close delay one cycle short and the
``mtf_track_sel`` timer one cycle short (an ``inv_`` invariant fails at step
3 in a 45-step and a 112-step ``bmc`` of a copy of the proof). For
``mtf_link_rx`` four deliberate test bugs were run on copies: a vote tie
won by the higher lane, the close IDs taken from the lane 0 ID register
instead of the reference, the header flags cleared for the wrong window
parity and the raw tag taken from the release count. Each leaves the
k-induction undecided, on ``inv_ref``, ``close_ids_lane0``,
``inv_flag_hold`` and ``raw_tag_is_slot`` in turn, and a ``bmc`` of the
guarantee alone without the invariants fails it at step 47, 47, 119 and
14. These copies are not part of ``make formal``.
For ``mtf_out`` two deliberate test bugs in copies of ``mtf_out.v`` were run
against the induction tasks: the due queue stamp one cycle short makes the
``timing`` task end undecided on ``inv_slot``, and ``DROPPED`` one too high
makes the ``order`` task end undecided on ``inv_chain`` and
``inv_mark_chain``. A third copy, whose frame sequence goes from
``ST_RESUME`` to ``ST_IDLE`` with a frame open and so sends no abort
trailer, makes the ``order`` task end undecided on ``inv_frame_flag`` and
``inv_idle`` within 12 s. A trace of it from reset needs a header, the
reset and the next header, some 460 cycles, and was not run. A depth-1 induction reports such a bug as a failed
induction step, not as a trace from reset. These copies are not part of
``make formal``.

Composition of event_once
~~~~~~~~~~~~~~~~~~~~~~~~~

``event_once`` is checked by assume-guarantee composition over the contracts
of the previous section.

The top proof reads ``mtf_top`` in the small configuration with the ten
units of the event path as black boxes (``cutpoint -blackbox``), so their
outputs are free in every cycle. Each contract is bound into ``mtf_top`` on
the unit's nets with ``UNIT_PROOF = 0``. The proof then shows, for every
reachable state, that every unit's input assumptions follow from its
neighbours' guarantees and the lane and APB assumptions, and that the 17
output properties (the assertions of ``formal/event_once_prop.sv`` not
labelled ``inv_``) follow from the guarantees. Only the reset synchronizers
and ``mtf_regs`` remain as RTL.

Because every contracted marker output is a flop, each unit's guarantee at
cycle ``t`` rests only on its inputs before ``t``, so the circular use of the
contracts is sound for these safety properties.

The top proof is a k-induction at depth 3. It is made inductive by
invariants in ``formal/event_once_prop.sv``, labelled ``inv_``, that tie the
history registers of the contracts to each other and to the slot grid of
the wrapper. Under the lane assumptions every slot releases an event, so the
age and tag of the latest marker at every boundary are functions of the
grid phase and the cycles since the lock. The tracked event is tied to its
slot centre, its lane 0 IDs to the ID register of the ``mtf_link_rx``
contract until its close, and to the record of ``mtf_stub_buf`` and the
record entry of ``mtf_out`` after it. The frame seen at the port is tied to
the frame tracker of the ``mtf_out`` contract.

Three properties of the old wrapper changed:

- The port is checked from the release of the synchronized datapath reset,
  two cycles after the port reset, because the contracts hold from then.
  The RTL gates ``m_axis_tvalid`` with that reset.
- ``header_not_early`` now applies from the tracked event's record on. A
  header held under a stall longer than about 300 cycles can carry the same
  tag as an event 16 slots later, so the old form does not hold for every
  ``tready`` pattern. Before the record no property speaks about the event.
- ``header_in_order`` excepts headers with ``DROPPED`` saturated at 255, as
  the ``mtf_out`` contract does. After more than 255 dropped events in a row
  the tag gap is no longer counted.

A free input of the wrapper starts a reset in any cycle after power-up.
``rst_n`` is then low for two cycles, and a second free input chooses
whether ``presetn`` falls with it. The wrapper's cycle count, slot grid and
tracked event start again, so the slot timer relocks on the first lane
header after the reset, and the event picked before it is dropped from the
properties. Events released after the reset are tracked as after power-up.
The contracts are reset by the synchronized datapath reset, so the
invariants apply from its release, as at power-up. A frame cut by ``rst_n``
alone stays open at the receiver. The wrapper's open-frame flag is
therefore cleared only by a trailer or by both reset inputs low together,
and an invariant ties it to the contract's flag, which follows
``frame_rst_n`` of ``mtf_top``. The trailer checks leave out the abort
trailer, and ``frame_no_gap`` waits for it. A deliberate test bug in a copy
of ``mtf_top.v`` that clears ``frame_rst_n`` on either reset makes the
proof end undecided on that invariant within 11 s. The copy is not part of
``make formal``. The
black box of ``mtf_out`` has a free ``tvalid`` in reset cycles, which
could open or close a frame at the receiver. The contract's guarantee that
``tvalid`` is low in reset, proven in the ``frame`` task, rules this out.

Composition with a free slot timer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The wrapper of ``event_once`` keeps the slot timer of ``mtf_link_rx``
locked between resets with two groups of assumptions:

- ``CTRL.EN`` is set and ``CTRL.RELOCK`` clear from cycle 8 after power-up
  or after a reset of both inputs on, so no unlock request reaches the
  timer.
- Lane headers come only inside the windows of the wrapper's grid, at most
  one per lane and window, and lane 0 sends one in every window. No window
  is empty, so the timer never unlocks after four empty windows, no header
  is late, and every slot releases exactly one event.

These are the conditions under which the grid guarantees of the
``mtf_link_rx`` contract apply. The units after ``mtf_link_rx`` need none
of them. Their contracts assume input markers at least ``EVENT_PERIOD``
cycles apart with tags counted up from 0 after reset, and take every other
time from their own input marker. The ``mtf_link_rx`` guarantees that feed
them are those of the ``stream`` task (raw starts at least
``EVENT_PERIOD`` apart, tags in order and held, raw stubs only in the stub
window, the close at a fixed age with the start's tag), which hold for any
lane input and any ``CTRL``. A fixed period is used only by the properties
that name the slot grid (``header_on_grid`` and the four properties of the
tracked event) and by the ``inv_grid_`` and ``inv_tracked_`` invariants,
which give the history of every contract as a function of one periodic
grid.

``event_once_relock`` reads the same wrapper with the parameter
``FREE_TIMER`` set. ``CTRL.EN``, ``CTRL.RELOCK`` and every lane beat are
then free from power-up on. The contract of ``mtf_link_rx`` now carries the
slot timer of ``link_rx_relock`` as a guarantee (see `Slot timer with
unlock`_), so the composition knows which events the timer releases and
when. The wrapper keeps the ages of the last 10 released events since the
last reset, 10 bits wide and saturating, and the ``inv_ghost_`` invariants
take the place of the grid invariants:

- The ages follow the timer's release (``released_reg``,
  ``since_release_reg``). While the timer stays locked its phase is the
  window end plus the age of the newest event, so releases are at least
  ``EVENT_PERIOD`` cycles apart. Entry ``k`` carries the timer's last tag
  less ``k``, and the oldest event since the reset carries tag 0.
- An event reaches each contract at a fixed age (4 cycles for the raw
  start, 46 for the record of ``mtf_stub_buf``, 270 for the vertex marker).
  Each history entry of a contract is the event of the same rank among
  those old enough to have reached it, with the age less that offset,
  saturating as the contract's own age does, and the event's tag.
- The start histories of the ``mtf_link_rx`` and ``mtf_stub_buf`` contracts
  are set exactly at the ages of the released events.

The count of ``mtf_rz_filter`` comes from the last candidate set of
``mtf_stub_collect`` or the one before, whichever belongs to the same
event, and the job count of ``mtf_kf`` is bounded by its age only up to age
``N_CAND``, where the product cannot wrap. Ten entries cover the eight
records of ``mtf_out`` behind the two events that may not have reached it.

Twelve of the 17 properties of ``event_once`` hold unchanged:
``header_in_order``, ``header_closes_frame``, ``header_track_cap``,
``track_in_frame``, ``trailer_in_frame``, ``trailer_tag_matches``,
``trailer_count``, ``abort_first``, ``abort_after_reset``,
``trailer_last``, ``frame_no_gap`` and ``trailer_on_time``. Every input
assumption of every contract holds as well. ``header_on_grid`` gives way to
``header_on_release`` and ``release_header_on_time``, which name cycle
``S + D_OUT`` of every released event instead of the slots of one grid.
The timer takes a port header one cycle later, so ``S + D_OUT`` lies
``SLOT_START + D_OUT - WIN_CLOSE - 1 = 274`` cycles after the window end of
the timer. The four properties of the tracked event are left out, because
they need the close IDs, which ``mtf_link_rx`` guarantees only on the grid.

The free form runs at depth 1, so it also ties both reset synchronizers to
the last two values of their inputs (``inv_sync_hist``,
``inv_sync_stages``) and keeps a flag, set while ``presetn`` is low and
cleared when the datapath runs, under which both open-frame flags are clear
(``inv_frame_cut``). The locked form gets these from its depth of 3. With
bitwuzla the induction closes in about a minute. An earlier form, which
followed the raw starts before the timer guarantee was added, also closed
with bitwuzla (44 s). With yices it had not closed after 14 minutes at
depth 1, nor after 15 at depth 3 without the reset invariants, and both
runs were stopped.

The locked form also assumes the timer guarantee of ``mtf_link_rx`` now.
Its invariants and properties did not change, and it passed again in
about a minute.

The units are black boxes here, and the contracts are bound to the nets of
``mtf_top``. The only RTL in the proof is therefore the reset logic and
nets of ``mtf_top`` and ``mtf_regs``, and a fault in the timer of
``mtf_link_rx`` is caught by ``contract_mtf_link_rx_timer`` and
``link_rx_relock``, not here. For the same reason a unit port connected to
the wrong net of ``mtf_top`` would not be seen by either form of
``event_once``. This follows from the binding and was not tried with a
run. A deliberate test
bug in a copy of ``mtf_top.v`` under ``build/`` that clears
``frame_rst_n`` on either reset makes ``event_once_relock`` end undecided
on ``inv_frame`` and ``inv_frame_open`` within 18 s. The copy is not part
of ``make formal``.

To check that the assumptions of the free form leave an unlock and relock
reachable, a cover of the same model (a script under ``build/``, not part of
``make formal``) asked for two released events whose distance is not a
multiple of ``EVENT_PERIOD``. smtbmc bitwuzla reached it at step 61 in 14.5
minutes: the first event is released, ``CTRL.RELOCK`` is written outside a
window, a lane 1 header relocks the timer 38 cycles after the release, and
the second event is released 46 cycles after the first. The locked form
excludes such a trace.

Vertex path in the proofs
~~~~~~~~~~~~~~~~~~~~~~~~~

The vertex path changed four proofs. Their results are in the tables above
and below.

- ``contract_mtf_track_sel`` also asserts that the vertex marker
  (``m_vtx_ev``) leaves with the selection result, with its tag and track
  count.
- ``contract_mtf_out`` assumes one vertex record per record, 252 cycles
  after it (``S_F + T_VTX_DONE``), with its tag. Its history now reaches the
  trailer cycle (258 cycles after the record), so it is 8 records deep
  instead of 7. A contract counter of the cycles since the newest event
  reached its header cycle gives the vertex time. With ``tready`` high since
  reset, a frame may pause only after its last track and until its vertex
  time (``frame_no_gap``), its trailer comes exactly then
  (``trailer_on_time``) and never before (``trailer_not_early``). An abort
  trailer has bits ``[93:40]`` zero. Two invariants tie the unit's wait
  counter and the contract's counter to the record history
  (``inv_vtx_wait``, ``inv_since_due``), and the frame steps of the
  ``timing`` task allow the idle cycles before the trailer.
- ``out_frames`` feeds the vertex records on the same schedule with free
  fields. With ``tready`` high the tracked event's trailer is on the port
  at the later of the cycle after its last track and ``S + D_VTX`` with the
  vertex fields of its own record, and the port is idle in between.
- ``event_once`` binds the contract of ``mtf_z0_hist`` between those of
  ``mtf_track_sel`` and ``mtf_out``, so ten units are black boxes. Its
  marker history is tied to the slot grid (``inv_grid_vev``), and the out
  contract's history entries follow the grid up to 8 deep. ``frame_no_gap``
  allows the wait after the last track, ``trailer_on_time`` is new and the
  tracked event's trailer is expected at ``S + D_VTX``.

A copy of ``mtf_out.v`` whose vertex wait is one cycle short makes the
``timing`` task of ``contract_mtf_out`` end undecided on ``inv_vtx_wait``
within seconds. The copy is not part of ``make formal``.

The trailer time under back-pressure, the order of the vertex records among
held records and after drops, and the agreement of the vertex feed with the
tracks that out sends are checked in simulation only, by the bound checkers
of ``mtf_out`` and ``mtf_track_sel`` (``a_trailer_not_early``,
``a_vertex_into_record``, ``a_vertex_tag_order``, ``a_trailer_has_vertex``,
``a_vtx_z0`` and its neighbours). No proof covers them.

Vertex fields against their array form
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Commit ``5e7887b`` made every entry of the vertex-field copy in
``mtf_track_sel`` a register of its own, where it had been an array of
``N_SET`` by ``N_FIT`` entries, because synthesis at full size inferred a
memory of 7,296 bits from the array. ``formal/track_sel_fields_once.eqy``
proves the two forms equivalent at the small size (``MTF_SMALL``). The gold
is ``rtl/mtf_track_sel.v`` of the parent of that commit and the gate is the
current file. The RAM, comparison, rank and popcount modules have not
changed since that parent, so they are the same black boxes on both sides.

Slang flattens the array with element ``[0][0]`` at the top. The gold
script therefore lays the 24 entries in reverse order onto a vector named
``vtx_field``, as the gate's flat vector of the entry registers is named,
and eqy matches the two. Each entry is then a partition of its own, and
the field read of each vertex lane is another.

We use the ``sby`` strategy of eqy. Its ``sat`` strategy proved a register
equal to its own inverse (``q <= d`` against ``q <= ~d``) with the installed
Yosys and eqy. It sets the initial state undefined and the gate's flops
(``$anyinit``) defined at once, so its base case has no model when a gate
partition holds a flop, and a difference in a register can at most leave
the induction undecided.

The deliberate test bug is a one-line change in a copy of the current
file: the write loop of the field copy stops before the last port
(``port < N_COMB - 1``), so a fit written through the last port never
reaches the copy.

.. list-table::
   :header-rows: 1
   :widths: 34 22 28 16

   * - Check
     - Engine
     - Result
     - Run time
   * - ``make formal-once/track_sel_fields``
     - eqy ``sby``, smtbmc yices, depth 5
     - 168 of 168 partitions proven
     - 185 to 209 s
   * - ``make formal-once/track_sel_fields_fault`` (deliberate test bug)
     - eqy ``sby``, smtbmc yices, depth 5
     - 24 of 168 partitions not equivalent, one per entry, each failing at
       step 1 of the base case
     - 132 to 200 s

The run times are eqy's own, from three runs of each target with 2 jobs
on a machine at a load of about 20. The two targets are not part of
``make formal`` or of CI, because the gold is a past commit's file that any
later change of the unit would part from. The full size was not run.

Slot timer with unlock
~~~~~~~~~~~~~~~~~~~~~~

``formal/link_rx_relock_prop.sv`` keeps its own slot timer, written from
the rules of the specification, and is bound into ``mtf_link_rx``. A header
locks the timer while it is unlocked, provided ``CTRL.EN`` is set and the
last released event is past cycle ``S + 37``. A header taken with
``CTRL.RELOCK`` outside a window finds the timer unlocked. The lock cycle is
the centre of the first window. Every window in which a header joins
releases one event at its end with the next tag. The timer unlocks on
``CTRL.RELOCK`` or a cleared ``CTRL.EN`` at once outside a window and at the
window end inside one, and after 4 windows in a row without a header.

Headers that are not taken as input events:

- every beat while ``CTRL.EN`` is 0, also in a window that a pending unlock
  keeps open,
- a header outside every window while the timer is locked, and a second
  header of a lane in one window,
- a header while the timer is unlocked and the last released event has not
  reached ``S + 37``,
- every beat while the datapath is in reset (``s_axis_tready`` low).

Two details were settled against the RTL, because the specification did
not give them to the cycle. The wrapper takes a port header one cycle
later, with the ``CTRL`` bits of that cycle, as the lane input register
does. This is now a rule of the interface specification (Event slots),
because ``event_once_relock`` names the events of this timer. A header that comes with ``CTRL.EN`` clear inside a window is
ignored, because the lanes drop every beat while ``CTRL.EN`` is 0. A first
form of the wrapper let such a header join, and a ``bmc`` run failed at
step 50.

The proof is a k-induction in two tasks, ``start`` for
``raw_start_on_timer`` and ``tag`` for ``raw_tag_on_timer``. Both tasks
carry the ``inv_`` invariants of ``link_rx_relock_inv``, a second module in
the wrapper file that is bound next to it:

- The input register headers are the wrapper's delayed port headers, and
  the lock, miss count, window hit and pending unlock of the unit equal the
  wrapper's. While locked the two phases are equal.
- From a release to the end of its pop (37 cycles after it), the unit's
  phase is the window end plus the cycles since the release, modulo the
  period, locked or not.
  The release, pop, pop parity, start pipeline, release count, pop tag and
  raw tag follow the cycles since the release and the wrapper's tag.
- A header flag is set only in the open window of its parity, where it
  equals the wrapper's seen flag, or until the close of the released event
  of that parity.

Without the invariants, ``abc pdr`` needed about 160 frames for both
properties and took 5.2 minutes of CPU in ``make formal/link_rx_relock``
alone at a load of 12 to 17, and in a CI run beside seven other jobs it
reached the 20-minute limit. Split by property (``sby`` run directly) it
took 3.2 minutes of CPU for ``raw_start_on_timer`` and 25.7 minutes for
``raw_tag_on_timer``, which without the start property as a lemma needed
more frames than both together. ``abc pdr`` on both properties with the
invariants took 13 s. With the invariants
``make formal/link_rx_relock`` takes 3 s for both tasks. Before the
invariants were added, three deliberate test bugs in copies of
``mtf_link_rx.v`` were run against the two properties with ``abc bmc3`` to
200 steps, and each fails them:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Deliberate test bug
     - Result
   * - A lock that does not wait for the last released event
     - ``raw_start_on_timer`` fails at step 14
   * - A request inside a window unlocks at once, without its release
     - ``raw_start_on_timer`` fails at step 14
   * - The unlock after 3 empty windows instead of 4
     - ``raw_tag_on_timer`` fails at step 131

Four more deliberate test bugs in copies of ``mtf_link_rx.v`` under
``build/`` were run against the k-induction form. Both of its tasks end
``UNKNOWN`` on each, because an invariant fails in the induction step, and
``make formal`` counts that as a failure. The same copies were run against
the two properties alone with ``abc bmc3`` to 200 steps, which gives a
trace from reset:

.. list-table::
   :header-rows: 1
   :widths: 34 33 33

   * - Deliberate test bug
     - Induction step, invariants failed
     - ``abc bmc3``, properties alone
   * - The release count steps by 2
     - ``inv_release_count``
     - ``raw_tag_on_timer`` fails at step 50
   * - A lock does not wait for the release cycle (``release_reg`` left out
       of the lock wait)
     - ``inv_pop_active``, ``inv_flight_phase``, ``inv_pop_tag``,
       ``inv_pop_par``, ``inv_flag_set``
     - ``raw_start_on_timer`` fails at step 14
   * - The window opens one cycle late (``WIN_OPEN`` plus 1)
     - ``inv_locked``, ``inv_pending``
     - ``raw_start_on_timer`` fails at step 50
   * - The unlock after 3 empty windows instead of 4
     - ``inv_locked``
     - Both properties fail at step 131 (10 minutes)

These copies are not part of ``make formal``.

``link_rx_relock_prop`` takes ``UNIT_PROOF`` as the contracts do. The
contract of ``mtf_link_rx`` instantiates it with its own ``UNIT_PROOF``,
so the two properties are a guarantee of the contract, which
``event_once_relock`` assumes. ``contract_mtf_link_rx_timer`` proves them
on the contract's instance with the tasks, depth and invariants of
``link_rx_relock``. A copy of ``mtf_link_rx.v`` under ``build/`` that
unlocks after 3 empty windows makes both of its tasks end undecided on
``inv_locked`` within 2 s. That copy is not part of ``make formal``
either.

Vote of the 12-lane unit
~~~~~~~~~~~~~~~~~~~~~~~~

The ``link_rx_vote_`` proofs read the unit without ``MTF_SMALL`` and bind
the wrapper ``link_rx_vote_prop`` (``formal/link_rx_vote_prop.sv``) into
it, with headers on lanes 0 to 5. The wrapper keeps the slot timer of
``link_rx_relock`` and computes the vote as ``mtf_link_rx_vote_chk`` does.
For each lane with a header in the window it counts the lanes whose headers
carry the same event and bunch IDs. In a scan from lane 0 upwards only a
larger count replaces the leader, and the group of the lowest lane wins a
tie. The records of two released events can be pending, because a close
comes 37 cycles after its release and releases are at least 36 apart.

The unit elaborates with 2 or 12 lanes only, and lane 0 can lose the vote
only with 12. A vote over all 12 lanes did not finish at the first close
(see `Known failures and limits`_). With 6 lanes, a group of 4 can
outvote lane 0, and groups of 3 and of 2 can tie. Two deliberate test bugs
in copies of the wrapper (not of the RTL) showed, on the single proof
that preceded the split below, that it tells the vote from the rules it
replaced. They have not been run on the split proofs.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Deliberate test bug in the wrapper
     - Result
   * - The first lane with a header gives the reference IDs
     - ``close_ids_vote`` and ``lane_mismatch`` fail at step 47
   * - A tie goes to the group of the highest lane, with headers on lanes
       0 to 3 and only the close checks kept
     - ``close_ids_vote`` fails at step 47

These copies are not part of ``make formal``.

Two deliberate test bugs in copies of ``rtl/mtf_link_rx.v`` were run on the
split by step, each through a copy of one script that reads the copy in
place of the unit.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Deliberate test bug in the unit
     - Result
   * - Lane 3 takes the inverse of its ``send`` bit, so its ``MISMATCH``
       code is inverted
     - ``link_rx_vote_mismatch_low_47``: ``lane_mismatch`` of lane 3 fails
       at step 47. ``link_rx_vote_early`` passes, as no close comes
       before step 47
   * - A tie goes to the group of the highest lane (the two compares of
       the winner swap ``>=`` and ``>``)
     - ``link_rx_vote_close_47``: ``close_ids_vote`` fails at step 47

These copies are not part of ``make formal`` either.

The vote was first one proof, ``link_rx_vote``, with all 26 assertions in
one ``bmc`` task and the cover points in a second. It took 11.6 minutes
alone at a load of 18 and ran past the 20-minute limit in ``.ci/run``. It
was then split by assertion into ``close``, ``missing``, ``mismatch_low``
and ``mismatch_high`` (2, 12, 6 and 6 assertions, which add up to the 26 of
the wrapper) and the cover proof. That left ``mismatch_low`` at 11.2
minutes and ``close`` at 6.8, because the close IDs and both lane codes
come from the vote of the unit and every split carries most of it.

The bounded proofs of ``close`` and ``mismatch_low`` are now also split by
step. The first close can come in step 47 (see `Depths`_), so in steps 0
to 46 their assertions only check that no close comes.
``link_rx_vote_early`` checks the 8 assertions of both in these steps. Each
of steps 47, 48 and 49 then has one proof for the close assertions and one
for ``lane_mismatch`` of lanes 0 to 5, for example
``link_rx_vote_mismatch_low_48``. Such a proof unrolls every step up to its
own and checks only that one (``skip`` in the ``.sby`` file), and it
neither checks nor assumes the earlier steps. Together the seven proofs
check every assertion of ``close`` and ``mismatch_low`` in every step from
0 to 49, as the depth of 50 requires. ``missing`` and ``mismatch_high``
stay whole. Each script deletes the assertions of the other proofs after
``chformal`` and checks the count it keeps. The cover proof keeps all 26
assertions and its 3 cover points.

The engine differs by step. Yices takes steps 0 to 46 in under a minute,
where bitwuzla spent 1.5 minutes on them in ``close`` and 5.2 in
``mismatch_low``. In steps 47 to 49, where the headers of lanes 0 to 5 are
compared with the winning group, bitwuzla is the faster one, because yices
had not finished step 47 of ``mismatch_low`` after 9 minutes. Yices also
decides ``missing`` and ``mismatch_high`` in a minute and a half, where
bitwuzla took 11.3 and 7.9 minutes, and it reaches the three cover points in
half a minute, where bitwuzla took 5.4 minutes.

A one-step proof still takes 2.4 to 3.8 minutes alone, so the six of them
come closest to the 20-minute limit on a loaded machine. None of the
``link_rx_vote_`` proofs is listed in ``KNOWN_FAIL``.

We measured these other forms on the same machine, one or two at a time,
at loads of 15 to 27:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Form
     - Result
   * - Each split in two tasks side by side, yices on steps 0 to 46 and
       bitwuzla on steps 47 to 49 with the earlier steps assumed
       (``skip 47``, ``--assume-skipped 0``)
     - ``close`` 16.0 min (steps 0 to 46 in 1.3 min, then 4.5 min on step
       47 and 5.5 min on step 48). ``mismatch_low`` 5.9 min on step 47,
       stopped after 17 min in step 48. Without the history of the earlier
       checks bitwuzla is slower on the closes
   * - All 26 assertions in that form
     - steps 0 to 46 in 64 s with yices, step 47 alone took 7.2 min with
       bitwuzla, stopped in step 48
   * - ``mismatch_low`` with yices on every step
     - steps 0 to 46 in 42 s, step 47 not done after 9 min, stopped
   * - ``mismatch_low`` with bitwuzla on steps 47 to 49, earlier steps
       neither checked nor assumed
     - 4.2 min on step 47 and 5.3 min on step 48, stopped
   * - ``mismatch_low`` and ``missing`` taking ``close_on_timer`` and
       ``close_ids_vote`` as assumptions
     - ``missing`` 10.1 min (6.5 min of it before step 47), and 4.7 min
       with its steps 47 to 49 alone as above.
       ``mismatch_low`` spent 5.7 min on step 47 and was stopped after 16.9
       min in step 49, so the assumptions were dropped
   * - ``mismatch_low`` with ``btor btormc``
     - bound 23 after about 4 min, stopped
   * - ``close`` and ``mismatch_low`` with smtbmc boolector
     - steps 0 to 46 in 55 s and 4.1 min. Step 47 not done after 6.4 and
       3 min, stopped

Later forms were measured one or two at a time at loads of 12 to 16. They
were run on copies of the scripts and of the wrapper, not through ``make``.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Form
     - Result
   * - ``mismatch_low`` with the frame checks of every lane cut (CRC, stub
       count, frame state, trailer deadline and the ``OVERLONG``,
       ``TRUNCATED``, ``PROTOCOL`` and ``CRC`` flags, none of which
       ``MISSING`` or ``MISMATCH`` reads)
     - yices: step 47 not done after 7 min, stopped. Bitwuzla: stopped in
       step 49 after 14 min, slower than without the cut
   * - ``lane_mismatch`` of lane 0 alone, with that cut, bitwuzla
     - 8.7 min, so a split by lane saves little
   * - ``mismatch_low`` with ``abc bmc3``
     - steps 0 to 46 in 3 s, step 47 not done after 4 min, stopped
   * - Step 49 of ``mismatch_low`` alone with boolector, and with
       bitwuzla and ``--stbv``
     - boolector not done after 4.5 min, stopped. 3.7 min with
       ``--stbv`` against 4.3 min without
   * - ``link_rx_vote_mismatch_low_47`` to ``_49`` with ``--nounroll``,
       and ``_47`` with ``--stbv``
     - 2.7, 3.5 and 3.6 min against 3.3, 3.4 and 3.8 through ``make``, so
       no steady gain. 3.4 min with ``--stbv``
   * - Step 49 of ``mismatch_low`` with ``lane_mismatch`` split into its
       two implications
     - 3.6 and 3.9 min
   * - Step 49 of ``mismatch_low`` with the wrapper's vote kept to lanes 0
       to 5
     - 4.1 min
   * - Step 49 of ``mismatch_low`` with the wrapper's differing lanes taken
       from the group of the leading lane instead of a compare with the
       reference IDs
     - not done after 5 min, stopped
   * - Step 49 of ``mismatch_low`` with the unit's joined lanes, header
       IDs and pairwise matches at the window end assumed equal to the
       wrapper's (as lemmas, not proven)
     - not done after 4 min, stopped, so the time is not in the capture of
       the headers
   * - Step 49 of ``close_on_timer`` alone
     - 13 s, so the time is not in the slot timers
   * - Step 49 of ``mismatch_low`` with event and bunch IDs of 2 and 1 bits
       (in a copy of ``rtl/mtf_defs.vh``, for this measurement only)
     - 1.6 min, so the width of the IDs accounts for part of the time

Depths
~~~~~~

A bounded depth must hold a whole event, from its first input to its last
output, including the reuse of the resource that the proof is about.

- ``out_frames``: records come on a slot grid from cycle 1, so the second
  record is in cycle 37 at the earliest. A header leaves ``HEADER_DELAY =
  D_OUT_F - T_RECORD = 228`` cycles after its record and the trailer at
  most ``N_TRACK + 1`` cycles later, so the ``ready`` depth of 272 holds the
  whole frames of the first two events. It was 310 (three events) before,
  and the steps past 300, where the third header can leave, took about a
  minute each. The ``stall`` depth of 240 holds the first event's frame
  when ``tready`` stays high. With stalls it checks the framing of every
  beat up to that cycle.
- ``link_rx_vote_``: with reset in cycle 0 the first header can come in
  cycle 1 and the wrapper sees it in cycle 2, which locks the timer. The
  window ends in cycle 10 and its close is due in cycle 47. Depth 50 holds
  the closes of every first window whose lock header comes in cycles 1 to
  3, with any headers inside that window, second and late headers
  included. It does not reach a second window, which would need depth 84.
- ``event_once`` has no bounded task. Its vacuity run (see `Vacuity`_) is a
  ``bmc`` of 300 steps: the first lane header can come in cycle 9
  (``CTRL.EN`` is set in cycle 7 at the earliest), and its frame header
  leaves ``SLOT_START + D_OUT = 283`` cycles later, in cycle 292.

An induction depth has no such bound. It only needs to reach back to the
state that the invariants do not give:

- ``kf_retire``: the invariants give every register that the properties
  depend on, so depth 3 is enough in all three tasks.
- ``ht_readout_once``: the first read of an event's cell masks is at
  ``S_F + 38`` and its candidate set leaves at ``S_F + T_CAND_READY``, 34
  cycles later. Depth 36 holds that whole readout, so the induction step
  sees every set built from reads inside its own window.

Inputs and cuts
~~~~~~~~~~~~~~~

Each wrapper assumes only what the specification gives the inputs:

- Lanes of ``event_once``: a header only inside the header window of a slot
  (``SKEW_MAX`` cycles either side of the slot centre, the first header
  locking the grid), at most one per lane and window, and one from lane 0 in
  every window, so that every slot releases an event and lane 0 holds the
  reference IDs. Stub, trailer and other beats are free in every cycle, so
  CRC, count, protocol and truncation errors are all in the proof. The
  lanes are idle only while the datapath is in reset and, after power-up
  and after a reset of both inputs, until cycle 8, when ``CTRL.EN`` is set.
- APB of ``event_once``: any legal APB4 sequence, idle for the first four
  cycles after power-up. A transfer under way at a later reset is held
  through it. ``CTRL.EN`` is set by cycle 8, when the lanes may start, and
  ``CTRL`` is not written after that, so the slot timer unlocks only in a
  reset. After a reset of both inputs ``CTRL.EN`` must be set again by
  cycle 8. Every other register and table, and the geometry and scattering
  tables from their arbitrary start values, are free.
- Unit proofs: event starts (``S_F``, rz_filter markers) at least
  ``EVENT_PERIOD`` cycles apart with tags counted up by one, formatted stubs
  in the stub window ``S_F`` to ``S_F + T_STUB_CLOSE``, the close of the
  latest event at ``S_F + T_CLOSE - 1`` with its tag and the good-lane mask
  at ``S_F + T_CLOSE``.
- ``kf_retire``: the jobs of an event follow its marker, one candidate per
  cycle in rank order for at most ``N_CAND`` cycles, with fit ID
  ``{rank, combination}`` and combination 1 only next to combination 0. The
  event flags on the marker have ``FIT_DROP`` clear.
- ``ht_readout_once``: ``HT_THRESH`` is constant and in its legal range.

The proofs of single events pick the event, and the stub, job or start
within it, by free inputs that the solver chooses, so a pass holds for every
event. These abstractions are used:

- ``mtf_kf_update`` is read as a black box and cut in ``kf_retire``, so
  its outputs are free in every cycle. The engine retires
  from its own ring schedule, so no control passes through it.
- ``event_once`` reads the ten units of the event path as black boxes and
  cuts their outputs, so every output is free in every cycle and limited
  only by the unit's contract. The datapath of every unit is outside the
  top proof. Its markers are covered by the unit proofs, and the fields
  that no contract states (stub words, lists, job words, fitted tracks, the
  header fields other than tag, IDs, track count and ``DROPPED``) are not
  checked.

  - ``mtf_ram_1p`` (geometry RAM), ``mtf_rz_seed`` and ``mtf_kf_recip`` are
    black boxes, like ``mtf_kf_update``.
  - Stub words after link_rx and after stub_fmt, the replayed stubs of the
    stub buffer RAMs, and the lane status and stub counts of the record.
  - The Hough cells handed to the ranking store (kept flags, upper-bin flags
    and layer counts), so every vote pattern, good-lane mask, threshold and
    suppression is covered. The ranking store still counts the candidates
    and flags the overflow.
  - In stub_collect the candidate records, the stub matches, the list
    entries and the streamed lists, and in rz_filter the seed chosen for
    each combination and the job data. The list counts, the candidate
    stream and the job valid bits stay.
  - The pending job data in mtf_kf and the fitted tracks, and in track_sel
    the keys and comparisons of every fit (chi-square cut, ownership,
    duplicates, order). The event membership count, the deadline timer, the
    track-set claims and releases and the popcount of kept fits stay.
  - The track beat that mtf_out reads from track_sel.

  The scheduling is untouched: the slot timer, the lane framing and the ID
  vote of link_rx, the bank states of the stub buffer, the readout
  sequencer, the collect and rz_filter pipelines, the start calendar, the
  pending FIFO pointers and the ring schedule of the engines, the event
  queues of mtf_kf and track_sel, and the record FIFO, due queue and frame
  state of mtf_out. A cut can only make the counts of candidates, jobs,
  fits and tracks free within the ranges that this logic allows.

- ``ht_readout_once`` cuts the two buses of cell masks that
  ``mtf_ht_array`` returns to ``mtf_ht_readout`` (``rd_lower``,
  ``rd_upper``), so every read gives a free mask for every lane and bin.
  Every vote pattern of the array is one of these, so the proof holds for
  any array contents, and the votes and both pages leave the cone. The
  voting and the page handling of the array are outside this proof. The
  ``ht`` unit bench checks them against the model.
- ``stub_buf_banks`` compares four bits of the replayed stub (bits 0 and 1,
  the window-valid bit and the overlap bit) with the stored one, which keeps
  the other RAM bits out of the proof. The RAM stores every bit alike.
- ``event_once`` resets both inputs at power-up and allows a reset of
  ``rst_n`` alone or of both inputs in any later cycle (see
  `Composition of event_once`_). The unit contract proofs leave the reset
  free after the first cycle, so every unit guarantee also holds after a
  reset in mid-event.
- ``kf_retire`` is an induction, where a free reset costs nothing, so like
  the other unit proofs it resets in the first cycle and leaves the reset
  free after it.
- ``kf_retire`` splits "issued once, retired once" in two. The ``starts``
  task follows a job from its arrival to its start, the ``retire`` task
  follows a start to its result, and ``retire_latency`` in the ``schedule``
  task ties every result to exactly one start. Together they give that every
  job is started once and retires once, in order, or is dropped with
  ``FIT_DROP`` on its marker. The three tasks run side by side.
- In the ``starts`` task the tracked jobs are matched to a start only while
  their event's marker is at most ``KEV_DELAY`` cycles old. Tags repeat
  after 16 events, so a later start with the same tag and fit ID can belong
  to another event. A late start of the tracked job itself is excluded by
  ``start_by_deadline`` and the FIFO invariants, which hold for every start
  and every waiting job.

Induction invariants
~~~~~~~~~~~~~~~~~~~~

A property that holds because of an input far in the past (a fit started
90 cycles ago, an event start 70 cycles ago) is not inductive at a small
depth. Each unit wrapper therefore states internal registers as functions
of its own history registers, in assertions labelled ``inv_``. They are
proved together with the properties, so they assume nothing.

- ``kf_retire``: the spread calendar of one engine pair (``t mod 96`` from
  the phase and index counters, and the slot count), starts only in open
  calendar cycles, the busy flag and round of every ring slot and the entry
  and format valid bits of each engine from the start history, at most one
  open event, at the head of the event queue with its delay and tag, the
  marker history and the latest marker, the pending FIFO (pointers, count,
  the open event's tag, fit IDs rising, ranks below the marker age) and the
  start register (older than every waiting job), the tracked jobs (waiting
  or starting until done, and every later start younger) and the tracked
  start (its word in the meta RAM until the retire read).
- ``ht_readout_once``: the array's event marker, the launch counter and the
  readout sequencer from the start history, and the spacing and tags of the
  starts.
- ``link_rx_relock``: the slot timer, header flags, pops and start
  pipeline of ``mtf_link_rx`` from the wrapper's slot timer and the cycles
  since its last release (see `Slot timer with unlock`_).
- ``stub_buf_banks``: bank states, ages, tags and good lanes, the commit
  flags, the fill and replay pointers, the record pipeline, the tracked
  event and its stub in the lane RAM.
- ``contract_mtf_out`` (``formal/contract_mtf_out_inv.sv``): the record
  history of the contract (seen flags, spacing, consecutive tags), every
  record younger than the due cycle as a due queue entry with its stamp and
  tag, the stored ones as the waiting records of the record FIFO with their
  tags, the due records as a tag chain in which each follows the one before
  by one plus its ``DROPPED``, the oldest following the last header on the
  port and the pending drops following the newest, and the frame state
  against the frame tracker of the contract (idle with no beat or the
  trailer, or the head record's header waiting or its frame open with the
  tracks counted, and after a reset that cut a frame the resume cycle and
  the abort trailer waiting). For the count of events owed, ghost marks count the
  events out of the due queue. A due record's mark steps by its
  ``DROPPED`` plus one, a header on the port pays up to its record's mark,
  and the newest mark is at most 256 events per record ahead of each older
  one, which keeps the count below its cap. With ``tready`` high since the
  last reset, every event is stored and at most one is due. Its age gives
  the frame step, its track set token is live from its selection result
  on, and the prefetch count, read in flight and fetch index are given for
  each step. The abort trailer then waits only in the second cycle after
  the reset.
- ``event_once``: the contracts' history registers against each other
  along the chain (start, since and tag registers of neighbouring
  contracts, the shifted start histories, the candidate and replay ages of
  ``mtf_stub_collect``), and every contract's ages, tags and seen flags as
  functions of the slot grid (phase, slot and cycles since the lock). The
  counts carried from ``mtf_stub_collect`` to ``mtf_rz_filter`` and
  ``mtf_kf``, the job counts of ``mtf_kf`` and the fit counts of
  ``mtf_track_sel`` are bounded. The tracked event is tied to its slot
  centre, the lane 0 ID register of the ``mtf_link_rx`` contract, the held
  close IDs of ``mtf_stub_buf`` and the record entry of ``mtf_out``, and
  the frame at the port to the frame tracker of the ``mtf_out`` contract.
  The synchronized datapath reset is tied to the cycles since the last
  reset.

Vacuity
~~~~~~~

A proof under contradictory assumptions would pass without checking
anything, so each set of assumptions was checked once by hand with planted
assertions that must fail. Each one ran alone, with every property of the
proof switched off, in a copy of the wrapper that is not part of
``make formal``:

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - Proof
     - Planted assertion, which must fail
     - Result
   * - ``kf_retire``
     - A tracked job is never started
     - Fails at step 9
   * - ``kf_retire``
     - The pending FIFO never holds 6 jobs
     - Fails at step 6
   * - ``kf_retire``
     - The first job (lane 0) and the second (lane 1) never start together
     - Fails at step 8
   * - ``kf_retire``
     - Jobs of two different events are never both started
     - Fails at step 45
   * - ``kf_retire``
     - A tracked start on lane 1 never reaches its retire cycle
     - Fails at step 104
   * - ``kf_retire``
     - The two lanes never retire in the same cycle
     - Fails at step 104
   * - ``contract_mtf_link_rx_ids``
     - No close while the lanes keep the grid
     - Fails at step 47
   * - ``contract_mtf_link_rx_ids``
     - No such close after both lanes joined with different IDs
     - Fails at step 47
   * - ``contract_mtf_link_rx_ids``
     - No such close in slot 2
     - Fails at step 83

The three checks of ``contract_mtf_link_rx_ids`` ran as cover statements
in one smtbmc cover run of a copy of the proof, with every assertion
removed.

The planted checks of ``kf_retire`` were run on the earlier bounded
wrapper. The k-induction wrapper has the same assumptions, and the checks
were not repeated on it. One cover statement was run on a copy of the
k-induction wrapper (``starts`` task, smtbmc bitwuzla, cover mode). It was
reached at step 44 in 28 minutes: the tracked first job of the second event
starts on lane 0 in the same cycle as the second tracked job on lane 1, so
the tracked jobs reach a later event. A deliberate test bug in a copy of
``mtf_kf.v``, which closes every event one cycle late, is caught: the
``starts`` task ends in ``DONE (ERROR)`` on ``inv_evq_entry``, so
``make formal`` fails, and a 40-step ``bmc`` of the ``schedule`` task fails
``inv_evq_entry`` at step 3. The cut of ``ht_readout_once`` only
widens its inputs, and no planted check was run on the cut proof.
The ``FIT_DROP`` case of ``drop_flagged`` was not checked for
reachability. By count it is not expected under these assumptions (at most
8 jobs per event against a start pair every 6 cycles), so the check most
likely holds without its drop branch being exercised. The planted checks of ``stub_buf_banks`` (cover statements on a
fill during a replay, the reuse of a bank by the fourth event at step 110
and a replayed stub with data) and of ``ht_readout_once`` (a full candidate
set of the third event) date from before the small configuration had two
layers and were not run again.

For ``event_once`` a copy of the composed wrapper with probe assertions in
place of the properties was run with ``bmc3 -a``, which reports the first
step at which each probe fails. The lock and the pick of the tracked event
come at step 10, and the contract markers follow at the steps of the slot
schedule: the raw start at 22, the record at 64, the candidate set at 98
and the rz_filter marker at 144, so the contract assumptions leave the
event chain reachable that far. That run was stopped at step 156 after 7
minutes, and a run with the two output probes alone (the tracked header on
time and its trailer) was stopped at step 168 after 20 minutes, so the later
markers and the output port have no formal vacuity check. An earlier run of the same copy with an older ``mtf_out`` contract
reached no tracked header in 300 steps. That contract forbade every header
in the first due cycle (its "due" flag was a register) while requiring one
there, which the contract now counts without that delay. The bound
checkers of the simulation (see `Checks`_) assert every contract
property of every unit, assumptions included, on the RTL in every case.

For the resets, a second copy with two probes was run with ``bmc3 -a`` to
120 steps. Each probe fails when a reset comes after a raw start, of
``rst_n`` alone for one and of both inputs for the other, and a record
reaches ``mtf_out`` after it. They fail at step 83 (``rst_n`` alone) and
87 (both inputs), so the chain stays
reachable through a reset of either kind that cuts an event in flight and
through the relock of the slot timer after it. This copy is not part of
``make formal``.

No cover or planted assertion was run on the induction tasks of
``contract_mtf_out``, whose base case checks only the reset state. The
earlier bounded run of the ``order`` task went 229 steps from reset under the
same assumptions without a conflict, and the contract's assumptions hold as
assertions in the simulation cases, where every event leaves a frame. The
free reset only adds traces. The harness fixes the reset in the first cycle
alone and lets ``frame_rst_n`` fall only with ``rst_n``, and the input
assumptions restart with the reset.

Known failures and limits
~~~~~~~~~~~~~~~~~~~~~~~~~

- The close IDs of ``mtf_link_rx`` are proven by induction only in the
  small configuration, where lane 0 wins every vote (two lanes, the lower
  lane on a tie). The vote of the 12-lane unit is bounded by the
  ``link_rx_vote_`` proofs, which cover the first window only, with headers from
  lanes 0 to 5 and a steady ``CTRL``. The unit takes no lane-count
  parameter (``N_LANE`` comes from ``rtl/mtf_defs.vh``, 2 with
  ``MTF_SMALL`` and 12 otherwise), so a smaller vote is obtained by keeping
  the upper lanes free of headers. With headers on all 12 lanes the first
  close (step 47) stayed undecided for 11 minutes with bitwuzla and 10 with
  yices, and for 9 minutes with bitwuzla when every header carried one of
  two ID pairs. In simulation ``mtf_link_rx_vote_chk`` is bound in every
  case and checks the vote of every window at 12 lanes, unlock and relock
  included.
- ``event_once`` keeps the slot timer locked between resets.
  ``event_once_relock`` leaves ``CTRL`` and the lanes free and proves 14
  properties under unlock and relock, but not the four of the tracked
  event, which compare the header IDs with the lane 0 header. The close IDs
  of ``mtf_link_rx`` are proven only on the grid (with lane 0 missing, lane
  1 wins the vote in the small configuration), and the ``inv_tracked_``
  invariants would have to follow the release history as well. The one
  cover run on ``event_once_relock`` reaches a relock at step 61 (see
  `Composition with a free slot timer`_). A header after a relock needs
  some 330 cycles from reset and was not covered.
- No cover or planted check reaches the abort trailer in a formal run. It
  needs a header on the port before the reset, some 230 cycles after the
  first record. The ``reset_mid_frame`` and ``reset_dp`` cases reach it in
  simulation with the ``mtf_out`` contract bound, its assumptions checked
  as assertions.
- A net split into bits no longer matches the witness map of SymbiYosys, so
  a failing assertion in the scripts that use ``splitnets`` (``kf_retire``,
  ``ht_readout_once``, ``ht_readout_once_wide``, ``contract_mtf_ht`` and
  ``contract_mtf_ht_wide``) ends as ``DONE (ERROR)`` with a witness signal
  mismatch instead of a trace. It still fails the
  proof. For a trace, the run is repeated with ``splitnets -driver`` removed
  from the script.
- The earlier failure of ``kf_retire`` at step 100 is fixed: the engine now
  retires from its own ring schedule (``ent_valid``, ``ent_last``) instead of
  the outputs of the cut update.

Concurrent twins
~~~~~~~~~~~~~~~~

Every property is also written as concurrent SVA in
``dv/checkers/mtf_formal_props.sv``, bound into ``mtf_stub_buf``, ``mtf_ht``,
``mtf_kf``, ``mtf_kf_engine`` and ``mtf_top`` and listed in
``dv/checkers/checkers.f``. The twins check every event instead of a picked
one: a shadow store for the stub buffer, a job scoreboard for the Kalman unit
and a queue of released events for the output. The job checks hold for the
input schedule above and switch off, with a note in the log, when a bench
breaks it (the overload segment of the ``kf`` unit bench). The event twin
takes each event's reference IDs from the lane close, skips the events that
a header counts as dropped, and holds the on-time and gap-free checks while
``tready`` has been high since reset. The slot-reuse twin and the other Kalman twins passed in
the ``kf`` unit bench at full size, before the engine change, and in the
``kf_small`` unit bench after it, with the spread calendar, both built by hand with the file added, since their
file lists name their own checkers only. In the small run the job checks
switched off part way through, when the bench left the formal input
schedule. All twins, the changed event twin included (release queue, track cap,
``tlast``, frames without gaps, trailer count), passed in
``make top_small/small_full_load`` (200 events at the small size, job checks
on throughout), whose bench compiles ``dv/checkers/checkers.f``. They also
run in every full-size top-level case of ``make test``.

The event-marker contracts run in simulation as they are:
``dv/checkers/mtf_event_back_chk.sv`` binds each contract into its unit with
``UNIT_PROOF = 1``, and Verilator checks the assumed input properties as
assertions too. With the final contracts, the top-level cases
``single_muon``, ``full_rate``, ``fit_full_load``, ``fit_full_load_stall``,
``long_stall``, ``track_cap_over``, ``reset_mid_frame``, ``reset_dp`` and
``next_event_fits`` passed (``make top/<case>``), and so did
``make top_small/small_full_load``. Two earlier forms of the
``mtf_out`` contract failed there and were corrected: a header counted as
early on the first header after reset, and a frame left open by a reset
counted as a gap in the cycle before its abort trailer.
After the count of events owed in the ``mtf_out`` contract was widened to 13
bits, ``single_muon``, ``reset_mid_frame``, ``long_stall`` and
``record_fifo_stall`` passed again.

The properties of ``link_rx_relock`` run in ``mtf_link_rx_event_chk`` of
``dv/checkers/mtf_event_front_chk.sv`` as ``raw_start_on_timer`` and
``raw_tag_on_timer``, with the same slot timer written for simulation.
They passed in ``make top/slot_unlock`` (unlock after four empty windows
and relock, late headers) and ``make top/relock_traffic`` (``CTRL.RELOCK``
between windows and inside one).

Mutants
-------

The tests are graded with deliberate test bugs. ``dv/mutants/table.rst``
lists the 30 one-line faults of the first draw, the rows of four later
draws and one row chosen by hand, each with the test that should catch it. Every draw but the fifth
takes half of its rows in control logic and half in the datapath, and the
fifth takes control lines only. The faults are planted only in
copies of ``rtl/`` under ``build/mutants/``, never in the product RTL.
``make mutants`` (``dv/mutants/run.py``) takes four steps:

1. Each row is planted alone in ``build/mutants/<id>/``, and Verilator's
   front end (``--lint-only`` with the bench options) reads the module of its
   file as top. A row that it refuses does not build.
2. The rows that build are planted together in ``build/mutants/shared/``.
   Each mutated line becomes a choice between its new and its old text, made
   by a select that the bench sets with ``+mutant=<number>``. The choice is
   placed in the condition of an ``if``, on the right-hand side of a
   continuous assignment, or around a whole procedural statement. Rows on
   the lines of one continuous assignment (M38 and M40) become one chain of
   selects on its right-hand side. Without the plusarg the copy behaves as
   the product RTL.
3. Each bench that the table names (``top``, ``kf``, ``ht``, ``z0_hist``
   and the wide benches) is built once from that copy, through ccache, and
   every test named in the table must pass on it without a select.
4. Each row runs its test with its select, ``MUTANT_JOBS`` at a time.

A row is killed when its test fails, an assertion fires or the bench's cycle
watchdog ends the run. A build error or a wall-clock time-out is never a
kill. A survivor gets a stronger test, or an equivalence proof with eqy
(``dv/mutants/<id>.eqy``), which ``make mutants`` runs as
``mutants/eqy/<id>`` on a copy with the row planted in
``build/mutants/eqy/<id>/``, beside the run under ``make -j``. The table
records the result of every row, and the target fails when a row is not
killed, proven equivalent or waived in the table, unless the row is a
listed known failure (``KNOWN_FAIL`` in the Makefile, printed as
``KNOWN-FAIL``).

The eqy proofs use the ``sby`` strategy, which runs k-induction of depth 5
with smtbmc and yices on every partition, except ``pend_job_reg`` of M39,
which bitwuzla proves at depth 2 because yices had not closed it in 15
minutes. We do not use the ``sat``
strategy of the installed eqy, because it proved a one-flop module with
``q <= d`` equivalent to the same module with ``q <= ~d``. Its base case
has no model once a partition holds a flop, so a fault in a register passes.
The ``sby`` strategy reports that pair as not equivalent.

Each proof was also run on a copy whose gate holds the mutant and one more,
non-equivalent line in the same file, and it must fail there. The runs used
``MUTANT_JOBS=2`` under a load average of 18 to 25:

.. list-table::
   :header-rows: 1
   :widths: 10 10 22 34 24

   * - Proof
     - Partitions
     - ``make mutants/eqy/<id>``
     - Added line in the gate
     - Result with it
   * - M01
     - 2
     - PASS, 3 s
     - ``crc_out = ~crc_in;`` at the start of the loop
     - not equivalent (``crc_out``), 5 s
   * - M24 (small)
     - 51
     - PASS, 622 s (``stream_reg`` 563 s)
     - next state of ``append_start_reg`` inverted
     - not equivalent (``append_start_reg``), 449 s
   * - M30
     - 158
     - PASS, 305 s (171 s in eqy)
     - next state of ``sat_any_reg`` inverted
     - not equivalent (``sat_any_reg``), 185 s

In every check the one failing partition is the changed one, with a
counterexample. With the ``sat`` strategy, run by hand on the two failing
register partitions, both were proven equivalent. ``mtf_crc16_64`` (M01)
holds no flop. In ``M30.eqy`` the rows of the order matrix (``step_row``,
2,304 one-bit partitions that copy ``tri_reg`` bits) are left unmatched, so
they are proven inside the partitions of the row selects. With them matched
the run was stopped by the 1,200 s limit of the target after 1,063 of the
2,462 partitions. The M30 time of the target includes about 2 minutes to
remove the work folder of that earlier run.

Before the shared copy each row had its own bench build. Verilator then ran on
the whole bench for every row (26 s for the top level), and a mutant that
changed its module's class header made every C++ file of the bench compile
again, which took 51 minutes for M14 on the loaded machine. That run took 83
minutes in all. With the shared copy the C++ of a bench is compiled once, and
the row phase is test time alone. The check of step 1 reads a row's module
and the modules below it with the chip's parameters, so a refusal that only
the whole bench would show is not seen there (``mtf_link_lane`` is read with
its default ``LANE`` of 0). The shared build would then stop, which fails the
target. The planted code of the shared copy also differs from the single
mutant in form, not in behaviour, so Verilator may optimize it differently.
In the full run every row gave the result that the per-row builds had
recorded.

Of the 30 rows, M22 has left the table because its line is gone, and M25
because Verilator refuses the mutant (the comparison is constant for the
first candidate, a fatal ``UNSIGNED`` warning). Of the other 28, 22 are
killed (M14 by ``relock_traffic``), and M01, M03, M30, M24, M11 and M28
are proven equivalent (M24 in the small configuration only, M03 at full
size in a chain of stage proofs, M11 while ``S >= V - 3`` holds in every
update, below). M28 was waived in that run and has been proven since.

Rows M35 to M38 are drawn on the lines that only the wide build has.
``draw.py`` with a macro as its fifth argument takes the lines that a wide
file list keeps and the same list without ``MTF_WIDE`` drops (third draw,
M35 and M36), and with ``--elaborated`` also the lines that slang elaborates
only for the wide lists, which holds the generate branches chosen by the
wide parameters (fourth draw, M37 and M38). The pools held 14 and 20 lines,
a share of under half a row each, so each draw took the minimum of one row
per class. The command and rule of each draw are in the table. A row on a
``localparam`` cannot sit behind a select, so it gets its own bench, built
from its own copy. The rows gave (``make mutants-run MUTANTS="M35 M36 M37
M38"``):

- M35 (``KF_VR_W`` one bit wider) does not build (``SELRANGE`` in
  ``mtf_kf_prep``) and has left the table.
- M36 (the ``KF_KR`` bound check of ``mtf_regs`` with ``>=``) is killed by
  ``unit/regs_wide``.
- M37 (the lower edge of the second column pair of ``mtf_ht_array`` with
  ``+ inc``) is killed by ``unit/ht_wide``.
- M38 (the top bit of the wide scattering sum of ``mtf_kf_prep`` set) is
  killed by ``unit/kf_wide``.

M38 counts as control only because the class rule matches ``full`` in
``full_phi``. Its line is datapath, and the one wide-only line that is
control by its logic is the ``KF_KR`` clamp of ``mtf_kf``. Most other
wide-only lines hold declarations, selects and reductions, which the
operator list does not change.

The fifth draw gives the wide build its control rows. ``draw.py --class
control`` limits a draw to one class, and with ``--elaborated`` on the wide
lists it draws from the three control lines that no earlier row holds,
at most one per file (the command is in the table). It took the clamp
(M39) and the r-phi sum of ``mtf_kf_prep`` (M40), which is control only by
the class rule, like M38. Its rows gave (``make mutants-run
MUTANTS="M38 M39 M40" MUTANT_JOBS=2``):

- M39 (the lower bound of the clamp compared with ``KR_MIN + 1``)
  survives ``unit/kf_wide``. With ``KF_KR`` equal to ``KR_MIN`` the mutant
  takes the ``KR_MIN`` arm where the product passes ``KF_KR`` through, and
  both give the same value, so the row is equivalent.
  ``dv/mutants/M39.eqy`` (``mutants/eqy/M39``) proves it for ``mtf_kf``
  in the wide build at full size, with the reciprocal, the preparation and
  the engine as black boxes. Its 131 partitions are proven by k-induction
  with the ``sby`` strategy, 130 of them with yices at depth 5. The
  ``pend_job_reg`` partition (indexed writes into a flat register) is
  proven with bitwuzla at depth 2, because yices at depth 5, run by hand
  on it, had taken 13 minutes for step 1 of the base case and had not
  closed the induction when it was stopped at 15 minutes (load average
  near 30). The target passed in 498 s with ``MUTANT_JOBS=2`` under a load
  average of 9 to 15, of which ``pend_job_reg`` took 428 s and the other
  partitions together about 90 s. We checked the script on two copies of the gate that hold the
  mutant and one more line, with eqy run by hand:

  - ``KR_MIN + 2`` in place of ``KR_MIN + 1``, which is not equivalent,
    fails the ``kf_k_next`` partition at step 0 of the base case, and the
    other 130 partitions are proven (521 s with 2 jobs).
  - The next state of ``kf_k_reg`` inverted fails the ``kf_k_reg``
    partition at step 1 of the base case, and the other 130 partitions are
    proven (891 s with 1 job under a load average near 32, of which
    ``pend_job_reg`` took 720 s).

  The first change lies in combinational logic only. The second is a fault
  in a register, the kind that the ``sat`` strategy passed in the check
  above, and the ``sat`` strategy was not run on either copy.
- M40 (the r-phi sum of ``mtf_kf_prep`` with ``-``) is killed by
  ``unit/kf_wide``.
- M38 was run again, since it now shares a chain of selects with M40, and
  is still killed by ``unit/kf_wide``.

The clamp is the only wide-only line that is control by its logic, and its
fault is equivalent. No wide test is therefore graded by a killed fault in
the control logic of the wide build.

M03 (``mtf_ht_array``, the page select of every stage resets to page 1
instead of page 0) survives ``unit/ht``. A stage writes its event marker and
votes into the page that its select names, and in every cycle outside reset
the select takes the page that the stage before it held. After a reset the
selects of the product and the mutant therefore differ in a stage only until
the first event reaches it, and while they differ the stage holds no event
marker and no active lane, so neither of its pages changes. eqy could not
show this, because the register's next state does differ.

``dv/mutants/M03.sby`` (``mutants/sby/M03``) proves the mutant equivalent at
the outputs of ``mtf_ht_array`` with a miter
(``dv/mutants/mutant_m03_miter.sv``). It holds the product module and the
mutant, planted by ``run.py`` in ``build/mutants/eqy/M03/`` and renamed
``mtf_ht_array_gate``, on the same inputs. Both copies start from one
arbitrary state, because the cells have no reset, so two copies of the
product started in different states would already differ at ``rd_lower``.
The first cycle is a reset and ``rst_n`` is free after it. The miter asserts
that the five outputs are equal in every cycle, and beside them the
invariants that make the proof inductive, in every cycle after the first:

- the input register and the read selects of the two copies are equal,
- in every stage the event marker, the active lanes, the window and bin
  registers, the running sums and both pages are equal,
- the page selects of a stage are equal, or the stage holds no event marker
  and no active lane.

The relation is inductive in one step (a trial of depth 1 passed in the
small configuration). The equivalence holds at the boundary of ``mtf_ht_array``
itself, so ``mtf_ht`` was not needed. Three cover points show that the
selects of a stage differ after a reset, that the first event after that
reset then votes into the stage, and that a read returns set cells. The
third can be met by cells of the arbitrary start state. We checked that the
invariants carry the proof. Without the second choice of the last one the
base case fails one cycle after the reset, and with an idle stage defined by
the event marker alone the induction step fails on the cells. Without the
shared start state the outputs differ in the first cycle, and with M02
planted in the gate instead of M03 the proof fails as well.

In the small configuration the ``small`` task proves the whole miter at once
by k-induction of depth 2. At full size (16 column pairs, 49,152 cells in
each copy) no attempt on the whole miter decided the induction step, so the
``full`` tasks prove it in parts. The miter's ``PART`` parameter selects the
part that a task proves:

.. list-table::
   :header-rows: 1
   :widths: 14 30 30 26

   * - ``PART``
     - Asserted
     - Assumed in every cycle after the first
     - Registers cut to free values
   * - 0
     - Input register
     - Nothing
     - None
   * - k + 1 (k = 0 to 15)
     - Invariants of stage k
     - Input register (k = 0) or stage k - 1
     - The assumed part, in both copies
   * - 17
     - The five outputs
     - Every other part
     - Every register of both copies

A task also assumes the shared start state of the parts that it asserts or
assumes, and of no other part. An assumed part is the conjunction of the
assertions of the task that proves it. The stages behind a proven stage, and
the logic in front of a cut stage, drive nothing that the task checks and are
removed, so a stage task holds one stage of each copy and the free registers
of the stage that feeds it.

The split is sound for two reasons:

- A register cut to a free value (``cutpoint``) may take any value in every
  cycle, so every trace of the miter is also a trace of the cut model. An
  assertion proven on the cut model under its assumptions therefore holds
  on the miter under the same assumptions.
- The assumptions form a chain from the input register, which assumes only
  the reset and the shared start state, up to the outputs. No part assumes
  itself or a later part, so the argument is not circular. On every trace
  of the miter the input task gives the assumption of stage 0, stage 0 that
  of stage 1, and so on, until the outputs task has every assumption met.

Each part is inductive in one step, so the ``full`` tasks run k-induction of
depth 1 with smtbmc and bitwuzla. The ``full_cover`` task reaches the three
cover points in the task of the last stage, where stage 14 is free, which
shows that its assumptions do not keep an event out of the stage. As a
check that the parts can fail, the tasks of stages 0 and 15 were run from a
copy of ``M03.sby`` that reads the gate of M02 instead, at depth 4. Both
fail in the base case, at the cells of the stage in the second cycle.

.. list-table::
   :header-rows: 1
   :widths: 16 38 24 10 12

   * - Proof, task
     - Checks
     - Engine, mode, depth
     - Result
     - Run time
   * - ``M03``, ``small``
     - Outputs and invariants in ``MTF_SMALL`` (2 column pairs, 2 lanes,
       8 bins)
     - smtbmc yices, prove, k-induction depth 2
     - PASS
     - 3 s
   * - ``M03``, ``cover``
     - The three cover points in ``MTF_SMALL``
     - smtbmc yices, cover, depth 8
     - PASS
     - 1 s
   * - ``M03``, ``full_input``
     - Input register at full size
     - smtbmc bitwuzla, prove, k-induction depth 1
     - PASS
     - 2 s
   * - ``M03``, ``full_stage0`` to ``full_stage15``
     - Invariants of one stage at full size
     - smtbmc bitwuzla, prove, k-induction depth 1
     - PASS
     - 26 to 47 s each
   * - ``M03``, ``full_outputs``
     - The five outputs at full size
     - smtbmc bitwuzla, prove, k-induction depth 1
     - PASS
     - 170 s
   * - ``M03``, ``full_cover``
     - The three cover points in the task of stage 15
     - smtbmc bitwuzla, cover, depth 5
     - PASS
     - 8 s

The run times are those of the engines, from the start of a task's engine to
the end of the task, in one run of ``make mutants/sby/M03 MUTANT_JOBS=2``
under a load average of about 21. The target took 652 s of wall time, which
includes the Yosys runs that build the model of each of the 21 tasks. Each
task stayed within the 6 GB limit of ``MUTANT_EQY_MEMORY``.

Before the split, the whole miter at full size was tried as follows, each
time under a load average of 20 to 25, and none decided the induction step:

- The whole miter at depth 2. Neither the base case nor the induction step
  had finished with yices after 9 minutes. At depth 1 the induction step
  had not finished with bitwuzla after 5 minutes.
- The registers that the two copies share merged by ``opt -full``, which is
  sound with a shared start state. With yices neither step finished in 9
  minutes. bitwuzla passed the base case in 10 s, and its induction step
  had not finished after 5 minutes, nor after 23 minutes in a second run.
- In addition the votes cut to free values that are zero for an inactive
  lane, which leaves 1,493 cells. bitwuzla passed the base case in 90 s,
  and its induction step had not finished after 8 minutes. yices finished
  neither step in 5 minutes.

The wide array (``MTF_WIDE``) is not proven. It holds two column pairs per
stage, whose registers the miter does not name. A task with ``MTF_WIDE``
added passed in 16 s when the wide array still held one column pair per
stage, and was removed when that changed.

M11 (``shift_clamp`` of ``rtl/mtf_kf_update_func.vh``, sign of the clamp
when a left shift overflows) survives every test. ``unit/kf`` with its
saturation segment, ``top/kf_saturation`` and eight other top-level cases
were tried. The mutated line runs only when ``shift_clamp`` shifts left by
less than ``out_w`` bits and the result leaves its 64 bits. The clamp for a
shift of ``out_w`` or more is another line, which the mutant leaves alone.
The function is called six times in the ``mtf_kf_view_state`` of each view:

.. list-table::
   :header-rows: 1
   :widths: 20 22 22 36

   * - Call
     - Value
     - Left shift
     - Overflow
   * - ``z1``, ``z2`` (``x1``, ``x2`` gains)
     - ``g y``, 36 bits signed
     - at most 26 (``out_w`` 27)
     - never, by widths
   * - ``z3`` (chi-square gain)
     - ``g3 y``, 34 bits unsigned
     - at most 18 (``out_w`` 19)
     - never, by widths
   * - ``q11``, ``q12``, ``q22``
     - ``f(N) y``, 34 bits unsigned
     - ``e(N) - L - 17``, at most 33 (``out_w`` 34)
     - from 30 bits, which needs ``e(N) >= 47 + L``

``e(N)`` is at most 43 from the ``fl(P) Vr 2^s`` term for any ``P`` and
``Vr`` of their formats, so only ``D`` can raise it to 47. With
``D <= 1.5 * 2^62``, 1.5 times the seed, ``e(N) <= 46`` and the shift is at
most 29 bits for any ``S``. ``dv/mutants/M11.sby`` proves this on the
product modules with ``mutants/sby/M11``. Its property module
(``dv/mutants/mutant_m11_clamp_prop.sv``) is bound into ``mtf_kf_update``,
the top of the proof. It reads the stage-11 registers of ``mtf_kf_view_gain``
that are the arguments of the twelve calls and recomputes the overflow in
the cycles that carry a valid update. The engine writes back no state from
the other cycles. The one assumption is the range of ``D`` in both views of
every valid input. The reciprocal is cut, so ``y`` and ``L`` are free. The
gain products, shift amounts and ``f(N) y`` products of stage 11 and the
``fl(P) Vr`` products of stage 2 are cut as well, because their widths
alone carry what the proof needs.

The range of ``D`` rests on three more proofs, one joining step done by
hand and one premise. ``dv/mutants/M11_engine.sby``
(``mutants/sby/M11_engine``) follows ``D`` through the engine. It proves on
``mtf_kf_engine``, with the update cut, that both views of every update
input hold a normalized ``D`` with an exponent of at least ``46 - 26 r``
and a value of at most ``m(r) * 2^46``, where ``r <= 5`` is the round,
``m(0) = 2^16`` and ``m(r + 1) = floor(65 m(r) / 64)``. At ``r = 5`` that
is 70,817, or 1.081 times the seed, inside the range of ``M11.sby``. Its
property module (``dv/mutants/mutant_m11_engine_prop.sv``) assumes for
every update with a stub what one update gives below (``D'`` normalized, at
most ``65/64 D`` and with an exponent at most 26 lower), and the calendar
of ``mtf_kf``: the ring slot steps every cycle, and a fit starts only in a
free slot (``start_slot_free`` of ``formal/kf_retire.sby``, proven in the
small configuration). It recomputes the update input from the seed and the
P RAM read as the engine does, because the port of the cut update cannot be
observed, and it asserts the bound on the P RAM word of every busy slot,
which makes the property inductive. The design is mapped to gates before
the cone of the checks is taken, so that only the ``D`` bits of the P RAM
words remain, and the cover task writes no VCD, because dumping the
bit-level nets of 36 steps took minutes. The seed at the start of a fit, the
write-back after an update with a stub, the seed written after a first
round without one and the word kept after a later round without one are
thus covered. That the update input is this selection, and that there is
no other path from an update's output to a later input, is read from the
engine RTL. With the assumed rise loosened to 66/64, the ``range`` task
fails at step 15, on the P RAM word after the first write-back.

In the update, ``W = D Vr 2^s`` and ``D' = W y 2^-(L+17)``, each rounded
down to a 17-bit mantissa. ``dv/mutants/M11_step.sby``
(``mutants/sby/M11_step``) proves the rounding on ``mtf_kf_update`` with the
reciprocal cut. Its property module (``dv/mutants/mutant_m11_step_prop.sv``)
recomputes ``f(D) Vr`` from the input and ``W y`` from the stage-2 ``W`` and
the ``y`` of stage 10, and checks the three steps separately:

- the stage-2 ``W`` is at most ``D V``, with a normalized mantissa,
- the stage-11 product of ``mtf_kf_view_gain`` equals ``f(W) y``,
- the output ``D'`` is at most ``W y 2^-(L+17)``, normalized, and its
  exponent is at most 26 below that of ``D``.

It assumes a normalized input ``D`` with an exponent from -102 to 46,
``Vr >= 1`` and a normalized ``y`` with ``L < 34`` in stage 10. An input
exponent down to -102 keeps the output exponent inside its 8 bits, and
``M11_engine.sby`` keeps every input at -84 or above. ``Vr >= 1`` holds
because ``mtf_kf_prep`` forms ``max(VAR + MS, 1)``, which we read from the
RTL and did not prove. ``dv/mutants/M11_recip.sby``
(``mutants/sby/M11_recip``) proves on ``mtf_kf_recip`` that ``y`` is
normalized and ``L`` is the exponent of ``S`` for every ``S``, and that
``(S + 3) y <= 65/64 * 2^(L+17)`` for every ``S >= 253``. The seed table is
mapped to logic in that proof, because a ROM left as memory starts with any
contents in the induction step.

The three steps are joined by hand, because multiplying a proven inequality
by ``y`` relates products of different operands, which the solver does not
do. A trial that compared ``D'`` with ``D V y`` directly had not finished
its induction step after 5 minutes. With ``S >= V - 3``, and ``V >= 256``
so that ``S >= 253``, one update gives

``D' <= W y 2^-(L+17) <= D V y 2^-(L+17) <= D (S + 3) y 2^-(L+17) <= 65/64 D``,

which is the assumption of ``M11_engine.sby``.

The premise ``S >= V - 3`` is not proven. It holds when the stored ``P`` is
positive semidefinite, which the architecture notes derive from the
covariance margins and which is itself a nonlinear invariant of 32-bit
products that we have not proven. ``mtf_kf_clamp_chk`` asserts the premise
(``a_s_floor``) and the range of ``D`` (``a_d_range``) in every simulation
that holds ``mtf_kf_update``, beside the overflow property
(``a_shift_fits``), and ``a_cov_psd`` of ``mtf_kf_cov_chk`` asserts the
semidefinite ``P`` after every update. M11 is therefore proven equivalent
only while ``S >= V - 3`` holds in every update with a stub.

.. list-table::
   :header-rows: 1
   :widths: 16 38 24 10 12

   * - Proof, task
     - Checks
     - Engine, mode, depth
     - Result
     - Run time
   * - ``M11``, ``clamp``
     - No call of either view overflows, for every reachable state
     - smtbmc bitwuzla, prove, k-induction depth 13
     - PASS
     - 30 s
   * - ``M11``, ``cover``
     - A 29-bit left shift of ``f(N11) y`` and of ``f(N22) y`` is reached
       in both views
     - smtbmc bitwuzla, cover, depth 13
     - PASS
     - 42 s
   * - ``M11_recip``, ``bound``
     - The bound of ``(S + 3) y``, a normalized ``y`` and the exponent
       ``L``, for every ``S``
     - smtbmc bitwuzla, prove, k-induction depth 6
     - PASS
     - 33 s
   * - ``M11_recip``, ``cover``
     - ``S = 253`` and ``S >= 2^33`` reach the check
     - smtbmc bitwuzla, cover, depth 6
     - PASS
     - 34 s
   * - ``M11_step``, ``step``
     - The rounding of ``W``, ``W y`` and ``D'`` in both views
     - smtbmc bitwuzla, prove, k-induction depth 14
     - PASS
     - 20 s
   * - ``M11_step``, ``cover``
     - An input ``D`` with exponent 46 gives an output exponent above 46
       (the cut reciprocal allows it)
     - smtbmc bitwuzla, cover, depth 16
     - PASS
     - 22 s
   * - ``M11_engine``, ``range``
     - The range of ``D`` at every update input and in the P RAM word of
       every busy slot
     - smtbmc bitwuzla, prove, k-induction depth 18
     - PASS
     - 140 s
   * - ``M11_engine``, ``cover``
     - An input in the third round with a ``D`` above what one update
       allows, after two rises through the P RAM
     - smtbmc bitwuzla, cover, depth 36
     - PASS
     - 199 s

The run times are the elapsed times that SBY reports for each task in one
run of ``make mutants/sby/M11``, ``mutants/sby/M11_recip``,
``mutants/sby/M11_step`` and ``mutants/sby/M11_engine`` with
``MUTANT_JOBS=1``, one proof after the other and the two tasks of a proof
side by side, under a load average of 11 to 13. The four targets took 43,
35, 23 and 200 s of wall time.
Earlier runs of ``mutants/sby/M11`` under a load average of 18 to 23 took
0.9 to 2.3 min for ``clamp`` and 1.4 to 3.0 min for ``cover``. The proof
of the overflow holds up to ``D = 1.75 * 2^62``. In a trial with that bound
the ``clamp`` task passed, and one mantissa step above it failed at
``S = 1``, where the free reciprocal gives ``L = 0``. A trial that allowed
exponent 47 for ``D`` failed as well, before and after the split. A miter of
the product and the mutant was tried and dropped. With the cuts above it
gave a false counterexample, because the cuts did not reach both copies
alike, and without them its bounded run had not finished step 14 after 5
minutes.

M28 (``mtf_track_sel_cmp``, the layer count starts at 7 instead of 0)
survives ``top/multi_muon``. Every count drops by one modulo 8. A count only
decides between two fits that share at least four stubs (``dup0``, ``dup1``
and ``pair_dup``), so both counts are at least four, none wraps, and no
decision changes.

``dv/mutants/M28.sby`` (``mutants/sby/M28``) proves the mutant equivalent at
the outputs of ``mtf_track_sel_cmp`` with a miter
(``dv/mutants/mutant_m28_miter.sv``) built like that of M03. It holds the
product module and the mutant, planted by ``run.py`` in
``build/mutants/eqy/M28/`` and renamed ``mtf_track_sel_cmp_gate``, on the
same inputs. Both copies power up in one arbitrary state. The entry
registers have no reset, so two copies of the product started in different
states would already differ at ``done_sat``. The first cycle is a reset and
``rst_n`` is free after it. The miter asserts that the eight outputs are
equal in every cycle, and beside them these invariants:

- every register but the counts (``k_nl_reg``, ``e_nl_reg``) and the
  removal flags (``e_removed_reg``) is equal in the two copies, in every
  cycle,
- after the reset the count of each slot is the number of layers in its own
  mask in the product, and that number plus 7 modulo 8 in the mutant,
- after the reset the same holds for every entry below the event's count
  (``count_reg``), and the removal flags of these entries are equal.

An entry at or above the count is written before it is read, so its count
and removal flag are left free. The reset cycle itself may set such a flag
from power-up counts that do not match their masks.

The proof covers the full-size configuration (48 entries, six layers). In
``MTF_SMALL`` a fit has two layers, fewer than the four shared stubs of a
duplicate, so no count is ever compared there and a proof in that
configuration would show nothing. The relation is inductive in one step, so
the ``equal`` task runs k-induction of depth 1. Its base case checks the
first cycle, and its induction step starts from any state that meets the
assumptions and assertions, the reset cycle included. Three cover points
show that a new fit is removed by a stored duplicate with more layers, that
the two slots decide between themselves on different counts, and that an
event completes with a fit lost to a duplicate.

The ``offset`` task is the check that the miter can fail. It plants a first
layer sum of 2 instead of 7 in its own copy of the mutant (``sed`` on the
planted file, with a ``grep`` that stops the task if the line is not found),
which wraps the count of six layers to 0. The count invariants of the miter
follow the offset (``M28_OFFSET``), and a cover point on differing outputs
is reached in step 2. We also ran the ``equal`` task by hand on that copy
with depth 3, and its base case failed on the output assertion alone in
step 2.

.. list-table::
   :header-rows: 1
   :widths: 16 38 24 10 12

   * - Proof, task
     - Checks
     - Engine, mode, depth
     - Result
     - Run time
   * - ``M28``, ``equal``
     - Outputs and invariants at full size
     - smtbmc bitwuzla, prove, k-induction depth 1
     - PASS
     - 258 s
   * - ``M28``, ``cover``
     - The three cover points, reached in steps 2 to 3
     - smtbmc bitwuzla, cover, depth 5
     - PASS
     - 129 s
   * - ``M28``, ``offset``
     - Differing outputs with a first layer sum of 2
     - smtbmc bitwuzla, cover, depth 4
     - PASS
     - 176 s

The run times are those that SBY reports in one run of ``make
mutants/sby/M28 MUTANT_JOBS=2``, under a load average of 22 to 24. Each
task spends about 45 s reading the two copies. The induction step of
``equal`` took 162 s and its base case 6 s. The target took 261 s of wall
time.

Three earlier attempts did not decide the equivalence:

- eqy with the count registers and the masks left unmatched (``sby``
  strategy, abc pdr). eqy cuts the design at every matched signal, and the
  masks of the two slots reach the comparison through the output
  ``wr_data``, which stays matched. A partition that reads a count
  therefore gets the mask as a free input, and the relation between them
  is lost. We stopped the run after 189 of 1,745 partitions.
- A miter with the counts related to each other (the mutant's count is the
  product's less one) instead of to their masks. With yices the base case
  did not finish in 5 minutes, abc pdr proved none of its 53 properties in
  11 minutes, and with bitwuzla the induction step was not decided in 16
  minutes. Without the masks the relation is not inductive in one step. In
  a trial of the present miter with it, bitwuzla found a counterexample to
  the step of depth 1 in 24 s, at the counts and removal flags of the
  stored entries.
- The present miter with the register equalities assumed in the first cycle
  and asserted only after it. Written so, they are not plain equalities
  that the solver can substitute, which we take to be the reason. The
  step of depth 2 had not finished with boolector after 15 minutes, and the
  step without the output and removal-flag assertions had not finished after
  2 minutes, where it now passes in about one.

The miter replaces a proof on the mutant alone
(``mutant_m28_counts_prop``), which showed only the premise of the
reasoning, the counts against their masks.

We ran the whole target twice on the shared 8-core machine with three jobs
(``make mutants MUTANT_JOBS=3``, the proofs one after the other behind the
run), under a load average of 18 to 22 from other work. The first run found
the compiler cache cold for the shared benches, the second warm:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - Step
     - Cold cache
     - Warm cache
   * - Front end of the 30 rows
     - 50 s
     - 50 s
   * - Shared build of the ``ht``, ``kf`` and ``top`` benches
     - 917 s
     - 61 s
   * - Stimulus and ``kf`` vectors (beside the build in the second run)
     - 58 s
     - 0 s
   * - 13 named tests without a select
     - 132 s
     - 71 s
   * - 28 rows
     - 270 s
     - 173 s
   * - ``mutants/eqy/M01`` and ``mutants/eqy/M30``
     - 22 s and 397 s
     - 13 s and 238 s
   * - Whole target
     - 1,849 s
     - 884 s

The eqy times in this table are from the ``sat`` strategy, which the proofs
no longer use. The second run also picked up a trial eqy file for M28, which
ran for about three minutes before it was stopped, so the target's own steps took about
10 minutes there. A top-level case of the table takes about 12 s of CPU,
most of it in the 3,513 register and table writes at its start.
``empty_event`` has one write and three events and runs in about 1 s, so it
was tried on every killed top-level row after these runs, and it is now the
test of the four rows that it kills (M13, M15, M18 and M19). The rows of the
unit benches take 0 to 17 s. The cold build of the top-level bench was
about 9 minutes of CPU, most of it in the one file that holds the bench's
initial process. That file is now compiled without optimization
(``dv/tb/tb_top.mk``). With two jobs on the loaded machine and a cold
cache, ``make mutants-run MUTANT_JOBS=2 MUTANTS="M04 M07 M13"`` then built
the ``ht``, ``kf`` and ``top`` benches in 307 s instead of 630 s, and took
339 s in all instead of 655 s.

Continuous integration
----------------------

``.ci/run`` is the CI entry point. It passes with an empty ``HOME`` and
installs what it can (NumPy with pip, ccache with apt). It first checks that
every tool it needs is on ``PATH``: make, timeout, Verilator with
``verilator_coverage``, slang, Yosys with ``read_slang``, Python 3, sby, eqy,
and the solvers that the engines of ``formal/*.sby`` and the strategies of
``dv/mutants/*.eqy`` name (``yosys-abc`` for abc, ``yosys-smtbmc`` with the
named solver for smtbmc). A missing tool is a ``FAIL`` line and stops the
run.

It then runs the six targets ``lint``, ``test``, ``elab``, ``coverage``,
``formal`` and ``mutants``, each into ``build/ci/<target>.log``, with
``CI_JOBS`` jobs (``nproc`` by default). Every target except ``coverage``
starts at once, because each of them leaves cores idle for long stretches,
for example in Verilator's front end, while a proof waits on one solver or
while the rows of ``mutants`` wait on their shared build.

- ``test`` gets all the jobs and starts the two builds of the top bench
  before its other checks.
- ``formal`` runs half of the jobs as proofs at a time, the longest first
  (``FORMAL_LONG`` in the ``Makefile``).
- ``mutants`` gets half of the jobs as ``MUTANT_JOBS``, and ``lint`` and
  ``elab`` get half of them each.
- ``coverage`` follows ``test`` and reads the data it left
  (``COV_RERUN=0``).

Before that, ``make mutants-stimulus`` writes the stimulus of the top-level
cases that the rows of ``dv/mutants/table.rst`` name. ``test`` and
``mutants`` then find it written, so they never write the same file at the
same time.

Every check prints one line that starts with ``PASS``, ``FAIL`` or
``KNOWN-FAIL``, and the run counts these lines in all logs. A known failure
is a check in the Makefile's ``KNOWN_FAIL`` list, listed in ``README.md``
with its reason. It still runs and prints ``PASS`` once fixed. A target that
exits non-zero without a ``FAIL`` line gets one, and so does every proof of
``formal/`` and every row and proof of ``dv/mutants/`` that printed no line,
for example because its run was stopped from outside. The run ends with the
number of known failures and ``N passed, N failed``, and fails when a check
failed or none passed.

The aim is 30 minutes on the 8-core machine and well inside 120 minutes on
two cores. The last run from a clean clone, on ``d078089`` with eight jobs
beside four layouts and a synthesis run at the lowest priority (``nice``
19), took 2,584 s and printed ``247 passed, 1 failed`` with no known
failures. The failure was the equivalence proof of M39, stopped at its
limit with one partition open. The run is over the aim.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Target
     - Time
     - Result
   * - ``test``
     - 2,574 s
     - every check passed
   * - ``coverage``
     - 4 s
     - 2,967 of 2,969 lines, 772 of 780 branches and 57 of 57 cover points
   * - ``formal``
     - 1,862 s
     - all 30 proofs of that commit passed
   * - ``mutants``
     - 1,763 s
     - every row and proof passed except ``mutants/eqy/M39``
   * - ``lint``
     - 178 s
     - every check passed
   * - ``elab``
     - 968 s
     - every check passed

The proofs are held to ``FORMAL_TIMEOUT`` (1,200 s) of wall time, except
``mutants/sby/M03`` and ``mutants/eqy/M39``, which got 40 minutes after
they ran past 1,200 s beside the rest of ``.ci/run`` (the last task of M03,
the outputs, was then in its induction step, and M39 had its
``pend_job_reg`` partition open). An
earlier run of this schedule, with the layouts at the same priority as CI
and other proofs and builds beside it (a load of about 25 on 8 cores),
passed every other check but failed ``out_frames`` and ``contract_mtf_out``
on that limit, with one task of ``out_frames`` at 140 s of CPU in 1,054 s.
``test`` has run at a lower priority than the proofs since then. A machine
that is loaded that heavily can still stop a proof at its limit.

A run pinned to two cores (``taskset -c 6,7``) on an earlier commit of this
tree, before every target started at once, with the same load from other jobs on the other cores, took
4,837 s (test 2,857 s, mutants 1,470 s, formal 2,523 s beside them). Its only
failure was the path of the gate copy in ``dv/mutants/M24.eqy``, fixed
since.
