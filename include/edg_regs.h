#ifndef EDG_REGS_H
#define EDG_REGS_H

/* builds */
#define EDG_MAX_HOSTS        8u
#define EDG_MAX_CHANNELS     4u
#define EDG_MAX_TRACKERS     256u

#define EDG_LARGE_HOSTS      8u
#define EDG_LARGE_CHANNELS   4u
#define EDG_LARGE_TRACKERS   192u
#define EDG_LARGE_RECORDS    8192u

#define EDG_SMALL_HOSTS      2u
#define EDG_SMALL_CHANNELS   1u
#define EDG_SMALL_TRACKERS   64u
#define EDG_SMALL_RECORDS    2048u

#define EDG_FORMAL_HOSTS     2u
#define EDG_FORMAL_CHANNELS  2u
#define EDG_FORMAL_TRACKERS  4u
#define EDG_FORMAL_RECORDS   512u

/* snoop filter per channel, present in every build above */
#define EDG_LARGE_FILTER_SETS   1024u
#define EDG_LARGE_FILTER_WAYS   8u
#define EDG_SMALL_FILTER_SETS   256u
#define EDG_SMALL_FILTER_WAYS   4u
#define EDG_FORMAL_FILTER_SETS  2u
#define EDG_FORMAL_FILTER_WAYS  2u

/* message set */
#define EDG_DATA_BITS        512u
#define EDG_LINE_BYTES       64u
#define EDG_TAGS             256u
#define EDG_MAX_OUTSTANDING  128u
#define EDG_RSP_CREDIT_MAX   128u
#define EDG_READ_SHARE       16u
#define EDG_WRITE_SHARE      16u
#define EDG_HEADER_DEPTH     32u
#define EDG_DATA_SLOTS       16u
#define EDG_STAGING_DEPTH    4u
#define EDG_OWNER_SLOTS      2u
#define EDG_VICTIM_SLOTS     2u
#define EDG_SNOOP_ID_BITS    10u

/* read latency through the block, memory excluded */
#define EDG_READ_LATENCY_CYCLES 19u

/* request opcodes */
#define EDG_OP_RD            0u
#define EDG_OP_WR            1u
#define EDG_OP_WRM           2u
#define EDG_OP_RDS           3u
#define EDG_OP_RDO           4u
#define EDG_OP_WB            5u
#define EDG_OP_EVC           6u

/* answers to snoops, on the request lane */
#define EDG_OP_SNP_ACK       8u
#define EDG_OP_SNP_DATA_ACK  9u

/* opcode of an eviction commit in a trace record, never at a port */
#define EDG_RECORD_OP_EVICT  7u

/* response opcodes */
#define EDG_RSP_DATA         0u
#define EDG_RSP_CMP          1u
#define EDG_RSP_ERR          2u

/* snoops, on the response lane */
#define EDG_RSP_SNP_INV      4u
#define EDG_RSP_SNP_DATA     5u

/* error codes */
#define EDG_ERR_NONE         0u
#define EDG_ERR_UNMAPPED     1u
#define EDG_ERR_NO_RIGHT     2u
#define EDG_ERR_TRACE        3u
#define EDG_ERR_SLVERR       4u
#define EDG_ERR_DECERR       5u
#define EDG_ERR_NOT_COHERENT 6u

/* fatal causes */
#define EDG_FATAL_NONE         0u
#define EDG_FATAL_CREDIT       1u
#define EDG_FATAL_OPCODE       2u
#define EDG_FATAL_TAG_BUSY     3u
#define EDG_FATAL_OUTSTANDING  4u
#define EDG_FATAL_RSP_CREDIT   5u
#define EDG_FATAL_LINK_DOWN    6u
#define EDG_FATAL_RSP_TIMEOUT  7u
#define EDG_FATAL_UNEXPECTED_ANSWER  8u
#define EDG_FATAL_ANSWER_KIND        9u
#define EDG_FATAL_SNOOP_TIMEOUT      10u

/* load classes */
#define EDG_LOAD_BELOW_MIN     0u
#define EDG_LOAD_BETWEEN       1u
#define EDG_LOAD_CAPPED        2u
#define EDG_LOAD_BACKPRESSED   3u

/* extent commands and statuses */
#define EDG_EXT_CMD_NONE       0u
#define EDG_EXT_CMD_ADD        1u
#define EDG_EXT_CMD_RELEASE    2u

#define EDG_EXT_STATUS_OK             0u
#define EDG_EXT_STATUS_BUSY_MAP       1u
#define EDG_EXT_STATUS_TRACE          2u
#define EDG_EXT_STATUS_NOT_VALID      3u
#define EDG_EXT_STATUS_NO_OWNER       4u
#define EDG_EXT_STATUS_NOT_READY      5u
#define EDG_EXT_STATUS_COHERENT_BUSY  6u

