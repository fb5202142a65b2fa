# Martigny-TF

Martigny-TF is a level-1 track finder and fitter for one phi sector of a
six-layer barrel silicon tracker. It takes twelve 64-bit stub lanes, finds
track candidates in a 32 x 64 Hough-transform array, fits them with eight
Kalman-filter engines and sends up to 24 fitted helix tracks per event on a
128-bit stream. It accepts one event every 36 cycles at 80 MHz and sends
each event's header a fixed 274 cycles after the event's slot start.

```
 s_axis x12 ──► link_rx ──► stub_fmt ──┬──► stub_buf ─────── replay ──┐
 (64 b lanes)   slot timer   geometry  │    3 banks/lane               ▼
                deskew, CRC  16 banks  └──► ht_array ──► ht_readout ──► stub_collect
                                            2 pages      24 ranked      12 x 24 compares
                                                                          │
 m_axis ◄── out ◄── track_sel ◄── kf (8 engines, calendar dispatch) ◄── rz_filter
 (128 b)    fixed   chi2, dups,    r-phi and r-z two-state filters      seeds, windows
            latency ownership, pT

 APB4 ──► regs: configuration, geometry and scattering tables, counters, status, irq
```

The design is hand-written Verilog-2005 in `rtl/` (file list
`rtl/mtf_top.f`), with assertions in bound SystemVerilog checkers in
`dv/checkers/`. The ports, formats and registers are specified in
`doc/interface.rst`, the units, schedule and arithmetic in
`doc/architecture.rst`, and the tests in `doc/verification.rst`. Software sees
the block through `sw/mtf_regs.h`.

## Features

- Twelve AXI4-Stream lanes that never stall, a 36-cycle slot timer locked by
  the first header, header windows of plus or minus 8 cycles, majority event
  and bunch IDs, CRC-16 (CCITT polynomial), and every lane error turned into a
  flagged empty lane.
- Geometry lookup from 16 lane-owned banks of 64 entries, conversion to
  sector-local phi, r and z, and a bend window in q/pT.
- Triple-buffered stub store, a double-buffered 32 x 64 Hough array of 12-bit
  lane masks voted by running sums, and a readout that ranks every kept cell
  into 24 candidates.
- Stub collection with lists of 4 stubs per layer, an r-z filter that keeps
  two combinations per candidate, and eight Kalman engines started on a fixed
  calendar, so 48 six-layer fits every 36 cycles start with no loss.
- Track selection with a chi-square cut, pairwise duplicate removal, phi0
  ownership and a pT sort, and an output with a fixed header time,
  truncation under back-pressure and an abort trailer after a reset.
- APB4 register file with table windows, counters, W1C status and an
  interrupt.
- A small configuration (`MTF_SMALL`, file list `rtl/mtf_top_small.f`) of
  2 lanes, one per layer, a 4 x 8 array, 4 candidates and 2 engines, which
  runs the whole chain for the proofs and the layout.
- A bound assertion on every two-port RAM that no read and write of one
  address fall in the same cycle.
- A NumPy toy detector (`model/toysim.py`), a bit-accurate transaction-level
  model (`model/mtf_model.py`) and a double-precision Kalman fit for
  comparison (`model/compare.py`).

## Use

```
python3 model/toysim.py --events 2000 --seed 11 --muons 1 --noise 300 --out build/mu.hex
make test CASE=fit_accuracy STIM=build/mu.hex
python3 model/compare.py build/mu.hex build/mu_tracks.out --double --print-misses
make formal
```

The test command that CI runs is `.ci/run`. It checks the tools (Verilator
with `verilator_coverage`, slang, Yosys with `read_slang`, Python 3 with
NumPy), installs ccache if it can, runs `make lint`, `make test`, `make elab`
and `make coverage`, and prints `N passed, N failed`. Its last run on a clean
clone printed `69 passed, 0 failed`, with one known failure, in 4.5 minutes on
8 cores. An earlier run pinned to two cores (`taskset -c 0,1`), which also
ran the formal proofs and shared the machine with other heavy jobs, took
45 minutes. The two-core run was not repeated for this tree. Known failures print
`KNOWN-FAIL` and are listed below.

`make formal` and `make mutants` are not run by `.ci/run`, because each takes
over an hour on this machine (see the known issues). The other targets
outside CI are `make accuracy`, `make synth`, `make pnr` and `make gate`.

## Measured results

