#ifndef LGN_IOMMU_REGS_H
#define LGN_IOMMU_REGS_H

/* register offsets (32-bit registers, byte offsets on the APB port) */
#define LGN_REG_ID                  0x000u
#define LGN_REG_CAP                 0x004u
#define LGN_REG_CTRL                0x008u
#define LGN_REG_VERSION             0x00Cu
#define LGN_REG_DDT_BASE_LO         0x010u
#define LGN_REG_DDT_BASE_HI         0x014u
#define LGN_REG_CQ_BASE_LO          0x020u
#define LGN_REG_CQ_BASE_HI          0x024u
#define LGN_REG_CQ_SIZE             0x028u
#define LGN_REG_CQ_HEAD             0x02Cu
#define LGN_REG_CQ_TAIL             0x030u
#define LGN_REG_CQ_CTRL             0x034u
#define LGN_REG_CQ_STATUS           0x038u
#define LGN_REG_FQ_BASE_LO          0x040u
#define LGN_REG_FQ_BASE_HI          0x044u
#define LGN_REG_FQ_SIZE             0x048u
#define LGN_REG_FQ_HEAD             0x04Cu
#define LGN_REG_FQ_TAIL             0x050u
#define LGN_REG_FQ_CTRL             0x054u
#define LGN_REG_FQ_STATUS           0x058u
#define LGN_REG_IRQ_STATUS          0x060u
#define LGN_REG_IRQ_ENABLE          0x064u
#define LGN_REG_FQ_MSI_ADDR_LO      0x068u
#define LGN_REG_FQ_MSI_ADDR_HI      0x06Cu
#define LGN_REG_FQ_MSI_DATA         0x070u
#define LGN_REG_PWR_CTRL            0x080u
#define LGN_REG_PWR_STATUS          0x084u
#define LGN_REG_RESUME              0x088u
#define LGN_REG_PQ_BASE_LO          0x090u
#define LGN_REG_PQ_BASE_HI          0x094u
#define LGN_REG_PQ_SIZE             0x098u
#define LGN_REG_PQ_HEAD             0x09Cu
#define LGN_REG_PQ_TAIL             0x0A0u
#define LGN_REG_PQ_CTRL             0x0A4u
#define LGN_REG_PQ_STATUS           0x0A8u
#define LGN_REG_PQ_MSI_ADDR_LO      0x0ACu
#define LGN_REG_PQ_MSI_ADDR_HI      0x0B0u
#define LGN_REG_PQ_MSI_DATA         0x0B4u

/* performance counters, read only, any write clears */
#define LGN_REG_PERF_XLATE_P0       0x100u
#define LGN_REG_PERF_XLATE_P1       0x104u
#define LGN_REG_PERF_XLATE_P2       0x108u
#define LGN_REG_PERF_XLATE_P3       0x10Cu
#define LGN_REG_PERF_UTLB_HIT_P0    0x110u
#define LGN_REG_PERF_UTLB_HIT_P1    0x114u
#define LGN_REG_PERF_UTLB_HIT_P2    0x118u
#define LGN_REG_PERF_UTLB_HIT_P3    0x11Cu
#define LGN_REG_PERF_TLB_LOOKUP     0x120u
#define LGN_REG_PERF_TLB_HIT        0x124u
#define LGN_REG_PERF_TLB_SRAM_READ  0x128u
#define LGN_REG_PERF_WALK_START     0x12Cu
#define LGN_REG_PERF_WALK_READ      0x130u
#define LGN_REG_PERF_FAULT_RECORD   0x134u
#define LGN_REG_PERF_IDLE_GATED     0x138u
#define LGN_REG_PERF_PRQ_RECORD     0x13Cu
#define LGN_REG_PERF_PRQ_AUTO       0x140u
#define LGN_PERF_COUNT_SHIFT        0
#define LGN_PERF_COUNT_MASK         0xFFFFFFFFu