/* address decode */
#define EDG_HOST_LINE_BITS      36u
#define EDG_POOL_LINE_BITS      36u
#define EDG_EXTENTS             4096u
#define EDG_EXTENT_INDEX_SHIFT  24u
#define EDG_EXTENT_INDEX_MASK   0xFFFu
#define EDG_EXTENT_OFFSET_MASK  0xFFFFFFu
#define EDG_HASH_LOW_SHIFT      12u
#define EDG_HASH_HIGH_SHIFT     24u
#define EDG_LINE_SHIFT          6u
#define EDG_MAP_CLEAR_CYCLES    2048u

/* qos fixed point, lines per cycle in 4.16 */
#define EDG_RATE_FRAC_BITS      16u
#define EDG_RATE_ONE_LINE       0x10000u
#define EDG_RATE_MASK           0xFFFFFu

/* axi */
#define EDG_AXI_LEN_SINGLE      0u
#define EDG_AXI_SIZE_LINE       6u
#define EDG_AXI_BURST_INCR      1u
#define EDG_AXI_RESP_OKAY       0u
#define EDG_AXI_RESP_EXOKAY     1u
#define EDG_AXI_RESP_SLVERR     2u
#define EDG_AXI_RESP_DECERR     3u

/* global registers */
#define EDG_REG_ID              0x000u
#define EDG_REG_BUILD           0x004u
#define EDG_REG_COMMIT          0x008u
#define EDG_REG_STATUS          0x00Cu
#define EDG_REG_IRQ_STATUS      0x010u
#define EDG_REG_IRQ_ENABLE      0x014u
#define EDG_REG_INFLIGHT_LIMIT  0x018u
#define EDG_REG_RSP_TIMEOUT     0x01Cu
#define EDG_REG_TRACE_BASE      0x020u
#define EDG_REG_TIME_LO         0x024u
#define EDG_REG_TIME_HI         0x028u
#define EDG_REG_EXT_OWNERS      0x040u
#define EDG_REG_EXT_ENTRY       0x044u
#define EDG_REG_EXT_CMD         0x048u
#define EDG_REG_EXT_STATUS      0x04Cu

/* snoop filter registers, unmapped in a build without the filter */
#define EDG_REG_SNOOP_TIMEOUT   0x050u
#define EDG_REG_EVICT_RESERVE   0x054u
#define EDG_REG_WALK_STATUS     0x058u
#define EDG_REG_SNOOP_TIMEOUTS  0x05Cu

/* trace and replay registers */
#define EDG_REG_TRACE_CTRL             0x080u
#define EDG_REG_TRACE_STATUS           0x084u
#define EDG_REG_TRACE_HOST_MASK        0x088u
#define EDG_REG_TRACE_RANGE_BASE_LO    0x090u
#define EDG_REG_TRACE_RANGE_BASE_HI    0x094u
#define EDG_REG_TRACE_RANGE_LIMIT_LO   0x098u
#define EDG_REG_TRACE_RANGE_LIMIT_HI   0x09Cu
#define EDG_REG_TRACE_WINDOW_START_LO  0x0A0u
#define EDG_REG_TRACE_WINDOW_START_HI  0x0A4u
#define EDG_REG_TRACE_WINDOW_END_LO    0x0A8u
#define EDG_REG_TRACE_WINDOW_END_HI    0x0ACu
#define EDG_REG_TRACE_RECORD_LIMIT     0x0B0u
#define EDG_REG_TRACE_URGENT           0x0B4u
#define EDG_REG_LOG_WEIGHT             0x0B8u
#define EDG_REG_LOG_RESERVE            0x0BCu
#define EDG_REG_REPLAY_CTRL            0x0C0u
#define EDG_REG_REPLAY_STATUS          0x0C4u
#define EDG_REG_REPLAY_TIMEOUT         0x0C8u
#define EDG_REG_REPLAY_DIV0            0x0D0u
#define EDG_REG_REPLAY_DIV1            0x0D4u
#define EDG_REG_REPLAY_DIV2            0x0D8u
#define EDG_REG_REPLAY_DIV3            0x0DCu
#define EDG_REG_REPLAY_DIV(word)       (EDG_REG_REPLAY_DIV0 + 4u * (unsigned)(word))

/* register blocks */
#define EDG_REG_HOST_BASE           0x100u
#define EDG_REG_HOST_STRIDE         0x040u
#define EDG_REG_CHANNEL_BASE        0x400u
#define EDG_REG_CHANNEL_STRIDE      0x040u

#define EDG_HOST_REG(h, off)    (EDG_REG_HOST_BASE + EDG_REG_HOST_STRIDE * (unsigned)(h) + (unsigned)(off))
#define EDG_CHANNEL_REG(c, off) (EDG_REG_CHANNEL_BASE + EDG_REG_CHANNEL_STRIDE * (unsigned)(c) + (unsigned)(off))

/* filter blocks, one per channel, unmapped in a build without the filter */
#define EDG_REG_FILTER_BASE         0x600u
#define EDG_REG_FILTER_STRIDE       0x040u
#define EDG_FILTER_REG(c, off)  (EDG_REG_FILTER_BASE + EDG_REG_FILTER_STRIDE * (unsigned)(c) + (unsigned)(off))

