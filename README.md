# Martigny-TF

Martigny-TF is a level-1 track finder and fitter for one phi sector of a
six-layer barrel silicon tracker. It takes twelve 64-bit stub lanes, finds
track candidates in a 32 x 64 Hough-transform array, fits them with eight
Kalman-filter engines and sends up to 24 fitted helix tracks per event on a
128-bit stream. It accepts one event every 36 cycles at 80 MHz and sends
each event's header a fixed 274 cycles after the event's slot start. Each
event's trailer carries a primary-vertex estimate from an on-chip z0
histogram of its tracks.

```
 s_axis x12 ──► link_rx ──► stub_fmt ──┬──► stub_buf ─────── replay ──┐
 (64 b lanes)   slot timer   geometry  │    3 banks/lane               ▼
                deskew, CRC  16 banks  └──► ht_array ──► ht_readout ──► stub_collect
                                            2 pages      24 ranked      12 x 24 compares
                                                                          │
 m_axis ◄── out ◄── track_sel ◄── kf (8 engines, calendar dispatch) ◄── rz_filter
 (128 b)    fixed   chi2, dups,    r-phi and r-z two-state filters      seeds, windows
            latency ownership, pT
             ▲          │
             └─ z0_hist ◄┘  128-bin weighted z0 histogram, peak, track mask

 APB4 ──► regs: configuration, geometry and scattering tables, counters, status, irq
```

The design is hand-written Verilog-2005 in `rtl/` (file list
`rtl/mtf_top.f`), with assertions in bound SystemVerilog checkers in
`dv/checkers/`. The ports, formats and registers are specified in
`doc/interface.rst`, the units, schedule and arithmetic in
`doc/architecture.rst`, the tests and proofs in `doc/verification.rst`, and
synthesis, timing and layout in `doc/implementation.rst`. Software sees the
block through `sw/mtf_regs.h`.

## Features

- Twelve AXI4-Stream lanes that never stall, with a 36-cycle slot timer
  locked by the first header, header windows of plus or minus 8 cycles,
  majority event and bunch IDs and a CRC-16 (CCITT polynomial). Every lane
  error turns the lane into a flagged empty lane.
- Geometry lookup from 16 lane-owned banks of 64 entries into sector-local
  phi, r and z, with a bend window in q/pT.
- A triple-buffered stub store, a double-buffered 32 x 64 Hough array of
  12-bit lane masks voted by running sums, and a readout that ranks every
  kept cell into 24 candidates.
- Stub lists of 4 stubs per layer, an r-z filter that keeps two combinations
  per candidate, and eight Kalman engines on a fixed start calendar, which
  start 48 six-layer fits every 36 cycles with no loss.
- Track selection by chi-square cut, pairwise duplicate removal, phi0
  ownership and a pT sort, and an output with a fixed header time,
  truncation under back-pressure and an abort trailer after a reset.
- A vertex histogram of the selected tracks' z0, weighted by a table over
  |q/pT|, whose best window of three bins gives each event's vertex, its
  weight sum and a mask of the tracks near it, sent in the trailer.
- An APB4 register file with table windows, counters, W1C status and an
  interrupt.
- A small configuration (`MTF_SMALL`, file list `rtl/mtf_top_small.f`) of
  2 lanes, one per layer, a 4 x 8 array, 4 candidates and 2 engines, which
  runs the whole chain for the proofs and the layout.
- A wide build (`MTF_WIDE`, file list `rtl/mtf_top_wide.f`) with a 64 x 64
  Hough array at the same column width, which reaches a pT of 1.5 GeV/c,
  a 7-bit bend in the stub beat and 18-bit r-phi scattering entries. The
  default build is unchanged by it. `rtl/mtf_top_wide_small.f` gives its
  small configuration of 8 columns.
- A bound assertion on every two-port RAM that no read and write of one
  address fall in the same cycle, and an event-marker contract on every unit
  of the event path, proven on the unit and bound into every simulation.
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

CI runs `.ci/run`. It checks the tools, runs `make lint`, `make test`,
`make elab`, `make formal` and `make mutants` side by side and `make
coverage` after `make test`, and prints `N passed, N failed`. Known
failures print `KNOWN-FAIL`, do not fail the run and are listed under Known
issues. The last run, on a clean clone of `2538a9b` with the machine
otherwise idle, printed `265 passed, 0 failed` in 40 minutes (2,383 s),
with no known failures. The
targets outside CI are `make accuracy`, `make accuracy-wide`,
`make efficiency-wide`, `make fit-accuracy-wide`, `make throughput-wide`,
`make vertex`, `make formal-once/track_sel_fields` and its `_fault` twin,
`make synth`, `make area/<unit>`, `make pnr`, `make pnr_eco/<unit>`, `make gate` and
`make gate-rtl`.

## Measured results