/* reset values */
#define LGN_ID_RESET                0x4C474E01u
#define LGN_CAP_RESET               0x000803F4u
#define LGN_CTRL_RESET              0x00000010u
#define LGN_VERSION_RESET           0x00000101u
#define LGN_DDT_BASE_LO_RESET       0x00000000u
#define LGN_DDT_BASE_HI_RESET       0x00000000u
#define LGN_CQ_BASE_LO_RESET        0x00000000u
#define LGN_CQ_BASE_HI_RESET        0x00000000u
#define LGN_CQ_SIZE_RESET           0x00000000u
#define LGN_CQ_HEAD_RESET           0x00000000u
#define LGN_CQ_TAIL_RESET           0x00000000u
#define LGN_CQ_CTRL_RESET           0x00000000u
#define LGN_CQ_STATUS_RESET         0x00000000u
#define LGN_FQ_BASE_LO_RESET        0x00000000u
#define LGN_FQ_BASE_HI_RESET        0x00000000u
#define LGN_FQ_SIZE_RESET           0x00000000u
#define LGN_FQ_HEAD_RESET           0x00000000u
#define LGN_FQ_TAIL_RESET           0x00000000u
#define LGN_FQ_CTRL_RESET           0x00000000u
#define LGN_FQ_STATUS_RESET         0x00000000u
#define LGN_IRQ_STATUS_RESET        0x00000000u
#define LGN_IRQ_ENABLE_RESET        0x00000000u
#define LGN_FQ_MSI_ADDR_LO_RESET    0x00000000u
#define LGN_FQ_MSI_ADDR_HI_RESET    0x00000000u
#define LGN_FQ_MSI_DATA_RESET       0x00000000u
#define LGN_PWR_CTRL_RESET          0x00001000u
#define LGN_PWR_STATUS_RESET        0x00000000u
#define LGN_RESUME_RESET            0x00000000u
#define LGN_PQ_BASE_LO_RESET        0x00000000u
#define LGN_PQ_BASE_HI_RESET        0x00000000u
#define LGN_PQ_SIZE_RESET           0x00000000u
#define LGN_PQ_HEAD_RESET           0x00000000u
#define LGN_PQ_TAIL_RESET           0x00000000u
#define LGN_PQ_CTRL_RESET           0x00000000u
#define LGN_PQ_STATUS_RESET         0x00000000u
#define LGN_PQ_MSI_ADDR_LO_RESET    0x00000000u
#define LGN_PQ_MSI_ADDR_HI_RESET    0x00000000u
#define LGN_PQ_MSI_DATA_RESET       0x00000000u
#define LGN_PERF_RESET              0x00000000u

/* ID */
#define LGN_ID_VALUE_SHIFT          0
#define LGN_ID_VALUE_MASK           0xFFFFFFFFu
#define LGN_ID_VALUE                0x4C474E01u

/* CAP */
#define LGN_CAP_PORTS_SHIFT         0
#define LGN_CAP_PORTS_MASK          0x0000000Fu
#define LGN_CAP_SV39_SHIFT          4
#define LGN_CAP_SV39_MASK           0x00000010u
#define LGN_CAP_SV48_SHIFT          5
#define LGN_CAP_SV48_MASK           0x00000020u
#define LGN_CAP_SV39X4_SHIFT        6
#define LGN_CAP_SV39X4_MASK         0x00000040u
#define LGN_CAP_SV48X4_SHIFT        7
#define LGN_CAP_SV48X4_MASK         0x00000080u
#define LGN_CAP_ADE_SHIFT           8
#define LGN_CAP_ADE_MASK            0x00000100u
#define LGN_CAP_PRI_SHIFT           9
#define LGN_CAP_PRI_MASK            0x00000200u
#define LGN_CAP_WALK_SLOTS_SHIFT    16
#define LGN_CAP_WALK_SLOTS_MASK     0x000F0000u

/* CTRL */
#define LGN_CTRL_DIR_MODE_SHIFT     0
#define LGN_CTRL_DIR_MODE_MASK      0x00000003u
#define LGN_CTRL_PF_DIST_SHIFT      4
#define LGN_CTRL_PF_DIST_MASK       0x00000030u
#define LGN_DIR_MODE_OFF            0u
#define LGN_DIR_MODE_BARE           1u
#define LGN_DIR_MODE_TWO_LEVEL      2u
#define LGN_PF_DIST_OFF             0u
#define LGN_PF_DIST_ONE             1u
#define LGN_PF_DIST_TWO             2u

