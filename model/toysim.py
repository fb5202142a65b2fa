#!/usr/bin/env python3
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mtf_config as regs  # noqa: E402
import mtf_formats as fmt  # noqa: E402
import stim as stimfile  # noqa: E402

try:
    import kf_tables  # noqa: E402
except ImportError:
    kf_tables = None

# SECTOR AND FIELD
N_SECTORS = 9
SECTOR_WIDTH = 2 * math.pi / N_SECTORS
B_TESLA = 2.0
K_CURV = 0.3 * B_TESLA / 2 / 1000.0        # phi bend per mm of radius per c/GeV
QPT_RANGE = 1.0 / 3.0                      # c/GeV, edge of the full-size Hough array
MUON_MASS = 0.10566                        # GeV

# CHIP UNITS
BIN_WIDTH = SECTOR_WIDTH / fmt.SECTOR_BINS
PHI_LSB = BIN_WIDTH / (1 << fmt.PHI_BIN_SHIFT)
R_LSB = 1.0 / 32
Z_LSB = 1.0 / 16
OWNED_HALF = fmt.SECTOR_BINS / 2 * BIN_WIDTH
HOUGH_HALF = fmt.N_BIN / 2 * BIN_WIDTH

# The small array keeps the full-size cell, so it covers the centre of the
# full-size Hough range and its muons are drawn inside it.
# The wide array keeps the column width and doubles the range.
if fmt.SMALL:
    COL_WIDTH = 2 * QPT_RANGE / 32
    QPT_MAX = COL_WIDTH * fmt.N_COL / 2
    DRAW_HALF = HOUGH_HALF - BIN_WIDTH
elif fmt.WIDE:
    QPT_MAX = 2 * QPT_RANGE
    COL_WIDTH = 2 * QPT_MAX / fmt.N_COL
    DRAW_HALF = OWNED_HALF
else:
    QPT_MAX = QPT_RANGE
    COL_WIDTH = 2 * QPT_MAX / fmt.N_COL
    DRAW_HALF = OWNED_HALF

# LAYERS
LAYER_RADIUS = [230.0, 350.0, 500.0, 680.0, 880.0, 1080.0]
N_SEGMENT = [32, 32, 32, 2, 2, 2]
N_PHI = [8, 8, 8, 16, 16, 20]              # modules around the sector, even
N_ZROW = [16, 16, 16, 8, 12, 12]           # modules along z
HALF_STRIP_MM = [0.05, 0.05, 0.05, 0.045, 0.045, 0.045]
MODULE_OFFSET = 2.0                        # even modules at R - 2 mm, odd at R + 2 mm
OVERLAP_HALF_STRIPS = 12                   # overlap of phi neighbours
PHI_MARGIN = math.radians(0.5)
Z_MARGIN = 10.0
if fmt.SMALL:
    LANE_BASE = [128 * lane for lane in range(fmt.N_LANE)]
    LANE_BANKS = [[2 * lane, 2 * lane + 1] for lane in range(fmt.N_LANE)]
else:
    LANE_BASE = [64 * lane for lane in range(8)] + [512 + 128 * (lane - 8) for lane in range(8, 12)]
    LANE_BANKS = [[lane] for lane in range(8)] + [[8 + 2 * (lane - 8), 9 + 2 * (lane - 8)]
                                                   for lane in range(8, 12)]

# RESOLUTION AND MATERIAL
RES_STRIP = 0.2                            # Gaussian smearing, strips
RES_SEGMENT = 0.1                          # Gaussian smearing, segments
BEND_SIGMA = 0.4                           # half-strips
BEND_MAX = (1 << (fmt.BEND_W - 1)) - 1
# Noise bends reach a quarter past the bend of an edge-column track, 12 and
# 24 half-strips, as the 5-bit field does in the default build. The wide
# field's full range would put most noise outside the array.
NOISE_BEND_MAX = 30 if fmt.WIDE else BEND_MAX
BSCALE = 85                                # 1/64 column per half-strip of bend
X_X0 = 0.015                               # per layer
SCATTER_OFFSET = 3.0                       # scatterer just outside both module radii

# MUONS
PT_MIN = 30.0 if fmt.SMALL else 1.5 if fmt.WIDE else 3.0
PT_MAX = 100.0
Z0_SIGMA = 50.0
Z0_MAX = 200.0                             # z0 is cut at 4 sigma
ETA_MAX = 1.0
CAP_MUONS = 40
PAIR_MIN_PHI0 = 4 * BIN_WIDTH

# VERTEX MODE
# Hard-scatter and pileup pT follow dN/dpT ~ pT^-n above --pt-min, pileup
# falling faster.
VERTEX_TRACKS = 6
PILEUP_TRACKS = 4
HARD_PT_INDEX = 3.0
PILEUP_PT_INDEX = 4.0