All figures below were measured in this tree. Targets are the
requirements'.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| RTL output against the bit-accurate model, 10,000 single muons, 3 to 100 GeV/c | 0 differences in 10,000 frames | exact | `make test CASE=fit_accuracy STIM=<toysim --events 10000 --seed 11 --noise 0>` |
| RMS of (chip - double fit) / RMS of (double fit - truth): q/pT, phi0, cot(theta), z0 | 0.0033, 0.0084, 0.0171, 0.0133 | at most 0.05 | same run, `model/compare.py --double` |
| Mean of (chip - double fit) / RMS of (double fit - truth), same order | 0.0001, 0.0007, 0.0002, 0.0014 | at most 0.01 | same run |
| Chi-square within 5 % or 0.5 of the double fit, both views | 100 % of 10,003 fits | at least 99 % | same run |
| Efficiency for pT of 3 GeV/c or more, 300 noise stubs per event | 0.9925 (1,985 of 2,000) | at least 0.95 | `make test CASE=fit_accuracy STIM=build/mu.hex` on the flow of the Use section (2,000 events, seed 11) |
| Unmatched tracks per event, same run | 0.003 | at most 1.0 | same run |
| Worst latency from an event's last input trailer to its last track, `tready` high | 285 cycles at the candidate cap, 283 on 10,000 muons | at most 320 | `make test CASE=cand_cap`, and the 10,000-muon run above |
| Throughput, 384 stubs per event, one event every 36 cycles | 1,000 events, no drop | 1,000 events | `make test CASE=full_rate` |
| Fit load, 48 fits started in every 36-cycle window | 1,000 events, no fit dropped, worst latency 282; 96 events over every phase of the start calendar, no fit dropped | no drop | `make test CASE=fit_full_load`, `make test CASE=fit_load_phases` |
| Model alone, 10,000 muons, same five fit figures | as the RTL | as above | `make accuracy` |
| Small configuration against the model | 200 events, 508 tracks, worst latency 282 | exact | `make top_small/small_full_load` |
| Small configuration at the full fit load | 208 events of 4 candidates and 2 fits each, 832 tracks, no fit dropped, worst latency 282 | exact, no drop | `make top_small/small_fit_load` |
| Line and branch coverage of `rtl/` over `make test` | 99.9 % of lines (2,968 of 2,970), 99.0 % of branches (772 of 780), 57 of 57 cover points hit | at least 90 % each | `make coverage` with the wide cases (`doc/verification.rst`, Coverage) |

How the accuracy runs were made is in `doc/verification.rst` (Running), and
the coverage of each unit and the points that no test reaches are in its
Coverage section. The proofs (`make formal`) and the mutants (`make
mutants`) are described in its Formal and Mutants sections.

### Vertex

The requirements set no target for the vertex. The sample of `make vertex`
has per event a hard-scatter vertex with 8 tracks from a falling pT
spectrum of 3 GeV/c or more, 8 pileup tracks from other z0 positions and
150 noise stubs, at full rate.

| Figure | Measured | Measured by |
|---|---|---|
| RTL trailers against the model, 1,000 events | 0 differences, every trailer at its cycle | `make vertex` |
| Events whose `VTX_Z0` lies within `VTX_WIN` (6 mm) of the true vertex | 994 of 1,000 (99.4 %) | `make vertex` |
| RMS of `VTX_Z0` minus the true vertex z0, valid vertices | 2.98 mm over 1,000 valid vertices (mean 0.04 mm) | `make vertex` |

### Wide build

The wide build (`MTF_WIDE`) has its own make targets for the requirements'
figures over its range, pT of 1.5 GeV/c or more. The specification's worst
latency is the default build's 314 cycles, because the wide build keeps the
schedule.

| Figure | Measured | Target | Measured by |
|---|---|---|---|
| Model alone, 10,000 single muons, 1.5 to 100 GeV/c: RMS of (chip - double fit) / RMS of (double fit - truth), q/pT, phi0, cot(theta), z0 | 0.0022, 0.0049, 0.0165, 0.0130 | at most 0.05 | `make accuracy-wide` |
| Same run, mean of (chip - double fit) / RMS of (double fit - truth) | 0.0000, 0.0004, 0.0001, 0.0015 | at most 0.01 | `make accuracy-wide` |
| Same run, chi-square within 5 % or 0.5 of the double fit, both views | 100 % of 10,000 fits | at least 99 % | `make accuracy-wide` |
| RTL on the same 10,000 muons: differences from the model, then the RMS and mean ratios and chi-square as above | 0 differences; RMS 0.0022, 0.0049, 0.0165, 0.0130; mean 0.0000, 0.0004, 0.0001, 0.0015; chi-square 10,000 of 10,000; worst latency 283 cycles | exact, and as above | `make fit-accuracy-wide` |
| RTL efficiency for pT of 1.5 GeV/c or more, 2,000 events with 300 noise stubs, and unmatched tracks per event | 0.9975 (1,995 of 2,000), 0.001 unmatched, 0 differences from the model | at least 0.95, at most 1.0 | `make efficiency-wide` |
| RTL throughput, 384 stubs per event, one event every 36 cycles | 1,000 events, no drop, worst latency 252 cycles | 1,000 events, at most 320 cycles | `make top_wide/full_rate` |
| RTL fit load, 48 fits started in every 36-cycle window, tracks over all 64 columns and in both edge columns | 1,000 events, 24,000 tracks, no fit dropped, worst latency 284 cycles | no drop, at most 320 cycles | `make top_wide/fit_full_load` |

## Synthesis

Every unit is synthesized for IHP SG13G2 at 80 MHz at full size (`make
synth SYNTH_TOP=<unit>`), and its data pins are timed at the slow corner
before placement. The method and the worst paths are in
`doc/implementation.rst` (Synthesis).