/* VERSION */
#define LGN_VERSION_MINOR_SHIFT     0
#define LGN_VERSION_MINOR_MASK      0x000000FFu
#define LGN_VERSION_MAJOR_SHIFT     8
#define LGN_VERSION_MAJOR_MASK      0x0000FF00u

/* directory root */
#define LGN_DDT_BASE_LO_ADDR_SHIFT  13
#define LGN_DDT_BASE_LO_ADDR_MASK   0xFFFFE000u
#define LGN_DDT_BASE_HI_ADDR_SHIFT  0
#define LGN_DDT_BASE_HI_ADDR_MASK   0x0000FFFFu

/* command queue */
#define LGN_CQ_BASE_LO_ADDR_SHIFT   12
#define LGN_CQ_BASE_LO_ADDR_MASK    0xFFFFF000u
#define LGN_CQ_BASE_HI_ADDR_SHIFT   0
#define LGN_CQ_BASE_HI_ADDR_MASK    0x0000FFFFu
#define LGN_CQ_SIZE_LOG2_SHIFT      0
#define LGN_CQ_SIZE_LOG2_MASK       0x0000000Fu
#define LGN_CQ_HEAD_INDEX_SHIFT     0
#define LGN_CQ_HEAD_INDEX_MASK      0x00000FFFu
#define LGN_CQ_TAIL_INDEX_SHIFT     0
#define LGN_CQ_TAIL_INDEX_MASK      0x00000FFFu
#define LGN_CQ_CTRL_EN_SHIFT        0
#define LGN_CQ_CTRL_EN_MASK         0x00000001u
#define LGN_CQ_STATUS_BUSY_SHIFT    0
#define LGN_CQ_STATUS_BUSY_MASK     0x00000001u
#define LGN_CQ_STATUS_ERR_SHIFT     1
#define LGN_CQ_STATUS_ERR_MASK      0x00000002u
#define LGN_CQ_STATUS_ERR_CODE_SHIFT 4
#define LGN_CQ_STATUS_ERR_CODE_MASK 0x000000F0u
#define LGN_CQ_STATUS_PIN_STATUS_SHIFT 8
#define LGN_CQ_STATUS_PIN_STATUS_MASK 0x00000300u
#define LGN_CQ_STATUS_PRGR_FULL_SHIFT 10
#define LGN_CQ_STATUS_PRGR_FULL_MASK 0x00000400u
#define LGN_CQ_ERR_NONE             0u
#define LGN_CQ_ERR_ILLEGAL          1u
#define LGN_CQ_ERR_FETCH            2u
#define LGN_CQ_ERR_MSI              3u
#define LGN_PIN_STATUS_OK           0u
#define LGN_PIN_STATUS_LIMIT        1u
#define LGN_PIN_STATUS_FAULT        2u
#define LGN_QUEUE_SIZE_MAX          12u

/* fault queue */
#define LGN_FQ_BASE_LO_ADDR_SHIFT   12
#define LGN_FQ_BASE_LO_ADDR_MASK    0xFFFFF000u
#define LGN_FQ_BASE_HI_ADDR_SHIFT   0
#define LGN_FQ_BASE_HI_ADDR_MASK    0x0000FFFFu
#define LGN_FQ_SIZE_LOG2_SHIFT      0
#define LGN_FQ_SIZE_LOG2_MASK       0x0000000Fu
#define LGN_FQ_HEAD_INDEX_SHIFT     0
#define LGN_FQ_HEAD_INDEX_MASK      0x00000FFFu
#define LGN_FQ_TAIL_INDEX_SHIFT     0
#define LGN_FQ_TAIL_INDEX_MASK      0x00000FFFu
#define LGN_FQ_CTRL_EN_SHIFT        0
#define LGN_FQ_CTRL_EN_MASK         0x00000001u
#define LGN_FQ_CTRL_MSI_SHIFT       1
#define LGN_FQ_CTRL_MSI_MASK        0x00000002u
#define LGN_FQ_STATUS_OVF_SHIFT     0
#define LGN_FQ_STATUS_OVF_MASK      0x00000001u
#define LGN_FQ_STATUS_WERR_SHIFT    1
#define LGN_FQ_STATUS_WERR_MASK     0x00000002u

