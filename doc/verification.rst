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
   * - ``+seed``
     - 1
     - Seed of the random ``tready`` pattern
   * - ``+apb_gap``
     - 1
     - Idle cycles between APB transfers. At 0, the default of
       ``apb_back_to_back``, every transfer's setup phase follows the
       previous access phase with ``psel`` held high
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
     - Output sink. ``tready`` is high, random with short stalls from a fixed
       seed, or held low by the case. It records every beat with the cycle it
       appeared and the cycle it was accepted, writes the received beats file
       and asserts the AXI4-Stream rules, including no gap inside a frame.
   * - ``mtf_scoreboard.sv``
     - Compares frames with the expected file and keeps the expected counter
       ranges and ``STATUS`` bits.
   * - ``tb_pkg.sv``
     - Register map, output field positions, file parsing, and a slot timer
       that follows the lane transfers.

A case runs as follows. Both resets are held low for 8 cycles while every
flop starts from a random value (``+verilator+rand+reset+2`` from the
Makefile). The ``C`` lines are written through APB, and every write is
checked for ``pslverr`` against the register map. The first slot begins 4
cycles after the last write, and slot ``k`` begins ``36 k`` cycles after it.
Once the last event's frame is due, the bench reads back every register and
every table word written, the counters, ``STATUS``, ``IRQ_EN`` with ``irq``,
and ``SLOT_STATUS``. It then prints two ``SUMMARY`` lines (frames, tracks,
truncations, drops, aborts, worst latency) and ``PASS <case>`` or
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
  earlier than ``S + 37`` of the last event, and counts late frames. Its reference IDs and
  its number of released events must agree with the model. Each header must
  be presented in cycle ``S + D_OUT``, or in the cycle after the previous
  trailer if that frame ended later.
- The latency of a track is its transfer cycle minus the cycle of the
  event's last input trailer, leaving out trailers after ``S + 34``. It must
  not exceed 320 cycles when ``tready`` has been high since the frame was
  due. The worst value is printed.
- ``m_axis_tvalid`` and ``s_axis_tready`` must be low from the third cycle
  after a reset input is sampled low until the block leaves reset, and
  ``s_axis_tready`` must be high whenever both reset inputs have been high
  for four cycles. The synchronizers may assert reset at once. ``pready`` must be low
  while ``presetn`` holds the register file in reset.
- After a reset that cut an open frame, the first beat must be the abort
  trailer: ``tlast`` and ``ABORT`` set, every other bit zero. No abort
  trailer may appear otherwise, power-up included. Since its ``TRUNC`` is
  clear, the bench does not count it as a truncated frame in ``TRUNC_CNT``
  or ``STATUS.OUT_TRUNC``.
- Counters must lie in the range given by the expected headers and the
  received beats. The range is exact when no reset cut the run. It widens
  for events that were in flight at a reset, and ``LIST_FULL_CNT`` and
  ``FIT_DROP_CNT`` count stub matches and fit jobs, so their headers only
  bound them from below. ``LATE_FRAME_CNT`` must equal the bench timer's
  count.
- Every ``STATUS`` bit that an event or a late frame caused must be set, and
  no bit may be set without a cause. ``KF_SAT`` may also be set by a fit
  that was not selected. ``irq`` must equal the OR of ``STATUS`` and
  ``IRQ_EN`` two cycles after a register write.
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
- ``presetn`` alone: an APB read of ``ID`` starts its setup phase in the
  first cycle with ``presetn`` high and must complete 3 cycles later. Every
  register must then read its reset value. Only the registers are written
  again, so the second stimulus also checks that the geometry and scattering
  tables kept their contents.
- Both inputs together (``reset_both``): the run after the reset is that of
  ``presetn`` alone. The frame state of the output port is reset as well, so
  no abort trailer may follow.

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

Test plan
---------

