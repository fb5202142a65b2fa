import argparse
import math
import os
import random
import sys
from collections import deque

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "model"))

import mtf_formats as fmt  # noqa: E402

# SCHEDULE
# The cycles of results, event markers and drops follow from the start
# calendar, written again here; the beats and fit states come from the model.
T_JEV = 118
T_FIT_DEADLINE = 155
EVENT_PERIOD = 36
KF_RING = 16
N_ROUND = 6
CAL_PERIOD = 12
CAL_OPEN = 8
RETIRE = N_ROUND * KF_RING
PENDING_DEPTH = 16
N_ENGINE = 2 if fmt.SMALL else 8
EVF_FIT_DROP_BIT = 7
ALL_LAYERS = (1 << fmt.N_LAYER) - 1


def calendar_pair(t):
    """Engine pair offered a start in cycle t, or None."""
    if N_ENGINE == 2:
        # one pair: every N_ROUND cycles, one cycle later in the second half
        position = t % RETIRE
        late = position // N_ROUND >= KF_RING // 2
        return 0 if position % N_ROUND == late else None
    if t % CAL_PERIOD >= CAL_OPEN:
        return None
    first = t - t % RETIRE
    earlier = sum(1 for u in range(first, t)
                  if u % CAL_PERIOD < CAL_OPEN and u % KF_RING == t % KF_RING)
    return earlier if earlier < N_ENGINE // 2 else None


CALENDAR = [calendar_pair(t) for t in range(RETIRE)]


def schedule(events, end):
    """Cycle-level start, retire, close and drop of every job.

    events: list of dicts with marker (cycle), tag, flags and jobs, a list of
    (arrival cycle, job). A job can start from the cycle after it arrives.
    """
    markers = {ev["marker"]: ev for ev in events}
    arrivals = {}
    for ev in events:
        ev["nfit"] = 0
        ev["dropped"] = 0
        for cycle, job in ev["jobs"]:
            arrivals.setdefault(cycle, []).append((ev, job))
    fifo = deque()
    open_events = deque()
    results = []
    kevs = []
    drops = 0
    for cycle in range(end):
        seq = list(fifo)
        for ev, job in arrivals.get(cycle, []):
            if ev in open_events:
                seq.append((ev, job))
            else:
                drops += 1
        pair = CALENDAR[(cycle + 1) % RETIRE]
        n_start = min(2, len(seq)) if pair is not None else 0
        for index in range(n_start):
            ev, job = seq[index]
            ev["nfit"] += 1
            results.append((cycle + 1 + RETIRE, index, ev["tag"], job))
        rest = seq[n_start:]
        if open_events and open_events[0]["marker"] + T_FIT_DEADLINE - T_JEV - 1 == cycle:
            ev = open_events.popleft()
            lost = [item for item in rest if item[0] is ev]
            rest = [item for item in rest if item[0] is not ev]
            ev["dropped"] += len(lost)
            drops += len(lost)
            flags = ev["flags"] | ((1 << EVF_FIT_DROP_BIT) if ev["dropped"] else 0)
            kevs.append((cycle + 1, ev["tag"], flags, ev["nfit"]))
        while len(rest) > PENDING_DEPTH:
            ev, _ = rest.pop()
            ev["dropped"] += 1
            drops += 1
        fifo = deque(rest)
        if cycle in markers:
            open_events.append(markers[cycle])
    return results, kevs, drops


# CONFIGURATION
def make_config(variant):
    """Kalman registers: the toy detector's, or an extreme setting."""
    import kf_tables
    import mtf_config
    import toysim

    cfg = mtf_config.Config()
    regs = kf_tables.kf_registers(toysim.detector_constants())
    cfg.kf_kr = regs["KF_KR"]
    cfg.var_phi = list(regs["VAR_PHI"])
    cfg.var_z = list(regs["VAR_Z"])
    cfg.ms = [[list(entry) for entry in row] for row in regs["MS"]]
    cfg.r_nom = [toysim.r_nom(layer) for layer in range(fmt.N_LAYER)]
    if variant == "precise":
        cfg.var_phi = [0] * fmt.N_LAYER
        cfg.var_z = [0] * fmt.N_LAYER
        cfg.ms = [[[0, 0] for _ in range(fmt.N_COL)] for _ in range(fmt.N_LAYER)]
    elif variant == "coarse":
        cfg.var_phi = [0xFFFF] * fmt.N_LAYER
        cfg.var_z = [0xFFFF] * fmt.N_LAYER
        # the wide r-phi entry is 18 bits, so its sum reaches the Vr clamp
        ms_phi = 0x3FFFF if fmt.WIDE else 0xFFFF
        cfg.ms = [[[ms_phi, 0xFFFF] for _ in range(fmt.N_COL)] for _ in range(fmt.N_LAYER)]
    elif variant == "kr_low":
        cfg.kf_kr = 0
    elif variant == "kr_high":
        cfg.kf_kr = (1 << 18) - 1
    elif variant.startswith("kr_bit"):
        # top bit of K at the given position, for the LK between the two above
        top = int(variant[len("kr_bit"):])
        cfg.kf_kr = (1 << top) + (1 << top) // 3
    elif variant == "saturation":
        # a loose first layer lets x2 run away at full size, two layers need both tight
        loose = [0 if fmt.SMALL else 0xFFFF] + [0] * (fmt.N_LAYER - 1)
        cfg.var_phi = list(loose)
        cfg.var_z = list(loose)
        for layer in range(fmt.N_LAYER):
            for col in range(fmt.N_COL):
                cfg.ms[layer][col] = [loose[layer], loose[layer]]
    return cfg


