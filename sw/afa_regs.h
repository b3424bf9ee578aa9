/* Aedicule-FA register map */

#ifndef AFA_REGS_H
#define AFA_REGS_H

/*
 * Byte address on APB = window << 16 | word << 2. Every register is 32 bits and unused bits
 * read 0. Reads of unknown addresses return 0. A 64-bit counter is read low word first, which
 * latches the high word for the following read.
 */
#define AFA_REG(window, word) ((((unsigned int)(window)) << 16) | (((unsigned int)(word)) << 2))
#define AFA_FIELD(value, shift, width) (((value) >> (shift)) & ((1u << (width)) - 1u))

/* Windows */
#define AFA_WIN_CSR     0x0u
#define AFA_WIN_PKT_IN  0x1u
#define AFA_WIN_IBUF    0x2u
#define AFA_WIN_REQ     0x3u
#define AFA_WIN_ISCHED  0x4u
#define AFA_WIN_SPRAY   0x5u
#define AFA_WIN_LINK    0x6u
#define AFA_WIN_REACH   0x7u
#define AFA_WIN_REORDER 0x8u
#define AFA_WIN_EBUF    0x9u
#define AFA_WIN_ESCHED  0xAu

/* Tables start at this word in their window */
#define AFA_TABLE_WORD 0x1000u

/* CSR window */
#define AFA_CSR_ID              AFA_REG(AFA_WIN_CSR, 0x000)
#define AFA_CSR_ID_VALUE        0x41464131u
#define AFA_CSR_CONTROL         AFA_REG(AFA_WIN_CSR, 0x001)
#define AFA_CONTROL_ENABLE      (1u << 0)
#define AFA_CONTROL_MESH_MODE   (1u << 1)
#define AFA_CSR_ADAPTER         AFA_REG(AFA_WIN_CSR, 0x002)
#define AFA_ADAPTER_ID_SHIFT    0
#define AFA_ADAPTER_ID_WIDTH    8
#define AFA_ADAPTER_SIZE_SHIFT  8
#define AFA_ADAPTER_SIZE_WIDTH  9
#define AFA_CSR_ACTIVE_LINKS    AFA_REG(AFA_WIN_CSR, 0x003)
#define AFA_CSR_PLANES          AFA_REG(AFA_WIN_CSR, 0x004)
#define AFA_PLANES_COUNT_SHIFT  0
#define AFA_PLANES_COUNT_WIDTH  3
#define AFA_PLANES_CLASS_SHIFT  8
#define AFA_PLANES_CLASS_WIDTH  4
#define AFA_CSR_SESSION         AFA_REG(AFA_WIN_CSR, 0x005)
#define AFA_CSR_STATUS          AFA_REG(AFA_WIN_CSR, 0x006)
#define AFA_STATUS_RUNNING      (1u << 0)
#define AFA_STATUS_CORE_RESET   (1u << 1)
#define AFA_CSR_REFRESH_CYCLES  AFA_REG(AFA_WIN_CSR, 0x008)
#define AFA_CSR_GAP_TIMEOUT     AFA_REG(AFA_WIN_CSR, 0x009)
#define AFA_CSR_OPEN_TIMEOUT    AFA_REG(AFA_WIN_CSR, 0x00A)
#define AFA_CSR_SKEW_HOLD       AFA_REG(AFA_WIN_CSR, 0x00B)
#define AFA_CSR_LINK_UP_CYCLES  AFA_REG(AFA_WIN_CSR, 0x00C)
#define AFA_CSR_REACH_TIMEOUT   AFA_REG(AFA_WIN_CSR, 0x00D)
#define AFA_CSR_AGE_OUT         AFA_REG(AFA_WIN_CSR, 0x00E)
#define AFA_CSR_QUIET_CYCLES    AFA_REG(AFA_WIN_CSR, 0x00F)
#define AFA_CSR_PACK_HOLD       AFA_REG(AFA_WIN_CSR, 0x010)
#define AFA_CSR_IDLE_FORFEIT    AFA_REG(AFA_WIN_CSR, 0x011)
#define AFA_CSR_IRQ_STATUS0     AFA_REG(AFA_WIN_CSR, 0x014)
#define AFA_CSR_IRQ_STATUS1     AFA_REG(AFA_WIN_CSR, 0x015)
#define AFA_CSR_IRQ_MASK0       AFA_REG(AFA_WIN_CSR, 0x016)
#define AFA_CSR_IRQ_MASK1       AFA_REG(AFA_WIN_CSR, 0x017)
#define AFA_CSR_INJECT          AFA_REG(AFA_WIN_CSR, 0x018)
#define AFA_INJECT_TARGET_SHIFT 0
#define AFA_INJECT_TARGET_WIDTH 3
#define AFA_INJECT_DOUBLE_BIT   (1u << 3)
#define AFA_INJECT_ARM          (1u << 4)