/* host block offsets */
#define EDG_HREG_CTRL           0x00u
#define EDG_HREG_WEIGHT         0x04u
#define EDG_HREG_MAX_RATE       0x08u
#define EDG_HREG_MAX_DEPTH      0x0Cu
#define EDG_HREG_MIN_DEPTH      0x10u
#define EDG_HREG_TRACKER        0x14u
#define EDG_HREG_CREDITS        0x18u
#define EDG_HREG_STATUS         0x1Cu
#define EDG_HREG_MIN_RATE       0x20u
#define EDG_HREG_MIN_RATE_CHANNEL(c)  (EDG_HREG_MIN_RATE + 4u * (unsigned)(c))
#define EDG_HREG_ERR_LOG        0x30u
#define EDG_HREG_REQ_COUNT      0x34u
#define EDG_HREG_RSP_COUNT      0x38u
#define EDG_HREG_ERR_COUNT      0x3Cu

/* channel block offsets */
#define EDG_CREG_GRANTS         0x00u
#define EDG_CREG_READS          0x04u
#define EDG_CREG_WRITES         0x08u
#define EDG_CREG_MEM_ERRORS     0x0Cu
#define EDG_CREG_POISON         0x10u
#define EDG_CREG_TRACE_RECORDS  0x14u
#define EDG_CREG_TRACE_DROPPED  0x18u
#define EDG_CREG_REPLAY_LENGTH  0x1Cu
#define EDG_CREG_TRACE_SPILLED  0x20u
#define EDG_CREG_TRACE_DAMAGED_LO  0x24u
#define EDG_CREG_TRACE_DAMAGED_HI  0x28u

/* filter block offsets, counters that wrap at 2^32 */
#define EDG_FREG_LOOKUPS          0x00u
#define EDG_FREG_HITS             0x04u
#define EDG_FREG_VICTIMS          0x08u
#define EDG_FREG_EVICTIONS        0x0Cu
#define EDG_FREG_SNOOPS           0x10u
#define EDG_FREG_OWNER_TRANSFERS  0x14u
#define EDG_FREG_POISONED_LINES   0x18u

/* field access, masks are in place */
#define EDG_FIELD_GET(value, field)  (((unsigned)(value) & field##_MASK) >> field##_SHIFT)
#define EDG_FIELD_SET(value, field)  (((unsigned)(value) << field##_SHIFT) & field##_MASK)

/* ID */
#define EDG_ID_VALUE            0x45444731u

/* BUILD */
#define EDG_BUILD_HOSTS_SHIFT       0u
#define EDG_BUILD_HOSTS_MASK        0x0000000Fu
#define EDG_BUILD_CHANNELS_SHIFT    4u
#define EDG_BUILD_CHANNELS_MASK     0x000000F0u
#define EDG_BUILD_TRACKERS_SHIFT    8u
#define EDG_BUILD_TRACKERS_MASK     0x0001FF00u
#define EDG_BUILD_COHERENT_SHIFT    17u
#define EDG_BUILD_COHERENT_MASK     0x00020000u
#define EDG_BUILD_RECORDS16_SHIFT   20u
#define EDG_BUILD_RECORDS16_MASK    0xFFF00000u
#define EDG_BUILD_VALUE_OF(hosts, channels, trackers, records, coherent) \
  (EDG_FIELD_SET(hosts, EDG_BUILD_HOSTS) | EDG_FIELD_SET(channels, EDG_BUILD_CHANNELS) | \
   EDG_FIELD_SET(trackers, EDG_BUILD_TRACKERS) | EDG_FIELD_SET(coherent, EDG_BUILD_COHERENT) | \
   EDG_FIELD_SET((unsigned)(records) / 16u, EDG_BUILD_RECORDS16))
/* the shipped builds have the filter */
#define EDG_BUILD_VALUE(hosts, channels, trackers, records) \
  EDG_BUILD_VALUE_OF(hosts, channels, trackers, records, 1u)
#define EDG_LARGE_BUILD_VALUE       0x2002C048u
#define EDG_SMALL_BUILD_VALUE       0x08024012u
#define EDG_FORMAL_BUILD_VALUE      0x02020422u

/* COMMIT, write-only pulse */
#define EDG_COMMIT_APPLY_SHIFT      0u
#define EDG_COMMIT_APPLY_MASK       0x00000001u

/* STATUS, read only */
#define EDG_STATUS_INIT_DONE_SHIFT    0u
#define EDG_STATUS_INIT_DONE_MASK     0x00000001u
#define EDG_STATUS_EXT_BUSY_SHIFT     1u
#define EDG_STATUS_EXT_BUSY_MASK      0x00000002u
#define EDG_STATUS_FATAL_HOSTS_SHIFT  8u
#define EDG_STATUS_FATAL_HOSTS_MASK   0x0000FF00u
#define EDG_STATUS_RESET              0x00000000u

