#!/usr/bin/env python3
"""Write the vertex histogram bench vectors (stimulus and expected records).

Usage: python3 dv/unit/z0_hist/gen_vectors.py [--out FILE] [--seed N] [--random N]

The expected record of every event is computed here from the rules of the
interface specification (section Vertex), independently of the RTL and of
the model. MTF_SMALL=1 in the environment selects the small configuration
(4 tracks per event) and MTF_WIDE=1 the wide weight index. The file is read
by dv/unit/z0_hist/tb_z0_hist.sv. Line kinds:

  C shift min_layers win min_sum w0 .. w31   configuration for the events that follow
  E name gap n_tracks                        new event, gap idle cycles after the previous slot
  T z0 qpt layers sat                        track of the event, in sent order
  X found z0 sum mask                        expected record, mask in hex
  R offset length                            reset from this event's marker + offset
"""

import argparse
import os
import random

SMALL = os.environ.get("MTF_SMALL", "0") not in ("", "0")
WIDE = os.environ.get("MTF_WIDE", "0") not in ("", "0")

N_TRACK = 4 if SMALL else 24
N_LAYER = 2 if SMALL else 6
QPT_SHIFT = 9 if WIDE else 10
N_BIN = 128
N_WEIGHT = 32
Z0_MIN = -(1 << 13)
Z0_MAX = (1 << 13) - 1
QPT_MAX = 1 << 16
WIN_MAX = (1 << 16) - 1
SUM_MAX = 6120
RECORD_AT = 28
RESET_GAP = 8          # idle cycles after a reset before the next marker
DEFAULT_WEIGHTS = [min(100, int(192 / (2 * i + 1) + 0.5)) for i in range(N_WEIGHT)]


class Config:
    def __init__(self, shift=6, min_layers=None, win=96, min_sum=1, weights=None):
        self.shift = shift
        self.min_layers = min(4, N_LAYER) if min_layers is None else min_layers
        self.win = win
        self.min_sum = min_sum
        self.weights = list(DEFAULT_WEIGHTS if weights is None else weights)

    def key(self):
        return (self.shift, self.min_layers, self.win, self.min_sum, tuple(self.weights))


class Track:
    def __init__(self, z0, qpt=0, layers=None, sat=False):
        assert Z0_MIN <= z0 <= Z0_MAX and 0 <= qpt <= QPT_MAX
        self.z0 = z0
        self.qpt = qpt
        self.layers = N_LAYER if layers is None else layers
        self.sat = sat


class Event:
    def __init__(self, name, config, tracks, gap=0):
        assert len(tracks) <= N_TRACK
        self.name = name
        self.config = config
        self.tracks = tracks
        self.gap = gap
        self.reset = None


# REFERENCE
def vertex(cfg, tracks):
    """Vertex record (found, z0, sum, mask) of one event's selected tracks."""
    s = cfg.shift
    hist = [0] * N_BIN
    for track in tracks:
        if track.sat or track.layers < cfg.min_layers:
            continue
        b = (track.z0 >> s) + 64
        if not 0 <= b < N_BIN:
            continue
        hist[b] += cfg.weights[min(N_WEIGHT - 1, track.qpt >> QPT_SHIFT)]

    def h(k):
        return hist[k] if 0 <= k < N_BIN else 0

    window = [h(k - 1) + h(k) + h(k + 1) for k in range(N_BIN)]
    best = max(range(N_BIN), key=lambda k: (window[k], hist[k], -k))
    total = window[best]
    found = total >= cfg.min_sum
    z0 = (best - 64) * 2 ** s + 2 ** (s - 1) if found else 0
    mask = 0
    if found:
        for index, track in enumerate(tracks):
            if abs(track.z0 - z0) <= cfg.win:
                mask |= 1 << index
    return found, z0, total, mask


# HELPERS
def z0_in_bin(shift, b, offset=None):
    """A z0 in bin b at this shift, at offset from the bin's low edge."""
    low = (b - 64) << shift
    if offset is None:
        offset = (1 << shift) // 2
    return max(Z0_MIN, min(Z0_MAX, low + offset))


def centre(shift, b):
    return ((b - 64) << shift) + (1 << (shift - 1))


