#ifndef LST_REGS_H
#define LST_REGS_H

/* Offsets are in bytes from the block's APB base. _POS is the lowest bit of
 * a field and _MASK the field in place. */

/* CONTROL AND STATUS */
#define LST_ID                      0x0000u
#define LST_ID_VALUE                0x4C535446u

#define LST_IP_VERSION              0x0004u
#define LST_IP_VERSION_VALUE        0x00010000u
#define LST_IP_VERSION_MINOR_POS    0u
#define LST_IP_VERSION_MINOR_MASK   0x0000FFFFu
#define LST_IP_VERSION_MAJOR_POS    16u
#define LST_IP_VERSION_MAJOR_MASK   0xFFFF0000u

#define LST_CTRL                    0x0008u
#define LST_CTRL_CLEAR_POS          0u
#define LST_CTRL_CLEAR_MASK         0x00000001u

#define LST_STATUS                  0x000Cu
#define LST_STATUS_PENDING_POS      0u
#define LST_STATUS_PENDING_MASK     0x00000001u
#define LST_STATUS_PROTECTED_POS    1u
#define LST_STATUS_PROTECTED_MASK   0x00000002u
#define LST_STATUS_FIT_BUSY_POS     2u
#define LST_STATUS_FIT_BUSY_MASK    0x00000004u
#define LST_STATUS_FIT_BANK_POS     3u
#define LST_STATUS_FIT_BANK_MASK    0x00000008u
#define LST_STATUS_VERSION_POS      8u
#define LST_STATUS_VERSION_MASK     0x0000FF00u

#define LST_COMMIT                  0x0010u
#define LST_COMMIT_GO_POS           0u
#define LST_COMMIT_GO_MASK          0x00000001u
#define LST_COMMIT_FIT_SWAP_POS     1u
#define LST_COMMIT_FIT_SWAP_MASK    0x00000002u

#define LST_SCRATCH                 0x0014u

#define LST_FIT_CMD                 0x0018u
#define LST_FIT_CMD_SET_POS         0u
#define LST_FIT_CMD_SET_MASK        0x0000003Fu
#define LST_FIT_CMD_PARAM_POS       8u
#define LST_FIT_CMD_PARAM_MASK      0x00000300u
#define LST_FIT_CMD_WRITE_POS       16u
#define LST_FIT_CMD_WRITE_MASK      0x00010000u
#define LST_FIT_CMD_READ_POS        17u
#define LST_FIT_CMD_READ_MASK       0x00020000u
#define LST_FIT_CMD_BUSY_POS        31u
#define LST_FIT_CMD_BUSY_MASK       0x80000000u

#define LST_CONFIG                  0x001Cu
#define LST_CONFIG_FIT_POS          0u
#define LST_CONFIG_FIT_MASK         0x00000001u
#define LST_CONFIG_RZ_POS           1u
#define LST_CONFIG_RZ_MASK          0x00000002u
#define LST_CONFIG_DEDUP_POS        2u
#define LST_CONFIG_DEDUP_MASK       0x00000004u
#define LST_CONFIG_LANES_POS        4u
#define LST_CONFIG_LANES_MASK       0x000000F0u
#define LST_CONFIG_WAYS_POS         8u
#define LST_CONFIG_WAYS_MASK        0x00000F00u
#define LST_CONFIG_BINS_POS         16u
#define LST_CONFIG_BINS_MASK        0xFFFF0000u

#define LST_CONFIG_COPIES           0x0020u
#define LST_CONFIG_COPIES_POS(l)    (4u * (l)) /* layer l+1, l = 0..5 */
#define LST_CONFIG_COPIES_MASK(l)   (0x0000000Fu << (4u * (l)))

/* LAST-EVENT SNAPSHOT */
#define LST_EV_HITS(l)              (0x0100u + 4u * (l)) /* layer l+1, l = 0..5 */
#define LST_EV_SEEDS_A              0x0118u
#define LST_EV_SEEDS_B              0x011Cu
#define LST_EV_HALTS_A              0x0120u
#define LST_EV_HALTS_B              0x0124u
#define LST_EV_NOROAD_A             0x0128u
#define LST_EV_NOROAD_B             0x012Cu
#define LST_EV_CANDS                0x0130u
#define LST_EV_TRACKS               0x0134u

