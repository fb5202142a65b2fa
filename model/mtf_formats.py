import os

# SIZES
# MTF_SMALL=1 in the environment selects the small configuration, as the
# MTF_SMALL define does in rtl/mtf_defs.vh, and MTF_WIDE=1 the wide build.
SMALL = os.environ.get("MTF_SMALL", "0") not in ("", "0")
WIDE = os.environ.get("MTF_WIDE", "0") not in ("", "0")
if SMALL:
    N_LANE = 2
    LANES_PER_LAYER = 1
    N_STUB = 4
    N_COL = 4
    N_BIN = 8
    N_CAND = 4
    N_GEO_BANK = 4
else:
    N_LANE = 12
    LANES_PER_LAYER = 2
    N_STUB = 32
    N_COL = 32
    N_BIN = 64
    N_CAND = 24
    N_GEO_BANK = 16
if WIDE:
    N_COL *= 2
N_LAYER = N_LANE // LANES_PER_LAYER
N_LIST = 4
N_TRACK = N_CAND
GEO_BANK_DEPTH = 64
N_GEO = N_GEO_BANK * GEO_BANK_DEPTH
N_PAIR = N_LAYER * (N_LAYER - 1) // 2
LAYER_PAIRS = [(a, b) for a in range(N_LAYER) for b in range(a + 1, N_LAYER)]
COL_W = (N_COL - 1).bit_length()
BIN_W = (N_BIN - 1).bit_length()
SLOT_W = (N_STUB - 1).bit_length()


def lane_layer(lane):
    return lane // LANES_PER_LAYER


def lane_select(lane):
    return lane % LANES_PER_LAYER


def layer_lane(layer, select):
    return LANES_PER_LAYER * layer + select

# SLOT TIMER, PORT CYCLES
EVENT_PERIOD = 36
SKEW_MAX = 8
SLOT_START = 9        # S = lock + 36 k + 9
T_TRAILER_LAST = 34   # trailer accepted by the end of S + 34
STUB_LAST = 35        # last deskew release that is still formatted, after S
UNLOCK_SLOTS = 4

# UNITS
PHI_W = 20
PHI_BIN_SHIFT = 12    # phi LSBs per Hough bin = 4096
R_W = 16
Z_W = 16
INC_W = 16
SECTOR_BINS = 60

# LANE BEAT
BEAT_HEADER = 1
BEAT_STUB = 2
BEAT_TRAILER = 3
BEAT_TYPE_LSB = 62
HDR_EVENT_LSB = 0
EVENT_ID_W = 24
HDR_BUNCH_LSB = 24
BUNCH_ID_W = 12
HDR_LANE_LSB = 58
LANE_ID_W = 4
STUB_BEND_LSB = 32 if WIDE else 0
BEND_W = 7 if WIDE else 5
STUB_SEG_LSB = 5
SEG_W = 5
STUB_STRIP_LSB = 10
STRIP_W = 12
STUB_MODULE_LSB = 22
MODULE_W = 10
TRL_CRC_LSB = 0
CRC_W = 16
TRL_COUNT_LSB = 16
TRL_COUNT_W = 6
CRC_POLY = 0x1021
CRC_INIT = 0xFFFF
CRC_XOROUT = 0xFFFF

# LANE STATUS CODES
LSTAT_OK = 0
LSTAT_MISSING = 1
LSTAT_MISMATCH = 2
LSTAT_CRC = 3
LSTAT_PROTOCOL = 4
LSTAT_OVERLONG = 5
LSTAT_TRUNCATED = 6
LSTAT_NAMES = ["OK", "MISSING", "MISMATCH", "CRC", "PROTOCOL", "OVERLONG", "TRUNCATED"]