/* Reset values of the CSR window */
#define AFA_DEFAULT_SYSTEM_SIZE   2u
#define AFA_DEFAULT_PLANES        1u
#define AFA_DEFAULT_CLASSES       8u
#define AFA_DEFAULT_REFRESH       425u
#define AFA_DEFAULT_GAP_TIMEOUT   1700u
#define AFA_DEFAULT_OPEN_TIMEOUT  27200u
#define AFA_DEFAULT_SKEW_HOLD     1275u
#define AFA_DEFAULT_LINK_UP       4250u
#define AFA_DEFAULT_REACH_TIMEOUT 4250u
#define AFA_DEFAULT_AGE_OUT       42500u
#define AFA_DEFAULT_QUIET         1700u
#define AFA_DEFAULT_PACK_HOLD     2u
#define AFA_DEFAULT_IDLE_FORFEIT  8u

/* Injection targets */
#define AFA_INJECT_NONE       0u
#define AFA_INJECT_IBUF_DATA  1u
#define AFA_INJECT_IBUF_PTR_A 2u
#define AFA_INJECT_IBUF_PTR_B 3u
#define AFA_INJECT_EBUF_DATA  4u
#define AFA_INJECT_EBUF_PTR_A 5u
#define AFA_INJECT_EBUF_PTR_B 6u

/*
 * Interrupt status bit of event line `line` (0 to 3) of the unit in `window`. Windows 1 to 8
 * are in IRQ_STATUS0, windows 9 and 10 in IRQ_STATUS1.
 */
#define AFA_IRQ_STATUS_REG(window) ((window) <= 8u ? AFA_CSR_IRQ_STATUS0 : AFA_CSR_IRQ_STATUS1)
#define AFA_IRQ_BIT(window, line) \
  (1u << ((window) <= 8u ? 4u * ((window) - 1u) + (line) : 4u * ((window) - 9u) + (line)))

/* Event lines of the packet ingress */
#define AFA_PKT_IN_EVENT_UNMAPPED  0u
#define AFA_PKT_IN_EVENT_ADMISSION 1u
#define AFA_PKT_IN_EVENT_TRUNCATED 2u
#define AFA_PKT_IN_EVENT_ABORTED   3u

/* Packet ingress window */
#define AFA_PKT_IN_CLASS_MAP        AFA_REG(AFA_WIN_PKT_IN, 0x000)
#define AFA_CLASS_MAP_SHIFT(tclass) (3u * (tclass))
#define AFA_CLASS_MAP_IDENTITY      0x00FAC688u
#define AFA_PKT_IN_RX_PACKETS_LO    AFA_REG(AFA_WIN_PKT_IN, 0x010)
#define AFA_PKT_IN_RX_PACKETS_HI    AFA_REG(AFA_WIN_PKT_IN, 0x011)
#define AFA_PKT_IN_DROP_UNMAPPED    AFA_REG(AFA_WIN_PKT_IN, 0x012)
#define AFA_PKT_IN_DROP_DEPTH       AFA_REG(AFA_WIN_PKT_IN, 0x013)
#define AFA_PKT_IN_DROP_RESERVE     AFA_REG(AFA_WIN_PKT_IN, 0x014)
#define AFA_PKT_IN_TRUNCATED        AFA_REG(AFA_WIN_PKT_IN, 0x015)
#define AFA_PKT_IN_ABORTED          AFA_REG(AFA_WIN_PKT_IN, 0x016)
#define AFA_PKT_IN_DROP_AGED        AFA_REG(AFA_WIN_PKT_IN, 0x017)
#define AFA_PKT_IN_RX_BYTES_LO      AFA_REG(AFA_WIN_PKT_IN, 0x018)
#define AFA_PKT_IN_RX_BYTES_HI      AFA_REG(AFA_WIN_PKT_IN, 0x019)
#define AFA_PKT_IN_DROP_CLASS       AFA_REG(AFA_WIN_PKT_IN, 0x01A)
#define AFA_PKT_IN_SYSPORT(sysport) AFA_REG(AFA_WIN_PKT_IN, AFA_TABLE_WORD + (sysport))
#define AFA_SYSPORT_INDEX(adapter, port) (((adapter) << 5) | (port))
#define AFA_SYSPORT_VALID           (1u << 11)
#define AFA_SYSPORT_VOQ_WIDTH       11

