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
issues. The last run, on a clean clone of this tree before its last
changes to `README.md` and `doc/`, printed `161 passed, 0 failed` with no
known failures in 19 minutes (1,114 s, six jobs, beside two layouts at a
lower priority), against the aim of half an hour (`doc/verification.rst`,
Continuous integration). The targets outside CI are `make accuracy`,
`make synth`, `make area/<unit>`, `make pnr`, `make gate` and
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
| Line and branch coverage of `rtl/` over `make test` | 99.8 % of lines (2,764 of 2,769), 98.4 % of branches (671 of 682), 43 of 43 cover points hit | at least 90 % each | `make coverage` in the last `.ci/run` |

How the accuracy runs were made is in `doc/verification.rst` (Running), and
the coverage of each unit and the points that no test reaches are in its
Coverage section. The proofs (`make formal`) and the mutants (`make
mutants`) are described in its Formal and Mutants sections.

### Wide build

The wide build (`MTF_WIDE`, file list `rtl/mtf_top_wide.f`, and
`rtl/mtf_top_wide_small.f` for the small wide configuration) has a 64 x 64
array that reaches 1.5 GeV/c. Its targets are those of the default build
over its own range. Only the model has been measured so far, because no
wide bench builds yet (Known issues). The specification's worst latency is
the default build's 314 cycles, because the wide build keeps the schedule.

| Figure | Measured | Target | Met | Measured by |
|---|---|---|---|---|
| Model alone, 10,000 single muons, 1.5 to 100 GeV/c: RMS of (chip - double fit) / RMS of (double fit - truth), q/pT, phi0, cot(theta), z0 | 0.0022, 0.0049, 0.0165, 0.0130 | at most 0.05 | yes | `make accuracy-wide` |
| Same run, mean of (chip - double fit) / RMS of (double fit - truth) | 0.0000, 0.0004, 0.0001, 0.0015 | at most 0.01 | yes | `make accuracy-wide` |
| Same run, chi-square within 5 % or 0.5 of the double fit, both views | 100 % of 10,000 fits | at least 99 % | yes | `make accuracy-wide` |
| Model alone, efficiency for pT of 1.5 GeV/c or more, 1,000 events with 300 noise stubs | 0.9970 (997 of 1,000) | at least 0.95 | yes | `make accuracy-wide` |
| Same run, unmatched tracks per event | 0.001 | at most 1.0 | yes | `make accuracy-wide` |
| Model alone on the stimulus of `make efficiency-wide` (2,000 events, 300 noise stubs), efficiency and unmatched tracks per event | 0.9975 (1,995 of 2,000), 0.001 | at least 0.95, at most 1.0 | yes | `MTF_WIDE=1 python3 model/compare.py build/wide_targets/efficiency-wide/stim.hex - --double` |
| RTL against the model, the five fit figures on 10,000 muons | not measured, the wide bench does not build | exact, as above | no | `make fit-accuracy-wide` |
| RTL efficiency and unmatched tracks, 2,000 events with 300 noise stubs | not measured, the wide bench does not build | 0.95, 1.0 | no | `make efficiency-wide` |
| RTL throughput at 384 stubs over 1,000 events, worst latency | not measured, the wide bench does not build | no drop, at most 320 cycles | no | `make throughput-wide` |

## Synthesis

Every unit is synthesized for IHP SG13G2 at 80 MHz at full size (`make
synth SYNTH_TOP=<unit>`), and its data pins are timed at the slow corner
before placement. The method and the worst paths are in
`doc/implementation.rst` (Synthesis).