# DIRECTED EVENTS
def directed(rng):
    events = []
    base = Config()

    events.append(Event("empty", base, []))
    events.append(Event("lone_centre", base, [Track(0, 1000)]))
    for shift in range(4, 9):
        cfg = Config(shift=shift)
        b = rng.randrange(N_BIN)
        z0 = z0_in_bin(shift, b, rng.randrange(1 << shift))
        events.append(Event(f"lone_shift{shift}", cfg, [Track(z0, rng.randrange(QPT_MAX + 1))]))

    # adjacent bins, unequal and equal weights
    heavy = Track(z0_in_bin(6, 40), 0)
    light = Track(z0_in_bin(6, 41), 5 << QPT_SHIFT)
    events.append(Event("adjacent_heavy_low", base, [heavy, light]))
    events.append(Event("adjacent_heavy_high", base,
                        [Track(z0_in_bin(6, 40), 5 << QPT_SHIFT), Track(z0_in_bin(6, 41), 0)]))
    events.append(Event("adjacent_equal", base,
                        [Track(z0_in_bin(6, 40), 0), Track(z0_in_bin(6, 41), 0)]))

    # equal sums apart: lowest window wins
    events.append(Event("equal_apart", base,
                        [Track(z0_in_bin(6, 90), 2 << QPT_SHIFT),
                         Track(z0_in_bin(6, 30), 2 << QPT_SHIFT)]))
    # two bins of equal weight beside a light track far away
    events.append(Event("two_bins_and_far", base,
                        [Track(z0_in_bin(6, 20), 4 << QPT_SHIFT),
                         Track(z0_in_bin(6, 21), 4 << QPT_SHIFT),
                         Track(z0_in_bin(6, 80), 1 << QPT_SHIFT)][:N_TRACK]))

    # range ends and just outside
    for shift in (4, 5, 6, 7, 8):
        cfg = Config(shift=shift)
        low = -(64 << shift)
        high = (64 << shift) - 1
        if low >= Z0_MIN:
            events.append(Event(f"bin0_shift{shift}", cfg, [Track(low, 0)]))
        if high <= Z0_MAX:
            events.append(Event(f"bin127_shift{shift}", cfg, [Track(high, 0)]))
        if low - 1 >= Z0_MIN:
            events.append(Event(f"below_shift{shift}", cfg, [Track(low - 1, 0)]))
            events.append(Event(f"below_beside_shift{shift}", cfg,
                                [Track(low - 1, 0), Track(low, 3 << QPT_SHIFT)]))
        if high + 1 <= Z0_MAX:
            events.append(Event(f"above_shift{shift}", cfg, [Track(high + 1, 0)]))
            events.append(Event(f"above_beside_shift{shift}", cfg,
                                [Track(high, 3 << QPT_SHIFT), Track(high + 1, 0)]))
    events.append(Event("full_range_ends", Config(shift=7),
                        [Track(Z0_MIN, 0), Track(Z0_MAX, 0)]))

    # saturated tracks do not enter
    events.append(Event("sat_beside_good", Config(shift=8),
                        [Track(Z0_MAX, 0, sat=True), Track(Z0_MAX, 0, sat=True),
                         Track(-300, 20 << QPT_SHIFT)][:N_TRACK]))
    events.append(Event("sat_alone", base, [Track(100, 0, sat=True)]))

    # too few layers
    events.append(Event("few_layers", Config(min_layers=N_LAYER),
                        [Track(500, 0, layers=N_LAYER - 1), Track(-500, 30 << QPT_SHIFT)]))
    events.append(Event("no_layers", Config(min_layers=2),
                        [Track(500, 0, layers=1), Track(-500, 0, layers=0)]))

    # zero weights
    zero = Config(weights=[0] * N_WEIGHT)
    events.append(Event("zero_weights", zero,
                        [Track(rng.randrange(-4000, 4000), rng.randrange(QPT_MAX + 1))
                         for _ in range(N_TRACK)]))
    part = Config(weights=[0 if i < 4 else 50 for i in range(N_WEIGHT)])
    events.append(Event("zero_weight_range", part,
                        [Track(1000, 0), Track(1000, 1 << QPT_SHIFT),
                         Track(-2000, 10 << QPT_SHIFT)][:N_TRACK]))

    # weight index edges
    ramp = Config(weights=[i + 1 for i in range(N_WEIGHT)], win=WIN_MAX)
    edges = ((31 << QPT_SHIFT) - 1, 31 << QPT_SHIFT, (32 << QPT_SHIFT) - 1, 32 << QPT_SHIFT,
             QPT_MAX, 1023, 1024)
    for qpt in edges:
        if qpt <= QPT_MAX:
            events.append(Event(f"weight_index_{qpt}", ramp, [Track(-1234, qpt)]))

    # every track in one bin at the largest weight
    full = Config(weights=[255] * N_WEIGHT, min_sum=min(SUM_MAX, 255 * N_TRACK))
    events.append(Event("full_one_bin", full,
                        [Track(777, rng.randrange(QPT_MAX + 1)) for _ in range(N_TRACK)]))
    short = Config(weights=[255] * N_WEIGHT, min_sum=min(SUM_MAX, 255 * N_TRACK))
    events.append(Event("full_one_bin_short", short,
                        [Track(777, 0) for _ in range(N_TRACK - 1)] + [Track(777, 0, sat=True)]))
    events.append(Event("full_min_sum_max", Config(weights=[255] * N_WEIGHT, min_sum=SUM_MAX),
                        [Track(-777, 0) for _ in range(N_TRACK)]))

    # pairs in one bin and in neighbouring bins in the same cycle
    events.append(Event("pair_same_bin", base, [Track(64, 0), Track(100, 3 << QPT_SHIFT)]))
    events.append(Event("pair_next_bins", base, [Track(64, 0), Track(128, 3 << QPT_SHIFT)]))
    events.append(Event("pair_two_apart", base, [Track(64, 0), Track(192, 3 << QPT_SHIFT)]))

    # mask edges
    for win in (0, 1, 96, 1000, WIN_MAX):
        cfg = Config(shift=6, win=win)
        c = centre(6, 70)
        tracks = [Track(c, 0)]
        for z0 in (c - win, c + win, c - win - 1, c + win + 1):
            if Z0_MIN <= z0 <= Z0_MAX and len(tracks) < N_TRACK:
                tracks.append(Track(z0, 31 << QPT_SHIFT, layers=0))
        events.append(Event(f"mask_win{win}", cfg, tracks))
    # valid clear by the threshold
    events.append(Event("below_min_sum", Config(min_sum=101), [Track(10, 0)]))
    events.append(Event("at_min_sum", Config(min_sum=100), [Track(10, 0)]))
    return events


