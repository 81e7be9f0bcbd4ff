/* Yeppoon-ASU registers and request encodings */

#ifndef ASU_REGS_H
#define ASU_REGS_H

/* Register offsets on the APB4 port */
#define ASU_REG_ID              0x000u
#define ASU_REG_CONFIG          0x004u
#define ASU_REG_CTRL            0x008u
#define ASU_REG_STATUS          0x00Cu
#define ASU_REG_MEM_BASE_LO     0x010u
#define ASU_REG_MEM_BASE_HI     0x014u
#define ASU_REG_MEM_MASK_LO     0x018u
#define ASU_REG_MEM_MASK_HI     0x01Cu
#define ASU_REG_OBJ_BASE_LO     0x020u
#define ASU_REG_OBJ_BASE_HI     0x024u
#define ASU_REG_QUOTA           0x028u
#define ASU_REG_TICK_DIV        0x02Cu
#define ASU_REG_ECC_INJECT      0x030u
#define ASU_REG_CLUSTER_ID      0x034u
#define ASU_REG_ERR_INFO        0x040u
#define ASU_REG_ERR_ADDR_LO     0x044u
#define ASU_REG_ERR_ADDR_HI     0x048u
#define ASU_REG_ERR_COUNT       0x04Cu
#define ASU_REG_IRQ_STATUS      0x050u
#define ASU_REG_IRQ_ENABLE      0x054u
#define ASU_REG_OBJ_INDEX       0x060u
#define ASU_REG_OBJ_MODE        0x064u
#define ASU_REG_OBJ_COUNT       0x068u
#define ASU_REG_OBJ_LIMIT       0x06Cu
#define ASU_REG_OBJ_THRESHOLD   0x070u
#define ASU_REG_OBJ_CMD         0x074u
#define ASU_REG_OBJ_RING        0x078u
#define ASU_REG_SRC_DOMAIN(k)   (0x080u + 4u * (unsigned)(k))
#define ASU_SRC_DOMAIN_REGS     2u
#define ASU_REG_DMA_DOMAIN      0x088u
#define ASU_REG_DOMAIN_LIMIT(d)      (0x090u + 4u * (unsigned)(d))
#define ASU_REG_DOMAIN_USE(d)        (0x0A0u + 4u * (unsigned)(d))
#define ASU_REG_DOMAIN_VIOLATION(d)  (0x0B0u + 4u * (unsigned)(d))
#define ASU_DOMAINS             4u
#define ASU_REG_ECC_COUNT       0x0C0u
#define ASU_REG_ECC_LAST        0x0C4u
#define ASU_REG_SCRUB           0x0C8u
#define ASU_REG_THRESH_PEND(k)  (0x100u + 4u * (unsigned)(k))
#define ASU_THRESH_PEND_REGS    8u
#define ASU_REG_LINK_CFG(b)     (0x200u + 4u * (unsigned)(b))
#define ASU_REG_LINK_STATE(b)   (0x240u + 4u * (unsigned)(b))
#define ASU_LINK_ENTRIES        16u

/* ID */
#define ASU_ID_VALUE            0x41535510u

/* CONFIG */
#define ASU_CONFIG_TRACKERS_SHIFT       0u
#define ASU_CONFIG_TRACKERS_MASK        0x000000FFu
#define ASU_CONFIG_WAITERS_SHIFT        8u
#define ASU_CONFIG_WAITERS_MASK         0x0000FF00u
#define ASU_CONFIG_MONITORS_SHIFT       16u
#define ASU_CONFIG_MONITORS_MASK        0x00FF0000u
#define ASU_CONFIG_LOG2_OBJECTS_SHIFT   24u
#define ASU_CONFIG_LOG2_OBJECTS_MASK    0x0F000000u
#define ASU_CONFIG_LOG2_LINES_SHIFT     28u
#define ASU_CONFIG_LOG2_LINES_MASK      0xF0000000u

/* CTRL */
#define ASU_CTRL_FLUSH_SHIFT    0u
#define ASU_CTRL_FLUSH_MASK     0x00000001u

