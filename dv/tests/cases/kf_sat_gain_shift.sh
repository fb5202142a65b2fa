#!/usr/bin/env bash
set -euo pipefail
dir=$1

# A fit whose r-phi x1 gain is shifted left, sent as a track, once with a
# positive gain in column 31 and once mirrored, with a negative gain in
# column 0. Each stub has a geometry entry of its own. HT_KR = 65536 makes a
# stub's increment its radius, and KF_KR is the same. R_NOM is 0 or 0xFFFF
# so that the phi windows of the layers lie up to 16 bins apart, and
# COLLECT_MARGIN = 0xFFFF widens them by one bin. Layer 0 takes the largest
# variance, so the fit's intercept is loose, and layers 1 to 3 lie within 70
# r LSB of each other, about 1,000 r LSB outside layer 0. Layer 2 lies 16
# bins below layer 1 in phi and saturates x1 and x2. Layer 3 then meets a
# residual of 2^23 with S near 2^10.6, so its x1 gain of about 2^32.5 is
# shifted left by one bit. The stub on lane 1 lies outside the window of
# layer 0 and makes the candidate alone, at HT_THRESH = 1. The r-phi
# chi-square saturates, and CHI2_CUT is 511 so that no chi-square can remove
# the fit.
python3 - "$dir/stim.hex" <<'PYTHON'
import sys

sys.path.insert(0, "model")
import case_stim
import mtf_config
import mtf_fit
import mtf_formats as fmt
import stim as stimfile
from case_stim import Stub

KR = 65536
VAR_PHI = [0xFFFF, 1, 1, 0, 1, 1]
WIDE = [True, False, True, True, True, False]     # R_NOM of 0xFFFF
RADII = [48280, 49266, 49248, 49316, 62265, 21054]
PHIS = [2, 65537, 2, 15660, 2, 77823]
BEND = 12                                         # column 31 only
SEED = Stub(lane=1, phi=71680, r=0, z=0, bend=BEND)


def overrides():
    scalars = {"ht_kr": KR, "kf_kr": KR, "collect_margin": 0xFFFF, "ht_thresh": 1,
               "chi2_cut": 511}
    values = {mtf_config.SCALARS[name][0]: value for name, value in scalars.items()}
    for layer in range(fmt.N_LAYER):
        values[mtf_config.layer_addr(layer, "r_nom")] = 0xFFFF if WIDE[layer] else 0
        values[mtf_config.layer_addr(layer, "bend_win")] = 0
        values[mtf_config.layer_addr(layer, "var_phi")] = VAR_PHI[layer]
        for column in (0, fmt.N_COL - 1):
            values[mtf_config.ms_addr(layer, column, mtf_fit.RPHI)] = 0
    return values


def shifted_left(cfg, job):
    """Sign of each r-phi x1 gain term shifted left in the fit."""
    return {term > 0 for step in case_stim.gain_terms(cfg, job, mtf_fit.RPHI)
            for shift, term in step["gains"][:1] if shift < 0}


builder = case_stim.Builder(overrides())
stubs = [Stub(2 * layer, PHIS[layer], RADII[layer], 0, BEND) for layer in range(fmt.N_LAYER)]
stubs.append(SEED)
for sign, event in ((True, stubs), (False, [stub.mirrored() for stub in stubs])):
    ev, tracks, _, _ = builder.trial([event])
    sent = {track["fit_id"] for track in tracks}
    signs = set()
    for job in mtf_fit.event_jobs(builder.cfg, ev):
        if job.fit_id in sent:
            signs |= shifted_left(builder.cfg, job)
    if signs != {sign}:
        raise SystemExit("kf_sat_gain_shift: the sent fit does not shift its r-phi x1 gain left "
                         f"with a {'positive' if sign else 'negative'} term")
    builder.keep()
stimfile.write_stim(sys.argv[1], builder.stim())
PYTHON

# The model must send a saturated track in both events, and its started fits
# must shift the r-phi x1 gain left exactly once with each sign, which the
# bench requires of the engines
python3 - "$dir/stim.hex" <<'PYTHON'
import sys

sys.path.insert(0, "model")
import case_stim
import mtf_calendar
import mtf_config
import mtf_fit
import mtf_front
import stim as stimfile

stim = stimfile.read_stim(sys.argv[1])
results = case_stim.model_events(stim)
flagged = sum(flags["sat"] for _, _, _, flags in results)
cfg = mtf_config.from_stim(stim)
events, _ = mtf_front.run_front(cfg, stim)
terms = [term for started in mtf_calendar.event_starts(cfg, events) for job in started.jobs
         for step in case_stim.gain_terms(cfg, job, mtf_fit.RPHI)
         for shift, term in step["gains"][:1] if shift < 0 and term != 0]
up = sum(term > 0 for term in terms)
down = sum(term < 0 for term in terms)
print(f"kf_sat_gain_shift: {len(results)} events, {flagged} with header SAT, r-phi x1 gains "
      f"shifted left {up} above zero and {down} below")
if len(results) != 2 or flagged != len(results) or (up, down) != (1, 1):
    raise SystemExit("kf_sat_gain_shift: stimulus does not send a saturated track in both events "
                     "with one left shift of each sign")
PYTHON
python3 model/mtf_model.py "$dir/stim.hex" --out "$dir/stim.exp"
python3 model/case_stim.py counts --stim "$dir/stim.hex" > "$dir/stim.cnt"
