/* =============================================================================
 * nfm_regs.h : Nectarine-FMU registers and host memory formats
 * ========================================================================== */

#ifndef NFM_REGS_H
#define NFM_REGS_H

/* =============================================================================
 * Sizes
 * ========================================================================== */

#define NFM_CHANNELS                    16u
#define NFM_RINGS                       17u
#define NFM_COMPLETION_RING             16u
#define NFM_COUNTERS                    64u
#define NFM_RECORDS                     0x100000u
#define NFM_RECORD_BYTES                64u
#define NFM_CMD_BYTES                   64u
#define NFM_ENTRY_UNIT_BYTES            16u
#define NFM_ENTRY_HDR_BYTES             16u
#define NFM_PHDR_BYTES                  48u
#define NFM_WILD_RULES                  64u

/* =============================================================================
 * Control registers
 * ========================================================================== */

#define NFM_REG_ID                      0x0000u
#define NFM_REG_VERSION                 0x0004u
#define NFM_REG_STATUS                  0x0008u
#define NFM_REG_COMMIT                  0x000Cu
#define NFM_REG_IRQ_STATUS              0x0010u
#define NFM_REG_IRQ_ENABLE              0x0014u
#define NFM_REG_ERR_STATUS              0x0018u
#define NFM_REG_ERR_ENABLE              0x001Cu

#define NFM_ID_RESET                    0x4E464D55u
#define NFM_VERSION_RESET               0x00010000u
#define NFM_VERSION_MAJOR_SHIFT         16
#define NFM_VERSION_MAJOR_MASK          0xFFFF0000u
#define NFM_VERSION_MINOR_SHIFT         0
#define NFM_VERSION_MINOR_MASK          0x0000FFFFu

/* STATUS */
#define NFM_STATUS_RESET                0x00000000u
#define NFM_STATUS_READY_SHIFT          0
#define NFM_STATUS_READY_MASK           0x00000001u
#define NFM_STATUS_COMMIT_PENDING_SHIFT 1
#define NFM_STATUS_COMMIT_PENDING_MASK  0x00000002u
#define NFM_STATUS_FLUSH_BUSY_SHIFT     2
#define NFM_STATUS_FLUSH_BUSY_MASK      0x00000004u

/* COMMIT, write only, reads 0 */
#define NFM_COMMIT_RESET                0x00000000u
#define NFM_COMMIT_GO_SHIFT             0
#define NFM_COMMIT_GO_MASK              0x00000001u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE, bit r for ring r */
#define NFM_IRQ_STATUS_RESET            0x00000000u
#define NFM_IRQ_STATUS_RING_SHIFT       0
#define NFM_IRQ_STATUS_RING_MASK        0x0001FFFFu
#define NFM_IRQ_ENABLE_RESET            0x00000000u
#define NFM_IRQ_ENABLE_RING_SHIFT       0
#define NFM_IRQ_ENABLE_RING_MASK        0x0001FFFFu
#define NFM_IRQ_COMPLETION              0x00010000u
#define NFM_IRQ_RING(r)                 (1u << (r))

/* ERR_STATUS (write 1 to clear) and ERR_ENABLE */
#define NFM_ERR_STATUS_RESET            0x00000000u
#define NFM_ERR_STATUS_DRAM_READ_SHIFT  0
#define NFM_ERR_STATUS_DRAM_READ_MASK   0x00000001u
#define NFM_ERR_STATUS_DRAM_WRITE_SHIFT 1
#define NFM_ERR_STATUS_DRAM_WRITE_MASK  0x00000002u
#define NFM_ERR_STATUS_HOST_WRITE_SHIFT 2
#define NFM_ERR_STATUS_HOST_WRITE_MASK  0x00000004u
#define NFM_ERR_STATUS_HOST_READ_SHIFT  3
#define NFM_ERR_STATUS_HOST_READ_MASK   0x00000008u
#define NFM_ERR_ENABLE_RESET            0x00000000u
#define NFM_ERR_ENABLE_ALL_SHIFT        0
#define NFM_ERR_ENABLE_ALL_MASK         0x0000000Fu

