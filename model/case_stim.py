#!/usr/bin/env python3
import argparse
import math
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mtf_calendar  # noqa: E402
import mtf_config  # noqa: E402
import mtf_fit  # noqa: E402
import mtf_formats as fmt  # noqa: E402
import mtf_front  # noqa: E402
import mtf_vertex  # noqa: E402
import stim as stimfile  # noqa: E402
import toysim  # noqa: E402


class CaseError(Exception):
    pass


def require(condition, what):
    if not condition:
        raise CaseError(what)


# EXACT STUBS
class Stub:
    __slots__ = ("lane", "phi", "r", "z", "bend")

    def __init__(self, lane, phi, r, z, bend):
        self.lane = lane
        self.phi = phi
        self.r = r
        self.z = z
        self.bend = bend

    def key(self):
        return (self.lane, self.phi, self.r, self.z, self.bend)

    def mirrored(self):
        return Stub(self.lane, -self.phi, self.r, self.z, -self.bend)

    def shifted(self, dphi=0, dz=0):
        return Stub(self.lane, self.phi + dphi, self.r, self.z + dz, self.bend)


def track_stubs(qpt, phi0, cot, z0, layers=range(fmt.N_LAYER), parity=0):
    """One stub per layer from a helix without smearing or scattering."""
    stubs = []
    track = toysim.Track(qpt, phi0, cot, z0)
    for layer in layers:
        radius = toysim.LAYER_RADIUS[layer] + (toysim.MODULE_OFFSET if parity else
                                               -toysim.MODULE_OFFSET)
        point = track.crossing(radius)
        require(point is not None, f"track q/pT {qpt} does not reach layer {layer}")
        x, y, psi, z = point
        phi = math.atan2(y, x)
        crossing = math.remainder(psi - phi, 2 * math.pi)
        bend = round(-toysim.bend_gain(layer) * math.tan(crossing))
        stubs.append(Stub(lane=2 * layer + parity, phi=round(phi / toysim.PHI_LSB),
                          r=round(radius / toysim.R_LSB), z=round(z / toysim.Z_LSB),
                          bend=min(max(bend, -toysim.BEND_MAX), toysim.BEND_MAX)))
    return stubs


class Builder:
    """Configuration and events of one case, with a geometry entry per distinct stub.

    DPHI and DZ of these entries are zero, so a stub's phi, r and z are the
    entry's own. They replace the first entries of the lane's banks in the
    toy detector's table, so no stub of these cases may use a toy module.
    """

    def __init__(self, overrides=None):
        overrides = overrides or {}
        self.base_writes = [(addr, overrides.get(addr, data))
                            for addr, data in toysim.config_writes()]
        self.cfg = mtf_config.from_writes(self.base_writes)
        self.entries = {}           # stub key -> module
        self.used = [0] * fmt.N_LANE
        self.events = []

    def module(self, stub):
        if stub.key() not in self.entries:
            lane = stub.lane
            limit = fmt.GEO_BANK_DEPTH * len(toysim.LANE_BANKS[lane])
            require(self.used[lane] < limit, f"lane {lane} needs more than {limit} entries")
            entry = toysim.LANE_BASE[lane] + self.used[lane]
            self.used[lane] += 1
            self.entries[stub.key()] = entry
            self.cfg.geo[entry] = self.geo_entry(stub)
        return self.entries[stub.key()]

    @staticmethod
    def geo_entry(stub):
        return fmt.GeoEntry(phi_ref=stub.phi, dz=0, dphi=0, bscale=toysim.BSCALE, overlap=0,
                            valid=1, r=stub.r, z_ref=stub.z)

    def frames(self, index, stub_lists, skew=0):
        event = stimfile.StimEvent(slot=index)
        event_id = index & fmt.mask(fmt.EVENT_ID_W)
        bunch_id = (37 * index + 11) % 3564
        by_lane = [[] for _ in range(fmt.N_LANE)]
        for stubs in stub_lists:
            for stub in stubs:
                by_lane[stub.lane].append(stub)
        for lane in range(fmt.N_LANE):
            require(len(by_lane[lane]) <= fmt.N_STUB, f"lane {lane} holds more than 32 stubs")
            beats = [fmt.pack_stub(self.module(stub), 0, 0, stub.bend) for stub in by_lane[lane]]
            event.frames[lane] = stimfile.LaneFrame(
                lane, skew, stimfile.make_tokens(fmt.lane_frame(lane, event_id, bunch_id, beats)))
        return event

    def event(self, stub_lists):
        """One event; stub_lists holds the stubs of each lane in the order sent."""
        self.events.append(self.frames(len(self.events), stub_lists))

    def trial(self, stub_lists):
        """Model result of a trial event. Its entries stay only if keep() follows."""
        self.saved = (dict(self.entries), list(self.used))
        self.pending = stub_lists
        try:
            event = self.frames(len(self.events), stub_lists)
        except CaseError:
            self.drop()
            raise
        stim = stimfile.Stim(writes=[], events=[event])
        return model_events(stim, self.cfg)[0]

    def keep(self):
        self.event(self.pending)

    def drop(self):
        self.entries, self.used = self.saved

    def writes(self):
        replaced = {}
        for key, entry in self.entries.items():
            stub = Stub(*key)
            for word, data in enumerate(fmt.pack_geo(self.geo_entry(stub))):
                replaced[mtf_config.geo_addr(entry, word)] = data
        return [(addr, replaced.get(addr, data)) for addr, data in self.base_writes]

    def stim(self):
        return stimfile.Stim(writes=self.writes(), events=list(self.events))


# MODEL RUN
def passing(cfg, fits):
    """Fields of the tracks that pass the chi-square cut, duplicate removal and ownership,
    in output order, before the cut to 24."""
    saved = fmt.N_TRACK
    try:
        fmt.N_TRACK = 1 << 10
        beats, _ = mtf_fit.track_select(cfg, fits)
    finally:
        fmt.N_TRACK = saved
    return [fmt.unpack_track(beat) for beat in beats]