# GEOMETRY ENTRY
GEO_PHI_REF_LSB = 0
GEO_PHI_REF_W = 20
GEO_DZ_LSB = 20
GEO_DZ_W = 12
GEO_DPHI_LSB = 32
GEO_DPHI_W = 18
GEO_DPHI_FRAC = 11
GEO_BSCALE_LSB = 50
GEO_BSCALE_W = 10
GEO_OVL_LSB = 60
GEO_VALID_BIT = 63
GEO_R_LSB = 64
GEO_ZREF_LSB = 80

# OUTPUT HEADER
OHDR_EVENT_LSB = 0
OHDR_BUNCH_LSB = 24
OHDR_STATUS_LSB = 36
LSTAT_W = 3
OHDR_NTRACKS_LSB = 72
OHDR_NCAND_LSB = 77
NCAND_W = 5
OHDR_CAND_OVF_BIT = 82
OHDR_LIST_FULL_BIT = 83
OHDR_FIT_DROP_BIT = 84
OHDR_TRACK_OVF_BIT = 85
OHDR_SAT_BIT = 86
OHDR_TAG_LSB = 87
TAG_W = 4
OHDR_DROPPED_LSB = 91
OHDR_NSTUBS_LSB = 99
NSTUBS_W = 9
OHDR_NDROP_LSB = 108
OHDR_NOVL_LSB = 116
CNT8_W = 8

# OUTPUT TRACK
TRK_QPT_LSB = 0
TRK_QPT_W = 17
TRK_QPT_FRAC = 10 if WIDE else 11   # LSB = column / 2^TRK_QPT_FRAC
TRK_PHI0_LSB = 17
TRK_PHI0_W = 18
TRK_COT_LSB = 35
TRK_COT_W = 14
TRK_Z0_LSB = 49
TRK_Z0_W = 14
TRK_CHI2_RPHI_LSB = 63
TRK_CHI2_RZ_LSB = 71
CHI2_W = 8
TRK_MASK_LSB = 79
TRK_REF_LSB = 85
TRK_REF_W = 6
TRK_FIT_ID_LSB = 121
FIT_ID_W = 6
TRK_SAT_BIT = 127

# OUTPUT TRAILER
OTRL_NSENT_LSB = 0
OTRL_NCUT_LSB = 5
OTRL_TRUNC_BIT = 10
OTRL_ABORT_BIT = 11
OTRL_EVENT_LSB = 12
OTRL_TAG_LSB = 36
OTRL_VTX_VALID_BIT = 40
OTRL_VTX_Z0_LSB = 41
OTRL_VTX_SUM_LSB = 57
OTRL_VTX_MASK_LSB = 70
OTRL_VTX_MASK_W = 24

# VERTEX HISTOGRAM
VTX_N_BIN = 128
VTX_BIN_W = 7
VTX_SHIFT_W = 4
VTX_SHIFT_MIN = 4
VTX_SHIFT_MAX = 8
VTX_N_WEIGHT = 32
VTX_WEIGHT_W = 8
VTX_SUM_W = 13
VTX_SUM_MAX = 6120
VTX_Z0_W = 16
VTX_WIN_W = 16
VTX_LAYERS_W = 3

OUT_HEADER = 1
OUT_TRACK = 2
OUT_TRAILER = 3
OUT_KIND = {"H": OUT_HEADER, "K": OUT_TRACK, "R": OUT_TRAILER}


# FIELD HELPERS
def mask(width):
    return (1 << width) - 1


def field(word, lsb, width):
    return (word >> lsb) & mask(width)


def sfield(word, lsb, width):
    return to_signed(field(word, lsb, width), width)


def to_signed(value, width):
    value &= mask(width)
    return value - (1 << width) if value >> (width - 1) else value


def put(value, lsb, width, name="field", signed=False):
    """Place value in a field, refusing values that do not fit."""
    if signed:
        low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    else:
        low, high = 0, mask(width)
    if not low <= value <= high:
        raise ValueError(f"{name}={value} does not fit in {width} bits")
    return (value & mask(width)) << lsb


def sat_unsigned(value, width):
    return min(value, mask(width))


