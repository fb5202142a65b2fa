Design review
=============

The plan was reviewed before design work, from the requirements and the plan
alone. The review worked concrete cases through it and reported only faults
it could show. A second pass over the plan added the last five rows.
Each row gives the failing case, its severity, the fix or the reason for none,
and the test that covers it. ``S`` is the event's slot start, and ``S_F`` is
``S + 8``, the cycle of its first formatted stub.

Tests are named as ``make`` runs them: a top-level case by its name, a unit
bench run as ``unit/<name>``, a model test as ``model/<test>`` and a proof as
``formal/<proof>``. All of them run in ``.ci/run``. A checker named in the
table is bound in every bench that contains its unit.

.. list-table::
   :header-rows: 1
   :widths: 36 8 36 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The ranked candidate store served three events at once: event n's
       replay read it while the readout of n + 1 merged into it, and rz_filter
       needed n's column and bin after the store held n + 1.
     - High
     - stub_collect copies the candidate records at ``S_F + 72``, and each list
       set carries the candidate headers and event flags to rz_filter.
     - ``back_to_back``
   * - Two track sets could not hold three live events. A late fit of n + 2
       retired while out still sent n from the same set, and results
       interleaved across events.
     - High
     - Every fit holds its engine slot for exactly six rounds, so an event's
       fits retire in its own window and in order. track_sel keeps three sets
       owned by collection, selection and sending, with an ownership checker.
       It compares one event at a time, and the first fit of an event must
       come after the last fit of the event before.
     - ``mixed_layers_stall``, ``fit_full_load``, ``fit_full_load_stall``,
       ``record_fifo_stall``, ``next_event_fits``, ``unit/track_sel``,
       ``unit/track_sel_handoff``, ``mtf_track_sel_chk``,
       ``formal/kf_retire`` (one engine pair)
   * - The first header set the reference IDs, so one bad lane 0 emptied the
       other eleven lanes.
     - High
     - The reference is the majority of the headers in the window, ties to the
       group with the lowest lane.
     - ``lane_id_mismatch``, ``lane_errors``, ``lane_id_tie``
   * - A late header opened a false event, sending an event twice and losing
       the next one.
     - High
     - Headers join only inside the slot timer's window. A header outside it is
       late whatever its IDs, and its frame is discarded and counted.
     - ``skew8``, ``skew9``, ``late_lane_50``
   * - A lane that failed its CRC at the trailer had already voted and could
       push a real track off the candidate store.
     - Medium
     - Hough cells hold a 12-bit lane mask, and the readout masks failed lanes
       before it counts layers. A lane with no trailer is committed empty.
     - ``crc_error``, ``lane_errors``
   * - rz_filter delivers 48 fits in 24 cycles while only 32 engine slots come
       free, so fits had nowhere to wait at full load.
     - High
     - A 16-entry pending-fit FIFO ahead of the dispatcher.
     - ``fit_full_load``, ``fit_load_phases``, ``unit/kf``
   * - Lane-owned geometry banks cannot take every split of 1,024 modules (five
       lanes of 65 modules need 17 banks).
     - Medium
     - None. The allocation rule is stated in the interface specification and
       the toy detector keeps it. A general allocation needs 12 more banks.
     - ``geo_banks``
   * - An event-record FIFO of 8 was full with ``tready`` high, so a two-cycle
       stall dropped a whole event.
     - Medium
     - A FIFO of 16, each record popped at its trailer.
     - ``record_fifo_stall``
   * - Hough pages held stale votes after reset.
     - Medium
     - The event-start marker clears each column pair of its page as it
       enters it, and a checker asserts that the pair then holds only the
       votes written with the marker.
     - ``reset_dp``, ``random_init``, ``unit/ht``, ``mtf_ht_chk``
   * - Ties made selections depend on arrival order.
     - Medium
     - Every selection ends in a unique key, listed in the architecture notes.
     - ``overlap_stubs``, ``list_cap_over``, ``readout_cap_at``,
       ``track_cap_over``, ``qpt_tie``, ``lane_id_tie``, ``unit/track_sel``,
       ``model/test_fit``, ``model/test_front``
   * - Greedy dispatch leaves freed engine slots empty between events, and
       under sustained full load the seventh event loses 8 fits.
     - High
     - Fits start on a fixed calendar: two starts in each of the first 8 of
       every 12 cycles, each tied to one engine slot and repeating every 96
       cycles, so every 36-cycle window offers 48 starts.
     - ``fit_full_load``, ``fit_load_phases``, ``unit/kf``
   * - Releasing an event 8 cycles late when a lane is missing shifted every
       later event, so the output latency was no longer fixed.
     - Medium
     - Events are released by a 36-cycle slot timer whose phase is set once by
       the first header and never moved by missing or late lanes.
     - ``missing_lane_phase``
   * - A lane more than one slot late opened a false event, sent an event twice
       and overflowed the deskew FIFOs.
     - High
     - A header outside the slot timer's window is late whatever its IDs.
     - ``late_lane_50``
   * - Passing only eight kept cells per column lost a six-layer cell while the
       store was nearly empty.
     - Medium
     - Every kept cell competes for the 24 places by count, scan position and
       bin.
     - ``unit/ht``
   * - A datapath reset during an output frame joined two events in one
       packet at the receiver.
     - Medium
     - A frame-open flag, cleared only by a trailer or by both resets, makes the
       output send an abort trailer before the next header.
     - ``reset_mid_frame``, ``reset_both``