/* interrupts, the same bits in IRQ_STATUS and IRQ_ENABLE */
#define LGN_IRQ_STATUS_SYNC_SHIFT   0
#define LGN_IRQ_STATUS_SYNC_MASK    0x00000001u
#define LGN_IRQ_STATUS_CQ_ERR_SHIFT 1
#define LGN_IRQ_STATUS_CQ_ERR_MASK  0x00000002u
#define LGN_IRQ_STATUS_FAULT_SHIFT  2
#define LGN_IRQ_STATUS_FAULT_MASK   0x00000004u
#define LGN_IRQ_STATUS_FQ_OVF_SHIFT 3
#define LGN_IRQ_STATUS_FQ_OVF_MASK  0x00000008u
#define LGN_IRQ_STATUS_FQ_WERR_SHIFT 4
#define LGN_IRQ_STATUS_FQ_WERR_MASK 0x00000010u
#define LGN_IRQ_STATUS_PRQ_SHIFT    5
#define LGN_IRQ_STATUS_PRQ_MASK     0x00000020u
#define LGN_IRQ_STATUS_PQ_OVF_SHIFT 6
#define LGN_IRQ_STATUS_PQ_OVF_MASK  0x00000040u
#define LGN_IRQ_STATUS_PQ_WERR_SHIFT 7
#define LGN_IRQ_STATUS_PQ_WERR_MASK 0x00000080u
#define LGN_IRQ_STATUS_PRGR_FULL_SHIFT 8
#define LGN_IRQ_STATUS_PRGR_FULL_MASK 0x00000100u
#define LGN_IRQ_ENABLE_SYNC_SHIFT   0
#define LGN_IRQ_ENABLE_SYNC_MASK    0x00000001u
#define LGN_IRQ_ENABLE_CQ_ERR_SHIFT 1
#define LGN_IRQ_ENABLE_CQ_ERR_MASK  0x00000002u
#define LGN_IRQ_ENABLE_FAULT_SHIFT  2
#define LGN_IRQ_ENABLE_FAULT_MASK   0x00000004u
#define LGN_IRQ_ENABLE_FQ_OVF_SHIFT 3
#define LGN_IRQ_ENABLE_FQ_OVF_MASK  0x00000008u
#define LGN_IRQ_ENABLE_FQ_WERR_SHIFT 4
#define LGN_IRQ_ENABLE_FQ_WERR_MASK 0x00000010u
#define LGN_IRQ_ENABLE_PRQ_SHIFT    5
#define LGN_IRQ_ENABLE_PRQ_MASK     0x00000020u
#define LGN_IRQ_ENABLE_PQ_OVF_SHIFT 6
#define LGN_IRQ_ENABLE_PQ_OVF_MASK  0x00000040u
#define LGN_IRQ_ENABLE_PQ_WERR_SHIFT 7
#define LGN_IRQ_ENABLE_PQ_WERR_MASK 0x00000080u
#define LGN_IRQ_ENABLE_PRGR_FULL_SHIFT 8
#define LGN_IRQ_ENABLE_PRGR_FULL_MASK 0x00000100u

/* fault-queue MSI */
#define LGN_FQ_MSI_ADDR_LO_ADDR_SHIFT 2
#define LGN_FQ_MSI_ADDR_LO_ADDR_MASK 0xFFFFFFFCu
#define LGN_FQ_MSI_ADDR_HI_ADDR_SHIFT 0
#define LGN_FQ_MSI_ADDR_HI_ADDR_MASK 0x0000FFFFu
#define LGN_FQ_MSI_DATA_DATA_SHIFT  0
#define LGN_FQ_MSI_DATA_DATA_MASK   0xFFFFFFFFu