/* STATUS */
#define ASU_STATUS_IDLE_SHIFT        0u
#define ASU_STATUS_IDLE_MASK         0x00000001u
#define ASU_STATUS_FLUSH_BUSY_SHIFT  1u
#define ASU_STATUS_FLUSH_BUSY_MASK   0x00000002u
#define ASU_STATUS_INIT_BUSY_SHIFT   2u
#define ASU_STATUS_INIT_BUSY_MASK    0x00000004u

/* Windows: the LO registers hold address bits 31:0, the HI registers bits 39:32 */
#define ASU_MEM_BASE_LO_MASK    0xFFFFFFC0u
#define ASU_MEM_BASE_HI_MASK    0x000000FFu
#define ASU_MEM_MASK_LO_MASK    0xFFFFFFC0u
#define ASU_MEM_MASK_HI_MASK    0x000000FFu
#define ASU_OBJ_BASE_LO_MASK    0xFFFFF800u
#define ASU_OBJ_BASE_HI_MASK    0x000000FFu
#define ASU_OBJ_STRIDE          8u
#define ASU_OBJ_WINDOW_BYTES    2048u

/* QUOTA, values above 32 act as 32 */
#define ASU_QUOTA_SHIFT         0u
#define ASU_QUOTA_MASK          0x0000003Fu
#define ASU_QUOTA_MAX           32u

/* TICK_DIV */
#define ASU_TICK_DIV_SHIFT      0u
#define ASU_TICK_DIV_MASK       0x0000FFFFu

/* ECC_INJECT. With USE_A and USE_B clear, ARM flips check bits 0 and 1 (word bits 116 and 117). */
#define ASU_ECC_INJECT_ARM_SHIFT     0u
#define ASU_ECC_INJECT_ARM_MASK      0x00000001u
#define ASU_ECC_INJECT_USE_A_SHIFT   1u
#define ASU_ECC_INJECT_USE_A_MASK    0x00000002u
#define ASU_ECC_INJECT_USE_B_SHIFT   2u
#define ASU_ECC_INJECT_USE_B_MASK    0x00000004u
#define ASU_ECC_INJECT_BIT_A_SHIFT   8u
#define ASU_ECC_INJECT_BIT_A_MASK    0x00007F00u
#define ASU_ECC_INJECT_BIT_B_SHIFT   16u
#define ASU_ECC_INJECT_BIT_B_MASK    0x007F0000u

/* Names of the injection register before ECC, kept for older drivers */
#define ASU_REG_PARITY_INJECT        ASU_REG_ECC_INJECT
#define ASU_PARITY_INJECT_ARM_SHIFT  ASU_ECC_INJECT_ARM_SHIFT
#define ASU_PARITY_INJECT_ARM_MASK   ASU_ECC_INJECT_ARM_MASK

/* CLUSTER_ID */
#define ASU_CLUSTER_ID_SHIFT    0u
#define ASU_CLUSTER_ID_MASK     0x00000003u

/* ERR_INFO */
#define ASU_ERR_INFO_VALID_SHIFT     0u
#define ASU_ERR_INFO_VALID_MASK      0x00000001u
#define ASU_ERR_INFO_CODE_SHIFT      4u
#define ASU_ERR_INFO_CODE_MASK       0x000000F0u
#define ASU_ERR_INFO_SOURCE_SHIFT    8u
#define ASU_ERR_INFO_SOURCE_MASK     0x00001F00u
#define ASU_ERR_INFO_TAG_SHIFT       16u
#define ASU_ERR_INFO_TAG_MASK        0x003F0000u

/* ERR_ADDR_HI */
#define ASU_ERR_ADDR_HI_MASK    0x000000FFu

/* ERR_COUNT */
#define ASU_ERR_COUNT_SHIFT     0u
#define ASU_ERR_COUNT_MASK      0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define ASU_IRQ_ERROR_SHIFT      0u
#define ASU_IRQ_ERROR_MASK       0x00000001u
#define ASU_IRQ_THRESHOLD_SHIFT  1u
#define ASU_IRQ_THRESHOLD_MASK   0x00000002u
#define ASU_IRQ_DOMAIN_SHIFT     2u
#define ASU_IRQ_DOMAIN_MASK      0x00000004u

/* IRQ_STATUS: bit 4 + d is set while a pending bit of domain d is set */
#define ASU_IRQ_STATUS_THRESHOLD_DOMAIN_SHIFT   4u
#define ASU_IRQ_STATUS_THRESHOLD_DOMAIN_MASK    0x000000F0u