/* =============================================================================
 * Settings (shadow, read-write; the active copy is read-only at +0x100)
 * ========================================================================== */

#define NFM_REG_ACTIVE_OFFSET           0x0100u
#define NFM_REG_ACTIVE(reg)             ((reg) + NFM_REG_ACTIVE_OFFSET)

#define NFM_REG_MAX_FRAME               0x0100u
#define NFM_REG_KEY_CTRL                0x0104u
#define NFM_REG_DEFAULT_ACTION_LO       0x0108u
#define NFM_REG_DEFAULT_ACTION_HI       0x010Cu
#define NFM_REG_CUCKOO_DEPTH            0x0110u
#define NFM_REG_DRAM_BASE_LO            0x0114u
#define NFM_REG_DRAM_BASE_HI            0x0118u
#define NFM_REG_SCAN_FIRST              0x0120u
#define NFM_REG_SCAN_COUNT              0x0124u
#define NFM_REG_SCAN_INTERVAL           0x0128u
#define NFM_REG_SCAN_CTRL               0x012Cu
#define NFM_REG_INACTIVE_TIMEOUT_LO     0x0130u
#define NFM_REG_INACTIVE_TIMEOUT_HI     0x0134u
#define NFM_REG_ACTIVE_TIMEOUT_LO       0x0138u
#define NFM_REG_ACTIVE_TIMEOUT_HI       0x013Cu

#define NFM_MAX_FRAME_RESET             0x000005EEu
#define NFM_MAX_FRAME_BYTES_SHIFT       0
#define NFM_MAX_FRAME_BYTES_MASK        0x00003FFFu

#define NFM_KEY_CTRL_RESET              0x00000000u
#define NFM_KEY_CTRL_IGNORE_PORT_SHIFT  0
#define NFM_KEY_CTRL_IGNORE_PORT_MASK   0x00000001u
#define NFM_KEY_CTRL_IGNORE_VLAN_SHIFT  1
#define NFM_KEY_CTRL_IGNORE_VLAN_MASK   0x00000002u

/* Default action word, see the action word fields below */
#define NFM_DEFAULT_ACTION_LO_RESET     0x00000004u
#define NFM_DEFAULT_ACTION_LO_WORD_SHIFT 0
#define NFM_DEFAULT_ACTION_LO_WORD_MASK 0xFFFFFFFFu
#define NFM_DEFAULT_ACTION_HI_RESET     0x00000000u
#define NFM_DEFAULT_ACTION_HI_WORD_SHIFT 0
#define NFM_DEFAULT_ACTION_HI_WORD_MASK 0xFFFFFFFFu

/* Depth 0 commits as 1 and depths above 8 commit as 8 */
#define NFM_CUCKOO_DEPTH_RESET          0x00000008u
#define NFM_CUCKOO_DEPTH_DEPTH_SHIFT    0
#define NFM_CUCKOO_DEPTH_DEPTH_MASK     0x0000000Fu
#define NFM_CUCKOO_DEPTH_MIN            1u
#define NFM_CUCKOO_DEPTH_MAX            8u

/* DRAM base is 64-byte aligned, bits 5:0 read 0 */
#define NFM_DRAM_BASE_LO_RESET          0x00000000u
#define NFM_DRAM_BASE_LO_ADDR_SHIFT     6
#define NFM_DRAM_BASE_LO_ADDR_MASK      0xFFFFFFC0u
#define NFM_DRAM_BASE_HI_RESET          0x00000000u
#define NFM_DRAM_BASE_HI_ADDR_SHIFT     0
#define NFM_DRAM_BASE_HI_ADDR_MASK      0xFFFFFFFFu