/* page-request queue, BASE and SIZE take writes only while EN=0 and BUSY=0 */
#define LGN_PQ_BASE_LO_ADDR_SHIFT   12
#define LGN_PQ_BASE_LO_ADDR_MASK    0xFFFFF000u
#define LGN_PQ_BASE_HI_ADDR_SHIFT   0
#define LGN_PQ_BASE_HI_ADDR_MASK    0x0000FFFFu
#define LGN_PQ_SIZE_LOG2_SHIFT      0
#define LGN_PQ_SIZE_LOG2_MASK       0x0000000Fu
#define LGN_PQ_HEAD_INDEX_SHIFT     0
#define LGN_PQ_HEAD_INDEX_MASK      0x00000FFFu
#define LGN_PQ_TAIL_INDEX_SHIFT     0
#define LGN_PQ_TAIL_INDEX_MASK      0x00000FFFu
#define LGN_PQ_CTRL_EN_SHIFT        0
#define LGN_PQ_CTRL_EN_MASK         0x00000001u
#define LGN_PQ_CTRL_MSI_SHIFT       1
#define LGN_PQ_CTRL_MSI_MASK        0x00000002u
#define LGN_PQ_STATUS_OVF_SHIFT     0
#define LGN_PQ_STATUS_OVF_MASK      0x00000001u
#define LGN_PQ_STATUS_WERR_SHIFT    1
#define LGN_PQ_STATUS_WERR_MASK     0x00000002u
#define LGN_PQ_STATUS_BUSY_SHIFT    2
#define LGN_PQ_STATUS_BUSY_MASK     0x00000004u
#define LGN_PQ_MSI_ADDR_LO_ADDR_SHIFT 2
#define LGN_PQ_MSI_ADDR_LO_ADDR_MASK 0xFFFFFFFCu
#define LGN_PQ_MSI_ADDR_HI_ADDR_SHIFT 0
#define LGN_PQ_MSI_ADDR_HI_ADDR_MASK 0x0000FFFFu
#define LGN_PQ_MSI_DATA_DATA_SHIFT  0
#define LGN_PQ_MSI_DATA_DATA_MASK   0xFFFFFFFFu

/* power */
#define LGN_PWR_CTRL_QMODE_SHIFT    0
#define LGN_PWR_CTRL_QMODE_MASK     0x00000001u
#define LGN_PWR_CTRL_IDLE_HYST_SHIFT 8
#define LGN_PWR_CTRL_IDLE_HYST_MASK 0x0000FF00u
#define LGN_QMODE_RETAIN            0u
#define LGN_QMODE_INVALIDATE        1u
#define LGN_PWR_STATUS_QUIESCED_SHIFT 0
#define LGN_PWR_STATUS_QUIESCED_MASK 0x00000001u

/* RESUME, write only */
#define LGN_RESUME_RETRY_SHIFT      0
#define LGN_RESUME_RETRY_MASK       0x00000001u
#define LGN_RESUME_STALL_TAG_SHIFT  8
#define LGN_RESUME_STALL_TAG_MASK   0x00003F00u

/* commands: 16 bytes, two little-endian doublewords */
#define LGN_CMD_BYTES               16u
#define LGN_CMD_OPCODE_DW           0
#define LGN_CMD_OPCODE_SHIFT        0
#define LGN_CMD_OPCODE_MASK         0x00000000000000FFull

#define LGN_CMD_OP_INVAL_VA         0x01u
#define LGN_CMD_OP_INVAL_GPA        0x02u
#define LGN_CMD_OP_INVAL_ASID       0x03u
#define LGN_CMD_OP_INVAL_VMID       0x04u
#define LGN_CMD_OP_INVAL_CTX        0x05u
#define LGN_CMD_OP_INVAL_ALL        0x06u
#define LGN_CMD_OP_PIN              0x07u
#define LGN_CMD_OP_RESUME           0x08u
#define LGN_CMD_OP_SYNC             0x09u
#define LGN_CMD_OP_PRGR             0x0Au