/* IRQ_STATUS, write 1 to clear, and IRQ_ENABLE */
#define EDG_IRQ_EXTENT_DONE_BIT     0u
#define EDG_IRQ_HOST_FATAL_BIT      1u
#define EDG_IRQ_INIT_DONE_BIT       2u
#define EDG_IRQ_MEM_ERROR_BIT       3u
#define EDG_IRQ_TRACE_STOPPED_BIT   4u
#define EDG_IRQ_REPLAY_DIVERGED_BIT 5u
#define EDG_IRQ_REPLAY_DONE_BIT     6u
#define EDG_IRQ_EXTENT_DONE         (1u << EDG_IRQ_EXTENT_DONE_BIT)
#define EDG_IRQ_HOST_FATAL          (1u << EDG_IRQ_HOST_FATAL_BIT)
#define EDG_IRQ_INIT_DONE           (1u << EDG_IRQ_INIT_DONE_BIT)
#define EDG_IRQ_MEM_ERROR           (1u << EDG_IRQ_MEM_ERROR_BIT)
#define EDG_IRQ_TRACE_STOPPED       (1u << EDG_IRQ_TRACE_STOPPED_BIT)
#define EDG_IRQ_REPLAY_DIVERGED     (1u << EDG_IRQ_REPLAY_DIVERGED_BIT)
#define EDG_IRQ_REPLAY_DONE         (1u << EDG_IRQ_REPLAY_DONE_BIT)
#define EDG_IRQ_ALL                 0x0000007Fu
#define EDG_IRQ_ENABLE_SHIFT        0u
#define EDG_IRQ_ENABLE_MASK         0x0000007Fu
#define EDG_IRQ_STATUS_RESET        0x00000000u
#define EDG_IRQ_ENABLE_RESET        0x00000000u

/* INFLIGHT_LIMIT, shadowed, reset depends on the build */
#define EDG_INFLIGHT_LIMIT_SHIFT    0u
#define EDG_INFLIGHT_LIMIT_MASK     0x000001FFu
#define EDG_INFLIGHT_LIMIT_RESET(trackers)  ((unsigned)(trackers))

/* RSP_TIMEOUT, shadowed, 0 disables */
#define EDG_RSP_TIMEOUT_CYCLES_SHIFT  0u
#define EDG_RSP_TIMEOUT_CYCLES_MASK   0x000FFFFFu
#define EDG_RSP_TIMEOUT_RESET         0x00010000u

/* TRACE_BASE, shadowed, 0 means no trace region */
#define EDG_TRACE_BASE_EXTENT_SHIFT   0u
#define EDG_TRACE_BASE_EXTENT_MASK    0x00000FFFu
#define EDG_TRACE_BASE_RESET          0x00000000u

/* SNOOP_TIMEOUT, shadowed, 0 disables */
#define EDG_SNOOP_TIMEOUT_CYCLES_SHIFT  0u
#define EDG_SNOOP_TIMEOUT_CYCLES_MASK   0x000FFFFFu
#define EDG_SNOOP_TIMEOUT_RESET         0x00010000u

/* EVICT_RESERVE, shadowed
   A 0 applies as 1 and reads back as written. The reset value is the larger of 1 and the
   smaller of 2 x hosts and trackers / 8. */
#define EDG_EVICT_RESERVE_SHIFT     0u
#define EDG_EVICT_RESERVE_MASK      0x000001FFu
#define EDG_EVICT_RESERVE_SHARE(trackers, hosts) \
  ((2u * (unsigned)(hosts) < (unsigned)(trackers) / 8u) ? 2u * (unsigned)(hosts) : (unsigned)(trackers) / 8u)
#define EDG_EVICT_RESERVE_RESET(trackers, hosts) \
  ((EDG_EVICT_RESERVE_SHARE(trackers, hosts) > 1u) ? EDG_EVICT_RESERVE_SHARE(trackers, hosts) : 1u)

/* WALK_STATUS, read only, the oldest walk that runs or waits on some channel */
#define EDG_WALK_STATUS_BUSY_SHIFT    0u
#define EDG_WALK_STATUS_BUSY_MASK     0x00000001u
#define EDG_WALK_STATUS_REASON_SHIFT  1u
#define EDG_WALK_STATUS_REASON_MASK   0x0000000Eu
#define EDG_WALK_STATUS_HOST_SHIFT    4u
#define EDG_WALK_STATUS_HOST_MASK     0x00000070u
#define EDG_WALK_STATUS_RESET         0x00000000u

/* SNOOP_TIMEOUTS, read only, hosts made fatal with cause 10, wraps at 2^32 */
#define EDG_SNOOP_TIMEOUTS_COUNT_SHIFT  0u
#define EDG_SNOOP_TIMEOUTS_COUNT_MASK   0xFFFFFFFFu
#define EDG_SNOOP_TIMEOUTS_RESET        0x00000000u

/* walk reasons */
#define EDG_WALK_NONE                 0u
#define EDG_WALK_RELEASE              1u
#define EDG_WALK_FATAL                2u
#define EDG_WALK_CAPTURE              3u
#define EDG_WALK_REPLAY               4u

