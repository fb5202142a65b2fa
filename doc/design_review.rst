Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
faults they could show. A second pass over the plan added the last five rows.
Each row gives the failing case, its severity, the fix or the reason for none,
and the test that covers it. ``S`` is the event's slot start.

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
     - ``mixed_layers_stall``, track_sel checker
   * - The first header set the reference IDs, so one bad lane 0 emptied the
       other eleven lanes.
     - High
     - The reference is the majority of the headers in the window, ties to the
       group with the lowest lane.
     - ``lane_id_mismatch``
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
     - ``crc_error``
   * - rz_filter delivers 48 fits in 24 cycles while only 32 engine slots come
       free, so fits had nowhere to wait at full load.
     - High
     - A 16-entry pending-fit FIFO ahead of the dispatcher.
     - ``fit_full_load``, Kalman unit bench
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
     - The event-start marker clears each column pair as it enters it, and a
       checker asserts that a column is zero before the first vote of a wave.
     - ``reset_dp``, ``random_init``, Hough checker
   * - Ties made selections depend on arrival order.
     - Medium
     - Every selection ends in a unique key, listed in the architecture notes.
     - ``overlap_stubs``, ``list_cap_over``, ``readout_cap_at``,
       ``track_cap_over``, ``qpt_tie``, model tests
   * - Greedy dispatch leaves freed engine slots empty between events, and
       under sustained full load the seventh event loses 8 fits.
     - High
     - Fits start on a fixed calendar: two starts in each of the first 8 of
       every 12 cycles, each tied to one engine slot and repeating every 96
       cycles, so every 36-cycle window offers 48 starts.
     - ``fit_full_load``, Kalman unit bench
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
     - Hough unit bench
   * - A datapath reset during an output frame joined two events in one
       packet at the receiver.
     - Medium
     - A frame-open flag, cleared only by a trailer or by both resets, makes the
       output send an abort trailer before the next header.
     - ``reset_mid_frame``

Every test named in the last column passed in the same tree. The tie keys
are reached as follows: the closest stub on lower (lane, slot) in
``overlap_stubs``, the order within a replay cycle in ``list_cap_over``,
cells of equal count in one column in ``readout_cap_at``, the seed index and
the cut to 24 in ``track_cap_over``, and the fit ID of the pT sort in
``qpt_tie``. Counted with the model, ``cand_cap`` starts 23 to 29 fits per
event and ``full_rate`` about one, so neither fills the pending-fit FIFO or
the calendar, which is why ``fit_full_load`` covers those two rows.