#define LGN_CMD_INVAL_VA_ASID_VALID_DW    0
#define LGN_CMD_INVAL_VA_ASID_VALID_SHIFT 8
#define LGN_CMD_INVAL_VA_ASID_VALID_MASK  0x0000000000000100ull
#define LGN_CMD_INVAL_VA_VMID_DW          0
#define LGN_CMD_INVAL_VA_VMID_SHIFT       16
#define LGN_CMD_INVAL_VA_VMID_MASK        0x00000000FFFF0000ull
#define LGN_CMD_INVAL_VA_ASID_DW          0
#define LGN_CMD_INVAL_VA_ASID_SHIFT       32
#define LGN_CMD_INVAL_VA_ASID_MASK        0x0000FFFF00000000ull
#define LGN_CMD_INVAL_VA_PAGE_DW          1
#define LGN_CMD_INVAL_VA_PAGE_SHIFT       12
#define LGN_CMD_INVAL_VA_PAGE_MASK        0xFFFFFFFFFFFFF000ull

#define LGN_CMD_INVAL_GPA_VMID_DW         0
#define LGN_CMD_INVAL_GPA_VMID_SHIFT      16
#define LGN_CMD_INVAL_GPA_VMID_MASK       0x00000000FFFF0000ull
#define LGN_CMD_INVAL_GPA_PAGE_DW         1
#define LGN_CMD_INVAL_GPA_PAGE_SHIFT      12
#define LGN_CMD_INVAL_GPA_PAGE_MASK       0xFFFFFFFFFFFFF000ull

#define LGN_CMD_INVAL_ASID_VMID_DW        0
#define LGN_CMD_INVAL_ASID_VMID_SHIFT     16
#define LGN_CMD_INVAL_ASID_VMID_MASK      0x00000000FFFF0000ull
#define LGN_CMD_INVAL_ASID_ASID_DW        0
#define LGN_CMD_INVAL_ASID_ASID_SHIFT     32
#define LGN_CMD_INVAL_ASID_ASID_MASK      0x0000FFFF00000000ull

#define LGN_CMD_INVAL_VMID_VMID_DW        0
#define LGN_CMD_INVAL_VMID_VMID_SHIFT     16
#define LGN_CMD_INVAL_VMID_VMID_MASK      0x00000000FFFF0000ull

#define LGN_CMD_INVAL_CTX_PID_VALID_DW    0
#define LGN_CMD_INVAL_CTX_PID_VALID_SHIFT 8
#define LGN_CMD_INVAL_CTX_PID_VALID_MASK  0x0000000000000100ull
#define LGN_CMD_INVAL_CTX_DID_DW          0
#define LGN_CMD_INVAL_CTX_DID_SHIFT       16
#define LGN_CMD_INVAL_CTX_DID_MASK        0x00000000FFFF0000ull
#define LGN_CMD_INVAL_CTX_PID_DW          0
#define LGN_CMD_INVAL_CTX_PID_SHIFT       32
#define LGN_CMD_INVAL_CTX_PID_MASK        0x000FFFFF00000000ull

#define LGN_CMD_PIN_WRITE_DW              0
#define LGN_CMD_PIN_WRITE_SHIFT           8
#define LGN_CMD_PIN_WRITE_MASK            0x0000000000000100ull
#define LGN_CMD_PIN_PID_VALID_DW          0
#define LGN_CMD_PIN_PID_VALID_SHIFT       9
#define LGN_CMD_PIN_PID_VALID_MASK        0x0000000000000200ull
#define LGN_CMD_PIN_DID_DW                0
#define LGN_CMD_PIN_DID_SHIFT             16
#define LGN_CMD_PIN_DID_MASK              0x00000000FFFF0000ull
#define LGN_CMD_PIN_PID_DW                0
#define LGN_CMD_PIN_PID_SHIFT             32
#define LGN_CMD_PIN_PID_MASK              0x000FFFFF00000000ull
#define LGN_CMD_PIN_PAGE_DW               1
#define LGN_CMD_PIN_PAGE_SHIFT            12
#define LGN_CMD_PIN_PAGE_MASK             0xFFFFFFFFFFFFF000ull

#define LGN_CMD_RESUME_RETRY_DW           0
#define LGN_CMD_RESUME_RETRY_SHIFT        8
#define LGN_CMD_RESUME_RETRY_MASK         0x0000000000000100ull
#define LGN_CMD_RESUME_STALL_TAG_DW       0
#define LGN_CMD_RESUME_STALL_TAG_SHIFT    16
#define LGN_CMD_RESUME_STALL_TAG_MASK     0x00000000003F0000ull

