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