| Unit | Cells | Flip-flops | Area (um^2) | SRAM macros | Worst reg-to-reg slack | Measured by |
|---|---|---|---|---|---|---|
| `mtf_link_rx` | 45,238 | 12,485 | 1,164,939 | 0 | +7.58 ns | `make synth SYNTH_TOP=mtf_link_rx SYNTH_CORES=1` |
| `mtf_stub_fmt` | 88,393 | 4,454 | 1,085,358 and 1,615,652 of macros | 32 (1P 64x64) | +5.43 ns | `make synth SYNTH_TOP=mtf_stub_fmt SYNTH_CORES=1` |
| `mtf_stub_buf` | 5,890 | 996 | 109,537 and 3,451,233 of macros | 60 (2P 256x16) | +8.98 ns | `make synth SYNTH_TOP=mtf_stub_buf` |
| `mtf_ht` (array and readout joined) | 510,220 | 79,509 | 8,231,434 | 0 | +5.33 ns | `make synth SYNTH_TOP=mtf_ht` |
| `mtf_stub_collect` | 465,335 | 76,686 | 7,532,971 | 0 | +7.90 ns | `make synth SYNTH_TOP=mtf_stub_collect` |
| `mtf_rz_filter` | 377,875 | 29,793 | 5,060,539 | 0 | +4.71 ns | `make synth SYNTH_TOP=mtf_rz_filter` |
| `mtf_kf` (glue and eight engines) | 1,818,629 | 197,885 | 28,652,306 | 0 | +3.71 ns | `make synth SYNTH_TOP=mtf_kf SYNTH_LIST=rtl/mtf_kf.f SYNTH_SHELLS=mtf_kf_engine 'SYNTH_SHELL_KEEP=g_engine[0].u_engine'` |
| `mtf_track_sel` | 175,974 | 31,983 | 3,238,940 | 0 | +5.79 ns | `make synth SYNTH_TOP=mtf_track_sel` |
| `mtf_out` | 11,609 | 3,666 | 326,450 | 0 | +9.29 ns | `make synth SYNTH_TOP=mtf_out` |
| `mtf_regs` | 38,155 | 8,337 | 802,199 | 0 | +8.75 ns | `make synth SYNTH_TOP=mtf_regs SYNTH_CORES=1` |
| `mtf_z0_hist` | 64,404 | 7,486 | 972,428 | 0 | +8.33 ns | `make synth SYNTH_TOP=mtf_z0_hist SYNTH_LIST=rtl/mtf_z0_hist.f` |
| `mtf_top`, sum of the eleven units | 3,601,722 | 453,280 | 57,177,101 and 5,066,885 of macros | 92 | +3.71 ns | the runs above |

The row of `mtf_link_rx` is from `7ac0f27`, those of `mtf_stub_fmt` and
`mtf_regs` from `b51c503`, and those of `mtf_out` and `mtf_track_sel` from
`eee442f`, with the vertex path. The RTL of these five units is that of this
tree.

The wide build changes the units below. The stub format and stub
collection rows were synthesized at full size with `WIDE=1`, the stub
format row on `b51c503`. The engine row is the part run of the wide
`mtf_kf`, which gave the same figures as an earlier run with the define
passed on the command line. The readout row is
such an earlier run, made before `WIDE=1` existed. The default column is
that of the table above unless noted.

| Unit, full size | Default build | Wide build | Measured by |
|---|---|---|---|
| `mtf_stub_fmt` | 88,393 cells, 4,454 flops, 1,085,358 um^2 and 1,615,652 of macros, +5.43 ns | 91,269 cells, 4,556 flops, 1,120,584 um^2 and 1,615,652 of macros, +5.34 ns | `make synth WIDE=1 SYNTH_TOP=mtf_stub_fmt SYNTH_CORES=1` |
| `mtf_stub_collect` | 465,335 cells, 76,686 flops, 7,532,971 um^2, +7.90 ns | 466,921 cells, 76,734 flops, 7,552,006 um^2, +7.71 ns | `make synth WIDE=1 SYNTH_TOP=mtf_stub_collect SYNTH_CORES=1` |
| `mtf_ht_readout` | 123,675 cells, 12,431 flops, 1,799,028 um^2, +5.33 ns (in the full-size join of unit models, `make synth SYNTH_TOP=mtf_top`) | 197,082 cells, 15,527 flops, 2,694,433 um^2, +5.04 ns | `make synth SYNTH_TOP=mtf_ht_readout SYNTH_LIST=rtl/mtf_ht.f SYNTH_BUILD=build/synth_wide VERILOG_DEFINES='-DMTF_IHP_MACRO -DMTF_WIDE'` |
| `mtf_kf_engine` | 217,086 cells, 23,582 flops, 3,404,335 um^2, +3.71 ns | 222,335 cells, 23,762 flops, 3,448,420 um^2, +3.92 ns | `make synth WIDE=1 SYNTH_TOP=mtf_kf SYNTH_CORES=1 SYNTH_JOBS=1 SYNTH_SHELLS=mtf_kf_engine 'SYNTH_SHELL_KEEP=g_engine[0].u_engine'` (its part `build/synth_wide/mtf_kf_engine`) |

## Timing between units

The top glue is timed with every unit as its timing model (ideal clock,
setup at the slow corner and hold at both). The models and what they leave
out are described in `doc/implementation.rst` (Timing between units). The
small run (`make synth SYNTH_TOP=mtf_top SYNTH_SIZE=small`) is from
`8fda248`, whose RTL is that of this tree. It times the reset ports as data
inputs and keeps the reset arcs of every unit model, so the reset assertion
through the synchronizers and the release to all eleven units are timed.
The full-size run (`make synth SYNTH_TOP=mtf_top`, `mtf_kf` from its glue
and eight engine models) is from `eee442f`, before the changes to
`mtf_link_rx`, `mtf_stub_fmt` and `mtf_regs`, and it cut the reset ports and
synchronizers out of the timing graph. It has not been run again, so no
reset path is timed at full size. Both runs passed.