Every test named in the last column passed in the last run of ``.ci/run``
that the verification notes record. That run was made on the design with
the Kalman update split into its stage modules and without the next-event
handoff of track_sel. ``unit/track_sel`` and ``unit/track_sel_handoff`` were
added after it and pass in their own ``make`` runs. When they were added,
``a_no_stray0`` and ``a_no_stray1`` of ``mtf_track_sel_chk`` were narrowed
so that a fit of the next event fails ``a_no_handoff_write`` alone. After
that change the top-level cases ``next_event_fits``, ``back_to_back``,
``mixed_layers_stall``, ``record_fifo_stall``, ``fit_full_load``,
``fit_full_load_stall``, ``fit_load_phases``, ``reset_dp``,
``reset_mid_frame``, ``reset_both``, ``qpt_tie``, ``overlap_stubs`` and
``track_cap_over`` passed in their own ``make top/<case>`` runs. The other
cases of the table were not run again.

Some rows are reached only through the load or the ties of a stimulus. We
counted these with the model's own functions (``mtf_front.run_front``,
``mtf_fit.event_jobs`` and the selection keys) on the stimulus that each
case script writes:

- ``back_to_back`` sends 40 events in consecutive slots, and the 39 pairs of
  neighbouring events share 2 candidate cells in all.
- ``fit_full_load`` starts exactly 48 fits in every event and sends 24 tracks
  in every frame. Counted from the ``S_F`` of event n, its last track leaves
  at 290 and the first fit of n + 2 is written at 287, so all three track
  sets are owned at once. ``cand_cap`` starts 23 to 29 fits per event and
  ``full_rate`` about one, so neither fills the pending-fit FIFO or the
  calendar.
- ``mixed_layers_stall`` gives 1 to 11 fits per event, so its stalls never
  meet full load. ``record_fifo_stall`` holds ``tready`` low for one slot and
  for eight while the fits of later events retire. ``fit_full_load_stall``
  sends 100 events of the ``fit_full_load`` load with random short ``tready``
  stalls and two longer ones of 12 and 36 cycles, so that three of its
  frames are still open when the next event is due and are truncated.
- ``formal/kf_retire`` proves the six-round hold of the ring slots for the
  single engine pair of the small configuration. The full-size calendar has
  no proof, so its rows rest on ``fit_full_load``, ``fit_load_phases`` and
  ``unit/kf``.
- The late header of ``late_lane_50`` carries the IDs of the event before
  the last one released, so it is late by its time alone.
- The tie keys are reached as follows: the closest stub on the lower list
  index and the duplicate removal by fit ID in ``overlap_stubs``, the order
  within a replay cycle in ``list_cap_over``, cells of equal count in one
  column in ``readout_cap_at``, the seed index and the cut to 24 in
  ``track_cap_over``, and the fit ID of the pT sort in ``qpt_tie``.
- In ``next_event_fits`` the bench itself counted 21 events whose first fit
  reached track_sel in the cycle after the last fit of the full event before
  them. ``unit/track_sel`` does the same for the first two of three events
  of 48, 24 and 27 fits in random order, and checks every selection result
  and every track sent against the rules of the architecture notes, which it
  computes itself. Its stimulus reaches a duplicate removed by layers, by
  chi-square and by fit ID, ties of ``|QPT|`` in the pT sort, fits on both
  sides of the chi-square cut and of the owned range, and events of more
  than and of exactly 24 kept fits. ``unit/track_sel_handoff`` sends
  that first fit in the cycle of the last fit instead, and passes only when
  ``a_no_handoff_write`` fails exactly once, one cycle later, and nothing
  else fails.
- ``lane_id_tie`` ties two groups of six headers twice. In one event the
  group of lane 0 carries the correct IDs, and in the other it carries a
  wrong bunch ID and still wins.

Later work
----------

The vertex histogram and the wide array were reviewed the same way, one pass
for each, from the requirements, the specification and their plan. Their
rows follow.

