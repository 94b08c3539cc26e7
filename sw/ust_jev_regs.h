#ifndef UST_JEV_REGS_H
#define UST_JEV_REGS_H

/* register offsets */
#define UST_JEV_REG_ID          0x000u
#define UST_JEV_REG_BUILD       0x004u
#define UST_JEV_REG_BUILD2      0x008u
#define UST_JEV_REG_CTRL        0x010u
#define UST_JEV_REG_STATUS      0x014u
#define UST_JEV_REG_PUSH        0x018u
#define UST_JEV_REG_QLEVEL      0x01cu
#define UST_JEV_REG_COMP_STATUS 0x020u
#define UST_JEV_REG_COMP_POP    0x024u
#define UST_JEV_REG_IRQ_EN      0x028u
#define UST_JEV_REG_IRQ_STATUS  0x02cu
#define UST_JEV_REG_ERROR       0x030u

#define UST_JEV_ID_VALUE        0x55534a45u
#define UST_JEV_QUEUE_DEPTH     16u
#define UST_JEV_COMP_DEPTH      16u
#define UST_JEV_DESC_ALIGN      64u
#define UST_JEV_BUILD_ID        0x4au

/* BUILD and BUILD2 fields */
#define UST_JEV_BUILD_M_MAX(v)       ((v) & 0xffu)
#define UST_JEV_BUILD_LANES(v)       (((v) >> 8) & 0xffu)
#define UST_JEV_BUILD_AXI_BYTES(v)   (((v) >> 16) & 0xffu)
#define UST_JEV_BUILD_QUEUE_DEPTH(v) (((v) >> 24) & 0xffu)
#define UST_JEV_BUILD2_COMP_DEPTH(v) ((v) & 0xffu)
#define UST_JEV_BUILD2_ID(v)         (((v) >> 8) & 0xffu)

/* CTRL, STATUS, QLEVEL */
#define UST_JEV_CTRL_ENABLE         (1u << 0)
#define UST_JEV_STATUS_BUSY         (1u << 0)
#define UST_JEV_STATUS_QUEUE_FULL   (1u << 1)
#define UST_JEV_STATUS_QUEUE_EMPTY  (1u << 2)
#define UST_JEV_STATUS_COMP_WAITING (1u << 3)
#define UST_JEV_QLEVEL_MASK         0x1fu

/* COMP_POP */
#define UST_JEV_COMP_POP_VALID      (1u << 31)
#define UST_JEV_COMP_POP_TAG(v)     ((v) & 0xffffu)

/* IRQ_EN, IRQ_STATUS, ERROR */
#define UST_JEV_IRQ_COMPLETION      (1u << 0)
#define UST_JEV_ERROR_QUEUE_FULL    (1u << 0)
#define UST_JEV_ERROR_MISALIGNED    (1u << 1)

/* status word */
#define UST_JEV_STW_CODE(v)         ((v) & 0xfu)
#define UST_JEV_STW_REASON(v)       (((v) >> 8) & 0xffu)
#define UST_JEV_STW_CONVERGED       (1u << 16)
#define UST_JEV_STW_NOT_CONVERGED   (1u << 17)
#define UST_JEV_STW_NOT_PSD         (1u << 18)
#define UST_JEV_STW_RANK_DEFICIENT  (1u << 19)

/* status codes */
#define UST_JEV_ST_OK               0u
#define UST_JEV_ST_REJECTED         1u
#define UST_JEV_ST_DESC_ERROR       2u
#define UST_JEV_ST_READ_ERROR       3u
#define UST_JEV_ST_WRITE_ERROR      4u

/* reject reasons */
#define UST_JEV_RJ_M                1u
#define UST_JEV_RJ_BMAX             2u
#define UST_JEV_RJ_SWEEPS           3u
#define UST_JEV_RJ_FRAC             4u
#define UST_JEV_RJ_TAU              5u
#define UST_JEV_RJ_R_ADDR           6u
#define UST_JEV_RJ_VEC_ADDR         7u
#define UST_JEV_RJ_VAL_ADDR         8u
#define UST_JEV_RJ_REC_ADDR         9u

/* descriptor, 32-bit word offsets */
#define UST_JEV_DESC_BYTES          64u
#define UST_JEV_DESC_WORDS          16u
#define UST_JEV_DESC_SIZE           0u
#define UST_JEV_DESC_TAG            1u
#define UST_JEV_DESC_FRAC           2u
#define UST_JEV_DESC_TAU            3u
#define UST_JEV_DESC_R_ADDR         4u
#define UST_JEV_DESC_VEC_ADDR       5u
#define UST_JEV_DESC_VAL_ADDR       6u
#define UST_JEV_DESC_REC_ADDR       7u

/* descriptor word 0 */
#define UST_JEV_DESC_SIZE_WORD(m, bmax, sweeps) \
  (((m) & 0x7fu) | (((bmax) & 0x7fu) << 8) | (((sweeps) & 0xfu) << 16))
#define UST_JEV_SWEEPS_MAX          15u
#define UST_JEV_SWEEPS_DEFAULT      8u
#define UST_JEV_TAU_DEFAULT         0x37800000u

/* memory layouts, byte offsets */
#define UST_JEV_R_ELEM(r, m, size)   (64u + 4u * ((r) * (size) + (m)))
#define UST_JEV_R_BYTES(size)        (64u + 32u * (((size) * (size) + 7u) / 8u))
#define UST_JEV_VEC_ELEM(l, m, size) (64u + 4u * ((l) * (size) + (m)))
#define UST_JEV_VAL(i)               (4u * (i))

/* result record, 32-bit word offsets */
#define UST_JEV_REC_BYTES           64u
#define UST_JEV_REC_WORDS           16u
#define UST_JEV_REC_STATUS          0u
#define UST_JEV_REC_TAG             1u
#define UST_JEV_REC_EMAX            2u
#define UST_JEV_REC_SWEEPS          3u
#define UST_JEV_REC_ROTATIONS       4u
#define UST_JEV_REC_RATIO           5u
#define UST_JEV_REC_BOUT            6u
#define UST_JEV_REC_FRACTION        7u

#endif