| Check | Full size (`eee442f`) | Small size (`8fda248`) | Path |
|---|---|---|---|
| Setup between units, slow corner | +3.47 ns | +3.97 ns | `u_rz_filter/m_job_tag[2]` to `u_kf/s_job_tag[2]` |
| Hold between units, fast corner | +0.70 ns | +0.73 ns | `u_link_rx/m_raw_stub[219]` to `u_stub_fmt/s_raw_stub[219]` (small: `[60]`) |
| Hold between units, slow corner | +0.61 ns | +0.65 ns | same path |
| Hold from a top input, fast / slow corner | +0.22 / +0.26 ns | +0.22 / +0.26 ns | `s_axis_tdata[0]` to `u_link_rx/s_axis_tdata[0]` |
| Setup into `mtf_ht`, `cfg_r_nom` | +4.72 ns | +5.63 ns | `u_regs/cfg_r_nom[65]` (small: `[17]`) |
| Reset assertion to unit reset pins, setup slow / fast | not timed | +6.26 / +7.71 ns | `presetn` to `u_out/rst_n` |
| Reset assertion to unit reset pins, hold fast / slow | not timed | +0.49 / +0.89 ns | `rst_n` to `u_out/frame_rst_n` |
| Reset assertion to the gated ports, setup slow / fast | not timed | +3.92 / +4.47 ns | `presetn` to `m_axis_tvalid` |
| Reset assertion to the gated ports, hold fast / slow | not timed | +0.36 / +0.76 ns | `rst_n` to `s_axis_tready[0]` (slow: `presetn` to `pready`) |
| Recovery / removal at the synchronizers, slow corner | not timed | +8.52 / +0.39 ns | `rst_n` to `u_dp_reset_sync` |
| Reset release to unit reset pins, setup slow / hold fast | not timed | +9.93 / +0.23 ns | `u_reg_reset_sync` to `u_out/rst_n` (hold: `u_dp_reset_sync` to `u_out/frame_rst_n`) |
| Reset release to the gated ports, setup slow / hold fast | not timed | +7.70 / +0.11 ns | `u_reg_reset_sync` to `m_axis_tvalid` (hold: `u_dp_reset_sync` to `s_axis_tready[0]`) |

The hold into the `mtf_stub_fmt` SRAM data (`geo_wdata`) was +1.00 ns at
the fast corner and +1.16 ns at the slow one in the full-size run, and the
small run does not report it by name.

## Layout

`make pnr` lays out every unit at the small configuration, with
`mtf_rz_filter` and `mtf_kf` in pieces. Every run below used the port
budget of `syn/constraint.sdc`: an input changes no earlier than 0.2 ns
after the clock, and an output stays stable for 0.2 ns after it. The Commit
column gives the commit whose RTL and scripts each run used. The units that
the vertex path changed and `mtf_rz_filter`, whose core was enlarged, ran
on `b5bf403`. `mtf_stub_fmt` and `mtf_regs` ran again on `b51c503` and
`mtf_link_rx` on `7ac0f27`, with their last RTL changes. The pass criteria, what differs between the commits and the
run times are in `doc/implementation.rst` (Layout).