All figures below were measured in this tree. Targets are the
requirements'.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| RTL output against the bit-accurate model, 10,000 single muons, 3 to 100 GeV/c | 0 differences in 10,000 frames | exact | `make test CASE=fit_accuracy STIM=<toysim --events 10000 --seed 11 --noise 0>` |
| RMS of (chip - double fit) / RMS of (double fit - truth): q/pT, phi0, cot(theta), z0 | 0.0033, 0.0084, 0.0171, 0.0133 | at most 0.05 | same run, `model/compare.py --double` |
| Mean of (chip - double fit) / RMS of (double fit - truth), same order | 0.0001, 0.0007, 0.0002, 0.0014 | at most 0.01 | same run |
| Chi-square within 5 % or 0.5 of the double fit, both views | 100 % of 10,003 fits | at least 99 % | same run |
| Efficiency for pT of 3 GeV/c or more, 300 noise stubs per event | 0.9925 (1,985 of 2,000) | at least 0.95 | `make test CASE=fit_accuracy STIM=build/mu.hex` on the user flow above (2,000 events, seed 11) |
| Unmatched tracks per event, same run | 0.003 | at most 1.0 | same run |
| Worst latency from an event's last input trailer to its last track, `tready` high | 285 cycles at the candidate cap, 283 on 10,000 muons | at most 320 | `make test CASE=cand_cap`, and the 10,000-muon run above |
| Throughput, 384 stubs per event, one event every 36 cycles | 1,000 events, no drop | 1,000 events | `make test CASE=full_rate` |
| Fit load, 48 fits started in every 36-cycle window | 1,000 events, no fit dropped, worst latency 282 | no drop | `make test CASE=fit_full_load` |
| Model alone, 10,000 muons, same five fit figures | as the RTL | as above | `make accuracy` |
| Small configuration against the model | 200 events, 508 tracks, worst latency 282 | exact | `make top_small/small_full_load` |
| Line and branch coverage of `rtl/` over `make test` | 99.4 % of lines (2,770 of 2,786), 97.7 % of branches (688 of 704), 42 of 43 cover points hit | at least 90 % each | `make coverage` |

The two RTL runs above ran the bench binary that `make test` builds, with
the arguments that its `fit_accuracy` rule passes, and then
`model/compare.py`. Both were repeated on this tree and gave the same
figures.

## Formal proofs

The proofs run at the small configuration (`make formal`, depths and
properties in `doc/verification.rst`).

| Proof | What | Mode, depth | Result | Measured by |
|---|---|---|---|---|
| `stub_buf_banks` | no stub-buffer bank owned by two stages | k-induction 4 | pass, 2.2 min | `make formal/stub_buf_banks` |
| `kf_retire` | every fit issued to an engine retires exactly once | bmc 136, 44 and 136 (three tasks) | pass, about an hour with the time-out raised | `make formal/kf_retire FORMAL_TIMEOUT=4000` |
| `ht_readout_once` | readout never emits a cell twice | bmc 150 | pass, 42 min with the time-out raised | `make formal/ht_readout_once FORMAL_TIMEOUT=4000` |
| `event_once` | every event leaves exactly once, in order, on time, whole small top | bmc 300 | not decided | `make formal/event_once` |
| `out_frames` | the same framing and timing on `mtf_out` alone | bmc 310 and 240 | pass, 8.4 min | `make formal/out_frames` |

The run times were taken on the shared machine under load.

## Mutants

`dv/mutants/table.rst` holds 30 deliberate test bugs, each planted in a copy
of `rtl/` by `make mutants`. Of the 30 rows, 22 are killed by their test, 2
are proven equivalent with eqy (M01, M30), 2 are waived with their reasons
(M03, M24), 2 have left the table (M22, whose text is in no committed version
of its file, and M25, which does not build), and 2 survive (M11, M28). The
full run took 83 minutes on the shared 8-core machine. M14 survived it and
was then killed by `relock_traffic`, run on that row alone.

## Synthesis and layout

Synthesis for IHP SG13G2 at 80 MHz (`make synth SYNTH_TOP=<unit>`, slow
corner, before placement and without wire parasitics, so the slack is
optimistic). The cell counts are after the timing step has replaced the
buffers of synthesis with its own repair, except where marked.

| Unit | Cells | Flip-flops | Area (um^2) | SRAM macros | Worst reg-to-reg slack | Measured by |
|---|---|---|---|---|---|---|
| `mtf_regs` | 35,402 | 8,012 | 754,930 | 0 | +9.07 ns | `make synth SYNTH_TOP=mtf_regs` |
| `mtf_kf_engine`, one of eight | 216,649 | 23,630 | 3,415,579 | 0 | +3.78 ns | `make build/synth/mtf_kf_engine/netlist.v SYNTH_LIST=rtl/mtf_kf.f` |

The earlier runs of seven units, before this landing's RTL changes and with
the synthesis buffers counted, gave these figures (the older flow did not
report flip-flops or area):

| Unit | Cells | SRAM macros | Worst reg-to-reg slack |
|---|---|---|---|
| `mtf_link_rx` | 45,011 | 0 | +7.58 ns |
| `mtf_stub_fmt` | 88,210 | 32 (1P 64x64) | +5.34 ns |
| `mtf_stub_buf` | 5,864 | 60 (2P 256x16) | +9.04 ns |
| `mtf_stub_collect` | 464,950 | 0 | +7.41 ns |
| `mtf_rz_filter` | 410,549 | 0 | +4.49 ns |
| `mtf_track_sel` | 145,033 | 0 | +5.54 ns |
| `mtf_out` | 9,034 | 0 | +9.47 ns |