# CRC-16
def crc16_update(crc, value, nbits):
    """Shift nbits of value into the CRC register, most significant bit first."""
    for bit in range(nbits - 1, -1, -1):
        feedback = ((crc >> 15) ^ (value >> bit)) & 1
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def crc16_bytes(data):
    crc = CRC_INIT
    for byte in data:
        crc = crc16_update(crc, byte, 8)
    return crc ^ CRC_XOROUT


def crc16_beats(beats):
    """CRC-16 of 64-bit lane beats, bit by bit."""
    crc = CRC_INIT
    for beat in beats:
        crc = crc16_update(crc, beat, 64)
    return crc ^ CRC_XOROUT


# The byte table is built from the bitwise register, so the fast path
# inherits its definition and only changes the speed.
_CRC_TABLE = [crc16_update(byte << 8, 0, 8) for byte in range(256)]


def crc16_beats_fast(beats):
    crc = CRC_INIT
    table = _CRC_TABLE
    for beat in beats:
        for shift in range(56, -8, -8):
            crc = ((crc << 8) & 0xFFFF) ^ table[((crc >> 8) ^ (beat >> shift)) & 0xFF]
    return crc ^ CRC_XOROUT


# LANE BEATS
def beat_type(beat):
    return (beat >> BEAT_TYPE_LSB) & 3


def pack_lane_header(lane, event_id, bunch_id):
    return (put(BEAT_HEADER, BEAT_TYPE_LSB, 2)
            | put(lane, HDR_LANE_LSB, LANE_ID_W, "lane")
            | put(bunch_id, HDR_BUNCH_LSB, BUNCH_ID_W, "bunch_id")
            | put(event_id, HDR_EVENT_LSB, EVENT_ID_W, "event_id"))


def pack_stub(module, strip, segment, bend):
    return (put(BEAT_STUB, BEAT_TYPE_LSB, 2)
            | put(module, STUB_MODULE_LSB, MODULE_W, "module")
            | put(strip, STUB_STRIP_LSB, STRIP_W, "strip")
            | put(segment, STUB_SEG_LSB, SEG_W, "segment")
            | put(bend, STUB_BEND_LSB, BEND_W, "bend", signed=True))


def pack_lane_trailer(count, crc):
    return (put(BEAT_TRAILER, BEAT_TYPE_LSB, 2)
            | put(count, TRL_COUNT_LSB, TRL_COUNT_W, "count")
            | put(crc, TRL_CRC_LSB, CRC_W, "crc"))


def unpack_lane_header(beat):
    return {
        "lane": field(beat, HDR_LANE_LSB, LANE_ID_W),
        "bunch_id": field(beat, HDR_BUNCH_LSB, BUNCH_ID_W),
        "event_id": field(beat, HDR_EVENT_LSB, EVENT_ID_W),
    }


def unpack_stub(beat):
    return {
        "module": field(beat, STUB_MODULE_LSB, MODULE_W),
        "strip": field(beat, STUB_STRIP_LSB, STRIP_W),
        "segment": field(beat, STUB_SEG_LSB, SEG_W),
        "bend": sfield(beat, STUB_BEND_LSB, BEND_W),
    }


def unpack_lane_trailer(beat):
    return {
        "count": field(beat, TRL_COUNT_LSB, TRL_COUNT_W),
        "crc": field(beat, TRL_CRC_LSB, CRC_W),
    }


def lane_frame(lane, event_id, bunch_id, stubs):
    """Header, stub beats and trailer of one correct frame."""
    beats = [pack_lane_header(lane, event_id, bunch_id)] + list(stubs)
    return beats + [pack_lane_trailer(len(stubs), crc16_beats_fast(beats))]