| Unit, small size | Cells | Area (um^2) | Die | Setup slow / fast | Hold slow / fast | Routed, DRC | Result | Commit | Measured by |
|---|---|---|---|---|---|---|---|---|---|
| `mtf_stub_fmt` | 15,630 | 192,521 and 403,913 of macros | 1,690 x 760 um | +0.87 / +5.59 ns | +0.27 / +0.17 ns | 16,115 nets, 0 DRC after the reroute ECO | pass, 86 min and a 10-minute ECO | `b51c503`, ECO script `96c574a` | `make pnr/mtf_stub_fmt`, then `make pnr_eco/mtf_stub_fmt` |
| `mtf_link_rx` | 9,832 | 210,773 | 753 x 753 um | +2.74 / +4.56 ns | +0.47 / +0.19 ns | 9,872 nets, 0 DRC | pass, 18 min | `7ac0f27` | `make pnr/mtf_link_rx` |
| `mtf_stub_buf` | 10,044 | 215,070 | 763 x 763 um | +4.21 / +6.97 ns | +0.46 / +0.19 ns | 10,135 nets, 0 DRC | pass, 24 min | `d5db7ac` | `make pnr/mtf_stub_buf` |
| `mtf_kf_meta_ram` | 3,593 | 66,026 | 503 x 503 um | +5.97 / +7.70 ns | +0.40 / +0.18 ns | 3,603 nets, 0 DRC | pass, 8 min | `419467d` | `make pnr/mtf_kf_meta_ram` |
| `mtf_kf_layer_ram` | 7,820 | 143,780 | 715 x 715 um | +4.98 / +7.26 ns | +0.48 / +0.20 ns | 7,843 nets, 0 DRC | pass, 74 min | `419467d` | `make pnr/mtf_kf_layer_ram` |
| `mtf_kf_recip` | 6,115 | 68,871 | 531 x 531 um | +3.13 / +6.56 ns | +0.32 / +0.18 ns | 6,141 nets, 0 DRC | pass, 81 min | `419467d` | `make pnr/mtf_kf_recip` |
| `mtf_kf_prep` | 9,292 | 121,051 | 655 x 655 um | +1.77 / +6.00 ns | +0.38 / +0.16 ns | 9,742 nets, 0 DRC | pass, 54 min | `d5db7ac` | `make pnr/mtf_kf_prep` |
| `mtf_kf_view_residual` | 9,806 | 149,389 | 676 x 676 um | +1.11 / +5.70 ns | +0.31 / +0.14 ns | 10,137 nets, 0 DRC | pass, 22 min | `d5db7ac` | `make pnr/mtf_kf_view_residual` |
| `mtf_kf_update` | 5,310 | 75,733 | 1,200 x 1,200 um | +3.62 / +4.41 ns | +0.09 / +0.04 ns | 7,333 nets, 0 DRC | pass, 25 min | `d5db7ac` | `make pnr/mtf_kf_update` |
| `mtf_kf_x_ram` | 11,669 | 214,825 | 868 x 868 um | +4.76 / +7.20 ns | +0.48 / +0.20 ns | 11,685 nets, 0 DRC | pass, 20 min | `d5db7ac` | `make pnr/mtf_kf_x_ram` |
| `mtf_stub_collect` | 24,779 | 434,014 | 1,023 x 1,023 um | +3.19 / +6.53 ns | +0.44 / +0.18 ns | 25,130 nets, 0 DRC | pass, 49 min | `d5db7ac` | `make pnr/mtf_stub_collect` |
| `mtf_kf_view_product` | 22,944 | 260,762 | 1,097 x 1,097 um | +0.69 / +5.54 ns | +0.47 / +0.18 ns | 23,042 nets, 0 DRC | pass, 53 min | `d5db7ac` | `make pnr/mtf_kf_view_product` |
| `mtf_kf_p_ram` | 22,245 | 411,644 | 1,176 x 1,176 um | +2.76 / +6.36 ns | +0.48 / +0.20 ns | 22,209 nets, 0 DRC | pass, 35 min | `d5db7ac` | `make pnr/mtf_kf_p_ram` |
| `mtf_kf_view_numerator` | 13,799 | 167,761 | 774 x 774 um | +0.57 / +5.45 ns | +0.46 / +0.19 ns | 14,145 nets, 0 DRC | pass, 32 min | `d5db7ac` | `make pnr/mtf_kf_view_numerator` |
| `mtf_rz_seed` | 9,975 | 113,572 | 669 x 669 um | +1.08 / +5.78 ns | +0.42 / +0.16 ns | 10,143 nets, 0 DRC | pass, 29 min | `d5db7ac` | `make pnr/mtf_rz_seed` |
| `mtf_kf_engine` | 16,210 | 183,247 | 779 x 779 um | +0.86 / +3.58 ns | +0.43 / +0.17 ns | 17,327 nets, 0 DRC | pass, 37 min | `d5db7ac` | `make pnr/mtf_kf_engine` |
| `mtf_kf_view_numerator_rz` | 13,757 | 166,827 | 777 x 777 um | +1.00 / +5.72 ns | +0.47 / +0.19 ns | 14,099 nets, 0 DRC | pass, 37 min | `d5db7ac` | `make pnr/mtf_kf_view_numerator_rz` |
| `mtf_kf_view_product_rz` | 22,830 | 259,842 | 1,094 x 1,094 um | +0.46 / +5.43 ns | +0.43 / +0.17 ns | 22,913 nets, 0 DRC | pass, 60 min | `d5db7ac` | `make pnr/mtf_kf_view_product_rz` |
| `mtf_ht` | 14,924 | 213,406 | 852 x 852 um | +1.83 / +6.08 ns | +0.46 / +0.18 ns | 15,001 nets, 0 DRC | pass, 32 min | `d5db7ac` | `make pnr/mtf_ht` |
| `mtf_kf_view_state` | 15,645 | 183,271 | 843 x 843 um | +0.56 / +5.55 ns | +0.50 / +0.20 ns | 15,959 nets, 0 DRC | pass, 46 min | `d5db7ac` | `make pnr/mtf_kf_view_state` |
| `mtf_kf_view_gain` | 26,305 | 305,153 | 1,161 x 1,161 um | +0.56 / +5.50 ns | +0.33 / +0.14 ns | 26,520 nets, 0 DRC | pass, 46 min | `d5db7ac` | `make pnr/mtf_kf_view_gain` |
| `mtf_out` | 13,674 | 287,243 | 880 x 880 um | +3.67 / +4.57 ns | +0.47 / +0.20 ns | 13,798 nets, 0 DRC | pass, 33 min | `b5bf403` | `make pnr/mtf_out` |
| `mtf_regs` | 10,910 | 166,789 | 674 x 674 um | +3.09 / +4.22 ns | +0.41 / +0.19 ns | 11,018 nets, 0 DRC | pass, 58 min | `b51c503` | `make pnr/mtf_regs` |
| `mtf_rz_filter` | 40,960 | 681,899 | 1,510 x 1,510 um | +1.77 / +4.39 ns | +0.33 / +0.15 ns | 41,912 nets, 0 DRC | pass, 69 min | `b5bf403` | `make pnr/mtf_rz_filter` |
| `mtf_track_sel` | 38,496 | 628,334 | 1,318 x 1,318 um | +1.31 / +5.77 ns | +0.46 / +0.19 ns | 38,449 nets, 0 DRC | pass, 103 min | `b5bf403` | `make pnr/mtf_track_sel` |
| `mtf_kf` | 30,745 | 488,952 | 1,500 x 1,500 um | -0.61 / +3.33 ns | +0.48 / +0.20 ns | 31,996 nets, 0 DRC | fail, setup at the slow corner | `eee442f` | `make pnr/mtf_kf` |

Not passed on this port budget: `mtf_kf` (routed, but setup misses),
`mtf_z0_hist` and the wide `mtf_ht` (Known issues).