.. list-table::
   :header-rows: 1
   :widths: 36 8 36 20

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - V1. One track in bin 64 gives windows 63, 64 and 65 the same sum.
       With the lowest window winning, ``VTX_Z0`` lay one bin below the only
       track and its mask bit was clear. Every cluster in one or two bins
       ties.
     - High
     - A tie goes to the larger centre bin, then to the lowest window.
     - ``vtx_lone_bin``, ``vtx_two_bins``, ``vtx_equal_windows``,
       ``unit/z0_hist``, ``model/test_vertex``
   * - V2. With ``tready`` low from the header of event n until after the
       vertex of n + 1 was ready, one vertex register held the result of
       n + 1 when the trailer of n left. After an event dropped whole two
       held records can carry the same tag.
     - High
     - out keeps the vertex in each of its 16 event records, written in
       release order and skipping events dropped whole. The tag is only
       asserted.
     - ``vtx_stalled``, ``vtx_after_drop``, ``vtx_trunc``, the vertex
       assertions of ``mtf_out_chk``
   * - V3. About 25 cycles from the ranked set (``S + 270``) to a complete
       record left no margin for out's path under a trailer at
       ``S + D_OUT + 25``, and moving ``D_OUT`` had only the 6 cycles between
       the worst latency of 314 and the 320 allowed.
     - Medium
     - The trailer leaves at the later of the cycle after the last track and
       ``S + D_VTX`` (``D_VTX = 304``, at most ``D_OUT + 35``). The record
       reaches out at ``S_F + 290``. ``D_OUT`` and every track stay.
     - ``vtx_full_rate`` (200 events, every trailer at its cycle),
       ``full_rate``, ``formal/contract_mtf_out``, ``formal/out_frames``
   * - V4. A saturated track with ``Z0`` clamped to +8191 and a large weight
       falls into the last bin, where the range check does not reject it at
       the coarser bin widths, and makes a false peak.
     - Medium
     - A track with ``SAT`` set is not entered.
     - ``vtx_sat``, ``vtx_range_ends_4``, ``vtx_range_ends_6``
   * - V5. ``VTX_CNT`` had no rule for an event dropped whole or cut by a
       reset, and ``VTX_MIN_SUM = 0`` made an empty event a valid vertex
       at -254 mm.
     - Low
     - ``VTX_CNT`` counts trailers transferred with ``VTX_VALID`` set, with
       rows in the reset and counter rules. ``VTX_MIN_SUM`` is legal from 1
       to 6,120 and other writes are refused.
     - ``vtx_regs``, ``vtx_reset_fill``, ``vtx_reset_wait``,
       ``vtx_reset_apb``, ``unit/regs``
   * - W1. A merge of two ranked stores needs at least six stages, which ran
       the replay to ``S + 110`` while the fill of the event three slots
       later took the same bank from ``S + 108``, and put the worst latency
       at 320.
     - High
     - No merge. The plan's fix, two columns read per cycle, could not meet
       ``T_CAND_READY`` either, because the readout of the default build
       already reads one column pair per cycle in 16 cycles. Each wave stage
       of the wide array holds two column pairs, and the readout reads four
       columns a cycle into the one ranked store, in the key order of the
       specification. ``T_CAND_READY`` and every later offset stay.
     - ``top_wide/cand_cap``, ``unit/ht_wide``,
       ``formal/ht_readout_once_wide``, ``formal/contract_mtf_ht_wide``,
       ``formal/stub_buf_banks_wide``
   * - W2. A 1.5 GeV/c track in column 63 bends by about 24 half-strips, and
       the 5-bit bend saturates at 15, so every track below about
       2.2 GeV/c voted outside its own column.
     - High
     - The wide stub beat carries a 7-bit bend in bits ``[38:32]``, and the
       bend window is clamped to columns 0 to 63.
     - ``top_wide/qpt_edges``, ``unit/stub_fmt_wide``
   * - W3. More modules on the outer layers needed 18 to 20 geometry banks,
       which the 10-bit module ID and the owner registers cannot address.
     - High
     - The wide toy keeps the module counts and makes the outer modules
       wider within the 12-bit strip field.
     - ``top_wide/outer_edge``, ``model/test_wide``
   * - W4. At 64 columns, 60 of the 384 r-phi scattering entries pass 65,535
       and clipped, and the double fit reads the same table, so the accuracy
       figures would not show it.
     - Medium
     - The wide build's r-phi entry is 18 bits.
     - ``unit/kf_wide``, ``model/test_wide``, ``make accuracy-wide``
   * - W5. The 17-bit ``QPT`` at 1/2048 column covers 32 columns each way,
       so fits in the wide array's edge columns saturated.
     - Medium
     - The wide build's ``QPT`` LSB is 1/1024 column, and ``KF_KR`` is
       limited to 196,607 so that the seed stays in its format.
     - ``top_wide/qpt_edges``, ``unit/kf_wide``

``make accuracy-wide`` runs outside CI, and the other tests of these rows
run in ``.ci/run``.
