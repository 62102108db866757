/* ----------------------------------------------------------------------------
 * ovf_frb_regs.h: Ovalle-FRB register map for software
 * ----------------------------------------------------------------------------
 * This header mirrors the register map of the Ovalle-FRB interface
 * specification (section Registers). Offsets are byte addresses on the APB
 * port. Every register is 32 bits wide.
 */
#ifndef OVF_FRB_REGS_H
#define OVF_FRB_REGS_H

/* ============================================================================
 * Register offsets
 * ========================================================================= */
#define OVF_REG_ID              0x00000u /* RO  */
#define OVF_REG_PARAMS          0x00004u /* RO  */
#define OVF_REG_STATUS          0x00008u /* RO  */
#define OVF_REG_COMMIT          0x0000Cu /* WO  */
#define OVF_REG_BEAM_EN         0x00010u /* S   */
#define OVF_REG_RES_EN          0x00014u /* S   */
#define OVF_REG_NORM_CTRL       0x00018u /* S   */
#define OVF_REG_NORM_VAR_MIN    0x0001Cu /* S   */
#define OVF_REG_REQ_CTRL        0x00020u /* S   */
#define OVF_REG_RFI_CTRL        0x00024u /* S   */
#define OVF_REG_RFI_SPEC        0x00028u /* S   */
#define OVF_REG_RFI_SK          0x0002Cu /* S   */
#define OVF_REG_MF_CTRL         0x00030u /* S   */
#define OVF_REG_MF_VAR_MIN      0x00034u /* S   */
#define OVF_REG_THRESH          0x00038u /* S   */
#define OVF_REG_CLUSTER_CTRL    0x0003Cu /* S   */
#define OVF_REG_SPP             0x00040u /* S   */
#define OVF_REG_TIME_EPOCH_LO   0x00044u /* S   */
#define OVF_REG_TIME_EPOCH_HI   0x00048u /* S   */
#define OVF_REG_IRQ_STATUS      0x00060u /* W1C */
#define OVF_REG_IRQ_ENABLE      0x00064u /* RW  */
#define OVF_REG_ERR_STATUS      0x00068u /* W1C */
#define OVF_REG_DMA_CTRL        0x00080u /* RW  */
#define OVF_REG_DMA_BASE_LO     0x00084u /* RW  */
#define OVF_REG_DMA_BASE_HI     0x00088u /* RW  */
#define OVF_REG_DMA_WR_IDX      0x0008Cu /* RO  */
#define OVF_REG_DMA_RD_IDX      0x00090u /* RW  */
#define OVF_REG_DMA_STATUS      0x00094u /* W1C */
#define OVF_REG_CNT_BASE        0x00100u /* RC  */
#define OVF_REG_CNT(i)          (OVF_REG_CNT_BASE + 4u * (unsigned)(i))

/* ============================================================================
 * Windows (write only, read as zero)
 * ========================================================================= */
#define OVF_WIN_PLAN_HDR        0x00800u /* plan bank */
#define OVF_WIN_CHAN_MASK       0x01000u /* mask bank */
#define OVF_WIN_MF_SEED         0x08000u /* plan bank */
#define OVF_WIN_MF_FACTOR       0x10000u /* plan bank */
#define OVF_WIN_PLAN            0x20000u /* plan bank */

#define OVF_PLAN_HDR_WARMUP     (OVF_WIN_PLAN_HDR)
#define OVF_PLAN_HDR_LEVEL_END(l) (OVF_WIN_PLAN_HDR + 4u + 4u * (unsigned)(l))
#define OVF_CHAN_MASK_WORD(b, j, n_chan) \
  (OVF_WIN_CHAN_MASK + 4u * ((unsigned)(b) * ((unsigned)(n_chan) / 32u) + (unsigned)(j)))
#define OVF_MF_SEED(d)          (OVF_WIN_MF_SEED + 4u * (unsigned)(d))
#define OVF_MF_FACTOR(d, w)     (OVF_WIN_MF_FACTOR + 64u * (unsigned)(d) + 4u * (unsigned)(w))
#define OVF_PLAN_ENTRY_LO(e)    (OVF_WIN_PLAN + 8u * (unsigned)(e))
#define OVF_PLAN_ENTRY_HI(e)    (OVF_WIN_PLAN + 8u * (unsigned)(e) + 4u)

