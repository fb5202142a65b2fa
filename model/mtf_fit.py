from dataclasses import dataclass, field

import mtf_formats as fmt
import mtf_vertex

# KALMAN FORMATS
X_W = 24
X_FRAC = 4
COT_FRAC = 7
A_SHIFT = 16
P0_LOG2 = 31
D0 = (1 << 16, 46)
MANT_BITS = 17
RECIP_W = 17
RECIP_INDEX_W = 8
RECIP_ONE = 33
NEWTON_SHIFT = 25
VAR_SHIFT = (8, 11)
PROD_SHIFT = 17
CHI2_W = 16
CHI2_FRAC = 8
MARGIN_SHIFT = 13
KR_MIN = 4096
KR_MAX = 196607 if fmt.WIDE else (1 << 18) - 1
VR_PHI_MAX = (1 << 18) - 1      # reached only with the wide build's 18-bit MS entry
CHI2_MAX = (1 << CHI2_W) - 1
CHI2_FIELD_MAX = (1 << fmt.CHI2_W) - 1
RPHI, RZ = 0, 1
N_COMB = 2

# FIT JOB FIELDS
COT_W = 16
LREF_W = 1 + fmt.SLOT_W
LSTUB_W = LREF_W + fmt.PHI_W + fmt.R_W + fmt.Z_W
JB_COL_LSB = fmt.FIT_ID_W
JB_BIN_LSB = JB_COL_LSB + fmt.COL_W
JB_COT_LSB = JB_BIN_LSB + fmt.BIN_W
JB_Z0_LSB = JB_COT_LSB + COT_W
JB_MASK_LSB = JB_Z0_LSB + fmt.Z_W
JB_STUB_LSB = JB_MASK_LSB + fmt.N_LAYER