The detailed router left `mtf_stub_fmt` with 2 spacing violations on
TopMetal1 over the RAM tiles after its 64 iterations, in two runs with
different router seeds. The ECO (`syn/eco_reroute.tcl`, run by `make
pnr_eco/<unit>` outside CI) removes the wires of the nets named in the
router's report, routes them again in detail and reruns the finish steps,
and the layout then passed every check. The pass criteria are those of
`make pnr`. Layouts
on the earlier budget are not carried over.

Cells after synthesis of each piece are from `make pnr/<piece>
PNR_STAGE=synth`, with the children of a parent as port shells
(`doc/implementation.rst`, Units in pieces).

| Piece | Children as port shells | Copies in the small top | Cells after synthesis |
|---|---|---|---|
| `mtf_rz_filter` | `mtf_rz_seed` | 1 | 24,553 |
| `mtf_rz_seed` | none | 16 | 9,706 |
| `mtf_kf` | engine, prep, reciprocal | 1 | 22,923 |
| `mtf_kf_engine` | `mtf_kf_update` and its four RAMs | 2 | 13,339 |
| `mtf_kf_layer_ram`, `mtf_kf_meta_ram`, `mtf_kf_p_ram`, `mtf_kf_x_ram` | none (`mtf_ram_1r1w`, 16 words of 87, 40, 242 and 129 bits) | 2 each | 5,692, 2,643, 15,625, 8,431 |
| `mtf_kf_prep` | none | 2 | 7,917 |
| `mtf_kf_recip` | none | 5 | 5,948 |
| `mtf_kf_update` | reciprocal and the five view stages | 2 | 3,936 |
| `mtf_kf_view_product`, `_rz` | none | 2 each | 27,745, 27,497 |
| `mtf_kf_view_numerator`, `_rz` | none | 2 each | 12,533, 12,578 |
| `mtf_kf_view_residual` | none | 4 | 6,899 |
| `mtf_kf_view_gain` | none | 4 | 30,383 |
| `mtf_kf_view_state` | none | 4 | 15,219 |

## Known issues

Each line is a failing check, a missed target or a part not built yet, with
its reason. This is not release 1.0, because `make pnr` has not passed on
the port budget of `syn/constraint.sdc`.

- CI misses its half-hour aim. The last `.ci/run` took 2,383 s, with
  `make formal` at 1,828 s and `make mutants` at 1,783 s, where the run
  before it, on a tree differing by one mutant row and a few register reads,
  took 1,386 s, also on an idle machine. The cause has not been found.
- `make pnr` has not passed on the port budget of `syn/constraint.sdc`.
  Three layouts miss, each with its best figure.
  - `mtf_kf`: on a 1,500 x 1,500 um die at a density of 0.30 (`eee442f`)
    it routed with no violation after the router's antenna repair, and met
    hold, but missed setup at the slow corner by 0.61 ns (`make
    pnr/mtf_kf`). The failing path runs from a port of the reciprocal shell
    through ten hold delay cells. The glue's ports face its own engines on
    the same clock tree, yet are timed against the ideal clock, so 4,310
    of them needed hold repair against a tree of about 1.2 to 1.5 ns. A
    port budget with the clock latency of the full-size `mtf_stub_buf` is
    the next step, and has not been run to its end.
  - The wide `mtf_ht` stayed at 4,818 violations after four passes on
    `eee442f` (`make pnr/mtf_ht WIDE=1`), nearly all Metal2 spacing faults
    and shorts. With the lower Metal2 and Metal3 capacity of the pieces
    (`syn/fastroute.tcl`) its first pass ended at 7,379 instead of 11,241,
    and it was at 1 violation after eight passes when this tree was
    written. That setting is not part of this tree. Best figure: 1
    violation.
  - `mtf_z0_hist`, synthesized with the library's default wire-load model
    (55,701 cells instead of 109,240, `doc/implementation.rst`, Layout),
    passed global routing with no overflow on `701ed86` and ended its first
    detailed-routing pass at 58,504 violations (`make pnr/mtf_z0_hist`).
    It was stopped there. A lower utilization with the pieces' routing
    capacity has not been run to its end.
- The full-size synthesis counts of the larger units probably hold many
  buffers that ABC adds for the wire-load model the library selects by
  area (`doc/implementation.rst`, Layout). This has not been measured.
- The proof `formal/link_rx_vote` ran past its 20-minute limit in an
  earlier `.ci/run`, and its split by assertion left `mismatch_low` at 11.2
  minutes alone. The bounded closes are now split by step as well.
  `formal/link_rx_vote_early` checks the close and `mismatch_low`
  assertions in steps 0 to 46, before the first close can come, and
  `formal/link_rx_vote_close_47` to `_49` and
  `formal/link_rx_vote_mismatch_low_47` to `_49` each check one of steps 47
  to 49, so that together they keep the depth of 50. Alone at a load near
  15 they took 0.9 minutes (`early`, yices), 2.4, 2.6 and 2.4 (`close_47`
  to `_49`, bitwuzla) and 3.3, 3.4 and 3.8 (`mismatch_low_47` to `_49`,
  bitwuzla), nearly all of it process time. `missing` and `mismatch_high`
  are unchanged and took 1.1 and 0.9 minutes with yices, and `cover` now runs on
  yices in 0.6 minutes instead of 5.4 on bitwuzla. The one-step proofs each
  carry the whole vote and remain the slowest. None of these proofs is in
  `KNOWN_FAIL` any more, and all of them passed in the last `.ci/run`.
- The proofs of the vertex path cover its event markers, record timing and
  order (`formal/contract_mtf_z0_hist`, `formal/event_once`) and the
  trailer at `S + D_VTX` with `tready` high (`formal/contract_mtf_out`).
  The histogram, peak and mask values and the trailer time under
  back-pressure are checked in simulation only.