# FIT JOBS
def clip(value, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return min(max(int(round(value)), low), high)


def make_job(rng, cfg, mask, rank=0, comb=0, qpt=None, phi0=None, cot=None, z0=None,
             seed_error=1.0):
    """A fit job for a straight track in the fit's own measurement model.

    qpt is in columns, phi0 in bins, cot plain, z0 in z LSB. The stubs are
    smeared with the configured variances, and the job's seed is the true
    cell and a perturbed r-z line.
    """
    import mtf_fit
    from mtf_front import ListStub

    k = max(cfg.kf_kr, mtf_fit.KR_MIN)
    qpt = rng.uniform(-fmt.N_COL // 2, fmt.N_COL // 2) if qpt is None else qpt
    phi0 = rng.uniform(2 - fmt.N_BIN // 2, fmt.N_BIN // 2 - 2) if phi0 is None else phi0
    cot = rng.uniform(-1.2, 1.2) if cot is None else cot
    z0 = rng.gauss(0, 800) if z0 is None else z0
    col = min(max(int(qpt // 1) + fmt.N_COL // 2, 0), fmt.N_COL - 1)
    bin_index = min(max(int(phi0 // 1) + fmt.N_BIN // 2, 0), fmt.N_BIN - 1)
    stubs = [None] * fmt.N_LAYER
    for layer in range(fmt.N_LAYER):
        if not mask >> layer & 1:
            continue
        r = cfg.r_nom[layer] + rng.choice((-64, 64))
        var_phi = cfg.var_phi[layer] + cfg.ms[layer][col][0]
        var_z = cfg.var_z[layer] + cfg.ms[layer][col][1]
        phi = phi0 * 4096 - k * qpt * 4096 * r / 2.0 ** 32 + rng.gauss(0, min(var_phi, 4000) ** 0.5)
        z = z0 + r * cot / 2 + rng.gauss(0, min(8 * var_z, 4000) ** 0.5)
        stubs[layer] = ListStub(lane_sel=rng.randrange(fmt.LANES_PER_LAYER), slot=rng.randrange(fmt.N_STUB),
                                phi=clip(phi, fmt.PHI_W), r=r, z=clip(z, fmt.Z_W))
    job_cot = clip(cot * 4096 + rng.gauss(0, 40 * seed_error), 16)
    job_z0 = clip(z0 + rng.gauss(0, 40 * seed_error), 16)
    return mtf_fit.Job(rank=rank, comb=comb, col=col, bin=bin_index, cot=job_cot, z0=job_z0,
                       stubs=stubs)


# SEGMENTS
# Each segment starts from reset with its own registers. An event is a
# marker followed by candidates, one per cycle, each with one or two jobs.
class Segment:
    def __init__(self, name, variant):
        self.name = name
        self.cfg = make_config(variant)
        self.events = []
        self.cycle = 8

    def add_event(self, rng, cands, gap=EVENT_PERIOD):
        """cands: list of job lists (one or two jobs each)."""
        marker = self.cycle
        tag = len(self.events) % 16
        flags = rng.randrange(1 << EVF_FIT_DROP_BIT)
        jobs = []
        for index, pair in enumerate(cands):
            for job in pair:
                jobs.append((marker + 1 + index, job))
        self.events.append({"marker": marker, "tag": tag, "flags": flags, "jobs": jobs})
        self.cycle += gap


def single_segment(rng):
    seg = Segment("single_fits", "toy")
    masks = [0x3F, 0x1F, 0x2F, 0x37, 0x3B, 0x3D, 0x3E, 0x0F, 0x17, 0x1B, 0x1D, 0x1E, 0x27, 0x33,
             0x39, 0x3C, 0x2B, 0x35, 0x0F, 0x3C]
    cases = [dict(qpt=0.0004), dict(qpt=-0.0004), dict(qpt=15.99), dict(qpt=-15.99),
             dict(qpt=15.99, phi0=31.9), dict(qpt=-15.99, phi0=-31.9), dict(phi0=-31.99),
             dict(phi0=31.99), dict(cot=1.9, z0=4000), dict(cot=-1.9, z0=-4000), dict(cot=0.0),
             dict(z0=0.0), {}]
    if fmt.SMALL:
        masks = [ALL_LAYERS] * 4
        cases = [dict(qpt=0.0004), dict(qpt=-0.0004), dict(qpt=1.99), dict(qpt=-1.99),
                 dict(qpt=1.99, phi0=3.9), dict(qpt=-1.99, phi0=-3.9), dict(phi0=-3.99),
                 dict(phi0=3.99), dict(cot=1.9, z0=4000), dict(cot=-1.9, z0=-4000), dict(cot=0.0),
                 dict(z0=0.0), {}]
    if fmt.WIDE:
        # the same cases with the edges of the wide array
        edge = fmt.N_COL // 2 - 0.01
        for case in cases:
            if abs(case.get("qpt", 0.0)) > 1:
                case["qpt"] = math.copysign(edge, case["qpt"])
    edge_fits = []
    for mask in masks:
        for case in cases:
            job = make_job(rng, seg.cfg, mask, **case)
            seg.add_event(rng, [[job]])
            if abs(case.get("qpt", 0.0)) > 1 and mask == ALL_LAYERS:
                edge_fits.append(job)
    # A track in an edge column of the wide array must leave with SAT clear.
    if fmt.WIDE:
        import mtf_fit

        for job in edge_fits:
            fields, _ = mtf_fit.kf_fit(seg.cfg, job)
            if fields["sat"]:
                raise SystemExit(f"gen_vectors: edge fit in column {job.col} saturates")
    # far-off seeds drive the state into saturation
    for index in range(12):
        job = make_job(rng, seg.cfg, ALL_LAYERS, seed_error=400.0)
        job.col = rng.randrange(fmt.N_COL)
        job.bin = rng.choice((0, fmt.N_BIN - 1))
        seg.add_event(rng, [[job]])
    return seg


def variance_segment(rng, variant, events=24):
    seg = Segment("registers_" + variant, variant)
    for _ in range(events):
        cands = []
        for rank in range(rng.randrange(1, min(9, fmt.N_CAND + 1))):
            masks = rng.sample([0x3F, 0x1F, 0x3E, 0x3D, 0x2F, 0x0F, 0x3C, 0x33], 2)
            if fmt.SMALL:
                masks = [ALL_LAYERS] * 2
            cands.append([make_job(rng, seg.cfg, mask, rank=rank, comb=comb)
                          for comb, mask in enumerate(masks[:rng.randrange(1, 3)])])
        seg.add_event(rng, cands)
    return seg


def full_load_segment(rng, events):
    """N_FIT fits on every layer every 36 cycles, stepping the phase to the calendar."""
    seg = Segment("full_load", "toy")
    phases = RETIRE if fmt.SMALL else CAL_PERIOD
    per_phase = -(-events // phases)
    for index in range(events):
        cands = [[make_job(rng, seg.cfg, ALL_LAYERS, rank=rank, comb=comb) for comb in range(2)]
                 for rank in range(fmt.N_CAND)]
        gap = EVENT_PERIOD + (1 if index % per_phase == per_phase - 1 else 0)
        seg.add_event(rng, cands, gap)
    return seg


def overload_segment(rng):
    """Events closer than the slot period, so jobs overflow and miss their deadline."""
    seg = Segment("overload", "toy")
    for index in range(20):
        count = rng.choice((24, 24, 20, 0, 12)) * fmt.N_CAND // 24
        cands = [[make_job(rng, seg.cfg, ALL_LAYERS, rank=rank, comb=comb) for comb in range(2)]
                 for rank in range(count)]
        # at most four events are open at once
        seg.add_event(rng, cands, max(count, 10) + rng.randrange(1, 8))
    return seg


def rz_saturation_job(rng):
    """r-phi stubs on a line at q/pT zero, r-z stubs drawn freely."""
    import mtf_fit
    from mtf_front import ListStub

    high = (1 << 15) - 1
    phi = rng.randrange(2 - fmt.N_BIN // 2, fmt.N_BIN // 2 - 2) * 4096 + 2048
    radius = rng.choice((100, 3000, 8000, 30000))
    stubs = []
    for layer in range(fmt.N_LAYER):
        if layer:
            radius = min(radius + rng.choice((0, 0, 1, 4, 16, 32, 64, 256, 1024, 4096, 20000)),
                         (1 << 16) - 1)
        z = rng.choice((-high - 1, high, 0, rng.randint(-high - 1, high)))
        stubs.append(ListStub(lane_sel=0, slot=layer, phi=phi, r=radius, z=z))
    return mtf_fit.Job(rank=0, comb=0, col=rng.choice((fmt.N_COL // 2 - 1, fmt.N_COL // 2)),
                       bin=fmt.N_BIN // 2 + phi // 4096, cot=rng.randint(-high - 1, high),
                       z0=rng.randint(-high - 1, high), stubs=stubs)


def rphi_shift_job(rng):
    """r-phi stubs over the whole phi range at radii a few r LSB apart, z at 0."""
    import mtf_fit
    from mtf_front import ListStub

    high = (1 << (fmt.PHI_W - 1)) - 1
    radius = rng.choice((100, 8000, 30000))
    stubs = []
    for layer in range(fmt.N_LAYER):
        if layer:
            radius += rng.choice((0, 0, 1, 4, 16, 32, 64, 128, 256, 1024))
        phi = rng.choice((-high, high, 0, rng.randint(-high, high)))
        stubs.append(ListStub(lane_sel=0, slot=layer, phi=phi, r=radius, z=0))
    return mtf_fit.Job(rank=0, comb=0, col=rng.choice((0, fmt.N_COL - 1, rng.randrange(fmt.N_COL))),
                       bin=rng.randrange(fmt.N_BIN), cot=0, z0=0, stubs=stubs)


# The largest r-phi gain terms that a hill climb on the model found, as (column,
# bin, [(r, phi) per layer]): an x1 gain of 2^34 shifted left by 2 bits, and a
# chi-square gain of 2^47 shifted left by 16 bits.
EXTREME_JOBS = [
    (25, 47, [(1, -253233), (25, -524287), (26, -524287), (53, 524287), (729, -196623),
              (1268, 200702)]),
    (13, 7, [(30529, 69629), (30532, -523473), (31103, -524287), (31103, -524287),
             (31106, -524287), (31106, 524287)]),
]


def saturation_segment(rng, tries=20000):
    """One fit per goal of the top-level case kf_saturation: the r-z x1 and x2
    saturating high and low, and a chi-square gain shifted far left. Two more
    fits have an r-phi gain of x1 or x2 shifted left, one positive and one
    negative, from stubs that span the whole phi range, and the EXTREME_JOBS
    follow. With the two layers of MTF_SMALL only the x1 goals are reached, so
    that size takes those two."""
    import case_stim
    import mtf_fit

    seg = Segment("saturation", "saturation")
    goals = [(goal, mtf_fit.RZ, rz_saturation_job) for goal in case_stim.SAT_GOALS
             if goal.startswith("x1") or not fmt.SMALL]
    if not fmt.SMALL:
        goals += [(goal, mtf_fit.RPHI, rphi_shift_job) for goal in case_stim.SHIFT_GOALS]
    for goal, view, make in goals:
        for _ in range(tries):
            job = make(rng)
            if goal in case_stim.sat_goals(case_stim.gain_terms(seg.cfg, job, view)):
                seg.add_event(rng, [[job]])
                break
        else:
            raise SystemExit(f"gen_vectors: no fit reaches '{goal}'")
    if not fmt.SMALL:
        from mtf_front import ListStub

        for col, bin_index, points in EXTREME_JOBS:
            stubs = [ListStub(lane_sel=0, slot=layer, phi=phi, r=r, z=0)
                     for layer, (r, phi) in enumerate(points)]
            seg.add_event(rng, [[mtf_fit.Job(rank=0, comb=0, col=col, bin=bin_index, cot=0, z0=0,
                                             stubs=stubs)]])
    return seg


def mixed_segment(rng, events):
    seg = Segment("mixed_gaps", "toy")
    for _ in range(events):
        cands = []
        for rank in range(rng.randrange(0, fmt.N_CAND + 1)):
            n_comb = rng.randrange(1, 3)
            masks = (ALL_LAYERS,) if fmt.SMALL else (0x3F, 0x1F, 0x3E, 0x0F, 0x3C, 0x2D)
            cands.append([make_job(rng, seg.cfg, rng.choice(masks), rank=rank, comb=comb)
                          for comb in range(n_comb)])
        seg.add_event(rng, cands, EVENT_PERIOD + rng.choice((0, 0, 0, 1, 5, 40)))
    return seg


# OUTPUT
# Final fit state in the engine's layout (rtl/mtf_defs.vh, KALMAN ENGINE STATE)
KF_P_W = 32
KF_FMANT_W = 17
KF_EXP_W = 8
KF_X_W = 24
KF_PS_W = 3 * KF_P_W + KF_FMANT_W + KF_EXP_W
KF_XS_W = 2 * KF_X_W + 16


def pack_p(state):
    mant, exp = state.det
    return (state.p11 | state.q12 << KF_P_W | state.p22 << 2 * KF_P_W | mant << 3 * KF_P_W
            | (exp & 0xFF) << (3 * KF_P_W + KF_FMANT_W))


def pack_x(state):
    mask = (1 << KF_X_W) - 1
    return (state.x1 & mask) | (state.x2 & mask) << KF_X_W | state.chi2 << 2 * KF_X_W


def write_segment(out, seg):
    import mtf_fit

    cfg = seg.cfg
    end = seg.cycle + T_FIT_DEADLINE - T_JEV + RETIRE + 40
    results, kevs, drops = schedule(seg.events, end)
    out.write(f"SEG {seg.name}\n")
    out.write(f"KR {cfg.kf_kr:x}\n")
    for layer in range(fmt.N_LAYER):
        out.write(f"VAR {layer} {cfg.var_phi[layer]:x} {cfg.var_z[layer]:x}\n")
        for col in range(fmt.N_COL):
            out.write(f"MS {layer} {col} {cfg.ms[layer][col][0]:x} {cfg.ms[layer][col][1]:x}\n")
    for ev in seg.events:
        out.write(f"EV {ev['marker']} {ev['tag']} {ev['flags']:x}\n")
        by_cycle = {}
        for cycle, job in ev["jobs"]:
            by_cycle.setdefault(cycle, []).append(job)
        for cycle in sorted(by_cycle):
            pair = by_cycle[cycle]
            words = [mtf_fit.pack_job(job) for job in pair] + [0]
            out.write(f"JOB {cycle} {ev['tag']} {(1 << len(pair)) - 1} {words[0]:x} {words[1]:x}\n")
    n_sat = 0
    for cycle, index, tag, job in sorted(results, key=lambda item: (item[0], item[1])):
        fields, beat = mtf_fit.kf_fit(cfg, job)
        (rphi, rz), _ = mtf_fit.kf_states(cfg, job)
        n_sat += fields["sat"]
        p_state = pack_p(rphi) | pack_p(rz) << KF_PS_W
        x_state = pack_x(rphi) | pack_x(rz) << KF_XS_W
        out.write(f"RES {cycle} {index} {tag} {beat:x} fit{job.fit_id}/tag{tag} "
                  f"{job.mask >> (N_ROUND - 1)} {p_state:x} {x_state:x} {int(rphi.sat or rz.sat)}\n")
    for cycle, tag, flags, nfit in kevs:
        out.write(f"KEV {cycle} {tag} {flags:x} {nfit}\n")
    out.write(f"DROPS {drops}\n")
    out.write(f"END {end}\n")
    return len(results), drops, n_sat


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the mtf_kf unit test vectors.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--full-events", type=int, default=1000)
    args = parser.parse_args(argv)
    rng = random.Random(args.seed)
    segments = [single_segment(rng)]
    for variant in ("precise", "coarse", "kr_low", "kr_high"):
        segments.append(variance_segment(rng, variant))
    segments += [overload_segment(rng), mixed_segment(rng, 60), full_load_segment(rng, args.full_events)]
    segments.append(saturation_segment(random.Random(args.seed + 1)))
    kr_rng = random.Random(args.seed + 2)
    for top in (13, 14, 15):
        segments.append(variance_segment(kr_rng, f"kr_bit{top}", events=8))
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as out:
        out.write("# mtf_kf unit vectors, written by dv/unit/kf/gen_vectors.py\n")
        for seg in segments:
            fits, drops, n_sat = write_segment(out, seg)
            print(f"{seg.name}: {len(seg.events)} events, {fits} fits, {drops} drops, "
                  f"{n_sat} saturated")


if __name__ == "__main__":
    main()