Every case runs on the full RTL of ``rtl/mtf_top.f`` with the bound
checkers, from random flop values. The APB bus model leaves one idle cycle
between transfers, except in ``apb_back_to_back``. The status column is from
the last run of ``.ci/run`` on a clean clone. ``apb_back_to_back`` fails:
APB transfers issued back to back (``psel`` held high from an access phase
into the next setup phase) are lost in the top-level bench, a write has no
effect and a read returns the data of the previous read. The same bus model
against ``mtf_regs`` alone completes such transfers, so the cause is open.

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
     - Muons through the phi overlap of one layer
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
     - ``rst_n`` alone in mid-traffic, lane beat in the first cycle after it
     - Passes
   * - ``reset_apb``
     - ``presetn`` alone in mid-traffic, APB transfer in the first cycle
       after it, tables kept
     - Passes
   * - ``apb_regs``
     - Reset values, refused accesses, reserved bits, legal ranges, readback,
       ``CTRL.RELOCK`` in a gap of three empty slots, counters, ``STATUS``
       write-one-to-clear, ``irq``, ``CTRL.CNT_CLR``
     - Passes
   * - ``apb_back_to_back``
     - ``apb_regs`` with APB transfers back to back
     - Fails, listed as a known issue
   * - ``long_stall``
     - ``tready`` low for 20 slots: whole events dropped and counted
     - Passes
   * - ``lane_errors``
     - Every lane error once: CRC, event and bunch ID, missing, late, no
       trailer, overlong, ``tlast`` on the trailer inverted, stub count, lane
       ID, an invalid beat inside a frame, ``tlast`` on a stub and on a header
     - Passes
   * - ``reset_both``
     - ``rst_n`` and ``presetn`` together in mid-traffic, APB transfer in the
       first cycle after them, tables kept, no abort trailer
     - Passes

Coverage
--------

Every bench is built with Verilator's line, branch and user coverage, so
each unit bench and top-level case of ``make test`` leaves a coverage data
file in ``build/cov/``. ``make coverage`` merges them with
``verilator_coverage`` and ``dv/coverage.py`` reads the merged file. It runs
a check again first when its data file is missing or older than its bench or
stimulus (``COV_RERUN=0`` turns that off, as in ``.ci/run``).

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

The figures below are from ``make coverage`` in ``.ci/run`` on a clean
clone, over every check of ``make test``, the unit benches included.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Unit
     - Lines
     - Lines %
     - Branches
     - Branches %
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
     - 105 of 105
     - 100.0
     - 18 of 18
     - 100.0
   * - ``mtf_ht_suppress``
     - no procedural code
     -
     -
     -
   * - ``mtf_ht_window``
     - 70 of 70
     - 100.0
     - 11 of 12
     - 91.7
   * - ``mtf_kf``
     - 152 of 152
     - 100.0
     - 59 of 60
     - 98.3
   * - ``mtf_kf_engine``
     - 100 of 100
     - 100.0
     - 24 of 24
     - 100.0
   * - ``mtf_kf_prep``
     - 40 of 40
     - 100.0
     - 12 of 12
     - 100.0
   * - ``mtf_kf_recip``
     - 30 of 30
     - 100.0
     - 6 of 6
     - 100.0
   * - ``mtf_kf_recip_table``
     - 259 of 259
     - 100.0
     - 0 of 0
     - -
   * - ``mtf_kf_update``
     - 271 of 271
     - 100.0
     - 42 of 44
     - 95.5
   * - ``mtf_link_lane``
     - 137 of 137
     - 100.0
     - 43 of 46
     - 93.5
   * - ``mtf_link_rx``
     - 127 of 127
     - 100.0
     - 40 of 40
     - 100.0
   * - ``mtf_out``
     - 170 of 170
     - 100.0
     - 72 of 72
     - 100.0
   * - ``mtf_ram_1p``
     - 5 of 5
     - 100.0
     - 4 of 4
     - 100.0
   * - ``mtf_ram_1r1w``
     - 6 of 6
     - 100.0
     - 4 of 4
     - 100.0
   * - ``mtf_regs``
     - 133 of 133
     - 100.0
     - 36 of 36
     - 100.0
   * - ``mtf_regs_stat``
     - 54 of 54
     - 100.0
     - 12 of 12
     - 100.0
   * - ``mtf_reset_sync``
     - 5 of 5
     - 100.0
     - 2 of 2
     - 100.0
   * - ``mtf_rz_filter``
     - 103 of 103
     - 100.0
     - 12 of 12
     - 100.0
   * - ``mtf_rz_seed``
     - 75 of 75
     - 100.0
     - 12 of 12
     - 100.0
   * - ``mtf_stub_buf``
     - 169 of 169
     - 100.0
     - 54 of 56
     - 96.4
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
     - 84 of 84
     - 100.0
     - 51 of 54
     - 94.4
   * - ``mtf_track_sel_cmp``
     - 78 of 89
     - 87.6
     - 39 of 42
     - 92.9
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
   * - Total
     - 2751 of 2764
     - 99.5
     - 680 of 696
     - 97.7