/* TIME_LO and TIME_HI
   A TIME_LO read latches the upper half for the next TIME_HI read. A TIME_HI write sets
   a pending upper half, which the next TIME_LO write loads with it into the time base. */
#define EDG_TIME_LO_SHIFT           0u
#define EDG_TIME_LO_MASK            0xFFFFFFFFu
#define EDG_TIME_HI_SHIFT           0u
#define EDG_TIME_HI_MASK            0x0000FFFFu
#define EDG_TIME_BITS               48u
#define EDG_TIME_RESET              0x00000000u

/* EXT_OWNERS, bits at or above the host count read 0 */
#define EDG_EXT_OWNERS_SET_SHIFT    0u
#define EDG_EXT_OWNERS_SET_MASK     0x000000FFu
#define EDG_EXT_OWNERS_RESET        0x00000000u

/* EXT_ENTRY */
#define EDG_EXT_ENTRY_INDEX_SHIFT        0u
#define EDG_EXT_ENTRY_INDEX_MASK         0x00000FFFu
#define EDG_EXT_ENTRY_POOL_EXTENT_SHIFT  16u
#define EDG_EXT_ENTRY_POOL_EXTENT_MASK   0x0FFF0000u
#define EDG_EXT_ENTRY_READ_SHIFT         28u
#define EDG_EXT_ENTRY_READ_MASK          0x10000000u
#define EDG_EXT_ENTRY_WRITE_SHIFT        29u
#define EDG_EXT_ENTRY_WRITE_MASK         0x20000000u
#define EDG_EXT_ENTRY_COHERENT_SHIFT     30u
#define EDG_EXT_ENTRY_COHERENT_MASK      0x40000000u
#define EDG_EXT_ENTRY_RESET              0x00000000u

/* EXT_CMD, write-only pulse, 0 and 3 do nothing */
#define EDG_EXT_CMD_OP_SHIFT        0u
#define EDG_EXT_CMD_OP_MASK         0x00000003u

/* EXT_STATUS, read only */
#define EDG_EXT_STATUS_BUSY_SHIFT   0u
#define EDG_EXT_STATUS_BUSY_MASK    0x00000001u
#define EDG_EXT_STATUS_DONE_SHIFT   1u
#define EDG_EXT_STATUS_DONE_MASK    0x00000002u
#define EDG_EXT_STATUS_CODE_SHIFT   4u
#define EDG_EXT_STATUS_CODE_MASK    0x00000070u
#define EDG_EXT_STATUS_RESET        0x00000000u

/* TRACE_CTRL, arm and stop are write-only pulses, the other fields are taken at the arm */
#define EDG_TRACE_CTRL_ARM_SHIFT             0u
#define EDG_TRACE_CTRL_ARM_MASK              0x00000001u
#define EDG_TRACE_CTRL_STOP_SHIFT            1u
#define EDG_TRACE_CTRL_STOP_MASK             0x00000002u
#define EDG_TRACE_CTRL_BEST_EFFORT_SHIFT     2u
#define EDG_TRACE_CTRL_BEST_EFFORT_MASK      0x00000004u
#define EDG_TRACE_CTRL_HOST_TRIGGER_SHIFT    4u
#define EDG_TRACE_CTRL_HOST_TRIGGER_MASK     0x00000010u
#define EDG_TRACE_CTRL_RANGE_TRIGGER_SHIFT   5u
#define EDG_TRACE_CTRL_RANGE_TRIGGER_MASK    0x00000020u
#define EDG_TRACE_CTRL_WINDOW_TRIGGER_SHIFT  6u
#define EDG_TRACE_CTRL_WINDOW_TRIGGER_MASK   0x00000040u
#define EDG_TRACE_CTRL_RESET                 0x00000000u

/* TRACE_STATUS, read only, damaged is the OR of the channels' TRACE_DAMAGED_HI valid bits */
#define EDG_TRACE_STATUS_ARMED_SHIFT       0u
#define EDG_TRACE_STATUS_ARMED_MASK        0x00000001u
#define EDG_TRACE_STATUS_CAPTURING_SHIFT   1u
#define EDG_TRACE_STATUS_CAPTURING_MASK    0x00000002u
#define EDG_TRACE_STATUS_STOPPED_SHIFT     2u
#define EDG_TRACE_STATUS_STOPPED_MASK      0x00000004u
#define EDG_TRACE_STATUS_REFUSED_SHIFT     3u
#define EDG_TRACE_STATUS_REFUSED_MASK      0x00000008u
#define EDG_TRACE_STATUS_STOP_CAUSE_SHIFT  4u
#define EDG_TRACE_STATUS_STOP_CAUSE_MASK   0x00000070u
#define EDG_TRACE_STATUS_LOST_SHIFT        8u
#define EDG_TRACE_STATUS_LOST_MASK         0x00000100u
#define EDG_TRACE_STATUS_DAMAGED_SHIFT     9u
#define EDG_TRACE_STATUS_DAMAGED_MASK      0x00000200u
#define EDG_TRACE_STATUS_RESET             0x00000000u

