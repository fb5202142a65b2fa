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
   * - ``small_full_load``
     - Small configuration (``make top_small/small_full_load``): 200 events
       of 3 muons with every lane filled to 4 stubs, in consecutive slots, no
       event dropped, beats and latency against the model at the small size
     - Passes in ``make top_small/small_full_load``, not yet run by
       ``.ci/run``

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
