import mtf_formats as fmt

# The weight index counts |QPT| in half columns, whatever the QPT LSB of the build.
QPT_SHIFT = getattr(fmt, "TRK_QPT_FRAC", 11) - 1
BIN_OFFSET = fmt.VTX_N_BIN // 2


def weight_index(qpt):
    return min(fmt.VTX_N_WEIGHT - 1, abs(qpt) >> QPT_SHIFT)


def layer_count(track):
    return bin(track["layer_mask"]).count("1")


def track_bin(cfg, z0):
    """Histogram bin of a z0, or None outside the 128 bins."""
    index = (z0 >> cfg.vtx_bin_shift) + BIN_OFFSET
    return index if 0 <= index < fmt.VTX_N_BIN else None


def entered(cfg, track):
    return (not track["sat"] and layer_count(track) >= cfg.vtx_min_layers
            and track_bin(cfg, track["z0"]) is not None)


def histogram(cfg, tracks):
    bins = [0] * fmt.VTX_N_BIN
    for track in tracks:
        if entered(cfg, track):
            bins[track_bin(cfg, track["z0"])] += cfg.vtx_weight[weight_index(track["qpt"])]
    return bins


def window_sums(bins):
    padded = [0] + bins + [0]
    return [padded[k] + padded[k + 1] + padded[k + 2] for k in range(len(bins))]


def vertex(cfg, tracks):
    """Vertex fields of an event from its selected tracks, given in sent order as
    unpacked track beats."""
    bins = histogram(cfg, tracks)
    sums = window_sums(bins)

    # largest sum, then larger centre bin, then lowest window
    best = 0
    for k in range(1, fmt.VTX_N_BIN):
        if (sums[k], bins[k]) > (sums[best], bins[best]):
            best = k

    total = sums[best]
    valid = total >= cfg.vtx_min_sum
    shift = cfg.vtx_bin_shift
    z0 = ((best - BIN_OFFSET) << shift) + (1 << (shift - 1)) if valid else 0
    mask = 0
    if valid:
        for index, track in enumerate(tracks):
            if abs(track["z0"] - z0) <= cfg.vtx_win:
                mask |= 1 << index
    return {"vtx_valid": int(valid), "vtx_z0": z0, "vtx_sum": total, "vtx_mask": mask}


def trailer_vertex(beat):
    return {name: value for name, value in fmt.unpack_trailer(beat).items()
            if name in fmt.VTX_FIELDS}
