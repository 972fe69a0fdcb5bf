#ifndef DGS_REGS_H
#define DGS_REGS_H

/* Byte offsets on the AXI4-Lite control port. Every register is 32 bits. */

/* BLOCK */
#define DGS_ID                0x000u
#define DGS_ID_VALUE          0x44475352u /* "DGSR" */
#define DGS_BUILD             0x004u
#define DGS_BUILD_LANES_SHIFT 0
#define DGS_BUILD_LANES_MASK  0x000001FFu
#define DGS_BUILD_SORT_SHIFT  12
#define DGS_BUILD_SORT_MASK   0x0FFFF000u
#define DGS_BUILD_SH_SHIFT    28
#define DGS_BUILD_SH_MASK     0x30000000u

#define DGS_CMD               0x008u
#define DGS_CMD_SUBMIT        0x1u
#define DGS_CMD_ABORT         0x2u

#define DGS_STATE             0x00Cu
#define DGS_STATE_RUNNING     0x1u
#define DGS_STATE_QUEUED_SHIFT 4
#define DGS_STATE_QUEUED_MASK 0x000000F0u
#define DGS_STATE_UNREAD_SHIFT 8
#define DGS_STATE_UNREAD_MASK 0x00000F00u

#define DGS_IRQ_STATUS        0x010u
#define DGS_IRQ_ENABLE        0x014u
#define DGS_IRQ_JOB_DONE      0x1u
#define DGS_IRQ_SUBMIT_REFUSED 0x2u

#define DGS_ERR_STICKY        0x018u
#define DGS_ERR_SUBMIT_REFUSED 0x1u

/* STATUS FIFO */
#define DGS_STAT_HEAD         0x01Cu
#define DGS_STAT_VALID        0x80000000u
#define DGS_STAT_CODE_SHIFT   16
#define DGS_STAT_CODE_MASK    0x000F0000u
#define DGS_STAT_TAG_MASK     0x0000FFFFu
#define DGS_STAT_KEYS         0x020u
#define DGS_STAT_POP          0x024u

#define DGS_STATUS_OK         0u
#define DGS_STATUS_PARAM      1u
#define DGS_STATUS_MEM        2u
#define DGS_STATUS_KEYBUF     3u
#define DGS_STATUS_SPILL      4u
#define DGS_STATUS_INTERNAL   5u
#define DGS_STATUS_ABORTED    6u

/* MEMORY PORT */
#define DGS_MEMERR_INFO       0x028u
#define DGS_MEMERR_VALID      0x80000000u
#define DGS_MEMERR_WRITE      0x10u
#define DGS_MEMERR_CLIENT_MASK 0x7u
#define DGS_MEMERR_ADDR_LO    0x02Cu
#define DGS_MEMERR_ADDR_HI    0x030u
#define DGS_MEM_RD_WEIGHT     0x034u
#define DGS_MEM_WR_WEIGHT     0x038u
#define DGS_CLIENT_FETCH      0u
#define DGS_CLIENT_BINNER     1u
#define DGS_CLIENT_SORTER     2u
#define DGS_CLIENT_SPLAT      3u
#define DGS_CLIENT_WRITER     4u

/* PERFORMANCE COUNTERS, cleared at job start */
#define DGS_PERF_CYCLES       0x040u
#define DGS_PERF_PASS1_CYCLES 0x044u
#define DGS_PERF_PROJECTED    0x048u
#define DGS_PERF_CULLED       0x04Cu
#define DGS_PERF_NONFINITE    0x050u
#define DGS_PERF_KEYS         0x054u
#define DGS_PERF_BANDS        0x058u
#define DGS_PERF_WORK_CYCLES  0x05Cu
#define DGS_PERF_ACCEPT_CYCLES 0x060u
#define DGS_PERF_PAIRS        0x064u
#define DGS_PERF_TERMINATED   0x068u
#define DGS_PERF_GATHER_READS 0x06Cu
#define DGS_PERF_TILES        0x070u