#define LST_EV_INFO                 0x0138u
#define LST_EV_INFO_TAG_POS         0u
#define LST_EV_INFO_TAG_MASK        0x000000FFu
#define LST_EV_INFO_VERSION_POS     8u
#define LST_EV_INFO_VERSION_MASK    0x0000FF00u
#define LST_EV_INFO_MALFORMED_POS   16u
#define LST_EV_INFO_MALFORMED_MASK  0x00010000u
#define LST_EV_INFO_CUT_POS         17u
#define LST_EV_INFO_CUT_MASK        0x00020000u
#define LST_EV_INFO_CAND_FULL_POS   18u
#define LST_EV_INFO_CAND_FULL_MASK  0x00040000u
#define LST_EV_INFO_OUT_FULL_POS    19u
#define LST_EV_INFO_OUT_FULL_MASK   0x00080000u
#define LST_EV_INFO_LAYER_TRUNC_POS 20u
#define LST_EV_INFO_LAYER_TRUNC_MASK 0x00100000u
#define LST_EV_INFO_DROPPED_POS     21u
#define LST_EV_INFO_DROPPED_MASK    0x00200000u
#define LST_EV_INFO_ITEM_TRUNC_POS  22u
#define LST_EV_INFO_ITEM_TRUNC_MASK 0x00400000u

#define LST_EV_PREFIX               0x013Cu
#define LST_EV_PREFIX_A_POS         0u
#define LST_EV_PREFIX_A_MASK        0x000000FFu
#define LST_EV_PREFIX_B_POS         8u
#define LST_EV_PREFIX_B_MASK        0x0000FF00u

#define LST_EV_LOOP_A               0x0140u
#define LST_EV_LOOP_B               0x0144u

/* SATURATING TOTALS */
#define LST_TOT_EVENTS              0x0180u
#define LST_TOT_MALFORMED           0x0184u
#define LST_TOT_CUT                 0x0188u
#define LST_TOT_TRUNCATED           0x018Cu
#define LST_TOT_DROPPED             0x0190u
#define LST_TOT_WINDOW_DROPS        0x0194u
#define LST_TOT_FRAME_DROPS         0x0198u
#define LST_TOT_CHI_DROPS           0x019Cu
#define LST_TOT_MINHIT_DROPS        0x01A0u
#define LST_TOT_SEEDS_A             0x01A4u
#define LST_TOT_SEEDS_B             0x01A8u
#define LST_TOT_LOOP_A              0x01ACu
#define LST_TOT_LOOP_B              0x01B0u

/* INGEST TABLES, layer l+1 for l = 0..5 */
#define LST_ING_PHI_LOW(l)          (0x0200u + 16u * (l))
#define LST_ING_PHI_LOW_MASK        0x0000FFFFu
#define LST_ING_PHI_HIGH(l)         (0x0204u + 16u * (l))
#define LST_ING_PHI_HIGH_MASK       0x0000FFFFu
#define LST_ING_SHIFT(l)            (0x0208u + 16u * (l))
#define LST_ING_SHIFT_MASK          0x00000007u

/* PREDICTION FIELDS, shared by the fit and projection tables */
#define LST_C_CURV_MASK             0x0003FFFFu
#define LST_C_PHI0_MASK             0x0003FFFFu
#define LST_OFF_PHI_MASK            0x000FFFFFu
#define LST_C_Z0_MASK               0x0003FFFFu
#define LST_C_TANL_MASK             0x0003FFFFu
#define LST_OFF_Z_MASK              0x0000FFFFu

/* FIT TABLES, layer l+1 for l = 0..5 */
#define LST_FIT_C_CURV(l)           (0x0300u + 32u * (l))
#define LST_FIT_C_PHI0(l)           (0x0304u + 32u * (l))
#define LST_FIT_OFF_PHI(l)          (0x0308u + 32u * (l))
#define LST_FIT_C_Z0(l)             (0x030Cu + 32u * (l))
#define LST_FIT_C_TANL(l)           (0x0310u + 32u * (l))
#define LST_FIT_OFF_Z(l)            (0x0314u + 32u * (l))
#define LST_FIT_W_PHI(l)            (0x0318u + 32u * (l))
#define LST_FIT_W_PHI_MASK          0x0000FFFFu
#define LST_FIT_W_Z(l)              (0x031Cu + 32u * (l))
#define LST_FIT_W_Z_MASK            0x0000FFFFu

#define LST_FIT_CHI_SHIFT           0x03C0u
#define LST_FIT_CHI_SHIFT_MASK      0x0000001Fu
#define LST_FIT_CHI_CUT             0x03C4u
#define LST_FIT_CHI_CUT_MASK        0x0000FFFFu
#define LST_FIT_ETA_THR(k)          (0x03C8u + 4u * (k)) /* k = 0..2 */
#define LST_FIT_ETA_THR_MASK        0x0001FFFFu
#define LST_DUP_N                   0x03D4u
#define LST_DUP_N_MASK              0x00000007u

