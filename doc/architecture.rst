Martigny-TF architecture
========================

Every event passes the same chain of units on a fixed schedule, one event per
36-cycle slot. Each stage works on one event at a time and never waits on
another, so the output header of an event leaves a fixed number of cycles
after its slot start. This note gives the units, what passes between them,
the schedule, the storage, the arithmetic of every step and the tie-break key
of every selection. The ports, formats and registers are in the interface
specification (``interface.rst``).

.. code-block:: text

   12 lanes -> link_rx -> stub_fmt -+-> stub_buf (fill) ...... replay -> stub_collect -> rz_filter -> kf -> track_sel -> out -> m_axis
                                    +-> ht_array -> ht_readout -> candidates -^
   regs (APB4): geometry banks in stub_fmt, scattering table, thresholds, counters, status

Clock, resets and sizes
-----------------------

There is one clock at 80 MHz. The datapath reset is ``rst_n AND presetn``
after the synchronizers, and the register file uses ``presetn`` alone. All
sizes come from ``rtl/mtf_defs.vh``. Defining ``MTF_SMALL`` selects the
formal configuration of 2 lanes, a 4 x 8 array, 4 stubs per lane, 4
candidates and 2 engines. The model selects it with ``MTF_SMALL=1`` in the
environment.

The small configuration runs the whole chain, so it needs two layers, the
least that seeds an r-z line. Each of its lanes is one layer
(``LANES_PER_LAYER`` is 1 instead of 2), which leaves every per-layer
structure as it is and only drops the second lane of each layer. The two
layers are the seed pair, and the r-z filter keeps one outer-layer slot that
never holds a stub, so that no vector has zero width. A fit still takes
``N_ROUND = 6`` rounds. Rounds 2 to 5 have no stub and leave the state
unchanged, as a missing layer does at full size, so the schedule and the
latency of every unit are those of the full size. The register and field
differences are listed in the interface specification.

Every unit passes a 4-bit event tag (the release count modulo 16) along with
its event, and bound checkers assert that tags leave each unit in order.

Units and boundaries
--------------------

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - From
     - To
     - What passes
   * - link_rx
     - stub_fmt
     - Per lane one raw stub (bits ``[31:0]`` of the beat) per cycle with
       valid, a start pulse and the tag. Stubs of a lane known to be empty at
       release (missing or mismatched) are not sent.
   * - link_rx
     - stub_buf, regs
     - At close (``S_F + T_CLOSE - 1``): tag, reference IDs and the status
       code of every lane
   * - stub_fmt
     - stub_buf, ht
     - Per lane one formatted stub per cycle (phi, r, z, Hough increment,
       column window, overlap flag), a start pulse at ``S_F``, the tag, and a
       drop pulse per stub refused by the lookup
   * - stub_buf
     - ht
     - Good-lane mask at ``S_F + T_CLOSE``
   * - stub_buf
     - out
     - Event record at ``S_F + T_RECORD``: tag, IDs, lane status, stub counts
   * - stub_buf
     - stub_collect
     - Replay of slot ``j`` of every lane at ``S_F + T_REPLAY + j``, with valid
       bits that are clear past each lane's committed count
   * - ht
     - stub_collect
     - At ``S_F + T_CAND_READY``: up to 24 ranked candidate records (column,
       phi0 bin, layer count, per-layer phi window), the count and the
       overflow flag
   * - stub_collect
     - rz_filter
     - An event marker with the event flags, then from ``S_F + T_LIST_DONE``
       one candidate per cycle in rank order, with its lists
   * - rz_filter
     - kf
     - An event marker, then up to two fit jobs per cycle
   * - kf
     - track_sel
     - An event marker with the number of fits issued, then up to two fitted
       tracks per cycle, each already in the output track format
   * - track_sel
     - out
     - Per event the selected track count and flags by ``S_F + T_SEL_DONE``, and
       read access to the event's track set
   * - track_sel
     - z0_hist
     - An event marker with the tag and track count at ``S_F + T_VTX_EV``,
       then the selected tracks two per cycle in sent order
   * - z0_hist
     - out
     - The vertex record of each event at ``S_F + T_VTX_DONE``
   * - regs
     - all
     - Configuration, geometry table port, scattering table

A marker is sent for every released event, including an event with no stub
or no candidate, so every stage sees every event.

Slot schedule
-------------

``S`` is the slot start seen at the lane ports (the lock cycle plus
``36 k + 9``). The deskew FIFOs release every lane's stubs from ``S`` on, and
link_rx and stub_fmt take ``L_IN = 8`` cycles, so the first formatted stub can
enter stub_buf and the Hough array at ``S_F = S + L_IN``. The internal steps
count from ``S_F``. The constants are in ``rtl/mtf_defs.vh``.

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Step
     - Constant
     - Cycles after ``S_F``
   * - Last formatted stub of the stub window
     - ``T_STUB_CLOSE``
     - 35
   * - Lane status final, good-lane mask
     - ``T_CLOSE``
     - 30
   * - Stub counts committed, record to out
     - ``T_RECORD``
     - 38
   * - Ranked candidates handed to stub_collect
     - ``T_CAND_READY``
     - 72
   * - Replay of slot 0 (slot 31 at ``S_F + 104``)
     - ``T_REPLAY``
     - 73
   * - First candidate streamed to rz_filter
     - ``T_LIST_DONE``
     - 108
   * - rz_filter event marker, first jobs one cycle later
     - ``T_JEV``
     - 118
   * - Last fit dispatch
     - ``T_FIT_DEADLINE``
     - 155
   * - Fits retire, 96 cycles after dispatch
     -
     - up to 251
   * - Selection result to out
     - ``T_SEL_DONE``
     - 262
   * - Vertex event marker, then two tracks per cycle
     - ``T_VTX_EV``
     - 262
   * - Output header (``S + D_OUT`` at the port, ``D_OUT = 274``)
     - ``D_OUT_F``
     - 266
   * - Last track, with ``tready`` high
     -
     - 290
   * - Vertex record to out
     - ``T_VTX_DONE``
     - 290
   * - Earliest trailer (``S + D_VTX`` at the port, ``D_VTX = 304``)
     -
     - 296

An event's last input trailer comes no earlier than ``S - 16``, from a lane
that leads the lock by 8 cycles and carries no stub. The last track leaves by
``S + 298``, at most 314 cycles after that trailer, inside the 320-cycle
limit.

.. list-table:: Buffer lifetimes
   :header-rows: 1

   * - Resource
     - Held, cycles after ``S_F``
     - Copies
   * - stub_buf bank
     - 0 to 104, refilled at 108 by the event three slots later
     - 3
   * - Hough page
     - 0 to about 70
     - 2
   * - Candidate registers in stub_collect
     - 72 to 104
     - 1
   * - List set
     - 72 to 131
     - 2
   * - Track set (collect, select, send)
     - First fit (215) until the frame ends, at 296 with ``tready`` high and
       by 302 at the latest, when the next event becomes due
     - 3
   * - Event record in out, with its vertex from 290
     - 38 to the trailer, at 296 or later
     - FIFO of 16

Arithmetic
----------

Integer operations below are exact unless a rounding is named.
``x >>> n`` is an arithmetic shift right (floor division by ``2^n``), and
``round(x, n) = (x + 2^(n-1)) >>> n`` rounds half up. All values are two's
complement.

Stub format
~~~~~~~~~~~

With the geometry entry of the stub's module::

   phi = PHI_REF + round(strip * DPHI, 11)          (20-bit result, wraps)
   z   = Z_REF + segment * DZ                       (16-bit result, wraps)
   r   = R
   inc = round(r * HT_KR, 16)                       (16-bit result, wraps, 1/16 phi LSB)
   u   = bend * BSCALE                              (1/64 column)
   lo  = (1024 + u - BEND_WIN[l]) >>> 6
   hi  = (1024 + u + BEND_WIN[l]) >>> 6
   col_lo = max(lo, 0),  col_hi = min(hi, 31),  win_valid = col_lo <= col_hi