/* ============================================================================
 * Reset values
 * ========================================================================= */
#define OVF_ID_VALUE            0x4F465242u
#define OVF_RST_BEAM_EN         0x00000000u
#define OVF_RST_RES_EN          0x00000000u
#define OVF_RST_NORM_CTRL       0x00000608u
#define OVF_RST_NORM_VAR_MIN    0x00000100u
#define OVF_RST_REQ_CTRL        0x00010180u
#define OVF_RST_RFI_CTRL        0x000060F7u
#define OVF_RST_RFI_SPEC        0x00010660u
#define OVF_RST_RFI_SK          0x18000000u
#define OVF_RST_MF_CTRL         0x00400408u
#define OVF_RST_MF_VAR_MIN      0x00000100u
#define OVF_RST_THRESH          0x08000600u
#define OVF_RST_CLUSTER_CTRL    0x00100820u
#define OVF_RST_SPP             0x00000001u
#define OVF_RST_TIME_EPOCH_LO   0x00000000u
#define OVF_RST_TIME_EPOCH_HI   0x00000000u

/* ============================================================================
 * Fields
 * ========================================================================= */
#define OVF_FIELD(value, shift, mask) (((unsigned)(value) & (mask)) << (shift))
#define OVF_GET(reg, shift, mask)     (((unsigned)(reg) >> (shift)) & (mask))

/* PARAMS */
#define OVF_PARAMS_N_BEAM_SHIFT        0u
#define OVF_PARAMS_N_BEAM_MASK         0xFFu
#define OVF_PARAMS_LOG2_N_CHAN_SHIFT   8u
#define OVF_PARAMS_LOG2_N_CHAN_MASK    0xFFu
#define OVF_PARAMS_LOG2_N_DM_SHIFT     16u
#define OVF_PARAMS_LOG2_N_DM_MASK      0xFFu
#define OVF_PARAMS_N_RES_SHIFT         24u
#define OVF_PARAMS_N_RES_MASK          0xFFu

/* STATUS */
#define OVF_STATUS_COMMIT_PENDING      (1u << 0)
#define OVF_STATUS_PLAN_BANK           (1u << 1)
#define OVF_STATUS_MASK_BANK           (1u << 2)
#define OVF_STATUS_EPOCH_SHIFT         4u
#define OVF_STATUS_EPOCH_MASK          0xFu
#define OVF_STATUS_LOST_SHIFT          8u
#define OVF_STATUS_LOST(b)             (1u << (OVF_STATUS_LOST_SHIFT + (unsigned)(b)))

/* COMMIT */
#define OVF_COMMIT_GO                  (1u << 0)
#define OVF_COMMIT_PLAN_SWAP           (1u << 1)
#define OVF_COMMIT_MASK_SWAP           (1u << 2)

/* NORM_CTRL */
#define OVF_NORM_SHIFT_SHIFT           0u
#define OVF_NORM_SHIFT_MASK            0xFu
#define OVF_NORM_CLIP_SHIFT            4u
#define OVF_NORM_CLIP_MASK             0xFFu

/* NORM_VAR_MIN */
#define OVF_NORM_VMIN_SHIFT            0u
#define OVF_NORM_VMIN_MASK             0xFFFFFFu

/* REQ_CTRL */
#define OVF_REQ_GAIN_SHIFT             0u
#define OVF_REQ_GAIN_MASK              0xFFFFu
#define OVF_REQ_ZERO_DM                (1u << 16)

/* RFI_CTRL */
#define OVF_RFI_CLIP_EN                (1u << 0)
#define OVF_RFI_SPEC_EN                (1u << 1)
#define OVF_RFI_SK_EN                  (1u << 2)
#define OVF_RFI_SK_M_SHIFT             4u
#define OVF_RFI_SK_M_MASK              0xFu
#define OVF_RFI_CHAN_THR_SHIFT         8u
#define OVF_RFI_CHAN_THR_MASK          0xFFFu

