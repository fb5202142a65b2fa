#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import dfit  # noqa: E402
import mtf_fit  # noqa: E402
import mtf_formats as fmt  # noqa: E402
import mtf_model  # noqa: E402
import stim as stimfile  # noqa: E402

# TARGETS
RMS_LIMIT = 0.05            # of the double fit's RMS residual to truth
MEAN_LIMIT = 0.01
CHI2_REL = 0.05
CHI2_ABS = 0.5
CHI2_FRACTION = 0.99
EFF_LIMIT = 0.95
FAKE_LIMIT = 1.0
PT_MIN = 1.5 if fmt.WIDE else 3.0

# MATCHING
MIN_OWN = 4                 # stubs of the particle on the track
MAX_FOREIGN = 1
PARAMS = ["qpt", "phi0", "cot", "z0"]
PARAM_UNITS = {"qpt": "c/GeV", "phi0": "rad", "cot": "", "z0": "mm"}


# FRAMES
def split_frames(beats):
    frames = []
    current = None
    for kind, beat in beats:
        if kind == "H":
            current = {"H": beat, "K": [], "R": None}
            frames.append(current)
        elif current is None or current["R"] is not None:
            frames.append({"H": None, "K": [(kind, beat)], "R": None, "stray": True})
        elif kind == "K":
            current["K"].append(beat)
        else:
            current["R"] = beat
    return frames


def compare_frames(expected, received):
    """Every difference between the model's frames and the received frames."""
    diffs = []
    exp_frames = split_frames(expected)
    got_frames = split_frames(received)
    for index in range(max(len(exp_frames), len(got_frames))):
        if index >= len(got_frames):
            diffs.append(f"frame {index}: missing")
            continue
        if index >= len(exp_frames):
            diffs.append(f"frame {index}: not expected")
            continue
        exp, got = exp_frames[index], got_frames[index]
        if got.get("stray"):
            diffs.append(f"frame {index}: beats outside a frame")
            continue
        if got["H"] != exp["H"]:
            diffs.append(f"frame {index}: header {got['H']:032x}, expected {exp['H']:032x}")
        if got["R"] is None:
            diffs.append(f"frame {index}: no trailer")
            continue
        trailer = fmt.unpack_trailer(got["R"])
        sent = len(got["K"])
        if trailer["trunc"]:
            wanted = exp["K"][:sent]
            n_tracks = fmt.unpack_trailer(exp["R"])["n_sent"]
            if trailer["n_sent"] != sent or sent + trailer["n_cut"] != n_tracks:
                diffs.append(f"frame {index}: truncated trailer counts {trailer['n_sent']} sent, "
                             f"{trailer['n_cut']} cut, expected {n_tracks} tracks")
            if got["R"] & fmt.OTRL_VTX_BITS != exp["R"] & fmt.OTRL_VTX_BITS:
                diffs.append(f"frame {index}: truncated trailer vertex {got['R']:032x}, "
                             f"expected that of {exp['R']:032x}")
        else:
            wanted = exp["K"]
            if got["R"] != exp["R"]:
                diffs.append(f"frame {index}: trailer {got['R']:032x}, expected {exp['R']:032x}")
        for slot in range(max(len(wanted), sent)):
            if slot >= sent:
                diffs.append(f"frame {index}: track {slot} missing, expected {wanted[slot]:032x}")
            elif slot >= len(wanted):
                diffs.append(f"frame {index}: track {slot} {got['K'][slot]:032x} not expected")
            elif got["K"][slot] != wanted[slot]:
                diffs.append(f"frame {index}: track {slot} {got['K'][slot]:032x}, "
                             f"expected {wanted[slot]:032x}")
    return diffs


# DOUBLE FIT
def model_units():
    import toysim
    return dfit.Units(phi_lsb=toysim.PHI_LSB, r_lsb=toysim.R_LSB, z_lsb=toysim.Z_LSB,
                      col_width=toysim.COL_WIDTH, bin_width=toysim.BIN_WIDTH,
                      n_col=fmt.N_COL, n_bin=fmt.N_BIN)


def raw_stub(stim, event_index, lane, stub_index):
    frame = stim.events[event_index].frames[lane]
    beats = [beat for beat, _ in frame.tokens
             if beat is not None and fmt.beat_type(beat) == fmt.BEAT_STUB]
    return beats[stub_index]


def exact_stub(cfg, beat, layer):
    """Stub coordinates from its geometry entry without the chip's rounding, in mm and rad."""
    stub = fmt.unpack_stub(beat)
    entry = cfg.geo[stub["module"]]
    phi = fmt.to_signed(entry.phi_ref, fmt.PHI_W) + stub["strip"] * entry.dphi / 2.0 ** fmt.GEO_DPHI_FRAC
    z = fmt.to_signed(entry.z_ref, fmt.Z_W) + stub["segment"] * entry.dz
    return phi, entry.r, z