#define NFM_SCAN_FIRST_RESET            0x00000000u
#define NFM_SCAN_FIRST_INDEX_SHIFT      0
#define NFM_SCAN_FIRST_INDEX_MASK       0x000FFFFFu
#define NFM_SCAN_COUNT_RESET            0x00000000u
#define NFM_SCAN_COUNT_RECORDS_SHIFT    0
#define NFM_SCAN_COUNT_RECORDS_MASK     0x001FFFFFu
#define NFM_SCAN_INTERVAL_RESET         0x00000040u
#define NFM_SCAN_INTERVAL_CYCLES_SHIFT  0
#define NFM_SCAN_INTERVAL_CYCLES_MASK   0x0000FFFFu
#define NFM_SCAN_CTRL_RESET             0x00000000u
#define NFM_SCAN_CTRL_ENABLE_SHIFT      0
#define NFM_SCAN_CTRL_ENABLE_MASK       0x00000001u

/* Timeouts in ns, an active timeout of 0 never expires */
#define NFM_INACTIVE_TIMEOUT_LO_RESET   0x00000000u
#define NFM_INACTIVE_TIMEOUT_LO_NS_SHIFT 0
#define NFM_INACTIVE_TIMEOUT_LO_NS_MASK 0xFFFFFFFFu
#define NFM_INACTIVE_TIMEOUT_HI_RESET   0x00000000u
#define NFM_INACTIVE_TIMEOUT_HI_NS_SHIFT 0
#define NFM_INACTIVE_TIMEOUT_HI_NS_MASK 0xFFFFFFFFu
#define NFM_ACTIVE_TIMEOUT_LO_RESET     0x00000000u
#define NFM_ACTIVE_TIMEOUT_LO_NS_SHIFT  0
#define NFM_ACTIVE_TIMEOUT_LO_NS_MASK   0xFFFFFFFFu
#define NFM_ACTIVE_TIMEOUT_HI_RESET     0x00000000u
#define NFM_ACTIVE_TIMEOUT_HI_NS_SHIFT  0
#define NFM_ACTIVE_TIMEOUT_HI_NS_MASK   0xFFFFFFFFu

/* =============================================================================
 * Command ring
 * ========================================================================== */

#define NFM_REG_CMD_BASE_LO             0x0400u
#define NFM_REG_CMD_BASE_HI             0x0404u
#define NFM_REG_CMD_SIZE                0x0408u
#define NFM_REG_CMD_HEAD                0x040Cu
#define NFM_REG_CMD_TAIL                0x0410u
#define NFM_REG_CMD_CTRL                0x0414u

/* Base is 64-byte aligned, bits 5:0 read 0 */
#define NFM_CMD_BASE_LO_RESET           0x00000000u
#define NFM_CMD_BASE_LO_ADDR_SHIFT      6
#define NFM_CMD_BASE_LO_ADDR_MASK       0xFFFFFFC0u
#define NFM_CMD_BASE_HI_RESET           0x00000000u
#define NFM_CMD_BASE_HI_ADDR_SHIFT      0
#define NFM_CMD_BASE_HI_ADDR_MASK       0xFFFFFFFFu

/* Size as log2 of the number of 64-byte commands */
#define NFM_CMD_SIZE_RESET              0x00000000u
#define NFM_CMD_SIZE_LOG2_SHIFT         0
#define NFM_CMD_SIZE_LOG2_MASK          0x0000001Fu
#define NFM_CMD_SIZE_LOG2_MIN           4u
#define NFM_CMD_SIZE_LOG2_MAX           16u

/* Head is read-only, commands fetched modulo the ring size */
#define NFM_CMD_HEAD_RESET              0x00000000u
#define NFM_CMD_HEAD_INDEX_SHIFT        0
#define NFM_CMD_HEAD_INDEX_MASK         0x0000FFFFu