# GEOMETRY ENTRY
class GeoEntry:
    __slots__ = ("phi_ref", "dz", "dphi", "bscale", "overlap", "valid", "r", "z_ref")

    def __init__(self, phi_ref=0, dz=0, dphi=0, bscale=0, overlap=0, valid=0, r=0, z_ref=0):
        self.phi_ref = phi_ref
        self.dz = dz
        self.dphi = dphi
        self.bscale = bscale
        self.overlap = overlap
        self.valid = valid
        self.r = r
        self.z_ref = z_ref

    def __eq__(self, other):
        return all(getattr(self, name) == getattr(other, name) for name in self.__slots__)

    def __repr__(self):
        items = ", ".join(f"{name}={getattr(self, name)}" for name in self.__slots__)
        return f"GeoEntry({items})"


def pack_geo(entry):
    """Return the three 32-bit words of a geometry entry."""
    value = (put(entry.phi_ref, GEO_PHI_REF_LSB, GEO_PHI_REF_W, "phi_ref", signed=True)
             | put(entry.dz, GEO_DZ_LSB, GEO_DZ_W, "dz")
             | put(entry.dphi, GEO_DPHI_LSB, GEO_DPHI_W, "dphi")
             | put(entry.bscale, GEO_BSCALE_LSB, GEO_BSCALE_W, "bscale", signed=True)
             | put(entry.overlap, GEO_OVL_LSB, 2, "overlap")
             | put(entry.valid, GEO_VALID_BIT, 1, "valid")
             | put(entry.r, GEO_R_LSB, R_W, "r")
             | put(entry.z_ref, GEO_ZREF_LSB, Z_W, "z_ref", signed=True))
    return [field(value, 32 * word, 32) for word in range(3)]


def unpack_geo(words):
    value = words[0] | (words[1] << 32) | (words[2] << 64)
    return GeoEntry(
        phi_ref=sfield(value, GEO_PHI_REF_LSB, GEO_PHI_REF_W),
        dz=field(value, GEO_DZ_LSB, GEO_DZ_W),
        dphi=field(value, GEO_DPHI_LSB, GEO_DPHI_W),
        bscale=sfield(value, GEO_BSCALE_LSB, GEO_BSCALE_W),
        overlap=field(value, GEO_OVL_LSB, 2),
        valid=field(value, GEO_VALID_BIT, 1),
        r=field(value, GEO_R_LSB, R_W),
        z_ref=sfield(value, GEO_ZREF_LSB, Z_W),
    )


# OUTPUT HEADER
def pack_header(event_id, bunch_id, lane_status, n_tracks=0, n_cand=0, cand_ovf=False,
                list_full=False, fit_drop=False, track_ovf=False, sat=False, tag=0,
                dropped=0, n_stubs=0, n_stub_drop=0, n_overlap=0):
    if len(lane_status) != N_LANE:
        raise ValueError("lane_status needs one code per lane")
    status = 0
    for lane, code in enumerate(lane_status):
        status |= put(code, LSTAT_W * lane, LSTAT_W, "lane status")
    return (put(event_id, OHDR_EVENT_LSB, EVENT_ID_W, "event_id")
            | put(bunch_id, OHDR_BUNCH_LSB, BUNCH_ID_W, "bunch_id")
            | (status << OHDR_STATUS_LSB)
            | put(n_tracks, OHDR_NTRACKS_LSB, NCAND_W, "n_tracks")
            | put(n_cand, OHDR_NCAND_LSB, NCAND_W, "n_cand")
            | (int(bool(cand_ovf)) << OHDR_CAND_OVF_BIT)
            | (int(bool(list_full)) << OHDR_LIST_FULL_BIT)
            | (int(bool(fit_drop)) << OHDR_FIT_DROP_BIT)
            | (int(bool(track_ovf)) << OHDR_TRACK_OVF_BIT)
            | (int(bool(sat)) << OHDR_SAT_BIT)
            | put(tag, OHDR_TAG_LSB, TAG_W, "tag")
            | put(sat_unsigned(dropped, CNT8_W), OHDR_DROPPED_LSB, CNT8_W)
            | put(n_stubs, OHDR_NSTUBS_LSB, NSTUBS_W, "n_stubs")
            | put(sat_unsigned(n_stub_drop, CNT8_W), OHDR_NDROP_LSB, CNT8_W)
            | put(sat_unsigned(n_overlap, CNT8_W), OHDR_NOVL_LSB, CNT8_W))


