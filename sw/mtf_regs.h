#ifndef MTF_REGS_H
#define MTF_REGS_H

/* BUILD
   Software for the wide build defines MTF_WIDE before it includes this
   header. The ID register tells the two builds apart. */
#define MTF_ID_DEFAULT          0x4D544631u
#define MTF_ID_WIDE             0x4D544657u
#ifdef MTF_WIDE
#define MTF_ID_VALUE            MTF_ID_WIDE
#define MTF_N_COL               64u
#define MTF_MS_COL_STRIDE       64u
#else
#define MTF_ID_VALUE            MTF_ID_DEFAULT
#define MTF_N_COL               32u
#define MTF_MS_COL_STRIDE       32u
#endif

/* REGISTER OFFSETS (bytes from the block base) */
#define MTF_ID                  0x000u
#define MTF_CTRL                0x004u
#define MTF_STATUS              0x008u
#define MTF_IRQ_EN              0x00Cu
#define MTF_HT_THRESH           0x010u
#define MTF_MIN_LAYERS          0x014u
#define MTF_CHI2_CUT            0x018u
#define MTF_Z0_WIN              0x01Cu
#define MTF_COT_WIN             0x020u
#define MTF_COLLECT_MARGIN      0x024u
#define MTF_HT_KR               0x028u
#define MTF_KF_KR               0x02Cu
#define MTF_BANK_OWNER0         0x040u
#define MTF_BANK_OWNER1         0x044u
#define MTF_SLOT_STATUS         0x048u
#define MTF_EVENT_CNT           0x050u
#define MTF_TRACK_CNT           0x054u
#define MTF_STUB_DROP_CNT       0x058u
#define MTF_LIST_FULL_CNT       0x05Cu
#define MTF_FIT_DROP_CNT        0x060u
#define MTF_EVT_DROP_CNT        0x064u
#define MTF_TRUNC_CNT           0x068u
#define MTF_CAND_OVF_CNT        0x06Cu
#define MTF_LATE_FRAME_CNT      0x070u
#define MTF_VTX_CNT             0x074u
#define MTF_LANE_ERR_CNT(i)     (0x080u + 4u * (i))

/* Per-layer constants, layer l from 0 to 5 */
#define MTF_R_NOM(l)            (0x100u + 32u * (l))
#define MTF_BEND_WIN(l)         (0x104u + 32u * (l))
#define MTF_Z_WIN(l)            (0x108u + 32u * (l))
#define MTF_VAR_PHI(l)          (0x10Cu + 32u * (l))
#define MTF_VAR_Z(l)            (0x110u + 32u * (l))

/* Layer pair p in the order (0,1), (0,2), ..., (0,5), (1,2), ..., (4,5) */
#define MTF_INV_DR(p)           (0x200u + 4u * (p))

/* Vertex histogram: weight entry i sits in byte i % 4 of word i / 4 */
#define MTF_VTX_BIN_SHIFT       0x300u
#define MTF_VTX_MIN_LAYERS      0x304u
#define MTF_VTX_WIN             0x308u
#define MTF_VTX_MIN_SUM         0x30Cu
#define MTF_VTX_WEIGHT(j)       (0x340u + 4u * (j))

/* Scattering table: layer l, Hough column c, view v (0 r-phi, 1 r-z).
   The layer stride is 32 columns in the default build and 64 in the wide
   build, and MTF_MS follows MTF_WIDE. */
#define MTF_MS_DEFAULT(l, c, v) (0x1000u + 8u * (32u * (l) + (c)) + 4u * (v))
#define MTF_MS_WIDE(l, c, v)    (0x1000u + 8u * (64u * (l) + (c)) + 4u * (v))
#ifdef MTF_WIDE
#define MTF_MS(l, c, v)         MTF_MS_WIDE(l, c, v)
#else
#define MTF_MS(l, c, v)         MTF_MS_DEFAULT(l, c, v)
#endif

