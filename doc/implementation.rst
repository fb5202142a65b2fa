Martigny-TF implementation
==========================

The block is built for IHP SG13G2 with the stock OpenROAD flow, one clock of
80 MHz (12.5 ns) and a slow (1.08 V, 125 C) and a fast (1.32 V, -40 C)
corner. Every synthesis and layout run reads the one ``syn/config.mk`` and the
one ``syn/constraint.sdc``. The README holds the tables of results. This note
gives the method behind them and what each run left out.

Constraints
-----------

Every unit port is taken to be registered at its far end, in a neighbour on
the same clock. The neighbour gets 30 % of the period on each side, so every
unit input and output is timed against 3.75 ns. For hold, every unit and
piece takes one budget of 0.2 ns on both sides:

- an input changes no earlier than 0.2 ns after the clock
  (``set_input_delay -min 0.2``),
- an output stays stable for at least 0.2 ns after the clock
  (``set_output_delay -min -0.2``), so every output is checked for hold.

The figure covers the 0.23 ns at which the fastest flop of a neighbour
reached a unit input at the fast corner in the join of unit models. An
earlier constraint set the output minimum to +0.2 ns, which let an output
change 0.2 ns before the clock and checked no output for hold, and gave most
inputs 0.5 ns. The SRAM inputs of ``mtf_stub_fmt`` had their own exception
at 0.2 ns, which is now the rule.

- A piece laid out with its children as shells has a flop-to-port path on
  most of its outputs, and each one needs a hold buffer under this budget.
  ``mtf_kf_update`` had 2,032 hold endpoints after clock-tree synthesis,
  more than the repair's cap of 20 % of the instances, so
  ``syn/repair_cap.tcl`` raises the cap in the repairs after clock-tree
  synthesis and global routing to 100 % and runs a repair that reaches it
  again, up to four rounds.
- At the top the reset ports are timed as data inputs on the same budget,
  because a fall clears the synchronizers at once and reaches the gated
  ports (``m_axis_tvalid``, ``s_axis_tready``, ``pready``) and the flops of
  every unit within the cycle. OpenSTA does not search through a flop's
  clear arc by default, so ``syn/constraint.sdc`` sets
  ``sta_preset_clear_arcs_enabled`` for ``mtf_top``. A rise is checked for
  recovery and removal at the synchronizer flops. Inside a unit the reset
  is an ordinary synchronous input.
- The full-size layout of ``mtf_stub_buf`` times its ports against a
  virtual clock ``clk_io`` with a source latency of 0.8 ns
  (``MTF_IO_CLOCK_LATENCY`` in ``syn/config.mk``), and ``clk`` gets the same
  figure as ideal latency. In the top the flops on the far side of its ports
  sit at the end of a clock tree balanced with the unit's own, so they are
  clocked about as late as the unit's macros. The port delays stay as above.
  A network latency would be lost, because clock-tree synthesis marks every
  clock propagated, the virtual one too. Synthesis and every other unit and
  piece keep ``clk`` as the reference, with no latency.

Synthesis
---------

``make synth SYNTH_TOP=<unit>`` synthesizes one unit at full size and times
its data and reset pins at the slow corner before placement, without wire
parasitics. Cells and area are counted after the timing step has replaced
the synthesis buffers with its own repair.

The wide build is synthesized with ``WIDE=1`` (``make synth
SYNTH_TOP=<unit> WIDE=1``). It reads ``rtl/mtf_top_wide.f``, or
``rtl/mtf_top_wide_small.f`` with ``SYNTH_SIZE=small``, and builds in
``build/synth_wide/`` or ``build/synth_wide_small/``, so it never reuses a
netlist or model of the default build. ``syn/config.mk`` takes the defines
from the ``+define+`` lines of the list, and a run whose list and switch
disagree stops before the flow. The first log of every run begins with the
defines the flow used.

- ``mtf_ht`` and ``mtf_kf`` are joined from part netlists, because a flat run
  of either does not fit in 24 GB. ``mtf_kf`` was timed with its glue and
  engine 0 linked and the other seven engines as port shells, and its totals
  add eight times the engine.