| Unit | Cells | Flip-flops | Area (um^2) | SRAM macros | Worst reg-to-reg slack | Measured by |
|---|---|---|---|---|---|---|
| `mtf_link_rx` | 45,326 | 12,485 | 1,165,712 | 0 | +7.67 ns | `make synth SYNTH_TOP=mtf_link_rx` |
| `mtf_stub_fmt` | 88,210 | 4,454 | 1,084,614 and 1,615,652 of macros | 32 (1P 64x64) | +5.34 ns | `make synth SYNTH_TOP=mtf_stub_fmt` |
| `mtf_stub_buf` | 5,890 | 996 | 109,537 and 3,451,233 of macros | 60 (2P 256x16) | +8.98 ns | `make synth SYNTH_TOP=mtf_stub_buf` |
| `mtf_ht` (array and readout joined) | 510,220 | 79,509 | 8,231,434 | 0 | +5.33 ns | `make synth SYNTH_TOP=mtf_ht` |
| `mtf_stub_collect` | 465,335 | 76,686 | 7,532,971 | 0 | +7.90 ns | `make synth SYNTH_TOP=mtf_stub_collect` |
| `mtf_rz_filter` | 377,875 | 29,793 | 5,060,539 | 0 | +4.71 ns | `make synth SYNTH_TOP=mtf_rz_filter` |
| `mtf_kf` (glue and eight engines) | 1,818,629 | 197,885 | 28,652,306 | 0 | +3.71 ns | `make synth SYNTH_TOP=mtf_kf SYNTH_LIST=rtl/mtf_kf.f SYNTH_SHELLS=mtf_kf_engine 'SYNTH_SHELL_KEEP=g_engine[0].u_engine'` |
| `mtf_track_sel` | 141,703 | 26,399 | 2,640,066 | 0 | +5.73 ns | `make synth SYNTH_TOP=mtf_track_sel` |
| `mtf_out` | 9,034 | 2,760 | 246,659 | 0 | +9.47 ns | `make synth SYNTH_TOP=mtf_out` |
| `mtf_regs` | 34,985 | 8,012 | 756,726 | 0 | +9.07 ns | `make synth SYNTH_TOP=mtf_regs` |
| `mtf_top`, sum of the ten units | 3,497,207 | 438,979 | 55,480,564 and 5,066,885 of macros | 92 | +3.71 ns | the runs above |

## Timing between units

The top glue was timed at the small size only, with every unit as its timing
model (`make synth SYNTH_TOP=mtf_top SYNTH_SIZE=small`, ideal clock, setup
at the slow corner and hold at both), and the run passes. The models and
what they leave out are described in `doc/implementation.rst` (Timing
between units).

| Check | Worst slack | Path |
|---|---|---|
| Setup, slow corner | +4.61 ns | `u_rz_filter/m_job_tag[3]` to `u_kf/s_job_tag[3]` |
| Hold, fast corner | +0.17 ns | `u_link_rx/m_raw_valid[0]` to `u_stub_fmt/s_raw_valid[0]` |
| Hold, slow corner | +0.09 ns | same path |
| Setup into `mtf_ht`, `cfg_r_nom` | +6.15 ns | `u_regs/cfg_r_nom[1]` |
| Hold into the `mtf_stub_fmt` SRAM data, `geo_wdata` | +0.42 ns fast, +0.53 ns slow | `u_regs/geo_wdata[0]` |

## Layout

`make pnr` lays out every unit at the small configuration, with
`mtf_rz_filter` and `mtf_kf` in pieces. The pass criteria, the RTL and
scripts that each run used and the run times are in
`doc/implementation.rst` (Layout).

