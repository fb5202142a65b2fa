from dataclasses import dataclass

import numpy as np

# Seed variances and measurement-variance units of the Kalman arithmetic
# (doc/architecture.rst), used here in physical units.
P0 = 2.0 ** 31
KR_MIN = 4096
SLOPE_UNIT_RPHI = 2.0 ** -20        # phi LSB per r LSB, for one x1 LSB
SLOPE_UNIT_RZ = 2.0 ** -19
INTERCEPT_UNIT = 1 / 16.0           # measurement LSB
Z_VAR_UNIT = 8


@dataclass
class Units:
    phi_lsb: float          # rad
    r_lsb: float            # mm
    z_lsb: float            # mm
    col_width: float        # c/GeV
    bin_width: float        # rad
    n_col: int = 32
    n_bin: int = 64


@dataclass
class Stub:
    layer: int
    r: float                # mm
    phi: float              # rad
    z: float                # mm


@dataclass
class DoubleFit:
    qpt: float
    phi0: float
    cot: float
    z0: float
    chi2_rphi: float
    chi2_rz: float


def line_fit(slope, intercept, p_slope, p_intercept, points, r_ref):
    """Kalman fit of m = intercept + (r - r_ref) * slope, points as (r, m, variance)."""
    x = np.array([slope, intercept], dtype=np.float64)
    cov = np.diag([p_slope, p_intercept]).astype(np.float64)
    chi2 = 0.0
    for r, m, var in points:
        h = np.array([r - r_ref, 1.0])
        s = h @ cov @ h + var
        gain = cov @ h / s
        res = m - h @ x
        x = x + gain * res
        keep = np.eye(2) - np.outer(gain, h)
        cov = keep @ cov @ keep.T + var * np.outer(gain, gain)
        chi2 += res * res / s
    return x, chi2


def double_fit(regs, units, col, bin_index, cot_seed, z0_seed, stubs):
    """Two-view float64 fit of one track.

    regs: kf_kr, var_phi[l], var_z[l], ms[l][c][v] register values. cot_seed
    and z0_seed are the job's rz_filter seed in chip units (2^-12, z LSB).
    stubs: one Stub per used layer, inner to outer.
    """
    stubs = sorted(stubs, key=lambda stub: stub.layer)
    r_ref = stubs[0].r
    k = max(regs.kf_kr, KR_MIN)
    # d(phi)/d(r) per c/GeV of q/pT
    bend = k * 2.0 ** -32 * units.phi_lsb / units.r_lsb / (units.col_width / 4096)

    qpt_seed = (col - units.n_col // 2 + 0.5) * units.col_width
    phi0_seed = (bin_index - units.n_bin // 2 + 0.5) * units.bin_width
    slope_unit = SLOPE_UNIT_RPHI * units.phi_lsb / units.r_lsb
    points = []
    for stub in stubs:
        var = max(regs.var_phi[stub.layer] + regs.ms[stub.layer][col][0], 1) * units.phi_lsb ** 2
        points.append((stub.r, stub.phi, var))
    (slope, phi_ref), chi2_rphi = line_fit(
        -bend * qpt_seed, phi0_seed - bend * qpt_seed * r_ref,
        P0 * slope_unit ** 2, P0 * (INTERCEPT_UNIT * units.phi_lsb) ** 2, points, r_ref)

    cot0 = cot_seed * 2.0 ** -12
    z0 = z0_seed * units.z_lsb
    points = []
    for stub in stubs:
        var = (max(regs.var_z[stub.layer] + regs.ms[stub.layer][col][1], 1) * Z_VAR_UNIT
               * units.z_lsb ** 2)
        points.append((stub.r, stub.z, var))
    (cot, z_ref), chi2_rz = line_fit(
        cot0, z0 + cot0 * r_ref, P0 * SLOPE_UNIT_RZ ** 2,
        P0 * (INTERCEPT_UNIT * units.z_lsb) ** 2, points, r_ref)

    return DoubleFit(qpt=-slope / bend, phi0=phi_ref - slope * r_ref, cot=cot,
                     z0=z_ref - cot * r_ref, chi2_rphi=chi2_rphi, chi2_rz=chi2_rz)