#define LGN_CMD_SYNC_MSI_DW               0
#define LGN_CMD_SYNC_MSI_SHIFT            8
#define LGN_CMD_SYNC_MSI_MASK             0x0000000000000100ull
#define LGN_CMD_SYNC_IRQ_DW               0
#define LGN_CMD_SYNC_IRQ_SHIFT            9
#define LGN_CMD_SYNC_IRQ_MASK             0x0000000000000200ull
#define LGN_CMD_SYNC_MSI_DATA_DW          0
#define LGN_CMD_SYNC_MSI_DATA_SHIFT       32
#define LGN_CMD_SYNC_MSI_DATA_MASK        0xFFFFFFFF00000000ull
#define LGN_CMD_SYNC_MSI_ADDR_DW          1
#define LGN_CMD_SYNC_MSI_ADDR_SHIFT       2
#define LGN_CMD_SYNC_MSI_ADDR_MASK        0x0000FFFFFFFFFFFCull

#define LGN_CMD_PRGR_PORT_DW              0
#define LGN_CMD_PRGR_PORT_SHIFT           8
#define LGN_CMD_PRGR_PORT_MASK            0x0000000000000300ull
#define LGN_CMD_PRGR_PID_VALID_DW         0
#define LGN_CMD_PRGR_PID_VALID_SHIFT      10
#define LGN_CMD_PRGR_PID_VALID_MASK       0x0000000000000400ull
#define LGN_CMD_PRGR_CODE_DW              0
#define LGN_CMD_PRGR_CODE_SHIFT           12
#define LGN_CMD_PRGR_CODE_MASK            0x000000000000F000ull
#define LGN_CMD_PRGR_DID_DW               0
#define LGN_CMD_PRGR_DID_SHIFT            16
#define LGN_CMD_PRGR_DID_MASK             0x00000000FFFF0000ull
#define LGN_CMD_PRGR_PID_DW               0
#define LGN_CMD_PRGR_PID_SHIFT            32
#define LGN_CMD_PRGR_PID_MASK             0x000FFFFF00000000ull
#define LGN_CMD_PRGR_GROUP_DW             0
#define LGN_CMD_PRGR_GROUP_SHIFT          52
#define LGN_CMD_PRGR_GROUP_MASK           0x1FF0000000000000ull

/* page-response codes of PRGR and of the block's own answers, any other is illegal */
#define LGN_PRG_SUCCESS             0u
#define LGN_PRG_INVALID             1u
#define LGN_PRG_FAILURE             15u

/* stall tag: port in bits 5:4, miss-buffer slot in bits 3:0 */
#define LGN_STALL_TAG_PORT_SHIFT    4
#define LGN_STALL_TAG_PORT_MASK     0x30u
#define LGN_STALL_TAG_SLOT_SHIFT    0
#define LGN_STALL_TAG_SLOT_MASK     0x0Fu

/* fault records: 32 bytes, four little-endian doublewords */
#define LGN_FREC_BYTES              32u
#define LGN_FREC_CAUSE_DW           0
#define LGN_FREC_CAUSE_SHIFT        0
#define LGN_FREC_CAUSE_MASK         0x00000000000000FFull
#define LGN_FREC_WRITE_DW           0
#define LGN_FREC_WRITE_SHIFT        8
#define LGN_FREC_WRITE_MASK         0x0000000000000100ull
#define LGN_FREC_EXEC_DW            0
#define LGN_FREC_EXEC_SHIFT         9
#define LGN_FREC_EXEC_MASK          0x0000000000000200ull
#define LGN_FREC_PRIV_DW            0
#define LGN_FREC_PRIV_SHIFT         10
#define LGN_FREC_PRIV_MASK          0x0000000000000400ull
#define LGN_FREC_S1_TABLE_DW        0
#define LGN_FREC_S1_TABLE_SHIFT     11
#define LGN_FREC_S1_TABLE_MASK      0x0000000000000800ull
#define LGN_FREC_STALLED_DW         0
#define LGN_FREC_STALLED_SHIFT      12
#define LGN_FREC_STALLED_MASK       0x0000000000001000ull
#define LGN_FREC_PIDE_DW            0
#define LGN_FREC_PIDE_SHIFT         13
#define LGN_FREC_PIDE_MASK          0x0000000000002000ull
#define LGN_FREC_STALL_TAG_DW       0
#define LGN_FREC_STALL_TAG_SHIFT    16
#define LGN_FREC_STALL_TAG_MASK     0x00000000003F0000ull
#define LGN_FREC_DID_DW             0
#define LGN_FREC_DID_SHIFT          24
#define LGN_FREC_DID_MASK           0x000000FFFF000000ull
#define LGN_FREC_PID_DW             0
#define LGN_FREC_PID_SHIFT          40
#define LGN_FREC_PID_MASK           0x0FFFFF0000000000ull
#define LGN_FREC_IOVA_DW            1
#define LGN_FREC_IOVA_SHIFT         0
#define LGN_FREC_IOVA_MASK          0xFFFFFFFFFFFFFFFFull
#define LGN_FREC_GPA_DW             2
#define LGN_FREC_GPA_SHIFT          0
#define LGN_FREC_GPA_MASK           0xFFFFFFFFFFFFFFFFull