/* Staging words of one coefficient row, i = 0..11 in residual order */
#define LST_FIT_STAGE(i)            (0x0400u + 4u * (i))
#define LST_FIT_STAGE_MASK          0x0003FFFFu
#define LST_FIT_STAGE_COUNT         12u
#define LST_FIT_SETS                64u
#define LST_FIT_PARAMS              4u

/* ENGINE TABLES, e = 0 for engine A and 1 for engine B */
#define LST_ENG(e)                  (0x1000u + 0x1000u * (e))

#define LST_ALIGN_X(e)              (LST_ENG(e) + 0x000u)
#define LST_ALIGN_Y(e)              (LST_ENG(e) + 0x004u)
#define LST_ALIGN_RATIO_POS         0u
#define LST_ALIGN_RATIO_MASK        0x0000FFFFu
#define LST_ALIGN_OFFSET_POS        16u
#define LST_ALIGN_OFFSET_MASK       0x07FF0000u
#define LST_ALIGN_REVERSE_POS       31u
#define LST_ALIGN_REVERSE_MASK      0x80000000u

#define LST_MIN_HITS(e)             (LST_ENG(e) + 0x008u)
#define LST_MIN_HITS_MASK           0x00000007u

#define LST_RZ_DRX(e)               (LST_ENG(e) + 0x010u)
#define LST_RZ_DRX_MASK             0x0000FFFFu
#define LST_RZ_DRY(e)               (LST_ENG(e) + 0x014u)
#define LST_RZ_DRY_MASK             0x0000FFFFu
#define LST_RZ_TOL(e)               (LST_ENG(e) + 0x018u)

/* Parameter j (0 curvature, 1 phi0, 2 z0, 3 tan-lambda), input i (0 seed, 1 X, 2 Y) */
#define LST_SEED_COEF(e, j, i)      (LST_ENG(e) + 0x040u + 4u * (3u * (j) + (i)))
#define LST_SEED_COEF_MASK          0x0003FFFFu

/* Projection layer k = 0..2, in ascending layer order */
#define LST_PROJ(e, k)              (LST_ENG(e) + 0x100u + 32u * (k))
#define LST_PROJ_C_CURV(e, k)       (LST_PROJ(e, k) + 0x00u)
#define LST_PROJ_C_PHI0(e, k)       (LST_PROJ(e, k) + 0x04u)
#define LST_PROJ_OFF_PHI(e, k)      (LST_PROJ(e, k) + 0x08u)
#define LST_PROJ_C_Z0(e, k)         (LST_PROJ(e, k) + 0x0Cu)
#define LST_PROJ_C_TANL(e, k)       (LST_PROJ(e, k) + 0x10u)
#define LST_PROJ_OFF_Z(e, k)        (LST_PROJ(e, k) + 0x14u)
#define LST_PROJ_WIN(e, k)          (LST_PROJ(e, k) + 0x18u)
#define LST_PROJ_WIN_PHI_POS        0u
#define LST_PROJ_WIN_PHI_MASK       0x0000FFFFu
#define LST_PROJ_WIN_Z_POS          16u
#define LST_PROJ_WIN_Z_MASK         0x0FFF0000u
#define LST_PROJ_RANGE(e, k)        (LST_PROJ(e, k) + 0x1Cu)
#define LST_PROJ_RANGE_MASK         0x00000007u

/* Coincidence map entry m = 0..63 */
#define LST_MAP(e, m)               (LST_ENG(e) + 0x800u + 4u * (m))
#define LST_MAP_ENTRIES             64u
#define LST_MAP_FIRST_X_POS         0u
#define LST_MAP_FIRST_X_MASK        0x0000007Fu
#define LST_MAP_MASK_X_POS          8u
#define LST_MAP_MASK_X_MASK         0x00000F00u
#define LST_MAP_FIRST_Y_POS         16u
#define LST_MAP_FIRST_Y_MASK        0x007F0000u
#define LST_MAP_MASK_Y_POS          24u
#define LST_MAP_MASK_Y_MASK         0x0F000000u
#define LST_MAP_NEG_EN_POS          30u
#define LST_MAP_NEG_EN_MASK         0x40000000u
#define LST_MAP_POS_EN_POS          31u
#define LST_MAP_POS_EN_MASK         0x80000000u

#endif