def track_stubs(ev, track):
    """(layer, lane, slot) of every stub of a track."""
    return [(layer, fmt.layer_lane(layer, ref[0]), ref[1]) for layer, ref in enumerate(track["stub_ref"])
            if ref is not None]


def owner_of(stim, ev, track):
    """Particle a track is matched to, or None."""
    event = stim.events[ev.source_event]
    owners = {}
    for particle, refs in event.stub_truth.items():
        for ref in refs:
            owners[tuple(ref)] = particle
    counts = {}
    stubs = track_stubs(ev, track)
    for _, lane, slot in stubs:
        source = ev.stub_src.get((lane, slot))
        particle = owners.get((lane, source[1])) if source and source[0] == ev.source_event else None
        counts[particle] = counts.get(particle, 0) + 1
    best = max((p for p in counts if p is not None), key=lambda p: counts[p], default=None)
    if best is None or counts[best] < MIN_OWN or len(stubs) - counts[best] > MAX_FOREIGN:
        return None
    return best


def chi2_agrees(field, value):
    if field == fmt.mask(fmt.CHI2_W) and value >= field / 8:
        return True
    return abs(field / 8 - value) <= max(CHI2_REL * value, CHI2_ABS)


def measure(stim, cfg, events, frames, print_misses):
    units = model_units()
    jobs_by_event = []
    rows = []
    chi2_ok = chi2_n = 0
    muons = found = unmatched = duplicates = 0
    for ev, frame in zip(events, frames):
        jobs = {job.fit_id: job for job in mtf_fit.event_jobs(cfg, ev)}
        jobs_by_event.append(jobs)
        event = stim.events[ev.source_event]
        matched = {}
        for beat in frame["K"]:
            track = fmt.unpack_track(beat)
            particle = owner_of(stim, ev, track)
            if particle is None:
                unmatched += 1
                continue
            if particle in matched:
                duplicates += 1
            matched.setdefault(particle, []).append(track)
            job = jobs.get(track["fit_id"])
            if job is None:
                continue
            stubs = []
            for layer, lane, slot in track_stubs(ev, track):
                source = ev.stub_src[(lane, slot)]
                phi, r, z = exact_stub(cfg, raw_stub(stim, source[0], lane, source[1]), layer)
                stubs.append(dfit.Stub(layer=layer, r=r * units.r_lsb, phi=phi * units.phi_lsb,
                                       z=z * units.z_lsb))
            double = dfit.double_fit(cfg, units, job.col, job.bin, job.cot, job.z0, stubs)
            truth = next(t for t in event.truths if t["id"] == particle)
            chip = {"qpt": track["qpt"] * units.col_width / 2 ** fmt.TRK_QPT_FRAC,
                    "phi0": track["phi0"] * units.phi_lsb,
                    "cot": track["cot"] * 2.0 ** -12, "z0": track["z0"] * units.z_lsb}
            rows.append([chip[p] - getattr(double, p) for p in PARAMS]
                        + [getattr(double, p) - truth[p] for p in PARAMS])
            chi2_n += 1
            chi2_ok += (chi2_agrees(track["chi2_rphi"], double.chi2_rphi)
                        and chi2_agrees(track["chi2_rz"], double.chi2_rz))
        for truth in event.truths:
            if truth["pt"] < PT_MIN:
                continue
            muons += 1
            if truth["id"] in matched:
                found += 1
            elif print_misses:
                print(f"miss: event {ev.source_event} particle {truth['id']} pt {truth['pt']:.2f} "
                      f"qpt {truth['qpt']:.5f} phi0 {truth['phi0']:.5f} cot {truth['cot']:.4f} "
                      f"z0 {truth['z0']:.1f}, {len(frame['K'])} tracks in the event")
    return np.array(rows), chi2_ok, chi2_n, muons, found, unmatched, duplicates


# VERTEX
def vertex_figures(cfg, events, frames, true_z0):
    """Events whose VTX_Z0 lies within VTX_WIN of the true vertex, and the differences
    of the valid vertices from it in mm."""
    import toysim
    near = total = 0
    diffs = []
    for ev, frame in zip(events, frames):
        if ev.source_event not in true_z0:
            continue
        total += 1
        trailer = fmt.unpack_trailer(frame["R"])
        if not trailer["vtx_valid"]:
            continue
        diff = trailer["vtx_z0"] * toysim.Z_LSB - true_z0[ev.source_event]
        diffs.append(diff)
        near += abs(diff) <= cfg.vtx_win * toysim.Z_LSB
    return near, total, np.array(diffs)