# RANDOM EVENTS
def random_config(rng):
    weights = DEFAULT_WEIGHTS if rng.random() < 0.5 else [rng.choice((0, rng.randrange(256), 255))
                                                          for _ in range(N_WEIGHT)]
    win = rng.choice((rng.randrange(0, 400), rng.randrange(0, WIN_MAX + 1), 96))
    top = min(SUM_MAX, 255 * N_TRACK)
    min_sum = rng.choice((1, rng.randrange(1, 300), rng.randrange(1, top + 1)))
    return Config(shift=rng.randrange(4, 9), min_layers=rng.randrange(2, N_LAYER + 1), win=win,
                  min_sum=min_sum, weights=weights)


def random_event(rng, name, cfg):
    n = rng.choice((N_TRACK, rng.randrange(N_TRACK + 1)))
    vertex_z0 = rng.randrange(-3000, 3000)
    tracks = []
    for _ in range(n):
        if rng.random() < 0.6:
            z0 = vertex_z0 + int(rng.gauss(0, 40))
        else:
            z0 = rng.randrange(Z0_MIN, Z0_MAX + 1)
        z0 = max(Z0_MIN, min(Z0_MAX, z0))
        qpt = min(QPT_MAX, int(rng.expovariate(1 / 8000)))
        layers = rng.choice((N_LAYER, N_LAYER, rng.randrange(N_LAYER + 1)))
        tracks.append(Track(z0, qpt, layers, rng.random() < 0.05))
    return Event(name, cfg, tracks)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default="-")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--random", type=int, default=1500)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    events = directed(rng)

    # resets: in the fill, just after a marker, at the last cycle before the
    # record, and one cycle too late to stop it
    for offset, length in ((4, 3), (1, 1), (RECORD_AT - 1, 2), (RECORD_AT, 1), (10, 40)):
        lost = random_event(rng, f"reset_at_{offset}", Config())
        lost.tracks = [Track(50, 0) for _ in range(N_TRACK)]
        lost.reset = (offset, length)
        after = random_event(rng, f"after_reset_at_{offset}", Config())
        after.gap = max(0, offset + length + RESET_GAP - 36)
        events += [lost, after]

    cfg = Config()
    for index in range(args.random):
        if index % 25 == 0:
            cfg = random_config(rng)
        event = random_event(rng, f"random{index}", cfg)
        if rng.random() < 0.03:
            event.gap = rng.randrange(1, 50)
        events.append(event)

    lines = [f"# Generated by dv/unit/z0_hist/gen_vectors.py (seed {args.seed}, "
             f"{'small' if SMALL else 'full'} size), expected values from its own reference."]
    last_key = None
    for event in events:
        cfg = event.config
        if cfg.key() != last_key:
            lines.append(f"C {cfg.shift} {cfg.min_layers} {cfg.win} {cfg.min_sum} "
                         + " ".join(str(w) for w in cfg.weights))
            last_key = cfg.key()
        lines.append(f"E {event.name} {event.gap} {len(event.tracks)}")
        for track in event.tracks:
            lines.append(f"T {track.z0} {track.qpt} {track.layers} {int(track.sat)}")
        found, z0, total, mask = vertex(cfg, event.tracks)
        lines.append(f"X {int(found)} {z0} {total} {mask:x}")
        if event.reset is not None:
            lines.append(f"R {event.reset[0]} {event.reset[1]}")
    text = "\n".join(lines) + "\n"
    if args.out == "-":
        print(text, end="")
    else:
        with open(args.out, "w") as handle:
            handle.write(text)


if __name__ == "__main__":
    main()