# CONFIGURATION
HT_THRESH = min(5, fmt.N_LAYER)
MIN_LAYERS = min(4, fmt.N_LAYER)
CHI2_CUT = 320
Z0_WIN = int(300 / Z_LSB)
COT_WIN = 2 << 12
COLLECT_MARGIN = 8192                      # 1/8 bin
BEND_WIN = 128                             # two columns
Z_WIN_MM = [10.0, 10.0, 12.0, 75.0, 65.0, 75.0]

ERROR_KINDS = ["crc", "eventid", "bunchid", "missing", "late", "trailer", "overlong", "tlast",
               "count", "laneid"]


# GEOMETRY
class Module:
    __slots__ = ("entry", "lane", "layer", "radius", "phi_ref", "dphi", "n_half", "z_lo", "dz",
                 "n_segment", "overlap", "iphi", "izrow")


def layer_half_width(layer):
    return HOUGH_HALF + math.asin(K_CURV * LAYER_RADIUS[layer] * QPT_MAX) + PHI_MARGIN


def layer_dphi(layer):
    """DPHI in 2^-11 phi LSB, chosen first; the strip pitch follows from it."""
    return round(HALF_STRIP_MM[layer] / LAYER_RADIUS[layer] / PHI_LSB * (1 << fmt.GEO_DPHI_FRAC))


def bend_gain(layer):
    """Half-strips of bend per unit tan of the crossing angle, chosen so that BSCALE is exact."""
    return 64 / (COL_WIDTH * BSCALE * K_CURV * LAYER_RADIUS[layer])