/* Ingress buffer window */
#define AFA_IBUF_FREE_BUFFERS      AFA_REG(AFA_WIN_IBUF, 0x000)
#define AFA_IBUF_RESERVE           AFA_REG(AFA_WIN_IBUF, 0x001)
#define AFA_IBUF_DEPTH_LIMIT       AFA_REG(AFA_WIN_IBUF, 0x002)
#define AFA_IBUF_ECC_CORRECTED     AFA_REG(AFA_WIN_IBUF, 0x010)
#define AFA_IBUF_ECC_UNCORRECTABLE AFA_REG(AFA_WIN_IBUF, 0x011)
#define AFA_IBUF_POINTER_REPAIRED  AFA_REG(AFA_WIN_IBUF, 0x012)

/* Reset values of the ingress buffer window, full-size and reduced builds */
#define AFA_DEFAULT_IBUF_RESERVE        43u
#define AFA_DEFAULT_DEPTH_LIMIT_FULL    1024u
#define AFA_DEFAULT_DEPTH_LIMIT_REDUCED 448u

/* Least ingress RESERVE, a lower write stores it */
#define AFA_IBUF_RESERVE_MIN 43u

/* Status request window */
#define AFA_REQ_STATUS_SENT     AFA_REG(AFA_WIN_REQ, 0x000)
#define AFA_REQ_PRIORITY_SENT   AFA_REG(AFA_WIN_REQ, 0x001)
#define AFA_REQ_FORFEIT_REQUESTS  AFA_REG(AFA_WIN_REQ, 0x002)
#define AFA_REQ_FORFEITS_DEFERRED AFA_REG(AFA_WIN_REQ, 0x003)
#define AFA_REQ_EARLY_SENT      AFA_REG(AFA_WIN_REQ, 0x004)
#define AFA_REQ_STATUS_STEP     AFA_REG(AFA_WIN_REQ, 0x005)
#define AFA_REQ_STATUS_GAP      AFA_REG(AFA_WIN_REQ, 0x006)
#define AFA_REQ_GROUP(group)    AFA_REG(AFA_WIN_REQ, AFA_TABLE_WORD + (group))
#define AFA_GROUP_VALID         (1u << 0)
#define AFA_GROUP_DEST_SHIFT    1
#define AFA_GROUP_DEST_WIDTH    8
#define AFA_GROUP_FLOW_SHIFT    9
#define AFA_GROUP_FLOW_WIDTH    11

/* Ingress scheduler window */
#define AFA_ISCHED_CLASS_WEIGHT     AFA_REG(AFA_WIN_ISCHED, 0x000)
#define AFA_WEIGHT_SHIFT(tclass)    (4u * (tclass))
#define AFA_ISCHED_MC_WEIGHT        AFA_REG(AFA_WIN_ISCHED, 0x001)
#define AFA_ISCHED_CELLS_SENT       AFA_REG(AFA_WIN_ISCHED, 0x010)
#define AFA_ISCHED_CREDITS_ACCEPTED AFA_REG(AFA_WIN_ISCHED, 0x011)
#define AFA_ISCHED_CREDITS_IGNORED  AFA_REG(AFA_WIN_ISCHED, 0x012)
#define AFA_ISCHED_FLUSHES          AFA_REG(AFA_WIN_ISCHED, 0x013)
#define AFA_ISCHED_ABANDONED_CELLS  AFA_REG(AFA_WIN_ISCHED, 0x014)
#define AFA_ISCHED_FORFEITS         AFA_REG(AFA_WIN_ISCHED, 0x015)
#define AFA_ISCHED_FORFEITS_CANCELLED AFA_REG(AFA_WIN_ISCHED, 0x016)
#define AFA_ISCHED_FORFEITED_UNITS  AFA_REG(AFA_WIN_ISCHED, 0x017)
#define AFA_ISCHED_CREDIT(voq)      AFA_REG(AFA_WIN_ISCHED, 0x1000u + (voq))
#define AFA_ISCHED_DEQUEUED(voq)    AFA_REG(AFA_WIN_ISCHED, 0x2000u + (voq))