def model_events(stim, cfg=None):
    """Per event: EventLists, selected track fields, fields of every started fit, flags and
    the number of tracks passing selection."""
    if cfg is None:
        cfg = mtf_config.from_stim(stim)
    events, _ = mtf_front.run_front(cfg, stim)
    result = []
    for ev, starts in zip(events, mtf_calendar.event_starts(cfg, events)):
        fits = [mtf_fit.kf_fit(cfg, job) for job in starts.jobs]
        beats, flags = mtf_fit.track_select(cfg, [beat for _, beat in fits])
        tracks = [fmt.unpack_track(beat) for beat in beats]
        flags["passing_tracks"] = passing(cfg, [beat for _, beat in fits])
        flags["passing"] = len(flags["passing_tracks"])
        flags["fit_drop"] = starts.dropped
        result.append((ev, tracks, [fields for fields, _ in fits], flags))
    return result


# FIT-ID TIE OF THE PT SORT
def tie_pairs(tracks):
    """Neighbours in output order with equal |QPT|, as (first, second)."""
    return [(tracks[i], tracks[i + 1]) for i in range(len(tracks) - 1)
            if abs(tracks[i]["qpt"]) == abs(tracks[i + 1]["qpt"])]


def tie_kind(first, second):
    if (first["qpt"] < 0) != (second["qpt"] < 0):
        return "opposite, positive first" if first["qpt"] > 0 else "opposite, negative first"
    if first["fit_id"] >> 1 == second["fit_id"] >> 1:
        return "same candidate"
    return "same sign, two candidates"


TIE_KINDS = ["same candidate", "same sign, two candidates", "opposite, negative first",
             "opposite, positive first"]


def draw_track(rng, qpt_range=(0.05, 0.3), phi0_range=(0.1, 0.9)):
    qpt = rng.uniform(*qpt_range) * (1 if rng.random() < 0.5 else -1)
    return {"qpt": qpt, "phi0": rng.uniform(*phi0_range) * toysim.OWNED_HALF,
            "cot": rng.uniform(-0.15, 0.15), "z0": rng.uniform(-40.0, 40.0)}


