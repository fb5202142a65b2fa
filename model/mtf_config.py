import mtf_formats as fmt

# REGISTER MAP
ID_VALUE = 0x4D544657 if fmt.WIDE else 0x4D544631
ADDR_ID = 0x000
ADDR_CTRL = 0x004
ADDR_STATUS = 0x008
ADDR_IRQ_EN = 0x00C
ADDR_HT_THRESH = 0x010
ADDR_MIN_LAYERS = 0x014
ADDR_CHI2_CUT = 0x018
ADDR_Z0_WIN = 0x01C
ADDR_COT_WIN = 0x020
ADDR_COLLECT_MARGIN = 0x024
ADDR_HT_KR = 0x028
ADDR_KF_KR = 0x02C
ADDR_BANK_OWNER = 0x040     # two words
ADDR_SLOT_STATUS = 0x048
ADDR_COUNTERS = range(0x050, 0x074, 4)
ADDR_LANE_ERR_CNT = 0x080
ADDR_LAYER = 0x100          # + 32 l
LAYER_STRIDE = 32
ADDR_INV_DR = 0x200
ADDR_VTX_CNT = 0x074
ADDR_VTX_WEIGHT = 0x340     # + 4 j, entries 4 j to 4 j + 3
ADDR_MS = 0x1000
ADDR_GEO = 0x4000

STATUS_MASK = 0x01FF0000 | fmt.mask(fmt.N_LANE)
MS_LAYER_COLS = 64 if fmt.WIDE else 32     # MS address stride per layer, in columns, at every size
MS_ENTRY_W = [18 if fmt.WIDE else 16, 16]  # per view, r-phi and r-z
LAYER_REGS = ["r_nom", "bend_win", "z_win", "var_phi", "var_z"]
LAYER_WIDTHS = [16, 10, 16, 16, 16]

# The wide build's r-phi seed can wrap above this KF_KR.
KF_KR_MAX = 196607 if fmt.WIDE else (1 << 18) - 1

# name: (address, width, reset, lowest legal, highest legal)
SCALARS = {
    "ht_thresh": (ADDR_HT_THRESH, 3, min(5, fmt.N_LAYER), 1, fmt.N_LAYER),
    "min_layers": (ADDR_MIN_LAYERS, 3, min(4, fmt.N_LAYER), 2, fmt.N_LAYER),
    "chi2_cut": (ADDR_CHI2_CUT, 9, 511, 0, 511),
    "z0_win": (ADDR_Z0_WIN, 16, 4800, 0, 0xFFFF),
    "cot_win": (ADDR_COT_WIN, 16, 8192, 0, 0xFFFF),
    "collect_margin": (ADDR_COLLECT_MARGIN, 16, 0, 0, 0xFFFF),
    "ht_kr": (ADDR_HT_KR, 18, 0, 0, (1 << 18) - 1),
    "kf_kr": (ADDR_KF_KR, 18, 0, 0, KF_KR_MAX),
    "vtx_bin_shift": (0x300, fmt.VTX_SHIFT_W, 6, fmt.VTX_SHIFT_MIN, fmt.VTX_SHIFT_MAX),
    "vtx_min_layers": (0x304, fmt.VTX_LAYERS_W, min(4, fmt.N_LAYER), 2, fmt.N_LAYER),
    "vtx_win": (0x308, fmt.VTX_WIN_W, 96, 0, 0xFFFF),
    "vtx_min_sum": (0x30C, fmt.VTX_SUM_W, 1, 1, fmt.VTX_SUM_MAX),
}
SCALAR_AT = {spec[0]: name for name, spec in SCALARS.items()}

LAYER_RESET = {"r_nom": 0, "bend_win": 64, "z_win": 160, "var_phi": 0, "var_z": 0}

# nearest integer to 192 / (2 i + 1), at most 100
VTX_WEIGHT_RESET = [100, 64, 38, 27, 21, 17, 15, 13, 11, 10, 9, 8, 8, 7, 7, 6,
                    6, 5, 5, 5, 5, 4, 4, 4, 4, 4, 4, 3, 3, 3, 3, 3]
