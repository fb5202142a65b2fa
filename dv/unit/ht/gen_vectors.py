#!/usr/bin/env python3
"""Write the Hough unit bench vectors (stimulus and expected candidates) from the model.

Usage: python3 dv/unit/ht/gen_vectors.py [--wide] [--model DIR] [--out FILE]

Every expected value comes from model/mtf_front.py (ht_fill, ht_readout), or from the model in
DIR. With --wide the model runs with MTF_WIDE=1 and the file is the wide build's,
dv/unit/ht/ht_wide_vectors.txt. The file is read by dv/unit/ht/tb_ht.sv. Line kinds:

  C thresh ht_kr margin r0 .. r5      configuration for the events that follow
  E name gap good_mask                new event, gap idle cycles after the previous slot
  S cycle lane phi r z inc col_lo col_hi win_valid ovl
  X count ovf                         expected count and overflow flag
  K rank col bin count lo0 hi0 .. lo5 hi5
  R offset length                     reset from this event's S_F + offset, for length cycles
"""

import argparse
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
PRE = argparse.ArgumentParser(add_help=False)
PRE.add_argument("--wide", action="store_true")
PRE.add_argument("--model", default=os.path.join(HERE, "..", "..", "..", "model"))
PRE_ARGS, _ = PRE.parse_known_args()
if PRE_ARGS.wide:
    os.environ["MTF_WIDE"] = "1"
sys.path.insert(0, os.path.abspath(PRE_ARGS.model))

import mtf_config  # noqa: E402
import mtf_formats as fmt  # noqa: E402
import mtf_front as front  # noqa: E402

N_SLOT_CYCLES = fmt.STUB_LAST + 1     # stub cycles of one event, S_F to S_F + 35
CONFIG_GAP = 40                       # idle cycles before an event with a new configuration
ALL_GOOD = (1 << fmt.N_LANE) - 1
PHI_MIN = -(1 << (fmt.PHI_W - 1))
PHI_MAX = (1 << (fmt.PHI_W - 1)) - 1
INC_MAX = (1 << fmt.INC_W) - 1
BIN_PHI = 1 << fmt.PHI_BIN_SHIFT      # one bin in phi LSB
COL_CENTRE = fmt.N_COL // 2
WIDE_COLS = 64

if PRE_ARGS.wide and fmt.N_COL != WIDE_COLS:
    sys.exit(f"the model in {PRE_ARGS.model} has {fmt.N_COL} columns with MTF_WIDE=1, "
             f"not {WIDE_COLS}")


class Event:
    def __init__(self, name, gap=0, good=ALL_GOOD, config=None):
        self.name = name
        self.gap = gap
        self.good = good
        self.config = config
        self.reset = None                              # (offset, length)
        self.lanes = [[] for _ in range(fmt.N_LANE)]   # (cycle, FStub)

    def add(self, lane, stub, cycle=None):
        used = {c for c, _ in self.lanes[lane]}
        if cycle is None:
            cycle = min(set(range(N_SLOT_CYCLES)) - used)
        assert cycle not in used and 0 <= cycle < N_SLOT_CYCLES
        assert len(self.lanes[lane]) < fmt.N_STUB
        self.lanes[lane].append((cycle, stub))

    def room(self, lane):
        return fmt.N_STUB - len(self.lanes[lane])


def make_config(thresh=1, ht_kr=0, margin=0, r_nom=(0,) * fmt.N_LAYER):
    cfg = mtf_config.Config()
    cfg.ht_thresh = thresh
    cfg.ht_kr = ht_kr
    cfg.collect_margin = margin
    cfg.r_nom = list(r_nom)
    return cfg


def stub(phi, inc=0, col_lo=0, col_hi=fmt.N_COL - 1, win_valid=True, r=0, z=0, ovl=False):
    return front.FStub(phi=phi, r=r, z=z, inc=inc, col_lo=col_lo, col_hi=col_hi,
                       win_valid=win_valid, ovl=ovl)