/* RFI_SPEC */
#define OVF_RFI_SPEC_THR_SHIFT         0u
#define OVF_RFI_SPEC_THR_MASK          0xFFu
#define OVF_RFI_SPEC_SHIFT_SHIFT       8u
#define OVF_RFI_SPEC_SHIFT_MASK        0xFu
#define OVF_RFI_SPEC_VMIN_SHIFT        16u
#define OVF_RFI_SPEC_VMIN_MASK         0xFFFFu

/* RFI_SK */
#define OVF_RFI_SK_LO_SHIFT            0u
#define OVF_RFI_SK_LO_MASK             0xFFFFu
#define OVF_RFI_SK_HI_SHIFT            16u
#define OVF_RFI_SK_HI_MASK             0xFFFFu

/* MF_CTRL */
#define OVF_MF_SHIFT_SHIFT             0u
#define OVF_MF_SHIFT_MASK              0xFu
#define OVF_MF_CLIP_SHIFT              4u
#define OVF_MF_CLIP_MASK               0xFFu
#define OVF_MF_SETTLE_SHIFT            16u
#define OVF_MF_SETTLE_MASK             0xFFFu

/* THRESH */
#define OVF_THR_CAND_SHIFT             0u
#define OVF_THR_CAND_MASK              0xFFFFu
#define OVF_THR_TRIG_SHIFT             16u
#define OVF_THR_TRIG_MASK              0xFFFFu

/* CLUSTER_CTRL */
#define OVF_CLU_LINK_T_SHIFT           0u
#define OVF_CLU_LINK_T_MASK            0xFFu
#define OVF_CLU_LINK_DELAY_SHIFT       8u
#define OVF_CLU_LINK_DELAY_MASK        0xFFu
#define OVF_CLU_TRIG_HOLD_SHIFT        16u
#define OVF_CLU_TRIG_HOLD_MASK         0xFFu

/* ERR_STATUS */
#define OVF_ERR_PLAN                   (1u << 0)

/* DMA_CTRL */
#define OVF_DMA_EN                     (1u << 0)
#define OVF_DMA_LOG2_SHIFT             8u
#define OVF_DMA_LOG2_MASK              0xFu

/* DMA_WR_IDX and DMA_RD_IDX */
#define OVF_DMA_IDX_MASK               0xFFFFu

/* DMA_STATUS */
#define OVF_DMA_STATUS_ERR             (1u << 0)
#define OVF_DMA_STATUS_DRAIN           (1u << 1)

/* ============================================================================
 * Interrupt sources (IRQ_STATUS and IRQ_ENABLE bits)
 * ========================================================================= */
#define OVF_IRQ_COMMIT_DONE            (1u << 0)
#define OVF_IRQ_RECORD                 (1u << 1)
#define OVF_IRQ_DROP                   (1u << 2)
#define OVF_IRQ_AXI_ERR                (1u << 3)
#define OVF_IRQ_PLAN_ERR               (1u << 4)
#define OVF_IRQ_INGEST                 (1u << 5)
#define OVF_IRQ_EARLY_CLOSE            (1u << 6)
#define OVF_IRQ_TRIGGER                (1u << 7)

/* ============================================================================
 * Counter indices (read at OVF_REG_CNT(i), any write clears the whole counter)
 * ========================================================================= */
#define OVF_CNT_SPECTRA                0
#define OVF_CNT_ROUNDS                 1
#define OVF_CNT_GAP_FILLED             2
#define OVF_CNT_LATE                   3
#define OVF_CNT_RESYNC                 4
#define OVF_CNT_LOST                   5
#define OVF_CNT_BAD_PACKET             6
#define OVF_CNT_DISABLED               7
#define OVF_CNT_STALL                  8
#define OVF_CNT_MASKED                 9
#define OVF_CNT_SPEC_CLIP              10
#define OVF_CNT_JOBS                   11
#define OVF_CNT_POINTS                 12
#define OVF_CNT_CLUSTERS               13
#define OVF_CNT_EARLY_CLOSE            14
#define OVF_CNT_TRIGGERS               15
#define OVF_CNT_RECORDS                16
#define OVF_CNT_DROPPED                17
#define OVF_CNT_AXI_ERR                18
#define OVF_CNT_PLAN_ERR               19
#define OVF_N_COUNTERS                 20

#endif /* OVF_FRB_REGS_H */