- Of ``mtf_kf``, the glue holds 85,157 cells and each engine 216,684, which
  add up to the README row. The engine synthesized alone, the default column
  of the README's wide-build table, has 217,086 cells. The
  worst path runs inside engine 0, from its ``read_round_reg`` into the
  first product stage of the r-z update (+3.71 ns). The worst input path is
  ``s_job_tag[0]`` to ``owed_reg`` in the glue (+1.59 ns against the 3.75 ns
  input delay).
- The worst path of ``mtf_ht`` is in the readout's window block
  (``step_reg`` to ``build_shift_reg``), and that of ``mtf_rz_filter`` is the
  slope product.
- The ``mtf_track_sel`` row is from ``eee442f``, with the vertex path
  (175,974 cells and 31,983 flops). Before the vertex path, the unit was
  synthesized again after its unreached handoff path was removed, with one
  core (``SYNTH_CORES=1``) on a loaded machine in 29 minutes. That run lost
  3,556 cells and kept 26,399 flops, and its worst path ran from
  ``u_rank.step_reg`` to ``map_reg``.

The ``mtf_top`` line of the README table is the sum of the units. Its joined
netlist would hold about 3.5 million cells and does not fit in memory.

Timing between units
--------------------

Every unit run also writes a Liberty model of its port timing at both corners
(OpenSTA ``write_timing_model``). ``make synth SYNTH_TOP=mtf_top`` then times
the top glue with each unit as its model cell (``SYNTH_JOIN=models``), setup
at the slow corner and hold at both corners, with an ideal clock. Hold is
checked at the slow corner too, because the SRAM macros need more hold time
there. ``mtf_z0_hist`` is one of these units, so the glue is timed against
its model as well. The small join on ``eee442f``, with the vertex path,
passed with all eleven units.

A unit's model is written after two repairs of its netlist:

- the electrical repair of the timing step (``remove_buffers`` and
  ``repair_design -pre_placement``), which the unit's reports include,
- a hold repair (``repair_timing -hold``) with no margin against the minimum
  input delays of ``syn/constraint.sdc``, as the layout of every unit repairs
  hold at its inputs. The unit's reports are taken before it, and one more
  line gives the cells it added and the worst hold slack after it.

The electrical repair also builds the reset trees. ``repair_design
-pre_placement`` buffers every net above the maximum fanout of 8 that the
SG13G2 libraries give as their default, the reset nets included, so each
unit's reset pins (``rst_n``, ``frame_rst_n`` of ``mtf_out``, ``presetn`` of
``mtf_regs``) keep their setup and hold and their arcs to the gated ports in
the model, with the delay of a buffered tree. The timing step prints, for
each reset port, the loads left on its net and the worst setup and hold
paths to the unit's ports and to its flops.

``mtf_kf`` and ``mtf_ht`` are joined from the models of their parts (the
engine, and the array and readout). ``syn/join.tcl`` runs in OpenROAD, which
links a Liberty cell only through a LEF macro, so each part model is given a
macro with its pins and no geometry. The glue is repaired as above before it
is timed and its model written, so these two models come from repaired glue
too. At ``mtf_top`` the glue gets the electrical repair only, because the top
has no layout and its hold paths between units are what the join measures.

The join times the reset ports of the top too (see Constraints) and
reports them in five groups, each with setup and hold at both corners:

- the assertion from ``rst_n`` and ``presetn`` through the synchronizers'
  clear arcs and the ``dp_rst_n`` and ``frame_rst_n`` gates to the reset
  pins of every unit,
- the same assertion to the gated ports, through the units' arcs,
- the release at the synchronizer flops (recovery and removal),
- the synchronized release from those flops to the reset pins of every
  unit, with one line for each unit,
- the synchronized release to the gated ports.

A unit's reset pin stands for its tree and every flop behind it, because
the setup and hold of the pin in the model are those of its worst flop. A
negative slack or a group without paths fails the run.

A model leaves out:

- wires, since no unit is placed and the repairs see no parasitics,
- the clock tree, so no figure holds clock latency or skew between units,
- the 0.2 ns hold margin and the setup repair of the layout,
- the paths inside the unit, which are reduced to its port arcs.