VTX_WEIGHT_WORDS = fmt.VTX_N_WEIGHT // 4


def geo_addr(entry, word):
    return ADDR_GEO + 16 * entry + 4 * word


def ms_addr(layer, column, view):
    return ADDR_MS + 8 * (MS_LAYER_COLS * layer + column) + 4 * view


def layer_addr(layer, name):
    return ADDR_LAYER + LAYER_STRIDE * layer + 4 * LAYER_REGS.index(name)


class Config:
    """Register state after a sequence of APB writes, as the datapath sees it.

    MS and geometry entries are not reset. A geometry entry never written is
    None here, and a stub that looks one up is reported by the model. MS
    entries never written read as 0 and are marked in ms_written.
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.en = 0
        self.relock_count = 0
        self.cnt_clr_count = 0
        self.status = 0
        self.irq_en = 0
        for name, spec in SCALARS.items():
            setattr(self, name, spec[2])
        self.bank_owner = [15] * fmt.N_GEO_BANK
        for name in LAYER_REGS:
            setattr(self, name, [LAYER_RESET[name]] * fmt.N_LAYER)
        self.inv_dr = [0] * fmt.N_PAIR
        self.vtx_weight = list(VTX_WEIGHT_RESET)
        if not hasattr(self, "ms"):
            self.ms = [[[0, 0] for _ in range(fmt.N_COL)] for _ in range(fmt.N_LAYER)]
            self.ms_written = [[[False, False] for _ in range(fmt.N_COL)] for _ in range(fmt.N_LAYER)]
            self.geo = [None] * fmt.N_GEO
        self.geo_stage = [0, 0]
        self.refused = []

    # WRITES
    def write(self, addr, data, strobe=0xF):
        """Apply one APB write; return False when the slave refuses it."""
        reason = self._write(addr, data & 0xFFFFFFFF, strobe)
        if reason:
            self.refused.append((addr, data, reason))
            return False
        return True

    def _write(self, addr, data, strobe):
        if addr & 3 or not 0 <= addr < 1 << 15:
            return "unaligned or outside the window"
        if strobe != 0xF:
            return "partial strobe"
        if addr in (ADDR_ID, ADDR_SLOT_STATUS, ADDR_VTX_CNT) or addr in ADDR_COUNTERS:
            return "read-only"
        if ADDR_LANE_ERR_CNT <= addr < ADDR_LANE_ERR_CNT + 4 * fmt.N_LANE:
            return "read-only"
        if addr == ADDR_CTRL:
            self.en = data & 1
            self.relock_count += data >> 1 & 1
            self.cnt_clr_count += data >> 2 & 1
            return None
        if addr == ADDR_STATUS:
            self.status &= ~data
            return None
        if addr == ADDR_IRQ_EN:
            self.irq_en = data & STATUS_MASK
            return None
        if addr in SCALAR_AT:
            name = SCALAR_AT[addr]
            _, width, _, low, high = SCALARS[name]
            value = data & fmt.mask(width)
            if not low <= value <= high:
                return "value outside the legal range"
            setattr(self, name, value)
            return None
        if addr in (ADDR_BANK_OWNER, ADDR_BANK_OWNER + 4):
            first = 0 if addr == ADDR_BANK_OWNER else 8
            for bank in range(first, min(first + 8, fmt.N_GEO_BANK)):
                self.bank_owner[bank] = data >> 4 * (bank - first) & 15
            return None
        if ADDR_LAYER <= addr < ADDR_LAYER + LAYER_STRIDE * fmt.N_LAYER:
            layer, offset = divmod(addr - ADDR_LAYER, LAYER_STRIDE)
            if offset // 4 >= len(LAYER_REGS):
                return "unmapped"
            index = offset // 4
            getattr(self, LAYER_REGS[index])[layer] = data & fmt.mask(LAYER_WIDTHS[index])
            return None
        if ADDR_INV_DR <= addr < ADDR_INV_DR + 4 * fmt.N_PAIR:
            self.inv_dr[(addr - ADDR_INV_DR) // 4] = data & fmt.mask(18)
            return None
        if ADDR_VTX_WEIGHT <= addr < ADDR_VTX_WEIGHT + 4 * VTX_WEIGHT_WORDS:
            first = addr - ADDR_VTX_WEIGHT
            for byte in range(4):
                self.vtx_weight[first + byte] = data >> 8 * byte & 0xFF
            return None
        if ADDR_MS <= addr < ADDR_MS + 8 * MS_LAYER_COLS * fmt.N_LAYER:
            index, view = divmod((addr - ADDR_MS) // 4, 2)
            layer, column = divmod(index, MS_LAYER_COLS)
            if column >= fmt.N_COL:
                return "unmapped"
            self.ms[layer][column][view] = data & fmt.mask(MS_ENTRY_W[view])
            self.ms_written[layer][column][view] = True
            return None
        if ADDR_GEO <= addr < ADDR_GEO + 16 * fmt.N_GEO:
            entry, word = divmod((addr - ADDR_GEO) // 4, 4)
            if word == 3:
                return "unmapped"
            if word < 2:
                self.geo_stage[word] = data
            else:
                self.geo[entry] = fmt.unpack_geo([self.geo_stage[0], self.geo_stage[1], data])
            return None
        return "unmapped"

    # READS
    def read(self, addr):
        """Value read from a configuration register or table, None if not modelled."""
        if addr == ADDR_ID:
            return ID_VALUE
        if addr == ADDR_CTRL:
            return self.en
        if addr == ADDR_IRQ_EN:
            return self.irq_en
        if addr in SCALAR_AT:
            return getattr(self, SCALAR_AT[addr])
        if addr in (ADDR_BANK_OWNER, ADDR_BANK_OWNER + 4):
            first = 0 if addr == ADDR_BANK_OWNER else 8
            return sum(self.bank_owner[bank] << 4 * (bank - first)
                       for bank in range(first, min(first + 8, fmt.N_GEO_BANK)))
        if ADDR_LAYER <= addr < ADDR_LAYER + LAYER_STRIDE * fmt.N_LAYER:
            layer, offset = divmod(addr - ADDR_LAYER, LAYER_STRIDE)
            if offset % 4 == 0 and offset // 4 < len(LAYER_REGS):
                return getattr(self, LAYER_REGS[offset // 4])[layer]
        if ADDR_INV_DR <= addr < ADDR_INV_DR + 4 * fmt.N_PAIR and addr % 4 == 0:
            return self.inv_dr[(addr - ADDR_INV_DR) // 4]
        if ADDR_VTX_WEIGHT <= addr < ADDR_VTX_WEIGHT + 4 * VTX_WEIGHT_WORDS and addr % 4 == 0:
            first = addr - ADDR_VTX_WEIGHT
            return sum(self.vtx_weight[first + byte] << 8 * byte for byte in range(4))
        if ADDR_MS <= addr < ADDR_MS + 8 * MS_LAYER_COLS * fmt.N_LAYER and addr % 4 == 0:
            index, view = divmod((addr - ADDR_MS) // 4, 2)
            layer, column = divmod(index, MS_LAYER_COLS)
            if column >= fmt.N_COL:
                return None
            return self.ms[layer][column][view] if self.ms_written[layer][column][view] else None
        if ADDR_GEO <= addr < ADDR_GEO + 16 * fmt.N_GEO and addr % 4 == 0:
            entry, word = divmod((addr - ADDR_GEO) // 4, 4)
            if word < 3 and self.geo[entry] is not None:
                return fmt.pack_geo(self.geo[entry])[word]
        return None

    # LOOKUP
    def bank_lane(self, module):
        return self.bank_owner[module // fmt.GEO_BANK_DEPTH]



def from_writes(writes):
    cfg = Config()
    for addr, data in writes:
        cfg.write(addr, data)
    return cfg


def from_stim(stim):
    return from_writes(stim.writes)