def unpack_header(beat):
    return {
        "event_id": field(beat, OHDR_EVENT_LSB, EVENT_ID_W),
        "bunch_id": field(beat, OHDR_BUNCH_LSB, BUNCH_ID_W),
        "lane_status": [field(beat, OHDR_STATUS_LSB + LSTAT_W * lane, LSTAT_W)
                        for lane in range(N_LANE)],
        "n_tracks": field(beat, OHDR_NTRACKS_LSB, NCAND_W),
        "n_cand": field(beat, OHDR_NCAND_LSB, NCAND_W),
        "cand_ovf": field(beat, OHDR_CAND_OVF_BIT, 1),
        "list_full": field(beat, OHDR_LIST_FULL_BIT, 1),
        "fit_drop": field(beat, OHDR_FIT_DROP_BIT, 1),
        "track_ovf": field(beat, OHDR_TRACK_OVF_BIT, 1),
        "sat": field(beat, OHDR_SAT_BIT, 1),
        "tag": field(beat, OHDR_TAG_LSB, TAG_W),
        "dropped": field(beat, OHDR_DROPPED_LSB, CNT8_W),
        "n_stubs": field(beat, OHDR_NSTUBS_LSB, NSTUBS_W),
        "n_stub_drop": field(beat, OHDR_NDROP_LSB, CNT8_W),
        "n_overlap": field(beat, OHDR_NOVL_LSB, CNT8_W),
    }


def header_fields(ev):
    """Header fields that the front half of the model owns, from an EventLists."""
    return {
        "event_id": ev.event_id,
        "bunch_id": ev.bunch_id,
        "lane_status": list(ev.lane_status),
        "n_cand": ev.n_cand,
        "cand_ovf": ev.cand_ovf,
        "list_full": ev.list_full,
        "tag": ev.tag,
        "dropped": 0,
        "n_stubs": ev.n_stubs,
        "n_stub_drop": ev.n_stub_drop,
        "n_overlap": ev.n_overlap,
    }


def pack_event_header(ev, n_tracks=0, fit_drop=False, track_ovf=False, sat=False):
    return pack_header(n_tracks=n_tracks, fit_drop=fit_drop, track_ovf=track_ovf, sat=sat,
                       **header_fields(ev))


# OUTPUT TRACK
def pack_track(qpt, phi0, cot, z0, chi2_rphi, chi2_rz, layer_mask, stub_ref, fit_id, sat=False):
    """stub_ref holds, per layer, (lane_sel, slot) or None for an unused layer."""
    refs = 0
    for layer, ref in enumerate(stub_ref):
        if ref is not None:
            lane_sel, slot = ref
            refs |= put((lane_sel << 5) | slot, TRK_REF_W * layer, TRK_REF_W, "stub ref")
    return (put(qpt, TRK_QPT_LSB, TRK_QPT_W, "qpt", signed=True)
            | put(phi0, TRK_PHI0_LSB, TRK_PHI0_W, "phi0", signed=True)
            | put(cot, TRK_COT_LSB, TRK_COT_W, "cot", signed=True)
            | put(z0, TRK_Z0_LSB, TRK_Z0_W, "z0", signed=True)
            | put(chi2_rphi, TRK_CHI2_RPHI_LSB, CHI2_W, "chi2_rphi")
            | put(chi2_rz, TRK_CHI2_RZ_LSB, CHI2_W, "chi2_rz")
            | put(layer_mask, TRK_MASK_LSB, N_LAYER, "layer_mask")
            | (refs << TRK_REF_LSB)
            | put(fit_id, TRK_FIT_ID_LSB, FIT_ID_W, "fit_id")
            | (int(bool(sat)) << TRK_SAT_BIT))