The top has been timed at the small size only. The figures below are from
``make synth SYNTH_TOP=mtf_top SYNTH_SIZE=small`` on ``eee442f``, with the
vertex path and the port budget of ``syn/constraint.sdc``, and are those of
the README table. The watched pins (``SYNTH_WATCH``) give the rows for
single inputs.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Check
     - Worst slack
     - Path
   * - Setup, slow corner
     - +3.97 ns
     - ``u_rz_filter/m_job_tag[2]`` to ``u_kf/s_job_tag[2]``
   * - Setup into ``u_ht/cfg_r_nom``
     - +5.63 ns
     - from ``u_regs/cfg_r_nom[17]``
   * - Hold between units, fast corner
     - +0.73 ns
     - ``u_link_rx/m_raw_valid[0]`` to ``u_stub_fmt/s_raw_valid[0]``
   * - Hold between units, slow corner
     - +0.65 ns
     - ``u_link_rx/m_raw_valid[0]`` to ``u_stub_fmt/s_raw_valid[0]``
   * - Hold from a top input, fast and slow corner
     - +0.22 and +0.26 ns
     - ``s_axis_tdata[0]`` to ``u_link_rx/s_axis_tdata[0]``
   * - Hold into ``u_stub_fmt/geo_wdata``, fast and slow corner
     - +0.97 and +1.08 ns
     - from ``u_regs/geo_wdata[0]``

- Before the glue was repaired, the model of ``mtf_kf`` gave -6.37 ns on
  ``s_job_valid[0]``. That pin drove the select of the arrival mux without a
  buffer and presented 1.70 pF, so the path read as logic at both ends. With
  the glue repaired it had +5.46 ns in the earlier small join, made before
  the vertex path and the 0.2 ns port budget.
- The worst input of the ``mtf_kf`` glue is ``s_job_tag[1]``, with +1.21 ns
  against the assumed 3.75 ns in its join (``make
  build/synth_small/mtf_kf/model_slow.lib SYNTH_SIZE=small``).
- The SRAM address and data pins of ``mtf_stub_fmt`` are fed from its inputs
  (the module field of ``s_raw_stub``, ``geo_addr`` and ``geo_wdata``)
  through muxes only, and the SRAMs need more hold time at the slow corner.
  With the earlier 0.5 ns minimum input delay, the unit's hold repair left
  14 of these inputs -0.04 to -0.23 ns short at the slow corner in the
  join, because the flops of ``mtf_link_rx`` and ``mtf_regs`` reach them
  from 0.23 ns. Every input now has a minimum delay of 0.2 ns, and the join
  meets hold at both corners.
- The worst hold slack between units is +0.65 ns at the slow corner and
  +0.73 ns at the fast corner with an ideal clock, so the skew between the
  clock trees of two units must stay below that. No clock tree of the top
  has been built.
- In the earlier small join no unit input had logic at both ends of its
  worst path (3,024 part input pins). The small join with the reset paths
  below found 19 of 3,413, 14 of them configuration outputs of
  ``mtf_regs`` (such as ``cfg_ht_kr``). All 19 leave their unit 1.00 to
  1.11 ns after the clock, just over the limit of 1.0 ns, and the worst of
  them has +5.39 ns.

The reset paths of the small join, from ``make synth SYNTH_TOP=mtf_top
SYNTH_SIZE=small`` with the reset ports timed, are below. The release
reaches the reset pins of all eleven units, with +9.93 ns or more for setup
and +0.23 ns or more for hold.

.. list-table::
   :header-rows: 1
   :widths: 26 16 16 42

   * - Group
     - Setup, slow / fast
     - Hold, fast / slow
     - Worst path
   * - Assertion to unit reset pins
     - +6.26 / +7.71 ns
     - +0.49 / +0.89 ns
     - setup ``presetn`` to ``u_out/rst_n``, hold ``rst_n`` to
       ``u_out/frame_rst_n``
   * - Assertion to the gated ports
     - +3.92 / +4.47 ns
     - +0.36 / +0.76 ns
     - setup ``presetn`` to ``m_axis_tvalid``, hold ``rst_n`` to
       ``s_axis_tready[0]`` (fast) and ``presetn`` to ``pready`` (slow)
   * - Recovery and removal at the synchronizers
     - +8.52 / +8.66 ns
     - +0.27 / +0.39 ns
     - ``rst_n`` to the first flop of ``u_dp_reset_sync``
   * - Release to unit reset pins
     - +9.93 / +11.42 ns
     - +0.23 / +0.55 ns
     - setup from ``u_reg_reset_sync`` to ``u_out/rst_n``, hold from
       ``u_dp_reset_sync`` to ``u_out/frame_rst_n``
   * - Release to the gated ports
     - +7.70 / +8.21 ns
     - +0.11 / +0.43 ns
     - setup from ``u_reg_reset_sync`` to ``m_axis_tvalid``, hold from
       ``u_dp_reset_sync`` to ``s_axis_tready[0]`` (fast) and from
       ``u_reg_reset_sync`` to ``pready`` (slow)