/* Tail is the producer index, a write rings the doorbell */
#define NFM_CMD_TAIL_RESET              0x00000000u
#define NFM_CMD_TAIL_INDEX_SHIFT        0
#define NFM_CMD_TAIL_INDEX_MASK         0x0000FFFFu

#define NFM_CMD_CTRL_RESET              0x00000000u
#define NFM_CMD_CTRL_ENABLE_SHIFT       0
#define NFM_CMD_CTRL_ENABLE_MASK        0x00000001u

/* =============================================================================
 * Host rings (ring 16 is the completion ring)
 * ========================================================================== */

#define NFM_REG_RING_BASE               0x0800u
#define NFM_REG_RING_STRIDE             0x0020u
#define NFM_REG_RING(r, reg)            (NFM_REG_RING_BASE + NFM_REG_RING_STRIDE * (r) + (reg))

#define NFM_RING_BASE_LO                0x00u
#define NFM_RING_BASE_HI                0x04u
#define NFM_RING_SIZE                   0x08u
#define NFM_RING_HEAD                   0x0Cu
#define NFM_RING_TAIL                   0x10u
#define NFM_RING_CTRL                   0x14u

/* Base is 4 KB aligned, bits 11:0 read 0 */
#define NFM_RING_BASE_LO_RESET          0x00000000u
#define NFM_RING_BASE_LO_ADDR_SHIFT     12
#define NFM_RING_BASE_LO_ADDR_MASK      0xFFFFF000u
#define NFM_RING_BASE_HI_RESET          0x00000000u
#define NFM_RING_BASE_HI_ADDR_SHIFT     0
#define NFM_RING_BASE_HI_ADDR_MASK      0xFFFFFFFFu

/* Size as log2 of the ring bytes */
#define NFM_RING_SIZE_RESET             0x00000000u
#define NFM_RING_SIZE_LOG2_SHIFT        0
#define NFM_RING_SIZE_LOG2_MASK         0x0000001Fu
#define NFM_RING_SIZE_LOG2_MIN          12u
#define NFM_RING_SIZE_LOG2_MAX          24u

/* Head (software) and tail (hardware, read-only) in 16-byte units */
#define NFM_RING_HEAD_RESET             0x00000000u
#define NFM_RING_HEAD_UNITS_SHIFT       0
#define NFM_RING_HEAD_UNITS_MASK        0x000FFFFFu
#define NFM_RING_TAIL_RESET             0x00000000u
#define NFM_RING_TAIL_UNITS_SHIFT       0
#define NFM_RING_TAIL_UNITS_MASK        0x000FFFFFu

#define NFM_RING_CTRL_RESET             0x00000000u
#define NFM_RING_CTRL_ENABLE_SHIFT      0
#define NFM_RING_CTRL_ENABLE_MASK       0x00000001u

/* =============================================================================
 * Counters (64 bits, reading LO latches HI)
 * ========================================================================== */

#define NFM_REG_COUNTER_BASE            0x1000u
#define NFM_REG_COUNTER_STRIDE          0x0008u
#define NFM_REG_COUNTER_LO(i)           (NFM_REG_COUNTER_BASE + NFM_REG_COUNTER_STRIDE * (i))
#define NFM_REG_COUNTER_HI(i)           (NFM_REG_COUNTER_BASE + NFM_REG_COUNTER_STRIDE * (i) + 4u)