``l`` is the lane's layer. The overlap flag is set when either ``OVERLAP`` bit
of the entry is set. The formatted stub holds ``col_lo`` and ``col_hi``
clamped to 0 to 31, so they carry no meaning when ``win_valid`` is clear. The
toy detector chooses tables for which phi, z and ``inc`` never wrap.

In the wide build (``MTF_WIDE``) link_rx passes bits ``[38:0]`` of the stub
beat to stub_fmt instead of ``[31:0]``, and ``bend`` is the 7-bit field
``[38:32]``, from -63 to 63 half-strips. Bits ``[4:0]`` are not read. The
window is centred on column 32 and clamped to the 64 columns::

   u   = bend * BSCALE                              (17 bits, 1/64 column)
   lo  = (2048 + u - BEND_WIN[l]) >>> 6
   hi  = (2048 + u + BEND_WIN[l]) >>> 6
   col_lo = max(lo, 0),  col_hi = min(hi, 63),  win_valid = col_lo <= col_hi

The formatted stub holds 6-bit column fields, clamped to 0 to 63. phi, z, r
and ``inc`` are those above. Every size follows the same rule with
``64 N_COL / 2`` as the centre and ``N_COL - 1`` as the top column, so the
small wide configuration (8 columns) uses 256 and 7.

Hough transform
~~~~~~~~~~~~~~~

Column ``c`` (0 to 31) covers q/pT from ``(c - 16)`` to ``(c - 15)`` column
widths, and bin ``j`` (0 to 63) covers phi0 from ``(j - 32)`` to ``(j - 31)``
bins, in the sector's own phi. Since ``phi = phi0 - k r (q/pT)``, a stub's
phi0 at column edge ``m`` (0 to 32) is, in 1/16 phi LSB::

   e(m) = 16 * phi + (m - 16) * inc

The array builds it as a running sum from ``m = 16`` outward, adding or
subtracting ``inc`` once per column. The bin at an edge is
``b(m) = (e(m) + 2^21) >>> 16``. In column ``c`` the stub sets its lane bit in
every bin ``j`` with ``max(b(c), 0) <= j <= min(b(c + 1), 63)``, if
``win_valid`` and ``col_lo <= c <= col_hi``. A cell holds a 12-bit lane mask.

Readout
~~~~~~~

The lane masks are ANDed with the good-lane mask, each lane pair is ORed into
its layer bit, and the layer count ``n`` of each cell is the number of layer
bits set. The scan order of columns is 15, 16, 14, 17, ..., 0, 31, so column
``c`` has scan position ``p(c) = 2 (15 - c)`` for ``c <= 15`` and
``2 (c - 16) + 1`` otherwise.