| Unit, small size | Cells | Area (um^2) | Die | Setup slow / fast | Hold slow / fast | Routed, DRC | Result | Measured by |
|---|---|---|---|---|---|---|---|---|
| `mtf_out` | 10,808 | 225,768 | 791 x 791 um | +4.05 / +4.62 ns | +0.28 / +0.19 ns | 10,904 nets, 0 DRC | pass, 42 min | `make pnr/mtf_out` |
| `mtf_link_rx` | 9,671 | 208,433 | 753 x 753 um | +3.51 / +4.73 ns | +0.34 / +0.19 ns | 9,710 nets, 0 DRC | pass, 13 min | `make pnr/mtf_link_rx` |
| `mtf_stub_buf` | 9,844 | 211,826 | 763 x 763 um | +4.77 / +7.21 ns | +0.37 / +0.19 ns | 9,937 nets, 0 DRC | pass, 11 min | `make pnr/mtf_stub_buf` |
| `mtf_ht` | 14,786 | 210,977 | 852 x 852 um | +1.82 / +6.09 ns | +0.39 / +0.17 ns | 14,862 nets, 0 DRC | pass, 141 min | `make pnr/mtf_ht` |
| `mtf_stub_collect` | 24,055 | 422,245 | 1,023 x 1,023 um | +4.08 / +6.87 ns | +0.44 / +0.18 ns | 24,411 nets, 0 DRC | pass, 21 min | `make pnr/mtf_stub_collect` |
| `mtf_regs` | 8,431 | 132,402 | 614 x 614 um | +3.52 / +4.53 ns | +0.26 / +0.19 ns | 8,564 nets, 0 DRC | pass, 13 min | `make pnr/mtf_regs` |
| `mtf_stub_fmt` | 15,577 and 8 macros | 190,557 and 403,913 of macros | 1,690 x 760 um | +0.74 / +5.65 ns | +0.23 / +0.16 ns | 16,032 nets, 0 DRC | pass, 134 min, with an earlier tile placement and input delay (known issues) | `make pnr/mtf_stub_fmt` |
| `mtf_rz_filter` (filter, seeds as shells) | 39,609 | 658,547 | 1,343 x 1,343 um | +3.22 / +4.89 ns | +0.32 / +0.15 ns | 40,499 nets, 0 DRC | pass in the second run, 59 min | `make pnr/mtf_rz_filter` |
| `mtf_rz_seed` (piece of `mtf_rz_filter`) | 9,891 | 112,364 | 669 x 669 um | +1.53 / +5.91 ns | +0.43 / +0.19 ns | 10,074 nets, 0 DRC | pass, 88 min | `make pnr/mtf_rz_seed` |
| `mtf_kf_recip` (piece of `mtf_kf`) | 6,107 | 68,729 | 531 x 531 um | +3.73 / +6.81 ns | +0.39 / +0.17 ns | 6,132 nets, 0 DRC | pass, 53 min | `make pnr/mtf_kf_recip` |
| `mtf_kf_meta_ram` (piece of `mtf_kf`) | 3,554 | 65,433 | 503 x 503 um | +5.90 / +7.67 ns | +0.37 / +0.20 ns | 3,568 nets, 0 DRC | pass, 11 min | `make pnr/mtf_kf_meta_ram` |
| `mtf_kf_view_residual` (piece of `mtf_kf`) | 9,358 | 142,106 | 676 x 676 um | +1.56 / +5.94 ns | +0.34 / +0.19 ns | 9,692 nets, 0 DRC | pass, 41 min | `make pnr/mtf_kf_view_residual` |
| `mtf_kf_prep` (piece of `mtf_kf`) | 9,052 | 117,121 | 655 x 655 um | +2.50 / +6.28 ns | +0.32 / +0.16 ns | 9,501 nets, 0 DRC | pass, 29 min | `make pnr/mtf_kf_prep` |
| `mtf_kf_update` (piece of `mtf_kf`, stages and reciprocal as shells) | 860 | 19,407 | 1,200 x 1,200 um, set by its 7,182 ports | +4.10 / +4.64 ns | +0.20 / +0.13 ns | 4,384 nets, 0 DRC | pass, 27 min | `make pnr/mtf_kf_update` |
| `mtf_kf_layer_ram` (piece of `mtf_kf`) | 7,748 | 142,561 | 715 x 715 um | +5.46 / +7.48 ns | +0.31 / +0.20 ns | 7,767 nets, 0 DRC | pass, 19 min | `make pnr/mtf_kf_layer_ram` |
| `mtf_kf_engine` (piece of `mtf_kf`, update and RAMs as shells) | 15,362 | 169,267 | 779 x 779 um | +0.90 / +3.81 ns | +0.33 / +0.19 ns | 16,463 nets, 0 DRC | pass, 25 min | `make pnr/mtf_kf_engine` |
| `mtf_kf_x_ram` (piece of `mtf_kf`) | 11,537 | 212,691 | 868 x 868 um | +5.27 / +7.43 ns | +0.30 / +0.20 ns | 11,555 nets, 0 DRC | pass, 24 min | `make pnr/mtf_kf_x_ram` |
| `mtf_kf_view_product` (piece of `mtf_kf`) | 22,812 | 258,568 | 1,097 x 1,097 um | +1.04 / +5.73 ns | +0.47 / +0.19 ns | 22,906 nets, 0 DRC | pass, 23 min | `make pnr/mtf_kf_view_product` |
| `mtf_kf_view_numerator` (piece of `mtf_kf`) | 13,269 | 159,010 | 774 x 774 um | +1.47 / +5.92 ns | +0.38 / +0.19 ns | 13,604 nets, 0 DRC | pass, 63 min | `make pnr/mtf_kf_view_numerator` |
| `mtf_kf_view_product_rz` (piece of `mtf_kf`) | 22,689 | 257,550 | 1,094 x 1,094 um | +0.99 / +5.72 ns | +0.41 / +0.17 ns | 22,769 nets, 0 DRC | pass, 37 min | `make pnr/mtf_kf_view_product_rz` |
| `mtf_kf_view_numerator_rz` (piece of `mtf_kf`) | 13,288 | 159,148 | 777 x 777 um | +1.47 / +5.94 ns | +0.30 / +0.19 ns | 13,628 nets, 0 DRC | pass, 30 min | `make pnr/mtf_kf_view_numerator_rz` |
| `mtf_kf_view_gain` (piece of `mtf_kf`) | 25,907 | 299,095 | 1,161 x 1,161 um | +1.06 / +5.77 ns | +0.32 / +0.14 ns | 26,119 nets, 0 DRC | pass, 51 min | `make pnr/mtf_kf_view_gain` |
| `mtf_kf_view_state` (piece of `mtf_kf`) | 15,519 | 181,246 | 843 x 843 um | +0.88 / +5.68 ns | +0.42 / +0.20 ns | 15,836 nets, 0 DRC | pass in the second run, 32 min | `make pnr/mtf_kf_view_state` |
| `mtf_kf_p_ram` (piece of `mtf_kf`) | 21,840 | 405,128 | 1,176 x 1,176 um | +3.89 / +6.91 ns | +0.48 / +0.20 ns | 21,813 nets, 0 DRC | pass, 41 min | `make pnr/mtf_kf_p_ram` |
| `mtf_kf` (glue, engines, prep and reciprocal as shells) | 29,224 | 447,964 | 1,186 x 1,186 um | +0.39 / +3.28 ns | +0.48 / +0.20 ns | 30,621 nets, 0 DRC | pass, 30 min | `make pnr/mtf_kf` |
| `mtf_track_sel` | 30,734 | 510,881 | 1,125 x 1,125 um | +3.37 / +6.56 ns | +0.46 / +0.19 ns | 30,772 nets, 0 DRC | pass, 54 min | `make pnr/mtf_track_sel` |

