#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import case_stim  # noqa: E402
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


# FULL FIT LOAD OVER THE WHOLE ARRAY
# Events of the two patterns alternate. The first spreads its tracks over every
# column and the second puts them all in the edge columns, because the sort
# sends the 24 tracks of highest pT of the 48 that pass, which are those of
# the centre columns in the first.
LOAD_TRACKS = 30
LOAD_TRIES = 100
EDGE_QPT = (0.662, 0.665)   # |q/pT| that gives candidates in the edge columns
EDGE_TRACKS = 24
GROUP = 8                   # columns per group of the spread pattern


def spread_phi0(rng, qpts, places):
    """Tracks at the given places of an even spread over phi0, in the order of qpts."""
    span = 1.8 * toysim.OWNED_HALF
    tracks = []
    for qpt, place in zip(qpts, places):
        phi0 = -0.9 * toysim.OWNED_HALF + (place + rng.uniform(0.3, 0.7)) * span / len(qpts)
        tracks.append({"qpt": qpt, "phi0": phi0, "cot": rng.uniform(-0.15, 0.15),
                       "z0": rng.uniform(-40.0, 40.0)})
    return tracks


def column_tracks(rng):
    """Tracks in distinct columns, first one in each group of GROUP columns, then the others
    at random."""
    columns = [group * GROUP + int(rng.integers(GROUP))
               for group in rng.permutation(fmt.N_COL // GROUP)]
    columns += [int(column) for column in rng.permutation(fmt.N_COL) if column not in columns]
    columns = columns[:LOAD_TRACKS]
    qpts = [(column - fmt.N_COL // 2 + rng.uniform(0.05, 0.95)) * toysim.COL_WIDTH
            for column in columns]
    return spread_phi0(rng, qpts, rng.permutation(LOAD_TRACKS))


def edge_tracks(rng):
    """Tracks at pT of 1.504 to 1.511 GeV/c, whose charge alternates along phi0, so that
    two tracks of one edge column are two places apart."""
    places = rng.permutation(EDGE_TRACKS)
    qpts = [(-1) ** int(place) * rng.uniform(*EDGE_QPT) for place in places]
    return spread_phi0(rng, qpts, places)


def load_patterns(rng):
    """Events of N_CAND candidates with two six-layer combinations each, one of each kind
    of tracks. A five-layer candidate beside an edge track is pushed out by the six-layer
    ones that follow, so tracks are added until every job has six layers."""
    builder = case_stim.Builder()
    patterns = []
    kept = []
    for draw in (column_tracks, edge_tracks):
        for _ in range(LOAD_TRIES):
            lists = []
            jobs = []
            six = False
            for index, track in enumerate(draw(rng)):
                base = case_stim.track_stubs(**track, parity=index % 2)
                lists += [base, [stub.shifted(dz=640) for stub in base]]
                try:
                    ev, tracks, jobs, _ = builder.trial(lists)
                except case_stim.CaseError:
                    break
                six = all(fields["layer_mask"] == (1 << fmt.N_LAYER) - 1 for fields in jobs)
                if len(jobs) >= 2 * fmt.N_CAND and six:
                    break
                builder.drop()
            if len(jobs) == 2 * fmt.N_CAND and six and ev.n_cand == fmt.N_CAND:
                builder.keep()
                patterns.append(lists)
                kept.append((ev, tracks))
                break
            builder.drop()
        else:
            raise CaseError(f"no event of {draw.__name__} with {2 * fmt.N_CAND} six-layer fit jobs")
    builder.events = []
    return builder, patterns, kept


def case_full_load(events, seed):
    """Consecutive events of 48 fit jobs over every column, with tracks sent from both edge
    columns."""
    rng = np.random.default_rng(seed)
    builder, patterns, kept = load_patterns(rng)
    columns = {cand.col for ev, _ in kept for cand in ev.cands}
    sent = [track["qpt"] for _, tracks in kept for track in tracks]
    groups = {column // GROUP for column in columns}
    if len(groups) < fmt.N_COL // GROUP or not {0, fmt.N_COL - 1} <= columns:
        raise CaseError(f"candidates in columns {sorted(columns)} only")
    if max(sent) < EDGE_COLUMNS * COLUMN or min(sent) > -EDGE_COLUMNS * COLUMN:
        raise CaseError(f"no track of each sign sent from the edge columns, QPT {min(sent)} to "
                        f"{max(sent)}")
    for index in range(events):
        builder.event(patterns[index % 2])
    overflow = ", ".join(str(ev.cand_ovf) for ev, _ in kept)
    return builder.stim(), (f"{2 * fmt.N_CAND} six-layer fit jobs in each of {events} events, "
                            f"candidates in {len(columns)} of {fmt.N_COL} columns, tracks sent "
                            f"from {min(sent) / COLUMN:.2f} to {max(sent) / COLUMN:.2f} columns, "
                            f"candidate overflow {overflow}")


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
    parser.add_argument("case", choices=["join", "cap", "full-load", "check-edges",
                                         "check-outer"],
                        help="join to chain stimulus files, cap for the candidate cap in both "
                        "halves, full-load for 48 fits in every slot over the whole array, "
                        "check-edges to check the edge case's expected beats, "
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
        elif args.case == "full-load":
            stim, summary = case_full_load(args.events, args.seed)
        else:
            stim, summary = case_cap(args.events, args.seed)
    except (CaseError, case_stim.CaseError) as problem:
        raise SystemExit(f"wide_stim {args.case}: {problem}")
    stimfile.write_stim(args.out, stim)
    print(f"wide_stim {args.case}: {len(stim.events)} events, {summary}", file=sys.stderr)


if __name__ == "__main__":
    main()