- The release to ``s_axis_tready`` has the smallest hold slack of the join,
  +0.11 ns with an ideal clock against the 0.2 ns for which an output must
  stay stable.
- The trees are built by the electrical repair without placement, so their
  delays hold no wire.
- The full-size join has not been run with the reset ports timed, so no
  reset tree of a full-size unit has been timed.

Inside ``mtf_kf`` each engine takes ``start`` from its own flop
(``eng_start_reg``), loaded with the decoded start of the next cycle, so the
engine boundary has logic on the engine side only. At the small size there
is one engine pair and the pair compare folds to a constant, so the start
pin came straight from a flop with the earlier lane and pair registers too.
The earlier small join gave +4.19 ns on it with the glue repaired (``make
build/synth_small/mtf_kf/model_slow.lib SYNTH_SIZE=small``).

The full-size model of ``mtf_kf_engine`` is built by ``make
build/synth/mtf_kf_engine/model_slow.lib``. In its last run, made before the
engine result path change below, the netlist held 216,873 cells, and the
run took 32 minutes on one core (23 minutes of synthesis, with a
peak of 1.3 GB). Joined with eight such engines (``make
build/synth/mtf_kf/model_slow.lib``, 31 minutes on one core), the worst
path at an engine pin was the start, with +4.33 ns from
``eng_start_reg[0]``. The same join with the earlier lane and pair registers
gave +3.79 ns from ``st_pair_reg[0]`` through the pair compare to the start
of engine 2.

The full-size join also had -256.73 ns from ``pend_rd_reg`` into
``u_prep1`` inside the glue, before the join repaired it. The join has not
been run at full size since, so there is no full-size ``mtf_kf`` model fit
for timing the top. The only other full-size models are those of ``mtf_regs`` and
``mtf_ht_readout``, and a two-cell netlist of them gave +6.00 ns on
``cfg_r_nom``. We have not built the full-size models of the other units,
because synthesis of the larger units takes hours each.

The result output of an engine (``res_data``) now leaves its second format
register with no logic after it. The unit passes ``-yK`` scaled so that every
engine rounds ``QPT`` at one fixed bit (``doc/architecture.rst``, Track
fields), so the q/pT shift by ``qpt_shift`` and the field saturation no
longer follow that register. Before the change the result had logic on both
sides of the piece boundary, and the engine's own run gave +2.24 ns on
``qpt_shift`` to ``res_data`` against the assumed delays at full size. The
join did not list that path, because its endpoint is a glue flop, not a part
pin. The ``mtf_kf`` row of the README synthesis table, the engine of its
wide-build table and the ``mtf_kf_engine`` layout come from runs made after
the change. The full-size engine model and join above predate it.

Layout
------

``make pnr`` lays out each unit at the small size (``MTF_SMALL``). The small
top is far past what routes here, because its two Kalman engines hold most of
its cells. A unit passes when every net is routed, the router leaves no DRC
violation and no setup or hold slack is negative at either corner
(``syn/check_layout.py``). The check reports slew and capacitance
violations but does not count them.

With ``WIDE=1`` the units are laid out from ``rtl/mtf_top_wide_small.f``
(eight q/pT columns) in ``build/pnr_wide/``, with the same settings as the
default build. Synthesis gives the small wide ``mtf_ht`` 18,621 cells and
2,198 flops, against 12,641 and 1,637 for the default one (``make
pnr/mtf_ht PNR_STAGE=synth WIDE=1``, and without ``WIDE=1``). The wide
``mtf_ht`` layout (``make pnr/mtf_ht WIDE=1``) has been started and was
stopped in detailed routing, with the figures in the README's known issues.
No wide layout has passed.

