#ifndef PRS_REGS_H
#define PRS_REGS_H

/* Purlin-RSP register map, byte offsets from the APB base */

#define PRS_ID                  0x0000u
#define PRS_VERSION             0x0004u
#define PRS_CTRL                0x0008u
#define PRS_STATUS              0x000Cu
#define PRS_CUBE0_LO            0x0010u
#define PRS_CUBE0_HI            0x0014u
#define PRS_CUBE1_LO            0x0018u
#define PRS_CUBE1_HI            0x001Cu
#define PRS_HALF_SIZE           0x0020u
#define PRS_RING_LO             0x0024u
#define PRS_RING_HI             0x0028u
#define PRS_RING_SIZE           0x002Cu
#define PRS_RING_HEAD           0x0030u
#define PRS_RING_TAIL           0x0034u
#define PRS_RING_THRESH         0x0038u
#define PRS_COMMIT_CRC          0x0040u
#define PRS_COMMIT_FRAME        0x0044u
#define PRS_COMMIT              0x0048u
#define PRS_COMMIT_STATUS       0x004Cu
#define PRS_SLOT_STATE          0x0050u
#define PRS_FRAME_COUNT         0x0054u
#define PRS_IRQ_STATUS          0x0060u
#define PRS_IRQ_ENABLE          0x0064u
#define PRS_ERR_MINOR_COUNT     0x0070u
#define PRS_ERR_MAJOR_COUNT     0x0074u
#define PRS_ERR_LAST_MINOR      0x0078u
#define PRS_ERR_LAST_MAJOR      0x007Cu
#define PRS_ERR_CLEAR           0x0080u
#define PRS_AXI_RD_CFG(n)       (0x0090u + 4u * (n))
#define PRS_AXI_WR_CFG(n)       (0x00A0u + 4u * (n))
#define PRS_AXI_CAPTURE         0x00ACu
#define PRS_ECC_INJECT          0x00B0u
#define PRS_ECC_CORR_COUNT      0x00B4u
#define PRS_ECC_UNCORR_COUNT    0x00B8u
#define PRS_ECC_LAST            0x00BCu
#define PRS_FRAMES_DONE         0x00C0u
#define PRS_FRAMES_ABORTED      0x00C4u
#define PRS_FRAMES_DROPPED      0x00C8u
#define PRS_DET_DROPPED         0x00CCu
#define PRS_AXI_ERRORS          0x00D0u
#define PRS_ERR_FIRST_MINOR     0x00D8u
#define PRS_ERR_FIRST_MAJOR     0x00DCu
#define PRS_SHADOW_BASE         0x8000u
#define PRS_SHADOW(slot, word)  (PRS_SHADOW_BASE + ((slot) << 13) + ((word) << 2))

#define PRS_ID_VALUE            0x50525331u
#define PRS_VERSION_VALUE       0x00010000u

/* CTRL */
#define PRS_CTRL_ENABLE         (1u << 0)

/* STATUS */
#define PRS_STATUS_ENABLED      (1u << 0)
#define PRS_STATUS_CAPTURE      (1u << 1)
#define PRS_STATUS_PROCESS      (1u << 2)
#define PRS_STATUS_RUN_VALID    (1u << 4)
#define PRS_STATUS_RUN_SLOT_SHIFT 5
#define PRS_STATUS_RUN_SLOT_MASK  (3u << 5)
#define PRS_STATUS_NEXT_FRAME_SHIFT 16

/* RING_HEAD and RING_TAIL; a tail write past the head or at or above RING_SIZE gets PSLVERR */
#define PRS_RING_INDEX_MASK     0x000FFFFFu
#define PRS_RING_WRAP           (1u << 31)
#define PRS_RING_MIN_RECORDS    64u
#define PRS_RING_MAX_RECORDS    (1u << 20)

/* COMMIT_FRAME */
#define PRS_COMMIT_FRAME_MASK   0x0000FFFFu
#define PRS_COMMIT_AT_FRAME     (1u << 16)

/* COMMIT_STATUS */
#define PRS_CS_RESULT_MASK      0x7u
#define PRS_CS_NONE             0u
#define PRS_CS_BUSY             1u
#define PRS_CS_ARMED            2u
#define PRS_CS_ACTIVE           3u
#define PRS_CS_REJECTED         4u
#define PRS_CS_REASON_SHIFT     4
#define PRS_CS_REASON_MASK      (0x1Fu << 4)
#define PRS_CS_SLOT_SHIFT       10
#define PRS_CS_SLOT_MASK        (3u << 10)
#define PRS_CS_FRAME_VALID      (1u << 12)
#define PRS_CS_FRAME_SHIFT      16

