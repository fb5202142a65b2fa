import math

import numpy as np

VAR_MAX = 0xFFFF
KF_KR_MAX = (1 << 18) - 1
Z_VAR_UNIT = 8              # VAR_Z and r-z MS count 8 z LSB squared
ETA_POINTS = 201


def kf_registers(det):
    """Kalman register values for a toy detector.

    det holds, with lengths in mm and angles in rad, per-layer lists over
    layers 0 to 5:
      k_curv_per_mm      bend phi per mm of radius per c/GeV of q/pT
      radii_mm           nominal layer radii
      scatter_offset_mm  scatterer radius minus the layer radius
      x_x0               scatterer thickness in radiation lengths
      sigma_phi_rad      r-phi resolution of one stub divided by the radius
      sigma_z_mm         z resolution of one stub
      phi_lsb_rad, r_lsb_mm, z_lsb_mm   chip units
      col_width_qpt      Hough column width in c/GeV, n_col the column count
      muon_mass_gev, eta_max            for the scattering average
      ms_entry_w         optional, MS entry width per view (16, 16 when absent)
      kf_kr_max          optional, highest legal KF_KR (2^18 - 1 when absent)

    Returns KF_KR, VAR_PHI[6], VAR_Z[6] and MS[6][n_col][2] in the units of
    the Kalman arithmetic (doc/architecture.rst). MS[l][c] is the variance
    that scattering in the layers inside l adds to a stub on layer l, for
    the mean (q/pT)^2 of column c and averaged over |eta| < eta_max.
    MS_CLIPPED counts the MS entries per view that were held at their
    format's largest value.
    """
    phi_lsb = det["phi_lsb_rad"]
    z_unit = Z_VAR_UNIT * det["z_lsb_mm"] ** 2
    radii = det["radii_mm"]
    n_layer = len(radii)
    kf_kr = round(det["k_curv_per_mm"] * det["r_lsb_mm"] * det["col_width_qpt"] / 4096
                  / phi_lsb * 2.0 ** 32)
    var_phi = [clip((sigma / phi_lsb) ** 2) for sigma in det["sigma_phi_rad"]]
    var_z = [clip(sigma ** 2 / z_unit) for sigma in det["sigma_z_mm"]]

    # scattering angle per unit q/pT, squared and averaged over eta
    eta = np.linspace(-det["eta_max"], det["eta_max"], ETA_POINTS)
    sin_theta = 1 / np.cosh(eta)
    ms_max = [(1 << width) - 1 for width in det.get("ms_entry_w", (16, 16))]
    ms_clipped = [0, 0]
    ms = []
    for layer in range(n_layer):
        rows = []
        for column in range(det["n_col"]):
            low = (column - det["n_col"] // 2) * det["col_width_qpt"]
            high = low + det["col_width_qpt"]
            qpt2 = (low * low + low * high + high * high) / 3
            pt = 1 / math.sqrt(qpt2)
            entry = [0.0, 0.0]
            for inner in range(layer):
                thickness = det["x_x0"][inner] / sin_theta
                momentum = pt / sin_theta
                beta = momentum / np.hypot(momentum, det["muon_mass_gev"])
                theta0 = (0.0136 / (beta * momentum) * np.sqrt(thickness)
                          * (1 + 0.038 * np.log(thickness)))
                lever = radii[layer] - (radii[inner] + det["scatter_offset_mm"])
                rphi = theta0 / sin_theta * lever / radii[layer] / phi_lsb
                rz = theta0 * lever / sin_theta ** 2
                entry[0] += float(np.mean(rphi ** 2))
                entry[1] += float(np.mean(rz ** 2)) / z_unit
            for view in range(2):
                ms_clipped[view] += round(entry[view]) > ms_max[view]
            rows.append([clip(entry[view], ms_max[view]) for view in range(2)])
        ms.append(rows)
    return {"KF_KR": min(kf_kr, det.get("kf_kr_max", KF_KR_MAX)), "VAR_PHI": var_phi,
            "VAR_Z": var_z, "MS": ms, "MS_CLIPPED": ms_clipped}


def clip(value, high=VAR_MAX):
    return min(max(round(value), 0), high)