``mtf_z0_hist`` keeps its 128 bins at the small size. ABC sizes and
buffers the logic between the flops against the wire-load model that the
typical library selects by area. The unit's logic maps to 462,000 um^2 before
buffering, which selects the "100k" model (44 fF on a net with one sink,
267 fF on a net with five), and buffering under it added 57,357 buffers to
44,578 gates, for 109,240 cells in all. Synthesis of this unit reads a copy
of the library without the area selection (``syn/config.mk``), so ABC falls
back to the library's default model "1k" (2 fF and 12 fF). It then gives
55,701 cells, 7,186 flops and 3,936 buffers (``make pnr/mtf_z0_hist
PNR_STAGE=synth``). In the layout, global routing gave 53 um of wire per
net, about 9 fF at the platform's wire capacitance, so the default model is
the closer estimate. The layout steps read the slow and fast libraries,
which are not changed.

The other units keep the area selection, because the change would alter
every netlist in the layout table. We have not checked which model each of
them gets. ABC sees the logic between the flops only, and above
1,270,080 um^2 of it the library selects "500k", whose 382 fF on a net with
one sink is more than the 0.3 pF limit of the library. The larger full-size
units of the synthesis table are likely to be past that point, so their
cell counts probably hold many such buffers. This has not been measured.

- Antenna diodes are added with a 30 % ratio margin after global routing
  (``syn/antenna.tcl``). Without the margin the router's own antenna repair
  sent ``mtf_track_sel`` back to detailed routing round after round.
- ``mtf_ht`` is placed at a utilization of 28 % and a density of 0.48. At the
  common 35 % and 0.60 its detailed routing still had 2,875 violations after
  three passes.
- The pieces of ``mtf_rz_filter`` and ``mtf_kf`` take the same 28 % and
  0.48. At 35 % and 0.60 the routing of ``mtf_rz_seed`` still had 2,523
  violations after three passes, and at the lower density it reached none
  in its fifth.
- The platform's global-routing setup leaves 95 % of every layer to the
  router, which then keeps nearly all wires of a datapath piece on Metal2
  and Metal3 (``mtf_kf_view_state`` 23 % of Metal2 and 1.4 % of Metal4,
  ``mtf_rz_filter`` 21 % and 2.1 %). Their first layouts were stopped in
  detailed routing with 18,927 and 33,346 violations after one pass, nearly
  all Metal2 shorts and spacing faults. The pieces now route with 40 % of
  Metal2, 60 % of Metal3 and 80 % of the layers above
  (``syn/fastroute.tcl``), first given to the view stages alone.
  ``mtf_kf_view_numerator`` routed with it in 63 minutes, with 1,354
  violations part way through its first pass, and ``mtf_kf_view_product``
  without it in 144 minutes, from 4,723 violations after its first pass.
  With it the second runs of ``mtf_kf_view_state`` and ``mtf_rz_filter``
  started detailed routing from 7,759 and 12,318 violations and passed in
  32 and 59 minutes.
- A parent laid out with its children as shells has a port on every child
  pin (``mtf_kf_update`` 7,182, ``mtf_rz_filter`` 5,117), so its pins go on
  Metal3 and Metal5 across and Metal2 and Metal4 up. ``mtf_kf_update`` is
  the wiring between its stages, so its 1,200 um die is set by its ports.
  Its hold paths run from ports straight into the first pipeline flops, and
  with the common 0.2 ns hold margin the repair after clock-tree synthesis
  stopped at its buffer cap with every slack already above +0.118 ns, so
  its margin is 0.1 ns.
- ``mtf_stub_fmt`` is the one unit with SRAM macros at this size. Its eight
  64x64 tiles sit in rows of two whose pin edges face two logic bands
  (``syn/macro_rows.tcl``), with a blockage over each row, pins beside the
  bands and TopMetal1 open for signals. No x position puts every Metal2 pin of
  the tile on a Metal2 track, because the pins do not follow the 0.42 um
  pitch. The script takes the offset past a track that puts a track through
  the most signal pins, 0.25 um and 225 of 342 for this tile, and places
  the tiles through the database, because ``place_macro`` moves a tile
  until one pin is centred on a track. That placement, with a 0.2 ns
  minimum input delay, was stopped in detailed routing after 27 iterations,
  still at 115 violations, all shorts and spacing faults on Metal4, Metal5
  and TopMetal1 over the tile rows. The earlier passing layout had the tiles
  where ``place_macro`` put them, 0.36 um past a track (217 pins), so
  ``mtf_stub_fmt`` sets ``MTF_PLACE_MACRO = 1`` and the script places its
  tiles that way again, now under the common port budget.