/* fault causes */
#define LGN_CAUSE_DDT_INVALID       0x01u
#define LGN_CAUSE_CTX_INVALID       0x02u
#define LGN_CAUSE_CTX_MISCONFIG     0x03u
#define LGN_CAUSE_PT_INVALID        0x04u
#define LGN_CAUSE_DIR_ACCESS        0x05u
#define LGN_CAUSE_FAULT_ALL         0x06u
#define LGN_CAUSE_S1_PAGE_FAULT     0x10u
#define LGN_CAUSE_GUEST_PAGE_FAULT  0x11u
#define LGN_CAUSE_ACCESS_FAULT      0x12u

/* page-request records: 32 bytes, four little-endian doublewords, DW2 and DW3 zero */
#define LGN_PREC_BYTES              32u
#define LGN_PREC_READ_DW            0
#define LGN_PREC_READ_SHIFT         0
#define LGN_PREC_READ_MASK          0x0000000000000001ull
#define LGN_PREC_WRITE_DW           0
#define LGN_PREC_WRITE_SHIFT        1
#define LGN_PREC_WRITE_MASK         0x0000000000000002ull
#define LGN_PREC_EXEC_DW            0
#define LGN_PREC_EXEC_SHIFT         2
#define LGN_PREC_EXEC_MASK          0x0000000000000004ull
#define LGN_PREC_PRIV_DW            0
#define LGN_PREC_PRIV_SHIFT         3
#define LGN_PREC_PRIV_MASK          0x0000000000000008ull
#define LGN_PREC_LAST_DW            0
#define LGN_PREC_LAST_SHIFT         4
#define LGN_PREC_LAST_MASK          0x0000000000000010ull
#define LGN_PREC_PID_VALID_DW       0
#define LGN_PREC_PID_VALID_SHIFT    5
#define LGN_PREC_PID_VALID_MASK     0x0000000000000020ull
#define LGN_PREC_PORT_DW            0
#define LGN_PREC_PORT_SHIFT         8
#define LGN_PREC_PORT_MASK          0x0000000000000300ull
#define LGN_PREC_DID_DW             0
#define LGN_PREC_DID_SHIFT          16
#define LGN_PREC_DID_MASK           0x00000000FFFF0000ull
#define LGN_PREC_PID_DW             0
#define LGN_PREC_PID_SHIFT          32
#define LGN_PREC_PID_MASK           0x000FFFFF00000000ull
#define LGN_PREC_GROUP_DW           0
#define LGN_PREC_GROUP_SHIFT        52
#define LGN_PREC_GROUP_MASK         0x1FF0000000000000ull
#define LGN_PREC_PAGE_DW            1
#define LGN_PREC_PAGE_SHIFT         12
#define LGN_PREC_PAGE_MASK          0xFFFFFFFFFFFFF000ull

/* device context, doubleword 0 */
#define LGN_DC_PRE_DW               0
#define LGN_DC_PRE_SHIFT            48
#define LGN_DC_PRE_MASK             0x0001000000000000ull

#endif