/* IRQ_ENABLE: THRESHOLD enables domain 0's line, bit 2 + d that of domain d = 1 to 3 */
#define ASU_IRQ_ENABLE_THRESHOLD_DOMAIN_SHIFT   3u
#define ASU_IRQ_ENABLE_THRESHOLD_DOMAIN_MASK    0x00000038u

/* CORRECTED sits at different bits of IRQ_STATUS and IRQ_ENABLE */
#define ASU_IRQ_STATUS_CORRECTED_SHIFT          3u
#define ASU_IRQ_STATUS_CORRECTED_MASK           0x00000008u
#define ASU_IRQ_ENABLE_CORRECTED_SHIFT          6u
#define ASU_IRQ_ENABLE_CORRECTED_MASK           0x00000040u

/* OBJ_INDEX */
#define ASU_OBJ_INDEX_SHIFT     0u
#define ASU_OBJ_INDEX_MASK      0x000000FFu

/* OBJ_MODE */
#define ASU_OBJ_MODE_MODE_SHIFT        0u
#define ASU_OBJ_MODE_MODE_MASK         0x00000007u
#define ASU_OBJ_MODE_GENERATION_SHIFT  4u
#define ASU_OBJ_MODE_GENERATION_MASK   0x00000010u
#define ASU_OBJ_MODE_WAITERS_SHIFT     5u
#define ASU_OBJ_MODE_WAITERS_MASK      0x00000020u
#define ASU_OBJ_MODE_HELD_SHIFT        6u
#define ASU_OBJ_MODE_HELD_MASK         0x00000040u
#define ASU_OBJ_MODE_DOMAIN_SHIFT      8u
#define ASU_OBJ_MODE_DOMAIN_MASK       0x00000300u

/* OBJ_CMD */
#define ASU_OBJ_CMD_READ        1u
#define ASU_OBJ_CMD_WRITE       2u

/* OBJ_RING: HEAD goes to the ring on OBJ_CMD WRITE, TAIL is loaded by READ */
#define ASU_OBJ_RING_HEAD_SHIFT        0u
#define ASU_OBJ_RING_HEAD_MASK         0x0000FFFFu
#define ASU_OBJ_RING_TAIL_SHIFT        16u
#define ASU_OBJ_RING_TAIL_MASK         0xFFFF0000u
#define ASU_RING_SIZE_MAX              65535u

/* LINK_CFG: an entry with ENABLE set must have ROOT and this cluster in MASK */
#define ASU_LINK_CFG_ENABLE_SHIFT      0u
#define ASU_LINK_CFG_ENABLE_MASK       0x00000001u
#define ASU_LINK_CFG_ROOT_SHIFT        4u
#define ASU_LINK_CFG_ROOT_MASK         0x00000030u
#define ASU_LINK_CFG_MASK_SHIFT        8u
#define ASU_LINK_CFG_MASK_MASK         0x00000F00u
#define ASU_LINK_CFG_EPOCH_SHIFT       16u
#define ASU_LINK_CFG_EPOCH_MASK        0x000F0000u

/* LINK_STATE: a disabled entry keeps what an abort left until LINK_CFG is written */
#define ASU_LINK_STATE_GENERATION_SHIFT        0u
#define ASU_LINK_STATE_GENERATION_MASK         0x00000001u
#define ASU_LINK_STATE_ARRIVED_SHIFT           4u
#define ASU_LINK_STATE_ARRIVED_MASK            0x000000F0u
#define ASU_LINK_STATE_OWED_SHIFT              8u
#define ASU_LINK_STATE_OWED_MASK               0x00000F00u
#define ASU_LINK_STATE_OWED_ABORT_SHIFT        12u
#define ASU_LINK_STATE_OWED_ABORT_MASK         0x00001000u
#define ASU_LINK_STATE_LOCAL_OWED_SHIFT        13u
#define ASU_LINK_STATE_LOCAL_OWED_MASK         0x00002000u
#define ASU_LINK_STATE_LOCAL_ABORT_SHIFT       14u
#define ASU_LINK_STATE_LOCAL_ABORT_MASK        0x00004000u
#define ASU_LINK_STATE_LOCAL_GENERATION_SHIFT  15u
#define ASU_LINK_STATE_LOCAL_GENERATION_MASK   0x00008000u