def unpack_track(beat):
    layer_mask = field(beat, TRK_MASK_LSB, N_LAYER)
    stub_ref = []
    for layer in range(N_LAYER):
        ref = field(beat, TRK_REF_LSB + TRK_REF_W * layer, TRK_REF_W)
        stub_ref.append((ref >> 5, ref & 31) if layer_mask >> layer & 1 else None)
    return {
        "qpt": sfield(beat, TRK_QPT_LSB, TRK_QPT_W),
        "phi0": sfield(beat, TRK_PHI0_LSB, TRK_PHI0_W),
        "cot": sfield(beat, TRK_COT_LSB, TRK_COT_W),
        "z0": sfield(beat, TRK_Z0_LSB, TRK_Z0_W),
        "chi2_rphi": field(beat, TRK_CHI2_RPHI_LSB, CHI2_W),
        "chi2_rz": field(beat, TRK_CHI2_RZ_LSB, CHI2_W),
        "layer_mask": layer_mask,
        "stub_ref": stub_ref,
        "fit_id": field(beat, TRK_FIT_ID_LSB, FIT_ID_W),
        "sat": field(beat, TRK_SAT_BIT, 1),
    }


# OUTPUT TRAILER
def pack_trailer(n_sent, event_id, tag, n_cut=0, trunc=False, abort=False, vtx_valid=False,
                 vtx_z0=0, vtx_sum=0, vtx_mask=0):
    return (put(n_sent, OTRL_NSENT_LSB, NCAND_W, "n_sent")
            | put(n_cut, OTRL_NCUT_LSB, NCAND_W, "n_cut")
            | (int(bool(trunc)) << OTRL_TRUNC_BIT)
            | (int(bool(abort)) << OTRL_ABORT_BIT)
            | put(event_id, OTRL_EVENT_LSB, EVENT_ID_W, "event_id")
            | put(tag, OTRL_TAG_LSB, TAG_W, "tag")
            | (int(bool(vtx_valid)) << OTRL_VTX_VALID_BIT)
            | put(vtx_z0, OTRL_VTX_Z0_LSB, VTX_Z0_W, "vtx_z0", signed=True)
            | put(vtx_sum, OTRL_VTX_SUM_LSB, VTX_SUM_W, "vtx_sum")
            | put(vtx_mask, OTRL_VTX_MASK_LSB, OTRL_VTX_MASK_W, "vtx_mask"))


# vertex part of the trailer
VTX_FIELDS = ["vtx_valid", "vtx_z0", "vtx_sum", "vtx_mask"]
OTRL_VTX_BITS = mask(OTRL_VTX_MASK_LSB + OTRL_VTX_MASK_W - OTRL_VTX_VALID_BIT) << OTRL_VTX_VALID_BIT


def unpack_trailer(beat):
    return {
        "n_sent": field(beat, OTRL_NSENT_LSB, NCAND_W),
        "n_cut": field(beat, OTRL_NCUT_LSB, NCAND_W),
        "trunc": field(beat, OTRL_TRUNC_BIT, 1),
        "abort": field(beat, OTRL_ABORT_BIT, 1),
        "event_id": field(beat, OTRL_EVENT_LSB, EVENT_ID_W),
        "tag": field(beat, OTRL_TAG_LSB, TAG_W),
        "vtx_valid": field(beat, OTRL_VTX_VALID_BIT, 1),
        "vtx_z0": sfield(beat, OTRL_VTX_Z0_LSB, VTX_Z0_W),
        "vtx_sum": field(beat, OTRL_VTX_SUM_LSB, VTX_SUM_W),
        "vtx_mask": field(beat, OTRL_VTX_MASK_LSB, OTRL_VTX_MASK_W),
    }