/* Geometry window: entry e from 0 to 1023, word w from 0 to 2 */
#define MTF_GEO(e, w)           (0x4000u + 16u * (e) + 4u * (w))

/* SIZES */
#define MTF_N_LANE              12u
#define MTF_N_LAYER             6u
#define MTF_N_PAIR              15u
#define MTF_N_GEO               1024u
#define MTF_GEO_BANK_DEPTH      64u
#define MTF_N_GEO_BANK          16u
#define MTF_VTX_N_WEIGHT        32u

/* CTRL */
#define MTF_CTRL_EN             (1u << 0)
#define MTF_CTRL_RELOCK         (1u << 1)   /* write 1, reads as 0 */
#define MTF_CTRL_CNT_CLR        (1u << 2)   /* write 1, reads as 0 */

/* STATUS and IRQ_EN, write 1 to clear a STATUS bit */
#define MTF_STATUS_LANE_ERR_SHIFT   0u
#define MTF_STATUS_LANE_ERR_MASK    0x00000FFFu
#define MTF_STATUS_LANE_ERR(i)      (1u << (i))
#define MTF_STATUS_STUB_DROP        (1u << 16)
#define MTF_STATUS_CAND_OVF         (1u << 17)
#define MTF_STATUS_LIST_FULL        (1u << 18)
#define MTF_STATUS_FIT_DROP         (1u << 19)
#define MTF_STATUS_TRACK_OVF        (1u << 20)
#define MTF_STATUS_OUT_TRUNC        (1u << 21)
#define MTF_STATUS_EVT_DROP         (1u << 22)
#define MTF_STATUS_KF_SAT           (1u << 23)
#define MTF_STATUS_OUT_ABORT        (1u << 24)
#define MTF_STATUS_ALL              0x01FF0FFFu

/* FIELDS: mask after the shift */
#define MTF_HT_THRESH_SHIFT         0u
#define MTF_HT_THRESH_MASK          0x7u
#define MTF_HT_THRESH_MIN           1u
#define MTF_HT_THRESH_MAX           6u
#define MTF_HT_THRESH_RESET         5u

#define MTF_MIN_LAYERS_SHIFT        0u
#define MTF_MIN_LAYERS_MASK         0x7u
#define MTF_MIN_LAYERS_MIN          2u
#define MTF_MIN_LAYERS_MAX          6u
#define MTF_MIN_LAYERS_RESET        4u

#define MTF_CHI2_CUT_SHIFT          0u
#define MTF_CHI2_CUT_MASK           0x1FFu
#define MTF_CHI2_CUT_RESET          511u

#define MTF_Z0_WIN_SHIFT            0u
#define MTF_Z0_WIN_MASK             0xFFFFu
#define MTF_Z0_WIN_RESET            4800u

#define MTF_COT_WIN_SHIFT           0u
#define MTF_COT_WIN_MASK            0xFFFFu
#define MTF_COT_WIN_RESET           8192u

#define MTF_COLLECT_MARGIN_SHIFT    0u
#define MTF_COLLECT_MARGIN_MASK     0xFFFFu

#define MTF_HT_KR_SHIFT             0u
#define MTF_HT_KR_MASK              0x3FFFFu
#define MTF_KF_KR_SHIFT             0u
#define MTF_KF_KR_MASK              0x3FFFFu
#ifdef MTF_WIDE
#define MTF_KF_KR_MAX               196607u   /* larger writes are refused */
#else
#define MTF_KF_KR_MAX               0x3FFFFu
#endif

/* Bank b owner lane, in BANK_OWNER0 for b < 8 and BANK_OWNER1 otherwise.
   Values 12 to 15 leave the bank unowned. */
#define MTF_BANK_OWNER(b)           ((b) < 8u ? MTF_BANK_OWNER0 : MTF_BANK_OWNER1)
#define MTF_BANK_OWNER_SHIFT(b)     (4u * ((b) % 8u))
#define MTF_BANK_OWNER_MASK         0xFu
#define MTF_BANK_UNOWNED            0xFu

