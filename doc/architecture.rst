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
candidates and 2 engines.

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
     - At close: tag, reference IDs and the status code of every lane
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
     - Event record at ``S_F + T_CLOSE``: tag, IDs, lane status, stub counts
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
   * - Lane status final, stub counts committed, record to out
     - ``T_CLOSE``
     - 30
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
   * - Output header (``S + D_OUT`` at the port, ``D_OUT = 274``)
     - ``D_OUT_F``
     - 266
   * - Last track, with ``tready`` high
     -
     - 290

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
     - 215 to 300, longer under a stall
     - 3
   * - Event record in out
     - 30 to the trailer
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
   inc = round(r * HT_KR, 16)                       (16 bits, 1/16 phi LSB)
   u   = bend * BSCALE                              (1/64 column)
   lo  = (1024 + u - BEND_WIN[l]) >>> 6
   hi  = (1024 + u + BEND_WIN[l]) >>> 6
   col_lo = max(lo, 0),  col_hi = min(hi, 31),  win_valid = col_lo <= col_hi

``l`` is the lane's layer. The overlap flag is set when either ``OVERLAP`` bit
of the entry is set. The toy detector chooses tables for which phi and z never
wrap.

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
``inc_l = round(R_NOM[l] * HT_KR, 16)`` and ``M = COLLECT_MARGIN``, in 1/16 phi
LSB::

   lo_l = j * 65536 - 2^21 - (c - 15) * inc_l - M
   hi_l = (j + 1) * 65536 - 2^21 - 1 - (c - 16) * inc_l + M

These are the phi values whose phi0 lies in bin ``j`` somewhere in column
``c``, for a stub at the nominal radius.

Stub collection
~~~~~~~~~~~~~~~

A replayed stub on lane ``i`` (layer ``l = i / 2``) matches a candidate when
``lo_l <= 16 * phi <= hi_l``, ``win_valid`` and ``col_lo <= c <= col_hi``.
Matches are appended to the candidate's list for layer ``l`` in replay order:
slot first, and within a slot the lower lane first. A list keeps its first 4
stubs. Every further match is refused and counted (``LIST_FULL``). A list
stub carries ``{lane - 2l, slot}``, phi, r and z.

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
     - 12 lanes x 3 banks x 32 x 90 b, RAM
     - 104 kbit
   * - Hough array
     - 2 pages x 2,048 x 12 b lane masks, flops
     - 49 kbit
   * - Candidate registers in stub_collect
     - 24 candidates with windows
     - about 8 kbit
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

The deskew FIFO is 24 deep instead of 16, because a lane may lead the lane
that locked the slot timer by up to 8 cycles and then waits up to 17 cycles
for the release.

Kalman arithmetic
-----------------