/* SRC_DOMAIN and DMA_DOMAIN: two bits per source or AXI ID, 16 to a register */
#define ASU_DOMAIN_BITS                2u
#define ASU_DOMAIN_MASK                0x3u
#define ASU_DOMAINS_PER_REG            16u

/* DOMAIN_LIMIT and DOMAIN_USE. A cap above its resource's size acts as the
   size, and a TRACKER cap of 32 or more is no cap. */
#define ASU_DOMAIN_POOL_SHIFT          0u
#define ASU_DOMAIN_POOL_MASK           0x0000007Fu
#define ASU_DOMAIN_MONITOR_SHIFT       8u
#define ASU_DOMAIN_MONITOR_MASK        0x00003F00u
#define ASU_DOMAIN_TRACKER_SHIFT       16u
#define ASU_DOMAIN_TRACKER_MASK        0x003F0000u

/* DOMAIN_VIOLATION, saturating; a write with any byte enabled clears it */
#define ASU_DOMAIN_VIOLATION_SHIFT     0u
#define ASU_DOMAIN_VIOLATION_MASK      0x0000FFFFu

/* ECC_COUNT, saturating; a write with any byte enabled clears it */
#define ASU_ECC_COUNT_SHIFT            0u
#define ASU_ECC_COUNT_MASK             0x0000FFFFu

/* ECC_LAST */
#define ASU_ECC_LAST_SHIFT             0u
#define ASU_ECC_LAST_MASK              0x000000FFu

/* SCRUB: PENDING and NEXT are read only, INTERVAL 0 acts as 1 */
#define ASU_SCRUB_ENABLE_SHIFT         0u
#define ASU_SCRUB_ENABLE_MASK          0x00000001u
#define ASU_SCRUB_PENDING_SHIFT        1u
#define ASU_SCRUB_PENDING_MASK         0x00000002u
#define ASU_SCRUB_INTERVAL_SHIFT       8u
#define ASU_SCRUB_INTERVAL_MASK        0x0000FF00u
#define ASU_SCRUB_NEXT_SHIFT           16u
#define ASU_SCRUB_NEXT_MASK            0x00FF0000u

/* Object modes */
#define ASU_MODE_OFF            0u
#define ASU_MODE_CREDIT         1u
#define ASU_MODE_FLAG           2u
#define ASU_MODE_BARRIER        3u
#define ASU_MODE_RING           4u

/* 64-bit response data of object operations. READ and doorbell reads return
   the state in this layout, and ring grants carry their first slot in SLOT. */
#define ASU_OBJ_DATA_COUNT_SHIFT        0u
#define ASU_OBJ_DATA_COUNT_MASK         0x00000000FFFFFFFFull
#define ASU_OBJ_DATA_GENERATION_SHIFT   32u
#define ASU_OBJ_DATA_GENERATION_MASK    0x0000000100000000ull
#define ASU_OBJ_DATA_MODE_LOW_SHIFT     33u
#define ASU_OBJ_DATA_MODE_LOW_MASK      0x0000000600000000ull
#define ASU_OBJ_DATA_WAITERS_SHIFT      35u
#define ASU_OBJ_DATA_WAITERS_MASK       0x0000000800000000ull
#define ASU_OBJ_DATA_HELD_SHIFT         36u
#define ASU_OBJ_DATA_HELD_MASK          0x0000001000000000ull
#define ASU_OBJ_DATA_MODE_HIGH_SHIFT    37u
#define ASU_OBJ_DATA_MODE_HIGH_MASK     0x0000002000000000ull
#define ASU_OBJ_DATA_SLOT_SHIFT         48u
#define ASU_OBJ_DATA_SLOT_MASK          0xFFFF000000000000ull