Every design file with procedural code reaches 90 % of lines and branches
except ``mtf_track_sel_cmp`` at 87.6 % of lines. These points are not
reached by any test. Where a reason is given, it comes from reading the RTL,
and the others have not been analysed:

- ``mtf_track_sel_cmp`` and ``mtf_track_sel`` (11 lines, 6 branches): the
  paths taken when a fit is written for the next event while the comparison
  of the current one ends (``write_next0``, ``write_next1``, ``pair_next``,
  ``to_next``). Not analysed further.
- ``mtf_kf_update`` (2 branches): two arms of the saturating clamp, which
  only a saturated value takes. No case saturates the Kalman state (see
  ``c_saturation`` below).
- ``mtf_link_lane`` (3 branches): a 34th stub in one frame, which stops the
  stub count at ``N_STUB + 1``, and a stub or trailer beyond the limit that
  comes after the trailer deadline. The generator's overlong frame has 33
  stubs.
- ``mtf_stub_buf`` (2 branches): the drop and overlap totals of one event
  saturating at 255. That needs more than 255 dropped or overlapping stubs
  in one event.
- ``mtf_stub_collect`` (2 lines): the list-full statistic saturating.
- ``mtf_ht_window`` (1 branch), ``mtf_kf`` (1 branch) and ``mtf_stub_fmt``
  (1 branch, a skipped geometry read): not analysed.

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
   * - ``mtf_out.v`` 476 to 477
     - The output state register holds only its three states once out of
       reset
   * - ``mtf_regs.v`` 462 to 463
     - A write to a layer offset without a field ends with ``pslverr``, so
       ``write_done`` never comes with another field value
   * - ``mtf_kf_recip_table.vh`` 263
     - The seed table lists all 256 indices

The rules name line numbers, so ``dv/coverage.py`` fails when a range no
longer starts on a ``default`` item after an RTL edit.

Cover points
~~~~~~~~~~~~

The corner cases of the test plan are cover properties in two bound
checkers, ``mtf_cover_chk`` on ``mtf_top`` and ``mtf_link_cover_chk`` on
every ``mtf_link_lane``. The counts are those of the merged data, summed
over the twelve lanes for the lane points. ``c_saturation`` is the cover
point of ``mtf_kf_cov_chk``. No case saturates the Kalman state, so it is
listed in ``COV_KNOWN_ZERO`` of the Makefile and prints ``KNOWN-FAIL``. Every
other point must be hit.

.. list-table::
   :header-rows: 1
   :widths: 26 56 18

   * - Cover point
     - Event
     - Count
   * - ``c_phi_edge_crossed``
     - A fitted track with phi0 outside the owned range, so ownership drops it
     - 39
   * - ``c_phi_edge_kept``
     - A track sent with phi0 within one bin of the owned range's edge
     - 1,264
   * - ``c_qpt_near_zero``
     - A track sent with ``|QPT|`` below one column
     - 1,456
   * - ``c_qpt_array_edge``
     - A track sent with ``|QPT|`` in the outer column of the array
     - 307
   * - ``c_overlap_stub``
     - An event stored with a stub from the overlap of two modules
     - 2,870
   * - ``c_cand_cap_full``
     - A candidate set of exactly ``N_CAND`` candidates
     - 1,000
   * - ``c_cand_overflow``
     - A candidate set that overflowed the cap
     - 1,000
   * - ``c_lane_missing``
     - An event closed with a lane ``MISSING``
     - 31
   * - ``c_lane_mismatch``
     - An event closed with a lane ``MISMATCH``
     - 5
   * - ``c_lane_crc``
     - An event closed with a lane ``CRC``
     - 4
   * - ``c_lane_protocol``
     - An event closed with a lane ``PROTOCOL``
     - 6
   * - ``c_lane_overlong``
     - An event closed with a lane ``OVERLONG``
     - 1
   * - ``c_lane_truncated``
     - An event closed with a lane ``TRUNCATED``
     - 2
   * - ``c_lane_late``
     - A late lane frame counted
     - 26
   * - ``c_stub_dropped``
     - A stub dropped on a foreign geometry bank
     - 153
   * - ``c_list_full``
     - A stub list of a layer full, with matches refused
     - 1
   * - ``c_track_cap``
     - More selected tracks than ``N_TRACK``
     - 38
   * - ``c_truncated_frame``
     - A frame truncated under back-pressure
     - 25
   * - ``c_record_overflow``
     - An event dropped with 16 records held
     - 11
   * - ``c_relock``
     - ``CTRL.RELOCK`` while the slot timer is locked
     - 1
   * - ``c_reset_datapath``
     - ``rst_n`` alone falls with events in flight
     - 2
   * - ``c_reset_registers``
     - ``presetn`` alone falls with events in flight
     - 1
   * - ``c_reset_both``
     - Both resets fall together with events in flight
     - 1
   * - ``c_reset_open_frame``
     - ``rst_n`` falls while a frame is open at the receiver
     - 3
   * - ``c_abort_trailer``
     - An abort trailer sent
     - 3
   * - ``c_saturation``
     - A Kalman state saturated (``mtf_kf_cov_chk``)
     - 0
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
     - 1
   * - ``c_count_mismatch``
     - A trailer whose stub count differs
     - 1
   * - ``c_invalid_beat``
     - A beat of type 00 inside a frame
     - 1
   * - ``c_crc_bad``
     - A trailer whose CRC differs
     - 4
   * - ``c_stub_over_limit``
     - A stub beyond ``N_STUB``
     - 1
   * - ``c_header_late``
     - A header outside its window, or a second one
     - 26
   * - ``c_frame_overdue``
     - A frame still open after its trailer deadline
     - 1
   * - ``c_close_ok``
     - Lane status ``OK`` at close
     - 34,734
   * - ``c_close_missing``
     - Lane status ``MISSING`` at close
     - 60
   * - ``c_close_mismatch``
     - Lane status ``MISMATCH`` at close
     - 5
   * - ``c_close_crc``
     - Lane status ``CRC`` at close
     - 4
   * - ``c_close_protocol``
     - Lane status ``PROTOCOL`` at close
     - 6
   * - ``c_close_overlong``
     - Lane status ``OVERLONG`` at close
     - 1
   * - ``c_close_truncated``
     - Lane status ``TRUNCATED`` at close
     - 2