# SELECTION
SHARED_STUBS = 4
OWNED_LO = -(fmt.SECTOR_BINS // 2) << fmt.PHI_BIN_SHIFT
OWNED_HI = (fmt.SECTOR_BINS // 2) << fmt.PHI_BIN_SHIFT


def rnd(value, shift):
    """round(x, n) of the architecture notes, a left shift for n <= 0."""
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << -shift


def flr(value, shift):
    return value >> shift if shift >= 0 else value << -shift


def sat(value, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    return min(max(value, low), high), not low <= value <= high


# NORMALIZED NUMBERS
def norm(value):
    """(M, k) with value ~ M * 2^k, 2^16 <= |M| < 2^17, truncated toward zero."""
    if value == 0:
        return 0, 0
    size = abs(value)
    shift = size.bit_length() - MANT_BITS
    mant = size >> shift if shift >= 0 else size << -shift
    return (mant if value > 0 else -mant), shift


def fmul(number, factor, shift=0):
    mant, exp = number
    if mant == 0 or factor == 0:
        return 0, 0
    product, extra = norm(mant * factor)
    return product, exp + extra + shift


def fadd(first, second):
    if first[0] == 0:
        return second
    if second[0] == 0:
        return first
    if first[1] < second[1]:
        first, second = second, first
    mant, extra = norm(first[0] + (second[0] >> (first[1] - second[1])))
    return mant, first[1] + extra


# RECIPROCAL
RECIP_TABLE = [((1 << 34) + (65664 + 256 * index)) // (2 * (65664 + 256 * index))
               for index in range(1 << RECIP_INDEX_W)]


def recip(value):
    """(y, L) with 1 / value ~ y * 2^-(L + 17), for value >= 1."""
    top = value.bit_length() - 1
    mant = flr(value, top - 16)
    seed = RECIP_TABLE[(mant >> 8) & 0xFF]
    error = mant * seed - (1 << RECIP_ONE)
    if not -(1 << 25) <= error < 1 << 25:
        raise AssertionError("reciprocal seed out of range")
    step = error >> 8
    y = ((seed << NEWTON_SHIFT) + (1 << (NEWTON_SHIFT - 1)) - seed * step) >> NEWTON_SHIFT
    return min(y, (1 << RECIP_W) - 1), top


# ONE VIEW
@dataclass
class ViewState:
    x1: int
    x2: int
    p11: int = 1 << P0_LOG2
    q12: int = 0
    p22: int = 1 << P0_LOG2
    det: tuple = D0
    chi2: int = 0
    sat: bool = False


def kf_update(state, a, meas, var, view):
    """One layer update of one view. a = max(r - r_ref, 0), var = max(VAR + MS, 1)."""
    shift = VAR_SHIFT[view]
    big_v = var << shift
    a1 = rnd(a * state.p11, A_SHIFT)
    a2 = rnd(a * state.q12, A_SHIFT)
    pred = rnd(a * state.x1, A_SHIFT)
    v1 = a1 - state.q12
    v2 = state.p22 - a2
    res = (meas << X_FRAC) - state.x2 - pred
    c = rnd(a * a1, A_SHIFT)
    s = c - 2 * a2 + state.p22 + big_v
    y, top = recip(s)

    m1, k1 = norm(v1)
    m2, k2 = norm(v2)
    mr, kr = norm(res)
    g1 = rnd(m1 * mr, PROD_SHIFT)
    g2 = rnd(m2 * mr, PROD_SHIFT)
    g3 = rnd(mr * mr, PROD_SHIFT)
    x1, sat1 = sat(state.x1 + rnd(g1 * y, top - k1 - kr), X_W)
    x2, sat2 = sat(state.x2 + rnd(g2 * y, top - k2 - kr), X_W)
    chi2 = min(state.chi2 + rnd(g3 * y, top - 2 * kr - CHI2_FRAC), CHI2_MAX)

    e1 = fmul(state.det, a, -A_SHIFT)
    e2 = fmul(e1, a, -A_SHIFT)
    n11 = fadd(fmul(norm(state.p11), var, shift), state.det)
    n12 = fadd(fmul(norm(state.q12), var, shift), e1)
    n22 = fadd(fmul(norm(state.p22), var, shift), e2)
    w = fmul(state.det, var, shift)
    q11, q12, q22 = (flr(num[0] * y, top + 17 - num[1]) for num in (n11, n12, n22))
    return ViewState(
        x1=x1, x2=x2,
        p11=q11 + (q11 >> MARGIN_SHIFT) + 2,
        q12=max(q12 - (q12 >> MARGIN_SHIFT) - 1, 0),
        p22=q22 + (q22 >> MARGIN_SHIFT) + 2,
        det=fmul(w, y, -top - 17),
        chi2=chi2,
        sat=state.sat or sat1 or sat2)


# FIT JOBS
@dataclass
class Job:
    rank: int
    comb: int
    col: int
    bin: int
    cot: int
    z0: int
    stubs: list = field(default_factory=lambda: [None] * fmt.N_LAYER)   # ListStub or None

    @property
    def fit_id(self):
        return (self.rank & 31) << 1 | self.comb

    @property
    def mask(self):
        return sum(1 << layer for layer, stub in enumerate(self.stubs) if stub is not None)


def pack_job(job):
    """Job bus of rz_filter -> kf, laid out as the JB_ fields of rtl/mtf_defs.vh."""
    word = (job.fit_id | job.col << JB_COL_LSB | job.bin << JB_BIN_LSB
            | (job.cot & fmt.mask(COT_W)) << JB_COT_LSB | (job.z0 & fmt.mask(fmt.Z_W)) << JB_Z0_LSB
            | job.mask << JB_MASK_LSB)
    for layer, stub in enumerate(job.stubs):
        if stub is None:
            continue
        lstub = ((stub.lane_sel << fmt.SLOT_W | stub.slot)
                 | (stub.phi & fmt.mask(fmt.PHI_W)) << LREF_W
                 | stub.r << (LREF_W + fmt.PHI_W)
                 | (stub.z & fmt.mask(fmt.Z_W)) << (LREF_W + fmt.PHI_W + fmt.R_W))
        word |= lstub << (JB_STUB_LSB + layer * LSTUB_W)
    return word


def kf_k(cfg):
    return min(max(cfg.kf_kr, KR_MIN), KR_MAX)


def stub_variance(cfg, layer, col, view):
    """Vr of a stub: VAR + MS, at least 1, and at most 2^18 - 1 in r-phi."""
    var = max((cfg.var_phi, cfg.var_z)[view][layer] + cfg.ms[layer][col][view], 1)
    return min(var, VR_PHI_MAX) if view == RPHI else var


def seed_states(cfg, job, r_ref):
    k = kf_k(cfg)
    x1 = rnd((fmt.N_COL - 1 - 2 * job.col) * k, 1)
    x2 = 65536 * (job.bin - fmt.N_BIN // 2) + 32768 + rnd(r_ref * x1, A_SHIFT)
    rphi = ViewState(x1=x1, x2=x2)
    x1 = job.cot << COT_FRAC
    rz = ViewState(x1=x1, x2=(job.z0 << X_FRAC) + rnd(r_ref * x1, A_SHIFT))
    return rphi, rz


def kf_states(cfg, job, trace=None):
    """Final view states of a fit and r_ref, the radius of its innermost stub.

    When trace is a list, (layer, r-phi state, r-z state) is appended after
    every update, for debugging a bench against the update pipeline.
    """
    states = None
    r_ref = 0
    for layer, stub in enumerate(job.stubs):
        if stub is None:
            continue
        if states is None:
            r_ref = stub.r
            states = seed_states(cfg, job, r_ref)
        a = max(stub.r - r_ref, 0)
        states = tuple(
            kf_update(states[view], a, (stub.phi, stub.z)[view],
                      stub_variance(cfg, layer, job.col, view), view)
            for view in (RPHI, RZ))
        if trace is not None:
            trace.append((layer,) + states)
    return states, r_ref


def kf_fit(cfg, job):
    """Track fields of one fit and its 128-bit track beat."""
    states, r_ref = kf_states(cfg, job)
    if states is None:
        raise ValueError("fit job without stubs")
    rphi, rz = states
    y_k, top_k = recip(kf_k(cfg))
    qpt, sat_q = sat(rnd(rphi.x1 * -y_k, top_k + 17 - fmt.TRK_QPT_FRAC), fmt.TRK_QPT_W)
    phi0, sat_p = sat(rnd(rphi.x2 - rnd(r_ref * rphi.x1, A_SHIFT), X_FRAC), fmt.TRK_PHI0_W)
    cot, sat_c = sat(rnd(rz.x1, COT_FRAC), fmt.TRK_COT_W)
    z0, sat_z = sat(rnd(rz.x2 - rnd(r_ref * rz.x1, A_SHIFT), X_FRAC), fmt.TRK_Z0_W)
    fields = {
        "qpt": qpt, "phi0": phi0, "cot": cot, "z0": z0,
        "chi2_rphi": min(rnd(rphi.chi2, CHI2_FRAC - 3), CHI2_FIELD_MAX),
        "chi2_rz": min(rnd(rz.chi2, CHI2_FRAC - 3), CHI2_FIELD_MAX),
        "layer_mask": job.mask,
        "stub_ref": [None if stub is None else (stub.lane_sel, stub.slot) for stub in job.stubs],
        "fit_id": job.fit_id,
        "sat": rphi.sat or rz.sat or sat_q or sat_p or sat_c or sat_z,
    }
    return fields, fmt.pack_track(**fields)


# R-Z FILTER
def fits_signed(value, width):
    return -(1 << (width - 1)) <= value < 1 << (width - 1)


def pair_index(inner, outer):
    return fmt.LAYER_PAIRS.index((inner, outer))


def rz_filter(cfg, cand):
    """Fit jobs of one candidate, combination 0 first."""
    used = [layer for layer in range(fmt.N_LAYER) if cand.lists[layer]]
    if len(used) < max(cfg.min_layers, 2):
        return []
    inner, outer = used[0], used[1]
    inv_dr = cfg.inv_dr[pair_index(inner, outer)]
    combos = []
    for i, first in enumerate(cand.lists[inner]):
        for k, second in enumerate(cand.lists[outer]):
            cot = rnd((second.z - first.z) * inv_dr, 16)
            z0 = first.z - rnd(cfg.r_nom[inner] * cot, 13)
            if abs(z0) > cfg.z0_win or abs(cot) > cfg.cot_win:
                continue
            if not (fits_signed(cot, COT_W) and fits_signed(z0, fmt.Z_W)):
                continue
            stubs = [None] * fmt.N_LAYER
            stubs[inner] = first
            stubs[outer] = second
            total = 0
            for layer in used[2:]:
                pred = z0 + rnd(cfg.r_nom[layer] * cot, 13)
                dist = [abs(stub.z - pred) for stub in cand.lists[layer]]
                best = min(range(len(dist)), key=lambda index: (dist[index], index))
                if dist[best] <= cfg.z_win[layer]:
                    stubs[layer] = cand.lists[layer][best]
                    total += dist[best]
            layers = sum(stub is not None for stub in stubs)
            combos.append((-layers, min(total, 0xFFFF), 4 * i + k, cot, z0, stubs))
    combos.sort(key=lambda combo: combo[:3])
    jobs = []
    for neg_layers, _, _, cot, z0, stubs in combos:
        if len(jobs) == N_COMB or -neg_layers < cfg.min_layers:
            break
        jobs.append(Job(rank=cand.rank, comb=len(jobs), col=cand.col, bin=cand.bin, cot=cot,
                        z0=z0, stubs=stubs))
    return jobs


# TRACK SELECTION
def track_refs(track):
    return {(layer, ref) for layer, ref in enumerate(track["stub_ref"]) if ref is not None}


def track_key(track):
    layers = bin(track["layer_mask"]).count("1")
    return (-layers, track["chi2_rphi"] + track["chi2_rz"], track["fit_id"])


def track_select(cfg, fits):
    """Selected track beats of one event, in output order, and the event's flags."""
    tracks = [dict(fmt.unpack_track(beat), beat=beat) for beat in fits]
    passing = [track for track in tracks if track["chi2_rphi"] + track["chi2_rz"] <= cfg.chi2_cut]
    refs = [track_refs(track) for track in passing]
    keys = [track_key(track) for track in passing]
    kept = []
    for index, track in enumerate(passing):
        beaten = any(other != index and keys[other] < keys[index]
                     and len(refs[index] & refs[other]) >= SHARED_STUBS
                     for other in range(len(passing)))
        if not beaten and OWNED_LO <= track["phi0"] < OWNED_HI:
            kept.append(track)
    kept.sort(key=lambda track: (abs(track["qpt"]), track["fit_id"]))
    sent = kept[:fmt.N_TRACK]
    flags = {"n_tracks": len(sent), "track_ovf": len(kept) > fmt.N_TRACK,
             "sat": any(track["sat"] for track in sent)}
    return [track["beat"] for track in sent], flags


# ONE EVENT
def event_jobs(cfg, ev):
    return [job for cand in ev.cands for job in rz_filter(cfg, cand)]


def fit_event(cfg, ev, starts):
    """Output beats of one released event from its started jobs: header, tracks and trailer."""
    fits = [kf_fit(cfg, job)[1] for job in starts.jobs]
    tracks, flags = track_select(cfg, fits)
    header = fmt.pack_event_header(ev, n_tracks=flags["n_tracks"], fit_drop=starts.dropped > 0,
                                   track_ovf=flags["track_ovf"], sat=flags["sat"])
    found = mtf_vertex.vertex(cfg, [fmt.unpack_track(beat) for beat in tracks])
    return ([("H", header)] + [("K", beat) for beat in tracks]
            + [("R", fmt.pack_trailer(len(tracks), ev.event_id, ev.tag, **found))])