/* Spray window */
#define AFA_SPRAY_DATA_CELLS        AFA_REG(AFA_WIN_SPRAY, 0x000)
#define AFA_SPRAY_CTRL_CELLS        AFA_REG(AFA_WIN_SPRAY, 0x001)
#define AFA_SPRAY_DROPPED_LINK_DOWN AFA_REG(AFA_WIN_SPRAY, 0x002)
#define AFA_SPRAY_MC_BUCKET(bucket) AFA_REG(AFA_WIN_SPRAY, AFA_TABLE_WORD + (bucket))
#define AFA_MC_BUCKETS              64u
#define AFA_MC_BUCKET_LINK_WIDTH    5

/* Link window */
#define AFA_LINK_UP                    AFA_REG(AFA_WIN_LINK, 0x000)
#define AFA_LINK_STATUS_QUEUE_DROPS    AFA_REG(AFA_WIN_LINK, 0x010)
#define AFA_LINK_CREDIT_QUEUE_DROPS    AFA_REG(AFA_WIN_LINK, 0x011)
#define AFA_LINK_REACH_QUEUE_DROPS     AFA_REG(AFA_WIN_LINK, 0x012)
#define AFA_LINK_STATUS_QUEUE_PEAK     AFA_REG(AFA_WIN_LINK, 0x014)
#define AFA_LINK_CREDIT_QUEUE_PEAK     AFA_REG(AFA_WIN_LINK, 0x015)
#define AFA_LINK_REACH_QUEUE_PEAK      AFA_REG(AFA_WIN_LINK, 0x016)
#define AFA_LINK_RX_CELLS(link)        AFA_REG(AFA_WIN_LINK, AFA_TABLE_WORD + 4u * (link) + 0u)
#define AFA_LINK_TX_CELLS(link)        AFA_REG(AFA_WIN_LINK, AFA_TABLE_WORD + 4u * (link) + 1u)
#define AFA_LINK_CRC_ERRORS(link)      AFA_REG(AFA_WIN_LINK, AFA_TABLE_WORD + 4u * (link) + 2u)
#define AFA_LINK_DOWN_COUNT(link)      AFA_REG(AFA_WIN_LINK, AFA_TABLE_WORD + 4u * (link) + 3u)

/* Reachability window */
#define AFA_REACH_PEER_RESETS         AFA_REG(AFA_WIN_REACH, 0x000)
#define AFA_REACH_ROW(link, word)     AFA_REG(AFA_WIN_REACH, AFA_TABLE_WORD + 8u * (link) + (word))

/* Reorder window */
#define AFA_REORDER_RELEASED      AFA_REG(AFA_WIN_REORDER, 0x000)
#define AFA_REORDER_DUPLICATES    AFA_REG(AFA_WIN_REORDER, 0x001)
#define AFA_REORDER_GAP_TIMEOUTS  AFA_REG(AFA_WIN_REORDER, 0x002)
#define AFA_REORDER_OPEN_TIMEOUTS AFA_REG(AFA_WIN_REORDER, 0x003)
#define AFA_REORDER_STASH_USED    AFA_REG(AFA_WIN_REORDER, 0x004)
#define AFA_REORDER_HOLD_CYCLES   AFA_REG(AFA_WIN_REORDER, 0x005)
#define AFA_REORDER_RESYNCS       AFA_REG(AFA_WIN_REORDER, 0x006)
#define AFA_REORDER_MC_TABLE_DROPS AFA_REG(AFA_WIN_REORDER, 0x007)
#define AFA_REORDER_INTAKE_STALLS AFA_REG(AFA_WIN_REORDER, 0x008)