Cells after synthesis of each piece are from `make pnr/<piece>
PNR_STAGE=synth`, with the children of a parent as port shells
(`doc/implementation.rst`, Units in pieces).

| Piece | Children as port shells | Copies in the small top | Cells after synthesis | Layout |
|---|---|---|---|---|
| `mtf_rz_filter` | `mtf_rz_seed` | 1 | 24,553 | pass in the second run |
| `mtf_rz_seed` | none | 16 | 9,706 | pass |
| `mtf_kf` | engine, prep, reciprocal | 1 | 22,923 | pass |
| `mtf_kf_engine` | `mtf_kf_update` and its four RAMs | 2 | 13,339 | pass |
| `mtf_kf_layer_ram`, `mtf_kf_meta_ram`, `mtf_kf_p_ram`, `mtf_kf_x_ram` | none (`mtf_ram_1r1w`, 16 words of 87, 40, 242 and 129 bits) | 2 each | 5,692, 2,643, 15,625, 8,431 | pass |
| `mtf_kf_prep` | none | 2 | 7,917 | pass |
| `mtf_kf_recip` | none | 5 | 5,948 | pass |
| `mtf_kf_update` | reciprocal and the five view stages | 2 | 3,936 | pass in the third run |
| `mtf_kf_view_product`, `_rz` | none | 2 each | 27,745, 27,497 | pass |
| `mtf_kf_view_numerator`, `_rz` | none | 2 each | 12,533, 12,578 | pass |
| `mtf_kf_view_residual` | none | 4 | 6,899 | pass |
| `mtf_kf_view_gain` | none | 4 | 30,383 | pass |
| `mtf_kf_view_state` | none | 4 | 15,219 | pass in the second run |

## Known issues

Each line is a failing check, a missed target or a part not built yet, with
its reason. This is not release 1.0, because `make pnr` does not pass.

- `make pnr` does not pass on this tree, because `mtf_stub_fmt` does not
  route with its current tile placement (below). Every other unit and piece
  passes with this tree's RTL and scripts (the layout table), each in its
  own run of `make pnr/<unit>`.
- The `mtf_kf` glue layout has +0.39 ns of setup slack at the slow corner
  from `s_job_tag[2]` to `pend_job_reg` against the assumed 3.75 ns input
  delay (`make pnr/mtf_kf`), where the join of unit models gave this input
  +1.21 ns before layout (`make build/synth_small/mtf_kf/model_slow.lib
  SYNTH_SIZE=small`).
- `mtf_stub_fmt` misses its layout with the SRAM tiles' pins on the Metal2
  tracks after two attempts: the first left 133 violations where one tile
  row was off the track grid, and the second, with the placement of
  `syn/macro_rows.tcl` (0.25 um past a track, 225 of 342 pins on a track)
  and a 0.2 ns minimum input delay, was stopped in detailed routing after
  27 iterations with 115 shorts and spacing faults on Metal4, Metal5 and
  TopMetal1 (`make pnr/mtf_stub_fmt`). The best figure is the passing
  layout of the table, with the tiles where `place_macro` put them (0.36 um
  past a track, 217 pins) and the common 0.5 ns minimum input delay, which
  also has 18 slew and 13 capacitance violations of at most 0.14 ns that
  the pass criteria do not count.