/* SLOT_STATE, a 3-bit state in each 4-bit field */
#define PRS_SLOT_STATE_OF(v, s) (((v) >> (4u * (s))) & 0x7u)
#define PRS_SLOT_IDLE           0u
#define PRS_SLOT_CHECKING       1u
#define PRS_SLOT_LOADING        2u
#define PRS_SLOT_ARMED          3u
#define PRS_SLOT_ACTIVE         4u

/* IRQ_STATUS and IRQ_ENABLE */
#define PRS_IRQ_FRAME           (1u << 0)
#define PRS_IRQ_RING            (1u << 1)
#define PRS_IRQ_PROFILE         (1u << 2)
#define PRS_IRQ_ERROR           (1u << 3)

/* ERR_LAST_* and ERR_FIRST_* */
#define PRS_ERR_REASON_MASK     0x1Fu
#define PRS_ERR_FRAME_SHIFT     16

/* ERR_CLEAR */
#define PRS_ERR_CLEAR_MINOR     (1u << 0)
#define PRS_ERR_CLEAR_MAJOR     (1u << 1)

/* AXI_RD_CFG and AXI_WR_CFG */
#define PRS_AXI_PRIO_SHIFT      0
#define PRS_AXI_PRIO_MASK       (3u << 0)
#define PRS_AXI_LIMIT_SHIFT     4
#define PRS_AXI_LIMIT_MASK      (0x1Fu << 4)
#define PRS_AXI_QOS_SHIFT       12
#define PRS_AXI_QOS_MASK        (0xFu << 12)

/* AXI_CAPTURE */
#define PRS_AXI_CUBE_RESERVE_SHIFT  0
#define PRS_AXI_CUBE_RESERVE_MASK   (0x1Fu << 0)
#define PRS_AXI_DFFT_LIMIT_SHIFT    8
#define PRS_AXI_DFFT_LIMIT_MASK     (0x1Fu << 8)

/* ECC_INJECT and ECC_LAST */
#define PRS_ECC_RAM_MASK        0x1Fu
#define PRS_ECC_DOUBLE          (1u << 8)
#define PRS_ECC_ARM             (1u << 31)
#define PRS_ECC_ADDR_SHIFT      16
#define PRS_ECC_INJECT_INST(n)  (((n) & 0x3Fu) << 16)
#define PRS_ECC_LAST_INST_SHIFT 9
#define PRS_ECC_LAST_INST_MASK  (0x3Fu << 9)

/* read ports and write ports of the memory master */
#define PRS_RD_PORT_DFFT        0u
#define PRS_RD_PORT_GATHER      1u
#define PRS_RD_PORT_STEER       2u
#define PRS_RD_PORT_SEQ         3u
#define PRS_WR_PORT_CUBE        0u
#define PRS_WR_PORT_DFFT        1u
#define PRS_WR_PORT_POST        2u

/* ram identifiers for ECC_INJECT and ECC_LAST */
#define PRS_RAM_SHADOW          0u
#define PRS_RAM_RWIN            1u
#define PRS_RAM_DWIN            2u
#define PRS_RAM_CAL             3u
#define PRS_RAM_IQ              4u
#define PRS_RAM_RFFT_DLY        6u
#define PRS_RAM_RFFT_REO        7u
#define PRS_RAM_CUBE_BUF        8u
#define PRS_RAM_DFFT_CT         9u
#define PRS_RAM_DFFT_DLY        10u
#define PRS_RAM_DFFT_TR         11u
#define PRS_RAM_CFAR_LINE       12u
#define PRS_RAM_CFAR_DET        13u
#define PRS_RAM_ANGLE_VEC       14u
#define PRS_RAM_ANGLE_ACC       15u
#define PRS_RAM_POST_BUF        16u
#define PRS_RAM_AXI_WBUF        17u
#define PRS_RAM_DFFT_WBUF       20u
#define PRS_RAM_ANGLE_STR       21u
#define PRS_RAM_ANGLE_DSC       22u
#define PRS_RAM_CFAR_FOLD       23u
#define PRS_RAM_CFAR_BAND       24u
#define PRS_RAM_STEER_REO       25u