- At full size ``mtf_stub_buf`` has a floorplan of its own. Each lane's five
  256x16 tiles form one row, and the twelve rows face in pairs across six
  logic bands, so the slot counts and write address of a lane sit between
  its tiles and the pins of its stubs. With the macros stacked in one column
  the clock tree served them apart from their logic, and hold missed by
  0.835 ns at the fast corner after clock-tree synthesis.

A layout that the router leaves with a few violations can be mended by an
ECO (``make pnr_eco/<unit>``). ``syn/eco_reroute.tcl`` removes the wires of
the nets named in the router's last DRC report and runs the detailed router
again on the flow's routed database, with the flow's settings and the guides
of global routing. The flow's steps after detailed routing and the layout
check then run as in ``make pnr``, and ``PNR_ECO_MARGIN`` (um) adds the nets
with wires that close to a violation on its layer.

The floorplan of ``mtf_stub_buf`` at full size was checked up to the end of
the floorplan step (``make pnr/mtf_stub_buf PNR_SIZE=full PNR_STAGE=floorplan``),
with a script that read the database. It was then run through clock-tree
synthesis (``make pnr/mtf_stub_buf PNR_SIZE=full PNR_STAGE=cts``), which
stopped when hold repair reached its buffer cap. Before repair the worst
hold was -2.28 ns, with 1,555 endpoints below the 0.2 ns hold margin.
After 3,838 hold buffers the repair log still showed -0.008 ns. The worst
endpoint at every step of the log was a macro data pin (``A_DIN``), fed
straight from the ``s_fs_stub`` inputs, which the input constraint of that
run launched 0.5 ns after an ideal clock while the macros saw the whole
clock tree. That was the earlier port budget, and ``syn/constraint.sdc`` now
uses 0.2 ns. The
log does not list the other endpoints, so the address pins were not checked
one by one. Routing has not been run.

A write register in front of the macro ports was tried in RTL and not kept.
Synthesized at full size (``make synth SYNTH_TOP=mtf_stub_buf``), it moved
the ideal-clock hold miss from the inputs to the register (-0.175 ns at
``A_DIN``, -0.149 ns at ``A_ADDR``, 1,578 endpoints below zero against 116),
and under the same 0.5 ns budget the register's own inputs would still
have been launched after an ideal clock while their flops see the clock
tree. The cause is the input
constraint, which gave the launching unit no clock insertion delay. The
-0.083 ns that synthesis showed into a macro address pin is on the read
address (``B_ADDR``) from ``read_slot_reg``, a path inside the unit.

The ports are now timed against the 0.8 ns clock of the constraints above.
The figure is a budget for the insertion delay of the top clock tree at the
unit's ports. The unit's own tree must reach macros up to the far corner of
a 2,260 x 2,960 um die, and a top tree balanced with it clocks the
neighbouring flops about as late. The clock-tree run must report at least
0.8 ns of latency at the macro clock pins at the fast corner, or the budget
is too high.

One figure serves both corners. Input hold and output setup are therefore
checked pessimistically, and input setup and output hold optimistically, by
the tree's latency above 0.8 ns. Before clock-tree synthesis every slack is
the one of a zero latency, because ``clk`` is delayed by the same figure.
With this constraint the run to clock-tree synthesis (``make pnr/mtf_stub_buf
PNR_SIZE=full PNR_STAGE=cts``, 8 minutes) meets hold. Hold repair found
1,177 endpoints below the 0.2 ns margin, worst -1.49 ns at a macro data
pin, and met the margin with 1,892 buffers, under its cap. The flow's
report after clock-tree synthesis (``4_cts_final.rpt``) gives:

- worst hold slack +0.20 ns at the fast corner (``bank_tag_reg``, inside
  the unit),
- worst output hold slack +0.48 ns (``m_rp_valid``),
- worst setup slack +0.95 ns at the slow corner (a macro to ``m_rp_stub``),
- clock latency 1.41 ns to 2.36 ns at the slow corner, the latest at a
  macro clock pin.