/* TRACE_HOST_MASK, bits at or above the host count read 0 */
#define EDG_TRACE_HOST_MASK_HOSTS_SHIFT    0u
#define EDG_TRACE_HOST_MASK_HOSTS_MASK     0x000000FFu
#define EDG_TRACE_HOST_MASK_RESET          0x00000000u

/* TRACE_RANGE_BASE and TRACE_RANGE_LIMIT, pool line split in two words, limit inclusive */
#define EDG_TRACE_RANGE_LO_SHIFT           0u
#define EDG_TRACE_RANGE_LO_MASK            0xFFFFFFFFu
#define EDG_TRACE_RANGE_HI_SHIFT           0u
#define EDG_TRACE_RANGE_HI_MASK            0x0000000Fu
#define EDG_TRACE_RANGE_RESET              0x00000000u

/* TRACE_WINDOW_START and TRACE_WINDOW_END, time split in two words, end exclusive */
#define EDG_TRACE_WINDOW_LO_SHIFT          0u
#define EDG_TRACE_WINDOW_LO_MASK           0xFFFFFFFFu
#define EDG_TRACE_WINDOW_HI_SHIFT          0u
#define EDG_TRACE_WINDOW_HI_MASK           0x0000FFFFu
#define EDG_TRACE_WINDOW_RESET             0x00000000u

/* TRACE_RECORD_LIMIT, 0 means none */
#define EDG_TRACE_RECORD_LIMIT_SHIFT       0u
#define EDG_TRACE_RECORD_LIMIT_MASK        0xFFFFFFFFu
#define EDG_TRACE_RECORD_LIMIT_RESET       0x00000000u

/* TRACE_URGENT, reset depends on the build */
#define EDG_TRACE_URGENT_LINES_SHIFT       0u
#define EDG_TRACE_URGENT_LINES_MASK        0x00000FFFu
#define EDG_TRACE_URGENT_RESET(records)    ((unsigned)(records) / 8u)

/* LOG_WEIGHT, shadowed */
#define EDG_LOG_WEIGHT_SHIFT               0u
#define EDG_LOG_WEIGHT_MASK                0x000000FFu
#define EDG_LOG_WEIGHT_RESET               1u

/* LOG_RESERVE, shadowed, reset depends on the build */
#define EDG_LOG_RESERVE_SHIFT              0u
#define EDG_LOG_RESERVE_MASK               0x000001FFu
#define EDG_LOG_RESERVE_RESET(trackers) \
  (((unsigned)(trackers) * 11u / 64u) > 1u ? ((unsigned)(trackers) * 11u / 64u) : 1u)

/* REPLAY_CTRL, both bits are write-only pulses */
#define EDG_REPLAY_CTRL_START_SHIFT        0u
#define EDG_REPLAY_CTRL_START_MASK         0x00000001u
#define EDG_REPLAY_CTRL_ABORT_SHIFT        1u
#define EDG_REPLAY_CTRL_ABORT_MASK         0x00000002u

/* REPLAY_STATUS, read only */
#define EDG_REPLAY_STATUS_ACTIVE_SHIFT     0u
#define EDG_REPLAY_STATUS_ACTIVE_MASK      0x00000001u
#define EDG_REPLAY_STATUS_DIVERGED_SHIFT   1u
#define EDG_REPLAY_STATUS_DIVERGED_MASK    0x00000002u
#define EDG_REPLAY_STATUS_DONE_SHIFT       2u
#define EDG_REPLAY_STATUS_DONE_MASK        0x00000004u
#define EDG_REPLAY_STATUS_REFUSED_SHIFT    3u
#define EDG_REPLAY_STATUS_REFUSED_MASK     0x00000008u
#define EDG_REPLAY_STATUS_RESET            0x00000000u

/* REPLAY_TIMEOUT, not shadowed, 0 disables */
#define EDG_REPLAY_TIMEOUT_CYCLES_SHIFT    0u
#define EDG_REPLAY_TIMEOUT_CYCLES_MASK     0x000FFFFFu
#define EDG_REPLAY_TIMEOUT_RESET           0x00010000u

/* REPLAY_DIV0 to REPLAY_DIV3, read only, the divergence record in four words, DIV0 lowest */
#define EDG_REPLAY_DIV_WORDS               4u
#define EDG_REPLAY_DIV_RESET               0x00000000u

/* channel TRACE_RECORDS, TRACE_DROPPED and TRACE_SPILLED, read only
   They saturate at 2^32 - 1 and are cleared by an arm that is taken. */
#define EDG_TRACE_COUNTER_MAX              0xFFFFFFFFu
#define EDG_TRACE_COUNTER_RESET            0x00000000u

/* channel TRACE_DAMAGED_LO and TRACE_DAMAGED_HI, read only
   The lowest region line whose spill write failed, cleared when a capture starts. */