def tie_lists(rng, kind):
    muon = draw_track(rng)
    muon["qpt"] = abs(muon["qpt"])
    base = track_stubs(**muon)
    if kind == "same candidate":
        # Same r-phi stubs with z moved by 40 mm: the two r-z combinations
        # share no stub and their r-phi fits are the same.
        return [base, [stub.shifted(dz=640) for stub in base]]
    if kind == "same sign, two candidates":
        # Every phi moved by exactly three Hough bins moves the seed bin by
        # three and leaves the r-phi residuals unchanged.
        if muon["phi0"] + 3 * toysim.BIN_WIDTH >= 0.95 * toysim.OWNED_HALF:
            return None
        return [base, [stub.shifted(dphi=3 << fmt.PHI_BIN_SHIFT) for stub in base]]
    if kind == "opposite, negative first":
        return [base, [stub.mirrored() for stub in base]]
    # The positive track has a sixth layer that the r-z filter rejects, so its
    # candidate counts one layer more and ranks first, while both fits use the
    # same five layers.
    inner = [stub for stub in base if stub.lane // 2 < fmt.N_LAYER - 1]
    outer = [stub for stub in base if stub.lane // 2 == fmt.N_LAYER - 1]
    return [inner + [stub.shifted(dz=-1600) for stub in outer],
            [stub.mirrored() for stub in inner]]


def tie_event(builder, rng, kind, tries=400):
    """One event whose selected tracks hold an exact |QPT| tie of the given kind, with a
    third track near phi0 zero."""
    for _ in range(tries):
        lists = tie_lists(rng, kind)
        if lists is None:
            continue
        lists.append(track_stubs(**draw_track(rng, phi0_range=(-0.08, 0.08)), parity=1))
        ev, tracks, _, _ = builder.trial(lists)
        found = [pair for pair in tie_pairs(tracks) if tie_kind(*pair) == kind]
        if found and len(tracks) == 3 and not any(track["sat"] for track in tracks):
            builder.keep()
            return
        builder.drop()
    raise CaseError(f"no exact |QPT| tie of kind '{kind}' in {tries} tries")


def case_qpt_tie(rng):
    builder = Builder()
    for _ in range(3):
        for kind in TIE_KINDS:
            tie_event(builder, rng, kind)
    stim = builder.stim()
    seen = {kind: 0 for kind in TIE_KINDS}
    for ev, tracks, _, _ in model_events(stim):
        for first, second in tie_pairs(tracks):
            require(first["fit_id"] < second["fit_id"], "tie not ordered by fit ID")
            seen[tie_kind(first, second)] += 1
    for kind in TIE_KINDS:
        require(seen[kind] >= 3, f"tie '{kind}' lost in the whole stimulus")
    return stim, ", ".join(f"{seen[kind]} {kind}" for kind in TIE_KINDS)


# READOUT CAP
def spread_tracks(rng, count, qpt_range=(0.02, 0.3)):
    """Tracks spread over phi0 and q/pT."""
    tracks = []
    span = 1.8 * toysim.OWNED_HALF
    for index in range(count):
        muon = draw_track(rng, qpt_range)
        muon["phi0"] = -0.9 * toysim.OWNED_HALF + (index + rng.uniform(0.3, 0.7)) * span / count
        tracks.append(muon)
    rng.shuffle(tracks)
    return tracks


def case_readout_cap(rng, over):
    """Tracks are added one at a time until the readout keeps exactly the wanted number of
    cells."""
    builder = Builder()
    targets = [25, 26, 31] if over else [24, 24, 24]
    for wanted in targets:
        for _ in range(200):
            lists = []
            kept = 0
            for muon in spread_tracks(rng, 40):
                lists.append(track_stubs(**muon, parity=int(rng.integers(2))))
                ev, _, _, _ = builder.trial(lists)
                kept = ev.n_kept_cells
                if kept >= wanted:
                    break
                builder.drop()
            if kept == wanted:
                require(ev.n_cand == fmt.N_CAND and ev.cand_ovf == over,
                        f"{wanted} kept cells give {ev.n_cand} candidates, overflow {ev.cand_ovf}")
                builder.keep()
                break
            builder.drop()
        else:
            raise CaseError(f"no event with exactly {wanted} kept cells")
    return builder.stim(), f"kept cells per event {targets}"


# COLLECTION CAP
# Stubs of the filled layer on its even and odd lane in the order sent: "t"
# is the track's own stub, "m" a stub at the same phi and another z, and "x"
# a stub far away in phi that matches no candidate. Replay takes slot j of
# both lanes in one cycle, even lane first.
LIST_AT = ["tmmm/", "tm/mm", "t/mmm", "tmx/mxm"]
LIST_OVER = ["tmm/mm", "tm/mmm", "tmm/mxm", "tmmmm/mmm"]


def list_stubs(own, pattern, layer):
    even, odd = pattern.split("/")
    step = 48 * (1 + layer // 3)
    odd_r = round((toysim.LAYER_RADIUS[layer] + toysim.MODULE_OFFSET) / toysim.R_LSB)
    far = own.phi + (12 << fmt.PHI_BIN_SHIFT) * (1 if own.phi < 0 else -1)
    stubs = []
    for lane_sel, marks in enumerate((even, odd)):
        lane = 2 * layer + lane_sel
        r = odd_r if lane_sel else own.r
        for position, mark in enumerate(marks):
            z = own.z + step * (1 + position + 8 * lane_sel)
            if mark == "t":
                stubs.append(own)
            elif mark == "m":
                stubs.append(Stub(lane, own.phi, r, z, own.bend))
            else:
                stubs.append(Stub(lane, far, r, z, own.bend))
    return stubs


def case_list_cap(rng, over):
    builder = Builder()
    patterns = LIST_OVER if over else LIST_AT
    refused_total = 0
    for pattern in patterns:
        for _ in range(200):
            base = track_stubs(**draw_track(rng))
            layer = int(rng.integers(1, fmt.N_LAYER - 1))
            lists = [[stub for stub in base if stub.lane // 2 != layer],
                     list_stubs(base[layer], pattern, layer)]
            ev, tracks, _, _ = builder.trial(lists)
            sizes = [len(cand.lists[layer]) for cand in ev.cands]
            if tracks and sizes and max(sizes) == fmt.N_LIST and ev.list_full == over:
                builder.keep()
                refused_total += ev.list_full_count
                break
            builder.drop()
        else:
            raise CaseError(f"no event fills a list with pattern {pattern}")
    return builder.stim(), f"patterns {patterns}, {refused_total} matches refused"


# SELECTION CAP
def case_track_cap(rng, over):
    """Candidates that each hold two tracks with the same r-phi stubs and z apart, and
    single tracks.

    The two r-z combinations of a pair share no stub, so both tracks pass
    selection.
    """
    builder = Builder()
    targets = [25, 26, 30] if over else [24, 24, 23]
    for wanted in targets:
        for _ in range(100):
            lists = []
            count = 0
            for muon in spread_tracks(rng, 20):
                base = track_stubs(**muon, parity=int(rng.integers(2)))
                lists.append(base)
                if count + 2 <= wanted:
                    lists.append([stub.shifted(dz=640) for stub in base])
                _, _, _, flags = builder.trial(lists)
                count = flags["passing"]
                if count >= wanted:
                    break
                builder.drop()
            cut_tie = count > fmt.N_TRACK and tie_pairs(
                flags["passing_tracks"][fmt.N_TRACK - 1:fmt.N_TRACK + 1])
            if count == wanted and (wanted != 25 or cut_tie):
                builder.keep()
                break
            builder.drop()
        else:
            raise CaseError(f"no event with exactly {wanted} tracks passing selection")
    checked = []
    for ev, tracks, _, flags in model_events(builder.stim()):
        checked.append(flags["passing"])
        require(flags["track_ovf"] == (flags["passing"] > fmt.N_TRACK),
                "TRACK_OVF does not follow the count")
        require(len(tracks) == min(flags["passing"], fmt.N_TRACK), "N_TRACKS is not capped")
    require(checked == targets, f"tracks passing selection per event {checked}, wanted {targets}")
    summary = f"tracks passing selection per event {checked}"
    if over:
        summary += ", the 24th and 25th of the first event tie in |QPT|"
    return builder.stim(), summary


# FULL FIT LOAD
def full_load_patterns(rng):
    """Two events of 24 candidates with two six-layer combinations each. Two patterns
    alternate, because every distinct stub takes a geometry entry of its lane."""
    builder = Builder()
    patterns = []
    for _ in range(2):
        for _ in range(100):
            lists = []
            jobs = []
            for muon in spread_tracks(rng, 30):
                base = track_stubs(**muon, parity=int(rng.integers(2)))
                lists += [base, [stub.shifted(dz=640) for stub in base]]
                ev, _, fits, _ = builder.trial(lists)
                jobs = fits
                if len(jobs) >= 2 * fmt.N_CAND:
                    break
                builder.drop()
            six = all(fields["layer_mask"] == (1 << fmt.N_LAYER) - 1 for fields in jobs)
            if len(jobs) == 2 * fmt.N_CAND and six and ev.n_cand == fmt.N_CAND:
                builder.keep()
                patterns.append(lists)
                break
            builder.drop()
        else:
            raise CaseError("no event with 48 six-layer fit jobs")
    builder.events = []
    return builder, patterns


def case_fit_full_load(rng, events):
    """Consecutive events of 48 fit jobs, so 48 fits start in every 36-cycle window."""
    builder, patterns = full_load_patterns(rng)
    for index in range(events):
        builder.event(patterns[index % 2])
    return builder.stim(), f"48 six-layer fit jobs in each of {events} consecutive events"


PHASE_GROUPS = 12
PHASE_EVENTS = 8
PHASE_GAP = 5


def case_fit_load_phases(rng):
    """Groups of 8 full-load events in consecutive slots, which meet the start calendar
    at the 8 multiples of 12 cycles in its 96-cycle period. Between groups 5 slots stay
    empty, so the slot timer unlocks, and group g sends every frame g cycles into its
    slot, which relocks the timer g cycles later modulo 12. The groups together meet
    every phase of the calendar."""
    builder, patterns = full_load_patterns(rng)
    slot = 0
    for group in range(PHASE_GROUPS):
        for index in range(PHASE_EVENTS):
            builder.events.append(builder.frames(slot, patterns[index % 2], skew=group))
            slot += 1
        slot += PHASE_GAP
    return builder.stim(), (f"{PHASE_GROUPS} groups of {PHASE_EVENTS} events of 48 six-layer "
                            f"fit jobs, skews 0 to {PHASE_GROUPS - 1}")


# SATURATION OF A FIT THAT IS NOT SELECTED
def case_kf_sat_unselected(rng):
    """Each event holds a track with cot(theta) just under 2 whose fitted COT saturates
    and whose phi0 lies outside the owned range, so ownership removes it, and a
    track that is selected without saturation. The track near cot(theta) 2
    has five layers to keep z in the entry format."""
    builder = Builder()
    for _ in range(4):
        for _ in range(2000):
            side = 1 if rng.random() < 0.5 else -1
            steep = track_stubs(qpt=rng.uniform(0.05, 0.3) * side,
                                phi0=side * rng.uniform(30.2, 31.6) * toysim.BIN_WIDTH,
                                cot=rng.uniform(1.995, 2.0), z0=rng.uniform(-30.0, 0.0),
                                layers=range(fmt.N_LAYER - 1))
            plain = track_stubs(**draw_track(rng, phi0_range=(-0.5, 0.5)), parity=1)
            _, tracks, fits, flags = builder.trial([steep, plain])
            if (len(tracks) == 1 and not flags["sat"] and any(fields["sat"] for fields in fits)):
                builder.keep()
                break
            builder.drop()
        else:
            raise CaseError("no event with a saturated fit that is not selected")
    return builder.stim(), "a saturated fit outside the owned range in every event"


# SATURATED KALMAN STATE
def gain_terms(cfg, job, view=mtf_fit.RZ):
    """Per update of one view of a fit: x1 and x2 after it, whether either saturated
    there, the gain terms round(g * y, n) of x1 and x2 with their shifts n, and the
    chi-square term with its shift. The shift is a left shift for n < 0."""
    trace = []
    mtf_fit.kf_states(cfg, job, trace)
    result = []
    r_ref = next(stub.r for stub in job.stubs if stub is not None)
    state = mtf_fit.seed_states(cfg, job, r_ref)[view]
    variance = (cfg.var_phi, cfg.var_z)[view]
    rnd = mtf_fit.rnd
    for layer, *after in trace:
        after = after[view]
        stub = job.stubs[layer]
        a = max(stub.r - r_ref, 0)
        var = max(variance[layer] + cfg.ms[layer][job.col][view], 1)
        a1 = rnd(a * state.p11, mtf_fit.A_SHIFT)
        a2 = rnd(a * state.q12, mtf_fit.A_SHIFT)
        meas = (stub.phi, stub.z)[view]
        res = (meas << mtf_fit.X_FRAC) - state.x2 - rnd(a * state.x1, mtf_fit.A_SHIFT)
        s = rnd(a * a1, mtf_fit.A_SHIFT) - 2 * a2 + state.p22 + (var << mtf_fit.VAR_SHIFT[view])
        y, top = mtf_fit.recip(s)
        mant, exp = mtf_fit.norm(res)
        gains = []
        for v in (a1 - state.q12, state.p22 - a2):
            v_mant, v_exp = mtf_fit.norm(v)
            shift = top - v_exp - exp
            gains.append((shift, rnd(rnd(v_mant * mant, mtf_fit.PROD_SHIFT) * y, shift)))
        shift = top - 2 * exp - mtf_fit.CHI2_FRAC
        term = rnd(rnd(mant * mant, mtf_fit.PROD_SHIFT) * y, shift)
        high = (1 << (mtf_fit.X_W - 1)) - 1
        clamped = [value for value, old in ((after.x1, state.x1), (after.x2, state.x2))
                   if value in (high, -high - 1) and value != old]
        result.append({"x1": after.x1, "x2": after.x2, "sat": bool(clamped), "gains": gains,
                       "shift": shift, "term": term})
        state = after
    return result


SAT_GOALS = ["x1 high", "x1 low", "x2 high", "x2 low", "chi2 shift"]
SHIFT_GOALS = ["gain shift up", "gain shift down"]
CHI2_SHIFT_GOAL = -8


def sat_goals(terms):
    high = (1 << (mtf_fit.X_W - 1)) - 1
    met = set()
    for step in terms:
        if step["sat"]:
            for name in ("x1", "x2"):
                if step[name] == high:
                    met.add(f"{name} high")
                elif step[name] == -high - 1:
                    met.add(f"{name} low")
        if step["shift"] <= CHI2_SHIFT_GOAL:
            met.add("chi2 shift")
        for shift, term in step["gains"]:
            if shift < 0:
                met.add("gain shift up" if term > 0 else "gain shift down")
    return met


def sat_overrides():
    """Registers that let the r-z filter take any z: Z_WIN, Z0_WIN and COT_WIN at their
    maximum, and the widest chi-square cut. The r-z variance is the largest on layer 0
    and the smallest on the other layers."""
    overrides = {mtf_config.SCALARS["z0_win"][0]: 0xFFFF, mtf_config.SCALARS["cot_win"][0]: 0xFFFF,
                 mtf_config.SCALARS["chi2_cut"][0]: 511}
    for layer in range(fmt.N_LAYER):
        overrides[mtf_config.layer_addr(layer, "z_win")] = 0xFFFF
        variance = 0 if layer else 0xFFFF
        overrides[mtf_config.layer_addr(layer, "var_z")] = variance
        for column in range(fmt.N_COL):
            overrides[mtf_config.ms_addr(layer, column, mtf_fit.RZ)] = variance
    return overrides


def sat_stubs(rng, goal):
    """Stubs of a straight r-phi track at q/pT zero, so every Hough column near zero
    takes them whatever their radius, with radii and z chosen for the r-z fit only."""
    phi = int(rng.integers(-20, 20)) * (1 << fmt.PHI_BIN_SHIFT) + (1 << (fmt.PHI_BIN_SHIFT - 1))
    radius = int(rng.choice([100, 3000, 8000, 30000]))
    steps = [0, 0, 1, 4, 16, 32, 64, 256, 1024]
    if goal != "chi2 shift":
        steps += [4096, 20000]
    extremes = [-(1 << 15), (1 << 15) - 1, 0]
    stubs = []
    z = int(rng.integers(-4000, 4000))
    for layer in range(fmt.N_LAYER):
        if layer:
            radius += int(rng.choice(steps))
            if layer == 1:
                z += int(rng.integers(-12000, 12000))
            elif rng.random() < 0.6:
                z = int(rng.choice(extremes))
            else:
                z = int(rng.integers(-(1 << 15), 1 << 15))
        stubs.append(Stub(lane=2 * layer, phi=phi, r=min(radius, (1 << fmt.R_W) - 1), z=z, bend=0))
    return stubs


def case_kf_saturation(rng, tries=3000):
    """One event for each goal: the r-z x1 and x2 saturating high and low, and a
    chi-square gain shifted left by 8 or more. The fit must be sent as a track."""
    builder = Builder(sat_overrides())
    found = []
    for goal in SAT_GOALS:
        for _ in range(tries):
            stubs = sat_stubs(rng, goal)
            ev, tracks, _, _ = builder.trial([stubs])
            jobs = mtf_fit.event_jobs(builder.cfg, ev)
            sent = {track["fit_id"] for track in tracks}
            hits = [job for job in jobs
                    if job.fit_id in sent and goal in sat_goals(gain_terms(builder.cfg, job))]
            if hits:
                builder.keep()
                found.append(goal)
                break
            builder.drop()
        else:
            raise CaseError(f"no event reaches '{goal}' in {tries} tries")
    return builder.stim(), "events for " + ", ".join(found)


# FULL FIT LOAD AT THE SMALL SIZE
# Candidates (column, bin) that share a bin are two columns apart, so they
# are not neighbours. The shared layer's stubs reach both columns and the
# column between, and each of the other layer's stubs reaches one of the two
# candidate columns only, so the cell between them counts one layer. Values
# are the bends of the two shared stubs and of the two single stubs.
SMALL_GROUPS = {(0, 2): ([-1, 0], [-3, 2]), (1, 3): ([1], [-2, 3])}
SMALL_RUN = 120
SMALL_PHASES = 12
SMALL_PHASE_EVENTS = 8


def toy_stub(lane, phi, z, bend):
    """Stub beat of the toy detector's first module on the lane that holds phi and z."""
    for module in toysim.LANE_MODULES[lane]:
        phi_top = module.phi_ref + module.n_half * module.dphi / (1 << fmt.GEO_DPHI_FRAC)
        z_top = module.z_lo + module.n_segment * module.dz
        if module.phi_ref <= phi < phi_top and module.z_lo <= z < z_top:
            strip = round((phi - module.phi_ref) * (1 << fmt.GEO_DPHI_FRAC) / module.dphi)
            segment = round((z - module.z_lo - module.dz // 2) / module.dz)
            return fmt.pack_stub(module.entry, min(strip, module.n_half - 1),
                                 min(max(segment, 0), module.n_segment - 1), bend)
    raise CaseError(f"no module of lane {lane} holds phi {phi} and z {z}")


def small_group(rng, bin_index, lanes):
    """Two candidates in one Hough bin with two stubs on one layer and one stub each on the
    other layer, so each candidate has two seed pairs."""
    columns = list(SMALL_GROUPS)[int(rng.integers(len(SMALL_GROUPS)))]
    shared_bends, single_bends = SMALL_GROUPS[columns]
    shared = int(rng.integers(fmt.N_LAYER))
    z0 = rng.uniform(-100.0, 100.0)
    cot = rng.uniform(-0.5, 0.5)
    for layer in range(fmt.N_LAYER):
        line = z0 + toysim.LAYER_RADIUS[layer] * cot
        if layer == shared:
            bends = [int(rng.choice(shared_bends)) for _ in range(2)]
            spread = 30.0
        else:
            bends = single_bends
            spread = 10.0
        lane = fmt.layer_lane(layer, 0)
        for bend in bends:
            position = bin_index + 0.5 + rng.uniform(-0.2, 0.2) - fmt.N_BIN // 2
            z = line + rng.uniform(-spread, spread)
            lanes[lane].append(toy_stub(lane, round(position * (1 << fmt.PHI_BIN_SHIFT)),
                                        round(z / toysim.Z_LSB), bend))


def small_load_event(rng, cfg, tries=50):
    """Stubs per lane of an event of two groups three or more bins apart that gives
    2 fit jobs for each of the 4 candidates."""
    for _ in range(tries):
        first = int(rng.integers(0, fmt.N_BIN - 5))
        second = int(rng.integers(first + 3, fmt.N_BIN))
        lanes = [[] for _ in range(fmt.N_LANE)]
        small_group(rng, first, lanes)
        small_group(rng, second, lanes)
        for stubs in lanes:
            rng.shuffle(stubs)
        trial = stimfile.Stim(writes=[], events=[toy_event(0, lanes)])
        ev, _, fits, _ = model_events(trial, cfg)[0]
        if len(fits) == 2 * fmt.N_CAND and not ev.cand_ovf and not ev.list_full:
            return lanes
    raise CaseError(f"no event with {2 * fmt.N_CAND} fit jobs in {tries} tries")


def toy_event(slot, lanes, skew=0):
    event = stimfile.StimEvent(slot=slot)
    event_id = slot & fmt.mask(fmt.EVENT_ID_W)
    bunch_id = (37 * slot + 11) % 3564
    for lane, beats in enumerate(lanes):
        event.frames[lane] = stimfile.LaneFrame(
            lane, skew, stimfile.make_tokens(fmt.lane_frame(lane, event_id, bunch_id, beats)))
    return event


def case_small_fit_load(rng):
    """A run of full small events in consecutive slots, then groups of them sent 1 to 11
    cycles into their slots after 5 empty slots, as in fit_load_phases, so that the
    starts meet every phase of the small calendar."""
    require(fmt.SMALL, "small_fit_load needs MTF_SMALL=1")
    writes = toysim.config_writes()
    cfg = mtf_config.from_writes(writes)
    events = []
    for slot in range(SMALL_RUN):
        events.append(toy_event(slot, small_load_event(rng, cfg)))
    slot = SMALL_RUN
    for skew in range(1, SMALL_PHASES):
        slot += PHASE_GAP
        for _ in range(SMALL_PHASE_EVENTS):
            events.append(toy_event(slot, small_load_event(rng, cfg), skew))
            slot += 1
    stim = stimfile.Stim(writes=writes, events=events)
    jobs = fit_jobs(stim)
    require(jobs == [2 * fmt.N_CAND] * len(events),
            f"fit jobs per event in the whole stimulus {sorted(set(jobs))}")
    return stim, (f"{len(events)} events of {2 * fmt.N_CAND} fit jobs, {SMALL_RUN} in consecutive "
                  f"slots and groups of {SMALL_PHASE_EVENTS} at skews 1 to {SMALL_PHASES - 1}")


def fit_jobs(stim):
    """Fit jobs of every released event."""
    cfg = mtf_config.from_stim(stim)
    events, _ = mtf_front.run_front(cfg, stim)
    return [len(mtf_fit.event_jobs(cfg, ev)) for ev in events]


# VERTEX CASES
VTX_SHIFT_ADDR = mtf_config.SCALARS["vtx_bin_shift"][0]
VTX_MIN_SUM_ADDR = mtf_config.SCALARS["vtx_min_sum"][0]


def weight_writes(weights):
    return [(mtf_config.ADDR_VTX_WEIGHT + 4 * word,
             sum(weights[4 * word + byte] << 8 * byte for byte in range(4)))
            for word in range(mtf_config.VTX_WEIGHT_WORDS)]


def vertex_builder(extra=(), overrides=None):
    """Builder whose configuration adds the given writes before CTRL.EN is set."""
    builder = Builder(overrides)
    builder.base_writes = builder.base_writes[:-1] + list(extra) + builder.base_writes[-1:]
    builder.cfg = mtf_config.from_writes(builder.base_writes)
    return builder


def half_column_qpt(rng, index):
    """q/pT in the middle of weight index |QPT| >>> 10 = index, either sign."""
    qpt = (index + rng.uniform(0.3, 0.7)) * toysim.COL_WIDTH / 2
    return qpt if rng.random() < 0.5 else -qpt


def alone(builder, stubs):
    """Selected tracks of an event holding these stubs only."""
    _, tracks, _, _ = builder.trial([stubs])
    builder.drop()
    return tracks


def track_at(builder, rng, target, weight_index, phi0=None, cot=None, tries=40):
    """Stubs of a track whose fitted Z0 is exactly target, selected and not saturated."""
    muon = draw_track(rng)
    muon["qpt"] = half_column_qpt(rng, weight_index)
    if phi0 is not None:
        muon["phi0"] = phi0
    if cot is not None:
        muon["cot"] = cot
    muon["z0"] = target * toysim.Z_LSB
    for attempt in range(tries):
        stubs = track_stubs(**muon, parity=int(rng.integers(2)))
        tracks = alone(builder, stubs)
        if len(tracks) != 1 or tracks[0]["sat"]:
            muon = dict(draw_track(rng), qpt=muon["qpt"], z0=target * toysim.Z_LSB)
            continue
        miss = tracks[0]["z0"] - target
        if miss == 0:
            return stubs, tracks[0]
        # A step of one LSB can stall on the rounding, so the step is jittered
        muon["z0"] -= (miss + rng.uniform(-0.4, 0.4)) * toysim.Z_LSB
    raise CaseError(f"no selected track with Z0 exactly {target} in {tries} tries")


def vertex_result(builder, lists):
    """Selected tracks and the vertex of a trial event; the caller keeps or drops it."""
    _, tracks, _, _ = builder.trial(lists)
    return tracks, mtf_vertex.vertex(builder.cfg, tracks)


def centre(shift, z0):
    return ((z0 >> shift) << shift) + (1 << (shift - 1))


def spaced_phi0(rng, count):
    """phi0 values apart by several Hough bins, so the tracks take their own cells."""
    span = 1.6 * toysim.OWNED_HALF
    values = [-0.8 * toysim.OWNED_HALF + (index + rng.uniform(0.3, 0.7)) * span / count
              for index in range(count)]
    rng.shuffle(values)
    return values


def case_vtx_lone_bin(rng):
    """One track per event: at the first and last Z0 of a bin, and anywhere in range,
    with one empty event."""
    builder = vertex_builder()
    shift = builder.cfg.vtx_bin_shift
    targets = []
    for _ in range(3):
        bin_index = int(rng.integers(20, 108))
        low = (bin_index - 64) << shift
        targets += [low, low + (1 << shift) - 1, int(rng.integers(-3000, 3000))]
    for index, target in enumerate(targets):
        stubs, track = track_at(builder, rng, target, int(rng.integers(0, 32)))
        tracks, found = vertex_result(builder, [stubs])
        require(found["vtx_z0"] == centre(shift, target) and found["vtx_mask"] == 1,
                f"lone track at Z0 {target} gives vertex {found}")
        builder.keep()
        if index == 4:
            builder.event([])
    return builder.stim(), f"lone tracks at Z0 {targets} and one empty event"


def case_vtx_two_bins(rng):
    """Two tracks in adjacent bins: the heavier below, above, equal weights, and the pair
    at the far edges of the two bins."""
    builder = vertex_builder()
    shift = builder.cfg.vtx_bin_shift
    kinds = []
    for kind in ["lower", "upper", "equal", "far"] * 2:
        for _ in range(50):
            bin_index = int(rng.integers(20, 107))
            low = (bin_index - 64) << shift
            if kind == "far":
                z0s = [low, low + (2 << shift) - 1]
            else:
                z0s = [low + int(rng.integers(0, 1 << shift)),
                       low + (1 << shift) + int(rng.integers(0, 1 << shift))]
            heavy, light = sorted(rng.choice(19, 2, replace=False) + 1)
            indices = {"lower": (heavy, light), "upper": (light, heavy)}.get(kind, (heavy, heavy))
            phis = spaced_phi0(rng, 2)
            lists = [track_at(builder, rng, z0, int(weight), phi0)[0]
                     for z0, weight, phi0 in zip(z0s, indices, phis)]
            tracks, found = vertex_result(builder, lists)
            weights = {track["z0"] >> shift: builder.cfg.vtx_weight[mtf_vertex.weight_index(track["qpt"])]
                       for track in tracks}
            bins = sorted(weights)
            if len(tracks) != 2 or len(bins) != 2 or bins[1] != bins[0] + 1:
                builder.drop()
                continue
            below, above = weights[bins[0]], weights[bins[1]]
            wanted = bins[1] if above > below else bins[0]
            same = {"lower": below > above, "upper": above > below}.get(kind, below == above)
            if same and found["vtx_valid"] and found["vtx_z0"] >> shift == wanted:
                builder.keep()
                kinds.append(kind)
                break
            builder.drop()
        else:
            raise CaseError(f"no event of two adjacent bins of kind {kind}")
    return builder.stim(), "adjacent bins " + ", ".join(kinds)


def case_vtx_range_ends(rng, shift):
    """Lone tracks at the first and last Z0 of the bins and one LSB outside, alone and
    beside a track in the middle."""
    builder = vertex_builder([(VTX_SHIFT_ADDR, shift)])
    low = -64 << shift
    high = (64 << shift) - 1
    placed = []
    for _ in range(2):
        for target, inside in ((low, True), (high, True), (low - 1, False), (high + 1, False)):
            stubs, _ = track_at(builder, rng, target, int(rng.integers(0, 32)), cot=0.0)
            lists = [stubs]
            _, found = vertex_result(builder, lists)
            require(bool(found["vtx_valid"]) == inside, f"track at Z0 {target}: {found}")
            if inside:
                require(found["vtx_z0"] == centre(shift, target), f"track at Z0 {target}: {found}")
            builder.keep()
            if not inside:
                middle, _ = track_at(builder, rng, int(rng.integers(-200, 200)), 31)
                _, found = vertex_result(builder, [stubs, middle])
                require(found["vtx_valid"] and found["vtx_sum"] == builder.cfg.vtx_weight[31],
                        f"track outside beside one in the middle: {found}")
                builder.keep()
            placed.append(target)
    return builder.stim(), f"shift {shift}, tracks at Z0 {placed}"


def case_vtx_equal_windows(rng):
    """Two clusters of equal weight three or more bins apart, in both sent orders."""
    builder = vertex_builder()
    shift = builder.cfg.vtx_bin_shift
    made = 0
    for size in (1, 1, 2, 2, 1, 2):
        for _ in range(50):
            first = int(rng.integers(10, 60))
            second = first + int(rng.integers(3, 60))
            weight = int(rng.integers(1, 20))
            phis = spaced_phi0(rng, 2 * size)
            lists = []
            for cluster, bin_index in enumerate((first, second)):
                for member in range(size):
                    z0 = ((bin_index - 64) << shift) + int(rng.integers(0, 1 << shift))
                    lists.append(track_at(builder, rng, z0, weight, phis[cluster * size + member])[0])
            tracks, found = vertex_result(builder, lists)
            bins = mtf_vertex.histogram(builder.cfg, tracks)
            sums = mtf_vertex.window_sums(bins)
            if (len(tracks) == 2 * size and bins[first] == bins[second] == max(bins)
                    and sums[first] == sums[second] == max(sums)
                    and found["vtx_z0"] == centre(shift, (first - 64) << shift)):
                builder.keep()
                made += 1
                break
            builder.drop()
        else:
            raise CaseError(f"no event with two equal clusters of {size}")
    return builder.stim(), f"{made} events with two equal windows"


def case_vtx_sat(rng):
    """A track whose fitted Z0 saturates at +8191 or -8192 and lands in bin 127 or 0 at
    VTX_BIN_SHIFT 7 with a large weight, beside a selected track of smaller weight."""
    limit = (1 << (fmt.TRK_Z0_W - 1)) - 1
    builder = vertex_builder([(VTX_SHIFT_ADDR, 7)],
                             {mtf_config.SCALARS["z0_win"][0]: 0xFFFF})
    for index in range(8):
        side = 1 if index % 2 else -1
        for _ in range(200):
            far = {"qpt": half_column_qpt(rng, int(rng.integers(0, 3))),
                   "phi0": rng.uniform(0.1, 0.45) * toysim.OWNED_HALF * side,
                   "cot": -side * rng.uniform(0.5, 1.0), "z0": side * rng.uniform(530.0, 600.0)}
            good = {"qpt": half_column_qpt(rng, int(rng.integers(8, 31))),
                    "phi0": -rng.uniform(0.3, 0.8) * toysim.OWNED_HALF * side,
                    "cot": rng.uniform(-0.15, 0.15), "z0": rng.uniform(-200.0, 200.0)}
            lists = [track_stubs(**far), track_stubs(**good, parity=1)]
            tracks, found = vertex_result(builder, lists)
            sat = [track for track in tracks if track["sat"] and abs(track["z0"]) >= limit]
            plain = [track for track in tracks if not track["sat"]]
            if len(tracks) != 2 or len(sat) != 1 or len(plain) != 1:
                builder.drop()
                continue
            weights = [builder.cfg.vtx_weight[mtf_vertex.weight_index(track["qpt"])]
                       for track in (sat[0], plain[0])]
            if (weights[0] > weights[1] and found["vtx_sum"] == weights[1]
                    and found["vtx_z0"] == centre(7, plain[0]["z0"])):
                builder.keep()
                break
            builder.drop()
        else:
            raise CaseError("no event with a saturated Z0 beside a good track")
    return builder.stim(), "a saturated Z0 of either sign beside a lighter good track"


def case_vtx_one_bin_24(rng):
    """24 selected tracks in one bin, with every weight 255 and VTX_MIN_SUM 6120, then
    23 of them and a track of weight 254, whose sum of 6119 is one short."""
    weights = [255] * fmt.VTX_N_WEIGHT
    weights[31] = 254
    builder = vertex_builder(weight_writes(weights) + [(VTX_MIN_SUM_ADDR, fmt.VTX_SUM_MAX)])
    shift = builder.cfg.vtx_bin_shift
    for short in (False, True, False):
        for _ in range(20):
            # A track is taken only if it adds one candidate and one selected track
            lists = []
            tracks = []
            n_cand = 0
            wanted = (fmt.N_TRACK - 1) if short else fmt.N_TRACK
            for muon in spread_tracks(rng, 80, qpt_range=(0.02, 0.3)):
                muon["z0"] = rng.uniform(0.8, 3.2)
                muon["cot"] = rng.uniform(-0.1, 0.1)
                if len(tracks) >= wanted:
                    muon["qpt"] = math.copysign(rng.uniform(0.9, 0.98), muon["qpt"]) * toysim.QPT_MAX
                trial = lists + [track_stubs(**muon, parity=int(rng.integers(2)))]
                ev, found_tracks, _, _ = builder.trial(trial)
                builder.drop()
                if (len(found_tracks) == len(tracks) + 1 and ev.n_cand == n_cand + 1
                        and not ev.cand_ovf and found_tracks[-1]["z0"] >> shift == 0):
                    lists, tracks, n_cand = trial, found_tracks, ev.n_cand
                if len(tracks) == fmt.N_TRACK:
                    break
            tracks, found = vertex_result(builder, lists)
            heavy = sum(mtf_vertex.weight_index(track["qpt"]) < 31 for track in tracks)
            in_bin = sum(track["z0"] >> shift == 0 for track in tracks)
            if len(tracks) == fmt.N_TRACK and in_bin == fmt.N_TRACK and heavy == wanted:
                require(found["vtx_sum"] == fmt.VTX_SUM_MAX - short
                        and found["vtx_valid"] == (not short), f"24 tracks in one bin: {found}")
                builder.keep()
                break
            builder.drop()
        else:
            raise CaseError("no event with 24 selected tracks in one bin")
    return builder.stim(), "24 tracks in one bin, sums 6120, 6119 and 6120"


# EXACT COUNTERS
def counts(stim_path):
    """Counter and STATUS values that the output headers cannot give, from the model.
    KF_SAT follows every started fit, selected or not."""
    stim = stimfile.read_stim(stim_path)
    cfg = mtf_config.from_stim(stim)
    events, _ = mtf_front.run_front(cfg, stim)
    starts = mtf_calendar.event_starts(cfg, events)
    kf_sat = any(mtf_fit.kf_fit(cfg, job)[0]["sat"] for started in starts for job in started.jobs)
    return {"LIST_FULL_CNT": sum(ev.list_full_count for ev in events),
            "FIT_DROP_CNT": sum(started.dropped for started in starts), "KF_SAT": int(kf_sat)}


CASES = {
    "qpt_tie": lambda rng: case_qpt_tie(rng),
    "readout_cap_at": lambda rng: case_readout_cap(rng, False),
    "readout_cap_over": lambda rng: case_readout_cap(rng, True),
    "list_cap_at": lambda rng: case_list_cap(rng, False),
    "list_cap_over": lambda rng: case_list_cap(rng, True),
    "track_cap_at": lambda rng: case_track_cap(rng, False),
    "track_cap_over": lambda rng: case_track_cap(rng, True),
    "fit_full_load": lambda rng: case_fit_full_load(rng, 1000),
    "kf_sat_unselected": case_kf_sat_unselected,
    "kf_saturation": case_kf_saturation,
    "fit_load_phases": case_fit_load_phases,
    "small_fit_load": case_small_fit_load,
    "vtx_lone_bin": case_vtx_lone_bin,
    "vtx_two_bins": case_vtx_two_bins,
    "vtx_range_ends_4": lambda rng: case_vtx_range_ends(rng, 4),
    "vtx_range_ends_6": lambda rng: case_vtx_range_ends(rng, 6),
    "vtx_equal_windows": case_vtx_equal_windows,
    "vtx_sat": case_vtx_sat,
    "vtx_one_bin_24": case_vtx_one_bin_24,
}


def main(argv=None):
    parser = argparse.ArgumentParser(description="Stimulus of the exact-stub top-level cases.")
    parser.add_argument("case", choices=sorted(CASES) + ["counts", "fits", "fill"],
                        help="a case, counts to print the exact counters of --stim, fits to "
                        "print the fit jobs of each of its events, or fill to print the worst "
                        "pending-fit FIFO fill for each calendar phase of S_F")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--events", type=int, help="events of fit_full_load")
    parser.add_argument("--out", help="stimulus file to write")
    parser.add_argument("--stim", help="stimulus file to read for counts, fits or fill")
    args = parser.parse_args(argv)
    if args.case == "counts":
        if not args.stim:
            parser.error("counts needs --stim")
        try:
            values = counts(args.stim)
        except mtf_calendar.PhaseError as problem:
            raise SystemExit(f"case_stim counts: {problem}, and the stimulus does not give the phase")
        for name, value in values.items():
            print(f"{name} {value}")
        return
    if args.case == "fill":
        if not args.stim:
            parser.error("fill needs --stim")
        stim = stimfile.read_stim(args.stim)
        cfg = mtf_config.from_stim(stim)
        events, _ = mtf_front.run_front(cfg, stim)
        for phase, fill in sorted(mtf_calendar.phase_fill(cfg, events).items()):
            print(f"{phase} {fill}")
        return
    if args.case == "fits":
        if not args.stim:
            parser.error("fits needs --stim")
        for jobs in fit_jobs(stimfile.read_stim(args.stim)):
            print(jobs)
        return
    if not args.out:
        parser.error(f"{args.case} needs --out")
    import numpy as np
    rng = np.random.default_rng(args.seed)
    try:
        if args.case == "fit_full_load" and args.events:
            stim, summary = case_fit_full_load(rng, args.events)
        else:
            stim, summary = CASES[args.case](rng)
    except CaseError as problem:
        raise SystemExit(f"case_stim {args.case}: {problem}")
    stimfile.write_stim(args.out, stim)
    print(f"case_stim {args.case}: {len(stim.events)} events, {summary}", file=sys.stderr)


if __name__ == "__main__":
    main()