At the fast corner the latency runs from 0.76 ns at the nearest flop to
1.64 ns at the far macros, above the 0.8 ns budget at every macro, and the
worst hold slack from an input is +0.33 ns (``s_fs_stub`` to ``A_DIN``).
These two figures were read with ``report_clock_latency`` and
``report_checks`` on the database of that run, commands that the committed
scripts do not hold. Placement after clock-tree
synthesis, routing and the sign-off checks have not been run at full size.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Die and core
     - 2,260 x 2,960 um, core 20 um inside
   * - Tiles
     - 60 in 12 rows of 5, one lane per row, all inside the core, none
       overlapping
   * - Gaps
     - 23.6 um between tiles of a row, 10 um between rows back to back
   * - Logic band
     - 199 um between facing pin edges, 159 um clear of the row blockages
   * - Pins on tracks
     - Metal3 through the middle of all 212 signal pins of a tile, Metal2
       through 143 of them (0.01 um past a track)
   * - Ports
     - 2,171, placed later beside the bands on Metal3 and Metal5. The clock
       is held on the left edge at 1,630 to 1,670 um
       (``syn/stub_buf_pins.tcl``).

- The power grid step warns 224 times that it found no room for a Metal1 to
  TopMetal1 via under the last TopMetal1 stripe on the right (x 2,226.7 um),
  where the stripe runs past the tiles' power halo. The rails there lie
  beside the rows under the row blockages and hold no cells.
- The router's pin access was not run on this floorplan. ``pin_access`` on
  the floorplan database stopped with a segmentation fault while it read the
  pins above the top routing layer.

The README table gives the result of every run on the current port budget,
with the commit whose RTL and scripts it used. Its times are wall times on
the shared machine, with three layouts, a full-size synthesis and other
builds running. The runs on commit ``419467d`` used a ``syn/repair_cap.tcl``
that gave up where a hold repair reached its buffer cap. They passed, so no
repair reached the cap, and the later script with its repair rounds would
have made the same layout. ``mtf_kf_layer_ram`` ran on a tree that differed
from ``419467d`` only in the ``mtf_kf_update`` block of ``syn/config.mk``.
Commits ``d5db7ac`` and ``b5bf403`` differ in the default build's RTL only
in ``mtf_track_sel``, ``mtf_out``, ``mtf_regs`` and the new ``mtf_z0_hist``,
which ran on ``b5bf403``, and in generate branches that only the wide build
takes. Their layout scripts differ only in the ``WIDE`` switch and in the
core of ``mtf_rz_filter``, which stopped in global routing with congestion
(GRT-0116) at 28 % utilization and passed at 22 %. ``mtf_kf`` stopped the
same way at both. The layouts made on the earlier budget are not carried
over.

Commit ``eee442f`` gives ``mtf_kf`` a 1,500 x 1,500 um die at a placement
density of 0.30, because at 22 % the placer still packed its glue to the
piece density of 0.48, and it gives ``mtf_stub_fmt`` a 60 % antenna margin
after global routing. ``mtf_kf`` then routed without a violation but
missed setup by 0.61 ns. Its hold repair had put ten delay cells on a path
from a port of the reciprocal shell, because the ports are timed against
the ideal clock while the glue's flops see a tree of 1.2 to 1.5 ns. The
stopped detailed routes of that commit were resumed from their global
routes with the same scripts. The figures are in the README's known
issues.

``mtf_stub_fmt`` and ``mtf_regs`` were laid out again on ``b51c503`` and
``mtf_link_rx`` on ``7ac0f27``, after their last RTL changes, with the
scripts of those commits. ``mtf_stub_fmt`` ended its detailed route with 2
spacing violations on TopMetal1 over the tiles, and so did a second run
with ``OR_SEED=7``. The ECO above cleared them in 35 router iterations.

Units in pieces
~~~~~~~~~~~~~~~

``mtf_rz_filter`` (about 152,000 cells at the small size) and ``mtf_kf`` (two
engines of about 217,000) are laid out along their module hierarchy, in
pieces of at most about 45,000 cells. A piece is one module laid out alone.
The instances of its children (``PNR_SHELLS.<piece>``) are removed by
``syn/shells.tcl``, which turns the nets on their pins into ports, so the
paths into a child are timed against the port delays of the SDC.