#define EDG_TRACE_DAMAGED_LO_SHIFT         0u
#define EDG_TRACE_DAMAGED_LO_MASK          0xFFFFFFFFu
#define EDG_TRACE_DAMAGED_HI_SHIFT         0u
#define EDG_TRACE_DAMAGED_HI_MASK          0x0000000Fu
#define EDG_TRACE_DAMAGED_VALID_SHIFT      31u
#define EDG_TRACE_DAMAGED_VALID_MASK       0x80000000u
#define EDG_TRACE_DAMAGED_RESET            0x00000000u

/* channel REPLAY_LENGTH, not shadowed */
#define EDG_REPLAY_LENGTH_SHIFT            0u
#define EDG_REPLAY_LENGTH_MASK             0xFFFFFFFFu
#define EDG_REPLAY_LENGTH_RESET            0x00000000u

/* trace records, shifts and widths within the 128-bit record */
#define EDG_RECORD_BITS                128u
#define EDG_RECORD_WORDS               4u
#define EDG_RECORDS_PER_LINE           4u
#define EDG_TRACE_RING_LINES(records)  ((unsigned)(records) / EDG_RECORDS_PER_LINE)

#define EDG_RECORD_TYPE_SHIFT          0u
#define EDG_RECORD_TYPE_BITS           3u
#define EDG_RECORD_CAUSE_SHIFT         3u
#define EDG_RECORD_CAUSE_BITS          3u
#define EDG_RECORD_HOST_SHIFT          6u
#define EDG_RECORD_HOST_BITS           3u
#define EDG_RECORD_OPCODE_SHIFT        9u
#define EDG_RECORD_OPCODE_BITS         3u
#define EDG_RECORD_TAG_SHIFT           12u
#define EDG_RECORD_TAG_BITS            8u
#define EDG_RECORD_LINE_SHIFT          20u
#define EDG_RECORD_LINE_BITS           36u
#define EDG_RECORD_LOST_SHIFT          20u
#define EDG_RECORD_LOST_BITS           36u
#define EDG_RECORD_SEQ_SHIFT           56u
#define EDG_RECORD_SEQ_BITS            24u
#define EDG_RECORD_TIME_SHIFT          80u
#define EDG_RECORD_TIME_BITS           48u

/* cause field of an eviction record */
#define EDG_RECORD_EVICTION            0u
#define EDG_RECORD_POISON_EVICTION     1u

/* record types */
#define EDG_RECORD_PAD                 0u
#define EDG_RECORD_COMMIT              1u
#define EDG_RECORD_GAP                 2u
#define EDG_RECORD_START               3u
#define EDG_RECORD_STOP                4u
#define EDG_RECORD_DIVERGE             5u

/* trigger causes, in a start record */
#define EDG_TRIGGER_NONE               0u
#define EDG_TRIGGER_HOST               1u
#define EDG_TRIGGER_RANGE              2u
#define EDG_TRIGGER_WINDOW             3u
#define EDG_TRIGGER_IMMEDIATE          4u

/* stop causes, in a stop record and TRACE_STATUS */
#define EDG_STOP_NONE                  0u
#define EDG_STOP_WINDOW                1u
#define EDG_STOP_LIMIT                 2u
#define EDG_STOP_COMMAND               3u
#define EDG_STOP_REGION                4u

/* divergence record, shifts and widths within its 128 bits */
#define EDG_DIVERGE_TYPE_SHIFT             0u
#define EDG_DIVERGE_TYPE_BITS              3u
#define EDG_DIVERGE_CAUSE_SHIFT            3u
#define EDG_DIVERGE_CAUSE_BITS             3u
#define EDG_DIVERGE_CHANNEL_SHIFT          6u
#define EDG_DIVERGE_CHANNEL_BITS           2u
#define EDG_DIVERGE_HOST_SHIFT             8u
#define EDG_DIVERGE_HOST_BITS              3u
#define EDG_DIVERGE_EXPECTED_OPCODE_SHIFT  11u
#define EDG_DIVERGE_EXPECTED_OPCODE_BITS   3u
#define EDG_DIVERGE_OBSERVED_OPCODE_SHIFT  14u
#define EDG_DIVERGE_OBSERVED_OPCODE_BITS   3u
#define EDG_DIVERGE_OBSERVED_VALID_SHIFT   17u
#define EDG_DIVERGE_OBSERVED_VALID_BITS    1u
#define EDG_DIVERGE_SEQ_SHIFT              24u
#define EDG_DIVERGE_SEQ_BITS               24u
#define EDG_DIVERGE_EXPECTED_LINE_SHIFT    48u
#define EDG_DIVERGE_EXPECTED_LINE_BITS     36u
#define EDG_DIVERGE_OBSERVED_LINE_SHIFT    84u
#define EDG_DIVERGE_OBSERVED_LINE_BITS     36u