Formal
------

The formal proofs run SymbiYosys on single units in the small configuration
(``MTF_SMALL``: 2 lanes, a 4 x 8 array, 4 stubs per lane, 4 candidates and
2 engines). Each proof has a wrapper, ``formal/<proof>_prop.sv``, that
instantiates the unit, holds its inputs to the schedule of the architecture
notes and states the properties as clocked one-expression assertions, with
helper registers for the history. The unit starts from arbitrary flop values
and is reset in the first cycle. ``make formal`` runs every
``formal/<proof>.sby`` into ``build/formal/<proof>/`` and prints
``PASS formal/<proof>`` only when SymbiYosys ends every task with
``DONE (PASS)``. An undecided induction, an error or the time-out of
``FORMAL_TIMEOUT`` seconds (1200 by default) fails the proof. The target is
not yet part of the CI script.

A ``prove`` run is a k-induction and holds for every reachable state. A
``bmc`` run holds for the stated number of cycles after reset and says
nothing beyond them.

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
     - 15 s
   * - ``kf_retire``
     - ``mtf_kf`` with ``mtf_kf_update`` cut, its outputs free. The marker
       leaves ``T_FIT_DEADLINE - T_JEV`` cycles after it came, with its tag.
       A result leaves 96 cycles after its start. A job retires at most once
       and on one lane, no earlier than 97 cycles after it arrived and no
       later than 96 cycles after its deadline. A job that never retires has
       its event's marker carry ``FIT_DROP``. A later job retires after an
       earlier one, in the same cycle on the higher result, or after the
       earlier one was dropped at an earlier deadline.
     - abc bmc3, bmc, depth 160
     - FAIL at step 100 (see below)
     - 5 min
   * - ``ht_readout_once``
     - ``mtf_ht``. One candidate set per event at ``S_F + T_CAND_READY``,
       with the event's tag, in order. The count is at most ``N_CAND`` and
       overflow comes only with a full set. No cell (column, bin) appears
       twice in a set.
     - abc bmc3, bmc, depth 150
     - PASS
     - 1.5 min
   * - ``event_once``
     - ``mtf_out``, fed by the record schedule that ``stub_buf_banks``
       proves and by the marker schedule of the cut units between. Headers
       come in tag order, each tag the previous one plus one plus the
       header's ``DROPPED``. A frame is a header, its tracks and a trailer
       with ``tlast``, the trailer carries the header's tag and counts the
       tracks sent, and frames never interleave. With ``tready`` high since
       reset, the header of every event is on the port in cycle
       ``S + D_OUT`` and not before, its tracks follow on consecutive cycles
       and its trailer right after them.
     - abc bmc3, bmc, depth 310 with ``tready`` high and depth 240 with any
       ``tready``
     - PASS
     - 8 min, both runs in parallel