/* Per-port counters at index + port, per-channel counters at index + channel */
#define NFM_CNT_RX_FRAMES               0u
#define NFM_CNT_ERR_MAC                 2u
#define NFM_CNT_ERR_RUNT                4u
#define NFM_CNT_ERR_OVERSIZE            6u
#define NFM_CNT_ERR_KEEP                8u
#define NFM_CNT_ERR_RESET_CUT           10u
#define NFM_CNT_OVERLOAD_NO_CELL        12u
#define NFM_CNT_OVERLOAD_FIFO           14u
#define NFM_CNT_DELIVERED               16u
#define NFM_CNT_RING_FULL               32u
#define NFM_CNT_AGGREGATED              48u
#define NFM_CNT_RULE_DROP               49u
#define NFM_CNT_EXACT_HIT               50u
#define NFM_CNT_WILD_HIT                51u
#define NFM_CNT_DEFAULT_HIT             52u
#define NFM_CNT_EXPORTS                 53u
#define NFM_CNT_EXPORT_RETRY            54u
#define NFM_CNT_INSERT_FAIL             55u
#define NFM_CNT_COMMANDS                56u
#define NFM_CNT_DRAM_ERROR              57u
#define NFM_CNT_HOST_ERROR              58u
#define NFM_CNT_COMMITS                 59u
#define NFM_CNT_CACHE_HIT               60u
#define NFM_CNT_CACHE_MISS              61u
#define NFM_CNT_WRITEBACKS              62u

/* =============================================================================
 * Action word (64 bits, commands and default action)
 * ========================================================================== */

#define NFM_ACTION_KIND_SHIFT           0
#define NFM_ACTION_KIND_MASK            0x0000000000000007ull
#define NFM_ACTION_CHANNEL_SHIFT        4
#define NFM_ACTION_CHANNEL_MASK         0x00000000000000F0ull
#define NFM_ACTION_TRIM_LEN_SHIFT       8
#define NFM_ACTION_TRIM_LEN_MASK        0x00000000003FFF00ull
#define NFM_ACTION_INSTR_SHIFT          24
#define NFM_ACTION_INSTR_MASK           0x0000000003000000ull
#define NFM_ACTION_RECORD_INDEX_SHIFT   32
#define NFM_ACTION_RECORD_INDEX_MASK    0x000FFFFF00000000ull

#define NFM_ACTION_WHOLE                0u
#define NFM_ACTION_TRIM                 1u
#define NFM_ACTION_HEADER               2u
#define NFM_ACTION_RECORD               3u
#define NFM_ACTION_DROP                 4u

#define NFM_INSTR_NETFLOW               0u
#define NFM_INSTR_NETFLOW_EXT           1u
#define NFM_INSTR_TCP_FLAGS             2u
#define NFM_INSTR_INTERARRIVAL          3u

/* =============================================================================
 * Commands (64 bytes, little-endian fields, byte offsets)
 * ========================================================================== */

#define NFM_OP_EXACT_ADD                0x01u
#define NFM_OP_EXACT_DELETE             0x02u
#define NFM_OP_EXACT_MODIFY             0x03u
#define NFM_OP_WILD_ADD                 0x04u
#define NFM_OP_WILD_DELETE              0x05u
#define NFM_OP_WILD_MODIFY              0x06u
#define NFM_OP_RECORD_EXPORT            0x10u
#define NFM_OP_RECORD_EXPORT_RESET      0x11u
#define NFM_OP_RECORD_INVALIDATE        0x12u
#define NFM_OP_CACHE_FLUSH              0x20u
#define NFM_OP_FENCE                    0x30u

#define NFM_CMD_OPCODE_BYTE             0u
#define NFM_CMD_FLAGS_BYTE              1u
#define NFM_CMD_TAG_BYTE                4u
#define NFM_CMD_ACTION_BYTE             8u
#define NFM_CMD_SRC_ADDR_BYTE           16u
#define NFM_CMD_DST_ADDR_BYTE           32u
#define NFM_CMD_SRC_PORT_BYTE           48u
#define NFM_CMD_DST_PORT_BYTE           50u
#define NFM_CMD_IP_PROTO_BYTE           52u
#define NFM_CMD_L3_TYPE_BYTE            53u
#define NFM_CMD_VLAN_PORT_BYTE          54u
#define NFM_CMD_SRC_PREFIX_BYTE         56u
#define NFM_CMD_DST_PREFIX_BYTE         57u
#define NFM_CMD_FIELD_ENABLE_BYTE       58u
#define NFM_CMD_WILD_INDEX_BYTE         59u
#define NFM_CMD_RECORD_FIRST_BYTE       8u
#define NFM_CMD_RECORD_COUNT_BYTE       12u

