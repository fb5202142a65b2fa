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
- A NumPy toy detector (`model/toysim.py`), a bit-accurate transaction-level
  model (`model/mtf_model.py`) and a double-precision Kalman fit for
  comparison (`model/compare.py`).

## Use

```
python3 model/toysim.py --events 2000 --seed 11 --muons 1 --noise 300 --out build/mu.hex
make test CASE=fit_accuracy STIM=build/mu.hex
python3 model/compare.py build/mu.hex build/mu_tracks.out --double --print-misses
```

The test command that CI runs is `.ci/run`. Its last run on a clean clone
printed `44 passed, 0 failed`, with one known failure, in 19 minutes. It checks the tools (Verilator,
slang, Yosys with `read_slang`, Python 3 with NumPy), runs `make lint`,
`make test` and `make elab`, and prints `N passed, N failed`. Known failures
print `KNOWN-FAIL` and are listed below. Other targets, which CI does not
run: `make accuracy`, `make formal`, `make synth`.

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
| Model alone, 10,000 muons, same five fit figures | as the RTL | as above | `make accuracy` |

The two RTL runs above ran the bench binary that `make test` builds, with the
arguments that its `fit_accuracy` rule passes, and then `model/compare.py`.

Synthesis for IHP SG13G2 at 80 MHz (`make synth SYNTH_TOP=<unit>` on a file
list of the unit, slow corner, before placement and without wire parasitics,
so the slack is optimistic) has been run on seven units. Every one of them
meets setup on its register-to-register paths:

| Unit | Cells | SRAM macros | Worst register-to-register slack |
|---|---|---|---|
| `mtf_link_rx` | 45,011 | 0 | +7.58 ns |
| `mtf_stub_fmt` | 88,210 | 32 (1P 64x64) | +5.34 ns |
| `mtf_stub_buf` | 5,864 | 60 (2P 256x16) | +9.04 ns |
| `mtf_stub_collect` | 464,950 | 0 | +7.41 ns |
| `mtf_rz_filter` | 410,549 | 0 | +4.49 ns |
| `mtf_track_sel` | 145,033 | 0 | +5.54 ns |
| `mtf_out` | 9,034 | 0 | +9.47 ns |

The whole block has not been synthesized, and `make pnr` does not exist yet
(see the known issues).

## Known issues

Each line is a failing check, a missed target or a part not built yet, with
its reason.

- `top/apb_back_to_back` fails (printed as `KNOWN-FAIL`): with `psel` held
  high from one access phase into the next setup phase, APB writes are lost
  and reads return the previous read's data in the top-level bench. The same
  bus model against `mtf_regs` alone passes back-to-back transfers, so the
  cause is not found yet. Every other case leaves one idle cycle between APB
  transfers.
- Timing at 80 MHz is not shown for the whole block. `mtf_regs` and
  `mtf_kf` stop at the flow's 4,096-bit memory check, because the scattering
  table (`ms_reg`) and the pending-fit FIFO (`pend_job`) are written as arrays
  that Yosys reads as memories. Both need every entry at once, so they must be
  rewritten as flat registers, not moved to SRAM. `mtf_top` stops at the same
  check. `mtf_ht` synthesized (about 470,000 cells), and its timing run had not
  finished. Hold at the fast corner is -0.08 ns into an SRAM address pin in
  `mtf_stub_buf`, before the flow's hold repair.
- On the 2P SRAM macros, a read and a write of the same address in one cycle
  give undefined data, where the behavioural model returns the old word. The
  bank and set rotation of `mtf_stub_buf` and `mtf_track_sel` should keep
  that from happening, but no assertion checks it yet.
- `make pnr` (the OpenROAD flow to routed layout, and the gate-level test
  from X in Icarus) is not built.
- `make coverage` (90 % of lines and branches, the test plan's cover points)
  is not built.
- `make mutants` is not built. The 30 deliberate test bugs are drawn and
  listed in `dv/mutants/table.rst`, and none has been run. The Kalman and
  Hough shares should join CI now that `unit/kf` and `unit/ht` pass.
- `formal/kf_retire` fails at step 100: the engine takes its retire valid
  from the outputs of `mtf_kf_update`, so with the arithmetic cut, as the
  architecture intends for this proof, no fit retires. The other three proofs
  pass (`make formal`, depths in `doc/verification.rst`). `make formal` is
  not yet in CI.
- The small configuration for formal (`MTF_SMALL`, 2 lanes) has one layer,
  so `mtf_rz_filter` and `mtf_regs` do not elaborate there and no fit can
  form. A proof of the whole top at that size is therefore not possible, and
  `event_once` covers `mtf_out` with the chain before it cut. By reasoning,
  not by a run, two engines would also drop fits that arrive late in the
  96-cycle calendar period, which the full size does not do.
- CI takes about 19 minutes against an aim of 10, mostly the Verilator build
  of the full top level (about 9 minutes on 8 cores).
- `equal_qpt_pair` does not reach an exact tie of fitted `|QPT|`, so the
  fit-ID tie key of the track order is covered only by the model's tests.
- `CTRL.EN` cleared in mid-traffic is not tested, and `CTRL.RELOCK` only in a
  gap of empty slots.
- `LIST_FULL_CNT` and `FIT_DROP_CNT` are checked only from below, and
  `KF_SAT` only where it must be set.