`make pnr` lays out each unit at the small configuration from the one
`syn/config.mk` and `syn/constraint.sdc` that synthesis uses, because the
whole small top is well past 40,000 cells (the seven units measured at that
size come to about 72,000 cells before the Kalman fit). `make gate` runs the
gate-level benches in Icarus from unknown flop values. What was reached is
in the known issues.

## Known issues

Each line is a failing check, a missed target or a part not built yet, with
its reason. This is not release 1.0.

- The whole block has no synthesis or timing figure. A flat run of `mtf_top`
  or `mtf_kf` needs more memory than the 24 GB machine has, so `make synth`
  now joins unit netlists, but that joined run has not been done for
  `mtf_kf` or `mtf_top`. `mtf_ht` ran out of memory once and was stopped in
  its mapping step after the second attempt, and `mtf_stub_collect`,
  `mtf_rz_filter`, `mtf_track_sel`, `mtf_stub_fmt`, `mtf_link_rx`,
  `mtf_stub_buf` and `mtf_out` were not run again after this landing's
  changes. `mtf_kf` and `mtf_ht` therefore have no timing figure.
- In the `mtf_kf_engine` run alone, the `start` input has +0.34 ns against an
  assumed input delay of 3.75 ns. It has not been timed inside `mtf_kf`.
- No area reduction has landed. The architecture notes say what dominates
  the three largest units and the Kalman fit, which we expect to be about
  1.7 million cells.
- `make pnr` has no routed unit. After two attempts `mtf_stub_fmt` at the
  small size, the one unit with SRAM macros there, stopped in global routing
  with about 5,300 overflowed cells over the macros, whose pins all sit on
  one long edge and which block Metal1 to Metal4. Its best figure is +2.79 ns
  setup slack with no hold violation after clock-tree synthesis, before
  routing. The other units were not run.
- `gate/tb_gate` (the small top from unknown values, every control output
  known after reset) has not run on a netlist, because the small-top
  synthesis did not finish. On the RTL in Icarus it failed on `pslverr`,
  which was not loaded in reset cycles without `psel`, and the track beats
  were unknown through an unknown shift amount in `mtf_track_sel`. Both are
  fixed in the RTL, and neither fix has been run in Icarus. `gate/tb_gate_stub_fmt`
  passes on the synthesized `mtf_stub_fmt` netlist (`make gate GATE_TOP=mtf_stub_fmt`).
- `formal/event_once` on the whole small top is not decided: the Yosys front
  end did not finish in 50 minutes, and `make formal` fails on it.
  `formal/out_frames` covers the output framing on `mtf_out` alone.
- `formal/kf_retire` and `formal/ht_readout_once` take longer than the
  default `FORMAL_TIMEOUT` of 1200 s on a loaded machine, and the `starts`
  task of `kf_retire` covers the issue of the first event only (depth 44).
- `make formal` and `make mutants` are not in CI, because each takes over an
  hour here.
- `make mutants` fails on two survivors: M11 (no test reaches the overflow
  clamp of `mtf_kf_update`) and M28 (equivalent by reasoning, not by eqy).
  The final form of the target has not been run end to end. The rows were drawn from files
  that were never committed, so `dv/mutants/draw.py` on the committed files
  does not give them again.
- The cover point `c_saturation` (a saturated Kalman state) is hit by no
  test and prints `KNOWN-FAIL` (`COV_KNOWN_ZERO` in the Makefile). One arm of
  the saturating clamp in `mtf_kf_update` is unreached for the same reason.
- `mtf_track_sel_cmp` reaches 87.6 % of its lines. No test writes a fit for
  the next event while the comparison of the current one ends. The other
  unreached points are listed in `doc/verification.rst`.
- `LIST_FULL_CNT`, `FIT_DROP_CNT` and `STATUS.KF_SAT` are checked exactly
  only in the eleven cases from `qpt_tie` on, which come with the model's
  counts file. The older cases bound the two counters from below and accept
  `KF_SAT` from any fit. No stimulus drops a fit, so `FIT_DROP_CNT` is only
  checked at 0.
- `CTRL.EN` cleared during a released event's stub window is not specified
  and not tested.
- Fits start and retire in fit-ID order within an event, so a pT sort that
  kept arrival order on a tie of `|QPT|` would also pass `qpt_tie`. Only the
  model's tests tell the two apart.
- `small_full_load` gives 1 to 4 fits per event at the small size. The full
  load of 8 fits per event is shown by `unit/kf_small` only.
- A transfer that meets the fall of `presetn`, and a lane beat in the first
  cycle after `presetn`, are not tested.
- `mtf_regs_chk.a_req_in_access` can fire at the first clock edge when the
  reset synchronizer starts at 1. It did in 4 of 40 seeds of a probe of the
  register unit alone, and not in the top-level bench with seeds 1 and 3.
- Verilator applies the non-blocking updates of a task that is called from
  several places in source order, which hid the back-to-back APB transfers
  until the bus model drove its pins with blocking assignments. The lane and
  output bus models do not have the pattern.