- `mtf_kf_update` repairs hold to a margin of 0.1 ns instead of 0.2 ns,
  because repair after clock-tree synthesis reached its buffer cap with
  every hold slack already above +0.118 ns (`make pnr/mtf_kf_update`).
- `mtf_stub_buf` at full size meets hold after clock-tree synthesis only
  with its ports timed against a clock 0.8 ns late, a budget for the top
  tree's insertion delay that the run's own tree exceeds at every macro
  (+0.20 ns worst hold, `make pnr/mtf_stub_buf PNR_SIZE=full
  PNR_STAGE=cts`). It has not been placed after clock-tree synthesis or
  routed at full size.
- Units other than `mtf_stub_fmt` keep a minimum input delay of 0.5 ns,
  while their neighbours' flops reach them from 0.23 ns, so their layouts
  repair hold against a later arrival than the top gives them.
- The paths between units are timed at the small size only, with an ideal
  clock and no wires, and their hold slack of +0.09 ns at the slow corner
  and +0.17 ns at the fast one (`make synth SYNTH_TOP=mtf_top
  SYNTH_SIZE=small`) is the skew that the top clock tree may have.
  The full-size unit models have not been built and joined.
- The proofs of `.ci/run` have a wall-clock limit of 20 minutes each, and
  on a machine loaded to about three times its cores `out_frames` and
  `contract_mtf_out` reached it in one run, so such a run fails.
- The close IDs of `mtf_link_rx` are proven at the small size only, where
  lane 0 wins every vote, and at 12 lanes the bound checker compares them
  with lane 0 only where every header of the window agrees.
- Between resets `event_once` keeps the slot timer locked. The starts of
  `mtf_link_rx` under unlock and relock are proven on the unit alone
  (`make formal/link_rx_relock`), whose timer takes from the RTL that a
  header meets the `CTRL` value of the following cycle, which the
  specification does not state, and they are not yet part of the
  composition. No formal run reaches an abort trailer, which needs about
  460 cycles from reset, and simulation sends one (`reset_mid_frame`,
  `reset_dp`, `reset_apb_mid_frame`).
- The header's `DROPPED` count saturates at 255, so after 256 or more
  events dropped in a row the next header's tag is not the last one plus
  one plus `DROPPED`, and the order properties make an exception at 255.
- M11 is proven equivalent only while `S >= V - 3` in every Kalman update,
  a premise that needs a positive semidefinite covariance, which every
  simulation asserts (`a_s_floor`, `a_cov_psd`) and no proof covers
  (`make mutants/sby/M11` and its three lemmas).
- M24 is proven equivalent in the small configuration only, because at full
  size the `stream_reg` partition of eqy does not fit in memory.
- The mutant rows were drawn from files that were never committed, so
  `dv/mutants/draw.py` on the committed files does not give them again.
- `m_axis_tvalid` of `mtf_out` and `s_axis_tready` of `mtf_link_rx` are
  gated by `rst_n` so that no port takes or offers a transfer in reset.
  Neither comes straight from a flop, and `rst_n` to `m_axis_tvalid` is the
  worst setup path of the `mtf_out` layout (`make pnr/mtf_out`).
- No legal stimulus drops a fit, so a set `FIT_DROP` and the reset rule of
  `FIT_DROP_CNT` are checked against the RTL only in `unit/kf` or not at
  all, and the model's fit schedule rests on two readings that the
  specification leaves open (`doc/verification.rst`, Test plan).
- The reset cases one edge before a counting bound can fail only by
  over-counting, because the specification allows any part of the count
  there, and with the reset at the slot start the bench still accepts any
  part of `LIST_FULL_CNT`, where the specification says none
  (`doc/verification.rst`, Test plan).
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
- No wide bench builds, and the wide build fails the Verilator lint
  (`make lint-verilator/rtl/mtf_top_wide.f/mtf_top`, and the same for
  `rtl/mtf_top_wide_small.f`). `mtf_top` passes 32 bits of each stub beat
  to `mtf_stub_fmt`, which takes 39 in the wide build to reach the bend at
  `[38:32]`. Every case of `WIDE_CASES` and `WIDE_SMALL_CASES` therefore
  fails at its bench build, and the wide build's RTL figures are not
  measured. slang and Yosys accept the narrower connection without a
  warning, and `make elab-wide-small` passes.
- In this tree the wide slang lint and `make elab-wide` also stop at
  `mtf_regs.v`, whose scattering window has no wide branch yet.
- The edge-column cover point of `mtf_cover_chk` counts the default `QPT`
  LSB, so it would not be hit by the wide build's edge tracks. The wide
  cases are not part of `make coverage`.