/* JOB STAGING, copied into the queue by DGS_CMD_SUBMIT */
#define DGS_JOB_TAG           0x100u
#define DGS_JOB_CFG           0x104u
#define DGS_CFG_VIEWS_SHIFT   0
#define DGS_CFG_VIEWS_MASK    0x3u
#define DGS_CFG_REC_FP32      0x4u
#define DGS_CFG_OUT_FP16      0x8u
#define DGS_CFG_SH_SHIFT      4
#define DGS_CFG_SH_MASK       0x30u
#define DGS_CFG_COLOR_EN      0x100u
#define DGS_CFG_DEPTH_EN      0x200u
#define DGS_CFG_TRANS_EN      0x400u
#define DGS_CFG_PLANE_EN_SHIFT 12
#define DGS_CFG_PLANE_EN_MASK 0xF000u
#define DGS_SCENE_BASE_LO     0x108u
#define DGS_SCENE_BASE_HI     0x10Cu
#define DGS_GAUSS_COUNT       0x110u
#define DGS_VIEWPORT          0x114u
#define DGS_VIEWPORT_W_MASK   0x000007FFu
#define DGS_VIEWPORT_H_SHIFT  16
#define DGS_VIEWPORT_H_MASK   0x07FF0000u
#define DGS_BG(c)             (0x118u + 4u * (c)) /* R, G, B, A */
#define DGS_DILATION          0x128u
#define DGS_K_SIGMA           0x12Cu
#define DGS_ALPHA_CAP         0x130u
#define DGS_ALPHA_MIN         0x134u
#define DGS_T_TERM            0x138u
#define DGS_NEAR              0x13Cu
#define DGS_GUARD             0x140u
#define DGS_TILING            0x144u
#define DGS_TILING_BAND_CAP_MASK 0x000000FFu
#define DGS_TILING_STRIP_SHIFT 8
#define DGS_TILING_STRIP_MASK 0x0000FF00u
#define DGS_TILING_RUNAHEAD_SHIFT 16
#define DGS_TILING_RUNAHEAD_MASK 0x01FF0000u
#define DGS_KEYBUF_BASE_LO    0x148u
#define DGS_KEYBUF_BASE_HI    0x14Cu
#define DGS_KEYBUF_SIZE       0x150u
#define DGS_SPILL_BASE_LO     0x154u
#define DGS_SPILL_BASE_HI     0x158u
#define DGS_SPILL_SIZE        0x15Cu
#define DGS_PLANE(p, i)       (0x160u + 16u * (p) + 4u * (i)) /* nx, ny, nz, d */

/* PER VIEW */
#define DGS_VIEW(v)           (0x200u + 0x80u * (v))
#define DGS_V_MAT(v, r, c)    (DGS_VIEW(v) + 0x00u + 4u * (4u * (r) + (c)))
#define DGS_V_FX(v)           (DGS_VIEW(v) + 0x30u)
#define DGS_V_FY(v)           (DGS_VIEW(v) + 0x34u)
#define DGS_V_CX(v)           (DGS_VIEW(v) + 0x38u)
#define DGS_V_CY(v)           (DGS_VIEW(v) + 0x3Cu)
#define DGS_V_REC2D_LO(v)     (DGS_VIEW(v) + 0x40u)
#define DGS_V_REC2D_HI(v)     (DGS_VIEW(v) + 0x44u)
#define DGS_V_COLOR_LO(v)     (DGS_VIEW(v) + 0x48u)
#define DGS_V_COLOR_HI(v)     (DGS_VIEW(v) + 0x4Cu)
#define DGS_V_COLOR_STRIDE(v) (DGS_VIEW(v) + 0x50u)
#define DGS_V_DEPTH_LO(v)     (DGS_VIEW(v) + 0x54u)
#define DGS_V_DEPTH_HI(v)     (DGS_VIEW(v) + 0x58u)
#define DGS_V_DEPTH_STRIDE(v) (DGS_VIEW(v) + 0x5Cu)
#define DGS_V_TRANS_LO(v)     (DGS_VIEW(v) + 0x60u)
#define DGS_V_TRANS_HI(v)     (DGS_VIEW(v) + 0x64u)
#define DGS_V_TRANS_STRIDE(v) (DGS_VIEW(v) + 0x68u)

#endif