The depths are chosen to cover whole event lifetimes. In ``ht_readout_once``
the third event, the first to reuse a Hough page, has its candidate set
checked by cycle 150. In ``event_once`` the run with ``tready`` high sees the
frames of three events, and the run with any ``tready`` sees the first frame
under every stall pattern.

Inputs and cuts
~~~~~~~~~~~~~~~

Each wrapper assumes only what the architecture notes give the unit's
inputs:

- Event starts (``S_F``, rz_filter markers, records) are at least
  ``EVENT_PERIOD`` cycles apart, with tags counted up by one.
- Formatted stubs come in the stub window, ``S_F`` to ``S_F + T_STUB_CLOSE``.
  The close of the latest event comes at ``S_F + T_CLOSE - 1`` with its tag,
  and the good-lane mask at ``S_F + T_CLOSE``.
- The jobs of an event follow its marker, one candidate per cycle in rank
  order for at most ``N_CAND`` cycles, with fit ID ``{rank, combination}``
  and combination 1 only next to combination 0. The event flags on the
  marker have ``FIT_DROP`` clear.
- ``HT_THRESH`` is constant and in its legal range.

The proofs of single events pick the event, and the stub or job within it,
by free inputs that the solver chooses, so a pass holds for every event.
Three abstractions are used:

- ``stub_buf_banks`` compares four bits of the replayed stub (bits 0 and 1,
  the window-valid bit and the overlap bit) with the stored one, which keeps
  the other RAM bits out of the proof. The RAM stores every bit alike.
- ``kf_retire`` reads ``mtf_kf_update`` as a black box and cuts it, so its
  outputs are free in every cycle, as the architecture notes require.
- ``event_once`` replaces the chain from the lane release to the record by
  the record schedule that ``stub_buf_banks`` proves, and ``mtf_ht`` to
  ``mtf_track_sel`` by their marker schedule, with free track counts,
  flags and track beats. Records come on one slot grid from reset, so a
  relock is not covered. Without the grid the run stayed at the first
  header check for more than five minutes and was stopped. The whole
  ``mtf_top`` could not be used: with two lanes there is one layer and no
  layer pair, ``mtf_rz_filter`` and ``mtf_regs`` do not elaborate at
  ``MTF_SMALL``, and no r-z seed and so no fit can form.

A proof under contradictory assumptions would pass without checking
anything, so each set of assumptions was checked once by hand for the
scenarios that matter. Cover statements on ``stub_buf_banks`` reached a fill
during a replay, the reuse of a bank by the fourth event (step 110) and a
replayed stub with data. For ``ht_readout_once`` and ``event_once`` an added
assertion that must fail did fail: a full candidate set of the third event,
and a trailer of a frame with two tracks for the second event. These checks
are not part of ``make formal``.

Known failures
~~~~~~~~~~~~~~

``kf_retire`` fails ``retire_latency`` at step 100. A marker comes in cycle
1, two jobs in cycle 2, and both engines start in cycle 3, so both results
are due in cycle 99. None comes, because ``mtf_kf_engine`` takes the valid
of its last round (``f1_valid``) and its state write-back from the
``out_valid`` and ``out_hit`` outputs of ``mtf_kf_update``, which are free
when the update is cut. The engine already carries its own copy of the
entry valid and the last-round flag (``ent_valid``, ``ent_last``), so it can
retire from those.

Concurrent twins
~~~~~~~~~~~~~~~~

Every property is also written as concurrent SVA in
``dv/checkers/mtf_formal_props.sv``, bound into ``mtf_stub_buf``,
``mtf_ht``, ``mtf_kf`` and ``mtf_top`` and listed in
``dv/checkers/checkers.f``. The twins check every event instead of a picked
one: a shadow store for the stub buffer and a job scoreboard for the Kalman
unit. The job checks hold for the input schedule above and switch off, with
a note in the log, when a bench breaks it (the overload segment of the
``kf`` unit bench). They passed in the ``kf`` and ``ht`` unit benches, built
with the file added because their file lists name their own checkers only,
and in every top-level case of the last ``.ci/run``, whose bench compiles
``dv/checkers/checkers.f``.