/* divergence causes */
#define EDG_DIVERGE_MISMATCH               0u
#define EDG_DIVERGE_TIMEOUT                1u
#define EDG_DIVERGE_GAP                    2u
#define EDG_DIVERGE_HOST                   3u
#define EDG_DIVERGE_LOG_ERROR              4u

/* host CTRL, write-only pulse */
#define EDG_HOST_CTRL_RESTART_SHIFT  0u
#define EDG_HOST_CTRL_RESTART_MASK   0x00000001u

/* host WEIGHT, shadowed */
#define EDG_HOST_WEIGHT_SHIFT       0u
#define EDG_HOST_WEIGHT_MASK        0x000000FFu
#define EDG_HOST_WEIGHT_RESET       1u

/* host MAX_RATE, shadowed */
#define EDG_HOST_MAX_RATE_SHIFT     0u
#define EDG_HOST_MAX_RATE_MASK      0x000FFFFFu
#define EDG_HOST_MAX_RATE_RESET     0x00010000u

/* host MAX_DEPTH, shadowed */
#define EDG_HOST_MAX_DEPTH_SHIFT    0u
#define EDG_HOST_MAX_DEPTH_MASK     0x0000FFFFu
#define EDG_HOST_MAX_DEPTH_RESET    64u

/* host MIN_DEPTH, shadowed */
#define EDG_HOST_MIN_DEPTH_SHIFT    0u
#define EDG_HOST_MIN_DEPTH_MASK     0x0000FFFFu
#define EDG_HOST_MIN_DEPTH_RESET    16u

/* host TRACKER, shadowed, reset depends on the build */
#define EDG_HOST_TRACKER_RESERVE_SHIFT  0u
#define EDG_HOST_TRACKER_RESERVE_MASK   0x000001FFu
#define EDG_HOST_TRACKER_CAP_SHIFT      16u
#define EDG_HOST_TRACKER_CAP_MASK       0x01FF0000u
#define EDG_HOST_TRACKER_RESERVE_RESET(trackers, hosts)  1u
#define EDG_HOST_TRACKER_CAP_RESET(trackers)             ((unsigned)(trackers))
#define EDG_HOST_TRACKER_RESET(trackers, hosts) \
  (EDG_FIELD_SET(EDG_HOST_TRACKER_RESERVE_RESET(trackers, hosts), EDG_HOST_TRACKER_RESERVE) | \
   EDG_FIELD_SET(EDG_HOST_TRACKER_CAP_RESET(trackers), EDG_HOST_TRACKER_CAP))

/* host CREDITS, shadowed, each allowance 1 to 16
   A 0 applies as 1 and a value above 16 as 16, and both read back as written. */
#define EDG_HOST_CREDITS_READ_SHIFT   0u
#define EDG_HOST_CREDITS_READ_MASK    0x0000001Fu
#define EDG_HOST_CREDITS_WRITE_SHIFT  8u
#define EDG_HOST_CREDITS_WRITE_MASK   0x00001F00u
#define EDG_HOST_CREDITS_MIN          1u
#define EDG_HOST_CREDITS_MAX          16u
#define EDG_HOST_CREDITS_RESET        0x00001010u

/* host STATUS, read only */
#define EDG_HOST_STATUS_FATAL_SHIFT        0u
#define EDG_HOST_STATUS_FATAL_MASK         0x00000001u
#define EDG_HOST_STATUS_ACTIVE_SHIFT       1u
#define EDG_HOST_STATUS_ACTIVE_MASK        0x00000002u
#define EDG_HOST_STATUS_CLEARING_SHIFT     2u
#define EDG_HOST_STATUS_CLEARING_MASK      0x00000004u
#define EDG_HOST_STATUS_CAUSE_SHIFT        4u
#define EDG_HOST_STATUS_CAUSE_MASK         0x000000F0u
#define EDG_HOST_STATUS_OUTSTANDING_SHIFT  8u
#define EDG_HOST_STATUS_OUTSTANDING_MASK   0x0001FF00u
#define EDG_HOST_STATUS_RESET              0x00000000u

/* host MIN_RATE[c], shadowed */
#define EDG_HOST_MIN_RATE_SHIFT     0u
#define EDG_HOST_MIN_RATE_MASK      0x000FFFFFu
#define EDG_HOST_MIN_RATE_RESET     0x00000000u

/* host ERR_LOG, read only, any write clears it */
#define EDG_HOST_ERR_LOG_VALID_SHIFT  0u
#define EDG_HOST_ERR_LOG_VALID_MASK   0x00000001u
#define EDG_HOST_ERR_LOG_CODE_SHIFT   1u
#define EDG_HOST_ERR_LOG_CODE_MASK    0x0000000Eu
#define EDG_HOST_ERR_LOG_TAG_SHIFT    8u
#define EDG_HOST_ERR_LOG_TAG_MASK     0x0000FF00u
#define EDG_HOST_ERR_LOG_RESET        0x00000000u

/* host REQ_COUNT, RSP_COUNT, ERR_COUNT and channel GRANTS to POISON wrap at 2^32 */
#define EDG_COUNTER_RESET           0x00000000u

#endif