def bin_phi(bin_index, offset=BIN_PHI // 2):
    """A phi inside bin j when the increment is zero."""
    return (bin_index - fmt.N_BIN // 2) * BIN_PHI + offset


def cell(event, col, bin_index, layers, lane_of=None):
    """Votes for exactly cell (col, bin) on the given layers."""
    for layer in layers:
        lane = 2 * layer + (lane_of(layer) if lane_of else 0)
        if event.room(lane) == 0:
            lane ^= 1
        event.add(lane, stub(bin_phi(bin_index), col_lo=col, col_hi=col))


# DIRECTED CASES
def edge_events(rng):
    cfg = make_config(thresh=1)
    events = []
    ev = Event("edge_bin0_all_columns", gap=CONFIG_GAP, config=cfg)
    ev.add(0, stub(bin_phi(0, 0)))
    events.append(ev)
    ev = Event("edge_bin63_top")
    ev.add(3, stub(bin_phi(fmt.N_BIN - 1, BIN_PHI - 1)))
    events.append(ev)
    ev = Event("edge_below_and_above_array")
    ev.add(0, stub(bin_phi(-3)))
    ev.add(1, stub(bin_phi(fmt.N_BIN + 2)))
    ev.add(2, stub(PHI_MIN, inc=INC_MAX))
    ev.add(3, stub(PHI_MAX, inc=INC_MAX))
    events.append(ev)
    ev = Event("edge_column0_and_31")
    ev.add(4, stub(bin_phi(10), inc=700, col_lo=0, col_hi=0))
    ev.add(5, stub(bin_phi(50), inc=700, col_lo=fmt.N_COL - 1, col_hi=fmt.N_COL - 1))
    ev.add(6, stub(bin_phi(0, 0), inc=2000, col_lo=0, col_hi=3))
    ev.add(7, stub(bin_phi(63, 4000), inc=2000, col_lo=28, col_hi=31))
    events.append(ev)
    ev = Event("edge_qpt_near_zero")
    for layer in range(fmt.N_LAYER):
        ev.add(2 * layer, stub(bin_phi(31, 100 + 600 * layer), inc=300 + 40 * layer,
                               col_lo=COL_CENTRE - 1, col_hi=COL_CENTRE))
    events.append(ev)
    ev = Event("edge_window_invalid")
    ev.add(8, stub(bin_phi(20), win_valid=False, col_lo=5, col_hi=4))
    ev.add(9, stub(bin_phi(21), col_lo=7, col_hi=7))
    events.append(ev)
    ev = Event("edge_steep_increment")
    ev.add(10, stub(bin_phi(32, 0), inc=INC_MAX))
    ev.add(11, stub(bin_phi(32, 17), inc=INC_MAX // 3))
    events.append(ev)
    ev = Event("edge_empty_event")
    events.append(ev)
    return events


def tie_events(rng):
    cfg = make_config(thresh=2)
    events = []
    two = [0, 1]
    ev = Event("tie_same_column_bins", gap=CONFIG_GAP, config=cfg)
    cell(ev, 20, 10, two)
    cell(ev, 20, 11, two)
    cell(ev, 5, 40, two)
    cell(ev, 5, 41, [0, 1, 2])
    events.append(ev)
    ev = Event("tie_centre_pair")
    cell(ev, 15, 30, two)
    cell(ev, 16, 30, two)
    cell(ev, 15, 50, two)
    cell(ev, 16, 51, two)
    cell(ev, 16, 5, two)
    cell(ev, 15, 4, two)
    events.append(ev)
    ev = Event("tie_inner_outer")
    cell(ev, 14, 20, two)
    cell(ev, 15, 20, two)
    cell(ev, 16, 40, two)
    cell(ev, 17, 40, two)
    cell(ev, 3, 8, two)
    cell(ev, 2, 9, two)
    cell(ev, 28, 60, two)
    cell(ev, 29, 59, two)
    events.append(ev)
    ev = Event("tie_count_beats_key")
    cell(ev, 10, 33, two)
    cell(ev, 9, 34, [0, 1, 2])
    cell(ev, 22, 12, [0, 1, 2])
    cell(ev, 21, 12, [0, 1, 2, 3])
    cell(ev, 22, 13, [0, 1, 2, 3, 4])
    events.append(ev)
    ev = Event("tie_rank_order")
    cell(ev, 0, 1, [0, 1, 2, 3, 4])
    cell(ev, 31, 3, [0, 1, 2, 3, 4])
    cell(ev, 15, 60, [0, 1, 2])
    cell(ev, 16, 2, [0, 1, 2])
    cell(ev, 16, 0, [0, 1, 2])
    cell(ev, 8, 20, [0, 1, 2, 3, 4, 5])
    cell(ev, 24, 20, [0, 1, 2, 3])
    events.append(ev)
    ev = Event("tie_plateau")
    for col in range(10, 13):
        for bin_index in range(30, 33):
            cell(ev, col, bin_index, two, lane_of=lambda layer, c=col: (c + layer) & 1)
    events.append(ev)
    return events


def dense_column_events(rng):
    cfg = make_config(thresh=4)
    events = []
    ev = Event("column_eight_fives_then_six", gap=CONFIG_GAP, config=cfg)
    for k in range(8):
        cell(ev, 20, 2 * k, [0, 1, 2, 3, 4])
    cell(ev, 20, 16, [0, 1, 2, 3, 4, 5])
    for k in range(9, 14):
        cell(ev, 20, 2 * k, [1, 2, 3, 4], lane_of=lambda layer: 1)
    events.append(ev)
    ev = Event("column_pair_sixty_four_kept")
    for k in range(fmt.N_BIN // 2):
        layers = [0, 1, 2, 3, 4, 5] if k % 7 == 3 else [0, 1, 2, 3] if k % 3 else [1, 2, 3, 4, 5]
        cell(ev, 12, 2 * k, layers, lane_of=lambda layer, k=k: k & 1)
        cell(ev, 19, 2 * k + 1, layers[:4], lane_of=lambda layer, k=k: (k + 1) & 1)
    events.append(ev)
    ev = Event("column_pair_both_full", gap=CONFIG_GAP, config=make_config(thresh=1))
    for k in range(fmt.N_BIN // 2):
        cell(ev, 13, 2 * k, [k % fmt.N_LAYER])
        cell(ev, 18, 2 * k + 1, [(k + 3) % fmt.N_LAYER])
    events.append(ev)
    return events


def overflow_events(rng):
    cfg = make_config(thresh=3)
    events = []
    for total in (23, 24, 25, 40):
        ev = Event(f"cap_{total}_kept", gap=CONFIG_GAP if total == 23 else 0,
                   config=cfg if total == 23 else None)
        blocks = rng.sample([(a, b) for a in range(fmt.N_COL // 3) for b in range(fmt.N_BIN // 3)],
                            total)
        for a, b in sorted(blocks):
            col = 3 * a + rng.randrange(2)
            bin_index = 3 * b + rng.randrange(2)
            count = rng.choice([3, 4, 4, 5, 5, 6])
            layers = rng.sample(range(fmt.N_LAYER), count)
            cell(ev, col, bin_index, layers, lane_of=lambda layer: rng.randrange(2))
        events.append(ev)
    return events


def mask_events(rng):
    cfg = make_config(thresh=5)
    events = []
    for name, good in (("mask_none", ALL_GOOD), ("mask_lane4", ALL_GOOD & ~(1 << 4)),
                       ("mask_lanes_4_5", ALL_GOOD & ~(3 << 4)), ("mask_all", 0)):
        ev = Event(name, gap=CONFIG_GAP if name == "mask_none" else 0, good=good,
                   config=cfg if name == "mask_none" else None)
        cell(ev, 7, 7, range(6))
        cell(ev, 25, 40, range(6), lane_of=lambda layer: 1)
        cell(ev, 25, 44, range(5))
        ev.add(5, stub(bin_phi(44), col_lo=25, col_hi=25))
        cell(ev, 3, 60, [0, 1, 2, 4, 5])
        events.append(ev)
    return events


def page_events(rng):
    cfg = make_config(thresh=2)
    events = []
    for index in range(4):
        ev = Event(f"page_switch_{index}", gap=CONFIG_GAP if index == 0 else 0,
                   config=cfg if index == 0 else None)
        for k in range(5):
            cell(ev, (7 * index + 6 * k) % fmt.N_COL, (13 * index + 11 * k) % fmt.N_BIN,
                 [0, 1, 2])
        events.append(ev)
    return events


def reset_events(rng):
    cfg = make_config(thresh=2)
    events = []
    plan = [("reset_before", 0, None), ("reset_in_stub_window", 0, (20, 5)),
            ("reset_after_stub_window", 0, None), ("reset_keep", 0, None),
            ("reset_in_readout", 0, (50, 3)), ("reset_after_readout", 20, None)]
    for index, (name, gap, reset) in enumerate(plan):
        ev = Event(name, gap=CONFIG_GAP if index == 0 else gap, config=cfg if index == 0 else None)
        ev.reset = reset
        for k in range(6):
            cell(ev, (5 * index + 9 * k) % fmt.N_COL, (7 * index + 17 * k) % fmt.N_BIN,
                 [0, 1, 2, 3], lane_of=lambda layer: rng.randrange(2))
        events.append(ev)
    return events


def window_events(rng):
    events = []
    configs = [
        make_config(thresh=1, ht_kr=0x1F000, margin=0, r_nom=(7360, 11200, 16000, 21760, 28160, 34560)),
        make_config(thresh=1, ht_kr=(1 << 18) - 1, margin=0xFFFF,
                    r_nom=(0xFFFF, 1, 0x8000, 0x4000, 0x1234, 0)),
        make_config(thresh=1, ht_kr=0x00400, margin=300, r_nom=(0, 100, 200, 300, 400, 500)),
    ]
    for index, cfg in enumerate(configs):
        ev = Event(f"window_config_{index}", gap=CONFIG_GAP, config=cfg)
        corners = [(0, 0), (0, 63), (31, 0), (31, 63), (15, 32), (16, 31), (8, 17), (23, 46)]
        for col, bin_index in corners:
            cell(ev, col, bin_index, [rng.randrange(fmt.N_LAYER)])
        events.append(ev)
    return events


# WIDE BUILD
def wide_events(rng):
    """Centre, stage boundaries, edges, a full stage and the cap across both halves."""
    events = []
    two = [0, 1]
    ev = Event("wide_centre_tie", gap=CONFIG_GAP, config=make_config(thresh=2))
    cell(ev, 31, 30, two)
    cell(ev, 32, 30, two)
    cell(ev, 31, 50, two)
    cell(ev, 32, 51, two)
    cell(ev, 32, 5, two)
    cell(ev, 31, 4, two)
    cell(ev, 31, 12, [0, 1, 2])
    cell(ev, 32, 13, [0, 1, 2])
    events.append(ev)
    ev = Event("wide_stage_boundaries")
    # 30 and 29 are the outer and inner columns of stages 0 and 1, 33 and 34 likewise
    cell(ev, 30, 20, two)
    cell(ev, 29, 20, two)
    cell(ev, 33, 40, two)
    cell(ev, 34, 41, two)
    cell(ev, 31, 60, two)
    cell(ev, 30, 61, two)
    cell(ev, 33, 8, two)
    cell(ev, 32, 9, two)
    cell(ev, 2, 44, two)
    cell(ev, 1, 45, [0, 1, 2])
    cell(ev, 61, 25, [0, 1, 2])
    cell(ev, 62, 26, two)
    events.append(ev)
    ev = Event("wide_edge_columns")
    cell(ev, 0, 0, [0, 1, 2, 3])
    cell(ev, 63, 63, [0, 1, 2, 3])
    cell(ev, 0, 63, [2, 3, 4])
    cell(ev, 63, 0, [2, 3, 4])
    cell(ev, 1, 1, [0, 1, 2, 3])
    cell(ev, 62, 62, [0, 1, 2, 3, 4])
    events.append(ev)
    ev = Event("wide_edge_increment", gap=CONFIG_GAP, config=make_config(thresh=1))
    ev.add(4, stub(bin_phi(10), inc=700, col_lo=0, col_hi=0))
    ev.add(5, stub(bin_phi(50), inc=700, col_lo=fmt.N_COL - 1, col_hi=fmt.N_COL - 1))
    ev.add(6, stub(bin_phi(0, 0), inc=2000, col_lo=0, col_hi=5))
    ev.add(7, stub(bin_phi(63, 4000), inc=2000, col_lo=58, col_hi=63))
    ev.add(8, stub(bin_phi(32, 100), inc=1500))
    ev.add(9, stub(bin_phi(20, 3000), inc=INC_MAX // 2, col_lo=25, col_hi=38))
    events.append(ev)
    ev = Event("wide_stage_sixty_four_kept", gap=CONFIG_GAP, config=make_config(thresh=4))
    for k in range(fmt.N_BIN // 2):
        layers = [0, 1, 2, 3, 4, 5] if k % 7 == 3 else [0, 1, 2, 3] if k % 3 else [1, 2, 3, 4, 5]
        cell(ev, 21, 2 * k, layers, lane_of=lambda layer, k=k: k & 1)
        cell(ev, 42, 2 * k + 1, layers[:4], lane_of=lambda layer, k=k: (k + 1) & 1)
    events.append(ev)
    ev = Event("wide_stage_all_columns", gap=CONFIG_GAP, config=make_config(thresh=1))
    for k in range(fmt.N_BIN // 4):
        cell(ev, 9, 4 * k, [k % fmt.N_LAYER])
        cell(ev, 8, 4 * k + 2, [(k + 1) % fmt.N_LAYER])
        cell(ev, 54, 4 * k + 1, [(k + 2) % fmt.N_LAYER])
        cell(ev, 55, 4 * k + 3, [(k + 3) % fmt.N_LAYER])
    events.append(ev)
    cfg = make_config(thresh=3)
    for per_half in (12, 13, 25, 30):
        ev = Event(f"wide_cap_{per_half}_each_half", gap=CONFIG_GAP if per_half == 12 else 0,
                   config=cfg if per_half == 12 else None)
        for half in range(2):
            blocks = rng.sample([(a, b) for a in range(COL_CENTRE // 3) for b in range(fmt.N_BIN // 3)],
                                per_half)
            for a, b in sorted(blocks):
                col = 3 * a + rng.randrange(2) + (COL_CENTRE + 1 if half else 0)
                bin_index = 3 * b + rng.randrange(2)
                count = rng.choice([3, 4, 4, 5, 5, 6])
                layers = rng.sample(range(fmt.N_LAYER), count)
                cell(ev, col, bin_index, layers, lane_of=lambda layer: rng.randrange(2))
        events.append(ev)
    return events


# RANDOM EVENTS
def random_config(rng):
    radii = sorted(rng.randrange(5000, 36000) for _ in range(fmt.N_LAYER))
    return make_config(thresh=rng.choice([3, 4, 4, 5, 5, 5, 6]), ht_kr=rng.randrange(1 << 14, 1 << 16),
                       margin=rng.choice([0, 0, 64, 1000, rng.randrange(1 << 16)]), r_nom=radii)


def random_event(rng, name, cfg, gap, tracks):
    ev = Event(name, gap=gap, config=None)
    kr = cfg.ht_kr
    for _ in range(tracks):
        col = rng.randrange(fmt.N_COL)
        phi0 = rng.randrange(-(1 << 21) + 65536, (1 << 21) - 65536)   # 1/16 phi LSB
        frac = rng.random()
        for layer in range(fmt.N_LAYER):
            if rng.random() < 0.1:
                continue
            lane = 2 * layer + rng.randrange(2)
            if ev.room(lane) == 0:
                continue
            r = max(0, cfg.r_nom[layer] + rng.randrange(-64, 65))
            inc = front.rounded(r * kr, 16) & fmt.mask(fmt.INC_W)
            edge = phi0 - round((col + frac - COL_CENTRE) * inc)
            phi = max(PHI_MIN, min(PHI_MAX, edge // 16 + rng.randrange(-300, 301)))
            lo = max(0, col - rng.randrange(3))
            hi = min(fmt.N_COL - 1, col + rng.randrange(3))
            ev.add(lane, stub(phi, inc=inc, col_lo=lo, col_hi=hi, r=r,
                              z=rng.randrange(-30000, 30000), ovl=rng.random() < 0.1),
                   cycle=rng.choice(sorted(set(range(N_SLOT_CYCLES))
                                           - {c for c, _ in ev.lanes[lane]})))
    for lane in range(fmt.N_LANE):
        for _ in range(rng.randrange(0, ev.room(lane) + 1) // 3):
            layer = lane // 2
            r = max(0, cfg.r_nom[layer] + rng.randrange(-64, 65))
            inc = front.rounded(r * kr, 16) & fmt.mask(fmt.INC_W)
            lo = rng.randrange(-2, fmt.N_COL)
            hi = lo + rng.randrange(0, 6)
            win_valid = max(lo, 0) <= min(hi, fmt.N_COL - 1)
            ev.add(lane, stub(rng.randrange(PHI_MIN // 4, PHI_MAX // 4), inc=inc,
                              col_lo=max(lo, 0), col_hi=min(hi, fmt.N_COL - 1), win_valid=win_valid,
                              r=r),
                   cycle=rng.choice(sorted(set(range(N_SLOT_CYCLES))
                                           - {c for c, _ in ev.lanes[lane]})))
    if rng.random() < 0.2:
        ev.good = ALL_GOOD & ~(1 << rng.randrange(fmt.N_LANE))
    return ev


def random_events(rng, count):
    events = []
    cfg = None
    for index in range(count):
        tracks = rng.randrange(24, 40) if index % 5 == 4 else rng.randrange(0, 16)
        if index % 10 == 0:
            cfg = random_config(rng)
            ev = random_event(rng, f"random_{index}", cfg, CONFIG_GAP + rng.randrange(5), tracks)
            ev.config = cfg
        else:
            ev = random_event(rng, f"random_{index}", cfg, rng.choice([0, 0, 0, 1, 7]), tracks)
        events.append(ev)
    return events


# OUTPUT
def expected(ev, cfg):
    by_lane = [[s for _, s in sorted(stubs, key=lambda item: item[0])] for stubs in ev.lanes]
    page = front.ht_fill(by_lane)
    cands, count, ovf = front.ht_readout(cfg, page, ev.good)
    return cands, count, ovf


def write(events, path):
    lines = ["# Generated by dv/unit/ht/gen_vectors.py from the model (mtf_front.ht_fill, ht_readout)."]
    cfg = None
    kept_total = 0
    for ev in events:
        if ev.config is not None:
            cfg = ev.config
            assert ev.gap >= CONFIG_GAP
            lines.append("C %d %d %d %s" % (cfg.ht_thresh, cfg.ht_kr, cfg.collect_margin,
                                            " ".join(str(r) for r in cfg.r_nom)))
        lines.append("E %s %d %03x" % (ev.name, ev.gap, ev.good))
        for lane, stubs in enumerate(ev.lanes):
            for cycle, s in sorted(stubs, key=lambda item: item[0]):
                lines.append("S %d %d %d %d %d %d %d %d %d %d" % (
                    cycle, lane, s.phi, s.r, s.z, s.inc, s.col_lo, s.col_hi, int(s.win_valid),
                    int(s.ovl)))
        cands, count, ovf = expected(ev, cfg)
        kept_total += count
        lines.append("X %d %d" % (count, int(ovf)))
        for cand in cands:
            windows = " ".join("%d %d" % (lo, hi) for lo, hi in zip(cand.lo, cand.hi))
            lines.append("K %d %d %d %d %s" % (cand.rank, cand.col, cand.bin, cand.count, windows))
        if ev.reset is not None:
            lines.append("R %d %d" % ev.reset)
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")
    return kept_total


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--wide", action="store_true", help="vectors of the MTF_WIDE build")
    parser.add_argument("--model", default=PRE_ARGS.model, help="model folder")
    parser.add_argument("--out")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--random", type=int, default=60, help="random events")
    args = parser.parse_args()
    out = args.out or os.path.join(HERE, "ht_wide_vectors.txt" if args.wide else "ht_vectors.txt")
    rng = random.Random(args.seed)
    events = (edge_events(rng) + tie_events(rng) + dense_column_events(rng) + overflow_events(rng)
              + mask_events(rng) + page_events(rng) + reset_events(rng) + window_events(rng))
    if args.wide:
        events += wide_events(rng)
    events += random_events(rng, args.random)
    kept = write(events, out)
    print(f"{len(events)} events, {kept} candidates written to {out}")


if __name__ == "__main__":
    main()