- The model gives zero `LIST_FULL_CNT`, `FIT_DROP_CNT` and `KF_SAT` in both
  runs of `vtx_weights_runs`, so its exact check of them catches only a
  count without a cause.
- The vertex-field copy of `mtf_track_sel` is now one register per entry,
  because synthesis at full size had inferred a 7,296-bit memory from the
  array and refused it. Its equivalence with the array form is proven at
  the small size only (`make formal-once/track_sel_fields`, outside CI).
  At full size the change rests on the unit bench and the vertex cases.
- The wide build has been synthesized at full size only for
  `mtf_stub_fmt`, `mtf_stub_collect`, `mtf_ht_readout` and
  `mtf_kf_engine`. The rerun of the wide Hough array (`make synth WIDE=1
  SYNTH_TOP=mtf_ht_array`) was ended in ABC by the kernel's out-of-memory
  killer beside the other runs, and `mtf_ht` was not started. An earlier
  run of that target on the same RTL passed with 728,034 cells, 117,058
  flops, 11,666,757 um^2 and +8.45 ns, but its reports did not survive, so
  the table does not give it. The wide `mtf_kf` with its engines as shells
  (command of the engine row above) built the engine and then stopped in
  the glue synthesis. Yosys ended its techmap pass with an uncaught
  exception at a peak of 15.4 GB, so most likely on the 16 GB virtual
  memory cap the run was started under. That run reads
  `rtl/mtf_top_wide.f`, because `rtl/mtf_kf.f` of the default run has no
  wide twin, and it is not known whether the list or the wide glue takes
  the memory. The small wide
  `mtf_ht` (18,621 cells after synthesis, `make pnr/mtf_ht WIDE=1
  PNR_STAGE=synth`) has no finished layout (above), and the full-size default
  `mtf_ht_array` netlist was not proven unchanged by the wide build (the
  small `mtf_ht` and the full-size readout netlists are identical to those
  before it).
- The one control line of the wide build's own branches, the `KF_KR` clamp
  of `mtf_kf`, drew an equivalent fault (M39, `make mutants/eqy/M39`), so
  no wide test is graded by a killed fault in that build's control logic.
  M38 and M40 count as control only by the class rule's match on their
  target `full_phi`, and M35 does not build and has left the table.
- In `top_wide/fit_full_load` the events with tracks spread over all 64
  columns send only the tracks within about 17 columns of the centre,
  because the output keeps the 24 of highest pT. The fits further out are
  checked through the counters only, and beat by beat only in the edge
  events (columns 0 and 63).
- The wide build clamps the r-phi measurement variance plus scattering at
  2^18 - 1, 37 % above the toy detector's largest sum. A detector with a
  larger sum would be clipped there.
- `mtf_kf_update` repairs hold to a margin of 0.1 ns instead of 0.2 ns, a
  setting made when its repair stopped at the buffer cap. The common margin
  has not been tried with the repair rounds of `syn/repair_cap.tcl`.
- `mtf_stub_buf` at full size meets hold after clock-tree synthesis only
  with its ports timed against a clock 0.8 ns late, a budget for the top
  tree's insertion delay that the run's own tree exceeds at every macro
  (+0.20 ns worst hold, `make pnr/mtf_stub_buf PNR_SIZE=full
  PNR_STAGE=cts`). It has not been placed after clock-tree synthesis or
  routed at full size.
- The proofs of `.ci/run` have a wall-clock limit of 20 minutes each. On a
  machine loaded to about three times its cores `out_frames` and
  `contract_mtf_out` once reached it. `contract_mtf_out` and
  `ht_readout_once_wide` are now split into tasks that each take a few
  minutes, while `out_frames` (about 3 minutes alone, no faster engine found)
  and the one-step proofs of `link_rx_vote_` (2.4 to 3.8 minutes alone at
  a load near 15) remain the ones at risk.
- The close IDs and `MISSING` and `MISMATCH` flags of `mtf_link_rx` are
  checked against the vote of every window at 12 lanes in simulation
  (`mtf_link_rx_vote_chk`), but proven at 12 lanes only for the first
  window, with headers on lanes 0 to 5 and `CTRL` held, to a depth of 50
  (`make formal/link_rx_vote_early`, `_close_47` to `_close_49`,
  `_mismatch_low_47` to `_mismatch_low_49`, `_missing`, `_mismatch_high`
  and `_cover`). The closes and `mismatch_low` reach that depth through
  steps 0 to 46 in `early` and one step each, with `skip`, in the step
  proofs, and the others run to depth 50 alone. With headers on all 12 lanes the
  first close of the single proof before the split stayed undecided after
  11 minutes, and that case has not been tried on the split proofs.
- Between resets `event_once` keeps the slot timer locked.
  `event_once_relock` leaves `CTRL.EN`, `CTRL.RELOCK` and the lanes free.
  It assumes the slot timer of `link_rx_relock` as a guarantee of the
  `mtf_link_rx` contract, which `make formal/contract_mtf_link_rx_timer`
  proves on the unit, and proves every contract assumption, the 12
  properties of `event_once` that do not name the slot grid, and the header
  of every released event at `S + D_OUT` with its tag. The four properties
  of the tracked event, which follow one event from its lane 0 header and
  check its header IDs against it, are not proven under unlock and relock,
  because the close IDs of `mtf_link_rx` are proven only on the grid. No
  formal run reaches an abort trailer, which needs a header on the port
  before the reset, some 230 cycles after the first record of `mtf_out`,
  and simulation sends one (`reset_mid_frame`, `reset_dp`,
  `reset_apb_mid_frame`).
