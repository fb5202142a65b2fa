import argparse
import os
import random
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "model"))

import mtf_config  # noqa: E402
import mtf_formats as fmt  # noqa: E402
import mtf_front  # noqa: E402

# FORMATTED STUB LAYOUT (rtl/mtf_defs.vh, FORMATTED STUB)
COL_W = (fmt.N_COL - 1).bit_length()
FS_FIELDS = [("phi", fmt.PHI_W), ("r", fmt.R_W), ("z", fmt.Z_W), ("inc", fmt.INC_W),
             ("col_lo", COL_W), ("col_hi", COL_W), ("win_valid", 1), ("ovl", 1)]
BEND_WIN_W = 10
OWNER_W = 4
EVENT_PERIOD = 36


def pack_fstub(stub):
    last = fmt.N_COL - 1
    values = {"phi": stub.phi, "r": stub.r, "z": stub.z, "inc": stub.inc,
              "col_lo": min(max(stub.col_lo, 0), last), "col_hi": min(max(stub.col_hi, 0), last),
              "win_valid": int(stub.win_valid), "ovl": int(stub.ovl)}
    word = 0
    lsb = 0
    for name, width in FS_FIELDS:
        word |= (values[name] & ((1 << width) - 1)) << lsb
        lsb += width
    return word


def random_entry(rng):
    entry = fmt.GeoEntry(
        phi_ref=rng.randint(-(1 << 19), (1 << 19) - 1),
        dz=rng.randrange(1 << fmt.GEO_DZ_W),
        dphi=rng.randrange(1 << fmt.GEO_DPHI_W),
        bscale=rng.choice((-512, 511, 85, -85, 0, rng.randint(-512, 511))),
        overlap=rng.randrange(4),
        valid=int(rng.random() < 0.9),
        r=rng.randrange(1 << fmt.R_W),
        z_ref=rng.randint(-(1 << 15), (1 << 15) - 1))
    return entry


def raw_stub(rng, module):
    bend = rng.randint(-(1 << (fmt.BEND_W - 1)), (1 << (fmt.BEND_W - 1)) - 1)
    word = (module << fmt.STUB_MODULE_LSB | rng.randrange(1 << fmt.STRIP_W) << fmt.STUB_STRIP_LSB
            | rng.randrange(1 << fmt.SEG_W) << fmt.STUB_SEG_LSB)
    word |= (bend & ((1 << fmt.BEND_W) - 1)) << fmt.STUB_BEND_LSB
    if fmt.STUB_BEND_LSB > 0:
        # the default bend field is zero in a wide beat, and not read
        word |= rng.randrange(1 << 5)
    return word


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the mtf_stub_fmt unit test vectors.")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=4000)
    args = parser.parse_args(argv)
    rng = random.Random(args.seed)

    cfg = mtf_config.Config()
    lanes = list(range(fmt.N_LANE))
    cfg.bank_owner = [rng.choice(lanes + [15]) for _ in range(fmt.N_GEO_BANK)]
    cfg.bend_win = [rng.choice((0, 1023, 64, 128, rng.randrange(1024))) for _ in range(fmt.N_LAYER)]
    cfg.ht_kr = rng.choice(((1 << 18) - 1, 72095, rng.randrange(1 << 18)))
    cfg.geo = [random_entry(rng) for _ in range(fmt.N_GEO)]

    owner = sum(value << (OWNER_W * bank) for bank, value in enumerate(cfg.bank_owner))
    bend_win = sum(value << (BEND_WIN_W * layer) for layer, value in enumerate(cfg.bend_win))
    owned = {lane: [b for b, o in enumerate(cfg.bank_owner) if o == lane] for lane in lanes}
    counts = {"stub": 0, "drop": 0, "invalid_window": 0, "edge": 0}
    with open(args.out, "w") as out:
        out.write("# mtf_stub_fmt unit vectors, written by dv/unit/stub_fmt/gen_vectors.py\n")
        out.write(f"OWNER {owner:x}\nBEND {bend_win:x}\nKR {cfg.ht_kr:x}\n")
        for index, entry in enumerate(cfg.geo):
            words = fmt.pack_geo(entry)
            value = words[0] | words[1] << 32 | words[2] << 64
            out.write(f"GEO {index} {value:x}\n")
        for cycle in range(args.cycles):
            if cycle % EVENT_PERIOD == 0:
                out.write(f"START {cycle} {cycle // EVENT_PERIOD % 16}\n")
            for lane in lanes:
                if rng.random() > 0.7:
                    continue
                if owned[lane] and rng.random() < 0.9:
                    bank = rng.choice(owned[lane])
                    module = bank * fmt.GEO_BANK_DEPTH + rng.randrange(fmt.GEO_BANK_DEPTH)
                else:
                    module = rng.randrange(fmt.N_GEO)
                word = raw_stub(rng, module)
                out.write(f"IN {cycle} {lane} {word:x}\n")
                stub = mtf_front.format_stub(cfg, lane, word)
                if stub is None:
                    out.write(f"DROP {cycle} {lane}\n")
                    counts["drop"] += 1
                else:
                    out.write(f"OUT {cycle} {lane} {pack_fstub(stub):x}\n")
                    counts["stub"] += 1
                    counts["invalid_window"] += not stub.win_valid
                    counts["edge"] += stub.win_valid and (stub.col_lo == 0 or stub.col_hi == fmt.N_COL - 1)
        out.write(f"END {args.cycles}\n")
    print(", ".join(f"{value} {name}" for name, value in counts.items()))


if __name__ == "__main__":
    main()
