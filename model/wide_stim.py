#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mtf_config  # noqa: E402
import mtf_formats as fmt  # noqa: E402
import mtf_front  # noqa: E402
import stim as stimfile  # noqa: E402
import toysim  # noqa: E402

CAP_MUONS = 64
CAP_TRIES = 50
EDGE_COLUMNS = fmt.N_COL // 2 - 1        # |QPT| of an edge-column track, in columns
COLUMN = 1 << fmt.TRK_QPT_FRAC


class CaseError(Exception):
    pass


# JOINED RUNS
def join(paths):
    """The runs one after the other, each from the slot after the last one, with the
    configuration of the first."""
    runs = [stimfile.read_stim(path) for path in paths]
    joined = stimfile.Stim(writes=runs[0].writes)
    for run in runs:
        shift = joined.events[-1].slot + 1 if joined.events else 0
        for event in run.events:
            event.slot += shift
            joined.events.append(event)
    return joined


# KEPT CELLS PER HALF
def half_counts(cfg, event):
    """Kept cells of one event on each side of q/pT zero, for an event whose lanes are
    all correct and in time."""
    voting = [[] for _ in range(fmt.N_LANE)]
    for lane, frame in event.frames.items():
        for beat, _ in frame.tokens:
            if beat is not None and fmt.beat_type(beat) == fmt.BEAT_STUB:
                stub = mtf_front.format_stub(cfg, lane, beat)
                if stub is not None:
                    voting[lane].append(stub)
    cells = mtf_front.kept_cells(cfg, mtf_front.ht_fill(voting), fmt.mask(fmt.N_LANE))
    negative = sum(col < fmt.N_COL // 2 for _, col, _ in cells)
    return negative, len(cells) - negative


def case_cap(events, seed):
    """Events of CAP_MUONS toy muons over phi0 with more than N_CAND kept cells in each
    half of the array."""
    args = toysim.parse_args(["--cap", "--muons", str(CAP_MUONS), "--out", "unused"])
    rng = np.random.default_rng(seed)
    stim = stimfile.Stim(writes=toysim.config_writes())
    cfg = mtf_config.from_writes(stim.writes)
    stats = {"overlap_hit": 0, "overlap_missed": 0, "muon_stubs_cut": 0}
    halves = []
    for index in range(events):
        for _ in range(CAP_TRIES):
            event = toysim.build_event(index, args, rng, [0] * fmt.N_LANE, {}, stats)
            counts = half_counts(cfg, event)
            if min(counts) > fmt.N_CAND:
                break
        else:
            raise CaseError(f"no event with more than {fmt.N_CAND} kept cells in each half")
        stim.events.append(event)
        halves.append(counts)
    low = [min(count[side] for count in halves) for side in (0, 1)]
    return stim, f"kept cells per half at least {low[0]} (q/pT < 0) and {low[1]} (q/pT > 0)"


# INTENT OF THE EDGE CASE
def check_edges(exp_path):
    """Tracks of both signs near zero, across the centre columns and in both edge columns,
    none saturated."""
    beats = stimfile.read_beats(exp_path)
    headers = [fmt.unpack_header(beat) for kind, beat in beats if kind == "H"]
    tracks = [fmt.unpack_track(beat) for kind, beat in beats if kind == "K"]
    qpts = [track["qpt"] for track in tracks]
    wanted = {
        "a track within a column of zero on each side": (
            any(0 <= qpt < COLUMN for qpt in qpts) and any(-COLUMN <= qpt < 0 for qpt in qpts)),
        "tracks in columns 31 and 32 away from zero": (
            any(COLUMN // 4 <= qpt < COLUMN for qpt in qpts)
            and any(-COLUMN <= qpt < -COLUMN // 4 for qpt in qpts)),
        "a track in each edge column": (
            any(qpt >= EDGE_COLUMNS * COLUMN for qpt in qpts)
            and any(qpt <= -EDGE_COLUMNS * COLUMN for qpt in qpts)),
        "no SAT in any track or header": (
            not any(track["sat"] for track in tracks) and not any(h["sat"] for h in headers)),
    }
    for what, seen in wanted.items():
        if not seen:
            raise CaseError(f"expected beats lack {what}")
    edge = sum(abs(qpt) >= EDGE_COLUMNS * COLUMN for qpt in qpts)
    return f"{len(tracks)} tracks, {edge} in the edge columns, none saturated"


# INTENT OF THE OUTER EDGE CASE
def check_outer(stim_path):
    """Every muon of the stimulus leaves a stub on the outermost layer."""
    stim = stimfile.read_stim(stim_path)
    muons = 0
    for event in stim.events:
        for truth in event.truths:
            muons += 1
            layers = {fmt.lane_layer(lane) for lane, _ in event.stub_truth.get(truth["id"], [])}
            if fmt.N_LAYER - 1 not in layers:
                raise CaseError(f"muon {truth['id']} of slot {event.slot} (q/pT {truth['qpt']}, "
                                f"phi0 {truth['phi0']}) has no stub on the outermost layer")
    return f"{muons} muons, each with a stub on layer {fmt.N_LAYER - 1}"


def main(argv=None):
    parser = argparse.ArgumentParser(description="Stimulus of the wide build's top-level cases.")
    parser.add_argument("case", choices=["join", "cap", "check-edges", "check-outer"],
                        help="join to chain stimulus files, cap for the candidate cap in both "
                        "halves, check-edges to check the edge case's expected beats, "
                        "check-outer to check that every muon of a stimulus reaches the "
                        "outermost layer")
    parser.add_argument("inputs", nargs="*", help="stimulus files of join and check-outer, the "
                        "expected beats of check-edges")
    parser.add_argument("--events", type=int, default=40)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out")
    args = parser.parse_args(argv)
    if not fmt.WIDE:
        parser.error("needs MTF_WIDE=1")
    try:
        if args.case == "check-edges":
            if len(args.inputs) != 1:
                parser.error("check-edges takes one expected beats file")
            print(f"wide_stim check-edges: {check_edges(args.inputs[0])}")
            return
        if args.case == "check-outer":
            if len(args.inputs) != 1:
                parser.error("check-outer takes one stimulus file")
            print(f"wide_stim check-outer: {check_outer(args.inputs[0])}")
            return
        if not args.out:
            parser.error(f"{args.case} needs --out")
        if args.case == "join":
            if not args.inputs:
                parser.error("join needs stimulus files")
            stim, summary = join(args.inputs), f"{len(args.inputs)} runs"
        else:
            stim, summary = case_cap(args.events, args.seed)
    except CaseError as problem:
        raise SystemExit(f"wide_stim {args.case}: {problem}")
    stimfile.write_stim(args.out, stim)
    print(f"wide_stim {args.case}: {len(stim.events)} events, {summary}", file=sys.stderr)


if __name__ == "__main__":
    main()