- The header's `DROPPED` count saturates at 255, so after 256 or more
  events dropped in a row the next header's tag is not the last one plus
  one plus `DROPPED`, and the order properties make an exception at 255.
- M11 is proven equivalent only while `S >= V - 3` in every Kalman update,
  a premise that needs a positive semidefinite covariance, which every
  simulation asserts (`a_s_floor`, `a_cov_psd`) and no proof covers
  (`make mutants/sby/M11` and its three lemmas).
- Mutant rows M01 to M30 were drawn from files that were never committed,
  so `dv/mutants/draw.py` on the committed files does not give them again.
- M24 is proven equivalent in the small configuration only
  (`make mutants/eqy/M24`). At full size its `stream_reg` partition did
  not fit in memory with the `sat` strategy, and the `sby` strategy that
  the proof now uses has not been run there. M03 is proven at full size
  only in parts, each stage with the stage before it assumed (`make
  mutants/sby/M03`), because the whole miter did not finish its induction
  step in 23 minutes. Its proof does not cover the wide array (`MTF_WIDE`).
  M28 is proven equivalent at full size by a miter of product and mutant
  (`make mutants/sby/M28`), so no mutant is waived, and M11 and M24 are
  the two rows that are decided only in part.
- The `sat` strategy of the installed eqy proves a partition that holds a
  flop equivalent even when its next state is inverted, so the mutant
  proofs (`dv/mutants/*.eqy`) use the `sby` strategy instead. M01, M24,
  M30 and M39 were proven again with it (M39 in 498 s, with bitwuzla on
  its `pend_job_reg` partition, `make mutants/eqy/M39`).
- `m_axis_tvalid` of `mtf_out`, `s_axis_tready` of `mtf_link_rx` and
  `pready` of `mtf_regs` fall with a reset input through logic, without
  waiting for an edge. The reset ports are timed as data inputs, through
  the synchronizers' clear arcs to these ports and to every unit, only in
  the small join of unit models (`make synth SYNTH_TOP=mtf_top
  SYNTH_SIZE=small`). The full-size join has not been run since, so no
  reset tree of a full-size unit is timed, and the trees of the small run
  are built before placement and hold no wire.
- `mtf_stub_fmt` passes its layout only after the reroute ECO. The global
  router counts every TopMetal1 track over the RAM tiles as usable,
  although the layer's width and spacing leave no room on two neighbouring
  tracks, so another run can meet the same fault. The router's count of
  0 violations after the ECO was not checked by an independent DRC run.
- The bench's own slot timer defers a `CTRL.RELOCK` inside a window only
  when that window has already seen a header, while the RTL and the proofs
  defer it in any window in progress. A RELOCK in a window that no header
  has reached yet, followed by a skewed header in the same window, would be
  judged differently by the bench. No case sends this.
- After a header with `DROPPED` 255 the order assertion `header_ids`
  resynchronises on the next released event with the header's tag and
  IDs, so it could lock onto the wrong one of two such events. The
  exception at 255 is checked in simulation only (`top/drop_run_256`),
  because the bounded proof `formal/out_frames` cannot reach 255 drops.
- No legal stimulus drops a fit, so a set `FIT_DROP` and the reset rule of
  `FIT_DROP_CNT` are checked against the RTL only in `unit/kf` or not at
  all, and the model's fit schedule rests on two readings that the
  specification leaves open (`doc/verification.rst`, Test plan).
- The reset cases one edge before a counting bound can fail only by
  over-counting, because the specification allows any part of the count
  there, and a `STATUS` bit of the cut event may be set or clear. At the
  slot start and from the full-count bound on, the bench expects every
  count of a cut event exactly, from the model's counts of each event. A
  cut event sets `CAND_OVF` and `LIST_FULL` (`reset_dp_overflow`),
  `TRACK_OVF` (`reset_dp_track_ovf`) or `KF_SAT` (`reset_dp_kf_sat`), each
  case at `S + D_OUT`, one edge earlier and at `S`. No cut event sets
  `FIT_DROP`, and the saturated fit of `reset_dp_kf_sat` is not selected,
  so no cut event has a header with `SAT` set (`doc/verification.rst`,
  Test plan).
- A saturated `QPT` in a sent track is reached only with `KF_KR` unequal to
  `HT_KR` (`kf_sat_qpt`) or after the r-phi state has saturated
  (`kf_sat_gain_shift`), and the left shift of the r-phi gain only with
  contrived stubs (`kf_sat_gain_shift`). `PHI0` cannot saturate in a sent
  track, because ownership keeps it inside its range (`doc/verification.rst`,
  Test plan).
- The model reads `CTRL.EN` only from the configuration written before the
  first event, so `en_traffic` and `en_stub_window` get their expected
  output from the model run on the stimulus cut as the rule says.
- Fits start and retire in fit-ID order within an event, so a pT sort that
  kept arrival order on a tie of `|QPT|` would also pass `qpt_tie`, and
  only the model's tests and `unit/track_sel` tell the two apart.
- At the small size only 4 tracks leave per event, so `small_fit_load`
  checks the unsent fits only through the selection, the header flags and
  `FIT_DROP_CNT`.
- The gate-level buffer map turns a buffer into a wire, which passes a Z
  where the cell model gives X. No net of the design is tri-state.
- Verilator 5.052 applies the non-blocking updates of a task called from
  several places in source order, and fails to elaborate the bench when
  one `fork` holds more than one APB call. The bench works around both
  (`doc/verification.rst`, Testbench).