/* Request opcodes */
#define ASU_OP_AMO_SWAP         0x00u
#define ASU_OP_AMO_ADD          0x01u
#define ASU_OP_AMO_XOR          0x02u
#define ASU_OP_AMO_AND          0x03u
#define ASU_OP_AMO_OR           0x04u
#define ASU_OP_AMO_MIN          0x05u
#define ASU_OP_AMO_MAX          0x06u
#define ASU_OP_AMO_MINU         0x07u
#define ASU_OP_AMO_MAXU         0x08u
#define ASU_OP_CAS              0x09u
#define ASU_OP_CAS_NEW          0x0Au
#define ASU_OP_ARM              0x0Bu
#define ASU_OP_OBJ_POST         0x10u
#define ASU_OP_OBJ_TAKE         0x11u
#define ASU_OP_OBJ_TRY_TAKE     0x12u
#define ASU_OP_OBJ_SET          0x13u
#define ASU_OP_OBJ_CLEAR        0x14u
#define ASU_OP_OBJ_WAIT         0x15u
#define ASU_OP_OBJ_ARRIVE       0x16u
#define ASU_OP_OBJ_READ         0x17u

/* Request sizes */
#define ASU_SIZE_32             0u
#define ASU_SIZE_64             1u

/* Response status */
#define ASU_ST_OK               0u
#define ASU_ST_FAIL             1u
#define ASU_ST_RETRY            2u
#define ASU_ST_TIMEOUT          3u
#define ASU_ST_ERROR            4u

/* Error codes in ERR_INFO.CODE */
#define ASU_ERR_NONE            0x0u
#define ASU_ERR_ADDR            0x1u
#define ASU_ERR_ALIGN           0x2u
#define ASU_ERR_OPCODE          0x3u
#define ASU_ERR_WINDOW          0x4u
#define ASU_ERR_CAS_BEAT        0x5u
#define ASU_ERR_ABORT           0x6u
#define ASU_ERR_OBJ_OFF         0x7u
#define ASU_ERR_OBJ_MODE        0x8u
#define ASU_ERR_OBJ_LIMIT       0x9u
#define ASU_ERR_OBJ_AMOUNT      0xAu
#define ASU_ERR_ECC             0xBu
#define ASU_ERR_RECONFIG        0xCu
#define ASU_ERR_DOORBELL        0xDu
#define ASU_ERR_HELD            0xEu
#define ASU_ERR_LINK            0xFu

/* Name of ASU_ERR_ECC before ECC, kept for older drivers */
#define ASU_ERR_PARITY          ASU_ERR_ECC

/* Link messages, also in ERR_ADDR_LO of an ERR_LINK log entry */
#define ASU_LINK_MSG_BITS                  15u
#define ASU_LINK_MSG_GENERATION_SHIFT      0u
#define ASU_LINK_MSG_GENERATION_MASK       0x00000001u
#define ASU_LINK_MSG_EPOCH_SHIFT           1u
#define ASU_LINK_MSG_EPOCH_MASK            0x0000001Eu
#define ASU_LINK_MSG_BARRIER_SHIFT         5u
#define ASU_LINK_MSG_BARRIER_MASK          0x000001E0u
#define ASU_LINK_MSG_SOURCE_SHIFT          9u
#define ASU_LINK_MSG_SOURCE_MASK           0x00000600u
#define ASU_LINK_MSG_DESTINATION_SHIFT     11u
#define ASU_LINK_MSG_DESTINATION_MASK      0x00001800u
#define ASU_LINK_MSG_KIND_SHIFT            13u
#define ASU_LINK_MSG_KIND_MASK             0x00006000u

/* Link message kinds */
#define ASU_LINK_ARRIVE         0u
#define ASU_LINK_RELEASE        1u
#define ASU_LINK_ABORT          2u

/* Drop reasons in ERR_INFO.TAG of an ERR_LINK log entry */
#define ASU_LINK_DROP_NONE        0x0u
#define ASU_LINK_DROP_DISABLED    0x1u
#define ASU_LINK_DROP_EPOCH       0x2u
#define ASU_LINK_DROP_NOT_ROOT    0x3u
#define ASU_LINK_DROP_SOURCE      0x4u
#define ASU_LINK_DROP_COUNTED     0x5u
#define ASU_LINK_DROP_GENERATION  0x6u
#define ASU_LINK_DROP_OWED        0x7u
#define ASU_LINK_DROP_NO_EFFECT   0x8u
#define ASU_LINK_DROP_FORMAT      0x9u

#endif /* ASU_REGS_H */