A cell is kept if ``n >= HT_THRESH`` and none of its eight neighbours inside
the array has a greater count, or an equal count and an earlier key
``(p(c'), j')``. All kept cells are candidates. They are ranked by count
(greater first), then scan position, then bin, and the first 24 are kept. If
more than 24 cells are kept, ``CAND_OVF`` is set.

Each candidate carries a phi window per layer ``l``. With the nominal increment
``inc_l = round(R_NOM[l] * HT_KR, 16)``, kept to 16 bits like a stub's ``inc``,
and ``M = COLLECT_MARGIN``, in 1/16 phi LSB::

   lo_l = j * 65536 - 2^21 - (c - 15) * inc_l - M
   hi_l = (j + 1) * 65536 - 2^21 - 1 - (c - 16) * inc_l + M

These are the phi values whose phi0 lies in bin ``j`` somewhere in column
``c``, for a stub at the nominal radius.

Wide Hough array
~~~~~~~~~~~~~~~~

With ``MTF_WIDE`` the array has 64 columns of the same width and the same
64 bins. Every rule of the two sections above holds with 64 columns in
place of 32 and 32 in place of 16 as the centre. Column ``c`` (0 to 63)
covers q/pT from ``(c - 32)`` to ``(c - 31)`` column widths, and a stub's
phi0 at column edge ``m`` (0 to 64) is::

   e(m) = 16 * phi + (m - 32) * inc

The stub sets its lane bit in column ``c`` in the bins from ``b(c)`` to
``b(c + 1)``, clipped to 0 to 63, if ``win_valid`` and
``col_lo <= c <= col_hi``, where stub_fmt clamps the window to 0 to 63. The
scan order is 31, 32, 30, 33, ..., 0, 63, so column ``c`` has scan position
``p(c) = 2 (31 - c)`` for ``c <= 31`` and ``2 (c - 32) + 1`` otherwise.

Suppression, ranking and the cap are those of the default build with this
scan position:

- A cell is kept if ``n >= HT_THRESH`` and none of its eight neighbours
  inside the array has a greater count, or an equal count and an earlier key
  ``(p(c'), j')``. Columns 31 and 32 are neighbours, and column 31 is the
  earlier one. Elsewhere the neighbour nearer the centre is the earlier one.
  Columns 0 and 63 and bins 0 and 63 have no neighbour outside the array.
- Kept cells are ranked by count (greater first), then ``p(c)``, then bin,
  and the first 24 are candidates.
- The cap does not look at the halves. With more than 24 kept cells in each
  half, the candidates are the first 24 of all kept cells of both halves in
  the order above, ``N_CAND`` is 24 and ``CAND_OVF`` is set.

The windows of a candidate are::

   lo_l = j * 65536 - 2^21 - (c - 31) * inc_l - M
   hi_l = (j + 1) * 65536 - 2^21 - 1 - (c - 32) * inc_l + M

The hardware keeps the schedule of the default build. There, the two
half-arrays are pipelines of 16 stages that run outward from the centre. A
stub enters stage 0 a cycle after it arrives, and stage ``k`` holds the
column pair ``(15 - k, 16 + k)``. The last stub of the window writes stage
``k`` at the end of ``S_F + 37 + k``, and the readout reads stage ``k`` at
``S_F + 38 + k``, one column pair per cycle, into a ranked store that takes
the kept cells of both columns in one cycle. In the wide build each stage
holds two column pairs, and stage ``k`` (0 to 15) holds columns
``31 - 2k``, ``32 + 2k``, ``30 - 2k`` and ``33 + 2k``, in this scan order.
Reading two columns a cycle would end the readout at ``S_F + 69``, too late
for the ranked store and the windows by ``S_F + T_CAND_READY``, so the wide
readout reads the four columns of one stage per cycle, also from
``S_F + 38`` to ``S_F + 53``.

- Each stage holds one full phi0 edge per half and lane, at the edge between
  its two columns of that half. One add of ``inc`` gives the outer edge, and
  the edge passed to the next stage is the held edge plus or minus
  ``2 inc``. No stage has more than one add in series, and no multiply.
- The event-start marker clears the four columns of its page in each stage
  as it enters the stage (R9), so a cell is zero when the wave of a new event
  first writes it.
- The ranked store takes the kept cells of the four columns of a cycle, in
  scan order and then by bin, so they arrive in key order. No two kept
  cells are neighbours, so the store has one input per bin pair of a
  column, 128 in all, and a stage gives at most 64 kept cells, because
  columns ``31 - 2k`` and ``30 - 2k`` are adjacent, as are ``32 + 2k`` and
  ``33 + 2k``. The inputs are ranked against each other and the store in
  three stages (the kept inputs of equal count before each input, in groups
  of 16 and then across the groups, then the offsets of the count classes)
  and placed in a fourth, as the default store does with its 64 inputs in
  groups of 8.
- ``T_CAND_READY`` and every later offset are unchanged, and no pipeline
  stage is added, so the stub buffer's banks and the output latency are as
  in the default build. The Hough page is held from 0 to about 70 cycles
  after ``S_F``, as before.

The two pages hold 2 x 4,096 cells of 12-bit lane masks, 98 kbit of flops.
The wide readout alone, synthesized at full size, has 197,082 cells after the
timing step's repair (355,152 as synthesized), 15,527 flops and
2,694,433 um² of cell area. Its worst register-to-register setup slack at
the slow corner is +5.04 ns, on a path of the window builder, not of the
ranked store (``make synth SYNTH_TOP=mtf_ht_readout SYNTH_LIST=rtl/mtf_ht.f
SYNTH_BUILD=build/synth_wide VERILOG_DEFINES='-DMTF_IHP_MACRO -DMTF_WIDE'``).
The wide array passed synthesis at full size once (``make synth WIDE=1
SYNTH_TOP=mtf_ht_array``), but its reports were lost, and the rerun was
ended by the out-of-memory killer (README, Known issues).
The small wide configuration (``MTF_WIDE`` with ``MTF_SMALL``) has 8
columns of 8 bins in two stages: stage 0 holds columns 3, 4, 2 and 5, and
stage 1 columns 1, 6, 0 and 7, which is the scan order.

Stub collection
~~~~~~~~~~~~~~~

A replayed stub on lane ``i`` (layer ``l = i / 2``) matches a candidate when
``lo_l <= 16 * phi <= hi_l``, ``win_valid`` and ``col_lo <= c <= col_hi``.
Matches are appended to the candidate's list for layer ``l`` in replay order:
slot first, and within a slot the lower lane first. A list keeps its first 4
stubs. Every further match is refused and counted (``LIST_FULL``). A list
stub carries ``{lane - 2l, slot}``, phi, r and z.

In the wide build the column of the candidate record, of the formatted
stub's window and of the fit job is 6 bits wide, and so is every column
compare. The 12 x 24 compares per cycle do not change.

r-z filter
~~~~~~~~~~

For each candidate, layer ``a`` is the innermost layer with a non-empty list
and ``b`` the next one. A candidate with fewer than ``MIN_LAYERS`` non-empty
lists, or with fewer than two, gives no job. Seed ``s = 4 i + k`` pairs stub
``i`` of list ``a`` with stub ``k`` of list ``b``. With ``p`` the index of pair
``(a, b)``::

   cot = round((z_k - z_i) * INV_DR[p], 16)                  (2^-12)
   z0  = z_i - round(R_NOM[a] * cot, 13)                     (z LSB)
   valid seed: |z0| <= Z0_WIN and |cot| <= COT_WIN

A seed is also invalid when ``cot`` or ``z0`` lies outside the 16-bit two's
complement range of its job field, whatever the windows allow.

For every other layer ``l`` with a non-empty list::

   zp_l = z0 + round(R_NOM[l] * cot, 13)
   d_t  = |z_t - zp_l| for each stub t of list l

The layer joins the combination if some ``d_t <= Z_WIN[l]``, with the stub of
smallest ``d_t`` (lower list index on a tie). A combination has the two seed
stubs, one stub on each joined layer, ``n`` layers in all and a residual sum
``D`` of its chosen ``d_t``, saturated at ``2^16 - 1``. Valid seeds are ranked
by ``n`` (greater first), then ``D`` (smaller first), then seed index, and the
best two with ``n >= MIN_LAYERS`` become fit jobs, combination 0 and 1. The
job carries the candidate's column and bin (the q/pT and phi0 seed), the
seed's ``cot`` and ``z0``, the layer mask and one list stub per layer.

Kalman fit
~~~~~~~~~~

The fit arithmetic, its formats and its error budget are given in
`Kalman arithmetic`_.

Fits are started on a fixed calendar. Let ``t`` be a free-running cycle count
from reset. In every cycle with ``t mod 12 < 8`` two engine slots can take a
fit: slot ``t mod 16`` of engines ``2 o`` and ``2 o + 1``, where ``o`` counts
the earlier cycles with ``t' mod 12 < 8`` and ``t' = t mod 16`` in the same
96-cycle period. A fit holds its slot for exactly 6 rounds of 16 cycles, so
each calendar start finds its slot free, and any 36-cycle window offers 48
starts. Pending jobs wait in a 16-entry FIFO and take starts oldest first, the
lower combination first within a cycle. A job that has not started by
``S_F + T_FIT_DEADLINE`` is dropped and flagged (``FIT_DROP``). Fits retire in
start order, 96 cycles after their start.

A job can start in the cycle after it arrives, which is what a full event of
48 fits needs to meet the deadline at every phase of the calendar. In each
cycle ``t`` the two oldest jobs, counting the FIFO and the jobs arriving in
``t``, are chosen for the starts of cycle ``t + 1`` when that cycle is open.
The jobs not chosen are written to the FIFO, and an arriving job that would
make it hold more than 16 is dropped and flagged in the same way. When a
cycle starts two jobs, the older goes to engine ``2 o``. With jobs arriving
two per cycle for 24 cycles, this leaves at most 16 waiting at every phase
of the calendar, so a full event loses none. The event marker to track_sel leaves at
``S_F + T_FIT_DEADLINE`` with the number of fits started for the event, and
with ``FIT_DROP`` set when any of its jobs was dropped. The drops are
counted after the marker, two per cycle. Up to four events can wait for
their deadline at once.

With a single engine pair (``MTF_SMALL``) the rule above would give that
pair only the first of the four open cycles of each slot, all within the
first 28 cycles of the period, and a full event arriving in the rest of the
period would lose most of its fits. The pair opens instead when
``p mod 6 = 0`` for ``p < 48`` and ``p mod 6 = 1`` for ``p >= 48``, with
``p = t mod 96``. These 16 cycles visit the even slots in the first half and
the odd slots in the second, each slot once per period, and are at most 7
cycles apart, so a full small event of 8 fits in every slot starts all its
fits before its deadline at every phase of the period.

Track selection
~~~~~~~~~~~~~~~

For the fits of one event, in this order:

1. Chi-square cut: a track passes if ``CHI2_RPHI + CHI2_RZ <= CHI2_CUT``.
2. Duplicates: a passing track is removed if another passing track shares 4
   or more stubs with it (same layer, same lane and slot) and ranks higher:
   more layers, then smaller ``CHI2_RPHI + CHI2_RZ``, then smaller fit ID. The
   rule is applied pairwise to all passing tracks, so the result does not
   depend on the order in which fits arrive.
3. Ownership: a track stays if ``-30 * 4096 <= PHI0 < 30 * 4096``, the
   sector's half-open range of 60 bins.
4. Sort by ``|QPT|`` (smaller first, that is higher pT first), then fit ID.
   The first 24 are sent. If more remain, ``TRACK_OVF`` is set.

track_sel compares every fit, as it arrives, with the fits of its event that
arrived before it, and keeps the duplicate removals and the pairwise order.
After the last fit it ranks the kept fits, eight per cycle. A fit that arrives
after ``S_F + 253`` is too late: the event is closed without it, so that its
result still leaves at ``S_F + T_SEL_DONE``.

track_sel compares the fits of one event at a time and has no path for a fit
of the next event. A fit is compared in the cycle after it arrives, and the
event being compared must then be its own. The comparison of an event ends in
the cycle in which its last fit is compared, or later while the ranking of
the event before is still running (6 cycles). The Kalman unit must therefore
not send a fit of an event before the cycle in which the comparison of the
event before ends, which is at least 1 cycle after that event's last fit.

The start calendar keeps this rule with these margins:

- The last fit of an event arrives by ``S_F + 251``. The jobs of the next
  event arrive from ``S_F + 155`` and start a cycle later at the earliest,
  so its first fit arrives at ``S_F + 252`` or later. The fits of two events
  are therefore at least 1 cycle apart. They are exactly 1 cycle apart when
  an event takes its last start at the deadline and the next event its first
  start as early as it can.
- The event before ends its comparison by ``S_F + 216`` and its ranking by
  ``S_F + 222``. An event whose fits are all in earlier waits for the
  ranking until ``S_F + 223`` at the latest, 29 cycles before the first fit
  of the next event can arrive.

The bound checker of track_sel asserts the rule at the fit input
(``a_no_handoff_write``).

The vertex feed reads the event's ranked set while out may already read it
for the frame, so it has a read path of its own. Every stored fit also writes
its ``Z0``, ``QPT``, ``LAYER_MASK`` and ``SAT`` into a narrow copy of the set
in flops. In the issue cycle of the selection result (``S_F + 261``) the feed
looks up sent-order indices 0 and 1 in the order map, and the next cycle
reads the two copies and forms ``|QPT|`` and the layer count, so each pair
leaves registered two cycles after its lookup. The marker leaves with the
selection result at ``S_F + T_VTX_EV``. The set is not written while the feed
reads it, because the next event collects into another set.

Vertex histogram
~~~~~~~~~~~~~~~~

mtf_z0_hist takes track_sel's vertex marker at ``S_F + T_VTX_EV`` and the
event's selected tracks in the 12 cycles after it, two per cycle, and gives
out the vertex record at ``S_F + T_VTX_DONE``, 28 cycles after the marker.
The record follows the rules of the interface specification (Vertex). The
unit holds one event at a time, since the next marker comes 36 cycles later.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Registered in cycle
     - Stage, counted from the marker
   * - 2 to 13
     - Input registers, tracks ``2j`` and ``2j + 1`` in cycle ``2 + j``
   * - 3 to 14
     - Entry test, bin ``(Z0 >>> s) + 64``, weight, pair merge
   * - 4 to 15
     - Bin counts and window sums
   * - 19 to 25
     - Seven levels of the peak tree, which reads the windows in cycle 18
   * - 26
     - ``VTX_VALID``, ``VTX_SUM`` and ``VTX_Z0``
   * - 27
     - Mask window edges ``VTX_Z0 - VTX_WIN`` and ``VTX_Z0 + VTX_WIN``
   * - 28
     - Mask compares and the record, ``m_vtx_valid``

Each of the 128 bins holds two 13-bit flops, its count ``H[k]`` and the sum
``W[k]`` of its window. An entered track adds its weight to the count of its
bin and to the window sums of that bin and its two neighbours, so the windows
are complete when the fill ends and the tree starts from flops. When both
tracks of a cycle fall in one bin, the bin stage moves them into lane 0 with
the sum of their weights (one 9-bit add). A window that sees both lanes in
different bins adds that same pair sum. So every flop takes at most one
13-bit add per cycle and no window stage is needed between the fill and the
tree. The range test needs no adder either, because ``Z0 >>> s`` lies in -64
to 63 exactly when its bits from bit 6 up are all equal.

The tree has 127 comparators in seven registered levels. Each node compares
the 26-bit keys ``{W, H}`` of its two children and takes the right child
only when its key is larger, so a full tie keeps the lower window. This is
the tie-break key of the specification: larger window sum, then larger
centre bin, then lowest window. ``VTX_Z0`` is formed without an adder as
well. ``k - 64`` is ``k`` with its top bit inverted, and after the shift
left by ``s`` the half bin is ORed into the zero low bits.

The bins and window sums are cleared at the end of cycle 18, when the tree
has read them, and by the datapath reset. The next event's first add is in
cycle 39, and the bound checker asserts that both are zero at every event's
first add. The tracks' ``Z0`` values enter a shift register of 24 entries,
two per fill cycle, so that track ``i`` sits at position ``i`` after the
fill. The tag and ``N_TRACKS`` are held from the marker to the record, and
the mask clears its bits at ``N_TRACKS`` and above. A 27-bit delay line of
the marker times every stage, and the datapath reset clears it with the
input and bin stage valid bits, so an event in flight gives no record.

The weight table, ``VTX_BIN_SHIFT`` and ``VTX_MIN_LAYERS`` are read in the
bin stage, ``VTX_MIN_SUM`` and ``VTX_BIN_SHIFT`` again in cycle 25 and
``VTX_WIN`` in cycle 26. A register written while an event is in the unit
can therefore give a record that mixes the old and new values. The small
configuration keeps 128 bins and the same stage cycles, with 4 tracks in 2
fill cycles.

Output
~~~~~~

out keeps the vertex in each of its 16 event records. A queue of one stored
flag per arriving event (8 deep, the events between ``T_RECORD`` and
``T_VTX_DONE``) steers each vertex record into the next record that has none
or discards it when its event was dropped whole. Tags repeat among the held
records after a drop, so the tag is only compared by the bound checker.

The trailer waits for ``S + D_VTX``. A counter is loaded with
``D_VTX - D_OUT`` when an event becomes due (two cycles before its header),
and a frame that has sent every track ends only when the counter is zero, so
its trailer is presented at ``S + D_VTX`` at the earliest. A frame cut by the
next due event ends at once, since that event is due at least a slot later.
With ``tready`` high every frame has at most 24 tracks, so its trailer leaves
at exactly ``S + D_VTX`` after up to 5 idle cycles, and its track set is
released there. An abort trailer has every vertex field zero.

Tie-break keys
--------------

.. list-table::
   :header-rows: 1

   * - Selection
     - Key, in order
   * - Reference IDs at release
     - Most headers, then lowest lane
   * - Readout suppression
     - Count, then scan position, then bin
   * - Candidate rank
     - Count, then scan position, then bin
   * - List order
     - Slot, then lane
   * - Closest stub in rz_filter
     - ``d_t``, then list index
   * - Combinations
     - Layers, then residual sum, then seed index
   * - Fit start order
     - Arrival, then combination
   * - Duplicate removal
     - Layers, then total chi-square, then fit ID
   * - Track order
     - ``|QPT|``, then fit ID
   * - Vertex window
     - Window sum, then centre bin count, then lowest window

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - What the chip does
   * - Lane header missing or outside the window
     - Lane empty for the event (``MISSING``), late frame discarded and
       counted, lane resynchronizes on its next header
   * - Event or bunch ID mismatch
     - Lane emptied from the start, ``MISMATCH``
   * - CRC or protocol error at the trailer
     - Lane empty: Hough votes masked at readout, count committed as zero
   * - More than 32 stubs, trailer missing
     - Lane empty (``OVERLONG``, ``TRUNCATED``)
   * - Stub on a foreign or invalid module
     - Stub dropped and counted
   * - More than 24 kept Hough cells
     - Lowest-ranked dropped, ``CAND_OVF``
   * - Fifth match on a candidate list
     - Stub not added, counted, ``LIST_FULL``
   * - Fit not started by its deadline
     - Dropped, flagged and counted
   * - More than 24 tracks after selection
     - Highest ``|QPT|`` dropped, ``TRACK_OVF``
   * - ``tready`` low
     - Frame truncated when the next is due, events dropped whole only when 16
       records wait
   * - Datapath reset in flight
     - Events in flight lost, open frame closed by an abort trailer, lanes
       resynchronize

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Organisation
     - Size
   * - Deskew FIFOs
     - 12 x 24 x 64 b, flops
     - 18 kbit
   * - Geometry table
     - 16 banks x 64 x 96 b, single-port RAM
     - 96 kbit
   * - Stub buffer
     - 12 lanes x 3 banks x 32 x 80 b, RAM
     - 92 kbit
   * - Hough array
     - 2 pages x 2,048 x 12 b lane masks, flops
     - 49 kbit
   * - Candidate registers in stub_collect
     - 24 candidates with windows
     - about 7.5 kbit
   * - Candidate lists
     - 2 sets x 24 x 6 x 4 x 58 b, with headers
     - about 67 kbit
   * - Pending-fit FIFO
     - 16 jobs
     - about 7 kbit
   * - Track sets
     - 3 x 48 x 128 b
     - 18 kbit
   * - Event records
     - 16 records
     - about 1.6 kbit
   * - Vertex histogram
     - 128 bins x 2 x 13 b and a tree of 127 nodes, flops
     - about 7.5 kbit

The deskew FIFO is 24 deep instead of 16, because a lane may lead the lane
that locked the slot timer by up to 8 cycles and then waits up to 17 cycles
for the release.

The RAMs sit behind two wrappers, ``mtf_ram_1p`` and ``mtf_ram_1r1w``. A user
of ``mtf_ram_1r1w`` must never read and write one address in the same cycle,
because the 2P macro then returns undefined data, and a bound assertion checks
this on every instance in every test. The 1P macro leaves its read data
unchanged in a write cycle, and so does the wrapper's flop model. The flop
model of ``mtf_ram_1r1w`` clears its read register in reset, and the macro
branch its row select. Without this, synthesis folded the Kalman engine's
start select into a multiplier that reads RAM outputs never read before, and
a gate-level simulation from unknown values gave unknown fits.

Area
----

The block is built from standard cells except for the geometry table and the
stub buffer, which sit on SRAM macros. We take the cell counts from
``make synth SYNTH_TOP=<unit>`` and split them by structure with
``make area/<unit>``, a coarse Yosys pass over the unit (after ``proc``,
``wreduce`` and ``alumacc``) whose ``stat -width`` counts word-level cells in
bits. A submodule can be given as the unit to split a unit further. After
the Kalman fit, the three largest units are the Hough transform (510,220
cells, joined from its array and readout), the stub collector (465,335) and
the r-z filter (377,875).

- In ``mtf_ht`` the array (``mtf_ht_array``) dominates, with 67,000 of the
  unit's 80,000 flop bits (the 49 kbit of lane masks and the wave stage
  registers). Around them sit 246,000 bits of multiplexers and 195,000 bits
  of AND and OR for the vote write and the column-pair read select, and
  49,000 bits of shifters that turn each lane's bin edges into bin masks in
  every column. The rank network adds 43,000 multiplexer bits and 17,600
  bits of equality compare.
- In ``mtf_stub_collect`` list storage dominates. The 24 candidates hold
  41,800 flop bits, and the stream copy, which frees the lists for the next
  event, holds most of the other 34,900. The list append and the stream load
  and shift add 212,000 multiplexer bits. The window compares of 24
  candidates against 12 lanes come to about 21,000 adder bits, a small share.
- In ``mtf_rz_filter`` the 16 seed pipelines dominate. Each seed forms six
  products (slope, inner radius and four outer radius), 96 in all, which the
  coarse pass folds together with the multi-operand sums into 188
  ``$macc`` cells. Each seed also forms the distance of all 16 outer stubs to
  its line and compares them for the closest stub and against ``Z_WIN``,
  which makes up most of the unit's 24,000 adder bits. The 31,000 flop bits
  are the lists that travel with the candidate through 10 stages and the
  seed stage registers.

The Kalman fit is larger than all three. One engine alone
(``make build/synth/mtf_kf_engine/netlist.v``) has 23,582 flops and, once the
timing step has replaced the buffers of synthesis by its own repair, 217,086
cells and 3.40 mm² of cell area (README, wide-build table). An earlier run,
before the engine result path was changed, held 408,952 cells as
synthesized. The eight engines therefore come to about 1.7 million cells
and 27 mm². Their update
pipelines hold 896 multiply cells, and each engine's preparation reads the
6,144-bit scattering table through a variable index, which adds about
147,000 bits of multiplexers over the eight engines.

Seed distances
~~~~~~~~~~~~~~

A seed forms ``d_t = |z_t - zp_l|`` for each outer stub as the sum of
``z_t - z_i``, which the filter forms once per inner stub and shares between
the four seeds of that stub, and the seed's layer offset
``round(R_NOM[a] * cot, 13) - round(R_NOM[l] * cot, 13)``. A negative sum is
negated by inverting its bits above the lowest set bit. The mask of those
bits is a prefix OR of log depth, so stage 6 holds one 22-bit carry chain
followed by a few gate levels, less than one 36-bit add. Neither version
has its worst path in stage 6.

The first version formed both signs of every sum in parallel. The filter
passed ``z_i - z_t`` as well, and each seed formed the negative offset and a
second 22-bit sum. The negate above replaced 256 adders of 22 bits, 64
subtractors of 17 bits, 64 offset sums and 2,432 flops, with the same
schedule and the same outputs. The figures for the unit are:

.. list-table::
   :header-rows: 1
   :widths: 44 18 18 20

   * - ``mtf_rz_filter``
     - Both signs
     - Negate
     - Change
   * - Adder bits (``make area/mtf_rz_filter``)
     - 30,828
     - 24,108
     - -21.8 %
   * - Flop bits (``make area/mtf_rz_filter``)
     - 33,455
     - 31,023
     - -7.3 %
   * - ``$macc`` cells (``make area/mtf_rz_filter``)
     - 252
     - 188
     - -64
   * - Cells as synthesized (``make synth``)
     - 728,870
     - 678,938
     - -6.9 %
   * - Cell area as synthesized (``make synth``)
     - 7.69 mm²
     - 7.13 mm²
     - -7.3 %
   * - Cells after the timing step (``make synth``)
     - 404,868
     - 377,875
     - -6.7 %
   * - Cell area after the timing step (``make synth``)
     - 5.46 mm²
     - 5.06 mm²
     - -7.3 %
   * - Flops (``make synth``)
     - 32,225
     - 29,793
     - -2,432
   * - Register-to-register setup slack, slow corner (``make synth``)
     - +4.77 ns
     - +4.71 ns
     -

``make synth`` ran with ``SYNTH_TOP=mtf_rz_filter SYNTH_CORES=2`` and
passed both times. The worst path of both runs is the slope product.

The coarse pass counts the prefix OR as 1-bit OR cells (17,282 OR bits after
the change against 6,530 before), which cost far less than the adder bits
they replace.

Kalman arithmetic
-----------------

Each engine runs two decoupled two-state filters with one update per layer.
Both views use the same update, on a slope ``x1`` and an intercept ``x2``
taken at the reference radius ``r_ref``, the radius of the fit's innermost
stub. A stub at radius ``r`` measures ``m = x2 + (r - r_ref) x1``, which in
the integer units below reads ``16 m = x2 + (r - r_ref) x1 / 2^16``:

- r-phi: ``m`` is the stub phi and ``x1 = -K (q/pT) / 2^12``, with q/pT in
  1/4096 column and ``K`` from the ``KF_KR`` register. The bend
  ``k r (q/pT)`` of ``phi = phi0 - k r (q/pT)`` is then ``r x1`` to within
  a constant, so both views have the plain radius as their slope.
- r-z: ``m`` is the stub z and ``x1`` is cot(theta).

We chose the intercept at ``r_ref`` because with the intercept at ``r = 0``
the covariance after the first stub has entries of the size of the seed
errors while the measured combination is known to the stub resolution, and
no 18-bit arithmetic keeps that difference. Scattering enters as extra
measurement variance: the scattering table value of the stub's layer and the
job's column is added to ``VAR_PHI`` or ``VAR_Z``. The covariance is updated
in the form

.. code-block:: text

   P' = (V P + D g g^T) / S,   D' = V D / S,   g = (1, -(r - r_ref) / 2^16)

where ``D`` is the determinant of ``P``, carried along as its own state. This
is the usual ``P - P h h^T P / S`` rewritten as a sum of two positive
semidefinite terms, so nothing cancels and small rounding margins keep every
update positive semidefinite.

Formats
~~~~~~~

All integers are two's complement unless marked unsigned. ``round(x, n)`` of
the Arithmetic section is extended to ``n <= 0`` as ``x * 2^-n``, and
``x >>> n`` for ``n < 0`` is ``x * 2^-n``. ``sat_w(x)`` clamps ``x`` to
``[-2^(w-1), 2^(w-1) - 1]``. The widths are the ``KALMAN FORMATS``
localparams of ``rtl/mtf_defs.vh``.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Quantity
     - Width
     - Unit
   * - ``x1`` r-phi
     - 24
     - ``-K (q/pT) / 2^12``, q/pT in 1/4096 column
   * - ``x1`` r-z
     - 24
     - cot(theta), LSB 2^-19
   * - ``x2``
     - 24
     - 1/16 phi LSB or 1/16 z LSB, at ``r_ref``
   * - ``P11``, ``P22``
     - 32 unsigned
     - ``x1^2`` and ``x2^2``
   * - ``Q12``
     - 32 unsigned
     - ``-P12``, in ``x1 x2``. The off-diagonal is never positive.
   * - ``D``
     - 17 + 8
     - float: unsigned mantissa and signed exponent (below)
   * - ``chi2``
     - 16 unsigned
     - LSB 2^-8, saturating at ``2^16 - 1``
   * - ``m``
     - 20 or 16
     - stub phi or z, phi LSB or z LSB
   * - ``r_ref``, ``r``
     - 16 unsigned
     - r LSB
   * - ``res``
     - 26
     - ``x2``
   * - ``v1``, ``v2``
     - 34
     - ``x1 x2`` and ``x2^2``
   * - ``V``
     - 28 unsigned
     - ``x2^2``
   * - ``S``
     - 34 unsigned
     - ``x2^2``
   * - ``y``
     - 17 unsigned
     - reciprocal mantissa, ``1/S = y * 2^-(L+17)``
   * - mantissas ``M``
     - 18
     - ``2^16 <= |M| < 2^17`` or zero
   * - gain products ``g``
     - 18
     - ``2^15 <= |g| <= 2^17 - 2`` or zero

``norm(X)`` splits an integer into a mantissa and an exponent. For ``X = 0``
it gives ``(0, 0)``. Otherwise ``k = bitlen(|X|) - 17`` and
``M = sign(X) * (|X| >>> k)``, truncated toward zero, so that
``X ~ M * 2^k``. A float ``N`` is a pair ``(f(N), e(N))`` with value
``f(N) * 2^e(N)``, the mantissa ``f(N)`` zero or in ``[2^16, 2^17)``. Three
float operations are used:

- ``fl(X)`` of an unsigned integer is ``norm(X)``.
- ``(f, e) * b`` for an unsigned integer ``b``: ``(f', k) = norm(f * b)``
  gives ``(f', e + k)``. Multiplying by ``2^n`` adds ``n`` to ``e``.
- ``(f, e) (+) (g, h)``: a zero operand gives the other one. Otherwise, with
  ``e >= h`` (swap if not), ``(f', k) = norm(f + (g >>> (e - h)))`` gives
  ``(f', e + k)``.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Format
   * - ``KF_KR``
     - Unsigned. Bend ``k r (q/pT)`` in 2^-32 phi LSB per r LSB, for q/pT
       of 1/4096 column, which is the scale of ``HT_KR``. The engine uses
       ``K = max(KF_KR, 4096)``.
   * - ``VAR_PHI[l]``, ``MS[l][c][0]``
     - Unsigned, phi LSB squared
   * - ``VAR_Z[l]``, ``MS[l][c][1]``
     - Unsigned, 8 z LSB squared (1/32 mm^2)

The variance of a stub on layer ``l`` in view ``v`` of a job with column
``c`` is ``V = Vr * 2^s`` with ``Vr = max(VAR + MS[l][c][v], 1)`` and
``s = 8`` for r-phi, ``s = 11`` for r-z.

Seed
~~~~

Before the first stub the state of a fit is set from the job, with ``c`` and
``b`` its column and bin and ``r_ref`` the radius of its innermost stub::

   r-phi:  x1 = round((31 - 2c) * K, 1)
           x2 = 65536 (b - 32) + 32768 + round(r_ref * x1, 16)
   r-z:    x1 = 128 * COT_job
           x2 = 16 * Z0_job + round(r_ref * x1, 16)
   both:   P11 = P22 = 2^31, Q12 = 0, D = (2^16, 46), chi2 = 0

The seed is the centre of the Hough cell (and the rz_filter line) moved to
``r_ref``. Its variances, 0.64 column in q/pT and 0.71 bin in phi for the toy
detector, 0.088 in cot(theta) and 181 mm in z, are loose enough that the
fit takes almost nothing from them.

Update
~~~~~~

A layer with a stub (``r``, and ``m`` its phi or z) updates each view in
this order::

   a   = max(r - r_ref, 0)
   A1  = round(a * P11, 16)        A2 = round(a * Q12, 16)        B = round(a * x1, 16)
   v1  = A1 - Q12                  v2 = P22 - A2                  res = 16 m - x2 - B
   C   = round(a * A1, 16)
   S   = C - 2 A2 + P22 + V
   (y, L) = recip(S)

   (M1, k1) = norm(v1)   (M2, k2) = norm(v2)   (Mr, kr) = norm(res)
   g1 = round(M1 * Mr, 17)   g2 = round(M2 * Mr, 17)   g3 = round(Mr * Mr, 17)
   x1'   = sat_24(x1 + round(g1 * y, L - k1 - kr))
   x2'   = sat_24(x2 + round(g2 * y, L - k2 - kr))
   chi2' = min(chi2 + round(g3 * y, L - 2 kr - 8), 2^16 - 1)

   E1  = D * a * 2^-16             E2 = E1 * a * 2^-16
   N11 = fl(P11) * Vr * 2^s (+) D
   N12 = fl(Q12) * Vr * 2^s (+) E1
   N22 = fl(P22) * Vr * 2^s (+) E2
   W   = D * Vr * 2^s
   q_ij = (f(N_ij) * y) >>> (L + 17 - e(N_ij))
   P11' = q_11 + (q_11 >>> 13) + 2
   P22' = q_22 + (q_22 >>> 13) + 2
   Q12' = max(q_12 - (q_12 >>> 13) - 1, 0)
   D'   = W * y * 2^-(L+17)

``a`` is clamped at zero so that the off-diagonal keeps its sign. It never
clamps with stubs ordered by radius. The quantities ``v1`` and ``v2`` are
``P h`` and ``S`` is ``h^T P h + V``, with ``h = (a / 2^16, 1)``. The state
moves by ``v res / S`` and the chi-square by ``res^2 / S``.

The truncations in ``N`` and the reciprocal together stay below
``2^-13.7`` of the exact ``N / S`` (relative). The margins therefore leave
``P11'`` and ``P22'`` at or above the exact ``(V P + D g g^T) / S`` and
``Q12'`` at or below it, for the computed ``S`` and ``D``. That matrix is
positive semidefinite for any ``S > 0`` and ``D >= 0``, so after every update
``P11 >= 2``, ``P22 >= 2``, ``Q12 >= 0`` and ``P11 P22 >= Q12^2``. ``P11``,
``P22`` and ``Q12`` stay below ``2^32`` without saturation, and
``S >= V - 3 > 0`` because ``P`` is positive semidefinite.

``D`` is carried from update to update and never recomputed from ``P``,
because ``P11 P22 - Q12^2`` cancels badly when slope and intercept are
strongly correlated.
The margins make the stored ``P`` slightly larger than the one ``D``
describes, so the covariance drifts low by up to about 0.5 % over six
updates against the exact filter, which moves the state by about 1 % of its
error.

With ``S >= V - 3`` and ``V >= 256`` an update raises ``D`` by at most 1/64
(about 1.2 % plus the rounding of the reciprocal, ``mutants/sby/M11_recip``
and ``mutants/sby/M11_step``, joined by hand). The input of an update has
been through at most five updates of its fit, so ``D`` stays below 1.081
times its seed ``2^62`` (``mutants/sby/M11_engine``). Up to 1.5 times the
seed, ``e(N) <= 46`` for every ``P`` of its format, and the left shift of
``f(N) * y`` by ``e(N) - L - 17`` is at most 29 bits for any ``S``, so it
never overflows the 64 bits of ``shift_clamp`` (``mutants/sby/M11``). The
premise ``S >= V - 3`` rests on the positive semidefinite ``P`` above, which
is asserted in simulation and not proven. The overflow clamp stays in the
RTL as a guard for a state outside that range, for example after a change of
the seed, a variance shift or a field width. It saturates ``q`` and the
covariance checker reports a range error, where a wrapped shift could leave
a small covariance that looks valid.

Reciprocal
~~~~~~~~~~

``recip(S)`` for ``S >= 1`` gives ``1/S ~ y * 2^-(L+17)``::

   L  = bitlen(S) - 1
   s  = S >>> (L - 16)                          (2^16 <= s < 2^17)
   y0 = RECIP_TABLE[s[15:8]]
   t  = s * y0
   d  = (t - 2^33) >>> 8                        (bits [25:8] of t, signed)
   y  = min((2^25 y0 + 2^24 - y0 * d) >>> 25, 2^17 - 1)

``RECIP_TABLE[i] = round(2^33 / (65664 + 256 i))`` (half up) holds 256
unsigned 17-bit entries from 130816 down to 65600. The table is within
``2^-9`` of ``2^33 / s``, so ``|t - 2^33| < 2^25`` and ``d`` fits in 18
bits. The Newton step ``y = y0 (2 - s y0 / 2^33)`` leaves an error below
``2^-15`` relative, most of it from truncating ``S`` to 17 bits.

Track fields
~~~~~~~~~~~~

After round 5 the state is converted to the track beat, with
``(yK, LK) = recip(K)``::

   QPT       = sat_17(round(x1_rphi * (-yK), LK + 6))
   PHI0      = sat_18(round(x2_rphi - round(r_ref * x1_rphi, 16), 4))
   COT       = sat_14(round(x1_rz, 7))
   Z0        = sat_14(round(x2_rz - round(r_ref * x1_rz, 16), 4))
   CHI2_RPHI = min(round(chi2_rphi, 5), 255)
   CHI2_RZ   = min(round(chi2_rz, 5), 255)

The engine rounds ``QPT`` at a fixed bit, because a shift by ``LK + 6``
after the sum would need a stage of its own before the result leaves the
engine. ``LK`` is between 12 and 17 for the range of ``K``, so the unit
passes ``-yK * 2^(17 - LK)`` (23 bits) to the engines, and each engine
rounds at bit 23, which gives the same field for every ``K``. The product
then takes four partial products, split at bit 17 of both operands. A field
saturates when the bits of its sum above the field differ from the field's
sign bit, so only that test and the clamp follow the sum.

The track's ``SAT`` bit is set when ``x1`` or ``x2`` of either view
saturated in any update, or when ``QPT``, ``PHI0``, ``COT`` or ``Z0``
saturated. A chi-square field at 255 is a large chi-square, not a numeric
failure, and does not set ``SAT``. ``LAYER_MASK``, ``STUB_REF`` and
``FIT_ID`` come from the job.

Wide build
~~~~~~~~~~

The wide build keeps the Kalman units of the default build: ``x1`` of r-phi
is still ``-K (q/pT) / 2^12`` with q/pT in 1/4096 column, and every format of
the table above keeps its width. A job's column ``c`` runs from 0 to 63, so
the seed, the scattering lookup, the variance and the ``QPT`` rounding
change as follows. Everything not listed is as in the default build.

The engine uses ``K = min(max(KF_KR, 4096), 196607)``. The register's legal
range is 0 to 196,607 (``KF_KR_MAX``), and regs refuses a larger write, so
the upper clamp matters only for a unit bench that drives ``cfg_kf_kr``
directly. The limit keeps the seed inside its 24-bit fields. The r-phi seed
``x2`` adds ``round(r_ref * x1, 16)`` to a bin offset of up to
``+-2,064,384``. With ``c`` at 0 or 63 and ``r_ref`` up to 65,535 the sum
stays inside 24 bits exactly for ``K <= 200,772``. In the default build
``|x1| <= 31 K / 2`` and every 18-bit ``K`` fits. At the limit ``x1`` has
room for plus or minus 42 columns during the updates. The toy detector's
``K`` is 72,095.

Seed, with ``b`` and ``r_ref`` as before::

   r-phi:  x1 = round((63 - 2c) * K, 1)
           x2 = 65536 (b - 32) + 32768 + round(r_ref * x1, 16)

The column term is ``N_COL - 1 - 2c`` at every size, 7 in the small wide
configuration. The product ``(63 - 2c) K`` stays below ``2^24`` for any
18-bit ``K``, so it keeps its 25 bits.

The scattering table holds 6 x 64 x 2 entries. In the engine's flat table
entry ``(l, c, v)`` is number ``(l N_COL + c) 2 + v`` of ``N_MS``, each 18
bits wide (``MS_ENTRY_W``). The r-phi entry uses all 18 bits and the r-z
entry its low 16. The variances of a stub are::

   Vr_phi = min(max(VAR_PHI[l] + MS[l][c][0], 1), 2^18 - 1)
   Vr_z   = max(VAR_Z[l] + MS[l][c][1][15:0], 1)

Both are carried in 18 bits (``KF_VR_W``). The upper clamp keeps
``fl(P) * Vr`` and ``f(D) * Vr`` at one 17 x 18 multiply each. It lies
37 % above the toy detector's largest r-phi sum, 191,023 for layer 5 in an
edge column. ``V = Vr * 2^s`` stays below ``2^26`` in r-phi and ``2^28`` in r-z,
inside its 28 bits.

Track fields::

   QPT = sat_17(round(x1_rphi * (-yK), LK + 7))

with an LSB of 1/1024 column, so the field covers plus or minus 64 columns.
The engine rounds at bit 24 instead of bit 23, with the same scaled ``-yK``.
A 1.5 GeV/c track at the array edge has ``|QPT|`` near 32,768 and its
``SAT`` clear. The other fields are those of the default build.

.. list-table:: Widths that change in the wide build
   :header-rows: 1
   :widths: 40 12 12 36

   * - Quantity
     - Default
     - Wide
     - Checked by
   * - Raw stub, link_rx to stub_fmt
     - 32
     - 39
     - format
   * - Bend, ``u``, bend window sum
     - 5, 15, 17
     - 7, 17, 19
     - analysis
   * - Column (formatted stub, candidate record, job)
     - 5
     - 6
     - format
   * - Seed column term ``N_COL - 1 - 2c``
     - 7
     - 8
     - analysis
   * - ``MS`` entry
     - 16
     - 18
     - analysis, table count
   * - ``Vr``, both views
     - 17
     - 18
     - analysis, table count
   * - ``fl(P) * Vr``, ``f(D) * Vr``
     - 34
     - 35
     - analysis
   * - ``QPT`` rounding bit in the engine
     - 23
     - 24
     - analysis

We checked the ranges by analysis over the full register and format ranges,
and the scattering entries by computing the toy detector's table at 64
columns with ``model/kf_tables.py``: 60 of the 384 r-phi entries exceed
65,535 and the largest is 190,971.

The error budget matters most at 1.5 GeV/c, where scattering and curvature
are largest. Scattering raises ``V`` up to about ``2^25.5`` in r-phi. ``S``
stays below ``2^34`` because ``P22 < 2^32``, and the bound on the rise of
``D`` needs only ``S >= V - 3`` and ``V >= 256``, so ``e(N) <= 46`` and the
shift bound of ``shift_clamp`` hold as in the default build. Curvature gives
``|x1|`` up to about 33 K, 2.4 million for the toy detector, against the
limit of 8.4 million, and a bend of about 19 bins at the outer layer, so
stub phi, ``x2`` and ``res`` stay well inside their widths. The coarser
``QPT`` LSB doubles the beat-field rounding to 0.29 LSB of 1/1024 column,
that is 0.58 of the default LSB, against a resolution of 27 default LSB
above 30 GeV/c and a far larger one at 1.5 GeV/c. These figures are from
analysis.

We measured the wide model against the double fit with the steps of ``make
accuracy`` under ``MTF_WIDE=1``: 10,000 toy muons from 1.5 to 100 GeV/c
without noise (``model/toysim.py --events 10000 --seed 11 --muons 1 --noise
0``, then ``model/compare.py --double``), and 10,000 muons from 1.5 to 2.6
GeV/c (``--seed 13 --pt-min 1.5 --pt-max 2.6``). The model is the reference
of ``unit/kf_wide``. The wide RTL has run the first sample (``make
fit-accuracy-wide``, 0 differences from the model) but not the 1.5 to
2.6 GeV/c one.

.. list-table:: Wide model against the double fit, in units of RMS(double - truth)
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Sample
     - ``QPT``
     - ``PHI0``
     - ``COT``
     - ``Z0``
   * - 1.5 to 100 GeV/c, RMS of (chip - double)
     - 0.0022
     - 0.0049
     - 0.0165
     - 0.0130
   * - same, mean
     - 0.0000
     - 0.0004
     - 0.0001
     - 0.0015
   * - 1.5 to 2.6 GeV/c, RMS of (chip - double)
     - 0.0017
     - 0.0038
     - 0.0159
     - 0.0128
   * - same, mean
     - 0.0000
     - 0.0003
     - 0.0001
     - 0.0013

In both samples every chi-square lies within 5 % or 0.5 of the double fit in
both views. The requirements' limits are 0.05 for the RMS and 0.01 for the
mean.

Pipeline
~~~~~~~~

Every step above is one 18 x 18 multiply, one add of at most 36 bits (a
rounding constant folded in), a normalization (leading-zero count and shift)
or a table read. A product of an 18-bit operand with a 33- to 35-bit
operand, rounded at ``n >= 18`` bits, is exact from two partial products
split at bit 17, summed with the rounding constant in the next stage. The
stub terms ``a``, ``Vr`` and the stub measurement do not depend on the state
and are prepared before the round. In the first update of a fit ``a`` is
zero, and the multiplier of ``a * x1`` forms ``round(r_ref * x1, 16)`` for
the seed ``x2`` instead. One schedule that fits the 16-slot ring, with both
views side by side:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - ``a * P11``, ``a * Q12``, ``a * x1`` partial products, ``fl`` of
       ``P11``, ``Q12``, ``P22``, ``f(D) * a``, ``f(D) * Vr``, ``16 m - x2``,
       ``P22 + V``
   * - 2
     - ``A1``, ``A2``, ``B``, the three ``fl(P) * Vr`` products, ``norm`` of
       ``E1`` and ``W``
   * - 3
     - ``v1``, ``v2``, ``res``, ``a * A1`` partial products, ``norm`` of the
       ``fl(P) * Vr`` products, ``f(E1) * a``
   * - 4
     - ``C``, ``P22 + V - 2 A2``, ``norm`` of ``v1``, ``v2``, ``res`` and
       ``E2``, align ``N11``
   * - 5
     - ``S``, mantissa products ``M1 Mr``, ``M2 Mr``, ``Mr Mr``, add ``N11``,
       align ``N12``, ``N22``
   * - 6
     - ``norm(S)``, round ``g1``, ``g2``, ``g3``, ``norm(N11)``, add
       ``N12``, ``N22``
   * - 7
     - table read, ``norm`` of ``N12``, ``N22``
   * - 8 to 10
     - Newton step (``t``, ``y0 * d``, ``y``)
   * - 11
     - ``g * y`` and ``f(N) * y``, ``f(W) * y``
   * - 12
     - shifts by the ``L``-dependent amounts, ``norm`` of ``f(W) * y``
   * - 13
     - ``x1'``, ``x2'``, ``chi2'`` with saturation, ``P'``, ``Q12'``, ``D'``
   * - 14
     - after the last round only: ``r_ref * x1`` and ``x1 * (-yK)``
       partial products, ``COT`` rounding, chi-square fields
   * - 15
     - sums and rounding of ``QPT``, ``PHI0`` and ``Z0``, saturation of the
       four fields into the engine's result registers
   * - 16
     - merge of the engine results into the unit's result register

The update of one engine is ``mtf_kf_update``. It holds the pipeline of the
shared values (valid, hit, ``a``, phi, z and the incoming saturation flag),
one reciprocal ``mtf_kf_recip`` per view and the output assembly, and it
instantiates the filter of one view, ``mtf_kf_view``, for r-phi and for r-z
with ``VAR_SHIFT`` as a parameter. The view is cut at its pipeline
registers into five stage modules, so that each can be laid out alone with
registered outputs:

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Module
     - Stages
     - Work
   * - ``mtf_kf_view_product``
     - 1, 2
     - ``a * P11`` and ``a * Q12`` and their sums ``A1``, ``A2``, ``fl(P) * Vr``,
       ``E1`` and ``W``
   * - ``mtf_kf_view_numerator``
     - 3, 4
     - ``v1``, ``v2`` and their ``norm``, ``C``, ``P22 + V - 2 A2``, ``E2``,
       align ``N11`` and ``N12``
   * - ``mtf_kf_view_residual``
     - 5 to 8
     - ``S`` to the reciprocal, ``N11``, ``N12``, ``N22``, ``B``, ``res``
       and its ``norm``, the x part entering
   * - ``mtf_kf_view_gain``
     - 9 to 11
     - ``g1``, ``g2``, ``g3``, the products with ``y`` and the shift amounts
   * - ``mtf_kf_view_state``
     - 12, 13
     - shifts and clamps, ``x1'``, ``x2'``, ``chi2'``, ``P'``, ``Q12'``,
       ``D'`` and the saturation flag

The float helpers (``norm``, alignment and the clamped shift) are in
``rtl/mtf_kf_update_func.vh``, which each stage module includes. The
saturation flag of a view is registered in ``mtf_kf_view_state``, and
``mtf_kf_update`` ORs the two flags with the delayed incoming flag.

Error budget
~~~~~~~~~~~~

We measured the errors on toy muons against a float64 fit of the same
model on the same stubs. Resolutions are those of the toy detector above
30 GeV/c, where they are smallest. Errors are RMS, in LSB of the beat field.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Source
     - ``QPT``
     - ``PHI0``
     - ``COT``
     - ``Z0``
   * - Kalman arithmetic (state rounding, 17-bit gains, covariance margins)
     - 0.06
     - 0.07
     - 0.013
     - 0.04
   * - Beat field rounding
     - 0.29
     - 0.29
     - 0.29
     - 0.29
   * - Stub phi rounding in stub_fmt (outside the fit)
     - 0.46
     - 0.32
     - 0
     - 0
   * - Resolution above 30 GeV/c
     - 27
     - 21
     - 17
     - 22

The covariance margins of ``2^-13`` per update and the chi-square LSB of
``2^-8`` change the chi-square by less than 1 %.