def vertex_report(cfg, near, total, diffs):
    import toysim
    if not total:
        print("FAIL vertex: no event with a true vertex")
        return True
    print(f"vertex within VTX_WIN ({cfg.vtx_win * toysim.Z_LSB:.1f} mm) of the true z0: "
          f"{near}/{total} = {near / total:.4f} of events (no target)")
    if len(diffs):
        print(f"vertex resolution: RMS(VTX_Z0 - true z0) {math.sqrt(np.mean(diffs ** 2)):.3f} mm, "
              f"mean {np.mean(diffs):.3f} mm, over {len(diffs)} valid vertices (no target)")
    else:
        print("vertex resolution: no valid vertex")
    return False


def verdict(value, limit, at_most=True):
    good = value <= limit if at_most else value >= limit
    return "PASS" if good else "FAIL"


def report(rows, chi2_ok, chi2_n, muons, found, unmatched, duplicates, n_events):
    failed = False
    print(f"fits compared with the double fit: {len(rows)}")
    if len(rows):
        for index, name in enumerate(PARAMS):
            diff = rows[:, index]
            resid = rows[:, index + len(PARAMS)]
            scale = math.sqrt(np.mean(resid ** 2))
            rms = math.sqrt(np.mean(diff ** 2)) / scale
            mean = abs(np.mean(diff)) / scale
            tags = (verdict(rms, RMS_LIMIT), verdict(mean, MEAN_LIMIT))
            failed |= "FAIL" in tags
            print(f"{name:5s} double-truth RMS {scale:.4g} {PARAM_UNITS[name]}: "
                  f"RMS(chip-double) {rms:.4f} (target <= {RMS_LIMIT}) {tags[0]}, "
                  f"|mean| {mean:.4f} (target <= {MEAN_LIMIT}) {tags[1]}")
        fraction = chi2_ok / chi2_n
        tag = verdict(fraction, CHI2_FRACTION, at_most=False)
        failed |= tag == "FAIL"
        print(f"chi2  within max(5 %, 0.5) in both views: {chi2_ok}/{chi2_n} = {fraction:.4f} "
              f"(target >= {CHI2_FRACTION}) {tag}")
    else:
        print("FAIL no matched fit to compare")
        failed = True
    if muons:
        eff = found / muons
        tag = verdict(eff, EFF_LIMIT, at_most=False)
        failed |= tag == "FAIL"
        print(f"efficiency pT >= {PT_MIN} GeV/c: {found}/{muons} = {eff:.4f} "
              f"(target >= {EFF_LIMIT}) {tag}")
    else:
        print(f"FAIL no muon with pT >= {PT_MIN} GeV/c in the truth")
        failed = True
    fakes = unmatched / n_events if n_events else float("nan")
    tag = verdict(fakes, FAKE_LIMIT)
    failed |= tag == "FAIL"
    print(f"unmatched tracks per event: {fakes:.3f} (target <= {FAKE_LIMIT}) {tag}, "
          f"duplicates per event {duplicates / max(n_events, 1):.3f}")
    return failed


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare received beats with the model, and "
                                     "measure the fit against a double-precision fit.")
    parser.add_argument("stim")
    parser.add_argument("tracks", help="received beats file, or - for the model's own beats")
    parser.add_argument("--double", action="store_true")
    parser.add_argument("--print-misses", action="store_true")
    parser.add_argument("--model-only", action="store_true")
    parser.add_argument("--vertex", metavar="VTX",
                        help="true vertex z0 per event, as toysim.py --vertex writes it")
    args = parser.parse_args(argv)

    stim, cfg, events, expected, _ = mtf_model.run(args.stim)
    model_only = args.model_only or args.tracks == "-"
    failed = False
    if model_only:
        received = expected
        print(f"compare: model only, {len(events)} events")
    else:
        received = stimfile.read_beats(args.tracks)
        diffs = compare_frames(expected, received)
        for line in diffs:
            print(line)
        print(f"compare: {len(events)} events, {len(diffs)} differences")
        failed = bool(diffs)
    if args.double:
        frames = [frame for frame in split_frames(received) if not frame.get("stray")]
        if len(frames) != len(events):
            print(f"FAIL {len(frames)} received frames for {len(events)} events")
            return 1
        figures = measure(stim, cfg, events, frames, args.print_misses)
        failed |= report(*figures, len(events))
    if args.vertex:
        import toysim
        frames = [frame for frame in split_frames(received)
                  if not frame.get("stray") and frame["R"] is not None]
        if len(frames) != len(events):
            print(f"FAIL {len(frames)} received frames for {len(events)} events")
            return 1
        failed |= vertex_report(cfg, *vertex_figures(cfg, events, frames,
                                                     toysim.read_vertices(args.vertex)))
    print("FAIL" if failed else "PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