/* Egress buffer window */
#define AFA_EBUF_FREE_BUFFERS  AFA_REG(AFA_WIN_EBUF, 0x000)
#define AFA_EBUF_RESERVE       AFA_REG(AFA_WIN_EBUF, 0x001)
#define AFA_EBUF_PORT_THRESHOLD AFA_REG(AFA_WIN_EBUF, 0x002)
#define AFA_EBUF_CLASS_WEIGHT  AFA_REG(AFA_WIN_EBUF, 0x003)
#define AFA_EBUF_FULL_LEVEL    AFA_REG(AFA_WIN_EBUF, 0x004)
#define AFA_EBUF_TX_PACKETS_LO AFA_REG(AFA_WIN_EBUF, 0x010)
#define AFA_EBUF_TX_PACKETS_HI AFA_REG(AFA_WIN_EBUF, 0x011)
#define AFA_EBUF_POISON_DROPS  AFA_REG(AFA_WIN_EBUF, 0x012)
#define AFA_EBUF_ECC_DROPS     AFA_REG(AFA_WIN_EBUF, 0x013)
#define AFA_EBUF_ADMIT_DROPS   AFA_REG(AFA_WIN_EBUF, 0x014)
#define AFA_EBUF_ECC_CORRECTED AFA_REG(AFA_WIN_EBUF, 0x015)
#define AFA_EBUF_MC_UNMAPPED_DROPS AFA_REG(AFA_WIN_EBUF, 0x016)
#define AFA_EBUF_MC_PORT(group) AFA_REG(AFA_WIN_EBUF, AFA_TABLE_WORD + (group))
#define AFA_MC_PORT_VALID      (1u << 5)
#define AFA_MC_PORT_WIDTH      5

/* Egress scheduler window */
#define AFA_ESCHED_IDLE_BUDGET   AFA_REG(AFA_WIN_ESCHED, 0x000)
#define AFA_ESCHED_CLASS_WEIGHT  AFA_REG(AFA_WIN_ESCHED, 0x001)
#define AFA_ESCHED_RESEND_WAIT   AFA_REG(AFA_WIN_ESCHED, 0x002)
#define AFA_ESCHED_CREDITS_SENT  AFA_REG(AFA_WIN_ESCHED, 0x010)
#define AFA_ESCHED_CREDIT_CELLS  AFA_REG(AFA_WIN_ESCHED, 0x011)
#define AFA_ESCHED_RESENDS       AFA_REG(AFA_WIN_ESCHED, 0x012)
#define AFA_ESCHED_ADOPTIONS     AFA_REG(AFA_WIN_ESCHED, 0x013)
#define AFA_ESCHED_IDLE_TOTAL    AFA_REG(AFA_WIN_ESCHED, 0x014)
#define AFA_ESCHED_IDLE_PEAK     AFA_REG(AFA_WIN_ESCHED, 0x015)
#define AFA_ESCHED_BUDGET_CUTS   AFA_REG(AFA_WIN_ESCHED, 0x016)
#define AFA_ESCHED_CREDIT_DROPS  AFA_REG(AFA_WIN_ESCHED, 0x017)
#define AFA_ESCHED_FLOW(flow)    AFA_REG(AFA_WIN_ESCHED, AFA_TABLE_WORD + (flow))
#define AFA_FLOW_VALID           (1u << 0)
#define AFA_FLOW_SOURCE_SHIFT    1
#define AFA_FLOW_SOURCE_WIDTH    8
#define AFA_FLOW_VOQ_SHIFT       9
#define AFA_FLOW_VOQ_WIDTH       11
#define AFA_FLOW_PORT_SHIFT      20
#define AFA_FLOW_PORT_WIDTH      5
#define AFA_FLOW_CLASS_SHIFT     25
#define AFA_FLOW_CLASS_WIDTH     3
#define AFA_ESCHED_SHAPER_RATE(port) AFA_REG(AFA_WIN_ESCHED, 0x2000u + (port))
/* SHAPER_RATE is 32 times the port's drain rate in bytes a core cycle, rounded up */
#define AFA_SHAPER_RATE_FOR(gbps, mhz) ((4000u * (gbps) + (mhz) - 1u) / (mhz))
#define AFA_SHAPER_RATE_800G     7530u
/* Ports that share m_axis (256 bytes a cycle) in equal parts */
#define AFA_SHAPER_RATE_SHARED(ports) ((8192u + (ports) - 1u) / (ports))
/* Reset values of the buffer level and the idle budget, which follow the egress buffer count */
#define AFA_DEFAULT_FULL_LEVEL_FULL     4648u
#define AFA_DEFAULT_FULL_LEVEL_REDUCED  168u
#define AFA_DEFAULT_IDLE_BUDGET_FULL    3072u
#define AFA_DEFAULT_IDLE_BUDGET_REDUCED 1888u
#define AFA_DEFAULT_RESEND_WAIT  72u

#endif