/* 16-bit word at NFM_CMD_VLAN_PORT_BYTE */
#define NFM_CMD_VLAN_ID_SHIFT           0
#define NFM_CMD_VLAN_ID_MASK            0x0FFFu
#define NFM_CMD_RX_PORT_SHIFT           12
#define NFM_CMD_RX_PORT_MASK            0x1000u

#define NFM_L3_NONE                     0u
#define NFM_L3_IPV4                     1u
#define NFM_L3_IPV6                     2u

/* Wildcard field enables (byte NFM_CMD_FIELD_ENABLE_BYTE) */
#define NFM_WILD_EN_L3_TYPE             0x01u
#define NFM_WILD_EN_PROTO               0x02u
#define NFM_WILD_EN_SRC_PORT            0x04u
#define NFM_WILD_EN_DST_PORT            0x08u
#define NFM_WILD_EN_RX_PORT             0x10u
#define NFM_WILD_EN_VLAN                0x20u

/* Completion status */
#define NFM_CMD_STATUS_DONE             0u
#define NFM_CMD_STATUS_EXISTS           1u
#define NFM_CMD_STATUS_NOT_FOUND        2u
#define NFM_CMD_STATUS_INSERT_FAIL      3u
#define NFM_CMD_STATUS_RING_FULL        4u
#define NFM_CMD_STATUS_BAD_ARG          5u
#define NFM_CMD_STATUS_BAD_OPCODE       6u
#define NFM_CMD_STATUS_UNSUPPORTED      7u

/* =============================================================================
 * Ring entries (16-byte header, byte offsets)
 * ========================================================================== */

#define NFM_ENTRY_TYPE_BYTE             0u
#define NFM_ENTRY_FLAGS_BYTE            1u
#define NFM_ENTRY_LENGTH_BYTE           2u
#define NFM_ENTRY_INFO_BYTE             4u
#define NFM_ENTRY_TIME_BYTE             8u

#define NFM_ENTRY_WHOLE                 1u
#define NFM_ENTRY_TRIMMED               2u
#define NFM_ENTRY_HEADER                3u
#define NFM_ENTRY_EXPORT                4u
#define NFM_ENTRY_COMPLETION            5u

/* Delivery flags */
#define NFM_ENTRY_RX_PORT_SHIFT         0
#define NFM_ENTRY_RX_PORT_MASK          0x01u
#define NFM_ENTRY_MATCH_SHIFT           1
#define NFM_ENTRY_MATCH_MASK            0x06u
#define NFM_MATCH_DEFAULT               0u
#define NFM_MATCH_EXACT                 1u
#define NFM_MATCH_WILD                  2u

/* Export reason in the flags byte */
#define NFM_EXPORT_COMMAND              0u
#define NFM_EXPORT_COMMAND_RESET        1u
#define NFM_EXPORT_INACTIVE             2u
#define NFM_EXPORT_ACTIVE               3u

/* =============================================================================
 * Records (64 bytes, byte offsets)
 * ========================================================================== */

#define NFM_RECORD_CODE_BYTE            0u
#define NFM_RECORD_CHANNEL_BYTE         1u
#define NFM_RECORD_SAMPLES_BYTE         2u
#define NFM_RECORD_FIRST_TIME_BYTE      8u
#define NFM_RECORD_LAST_TIME_BYTE       16u
#define NFM_RECORD_BODY_BYTE            24u

#define NFM_RECORD_EMPTY                0u
#define NFM_RECORD_NETFLOW              1u
#define NFM_RECORD_NETFLOW_EXT          2u
#define NFM_RECORD_TCP_FLAGS            3u
#define NFM_RECORD_INTERARRIVAL         4u

#endif /* NFM_REGS_H */