/* reason codes in COMMIT_STATUS, ERR_FIRST_*, ERR_LAST_* and frame records */
#define PRS_RSN_NONE            0u
#define PRS_RSN_GROUP_ORDER     1u
#define PRS_RSN_CHIRP_START     2u
#define PRS_RSN_CHIRP_END       3u
#define PRS_RSN_SAMPLE_COUNT    4u
#define PRS_RSN_CHIRP_COUNT     5u
#define PRS_RSN_FRAME_START     6u
#define PRS_RSN_CHIRP_TIMEOUT   7u
#define PRS_RSN_CAPTURE_OVR     8u
#define PRS_RSN_NO_HALF         9u
#define PRS_RSN_NO_SLOT         10u
#define PRS_RSN_ECC_DATA        11u
#define PRS_RSN_ECC_TABLE       12u
#define PRS_RSN_AXI_RESP        13u
#define PRS_RSN_STEER_CRC       14u
#define PRS_RSN_WATCHDOG        15u
#define PRS_RSN_INGRESS_RESET   16u
#define PRS_RSN_COMMIT_CRC      17u
#define PRS_RSN_COMMIT_RANGE    18u
#define PRS_RSN_COMMIT_FOOT     19u
#define PRS_RSN_COMMIT_BUSY     20u
#define PRS_RSN_COMMIT_PENDING  21u
#define PRS_RSN_COMMIT_STEER    22u
#define PRS_RSN_COMMIT_FRAME    23u
#define PRS_RSN_COMMIT_ECC      24u
#define PRS_RSN_DET_FIFO        25u
#define PRS_RSN_DET_MAX         26u
#define PRS_RSN_RING_FULL       27u
#define PRS_RSN_RING_NORECORD   28u
#define PRS_RSN_APB_BUSY_SLOT   29u
#define PRS_RSN_ECC_CORR        30u

/* slot image, word offsets */
#define PRS_IMG_WORDS           2048u
#define PRS_IMG_CAPTURE         0u
#define PRS_IMG_DFE             1u
#define PRS_IMG_TIMING          2u
#define PRS_IMG_WATCHDOG        3u
#define PRS_IMG_DOPPLER         4u
#define PRS_IMG_CFAR0           5u
#define PRS_IMG_CFAR1           6u
#define PRS_IMG_ANGLE           7u
#define PRS_IMG_STEER_LO        8u
#define PRS_IMG_STEER_HI        9u
#define PRS_IMG_STEER_CRC       10u
#define PRS_IMG_RWIN            64u
#define PRS_IMG_DWIN            576u
#define PRS_IMG_CAL             832u
#define PRS_IMG_IQ              1024u
#define PRS_IMG_BAND            1040u

/* CAPTURE word */
#define PRS_CAP_RANGE_LOG2(x)   (((x) & 0xFu) << 0)
#define PRS_CAP_DEC(x)          (((x) & 0x3u) << 4)
#define PRS_CAP_DDM             (1u << 8)
#define PRS_CAP_NTX(x)          (((x) & 0xFu) << 12)
#define PRS_CAP_LOOPS(x)        (((x) & 0x3FFu) << 16)

/* DFE word */
#define PRS_DFE_DC_SHIFT(x)     (((x) & 0xFu) << 0)
#define PRS_DFE_BLANK_LEN(x)    (((x) & 0xFu) << 4)
#define PRS_DFE_BLANK_THRESH(x) (((x) & 0xFFFFu) << 16)

/* DOPPLER word */
#define PRS_DOP_LOG2(x)         (((x) & 0xFu) << 0)
#define PRS_DOP_SHIFT(x)        (((x) & 0xFu) << 4)
#define PRS_DOP_BANDS_LOG2(x)   (((x) & 0x7u) << 8)

/* CFAR0 word */
#define PRS_CFAR_MODE(x)        (((x) & 0x3u) << 0)
#define PRS_CFAR_COMB(x)        (((x) & 0x3u) << 2)
#define PRS_CFAR_RG_GUARD(x)    (((x) & 0x7u) << 4)
#define PRS_CFAR_RG_TRAIN_LOG2(x) (((x) & 0x3u) << 8)
#define PRS_CFAR_DP_GUARD(x)    (((x) & 0x7u) << 12)
#define PRS_CFAR_DP_TRAIN_LOG2(x) (((x) & 0x7u) << 16)
#define PRS_CFAR_OS_K_RANGE(x)  (((x) & 0xFu) << 20)
#define PRS_CFAR_OS_K_DOP(x)    (((x) & 0x1Fu) << 24)
#define PRS_CFAR_POLICY_DROP    (1u << 31)

/* CFAR1 word */
#define PRS_CFAR_ALPHA(x)       (((x) & 0xFFFFu) << 0)
#define PRS_CFAR_INT_SHIFT(x)   (((x) & 0xFu) << 16)
#define PRS_CFAR_MAX_DETS(x)    (((x) & 0x7FFu) << 20)

/* ANGLE word */
#define PRS_ANGLE_N_AZ(x)       (((x) & 0x1FFu) << 0)
#define PRS_ANGLE_N_EL(x)       (((x) & 0x1FFu) << 16)
#define PRS_ANGLE_BEAM_SHIFT(x) (((x) & 0xFu) << 28)

#endif