def build_geometry():
    modules = []
    for layer in range(fmt.N_LAYER):
        half = layer_half_width(layer)
        pitch = 2 * half / N_PHI[layer]
        dphi = layer_dphi(layer)
        dphi_lsb = dphi / (1 << fmt.GEO_DPHI_FRAC)
        width = pitch + OVERLAP_HALF_STRIPS * dphi_lsb * PHI_LSB
        n_half = math.ceil(width / (dphi_lsb * PHI_LSB))
        z_half = Z0_MAX + LAYER_RADIUS[layer] * math.sinh(ETA_MAX) + Z_MARGIN
        dz = math.ceil(2 * z_half / N_ZROW[layer] / N_SEGMENT[layer] / Z_LSB)
        dz += dz % 2
        row = N_SEGMENT[layer] * dz
        neighbour = SECTOR_WIDTH - half
        for izrow in range(N_ZROW[layer]):
            for iphi in range(N_PHI[layer]):
                module = Module()
                module.layer = layer
                module.lane = fmt.layer_lane(layer, iphi % fmt.LANES_PER_LAYER)
                index = izrow * (N_PHI[layer] // fmt.LANES_PER_LAYER) + iphi // fmt.LANES_PER_LAYER
                module.entry = LANE_BASE[module.lane] + index
                module.radius = LAYER_RADIUS[layer] + (MODULE_OFFSET if iphi % 2 else -MODULE_OFFSET)
                centre = -half + (iphi + 0.5) * pitch
                module.phi_ref = round((centre - width / 2) / PHI_LSB)
                module.dphi = dphi
                module.n_half = n_half
                module.z_lo = -N_ZROW[layer] * row // 2 + izrow * row
                module.dz = dz
                module.n_segment = N_SEGMENT[layer]
                phi_min = module.phi_ref * PHI_LSB
                phi_max = phi_min + n_half * dphi_lsb * PHI_LSB
                module.overlap = int(phi_min < -neighbour) | int(phi_max > neighbour) << 1
                module.iphi = iphi
                module.izrow = izrow
                modules.append(module)
    return modules


GEOMETRY = build_geometry()
BY_ENTRY = {module.entry: module for module in GEOMETRY}
LANE_MODULES = [[module for module in GEOMETRY if module.lane == lane] for lane in range(fmt.N_LANE)]
LAYER_GRID = [{(module.iphi, module.izrow): module for module in GEOMETRY if module.layer == layer}
              for layer in range(fmt.N_LAYER)]


def bank_rule_entries():
    """Geometry entries that the sector map needs under the bank rule."""
    depth = fmt.GEO_BANK_DEPTH
    return sum(-(-len(modules) // depth) * depth for modules in LANE_MODULES)


def check_geometry():
    for lane, modules in enumerate(LANE_MODULES):
        limit = fmt.GEO_BANK_DEPTH * len(LANE_BANKS[lane])
        if len(modules) > limit:
            raise SystemExit(f"toysim: lane {lane} has {len(modules)} modules, banks hold {limit}")
    if bank_rule_entries() > fmt.N_GEO:
        raise SystemExit(f"toysim: the sector map needs {bank_rule_entries()} geometry entries")
    for module in GEOMETRY:
        if module.n_half > 1 << fmt.STRIP_W or module.dz >= 1 << fmt.GEO_DZ_W:
            raise SystemExit("toysim: module does not fit the stub or entry format")
        fmt.pack_geo(geo_entry(module))


def geo_entry(module):
    return fmt.GeoEntry(
        phi_ref=module.phi_ref, dz=module.dz, dphi=module.dphi, bscale=BSCALE,
        overlap=module.overlap, valid=1, r=round(module.radius / R_LSB),
        z_ref=module.z_lo + module.dz // 2)


def ht_kr():
    return round((1 << 16) * 16 * K_CURV * R_LSB * COL_WIDTH / PHI_LSB)


def r_nom(layer):
    return round(LAYER_RADIUS[layer] / R_LSB)


def detector_constants():
    """Physical constants handed to kf_tables.kf_registers.

    Lengths are in mm and angles in rad. Per-layer lists run over layers 0
    to 5. sigma_phi is the r-phi resolution of one stub divided by the
    nominal radius, and sigma_z the z resolution of one stub.
    """
    sigma_half = math.sqrt((2 * RES_STRIP) ** 2 + 1 / 12)
    sigma_rphi = [sigma_half * HALF_STRIP_MM[layer] for layer in range(fmt.N_LAYER)]
    sigma_z = []
    for layer in range(fmt.N_LAYER):
        dz_mm = LAYER_GRID[layer][(0, 0)].dz * Z_LSB
        sigma_z.append(dz_mm * math.sqrt(1 / 12 + RES_SEGMENT ** 2))
    return {
        "b_tesla": B_TESLA,
        "k_curv_per_mm": K_CURV,
        "radii_mm": LAYER_RADIUS[:fmt.N_LAYER],
        "module_offset_mm": MODULE_OFFSET,
        "scatter_offset_mm": SCATTER_OFFSET,
        "x_x0": [X_X0] * fmt.N_LAYER,
        "sigma_rphi_mm": sigma_rphi,
        "sigma_phi_rad": [sigma_rphi[layer] / LAYER_RADIUS[layer] for layer in range(fmt.N_LAYER)],
        "sigma_z_mm": sigma_z,
        "phi_lsb_rad": PHI_LSB,
        "r_lsb_mm": R_LSB,
        "z_lsb_mm": Z_LSB,
        "bin_width_rad": BIN_WIDTH,
        "col_width_qpt": COL_WIDTH,
        "qpt_max": QPT_MAX,
        "n_col": fmt.N_COL,
        "n_bin": fmt.N_BIN,
        "ht_kr": ht_kr(),
        "r_nom": [r_nom(layer) for layer in range(fmt.N_LAYER)],
        "muon_mass_gev": MUON_MASS,
        "ms_entry_w": regs.MS_ENTRY_W,
        "kf_kr_max": regs.KF_KR_MAX,
        "pt_min_gev": PT_MIN,
        "pt_max_gev": PT_MAX,
        "z0_sigma_mm": Z0_SIGMA,
        "eta_max": ETA_MAX,
    }


# CONFIGURATION WRITES
def config_writes():
    writes = [(regs.ADDR_CTRL, 0)]
    scalars = {
        "ht_thresh": HT_THRESH, "min_layers": MIN_LAYERS, "chi2_cut": CHI2_CUT, "z0_win": Z0_WIN,
        "cot_win": COT_WIN, "collect_margin": COLLECT_MARGIN, "ht_kr": ht_kr(),
    }
    kalman = kalman_registers()
    scalars["kf_kr"] = kalman["kf_kr"]
    for name, value in scalars.items():
        writes.append((regs.SCALARS[name][0], value))
    owner = [15] * fmt.N_GEO_BANK
    for lane, banks in enumerate(LANE_BANKS):
        for bank in banks:
            owner[bank] = lane
    owner += [15] * (16 - fmt.N_GEO_BANK)
    writes.append((regs.ADDR_BANK_OWNER, sum(owner[bank] << 4 * bank for bank in range(8))))
    writes.append((regs.ADDR_BANK_OWNER + 4, sum(owner[8 + bank] << 4 * bank for bank in range(8))))
    for layer in range(fmt.N_LAYER):
        writes.append((regs.layer_addr(layer, "r_nom"), r_nom(layer)))
        writes.append((regs.layer_addr(layer, "bend_win"), BEND_WIN))
        writes.append((regs.layer_addr(layer, "z_win"), round(Z_WIN_MM[layer] / Z_LSB)))
        writes.append((regs.layer_addr(layer, "var_phi"), kalman["var_phi"][layer]))
        writes.append((regs.layer_addr(layer, "var_z"), kalman["var_z"][layer]))
    for pair, (inner, outer) in enumerate(fmt.LAYER_PAIRS):
        writes.append((regs.ADDR_INV_DR + 4 * pair, round((1 << 29) / (r_nom(outer) - r_nom(inner)))))
    for layer in range(fmt.N_LAYER):
        for column in range(fmt.N_COL):
            for view in range(2):
                writes.append((regs.ms_addr(layer, column, view), kalman["ms"][layer][column][view]))
    for entry in range(fmt.N_GEO):
        module = BY_ENTRY.get(entry)
        words = fmt.pack_geo(geo_entry(module)) if module else [0, 0, 0]
        for word in range(3):
            writes.append((regs.geo_addr(entry, word), words[word]))
    writes.append((regs.ADDR_CTRL, 1))
    return writes


def kalman_registers():
    zeros = {"kf_kr": 0, "var_phi": [0] * fmt.N_LAYER, "var_z": [0] * fmt.N_LAYER,
             "ms": [[[0, 0] for _ in range(fmt.N_COL)] for _ in range(fmt.N_LAYER)]}
    if kf_tables is None:
        print("toysim: model/kf_tables.py not found, Kalman registers written as 0",
              file=sys.stderr)
        return zeros
    values = {key.lower(): value for key, value in kf_tables.kf_registers(detector_constants()).items()}
    if any(values.get("ms_clipped", [0, 0])):
        print(f"toysim: MS entries clipped to their format, r-phi and r-z {values['ms_clipped']}",
              file=sys.stderr)
    return {key: values[key] for key in zeros}


# PARTICLE TRANSPORT
class Track:
    """Helix state in the transverse plane with z, cut into straight steps at the scatterers."""

    def __init__(self, qpt, phi0, cot, z0):
        self.x = 0.0
        self.y = 0.0
        self.psi = phi0
        self.z = z0
        self.cot = cot
        self.charge = 1 if qpt >= 0 else -1
        self.pt = math.inf if qpt == 0 else abs(1 / qpt)
        self.omega = -2 * K_CURV * qpt          # signed curvature, 1/mm

    def crossing(self, radius):
        """(x, y, psi, z) where the track next reaches radius, or None."""
        x, y, psi, omega = self.x, self.y, self.psi, self.omega
        if abs(omega) < 1e-12:
            ux, uy = math.cos(psi), math.sin(psi)
            along = x * ux + y * uy
            disc = along * along - (x * x + y * y - radius * radius)
            if disc < 0:
                return None
            step = -along + math.sqrt(disc)
            if step <= 0:
                return None
            return x + step * ux, y + step * uy, psi, self.z + step * self.cot
        cx, cy = x - math.sin(psi) / omega, y + math.cos(psi) / omega
        rho = 1 / abs(omega)
        d = math.hypot(cx, cy)
        a = (radius * radius - rho * rho + d * d) / (2 * d)
        h2 = radius * radius - a * a
        if h2 < 0:
            return None
        h = math.sqrt(h2)
        best = None
        start = math.atan2(y - cy, x - cx)
        for sign in (1, -1):
            qx = (a * cx - sign * h * cy) / d
            qy = (a * cy + sign * h * cx) / d
            turn = math.atan2(qy - cy, qx - cx) - start
            turn = turn % (2 * math.pi) if omega > 0 else (-turn) % (2 * math.pi)
            step = turn * rho
            if step > 1e-9 and (best is None or step < best[0]):
                best = (step, qx, qy)
        if best is None:
            return None
        step, qx, qy = best
        return qx, qy, psi + omega * step, self.z + step * self.cot

    def move(self, radius):
        point = self.crossing(radius)
        if point is None:
            return False
        self.x, self.y, self.psi, self.z = point
        return True

    def scatter(self, rng):
        if math.isinf(self.pt):
            return
        sin_theta = 1 / math.sqrt(1 + self.cot ** 2)
        momentum = self.pt / sin_theta
        beta = momentum / math.hypot(momentum, MUON_MASS)
        thickness = X_X0 / sin_theta
        theta0 = 0.0136 / (beta * momentum) * math.sqrt(thickness) * (1 + 0.038 * math.log(thickness))
        theta = math.atan2(sin_theta, self.cot * sin_theta) + rng.normal(0, theta0)
        self.psi += rng.normal(0, theta0) / sin_theta
        self.cot = math.cos(theta) / math.sin(theta)
        self.pt = momentum * abs(math.sin(theta))
        self.omega = -2 * K_CURV * self.charge / self.pt


def module_hits(layer, parity, point, rng):
    """Stub of the module of one parity that the crossing point lies on, or None."""
    x, y, psi, z = point
    phi = math.atan2(y, x)
    half = layer_half_width(layer)
    pitch = 2 * half / N_PHI[layer]
    guess = math.floor((phi + half) / pitch)
    for iphi in (guess - 1, guess, guess + 1):
        if iphi % 2 != parity:
            continue
        for module in _row_modules(layer, iphi, z):
            half_strip = (phi / PHI_LSB - module.phi_ref) * (1 << fmt.GEO_DPHI_FRAC) / module.dphi
            segment = (z / Z_LSB - module.z_lo) / module.dz
            if not (-0.5 <= half_strip < module.n_half - 0.5 and 0 <= segment < module.n_segment):
                continue
            strip = round(half_strip + rng.normal(0, 2 * RES_STRIP))
            strip = min(max(strip, 0), module.n_half - 1)
            seg = math.floor(segment + rng.normal(0, RES_SEGMENT))
            seg = min(max(seg, 0), module.n_segment - 1)
            crossing = math.remainder(psi - phi, 2 * math.pi)
            bend = round(-bend_gain(layer) * math.tan(crossing) + rng.normal(0, BEND_SIGMA))
            bend = min(max(bend, -BEND_MAX), BEND_MAX)
            return module, fmt.pack_stub(module.entry, strip, seg, bend)
    return None


def _row_modules(layer, iphi, z):
    grid = LAYER_GRID[layer]
    sample = grid.get((iphi, 0))
    if sample is None:
        return []
    row = math.floor((z / Z_LSB - sample.z_lo) / (sample.n_segment * sample.dz))
    module = grid.get((iphi, row))
    return [module] if module else []


def simulate_muon(qpt, phi0, cot, z0, rng):
    """Stubs of one muon as (lane, beat, layer)."""
    track = Track(qpt, phi0, cot, z0)
    stubs = []
    for layer in range(fmt.N_LAYER):
        for parity in (0, 1):
            offset = MODULE_OFFSET if parity else -MODULE_OFFSET
            point = track.crossing(LAYER_RADIUS[layer] + offset)
            if point is None:
                continue
            hit = module_hits(layer, parity, point, rng)
            if hit:
                module, beat = hit
                stubs.append((module.lane, beat, layer))
        if not track.move(LAYER_RADIUS[layer] + SCATTER_OFFSET):
            break
        track.scatter(rng)
    return stubs


# MUON GENERATION
def draw_qpt(args, rng):
    if args.qpt is not None:
        return args.qpt
    if args.pt_dist == "log":
        pt = math.exp(rng.uniform(math.log(args.pt_min), math.log(args.pt_max)))
    else:
        pt = 1 / rng.uniform(1 / args.pt_max, 1 / args.pt_min)
    return (1 if rng.random() < 0.5 else -1) / pt


def draw_phi0(args, rng):
    if args.phi0 is not None:
        return args.phi0
    if args.phi_edge:
        return (1 if rng.random() < 0.5 else -1) * (OWNED_HALF + rng.uniform(-BIN_WIDTH, BIN_WIDTH))
    return rng.uniform(-DRAW_HALF, DRAW_HALF)


def draw_muon(args, rng):
    eta = rng.uniform(-args.eta_max, args.eta_max)
    z0 = rng.normal(0, Z0_SIGMA)
    while abs(z0) > Z0_MAX:
        z0 = rng.normal(0, Z0_SIGMA)
    return {"qpt": draw_qpt(args, rng), "phi0": draw_phi0(args, rng), "cot": math.sinh(eta),
            "z0": z0}


def overlap_muon(args, rng, stats):
    """A muon steered through the overlap of two phi neighbours on one layer."""
    muon = draw_muon(args, rng)
    stubs = simulate_muon(muon["qpt"], muon["phi0"], muon["cot"], muon["z0"], rng)
    for _ in range(50):
        muon = draw_muon(args, rng)
        layer = int(rng.integers(fmt.N_LAYER))
        iphi = int(rng.integers(N_PHI[layer] - 1))
        lower = LAYER_GRID[layer][(iphi, 0)]
        upper = LAYER_GRID[layer][(iphi + 1, 0)]
        low = upper.phi_ref * PHI_LSB
        high = (lower.phi_ref + lower.n_half * lower.dphi / (1 << fmt.GEO_DPHI_FRAC)) * PHI_LSB
        target = 0.5 * (low + high)
        muon["phi0"] = target + math.asin(K_CURV * LAYER_RADIUS[layer] * muon["qpt"])
        if abs(muon["phi0"]) >= OWNED_HALF:
            continue
        stubs = simulate_muon(muon["qpt"], muon["phi0"], muon["cot"], muon["z0"], rng)
        if sum(1 for stub in stubs if stub[2] == layer) >= 2:
            stats["overlap_hit"] += 1
            return muon, stubs
    stats["overlap_missed"] += 1
    return muon, stubs


def falling_pt(args, rng, index):
    """pT from dN/dpT ~ pT^-index between --pt-min and --pt-max."""
    power = 1 - index
    low, high = args.pt_min ** power, args.pt_max ** power
    return (low + rng.random() * (high - low)) ** (1 / power)


def vertex_z0(rng):
    z0 = rng.normal(0, Z0_SIGMA)
    while abs(z0) > Z0_MAX:
        z0 = rng.normal(0, Z0_SIGMA)
    return z0


def vertex_muons(args, rng, stats):
    """Tracks of one hard-scatter vertex, then pileup tracks each from its own z0."""
    z0 = vertex_z0(rng)
    stats["vertex_z0"].append(z0)
    muons = []
    for count, index, hard in ((args.vertex_tracks, HARD_PT_INDEX, 1),
                               (args.pileup, PILEUP_PT_INDEX, 0)):
        for _ in range(count):
            charge = 1 if rng.random() < 0.5 else -1
            muon = {"qpt": charge / falling_pt(args, rng, index), "phi0": draw_phi0(args, rng),
                    "cot": math.sinh(rng.uniform(-args.eta_max, args.eta_max)),
                    "z0": z0 if hard else vertex_z0(rng), "vertex": hard}
            muons.append(muon)
    return muons


def event_muons(args, rng, stats):
    """Truth and stubs of the muons of one event."""
    if args.pair:
        muon = draw_muon(args, rng)
        phi0 = abs(muon["phi0"])
        if phi0 < PAIR_MIN_PHI0:
            phi0 = rng.uniform(PAIR_MIN_PHI0, OWNED_HALF)
        muons = [dict(muon, qpt=abs(muon["qpt"]), phi0=phi0),
                 dict(muon, qpt=-abs(muon["qpt"]), phi0=-phi0)]
    elif args.cap:
        count = max(args.muons, CAP_MUONS)
        spacing = 2 * OWNED_HALF / count
        muons = []
        for index in range(count):
            muon = draw_muon(args, rng)
            muon["phi0"] = -OWNED_HALF + (index + 0.5 + rng.uniform(-0.25, 0.25)) * spacing
            muons.append(muon)
    elif args.vertex:
        muons = vertex_muons(args, rng, stats)
    else:
        muons = [draw_muon(args, rng) for _ in range(args.muons)]
    result = []
    for muon in muons:
        if args.overlap:
            muon, stubs = overlap_muon(args, rng, stats)
        else:
            stubs = simulate_muon(muon["qpt"], muon["phi0"], muon["cot"], muon["z0"], rng)
        result.append((muon, stubs))
    return result


# NOISE
LANE_N_HALF = [np.array([module.n_half for module in modules]) for modules in LANE_MODULES]
LANE_N_SEGMENT = [np.array([module.n_segment for module in modules]) for modules in LANE_MODULES]
LANE_ENTRY = [np.array([module.entry for module in modules]) for modules in LANE_MODULES]


def noise_stubs(lane, count, rng):
    if count <= 0:
        return []
    pick = rng.integers(len(LANE_MODULES[lane]), size=count)
    strips = (rng.random(count) * LANE_N_HALF[lane][pick]).astype(int)
    segments = (rng.random(count) * LANE_N_SEGMENT[lane][pick]).astype(int)
    bends = rng.integers(-NOISE_BEND_MAX, NOISE_BEND_MAX + 1, size=count)
    return [fmt.pack_stub(int(entry), int(strip), int(seg), int(bend))
            for entry, strip, seg, bend in zip(LANE_ENTRY[lane][pick], strips, segments, bends)]


def foreign_stub(lane, rng):
    other = int(rng.choice([candidate for candidate in range(fmt.N_LANE) if candidate != lane]))
    return noise_stubs(other, 1, rng)[0]


# EVENTS
def parse_skews(items):
    skews = [0] * fmt.N_LANE
    for item in items:
        lane, cycles = (int(part) for part in item.split(":"))
        if not 0 <= lane < fmt.N_LANE or cycles < 0:
            raise SystemExit(f"toysim: bad --skew {item}")
        skews[lane] = cycles
    return skews


def parse_errors(items):
    errors = {}
    for item in items:
        kind, lane, event = item.split(":")
        lane, event = int(lane), int(event)
        if kind not in ERROR_KINDS or not 0 <= lane < fmt.N_LANE:
            raise SystemExit(f"toysim: bad --lane-error {item}")
        errors.setdefault((event, lane), []).append(kind)
    return errors


def build_event(index, args, rng, skews, errors, stats):
    slot = index * (args.gap_slots + 1)
    event = stimfile.StimEvent(slot)
    event_id = index & fmt.mask(fmt.EVENT_ID_W)
    bunch_id = (37 * index + 11) % 3564
    lane_stubs = [[] for _ in range(fmt.N_LANE)]     # (beat, particle id or -1)
    for particle, (muon, stubs) in enumerate(event_muons(args, rng, stats)):
        event.truths.append({
            "id": particle, "q": 1 if muon["qpt"] >= 0 else -1,
            "pt": math.inf if muon["qpt"] == 0 else abs(1 / muon["qpt"]),
            "qpt": muon["qpt"], "phi0": muon["phi0"], "cot": muon["cot"], "z0": muon["z0"],
            "eta": math.asinh(muon["cot"]),
        })
        if "vertex" in muon:
            event.truths[-1]["vertex"] = muon["vertex"]
        for lane, beat, _ in stubs:
            lane_stubs[lane].append((beat, particle))
    if args.noise:
        lanes = rng.integers(fmt.N_LANE, size=args.noise)
        for lane in range(fmt.N_LANE):
            room = fmt.N_STUB - len(lane_stubs[lane])
            wanted = int(np.count_nonzero(lanes == lane))
            lane_stubs[lane] += [(beat, -1) for beat in noise_stubs(lane, min(wanted, room), rng)]
    if args.full:
        for lane in range(fmt.N_LANE):
            room = fmt.N_STUB - len(lane_stubs[lane])
            lane_stubs[lane] += [(beat, -1) for beat in noise_stubs(lane, room, rng)]
    for lane in range(fmt.N_LANE):
        stats["muon_stubs_cut"] += max(0, len(lane_stubs[lane]) - fmt.N_STUB)
        lane_stubs[lane] = lane_stubs[lane][:fmt.N_STUB]
    if args.foreign:
        lane = int(rng.integers(fmt.N_LANE))
        if len(lane_stubs[lane]) == fmt.N_STUB:
            noise = [position for position, (_, owner) in enumerate(lane_stubs[lane]) if owner < 0]
            del lane_stubs[lane][noise[-1] if noise else -1]
        lane_stubs[lane].append((foreign_stub(lane, rng), -1))
    for lane in range(fmt.N_LANE):
        kinds = errors.get((index, lane), [])
        if "overlong" in kinds:
            extra = fmt.N_STUB + 1 - len(lane_stubs[lane])
            lane_stubs[lane] += [(beat, -1) for beat in noise_stubs(lane, extra, rng)]
        order = rng.permutation(len(lane_stubs[lane]))
        lane_stubs[lane] = [lane_stubs[lane][position] for position in order]
    for lane in range(fmt.N_LANE):
        kinds = errors.get((index, lane), [])
        if "missing" in kinds:
            continue
        beats = [beat for beat, _ in lane_stubs[lane]]
        header = fmt.pack_lane_header(lane ^ ("laneid" in kinds), event_id ^ ("eventid" in kinds),
                                      bunch_id ^ ("bunchid" in kinds))
        crc = fmt.crc16_beats_fast([header] + beats) ^ ("crc" in kinds)
        count = (len(beats) + ("count" in kinds)) & fmt.mask(fmt.TRL_COUNT_W)
        frame = [header] + beats
        if "trailer" not in kinds:
            frame.append(fmt.pack_lane_trailer(count, crc))
        inverted = {len(frame) - 1} if "tlast" in kinds else set()
        skew = skews[lane]
        if "late" in kinds:
            skew = fmt.SKEW_MAX + 1 + min(skews[other] for other in range(fmt.N_LANE) if other != lane)
        event.frames[lane] = stimfile.LaneFrame(lane, skew, stimfile.make_tokens(frame, inverted))
        for position, (_, owner) in enumerate(lane_stubs[lane]):
            if owner >= 0:
                event.stub_truth.setdefault(owner, []).append((lane, position))
    event.stub_truth = dict(sorted(event.stub_truth.items()))
    return event


# TRUE VERTICES
def vertex_path(stim_path):
    base = stim_path[:-4] if stim_path.endswith(".hex") else stim_path
    return base + ".vtx"


def write_vertices(path, z0s):
    with open(path, "w") as handle:
        handle.write("# event, true vertex z0 in mm\n")
        for index, z0 in enumerate(z0s):
            handle.write(f"{index} {z0:.4f}\n")


def read_vertices(path):
    z0s = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            if len(words) != 2:
                raise ValueError(f"{path}: bad line {line.strip()}")
            z0s[int(words[0])] = float(words[1])
    return z0s


def parse_args(argv=None):
    parser = argparse.ArgumentParser(description="Toy barrel tracker: writes a Martigny-TF stimulus file.")
    parser.add_argument("--events", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--muons", type=int, default=1, help="muons per event")
    parser.add_argument("--noise", type=int, default=0, help="random stubs per event, all lanes")
    parser.add_argument("--out", required=True)
    parser.add_argument("--pt-min", type=float, default=PT_MIN)
    parser.add_argument("--pt-max", type=float, default=PT_MAX)
    parser.add_argument("--pt-dist", choices=["inverse", "log"], default="inverse",
                        help="uniform in 1/pT or in log pT")
    parser.add_argument("--qpt", type=float, help="fixed q/pT, c/GeV")
    parser.add_argument("--phi0", type=float, help="fixed phi0, rad from the sector centre")
    parser.add_argument("--phi-edge", action="store_true",
                        help="phi0 within one bin of either edge of the owned range")
    parser.add_argument("--eta-max", type=float, default=ETA_MAX)
    parser.add_argument("--skew", action="append", default=[], metavar="L:C",
                        help="lane L starts its frames C cycles into the slot")
    parser.add_argument("--lane-error", action="append", default=[], metavar="KIND:LANE:EVENT",
                        help="one of " + ", ".join(ERROR_KINDS))
    parser.add_argument("--overlap", action="store_true",
                        help="steer every muon through a phi overlap of one layer")
    parser.add_argument("--cap", action="store_true",
                        help=f"at least {CAP_MUONS} muons spread over phi0")
    parser.add_argument("--full", action="store_true", help=f"fill every lane to {fmt.N_STUB} stubs")
    parser.add_argument("--pair", action="store_true",
                        help="a +q/-q pair with equal |q/pT| and mirrored phi0")
    parser.add_argument("--foreign", action="store_true",
                        help="one stub per event on a module of another lane's bank")
    parser.add_argument("--gap-slots", type=int, default=0, help="idle slots between events")
    parser.add_argument("--vertex", action="store_true",
                        help="a hard-scatter vertex and pileup tracks per event instead of "
                        "--muons, with the true vertex z0 written to <out without .hex>.vtx")
    parser.add_argument("--vertex-tracks", type=int, default=VERTEX_TRACKS,
                        help="tracks from the hard-scatter vertex")
    parser.add_argument("--pileup", type=int, default=PILEUP_TRACKS,
                        help="pileup tracks, each from its own z0")
    parser.add_argument("--write", action="append", default=[], metavar="ADDR:DATA",
                        help="register write added to the configuration before CTRL.EN is set")
    parser.add_argument("--config-only", action="store_true")
    args = parser.parse_args(argv)
    if args.qpt is not None and abs(args.qpt) > QPT_MAX:
        parser.error("--qpt is outside the Hough range")
    if not 0 < args.pt_min <= args.pt_max:
        parser.error("need 0 < --pt-min <= --pt-max")
    return args


def main(argv=None):
    args = parse_args(argv)
    check_geometry()
    rng = np.random.default_rng(args.seed)
    writes = config_writes()
    if args.write:
        extra = [tuple(int(part, 0) for part in item.split(":")) for item in args.write]
        writes = writes[:-1] + extra + writes[-1:]
    stim = stimfile.Stim(writes=writes)
    stats = {"overlap_hit": 0, "overlap_missed": 0, "muon_stubs_cut": 0, "vertex_z0": []}
    if not args.config_only:
        skews = parse_skews(args.skew)
        errors = parse_errors(args.lane_error)
        stim.events = [build_event(index, args, rng, skews, errors, stats)
                       for index in range(args.events)]
    out_dir = os.path.dirname(args.out)
    if out_dir:
        os.makedirs(out_dir, exist_ok=True)
    stimfile.write_stim(args.out, stim)
    if args.vertex:
        write_vertices(vertex_path(args.out), stats["vertex_z0"])
    if args.overlap:
        print(f"toysim: {stats['overlap_hit']} muons through an overlap, "
              f"{stats['overlap_missed']} missed after 50 tries", file=sys.stderr)
    if stats["muon_stubs_cut"]:
        print(f"toysim: {stats['muon_stubs_cut']} muon stubs cut by the {fmt.N_STUB}-stub lane limit",
              file=sys.stderr)


if __name__ == "__main__":
    main()