#define MTF_SLOT_STATUS_LOCKED      (1u << 0)
#define MTF_SLOT_STATUS_TAG_SHIFT   4u
#define MTF_SLOT_STATUS_TAG_MASK    0xFu

#define MTF_R_NOM_MASK              0xFFFFu
#define MTF_BEND_WIN_MASK           0x3FFu
#define MTF_BEND_WIN_RESET          64u
#define MTF_Z_WIN_MASK              0xFFFFu
#define MTF_Z_WIN_RESET             160u
#define MTF_VAR_PHI_MASK            0xFFFFu
#define MTF_VAR_Z_MASK              0xFFFFu
#define MTF_INV_DR_MASK             0x3FFFFu

/* MS entries. In the wide build the r-phi entry has 18 bits and the r-z
   entry keeps 16. */
#define MTF_MS_RZ_MASK              0xFFFFu
#ifdef MTF_WIDE
#define MTF_MS_RPHI_MASK            0x3FFFFu
#else
#define MTF_MS_RPHI_MASK            0xFFFFu
#endif
#define MTF_MS_MASK(v)              ((v) == 0u ? MTF_MS_RPHI_MASK : MTF_MS_RZ_MASK)

/* VERTEX HISTOGRAM */
#define MTF_VTX_BIN_SHIFT_MASK      0xFu
#define MTF_VTX_BIN_SHIFT_MIN       4u
#define MTF_VTX_BIN_SHIFT_MAX       8u
#define MTF_VTX_BIN_SHIFT_RESET     6u

#define MTF_VTX_MIN_LAYERS_MASK     0x7u
#define MTF_VTX_MIN_LAYERS_MIN      2u
#define MTF_VTX_MIN_LAYERS_MAX      6u
#define MTF_VTX_MIN_LAYERS_RESET    4u

#define MTF_VTX_WIN_MASK            0xFFFFu
#define MTF_VTX_WIN_RESET           96u

#define MTF_VTX_MIN_SUM_MASK        0x1FFFu
#define MTF_VTX_MIN_SUM_MIN         1u
#define MTF_VTX_MIN_SUM_MAX         6120u
#define MTF_VTX_MIN_SUM_RESET       1u

/* Weight entry i, unsigned, indexed by |QPT| in half-column steps */
#define MTF_VTX_WEIGHT_REG(i)       MTF_VTX_WEIGHT((i) / 4u)
#define MTF_VTX_WEIGHT_SHIFT(i)     (8u * ((i) % 4u))
#define MTF_VTX_WEIGHT_MASK         0xFFu
/* Reset words 0 to 7: round(192 / (2i + 1)), at most 100 */
#define MTF_VTX_WEIGHT_RESET_WORDS  { 0x1B264064u, 0x0D0F1115u, 0x08090A0Bu, 0x06070708u, \
                                      0x05050506u, 0x04040405u, 0x03040404u, 0x03030303u }

/* GEOMETRY ENTRY
   Words 0 and 1 are staged, and a write of word 2 commits the entry. */
#define MTF_GEO0_PHI_REF_SHIFT      0u
#define MTF_GEO0_PHI_REF_MASK       0xFFFFFu
#define MTF_GEO0_DZ_SHIFT           20u
#define MTF_GEO0_DZ_MASK            0xFFFu
#define MTF_GEO1_DPHI_SHIFT         0u
#define MTF_GEO1_DPHI_MASK          0x3FFFFu
#define MTF_GEO1_BSCALE_SHIFT       18u
#define MTF_GEO1_BSCALE_MASK        0x3FFu
#define MTF_GEO1_OVERLAP_SHIFT      28u
#define MTF_GEO1_OVERLAP_MASK       0x3u
#define MTF_GEO1_VALID              (1u << 31)
#define MTF_GEO2_R_SHIFT            0u
#define MTF_GEO2_R_MASK             0xFFFFu
#define MTF_GEO2_Z_REF_SHIFT        16u
#define MTF_GEO2_Z_REF_MASK         0xFFFFu

#endif /* MTF_REGS_H */