The children are elaborated in full and keep their hierarchy while the rest
of the piece is flattened. They are not read as black boxes (the flow's
``SYNTH_BLACKBOXES``), because slang declares a black box once, with the
port widths of one of its instances. That is harmless for a module whose
ports do not depend on its parameters, but it cut the buses of every
``mtf_ram_1r1w`` in the engine to the 87 bits of the first one. The earlier
black-box script and this one give the same cell counts for ``mtf_kf``,
``mtf_kf_update`` and ``mtf_kf_engine`` with only its update as a shell
(``make pnr/<piece> PNR_STAGE=synth``). For ``mtf_rz_filter`` they give the
same RTLIL apart from the numbers in internal cell names, and 24,553 cells
after synthesis instead of 24,804.

A piece can also be a module with other parameters than its defaults.
``PNR_DESIGN.<piece>`` names the module and ``PNR_PARAMS.<piece>`` the
overrides, which the flow passes to slang as top parameters. The flow knows
the run by the piece's name, so every parameter set has its own build folder
and reports.

- The Kalman update was split into ``mtf_kf_update`` (shared pipeline and
  output), ``mtf_kf_view`` (one view, wiring only) and five stage modules,
  each bounded by pipeline registers. ``mtf_kf_view`` has no cells of its
  own, so it stays inside the ``mtf_kf_update`` piece.
- The product and numerator stages take ``VAR_SHIFT``, and their r-z copies
  are the pieces ``mtf_kf_view_product_rz`` and
  ``mtf_kf_view_numerator_rz``, built with ``KF_VAR_SHIFT_RZ`` as read from
  ``rtl/mtf_defs.vh``.
- The four flop RAMs of the engine are shells of the engine and pieces of
  their own (``mtf_kf_layer_ram``, ``mtf_kf_meta_ram``, ``mtf_kf_p_ram`` and
  ``mtf_kf_x_ram``), at the RAM wrapper, where the full-size design has its
  SRAM macros. With the RAMs inside, the engine piece had 80,815 cells after
  synthesis, and 40,014 of them were ``sg13g2_buf_1`` that ABC had put on
  nearly every flop's D and Q pin (most of the 8,988 flops are RAM words) and
  in chains behind them. We have not found why. The RAMs synthesized alone
  carry almost none (486 in the largest), so the engine and its four RAMs
  came to 45,832 cells, 13,441 of them in the engine. That run predates the
  engine result path change, after which the engine piece has 13,339 cells
  (README piece table).
- The flow's ``REMOVE_ABC_BUFFERS`` was not used. It is deprecated, and it
  only removes the buffers at the floorplan, so the synthesized netlist
  would still hold them.
- The ``WIDTH`` and ``DEPTH`` of each RAM piece are read from the engine
  when the run starts. The ``Makefile`` elaborates ``mtf_kf_engine`` with
  slang at ``PNR_SIZE`` and takes the parameters of the piece's instance
  (``u_p_ram`` for ``mtf_kf_p_ram``), so the pieces follow
  ``rtl/mtf_defs.vh``. At the small size they are 87, 40, 242 and 129 bits
  of 16 words, the values that were written in by hand before.
- The floorplan adds one tie cell for every flop whose reset pin is tied
  off, so a piece has more instances there than cells after synthesis.

Gate level
----------

``make gate`` runs the small top in Icarus from unknown flop values on a
netlist joined from unit netlists, after the synthesis buffers have been
mapped to plain connections in Yosys. The benches and their results are in
the gate-level section of ``doc/verification.rst``.

``mtf_z0_hist`` is one of the unit netlists (``GATE_PARTS.mtf_top``). Before
it was listed there it was synthesized inside the top glue, so the joined
netlist held it then too. In the last ``make gate GATE_CORES=1``, made
before ``syn/config.mk`` gave the small ``mtf_z0_hist`` the library's
default wire-load model (see Layout), it synthesized alone to 109,240 cells
in 140 s at one core. Of these, 57,475 were buffers and delay cells and
7,186 flops, and it has no SRAM macro. The top glue was left with 9 cells,
4 of them flops. ``make gate`` has not been run since that change.

``make gate`` with ``WIDE=1`` stops, because the benches are for the default
build.
